# =============================================================================
# test_timing_loop.py : timing recovery with its loop against the specification
# =============================================================================
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_test

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from pkdmodel import beat, channel  # noqa: E402
from pkdmodel.cond import CondControls, InputCond  # noqa: E402
from pkdmodel.timing import STEP_MAX, STEP_MIN, STEP_NOMINAL, TimingRec  # noqa: E402

CLOCK_NS = 3.0
RESET_CYCLES = 5
OUTPUT_DELAY = 10
INTEGRAL_DELAY = 18
LOCK_DELAY = 19
STEP_DELAY = 22
SETTLE_CYCLES = 4
SEQ_MANUAL = 7
MAX_REPORTED = 8


def saturate(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


# =============================================================================
# Loop arithmetic of the specification
# =============================================================================
class SpecLoop:
    """Detector, loop filter and lock indicator, one call per T/2 beat."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.lane_shift = lanes.bit_length() - 1
        self.previous = None
        self.limits = {"integral": 0, "out": 0}
        self.clear()

    def clear(self):
        self.smooth = 0
        self.integral = 0
        self.out = 0
        self.quad_average = 0
        self.power_average = 0
        self.lock = 0

    def sums(self, half_beat):
        error = quad = power = 0
        count = bin(half_beat.lane_valid).count("1")
        for index in range(count):
            lane = (half_beat.head_lane + index) % self.lanes
            on = (half_beat.i[:, lane, 0].astype(int), half_beat.q[:, lane, 0].astype(int))
            off = (half_beat.i[:, lane, 1].astype(int), half_beat.q[:, lane, 1].astype(int))
            if self.previous is None:
                last_on = last_off = (np.zeros(2, dtype=int), np.zeros(2, dtype=int))
            else:
                last_on, last_off = self.previous
            for pol in range(2):
                error += int((last_on[0][pol] - on[0][pol]) * last_off[0][pol]
                             + (last_on[1][pol] - on[1][pol]) * last_off[1][pol])
                on_energy = int(on[0][pol]) ** 2 + int(on[1][pol]) ** 2
                off_energy = int(off[0][pol]) ** 2 + int(off[1][pol]) ** 2
                quad += on_energy - off_energy
                power += on_energy + off_energy
            self.previous = (on, off)
        return error, quad, power

    def update(self, error, quad, power, kp_shift, ki_shift):
        self.smooth = self.smooth + error - (self.smooth >> 3)
        proportional = (self.smooth >> (3 + self.lane_shift)) >> kp_shift
        integral = self.integral + ((error << 16) >> ki_shift)
        self.integral = saturate(integral, 32)
        out = proportional + (self.integral >> 16)
        self.out = saturate(out, 16)
        self.limits["integral"] += int(integral != self.integral)
        self.limits["out"] += int(out != self.out)
        self.quad_average = self.quad_average + quad - (self.quad_average >> 10)
        self.power_average = self.power_average + power - (self.power_average >> 10)
        if 128 * self.quad_average > self.power_average:
            self.lock = 1
        elif 256 * self.quad_average < self.power_average:
            self.lock = 0


# =============================================================================
# Stimulus plan
# =============================================================================
@dataclass
class Segment:
    """A run of input beats, then idle cycles in which the controls change."""

    beats: int
    valid_fraction: float = 1.0
    enable: int = 1
    seq_state: int = SEQ_MANUAL
    kp_shift: int = 1
    ki_shift: int = 13
    restart: bool = False
    idle: int = 40


@dataclass
class Recording:
    beat_cycles: list = field(default_factory=list)
    outputs: list = field(default_factory=list)
    integral: dict = field(default_factory=dict)
    lock: dict = field(default_factory=dict)


# =============================================================================
# Environment
# =============================================================================
# Start time of this test's clock, in ps. The tests of a run share one
# simulation, so the time does not restart with each test.
CLOCK_START = [0]


def edge_count():
    """Rising edges since this test's clock started, one now included."""
    return (int(get_sim_time("ps")) - CLOCK_START[0]) // int(CLOCK_NS * 1000)


class Monitor(uvm_component):
    """Samples the outputs after every rising edge, keyed by the edge count."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.recording = ConfigDB().get(self, "", "RECORDING")

    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = edge_count()
            if not int(dut.aresetn.value):
                continue
            if int(dut.m_valid.value):
                self.recording.outputs.append((cycle, int(dut.m_data.value), int(dut.m_lane_valid.value),
                                               int(dut.m_head_lane.value)))
            value = int(dut.tim_integral.value)
            self.recording.integral[cycle] = value - (1 << 16) if value & 0x8000 else value
            self.recording.lock[cycle] = int(dut.tim_lock.value)


class TimingEnv(uvm_env):
    def build_phase(self):
        self.monitor = Monitor("monitor", self)


class TimingLoopTest(uvm_test):
    """Drives conditioned beats of a channel and checks every T/2 beat, the
    integrator and the lock bit, cycle by cycle, against the loop arithmetic of
    the specification run around the bit-true NCO, interpolator and gearbox."""

    seed = 1
    ppm = 100.0
    start_offset = 0.25
    idle_data = False

    def segments(self):
        return [Segment(beats=2400)]

    def build_phase(self):
        self.dut = cocotb.top
        self.lanes = len(self.dut.s_data) // 80
        self.recording = Recording()
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "RECORDING", self.recording)
        self.env = TimingEnv("env", self)

    def channel_beats(self):
        # enough symbols for every beat of the plan, with the pulse tails
        beats = sum(segment.beats for segment in self.segments())
        symbols = int(beats * 15 * self.lanes / 16 * 1.01) + 4 * channel.PULSE_SPAN
        config = channel.ChannelConfig(fmt=2, p=32, m=32, symbols=symbols, seed=self.seed, snr_db=24.0,
                                       timing_offset=15.0 / 16.0 + self.start_offset, ppm=self.ppm,
                                       lanes=self.lanes, random_jones=True, linewidth_ts=1e-5)
        cond = InputCond(self.lanes)
        return [cond.step(in_beat, CondControls()) for in_beat in channel.generate(config).beats]

    def apply_controls(self, segment):
        dut = self.dut
        dut.tim_enable.value = segment.enable
        dut.seq_state.value = segment.seq_state
        dut.tim_kp_shift.value = segment.kp_shift
        dut.tim_ki_shift.value = segment.ki_shift

    async def run_phase(self):
        self.raise_objection()
        dut = self.dut
        rng = np.random.default_rng(self.seed)
        self.cond_beats = self.channel_beats()
        dut.aresetn.value = 0
        dut.s_valid.value = 0
        dut.s_data.value = 0
        dut.tim_step.value = STEP_NOMINAL
        dut.seq_restart.value = 0
        self.apply_controls(Segment(beats=0, enable=0))
        CLOCK_START[0] = int(get_sim_time("ps"))
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        dut.aresetn.value = 1

        # A beat driven after edge n is the input of cycle n, whose values the
        # monitor keys with n, so the output delays of the specification apply.
        self.plan = []
        sent = 0
        for segment in self.segments():
            await FallingEdge(dut.clk)
            self.apply_controls(segment)
            if segment.restart:
                dut.seq_restart.value = 1
                await FallingEdge(dut.clk)
                dut.seq_restart.value = 0
            # A cleared loop output reaches the NCO three cycles after the
            # clear, so the first beat waits until then.
            for _ in range(SETTLE_CYCLES):
                await FallingEdge(dut.clk)
            self.plan.append((edge_count(), segment))
            done = 0
            while done < segment.beats and sent < len(self.cond_beats):
                valid = rng.random() < segment.valid_fraction
                if valid:
                    dut.s_valid.value = 1
                    dut.s_data.value = self.cond_beats[sent].pack()
                    self.recording.beat_cycles.append(edge_count())
                    sent += 1
                    done += 1
                else:
                    dut.s_valid.value = 0
                    if self.idle_data:
                        dut.s_data.value = int.from_bytes(rng.bytes(len(dut.s_data) // 8), "little")
                await FallingEdge(dut.clk)
            dut.s_valid.value = 0
            for _ in range(segment.idle):
                await FallingEdge(dut.clk)
        self.drop_objection()

    # -------------------------------------------------------------------------
    # Check
    # -------------------------------------------------------------------------
    def segment_at(self, cycle):
        chosen = self.plan[0][1]
        for start, segment in self.plan:
            if start <= cycle:
                chosen = segment
        return chosen

    @staticmethod
    def runs(segment):
        return segment.enable == 1 if segment.seq_state == SEQ_MANUAL else True

    def check_phase(self):
        recording = self.recording
        errors = []
        timing = TimingRec(self.lanes)
        loop = SpecLoop(self.lanes)
        results = []
        checked = 0
        step_limited = 0
        previous_segment = None
        for number, cycle in enumerate(recording.beat_cycles):
            segment = self.segment_at(cycle)
            runs = self.runs(segment)
            if segment is not previous_segment:
                # The controls change only while the input is idle and the
                # loop holds the previous segment's last result.
                if not runs or segment.restart or (previous_segment is not None
                                                   and not self.runs(previous_segment)):
                    loop.clear()
                    results = []
                previous_segment = segment

            # step of this beat, from the newest result at least STEP_DELAY cycles old
            if runs:
                out = 0
                for source_cycle, value in results:
                    if source_cycle + STEP_DELAY <= cycle:
                        out = value
                step = min(max(STEP_NOMINAL + out, STEP_MIN), STEP_MAX)
                step_limited += int(step != STEP_NOMINAL + out)
            else:
                step = STEP_NOMINAL
            half_beat = timing.step(self.cond_beats[number], step)
            sums = loop.sums(half_beat)
            if runs:
                loop.update(*sums, segment.kp_shift, segment.ki_shift)
                results.append((cycle, loop.out))

            # T/2 beat
            if number >= len(recording.outputs):
                errors.append(f"beat {number}: no output")
                break
            got_cycle, got_data, got_lanes, got_head = recording.outputs[number]
            if got_cycle != cycle + OUTPUT_DELAY:
                errors.append(f"beat {number}: output in cycle {got_cycle}, expected {cycle + OUTPUT_DELAY}")
            elif (got_data, got_lanes, got_head) != (half_beat.pack(), half_beat.lane_valid, half_beat.head_lane):
                errors.append(f"beat {number}: T/2 beat differs, lane_valid {got_lanes:#x} against "
                              f"{half_beat.lane_valid:#x}")

            # integrator and lock after this beat, zero while the loop is off
            got = recording.integral.get(cycle + INTEGRAL_DELAY)
            if got != loop.integral >> 16:
                errors.append(f"beat {number}: INTEGRAL {got}, expected {loop.integral >> 16}")
            got = recording.lock.get(cycle + LOCK_DELAY)
            if got != loop.lock:
                errors.append(f"beat {number}: lock {got}, expected {loop.lock}")
            checked += 1
            if len(errors) >= MAX_REPORTED:
                break

        locked = sum(recording.lock.values())
        self.limits = dict(loop.limits, step=step_limited)
        self.logger.info(f"{len(recording.beat_cycles)} beats and {len(recording.outputs)} outputs checked, "
                         f"lock high in {locked} cycles; final INTEGRAL {loop.integral >> 16}, lock {loop.lock}; "
                         f"beats at a limit {self.limits}")
        for text in errors:
            self.logger.error(text)
        planned = sum(segment.beats for segment in self.segments())
        assert len(recording.beat_cycles) == planned, f"{len(recording.beat_cycles)} beats sent, {planned} planned"
        assert checked == len(recording.beat_cycles), "not every beat was checked"
        assert not errors, f"{len(errors)} errors"


# =============================================================================
# Cases
# =============================================================================
@pyuvm.test()
class DefaultGains(TimingLoopTest):
    """Reset gains, a beat in every cycle, +100 ppm from a quarter symbol."""

    seed = 11


@pyuvm.test()
class GapsInInput(TimingLoopTest):
    """Beats in 70 % of cycles, so the loop delay in beats varies."""

    seed = 12
    ppm = -100.0

    def segments(self):
        return [Segment(beats=2400, valid_fraction=0.7)]


@pyuvm.test()
class GapsWithIdleData(TimingLoopTest):
    """Beats in 70 % of cycles with random data in the idle cycles, which no
    output may follow."""

    seed = 15
    idle_data = True

    def segments(self):
        return [Segment(beats=600, valid_fraction=0.7)]


@pyuvm.test()
class SaturatedGains(TimingLoopTest):
    """Shifts of 0 drive the integrator, the output and the step into their limits."""

    seed = 13

    def segments(self):
        return [Segment(beats=600, kp_shift=0, ki_shift=0)]

    def check_phase(self):
        super().check_phase()
        missed = [name for name, count in self.limits.items() if count == 0]
        assert not missed, f"no beat reached the limit of {missed}"


@pyuvm.test()
class EnableRestartAndSequencer(TimingLoopTest):
    """The loop off, on, restarted, off, and run by a sequencer state with ENABLE low."""

    seed = 14

    def segments(self):
        return [
            Segment(beats=300, enable=0),
            Segment(beats=800),
            Segment(beats=500, restart=True),
            Segment(beats=300, enable=0),
            Segment(beats=800, enable=0, seq_state=0),
        ]
