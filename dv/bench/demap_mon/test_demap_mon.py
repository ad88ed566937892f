# =============================================================================
# test_demap_mon.py : signal monitor windows under out_enable and lock_gen
# =============================================================================
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 3.0
RESET_CYCLES = 4
POLS = 2
SYM_MIN = -2048
SYM_MAX = 2047
PILOT_AMP = 362
QAM64_LEVELS = (-553, -395, -237, -79, 79, 237, 395, 553)
BLOCK_MOD = 1024
GEN_MOD = 8
COUNT_MOD = 1 << 16
AVG_MIN = 6
AVG_MAX = 12
ADD_DELAY = 5
READING_DELAY = 57
MAX_REPORTED = 8

# Tag fields as (low bit, width)
TAG_FIELDS = {
    "lane_valid": (0, 16),
    "head_lane": (16, 4),
    "sync": (20, 1),
    "sf_start": (21, 1),
    "sf_lane": (22, 4),
    "train_mask": (26, 16),
    "train_index": (42, 6),
    "grid": (48, 1),
    "grid_lane": (49, 4),
    "grid_sym_x": (53, 2),
    "grid_sym_y": (55, 2),
    "block_ofs": (57, 8),
    "block_seq": (65, 10),
    "epoch": (75, 1),
    "gen": (76, 3),
}
TAG_W = 79


def pack_tag(values):
    word = 0
    for name, value in values.items():
        low, width = TAG_FIELDS[name]
        word |= (value & ((1 << width) - 1)) << low
    return word


def clamp12(value):
    return max(SYM_MIN, min(SYM_MAX, value))


def pack_symbols(pairs):
    word = 0
    for element, (value_i, value_q) in enumerate(pairs):
        word |= ((value_q & 0xFFF) << 12 | (value_i & 0xFFF)) << (24 * element)
    return word


def sat(value, bits):
    return min(value, (1 << bits) - 1)


def quotient(numerator, divisor, bits=45):
    """Unsigned quotient, all ones for a zero divisor."""
    return numerator // divisor if divisor else (1 << bits) - 1


# =============================================================================
# Rows and cycles
# =============================================================================
@dataclass
class Row:
    tag: dict
    data: list
    decision: list

    def field(self, name):
        return self.tag.get(name, 0)


@dataclass
class Cycle:
    row: Row = None
    out_enable: int = 1
    lock_gen: int = 0
    avg_log2: int = 6


def random_row(generator, lanes, gen, block_seq, pilot_rate=0.6, slip_rate=0.03):
    full = (1 << lanes) - 1
    lane_valid = full if generator.random() < 0.85 else generator.getrandbits(lanes)
    train_mask = 0 if generator.random() < 0.9 else generator.getrandbits(lanes)
    grid = int(generator.random() < pilot_rate)
    grid_lane = generator.randrange(lanes)
    codes = (generator.getrandbits(2), generator.getrandbits(2))
    tag = dict(lane_valid=lane_valid, head_lane=0, sync=1, train_mask=train_mask, grid=grid, grid_lane=grid_lane,
               grid_sym_x=codes[0], grid_sym_y=codes[1], block_seq=block_seq % BLOCK_MOD, gen=gen,
               block_ofs=generator.getrandbits(8), epoch=generator.getrandbits(1))
    data = []
    decision = []
    for pol in range(POLS):
        for lane in range(lanes):
            if grid and lane == grid_lane:
                known = [PILOT_AMP if codes[pol] >> dim & 1 else -PILOT_AMP for dim in range(2)]
                if generator.random() < slip_rate:
                    known = [-part for part in known] if generator.random() < 0.5 else [known[1], -known[0]]
                scale = generator.choice((1.0, 1.0, 0.7, 1.3))
                data.append(tuple(clamp12(round(part * scale + generator.gauss(0, 45))) for part in known))
                decision.append((generator.choice(QAM64_LEVELS), generator.choice(QAM64_LEVELS)))
            elif generator.random() < 0.05:
                data.append((generator.randint(SYM_MIN, SYM_MAX), generator.randint(SYM_MIN, SYM_MAX)))
                decision.append((generator.choice(QAM64_LEVELS), generator.choice(QAM64_LEVELS)))
            else:
                point = (generator.choice(QAM64_LEVELS), generator.choice(QAM64_LEVELS))
                data.append(tuple(clamp12(part + round(generator.gauss(0, 30))) for part in point))
                decision.append(point)
    return Row(tag, data, decision)


# =============================================================================
# Reference from the rules of the signal monitors
# =============================================================================
@dataclass
class Window:
    pilot: list = field(default_factory=lambda: [0, 0])
    along: list = field(default_factory=lambda: [0, 0])
    square: list = field(default_factory=lambda: [0, 0])
    data: list = field(default_factory=lambda: [0, 0])
    pilots: int = 0
    data_count: int = 0
    log2: int = AVG_MIN


def row_terms(row, lanes):
    """Pilot terms per polarization or None, data sums per polarization, data count and slips."""
    tag = row.tag
    lane_valid = tag["lane_valid"]
    grid_lane = tag["grid_lane"]
    has_pilot = bool(tag["grid"]) and bool(lane_valid >> grid_lane & 1)
    data_sums = [0, 0]
    data_count = 0
    for lane in range(lanes):
        is_data = lane_valid >> lane & 1 and not tag["train_mask"] >> lane & 1
        if is_data and not (has_pilot and lane == grid_lane):
            data_count += 1
            for pol in range(POLS):
                z = row.data[pol * lanes + lane]
                d = row.decision[pol * lanes + lane]
                data_sums[pol] += (z[0] - d[0]) ** 2 + (z[1] - d[1]) ** 2
    pilot = None
    slips = [0, 0]
    if has_pilot:
        pilot = []
        for pol in range(POLS):
            code = tag["grid_sym_x"] if pol == 0 else tag["grid_sym_y"]
            signs = [1 if code >> dim & 1 else -1 for dim in range(2)]
            z = row.data[pol * lanes + grid_lane]
            error = sum((z[dim] - signs[dim] * PILOT_AMP) ** 2 for dim in range(2))
            along = signs[0] * z[0] + signs[1] * z[1]
            pilot.append((error, along))
            # a zero part counts as positive
            slips[pol] = int(any((z[dim] < 0) == bool(code >> dim & 1) for dim in range(2)))
    return pilot, data_sums, data_count, slips


def window_readings(window):
    log2 = window.log2
    spread = [window.square[pol] - (window.along[pol] ** 2 >> log2) for pol in range(POLS)]
    snr = [sat(quotient(window.along[pol] ** 2 >> (log2 - 5), spread[pol]), 16) for pol in range(POLS)]
    evm_pilot = [sat(window.pilot[pol] >> (log2 + 2), 16) for pol in range(POLS)]
    evm_data = [sat(quotient(window.data[pol], 4 * window.data_count), 16) for pol in range(POLS)]
    power = (window.along[0] ** 2 + window.along[1] ** 2) >> (log2 + 13)
    n0 = max(1, sat(quotient(64 * (spread[0] + spread[1]), power), 24))
    return dict(snr=snr, evm_pilot=evm_pilot, evm_data=evm_data, n0=n0)


@dataclass
class Expected:
    """What the chapter's rules give for every cycle of a schedule."""

    slips: list
    updates: dict
    adds: list
    completions: list
    drops_by_enable: int = 0
    rows_lost_in_flight: int = 0


def expected_outputs(schedule, lanes):
    total = len(schedule)
    slips = [[0, 0] for _ in range(total + ADD_DELAY)]
    counted = [False] * total
    terms = [None] * total
    updates = {}
    adds = []
    completions = []
    window = Window()
    drops_by_enable = 0
    rows_lost = 0
    last_gen = 0
    for cycle, item in enumerate(schedule):
        row = item.row
        if row is not None:
            counted[cycle] = (row.field("sync") == 1 and row.field("gen") == item.lock_gen and item.out_enable == 1)
            if counted[cycle]:
                terms[cycle] = row_terms(row, lanes)
                slips[cycle + ADD_DELAY] = terms[cycle][3]

        # A row is due at t + 5 if it counted at t.
        arrival = cycle - ADD_DELAY
        due = arrival >= 0 and counted[arrival]
        enabled_through = due and all(schedule[step].out_enable for step in range(arrival, cycle + 1))
        gen_change = item.lock_gen != last_gen
        last_gen = item.lock_gen
        window_open = window.pilots or window.data_count
        if due and not enabled_through:
            rows_lost += 1
        if gen_change or not item.out_enable:
            if window_open and not item.out_enable:
                drops_by_enable += 1
            window = Window()
            continue
        if not (enabled_through and schedule[arrival].row.field("gen") == item.lock_gen):
            continue

        pilot, data_sums, data_count, _ = terms[arrival]
        row = schedule[arrival].row
        adds.append(cycle)
        for pol in range(POLS):
            window.data[pol] += data_sums[pol]
        window.data_count += data_count
        if pilot is None:
            continue
        if window.pilots == 0:
            window.log2 = min(AVG_MAX, max(AVG_MIN, item.avg_log2))
        for pol in range(POLS):
            window.pilot[pol] += pilot[pol][0]
            window.along[pol] += pilot[pol][1]
            window.square[pol] += pilot[pol][1] ** 2
        window.pilots += 1
        if window.pilots == 1 << window.log2:
            reading = window_readings(window)
            grid_lane = row.field("grid_lane")
            block = row.field("block_seq") if grid_lane == 0 else (row.field("block_seq") + 1) % BLOCK_MOD
            reading.update(block=block, gen=row.field("gen"))
            updates[arrival + READING_DELAY] = reading
            completions.append(arrival)
            window = Window()
    return Expected(slips, updates, adds, completions, drops_by_enable, rows_lost)


# =============================================================================
# Bench
# =============================================================================
class MonitorBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.lanes = len(dut.s_data) // 48
        self.generator = random.Random(seed)
        self.mismatches = []
        self.updates_seen = 0
        self.history = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.aresetn.value = 0
        for _ in range(RESET_CYCLES):
            self.drive(Cycle())
            await FallingEdge(self.dut.clk)

    def drive(self, item):
        dut = self.dut
        generator = self.generator
        dut.out_enable.value = item.out_enable
        dut.lock_gen.value = item.lock_gen
        dut.avg_log2.value = item.avg_log2
        if item.row is None:
            dut.s_valid.value = 0
            dut.s_data.value = generator.getrandbits(48 * self.lanes)
            dut.s_decision.value = generator.getrandbits(48 * self.lanes)
            dut.s_tag.value = generator.getrandbits(TAG_W)
            return
        dut.s_valid.value = 1
        dut.s_data.value = pack_symbols(item.row.data)
        dut.s_decision.value = pack_symbols(item.row.decision)
        dut.s_tag.value = pack_tag(item.row.tag)

    def read(self, name):
        value = getattr(self.dut, name).value
        if not value.is_resolvable:
            return None
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)

    def fail(self, cycle, text):
        self.mismatches.append(f"cycle {cycle}: {text}")

    def check(self, cycle, expected, state):
        self.history.append(tuple(self.read(name) for name in (
            "mon_count", "n0_estimate_valid", "n0_estimate", "mon_snr", "mon_evm_pilot", "mon_evm_data")))
        slip = self.read("pilot_slip")
        want = expected.slips[cycle] if cycle < len(expected.slips) else [0, 0]
        if slip != want[0] | want[1] << 1:
            self.fail(cycle, f"pilot_slip {slip}, expected {want}")

        update = expected.updates.get(cycle)
        if update is not None:
            state["count"] = (state["count"] + 1) % COUNT_MOD
            state["valid"] = 1
            state["reading"] = update
        seen_update = self.read("n0_update")
        if seen_update != int(update is not None):
            self.fail(cycle, f"n0_update {seen_update}, expected {int(update is not None)}")
        if update is not None and seen_update == 1:
            self.updates_seen += 1
            seen = (self.read("n0_update_value"), self.read("n0_update_block"), self.read("n0_update_gen"))
            if seen != (update["n0"], update["block"], update["gen"]):
                self.fail(cycle, f"update value, block, gen {seen}, expected "
                                 f"{(update['n0'], update['block'], update['gen'])}")

        reading = state["reading"]
        want = dict(mon_count=state["count"], n0_estimate_valid=state["valid"])
        if reading is None:
            want.update(mon_snr=0, mon_evm_pilot=0, mon_evm_data=0, n0_estimate=0)
        else:
            want.update(mon_snr=reading["snr"][0] | reading["snr"][1] << 16,
                        mon_evm_pilot=reading["evm_pilot"][0] | reading["evm_pilot"][1] << 16,
                        mon_evm_data=reading["evm_data"][0] | reading["evm_data"][1] << 16,
                        n0_estimate=reading["n0"])
        for name, value in want.items():
            seen = self.read(name)
            if seen != value:
                self.fail(cycle, f"{name} 0x{seen if seen is not None else 0:x}, expected 0x{value:x}")

    async def run(self, schedule):
        schedule = schedule + [Cycle(out_enable=schedule[-1].out_enable, lock_gen=schedule[-1].lock_gen,
                                     avg_log2=schedule[-1].avg_log2) for _ in range(READING_DELAY + 8)]
        expected = expected_outputs(schedule, self.lanes)
        state = dict(count=0, valid=0, reading=None)
        for cycle, item in enumerate(schedule):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.check(cycle, expected, state)
            await FallingEdge(self.dut.clk)
            self.dut.aresetn.value = 1
            self.drive(item)
        return expected

    def finish(self, expected):
        self.dut._log.info("%d rows added, %d windows, %d windows dropped by out_enable, %d rows lost in flight",
                           len(expected.adds), len(expected.completions), expected.drops_by_enable,
                           expected.rows_lost_in_flight)
        assert not self.mismatches, f"{len(self.mismatches)} mismatches, first {self.mismatches[:MAX_REPORTED]}"
        assert self.updates_seen == len(expected.updates), \
            f"{self.updates_seen} updates seen, {len(expected.updates)} expected"


# =============================================================================
# Schedules
# =============================================================================
class Stream:
    """Rows of one generation with gaps, block numbers counting up."""

    def __init__(self, generator, lanes, gen=0):
        self.generator = generator
        self.lanes = lanes
        self.gen = gen
        self.block_seq = generator.randrange(BLOCK_MOD)

    def row(self, pilot_rate=0.6):
        self.block_seq += 1
        row = random_row(self.generator, self.lanes, self.gen, self.block_seq, pilot_rate)
        if self.generator.random() < 0.03:
            row.tag["sync"] = 0
        return row

    def cycles(self, count, gap_rate=0.2, **settings):
        items = []
        for _ in range(count):
            row = None if self.generator.random() < gap_rate else self.row()
            items.append(Cycle(row=row, **settings))
        return items


def window_of_rows(stream, pilots, **settings):
    """Back-to-back rows that hold the given number of pilots, each with one."""
    items = []
    for _ in range(pilots):
        row = stream.row(pilot_rate=1.0)
        row.tag["lane_valid"] = (1 << stream.lanes) - 1
        row.tag["sync"] = 1
        items.append(Cycle(row=row, **settings))
    return items


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def EnableDropAtEachOffset(dut):
    """out_enable low for one cycle at t to t + 6 of the row that would complete a window."""
    bench = MonitorBench(dut, seed=5)
    await bench.start()
    stream = Stream(bench.generator, bench.lanes)
    schedule = []
    marks = []
    for offset in range(ADD_DELAY + 2):
        schedule += window_of_rows(stream, 63)
        marks.append(len(schedule))
        schedule += window_of_rows(stream, 1)
        schedule += [Cycle() for _ in range(ADD_DELAY + 2)]
        schedule[marks[-1] + offset].out_enable = 0
        # A full window after the drop shows that it starts empty.
        schedule += window_of_rows(stream, 64)
        schedule += [Cycle() for _ in range(8)]
    expected = await bench.run(schedule)
    bench.finish(expected)

    # The completing row survives only a drop after its own add in t + 5.
    survived = [mark in expected.completions for mark in marks]
    assert survived == [False] * (ADD_DELAY + 1) + [True], f"completing rows kept: {survived}"
    assert len(expected.completions) == len(marks) + 1, f"{len(expected.completions)} windows"


@cocotb.test()
async def ReadingsKeptWhileDisabled(dut):
    """Readings, count and estimate hold while rows arrive with out_enable low."""
    bench = MonitorBench(dut, seed=9)
    await bench.start()
    stream = Stream(bench.generator, bench.lanes)
    schedule = window_of_rows(stream, 64) + [Cycle() for _ in range(READING_DELAY + 4)]
    schedule += stream.cycles(600, out_enable=0)
    schedule += stream.cycles(400)
    expected = await bench.run(schedule)
    bench.finish(expected)
    first_disabled = 64 + READING_DELAY + 4
    held = bench.history[first_disabled]
    changed = [cycle for cycle in range(first_disabled, first_disabled + 600 + READING_DELAY)
               if bench.history[cycle] != held]
    assert held[1] == 1, "no estimate before out_enable fell"
    assert not changed, f"readings changed with out_enable low, first in cycle {changed[0]}"
    assert len(expected.completions) >= 2, f"{len(expected.completions)} windows"


@cocotb.test()
async def EnableAndGenerationRandom(dut):
    """Random runs of out_enable, generation changes and window lengths."""
    bench = MonitorBench(dut, seed=17)
    await bench.start()
    generator = bench.generator
    stream = Stream(generator, bench.lanes)
    schedule = []
    lock_gen = 0
    avg_log2 = 6
    while len(schedule) < 9000:
        choice = generator.random()
        if choice < 0.15:
            # rows of the old generation still arrive after lock_gen moves on
            lock_gen = (lock_gen + 1) % GEN_MOD
            schedule += stream.cycles(generator.randrange(1, 12), lock_gen=lock_gen, avg_log2=avg_log2)
            stream.gen = lock_gen
        elif choice < 0.2:
            avg_log2 = generator.choice((0, 5, 6, 6, 7, 15))
        elif choice < 0.6:
            schedule += stream.cycles(generator.randrange(1, 9), out_enable=0, lock_gen=lock_gen, avg_log2=avg_log2)
        schedule += stream.cycles(generator.randrange(1, 400), lock_gen=lock_gen, avg_log2=avg_log2)
    expected = await bench.run(schedule)
    bench.finish(expected)
    assert len(expected.completions) >= 8, f"{len(expected.completions)} windows"
    assert expected.drops_by_enable >= 8, f"{expected.drops_by_enable} windows dropped by out_enable"
    assert expected.rows_lost_in_flight >= 8, f"{expected.rows_lost_in_flight} rows lost in flight"
