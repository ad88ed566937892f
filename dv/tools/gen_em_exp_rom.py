#!/usr/bin/env python3
# =============================================================================
# gen_em_exp_rom.py : writes the EM candidate weight table
# =============================================================================
import math
from pathlib import Path

from rom_table import main

INDEX_W = 10
VALUE_W = 15
STEPS_PER_UNIT = 64


def entry(index):
    # Bin centres, in steps of 1/64 of a natural log unit.
    return math.floor((1 << VALUE_W) * math.exp(-(index + 0.5) / STEPS_PER_UNIT) + 0.5)


if __name__ == "__main__":
    main("pkd_em_exp_rom", "EM candidate weight table", Path(__file__).name, INDEX_W, VALUE_W, entry)
