# =============================================================================
# test_phase_out.py : phase output rows and DD terms against the models
# =============================================================================
import math
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "phase_dd"))

from pkdmodel.beat import POLS, Settings, SymBeat, Tag, pack_complex, pack_phases  # noqa: E402
from pkdmodel.em import EmRow  # noqa: E402
from pkdmodel.frame import FIXED_LEVELS  # noqa: E402
from pkdmodel.phase_out import PhaseOutModel  # noqa: E402
from phase_dd_model import dd_errors, held_scales, pack_errors  # noqa: E402

CLOCK_NS = 3.0
RESET_CYCLES = 4
SYM_LIMIT = 2047
REG_W = 360
# m_valid 18 cycles after the s_valid of the look-ahead row
OUT_DELAY = 18
# m_dd_valid six cycles after the row's m_valid
DD_DELAY = 6
MAX_REPORTED = 8


def lanes_of(dut):
    return len(dut.s_data) // 48


# =============================================================================
# Stimulus
# =============================================================================
class Stream:
    """EM rows of one lock generation, with a slowly turning carrier phase."""

    def __init__(self, generator, lanes, fmt, gen):
        self.generator = generator
        self.lanes = lanes
        self.fmt = fmt
        self.gen = gen
        self.theta = [generator.getrandbits(16) for _ in range(POLS)]

    def point(self):
        positive = FIXED_LEVELS[self.fmt]
        level = self.generator.choice(positive)
        return level if self.generator.random() < 0.5 else -level

    def symbol(self, theta):
        if self.generator.random() < 0.2:
            return self.generator.randint(-SYM_LIMIT - 1, SYM_LIMIT), self.generator.randint(-SYM_LIMIT - 1, SYM_LIMIT)
        value = complex(self.point() + self.generator.gauss(0, 40), self.point() + self.generator.gauss(0, 40))
        value *= complex(math.cos(2 * math.pi * theta / 65536), math.sin(2 * math.pi * theta / 65536))
        clip = lambda part: max(-SYM_LIMIT - 1, min(SYM_LIMIT, int(round(part))))  # noqa: E731
        return clip(value.real), clip(value.imag)

    def row(self):
        generator = self.generator
        lanes = self.lanes
        phase = np.zeros((POLS, lanes), dtype=np.int64)
        real = np.zeros((POLS, lanes), dtype=np.int64)
        imag = np.zeros((POLS, lanes), dtype=np.int64)
        for pol in range(POLS):
            for lane in range(lanes):
                self.theta[pol] = (self.theta[pol] + generator.randint(-1500, 1500)) & 0xFFFF
                phase[pol, lane] = self.theta[pol]
                real[pol, lane], imag[pol, lane] = self.symbol(self.theta[pol])
        grid = int(generator.random() < 0.3)
        tag = Tag(lane_valid=(1 << lanes) - 1, sync=1, train_mask=generator.getrandbits(16),
                  train_index=generator.getrandbits(6), grid=grid,
                  grid_lane=generator.randrange(lanes) if grid else generator.randrange(lanes),
                  grid_sym_x=generator.getrandbits(2), grid_sym_y=generator.getrandbits(2),
                  block_ofs=generator.getrandbits(8), block_seq=generator.getrandbits(10), epoch=0, gen=self.gen)
        beat = SymBeat(real, imag, tag.lane_valid, 0, tag)
        return EmRow(beat, phase, generator.getrandbits(24))


def dd_term(phase_row, regressor, reg_phase, hypothesis, scale, lanes):
    tag = phase_row.tag
    lane = tag.grid_lane if tag.grid else lanes - 1
    beat = phase_row.beat
    symbols = [(int(beat.i[pol, lane]), int(beat.q[pol, lane])) for pol in range(POLS)]
    decisions = [(int(phase_row.decision_i[pol, lane]), int(phase_row.decision_q[pol, lane])) for pol in range(POLS)]
    phases = [int(phase_row.phase[pol, lane]) for pol in range(POLS)]
    frame = dd_errors(symbols, decisions, phases, reg_phase, tag.grid, (tag.grid_sym_x, tag.grid_sym_y), hypothesis,
                      scale)
    return pack_errors(frame), tag.grid, regressor


# =============================================================================
# Bench
# =============================================================================
class PhaseOutBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.lanes = lanes_of(dut)
        self.generator = random.Random(seed)
        self.model = PhaseOutModel(self.lanes)
        self.mismatches = []
        self.rows_checked = 0
        self.terms_checked = 0
        self.changed_on_row = 0
        self.late_differs = 0
        self.early_differs = 0

    async def start(self, banks):
        self.banks = banks
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.cfg_bank0.value = banks[0].pack()
        dut.cfg_bank1.value = banks[1].pack()
        dut.aresetn.value = 0
        for _ in range(RESET_CYCLES):
            self.idle_inputs()
            dut.dd_ref_scale.value = self.generator.getrandbits(6)
            await FallingEdge(dut.clk)

    def idle_inputs(self):
        dut = self.dut
        generator = self.generator
        dut.s_valid.value = 0
        dut.s_data.value = generator.getrandbits(len(dut.s_data))
        dut.s_tag.value = generator.getrandbits(len(dut.s_tag))
        dut.s_phase.value = generator.getrandbits(len(dut.s_phase))
        dut.s_llr_scale.value = generator.getrandbits(24)
        dut.s_reg_valid.value = generator.getrandbits(1)
        dut.s_regressor.value = generator.getrandbits(REG_W)
        dut.s_reg_phase.value = generator.getrandbits(16)

    def drive_row(self, row):
        dut = self.dut
        em_row, reg_valid, regressor, reg_phase = row
        dut.s_valid.value = 1
        dut.s_data.value = em_row.beat.pack()
        dut.s_tag.value = em_row.tag.pack()
        dut.s_phase.value = pack_phases(em_row.phase)
        dut.s_llr_scale.value = em_row.llr_scale
        dut.s_reg_valid.value = reg_valid
        dut.s_regressor.value = regressor
        dut.s_reg_phase.value = reg_phase

    def read(self, name):
        value = getattr(self.dut, name).value
        if not value.is_resolvable:
            return None
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)

    def report(self, cycle, text):
        self.mismatches.append(f"cycle {cycle}: {text}")

    def check_row(self, cycle, expected):
        phase_row, due, reg_valid, regressor, reg_phase = expected
        if cycle != due:
            self.report(cycle, f"row left at m_valid, expected in cycle {due}")
        seen = {name: self.read(name) for name in ("m_data", "m_phase", "m_decision", "m_tag", "m_llr_scale")}
        wanted = {
            "m_data": phase_row.beat.pack(),
            "m_phase": pack_phases(phase_row.phase),
            "m_decision": pack_complex(phase_row.decision_i, phase_row.decision_q, 12),
            "m_tag": phase_row.tag.pack(),
            "m_llr_scale": phase_row.llr_scale,
        }
        differ = [name for name in wanted if seen[name] != wanted[name]]
        if differ:
            self.report(cycle, f"row {self.rows_checked} differs in {', '.join(differ)}")
        self.rows_checked += 1
        if not reg_valid:
            return None

        # REF_SCALE and the hypothesis are those of the m_valid cycle
        scale = self.scales[cycle]
        term = dd_term(phase_row, regressor, reg_phase, self.hypothesis, scale, self.lanes)
        if scale != self.scales[cycle - 1]:
            self.changed_on_row += 1
        if dd_term(phase_row, regressor, reg_phase, self.hypothesis, self.scales[cycle - 1], self.lanes) != term:
            self.late_differs += 1
        if dd_term(phase_row, regressor, reg_phase, self.hypothesis, self.scales[cycle + 1], self.lanes) != term:
            self.early_differs += 1
        return term

    def check_term(self, cycle, term, last_term):
        valid = self.read("m_dd_valid")
        if valid != int(term is not None):
            self.report(cycle, f"m_dd_valid {valid}, expected {int(term is not None)}")
        if term is not None:
            last_term = term
            self.terms_checked += 1
        if last_term is None:
            return last_term
        seen = (self.read("m_dd_error"), self.read("m_dd_pilot"), self.read("m_dd_regressor"))
        if seen != last_term:
            self.report(cycle, f"DD error 0x{seen[0] or 0:016x} pilot {seen[1]}, expected 0x{last_term[0]:016x} "
                               f"pilot {last_term[1]}, regressor {'equal' if seen[2] == last_term[2] else 'differs'}")
        return last_term

    async def run(self, rows, gaps, change_rate, hypothesis):
        """Rows with empty cycles at the given rate, REF_SCALE changing at random cycles."""
        schedule = []
        for row in rows:
            while self.generator.random() < gaps:
                schedule.append(None)
            schedule.append(row)
        ahead = -(-15 // self.lanes)
        schedule += [None] * (OUT_DELAY + DD_DELAY + 4)
        self.scales = held_scales(self.generator, len(schedule) + 1, change_rate)
        self.hypothesis = hypothesis
        self.dut.sync_hypothesis.value = hypothesis
        self.dut.aresetn.value = 1

        leaving = deque()
        terms = {}
        reg_of_row = []
        last_term = None
        for cycle in range(len(schedule)):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if self.read("m_valid"):
                if leaving:
                    term = self.check_row(cycle, leaving.popleft())
                    if term is not None:
                        terms[cycle + DD_DELAY] = term
                else:
                    self.report(cycle, "m_valid without a row")
            last_term = self.check_term(cycle, terms.pop(cycle, None), last_term)

            await FallingEdge(self.dut.clk)
            self.dut.dd_ref_scale.value = self.scales[cycle]
            row = schedule[cycle]
            if row is None:
                self.idle_inputs()
                continue
            self.drive_row(row)
            reg_of_row.append(row[1:])
            for phase_row in self.model.row(row[0], self.banks):
                reg_valid, regressor, reg_phase = reg_of_row[self.rows_checked + len(leaving)]
                leaving.append((phase_row, cycle + OUT_DELAY, reg_valid, regressor, reg_phase))

        held = len(reg_of_row) - self.rows_checked
        if leaving or terms or held != ahead:
            self.report(len(schedule), f"{len(leaving)} rows and {len(terms)} terms still due, {held} rows held, "
                                       f"expected {ahead}")

    def finish(self):
        self.dut._log.info("%d rows and %d DD terms checked, %d terms with a new REF_SCALE in their m_valid cycle, "
                           "%d would differ with the value of the cycle before and %d with that of the cycle after",
                           self.rows_checked, self.terms_checked, self.changed_on_row, self.late_differs,
                           self.early_differs)
        assert not self.mismatches, f"{len(self.mismatches)} mismatches, first {self.mismatches[:MAX_REPORTED]}"
        assert self.changed_on_row > 100 and self.late_differs > 100 and self.early_differs > 100, (
            f"{self.changed_on_row} terms on a change, {self.late_differs} and {self.early_differs} that tell the "
            f"cycles apart")


def random_rows(generator, lanes, count, fmt, gen):
    stream = Stream(generator, lanes, fmt, gen)
    return [(stream.row(), int(generator.random() < 0.85), generator.getrandbits(REG_W), generator.getrandbits(16))
            for _ in range(count)]


def random_banks(generator, fmt):
    active = Settings(format=fmt, ma_len=generator.randrange(32))
    other = Settings(format=generator.randrange(4), ma_len=generator.randrange(32))
    return [active, other]


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def RefScaleSteps(dut):
    """REF_SCALE held and changed at random cycles, rows with gaps, every term against the scale at m_valid."""
    bench = PhaseOutBench(dut, seed=41)
    fmt = 2
    await bench.start(random_banks(bench.generator, fmt))
    rows = random_rows(bench.generator, bench.lanes, 1500, fmt, gen=3)
    await bench.run(rows, gaps=0.3, change_rate=0.2, hypothesis=bench.generator.getrandbits(2))
    bench.finish()


@cocotb.test()
async def RefScaleBackToBack(dut):
    """Rows back to back, REF_SCALE changing in about half the cycles, swap and conjugation set."""
    bench = PhaseOutBench(dut, seed=43)
    fmt = 3
    await bench.start(random_banks(bench.generator, fmt))
    rows = random_rows(bench.generator, bench.lanes, 1500, fmt, gen=5)
    await bench.run(rows, gaps=0.0, change_rate=0.5, hypothesis=3)
    bench.finish()
