# =============================================================================
# test_eq_conv.py : convergence measure against the chapter's rules
# =============================================================================
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 3.0
CMA = 1
RDE = 2


# =============================================================================
# Register words
# =============================================================================
def conv_word(log_terms=4, threshold=0, hold=4, settle=4, ceiling=94):
    return log_terms | (threshold << 8) | (hold << 16) | (settle << 20) | (ceiling << 24)


def fields(word):
    return {
        "log_terms": word & 0xF, "threshold": (word >> 8) & 0xFF, "hold": (word >> 16) & 0xF,
        "settle": (word >> 20) & 0x7, "ceiling": (word >> 24) & 0xFF,
    }


# =============================================================================
# Reference measure
# =============================================================================
class Measure:
    """Run count and settled rule of the convergence measure, block by block."""

    def __init__(self):
        self.mean = 0
        self.clear()

    def clear(self):
        self.run = 0
        self.smooth = 0
        self.low = 0
        self.stall = 0
        self.started = False

    def block(self, mean, control):
        self.mean = mean
        self.run = min(self.run + 1, 15) if mean <= control["threshold"] else 0

    def settle_block(self, mean):
        if not self.started:
            self.smooth = 16 * mean
            self.low = self.smooth
            self.stall = 0
            self.started = True
            return
        smooth = self.smooth + (16 * mean - self.smooth) // 4
        if smooth <= self.low - 16:
            self.low = smooth
            self.stall = 0
        else:
            self.stall = min(self.stall + 1, 7)
        self.smooth = smooth

    def settled(self, control):
        return self.stall >= max(control["settle"], 1) and self.smooth <= 16 * control["ceiling"]

    def converged(self, control):
        return self.run >= max(control["hold"], 1) or self.settled(control)

    def status(self, control):
        average = min(self.smooth // 16, 255)
        return (average << 24) | (self.stall << 21) | (int(self.converged(control)) << 20) | (self.run << 16) | self.mean


def block_terms(rng, mean, count):
    """Costs of one block whose mean is exactly mean."""
    costs = [mean] * count
    if mean < 65535:
        for index in rng.sample(range(count), rng.randrange(count)):
            costs[index] += 1
    for _ in range(count):
        up, down = rng.sample(range(count), 2)
        step = rng.randint(0, min(40, 65535 - costs[up], costs[down]))
        costs[up] += step
        costs[down] -= step
    return costs


# =============================================================================
# Driver
# =============================================================================
class ConvBench:
    """Drives terms block by block and keeps the status of every cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.words = []
        self.cycle = 0

    async def start(self, control):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.aresetn.value = 0
        dut.term_valid.value = 0
        dut.term_mode.value = CMA
        dut.term_cost.value = 0
        dut.mode.value = CMA
        dut.clear.value = 0
        dut.conv_ctrl.value = control
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.aresetn.value = 1
        self.control = control

    async def step(self, valid=0, cost=0, mode=CMA, clear=0):
        dut = self.dut
        dut.term_valid.value = valid
        dut.term_mode.value = mode
        dut.term_cost.value = cost
        dut.clear.value = clear
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.words.append((int(dut.conv_status.value), int(dut.converged.value), self.control))
        self.cycle += 1
        await FallingEdge(dut.clk)
        dut.clear.value = 0

    async def drive_block(self, mean):
        count = 1 << min(max(fields(self.control)["log_terms"], 4), 10)
        for cost in block_terms(self.rng, mean, count):
            while self.rng.random() < 0.2:
                # idle cycle, or a term of another mode that must not count
                await self.step(valid=self.rng.random() < 0.5, cost=self.rng.randrange(65536), mode=RDE)
            await self.step(valid=1, cost=cost)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    def set_control(self, control):
        self.dut.conv_ctrl.value = control
        self.control = control


def deduplicated(words):
    kept = []
    for word in words:
        if not kept or kept[-1] != word:
            kept.append(word)
    return kept


def expected_words(measure, means, control):
    """Status after the run count and MEAN of each block and after its settled rule."""
    words = [measure.status(fields(control))]
    for mean in means:
        measure.block(mean, fields(control))
        words.append(measure.status(fields(control)))
        measure.settle_block(mean)
        words.append(measure.status(fields(control)))
    return words


def check_cycles(bench, first, expected):
    """Status words seen from cycle first against the expected words, and eq_converged against the rules."""
    seen = []
    for cycle, (word, converged, control) in enumerate(bench.words[first:], start=first):
        assert (word >> 20) & 1 == converged, f"cycle {cycle}: CONVERGED {(word >> 20) & 1}, eq_converged {converged}"
        rules = fields(control)
        run = (word >> 16) & 0xF
        stall = (word >> 21) & 0x7
        average = word >> 24
        if average < 255 or rules["ceiling"] < 255:
            settled = stall >= max(rules["settle"], 1) and average <= rules["ceiling"] and average < 255
            want = run >= max(rules["hold"], 1) or settled
            assert converged == int(want), \
                f"cycle {cycle}: eq_converged {converged} with RUN {run}, STALL {stall}, AVG {average}"
        if seen and seen[-1][0] == word:
            seen[-1][1] += 1
        else:
            seen.append([word, 1])

    # Each block shows MEAN and RUN one cycle ahead of its settled rule, so a
    # word that differs from both neighbours is held exactly one cycle.
    wanted = []
    for index, word in enumerate(expected):
        between = index % 2 == 1 and word != expected[index - 1] and word != expected[index + 1]
        if wanted and wanted[-1][0] == word:
            wanted[-1][1] = False
        else:
            wanted.append([word, between])
    for index, ((got, held), (want, between)) in enumerate(zip(seen, wanted)):
        assert got == want, f"status change {index}: {got:#010x}, expected {want:#010x}"
        assert held == 1 or not between, f"status {got:#010x} held {held} cycles between the run and settled rules"
    assert len(seen) == len(wanted), f"{len(seen)} status changes, expected {len(wanted)}"


async def run_series(dut, means, control, seed):
    bench = ConvBench(dut, seed)
    await bench.start(control)
    for mean in means:
        await bench.drive_block(mean)
    await bench.idle(8)
    expected = expected_words(Measure(), means, control)
    check_cycles(bench, 0, expected)
    return bench, expected


def fall_then_flat(rng, start, floor, blocks_fall, blocks_flat, scatter):
    fall = [round(start + (floor - start) * index / (blocks_fall - 1)) for index in range(blocks_fall)]
    flat = [floor + rng.randint(-scatter, scatter) for _ in range(blocks_flat)]
    return fall + flat


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def SettledAfterFall(dut):
    """Block means fall from 140 and then scatter about 88, with the run rule off, and the measure settles."""
    rng = random.Random(11)
    means = fall_then_flat(rng, 140, 88, 10, 24, 5)
    control = conv_word(threshold=0, hold=4, settle=4, ceiling=94)
    expected = expected_words(Measure(), means, control)
    assert any((word >> 20) & 1 for word in expected), "the series does not settle by the chapter's rule"
    bench, _ = await run_series(dut, means, control, 1)
    assert any(converged for _, converged, _ in bench.words), "eq_converged never rose"


@cocotb.test()
async def SettledAtResetWord(dut):
    """The reset word with blocks of 128 terms, means scattered about 82 to 97 after a fall from 160."""
    rng = random.Random(12)
    means = fall_then_flat(rng, 160, 89, 8, 16, 8)
    control = conv_word(log_terms=7, threshold=84, hold=4, settle=4, ceiling=94)
    assert control == 0x5E445407
    bench, expected = await run_series(dut, means, control, 2)
    settled_alone = [word for word, converged, _ in bench.words if converged and ((word >> 16) & 0xF) < 4]
    assert settled_alone, "eq_converged never rose by the settled rule alone"


@cocotb.test()
async def FlatAboveCeiling(dut):
    """Means flat about 100 stall the smoothed mean above CEILING 94, so the settled rule never holds."""
    rng = random.Random(13)
    means = fall_then_flat(rng, 130, 100, 6, 12, 3) + [100] * 14
    control = conv_word(threshold=0, hold=4, settle=4, ceiling=94)
    expected = expected_words(Measure(), means, control)
    assert max((word >> 21) & 7 for word in expected) == 7, "the series does not stall"
    bench, _ = await run_series(dut, means, control, 3)
    assert not any(converged for _, converged, _ in bench.words), "eq_converged rose above CEILING"
    assert max((word >> 21) & 7 for word, _, _ in bench.words) == 7, "STALL never reached 7"


@cocotb.test()
async def SettleZeroActsAsOne(dut):
    """SETTLE 0 converges after one block without a new low, as SETTLE 1 does."""
    means = [120, 100] + [90] * 14
    control = conv_word(threshold=0, hold=4, settle=0, ceiling=94)
    words = expected_words(Measure(), means, control)
    first = next(index for index, word in enumerate(words) if (word >> 20) & 1)
    assert (words[first] >> 21) & 7 == 1, "the reference does not settle at a stall of 1"
    await run_series(dut, means, control, 4)


@cocotb.test()
async def StallAndAverageSaturate(dut):
    """A flat mean of 400 saturates AVG at 255 and STALL at 7, and CEILING 255 does not settle it."""
    means = [400] * 12 + [65535, 65535, 0, 0, 4080, 4080, 4080, 4080]
    control = conv_word(threshold=0, hold=4, settle=7, ceiling=255)
    bench, _ = await run_series(dut, means, control, 5)
    words = [word for word, _, _ in bench.words]
    assert any((word >> 24) == 255 and ((word >> 21) & 7) == 7 for word in words), "AVG 255 with STALL 7 never seen"
    assert not any(converged for _, converged, _ in bench.words), "eq_converged rose with the smoothed mean above 16 x 255"


@cocotb.test()
async def ClearMidway(dut):
    """A clear between blocks returns the settled rule to its start, and the next block is the first."""
    rng = random.Random(16)
    before = fall_then_flat(rng, 140, 86, 8, 20, 4)
    after = fall_then_flat(rng, 150, 88, 6, 10, 4)
    control = conv_word(threshold=0, hold=4, settle=4, ceiling=94)
    bench = ConvBench(dut, 6)
    await bench.start(control)
    for mean in before:
        await bench.drive_block(mean)
    await bench.idle(8)
    reference = Measure()
    expected = expected_words(reference, before, control)
    assert reference.stall > 0 and any((word >> 20) & 1 for word in expected), "the series before the clear does not settle"
    check_cycles(bench, 0, expected)

    mark = len(bench.words)
    await bench.step(clear=1)
    word, converged, _ = bench.words[-1]
    assert word == reference.mean, f"status {word:#010x} after the clear, expected MEAN {reference.mean} alone"
    assert not converged, "eq_converged high after the clear"
    reference.clear()
    for mean in after:
        await bench.drive_block(mean)
    await bench.idle(8)
    check_cycles(bench, mark, expected_words(reference, after, control))


@cocotb.test()
async def ClearNearBlockEnd(dut):
    """A clear at each of the ten cycles after the last term of a block empties the measure from the next cycle."""
    control = conv_word(threshold=90, hold=2, settle=1, ceiling=94)
    bench = ConvBench(dut, 7)
    await bench.start(control)
    for offset in range(10):
        for mean in (100, 88, 88, 88):
            await bench.drive_block(mean)
        await bench.idle(offset)
        await bench.step(clear=1)
        held = len(bench.words) - 1
        await bench.idle(12)
        for cycle in range(held, len(bench.words)):
            word, converged, _ = bench.words[cycle]
            assert word >> 16 == 0 and not converged, \
                f"clear {offset} cycles after the block: status {word:#010x} {cycle - held} cycles later"


@cocotb.test()
async def LiveCeilingAndSettle(dut):
    """CEILING and SETTLE act in the cycle in which they change."""
    means = [130, 110, 96] + [92] * 16
    control = conv_word(threshold=0, hold=4, settle=4, ceiling=94)
    bench, _ = await run_series(dut, means, control, 8)
    assert bench.words[-1][1] == 1, "the series does not settle"
    for changed, want in ((conv_word(threshold=0, hold=4, settle=4, ceiling=80), 0),
                          (conv_word(threshold=0, hold=4, settle=7, ceiling=94), 0),
                          (conv_word(threshold=0, hold=4, settle=4, ceiling=94), 1)):
        await FallingEdge(dut.clk)
        bench.set_control(changed)
        await ReadOnly()
        assert int(dut.converged.value) == want, f"eq_converged {int(dut.converged.value)} with EQ_CONV {changed:#010x}"
