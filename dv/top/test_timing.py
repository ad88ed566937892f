# =============================================================================
# test_timing.py : Gardner timing loop at the top level
# =============================================================================
from dataclasses import dataclass

import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge

from top.rx_env import TrafficTest, default_controls, whole_superframes
from top.stream_check import lane_run_errors
from top.top_settings import load_inverse, n0_at, pn_var_at, rotation
from pkdmodel import channel, frame, regs
from pkdmodel.beat import Settings
from pkdmodel.timing import STEP_NOMINAL

TRAINING = 64

# Fixed polarization rotation, undone by the taps loaded at the centre tap
ROTATION = rotation(0.7, -0.4)


@dataclass
class Reading:
    beats: int
    symbols: float
    integral: int
    lock: bool
    expected: float


# =============================================================================
# Base test
# =============================================================================
class TimingLoopTest(TrafficTest):
    """The loop enabled in MANUAL at the reset gains, from TIM_STEP at 16/15.

    The channel starts a quarter symbol away from the symbol centres, and the
    taps undo its rotation at the centre tap, so only the loop must move for
    the block to lock. TIM_STATUS is read every poll_symbols symbols. From
    settle_symbols on, INTEGRAL must lie within tolerance step LSBs of the
    channel's true step less TIM_STEP and LOCK must be set. Every whole
    superframe delivered after that point must keep the lane rule, carry
    L - 64 symbols, follow the previous one in the channel, and give hard
    decisions of which at most max_bit_error_ratio differ from the transmitted
    data bits. A lost or repeated symbol would make about half of them differ.
    """

    frame = Settings(format=1, p=32, m=32, k=2, pn_var=pn_var_at(1e-5))
    snr_db = 24.0
    linewidth = 1e-5
    ppm = 0.0
    ppm_drift = 0.0
    start_offset = 0.25
    symbols = 26_000
    ready_fraction = 1.0
    backpressure = False
    compare_output = False
    settle_symbols = 12_000
    tolerance = 40
    min_checked_superframes = 6
    max_bit_error_ratio = 1e-4
    poll_symbols = 480
    drain_cycles = 1200
    max_cycles = 400_000

    def channel_config(self):
        config = super().channel_config()
        config.timing_offset = 15.0 / 16.0 + self.start_offset
        config.ppm = self.ppm
        config.ppm_drift = self.ppm_drift
        config.linewidth_ts = self.linewidth
        config.jones = ROTATION
        return config

    def controls(self):
        return default_controls(tim_step=STEP_NOMINAL, n0_default=n0_at(self.snr_db))

    async def load_rotation(self):
        await load_inverse(self, ROTATION)

    def expected_integral(self, beats):
        """True step less TIM_STEP for the input beat count, in step LSBs."""
        sample = beats * 2 * self.lanes
        ppm = float(channel.ppm_at_sample(self.traffic_output.config, sample))
        return 2**22 * 16.0 / 15.0 / (1.0 + ppm * 1e-6) - STEP_NOMINAL

    def loop_word(self):
        return regs.tim_loop_word(1)

    async def run_phase(self):
        self.raise_objection()
        await self.begin(self.controls())
        await self.load_rotation()
        self.idle_status = await self.read("TIM_STATUS")
        await self.write("TIM_LOOP", self.loop_word())
        self.traffic_output = channel.generate(self.channel_config())
        self.readings = []
        self.send(self.traffic_output.beats)
        await self.poll_status()
        await self.cycles(self.drain_cycles)
        self.sync_status = await self.read("SYNC_STATUS")
        self.lof_count = await self.read("LOF_COUNT")
        self.drop_objection()

    async def poll_status(self):
        total = len(self.traffic_output.beats)
        symbols_per_beat = 15.0 * self.lanes / 16.0
        poll_beats = max(1, round(self.poll_symbols / symbols_per_beat))
        next_poll = poll_beats
        while len(self.env.input.accepted) < total:
            await RisingEdge(self.dut.clk)
            beats = len(self.env.input.accepted)
            if beats < next_poll:
                continue
            status = await self.read("TIM_STATUS")
            self.readings.append(Reading(beats, beats * symbols_per_beat, regs.tim_integral(status),
                                         bool(status & 1), self.expected_integral(beats)))
            next_poll = beats + poll_beats

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_phase(self):
        super().check_phase()
        assert self.idle_status == 0, f"TIM_STATUS {self.idle_status:#x} before the loop was enabled"
        self.check_settling()
        assert self.sync_status & 0x3 == 2, f"SYNC_STATUS {self.sync_status:#x} at the end, expected lock"
        self.check_superframes()

    def check_settling(self):
        readings = self.readings
        assert readings, "no TIM_STATUS reading"
        errors = [reading.integral - reading.expected for reading in readings]
        outside = [reading.symbols for reading, error in zip(readings, errors) if abs(error) > self.tolerance]
        settled_from = max(outside, default=0.0)
        unlocked = [reading.symbols for reading in readings if not reading.lock]
        locked_from = max(unlocked, default=0.0)
        late = [error for reading, error in zip(readings, errors) if reading.symbols >= self.settle_symbols]
        self.logger.info(
            f"{len(readings)} readings; INTEGRAL within {self.tolerance} LSB from symbol {settled_from:.0f}, "
            f"LOCK from symbol {locked_from:.0f}; after symbol {self.settle_symbols} the error is "
            f"{min(late, default=0):.1f} to {max(late, default=0):.1f} LSB; last reading {readings[-1]}")
        self.logger.info("INTEGRAL against the true step by symbol: " + ", ".join(
            f"{reading.symbols:.0f} {reading.integral} {reading.expected:.0f}{'' if reading.lock else ' unlocked'}"
            for reading in readings[::8]))
        assert late, f"no reading after symbol {self.settle_symbols}"
        assert settled_from < self.settle_symbols, (
            f"INTEGRAL outside {self.tolerance} LSB of the true step at symbol {settled_from:.0f}")
        assert locked_from < self.settle_symbols, f"LOCK low at symbol {locked_from:.0f}"

    def check_superframes(self):
        settings = self.frame
        length = settings.m * settings.p
        output = self.traffic_output
        layout = frame.FrameLayout(settings.p, settings.m)
        data = layout.kinds()[TRAINING:] == frame.KIND_DATA
        width = 2 * (settings.format + 1)
        starts = [start for start in np.flatnonzero(output.positions == 0) if start + length <= self.symbols]

        checked = []
        wrong_by_superframe = []
        wrong_bits = 0
        total_bits = 0
        for beats in whole_superframes(self.env.output.received):
            llr_beats = [entry.llr_beat for entry in beats]
            errors = lane_run_errors(llr_beats, self.lanes)
            assert not errors, f"superframe from cycle {beats[0].cycle}: {errors[:3]}"
            llrs = []
            for llr_beat in llr_beats:
                for lane in range(self.lanes):
                    if (llr_beat.tuser.lane_valid >> lane) & 1:
                        llrs.append(llr_beat.llr[:, lane, :width])
            assert len(llrs) == length - TRAINING, f"superframe of {len(llrs)} symbols, expected {length - TRAINING}"
            bits = (np.stack(llrs, axis=1) < 0).astype(int)

            # the channel superframe that the decisions agree with best
            best = None
            for start in starts:
                span = slice(start + TRAINING, start + length)
                wrong = sum(np.count_nonzero(bits[pol][data] != output.labels[pol][span][data][:, :width])
                            for pol in range(2))
                if best is None or wrong < best[1]:
                    best = (start, wrong)
            if best is None or best[0] < self.settle_symbols:
                continue
            checked.append(best[0])
            wrong_by_superframe.append(best[1])
            wrong_bits += best[1]
            total_bits += 2 * np.count_nonzero(data) * width

        self.logger.info(f"{len(checked)} superframes after symbol {self.settle_symbols}, "
                         f"channel starts {[int(start) for start in checked]}, {wrong_bits} of {total_bits} "
                         f"bits differ, by superframe {wrong_by_superframe}")
        assert len(checked) >= self.min_checked_superframes, (
            f"{len(checked)} superframes checked, {self.min_checked_superframes} needed")
        gaps = set(np.diff(checked).tolist())
        assert gaps <= {length}, f"delivered superframes are not consecutive in the channel: {checked}"
        assert wrong_bits <= self.max_bit_error_ratio * total_bits, (
            f"{wrong_bits} of {total_bits} data bits differ from the channel's")
        assert self.lof_count == 0, f"LOF_COUNT {self.lof_count}, the loop slipped a symbol"


# =============================================================================
# Constant offsets
# =============================================================================
@pyuvm.test()
class LoopMinus100ppm(TimingLoopTest):
    seed = 301
    ppm = -100.0


@pyuvm.test()
class LoopNominal(TimingLoopTest):
    seed = 302
    ppm = 0.0


@pyuvm.test()
class LoopPlus100ppm(TimingLoopTest):
    seed = 303
    ppm = 100.0


# =============================================================================
# Drift
# =============================================================================
@pyuvm.test()
class LoopDrift(TimingLoopTest):
    """The offset moves from -100 ppm to about +97 ppm over the stream.

    Under a drift the proportional path carries part of the correction, so
    INTEGRAL trails the true step by about 100 LSB here and the tolerance is
    wider.
    """

    seed = 304
    ppm = -100.0
    ppm_drift = 58.0
    symbols = 34_000
    tolerance = 140



# =============================================================================
# Lock indicator
# =============================================================================
@pyuvm.test()
class LockIndicatorOpenLoop(TimingLoopTest):
    """Shifts of 31 leave the loop running but unable to correct, so the
    samples slide through a whole symbol at +40 ppm. LOCK must be set while
    half 0 lies near the symbol centres and clear while half 1 does. The
    channel timing is taken 2,000 symbols back, which covers the lag of the
    lock averages.
    """

    seed = 305
    ppm = 40.0
    start_offset = 0.0
    symbols = 34_000
    lag_symbols = 2_000
    min_readings = 3

    def loop_word(self):
        return regs.tim_loop_word(1, kp_shift=31, ki_shift=31)

    def timing_error(self, symbols):
        """Lateness of half 0 behind the symbol centre, in symbols from -0.5 to 0.5."""
        late = self.start_offset + (symbols - self.lag_symbols) * self.ppm * 1e-6
        return (late + 0.5) % 1.0 - 0.5

    def check_phase(self):
        assert self.idle_status == 0, f"TIM_STATUS {self.idle_status:#x} before the loop was enabled"
        usable = [reading for reading in self.readings if reading.symbols >= 2 * self.lag_symbols]
        centred = [reading for reading in usable if abs(self.timing_error(reading.symbols)) <= 0.1]
        between = [reading for reading in usable if abs(self.timing_error(reading.symbols)) >= 0.35]
        self.logger.info(
            f"{len(centred)} readings near the centres, {sum(r.lock for r in centred)} locked; "
            f"{len(between)} near the midpoints, {sum(r.lock for r in between)} locked; INTEGRAL "
            f"{min(r.integral for r in usable)} to {max(r.integral for r in usable)}")
        assert len(centred) >= self.min_readings and len(between) >= self.min_readings, "too few readings"
        assert all(reading.lock for reading in centred), "LOCK low with half 0 on the symbol centres"
        assert not any(reading.lock for reading in between), "LOCK high with half 1 on the symbol centres"
