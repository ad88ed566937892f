# =============================================================================
# test_ram.py : RAM wrapper tilings against a word model
# =============================================================================
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 2.0
ADDRESS_SPAN = 256
RANDOM_CYCLES = 2000
MIN_CHECKED_READS = 200

# Output port, word width and depth of each wrapper instance of the bench
INSTANCES = [
    ("rdata_row_lanes4", 1296, 64),
    ("rdata_row_lanes16", 2448, 64),
    ("rdata_record_lanes4", 464, 32),
    ("rdata_record_lanes16", 464, 64),
    ("rdata_train_lanes4", 192, 32),
    ("rdata_train_lanes16", 768, 8),
    ("rdata_entry_lanes16", 1321, 8),
    ("rdata_deep", 300, 256),
]
WIDE_W = max(width for _, width, _ in INSTANCES)


class WordModel:
    """Last word written to each address, as the wrapper must return it."""

    def __init__(self, width, depth):
        self.mask = (1 << width) - 1
        self.depth = depth
        self.words = {}
        self.checked = 0

    def write(self, address, data):
        self.words[address % self.depth] = data & self.mask

    def expected(self, address):
        return self.words.get(address % self.depth)


async def run_operations(dut, operations):
    """Drive one operation per cycle and compare every read in the next cycle."""
    models = {name: WordModel(width, depth) for name, width, depth in INSTANCES}
    mismatches = []
    for ce, we, address, data in operations:
        await FallingEdge(dut.clk)
        dut.ce.value = ce
        dut.we.value = we
        dut.addr.value = address
        dut.wdata.value = data
        await RisingEdge(dut.clk)
        await ReadOnly()
        if ce and not we:
            for name, model in models.items():
                expected = model.expected(address)
                if expected is None:
                    continue
                model.checked += 1
                seen = getattr(dut, name).value
                if not seen.is_resolvable or seen.to_unsigned() != expected:
                    mismatches.append((name, address))
        if ce and we:
            for model in models.values():
                model.write(address, data)
    return models, mismatches


def random_word(generator):
    return generator.getrandbits(WIDE_W)


@cocotb.test()
async def MacroTilingReadBack(dut):
    """Every tiling returns the last word written to each address."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.ce.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert dut.macro_build.value == 1, "bench built without PKD_RAM_MACROS"

    generator = random.Random(7)
    operations = [(1, 1, address, random_word(generator)) for address in range(ADDRESS_SPAN)]
    operations += [(1, 0, address, 0) for address in generator.sample(range(ADDRESS_SPAN), ADDRESS_SPAN)]
    for _ in range(RANDOM_CYCLES):
        ce = int(generator.random() < 0.8)
        we = int(generator.random() < 0.4)
        operations.append((ce, we, generator.randrange(ADDRESS_SPAN), random_word(generator)))

    models, mismatches = await run_operations(dut, operations)
    for name, model in models.items():
        dut._log.info("%s: %d reads checked", name, model.checked)
        assert model.checked >= MIN_CHECKED_READS, f"{name}: only {model.checked} reads checked"
    assert not mismatches, f"{len(mismatches)} reads differ, first {mismatches[:5]}"
