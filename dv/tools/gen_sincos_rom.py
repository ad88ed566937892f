#!/usr/bin/env python3
# =============================================================================
# gen_sincos_rom.py : writes the quarter-wave sine table
# =============================================================================
import math
from pathlib import Path

from rom_table import main

INDEX_W = 10
VALUE_W = 19
SCALE = 1 << 18


def entry(index):
    # Bin centres, so that cos is the same table read at the complemented index.
    angle = 0.5 * math.pi * (index + 0.5) / (1 << INDEX_W)
    return math.floor(SCALE * math.sin(angle) + 0.5)


if __name__ == "__main__":
    main("pkd_sincos_rom", "quarter-wave sine table", Path(__file__).name, INDEX_W, VALUE_W, entry)
