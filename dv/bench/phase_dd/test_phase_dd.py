# =============================================================================
# test_phase_dd.py : phase output decisions and DD error against the model
# =============================================================================
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from pkdmodel.beat import Tag  # noqa: E402
from phase_dd_model import (  # noqa: E402
    PHASE_MASK, SYM_MAX, SYM_MIN, dd_errors, decide, derotate, held_scales, levels, pack_errors, sincos, ties,
)

CLOCK_NS = 3.0
RESET_CYCLES = 4
POLS = 2
CPX_W = 24
PHASE_W = 16
REG_W = 360
# Stages 13 to 18 of the phase output's latency table
SLICE_DELAY = 6
# m_dd_valid follows the row's m_valid by six cycles
DD_DELAY = 6
FORMATS = (0, 1, 2, 3)
MAX_REPORTED = 8


def lanes_of(dut):
    return len(dut.slice_format) // 2


def pack_complex(pairs):
    word = 0
    for element, (value_i, value_q) in enumerate(pairs):
        word |= ((value_q & 0xFFF) << 12 | (value_i & 0xFFF)) << (CPX_W * element)
    return word


def pack_fields(values, bits):
    word = 0
    for element, value in enumerate(values):
        word |= (value & ((1 << bits) - 1)) << (bits * element)
    return word


def signed12(value):
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


# =============================================================================
# Rows
# =============================================================================
@dataclass
class Row:
    """One row of the slicers and, six cycles later, of the DD error."""

    formats: list
    neg_phases: list
    symbols: list
    valid: int = 0
    reg_valid: int = 0
    grid: int = 0
    grid_lane: int = 0
    grid_codes: tuple = (0, 0)
    hypothesis: int = 0
    ref_scale: int = 0
    reg_phase: int = 0
    regressor: int = 0
    derotated: list = field(default_factory=list)
    decisions: list = field(default_factory=list)

    def __post_init__(self):
        lanes = len(self.formats)
        self.derotated = [derotate(y_i, y_q, phase) for (y_i, y_q), phase in zip(self.symbols, self.neg_phases)]
        self.decisions = [(decide(z_i, self.formats[index % lanes]), decide(z_q, self.formats[index % lanes]))
                          for index, (z_i, z_q) in enumerate(self.derotated)]

    @property
    def lanes(self):
        return len(self.formats)

    def final_phases(self):
        return [(-phase) & PHASE_MASK for phase in self.neg_phases]

    def tag(self, generator):
        # Only the grid fields are defined for the unit, the rest is noise.
        tag = Tag(lane_valid=generator.getrandbits(16), head_lane=generator.getrandbits(4),
                  sync=1, train_mask=generator.getrandbits(16), block_seq=generator.getrandbits(10),
                  grid=self.grid, grid_lane=self.grid_lane, grid_sym_x=self.grid_codes[0],
                  grid_sym_y=self.grid_codes[1], epoch=generator.getrandbits(1), gen=generator.getrandbits(3))
        return tag.pack()

    def term_lane(self):
        return self.grid_lane if self.grid else self.lanes - 1

    def expected_term(self):
        lane = self.term_lane()
        elements = [pol * self.lanes + lane for pol in range(POLS)]
        frame = dd_errors([self.derotated[e] for e in elements], [self.decisions[e] for e in elements],
                          [self.final_phases()[e] for e in elements], self.reg_phase, self.grid, self.grid_codes,
                          self.hypothesis, self.ref_scale)
        return pack_errors(frame), self.grid, self.regressor


def random_controls(generator, lanes):
    grid = int(generator.random() < 0.3)
    return dict(
        valid=int(generator.random() < 0.85),
        reg_valid=int(generator.random() < 0.85),
        grid=grid,
        grid_lane=generator.randrange(lanes) if grid else generator.getrandbits(2) & (lanes - 1),
        grid_codes=(generator.getrandbits(2), generator.getrandbits(2)),
        hypothesis=generator.getrandbits(2),
        ref_scale=generator.choice((0, 63, generator.getrandbits(6), generator.getrandbits(6))),
        reg_phase=generator.getrandbits(16),
        regressor=generator.getrandbits(REG_W),
    )


def near_point(generator, fmt, neg_phase, spread):
    """A symbol near a random constellation point after derotation."""
    table = levels(fmt)
    target = (generator.choice(table) + generator.randint(-spread, spread),
              generator.choice(table) + generator.randint(-spread, spread))
    found = symbol_for(target, neg_phase)
    if found is not None:
        return found
    return generator.randint(SYM_MIN, SYM_MAX), generator.randint(SYM_MIN, SYM_MAX)


def random_row(generator, lanes):
    formats = [generator.choice(FORMATS) for _ in range(lanes)]
    neg_phases = []
    symbols = []
    for pol in range(POLS):
        for lane in range(lanes):
            phase = generator.getrandbits(16)
            neg_phases.append(phase)
            if generator.random() < 0.5:
                symbols.append((generator.randint(SYM_MIN, SYM_MAX), generator.randint(SYM_MIN, SYM_MAX)))
            else:
                symbols.append(near_point(generator, formats[lane], phase, 120))
    return Row(formats, neg_phases, symbols, **random_controls(generator, lanes))


def symbol_for(target, neg_phase):
    """A symbol that derotates exactly to target, or None."""
    cosine, sine = sincos(neg_phase)
    norm = cosine * cosine + sine * sine
    target_i, target_q = target
    guess_i = round((target_i * cosine + target_q * sine) * 32768 / norm)
    guess_q = round((target_q * cosine - target_i * sine) * 32768 / norm)
    for step_i in (0, -1, 1, -2, 2):
        for step_q in (0, -1, 1, -2, 2):
            y_i = min(SYM_MAX, max(SYM_MIN, guess_i + step_i))
            y_q = min(SYM_MAX, max(SYM_MIN, guess_q + step_q))
            if derotate(y_i, y_q, neg_phase) == tuple(target):
                return y_i, y_q
    return None


def corner_values(fmt):
    """Levels, points between levels and next to them, and full scale."""
    values = set(levels(fmt)) | {0, 1, -1, SYM_MAX, SYM_MIN, SYM_MAX - 1, SYM_MIN + 1}
    for tie in ties(fmt):
        values |= {tie - 1, tie, tie + 1}
    return sorted(values)


def placed_symbol(generator, target):
    """Symbol and derotation phase reaching target, with phase 0 among the tries."""
    for attempt in range(64):
        phase = 0 if attempt == 0 and generator.random() < 0.3 else generator.getrandbits(16)
        found = symbol_for(target, phase)
        if found is not None:
            return phase, found
    return None


def placed_axis(generator, value, partner, axis):
    """Symbol whose derotation holds value on the given axis.

    A pair near two full-scale corners can lie outside what the derotation
    reaches, so the other axis falls back to 0 for it.
    """
    for other in (partner, 0):
        target = (value, other) if axis == 0 else (other, value)
        placed = placed_symbol(generator, target)
        if placed is not None:
            return placed
    raise AssertionError(f"no symbol derotates to {value} on axis {axis}")


def corner_rows(generator, lanes):
    """Rows whose term lane holds every corner value on each axis of each polarization."""
    rows = []
    for fmt in FORMATS:
        values = corner_values(fmt)
        count = len(values)
        for axis in range(2):
            for index in range(count):
                formats = [fmt] * lanes
                neg_phases = []
                symbols = []
                for pol in range(POLS):
                    for lane in range(lanes):
                        if lane == lanes - 1:
                            first = values[index]
                            second = values[(index + 1 + 3 * pol) % count]
                        else:
                            first, second = generator.choice(values), generator.choice(values)
                        phase, symbol = placed_axis(generator, first, second, axis)
                        neg_phases.append(phase)
                        symbols.append(symbol)
                controls = random_controls(generator, lanes)
                controls.update(valid=1, reg_valid=1, grid=0,
                                ref_scale=(0, 1, 12, 63, generator.getrandbits(6))[index % 5],
                                hypothesis=index % 4)
                rows.append(Row(formats, neg_phases, symbols, **controls))
    return rows


def full_scale_rows(generator, lanes):
    """Symbols at the corners of the 12-bit range, which saturate the derotation."""
    corners = [(SYM_MAX, SYM_MAX), (SYM_MIN, SYM_MIN), (SYM_MAX, SYM_MIN), (SYM_MIN, SYM_MAX),
               (SYM_MAX, 0), (SYM_MIN, 0), (0, SYM_MAX), (0, SYM_MIN)]
    rows = []
    for index in range(4 * len(corners)):
        formats = [generator.choice(FORMATS) for _ in range(lanes)]
        symbols = [corners[(index + element) % len(corners)] for element in range(POLS * lanes)]
        neg_phases = [generator.choice((0, 0x2000, 0x6000, 0xA000, 0xE000, generator.getrandbits(16)))
                      for _ in range(POLS * lanes)]
        controls = random_controls(generator, lanes)
        controls.update(valid=1, reg_valid=1, grid=int(index % 3 == 0))
        rows.append(Row(formats, neg_phases, symbols, **controls))
    return rows


def term_with_scale(row, scale):
    kept = row.ref_scale
    row.ref_scale = scale
    term = row.expected_term()
    row.ref_scale = kept
    return term


# =============================================================================
# Bench
# =============================================================================
class PhaseDdBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.lanes = lanes_of(dut)
        self.generator = random.Random(seed)
        self.mismatches = []
        self.mismatch_counts = {"decision": 0, "term": 0}
        self.decisions_checked = 0
        self.terms_checked = 0
        self.ties_decided = set()
        self.ties_in_terms = set()
        self.full_scale = 0
        self.held_scales = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.aresetn.value = 0
        self.idle_inputs()
        for _ in range(RESET_CYCLES):
            await FallingEdge(self.dut.clk)
            self.idle_inputs()

    def idle_inputs(self):
        """Noise on every input of a cycle without a row."""
        dut = self.dut
        generator = self.generator
        elements = POLS * self.lanes
        dut.slice_neg_phase.value = generator.getrandbits(PHASE_W * elements)
        dut.slice_symbol.value = generator.getrandbits(CPX_W * elements)
        dut.slice_format.value = generator.getrandbits(2 * self.lanes)
        self.drive_dd(None)

    def drive_slices(self, row):
        self.dut.slice_neg_phase.value = pack_fields(row.neg_phases, PHASE_W)
        self.dut.slice_symbol.value = pack_complex(row.symbols)
        self.dut.slice_format.value = pack_fields(row.formats, 2)

    def drive_dd(self, row):
        dut = self.dut
        generator = self.generator
        if row is None:
            dut.s_valid.value = 0
            dut.s_phase.value = generator.getrandbits(PHASE_W * POLS * self.lanes)
            dut.s_tag.value = generator.getrandbits(len(dut.s_tag))
            dut.s_reg_valid.value = generator.getrandbits(1)
            dut.s_regressor.value = generator.getrandbits(REG_W)
            dut.s_reg_phase.value = generator.getrandbits(16)
            dut.sync_hypothesis.value = generator.getrandbits(2)
            if self.held_scales is None:
                dut.ref_scale.value = generator.getrandbits(6)
            return
        dut.s_valid.value = row.valid
        dut.s_phase.value = pack_fields(row.final_phases(), PHASE_W)
        dut.s_tag.value = row.tag(generator)
        dut.s_reg_valid.value = row.reg_valid
        dut.s_regressor.value = row.regressor
        dut.s_reg_phase.value = row.reg_phase
        dut.sync_hypothesis.value = row.hypothesis
        dut.ref_scale.value = row.ref_scale

    def read(self, name):
        value = getattr(self.dut, name).value
        if not value.is_resolvable:
            return None
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)

    def report(self, cycle, kind, text):
        self.mismatch_counts[kind] += 1
        self.mismatches.append(f"cycle {cycle}: {text}")

    def check_slices(self, cycle, row):
        derotated = self.read("derotated")
        decision = self.read("decision")
        expected_derotated = pack_complex(row.derotated)
        expected_decision = pack_complex(row.decisions)
        self.decisions_checked += 1
        if derotated != expected_derotated or decision != expected_decision:
            for element in range(POLS * self.lanes):
                seen_z = None if derotated is None else (derotated >> (CPX_W * element)) & 0xFFFFFF
                seen_v = None if decision is None else (decision >> (CPX_W * element)) & 0xFFFFFF
                if seen_z != pack_complex([row.derotated[element]]) or seen_v != pack_complex([row.decisions[element]]):
                    shown = None if seen_v is None else (signed12(seen_v), signed12(seen_v >> 12))
                    fmt = row.formats[element % self.lanes]
                    self.report(cycle, "decision", f"element {element} format {fmt}: z {row.derotated[element]}, "
                                       f"decision {shown}, expected {row.decisions[element]}")
                    break
        for element, (z_pair, fmt) in enumerate(
                (z, row.formats[index % self.lanes]) for index, z in enumerate(row.derotated)):
            for axis, value in enumerate(z_pair):
                if value in ties(fmt):
                    self.ties_decided.add((fmt, value, axis))
                if value in (SYM_MAX, SYM_MIN):
                    self.full_scale += 1

    def check_term(self, cycle, row, last_term):
        valid = self.read("m_dd_valid")
        expected_valid = row is not None and row.valid and row.reg_valid
        if valid != int(bool(expected_valid)):
            self.report(cycle, "term", f"m_dd_valid {valid}, expected {int(bool(expected_valid))}")
            return last_term
        if expected_valid:
            last_term = row.expected_term()
            self.terms_checked += 1
            if not row.grid:
                lane = row.term_lane()
                fmt = row.formats[lane]
                for pol in range(POLS):
                    for axis, value in enumerate(row.derotated[pol * self.lanes + lane]):
                        if value in ties(fmt):
                            self.ties_in_terms.add((fmt, value, axis, pol))
        if last_term is None:
            return last_term
        seen = (self.read("m_dd_error"), self.read("m_dd_pilot"), self.read("m_dd_regressor"))
        if seen != last_term:
            error, pilot, _ = last_term
            self.report(cycle, "term", f"DD term error 0x{seen[0] or 0:016x} pilot {seen[1]}, "
                               f"expected 0x{error:016x} pilot {pilot}, regressor "
                               f"{'equal' if seen[2] == last_term[2] else 'differs'}")
        return last_term

    def schedule_rows(self, rows, gaps):
        schedule = []
        for row in rows:
            while self.generator.random() < gaps:
                schedule.append(None)
            schedule.append(row)
        return schedule + [None] * (SLICE_DELAY + DD_DELAY + 2)

    async def run(self, rows, gaps=0.0, schedule=None):
        """Rows in order, with empty cycles between them at the given rate."""
        if schedule is None:
            schedule = self.schedule_rows(rows, gaps)
        last_term = None
        for cycle in range(len(schedule)):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if cycle >= SLICE_DELAY and schedule[cycle - SLICE_DELAY] is not None:
                self.check_slices(cycle, schedule[cycle - SLICE_DELAY])
            term_row = schedule[cycle - SLICE_DELAY - DD_DELAY] if cycle >= SLICE_DELAY + DD_DELAY else None
            last_term = self.check_term(cycle, term_row, last_term)
            await FallingEdge(self.dut.clk)
            self.dut.aresetn.value = 1
            if schedule[cycle] is None:
                self.idle_inputs()
            else:
                self.drive_slices(schedule[cycle])
            self.drive_dd(schedule[cycle - SLICE_DELAY] if cycle >= SLICE_DELAY else None)
            if self.held_scales is not None:
                self.dut.ref_scale.value = self.held_scales[cycle]

    def finish(self):
        self.dut._log.info("%d rows of decisions and %d DD terms checked, %d rows and %d cycles of DD terms differ",
                           self.decisions_checked, self.terms_checked, self.mismatch_counts["decision"],
                           self.mismatch_counts["term"])
        assert not self.mismatches, f"{len(self.mismatches)} mismatches, first {self.mismatches[:MAX_REPORTED]}"


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def DecisionCorners(dut):
    """Points on, between and next to the levels of every format, and full scale."""
    bench = PhaseDdBench(dut, seed=11)
    await bench.start()
    rows = corner_rows(bench.generator, bench.lanes) + full_scale_rows(bench.generator, bench.lanes)
    await bench.run(rows)
    bench.finish()

    expected_ties = {(fmt, tie, axis) for fmt in FORMATS for tie in ties(fmt) for axis in range(2)}
    missing = expected_ties - bench.ties_decided
    assert not missing, f"ties never decided: {sorted(missing)}"
    missing = {(fmt, tie, axis, pol) for fmt, tie, axis in expected_ties for pol in range(POLS)}
    missing -= bench.ties_in_terms
    assert not missing, f"ties never in a DD term: {sorted(missing)}"
    assert bench.full_scale > 0, "no derotated value reached full scale"
    assert bench.terms_checked == len(rows), f"{bench.terms_checked} terms for {len(rows)} rows"


@cocotb.test()
async def RandomRows(dut):
    """Random symbols, phases, formats, tags and controls with gaps between rows."""
    bench = PhaseDdBench(dut, seed=23)
    await bench.start()
    rows = [random_row(bench.generator, bench.lanes) for _ in range(3000)]
    await bench.run(rows, gaps=0.15)
    bench.finish()
    pilots = sum(1 for row in rows if row.valid and row.reg_valid and row.grid)
    decided = sum(1 for row in rows if row.valid and row.reg_valid and not row.grid)
    dut._log.info("%d pilot and %d decided terms", pilots, decided)
    assert pilots > 100 and decided > 100, f"{pilots} pilot and {decided} decided terms"


@cocotb.test()
async def RefScaleSteps(dut):
    """REF_SCALE held and changed at random cycles, each term taking the value of its row's s_valid cycle."""
    bench = PhaseDdBench(dut, seed=37)
    await bench.start()
    rows = [random_row(bench.generator, bench.lanes) for _ in range(1500)]
    schedule = bench.schedule_rows(rows, gaps=0.3)
    scales = held_scales(bench.generator, len(schedule), 0.2)

    # the DD inputs of schedule entry n are driven SLICE_DELAY cycles after its slicer inputs
    changed_on_row = 0
    late_differs = 0
    early_differs = 0
    for index, row in enumerate(schedule):
        if row is None:
            continue
        cycle = index + SLICE_DELAY
        row.ref_scale = scales[cycle]
        if not (row.valid and row.reg_valid):
            continue
        term = row.expected_term()
        if scales[cycle] != scales[cycle - 1]:
            changed_on_row += 1
        if term_with_scale(row, scales[cycle - 1]) != term:
            late_differs += 1
        if term_with_scale(row, scales[cycle + 1]) != term:
            early_differs += 1

    bench.held_scales = scales
    await bench.run(rows, schedule=schedule)
    bench.finish()

    dut._log.info("%d terms with a new REF_SCALE in their own cycle, %d would differ with the value of the cycle "
                  "before and %d with that of the cycle after", changed_on_row, late_differs, early_differs)
    assert changed_on_row > 100 and late_differs > 100 and early_differs > 100, (
        f"{changed_on_row} terms on a change, {late_differs} and {early_differs} that tell the cycles apart")

