# =============================================================================
# test_acquisition.py : acquisition loops against the chain model
# =============================================================================
from dataclasses import dataclass, replace

import cocotb
import numpy as np
import pyuvm

from top.rx_env import TrafficTest, default_controls, whole_superframes
from top.stream_check import lane_run_errors
from top.top_settings import (ACQUIRE, ALIAS, LOOP, STEP_ALIAS, STEP_DOWN, TURN, freq_ctrl_word, load_inverse,
                              n0_at, pn_var_at, rotation, signed, step_of, wrapped_error)
from pkdmodel import channel, regs
from pkdmodel.beat import Settings
from pkdmodel.timing import STEP_NOMINAL

PULL_IN_LSB = 30
STATUS_WINDOW_CYCLES = 80

# Fixed polarization rotation, undone at the centre tap
ANGLE = 0.7
RETARDANCE = -0.4
ROTATION = rotation(ANGLE, RETARDANCE)


@dataclass
class StatusRead:
    cycle: int
    value: int


# =============================================================================
# Base test
# =============================================================================
class AcquisitionTest(TrafficTest):
    """Taps undo the channel rotation, and the loops under test are enabled in MANUAL.

    Every LLR of the output must equal the chain model, which runs the loops
    bit-true from the cycles in which the input beats were accepted.
    """

    frame = Settings(format=1, p=32, m=32, k=2, pn_var=pn_var_at(1e-5))
    snr_db = 24.0
    linewidth = 1e-5
    symbols = 20_000
    ready_fraction = 1.0
    backpressure = False
    min_superframes = 4
    poll_cycles = 400
    max_cycles = 400_000
    input_idle_fraction = 0.0
    status_register = None

    def channel_config(self):
        config = super().channel_config()
        config.linewidth_ts = self.linewidth
        config.jones = ROTATION
        return config

    def controls(self):
        return default_controls(n0_default=n0_at(self.snr_db))

    async def load_rotation(self):
        await load_inverse(self, ROTATION)

    async def enable_loops(self):
        pass

    async def write_controls(self, name, word, **changes):
        """Write a loop register and give the model the same change of controls."""
        await self.write(name, word)
        self.live_controls = replace(self.live_controls, **changes)
        self.env.scoreboard.mark("controls", replace(self.live_controls))

    def pause_input(self):
        """Idle input cycles at random, so that the loops see beats apart by more than a cycle."""
        if self.input_idle_fraction > 0.0:
            rng = np.random.default_rng(self.seed + 2000)
            fraction = self.input_idle_fraction

            def pauses():
                while True:
                    yield bool(rng.random() < fraction)

            self.env.input.source.set_pause_generator(pauses())

    async def poll(self):
        """The status register of the loop under test, read every poll_cycles while the input flows."""
        while self.polling:
            value = await self.read(self.status_register)
            self.status_reads.append(StatusRead(self.env.counter.count, value))
            await self.cycles(self.poll_cycles)

    async def run_phase(self):
        self.raise_objection()
        await self.begin(self.controls())
        await self.load_rotation()
        self.idle_status = await self.read(self.status_register)
        await self.enable_loops()
        self.status_reads = []
        self.traffic_output = channel.generate(self.channel_config())
        self.pause_input()
        self.polling = True
        poller = cocotb.start_soon(self.poll())
        self.send(self.traffic_output.beats)
        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)
        self.polling = False
        await poller
        await self.final_reads()
        self.drop_objection()

    async def final_reads(self):
        self.final_status = await self.read(self.status_register)

    def model(self):
        scoreboard = self.env.scoreboard
        return scoreboard.chain if scoreboard.chain is not None else scoreboard.run_model()

    def check_lane_rule(self):
        count = 0
        for beats in whole_superframes(self.env.output.received):
            errors = lane_run_errors([entry.llr_beat for entry in beats], self.lanes)
            assert not errors, f"superframe from cycle {beats[0].cycle}: {errors[:3]}"
            count += 1
        assert count >= self.min_superframes, f"{count} whole superframes, {self.min_superframes} needed"
        self.logger.info(f"lane rule held over {count} whole superframes")


# =============================================================================
# Timing loop
# =============================================================================
class TimingAcquisition(AcquisitionTest):
    """Gardner loop from TIM_STEP at 16/15 and a quarter symbol off the centres."""

    ppm = 0.0
    start_offset = 0.25
    status_register = "TIM_STATUS"

    def channel_config(self):
        config = super().channel_config()
        config.timing_offset = 15.0 / 16.0 + self.start_offset
        config.ppm = self.ppm
        return config

    def controls(self):
        return default_controls(tim_step=STEP_NOMINAL, n0_default=n0_at(self.snr_db))

    async def enable_loops(self):
        await self.write_controls("TIM_LOOP", regs.tim_loop_word(1), tim_enable=True)

    def true_integral(self):
        return 2**22 * 16.0 / 15.0 / (1.0 + self.ppm * 1e-6) - STEP_NOMINAL

    def check_phase(self):
        assert self.idle_status == 0, f"TIM_STATUS {self.idle_status:#x} before the loop was enabled"
        chain = self.model()
        readings = chain.tim_loop.readings
        assert readings, "the model loop made no update"
        self.check_status(readings)
        self.check_lane_rule()
        self.report_figures(readings)

    def check_status(self, readings):
        cycles = np.array([reading.cycle for reading in readings])
        words = [(reading.integral & 0xFFFF) << 16 | int(reading.lock) for reading in readings]
        mismatches = []
        for read in self.status_reads:
            # a read sees the update of a beat accepted some cycles before it
            low = np.searchsorted(cycles, read.cycle - STATUS_WINDOW_CYCLES)
            high = np.searchsorted(cycles, read.cycle, side="right")
            allowed = set(words[low:high]) | ({0} if low == 0 else set())
            if high > low and read.value not in allowed:
                mismatches.append(f"cycle {read.cycle}: TIM_STATUS {read.value:#010x}, model "
                                  f"{sorted(hex(word) for word in allowed)[:4]}")
        self.logger.info(f"{len(self.status_reads)} TIM_STATUS reads, {len(mismatches)} differ from the model")
        assert not mismatches, mismatches[:5]
        assert self.final_status == words[-1], (
            f"TIM_STATUS {self.final_status:#010x} after the input, model {words[-1]:#010x}")

    def report_figures(self, readings):
        """Pull-in and lock from the model's per-beat state, which every read above matched."""
        symbols_per_beat = 15.0 * self.lanes / 16.0
        true = self.true_integral()
        integral = np.array([reading.integral for reading in readings])
        lock = np.array([reading.lock for reading in readings])
        outside = np.flatnonzero(np.abs(integral - true) > PULL_IN_LSB)
        unlocked = np.flatnonzero(~lock)
        pull_in = (outside[-1] + 1 if len(outside) else 0) * symbols_per_beat
        locked_from = (unlocked[-1] + 1 if len(unlocked) else 0) * symbols_per_beat
        late = integral[len(integral) // 2:]
        residual = late.mean() - true
        self.logger.info(
            f"{self.ppm:+.0f} ppm: true step less TIM_STEP {true:.1f} LSB; INTEGRAL within {PULL_IN_LSB} LSB "
            f"from symbol {pull_in:.0f}, tim_lock held from symbol {locked_from:.0f}; second half INTEGRAL "
            f"{late.min()} to {late.max()}, mean residual {residual:+.1f} LSB "
            f"({residual / 2**22 * 15.0 / 16.0 * 1e6:+.2f} ppm)")
        # The integrator moves by a few LSB from beat to beat, so its mean is held to the pull-in bound.
        assert abs(residual) <= PULL_IN_LSB, f"INTEGRAL off by {residual:+.1f} LSB on average in the second half"


@pyuvm.test()
class TimingMinus100ppm(TimingAcquisition):
    seed = 501
    ppm = -100.0


@pyuvm.test()
class TimingNominal(TimingAcquisition):
    seed = 502
    ppm = 0.0


@pyuvm.test()
class TimingPlus100ppm(TimingAcquisition):
    seed = 503
    ppm = 100.0


# =============================================================================
# Frequency recovery
# =============================================================================
# FREQ_CTRL alias length and threshold of the training and fine loop cases
FREQ_CTRL_FIELDS = (10 << 8) | (2 << 12)


def step_error(status, offset_hz):
    """STEP of a FREQ_STATUS word less the step of the offset, in step units, wrapped to half a turn."""
    return wrapped_error(signed(status, 24), step_of(offset_hz))


class FrequencyAcquisition(AcquisitionTest):
    """Training estimate and fine loop in MANUAL from FREQ_STEP 0."""

    frame = Settings(format=1, p=64, m=32, k=2, pn_var=pn_var_at(1e-5))
    offset_hz = 0.0
    freq_ctrl = ACQUIRE | LOOP
    symbols = 24_000
    status_register = "FREQ_STATUS"

    def channel_config(self):
        config = super().channel_config()
        config.freq_offset_hz = self.offset_hz
        return config

    async def enable_loops(self):
        word = self.freq_ctrl | FREQ_CTRL_FIELDS
        await self.write_controls("FREQ_CTRL", word, freq_ctrl=word)

    def check_phase(self):
        assert self.idle_status == 0, f"FREQ_STATUS {self.idle_status:#x} before traffic"
        chain = self.model()
        freq = chain.freq
        # writes of the last pilots and trainings land after the last beat
        freq.flush()
        model_status = freq.status()
        self.check_lane_rule()
        steps = {status & 0xFFFFFF for _, status in freq.status_log} | {0}
        strange = [read for read in self.status_reads if read.value & 0xFFFFFF not in steps]
        self.logger.info(f"{len(self.status_reads)} FREQ_STATUS reads, {len(strange)} with a step the model "
                         f"never held; {len(freq.loop_updates)} loop updates, estimates {freq.estimates[:3]}")
        self.report_figures(freq)
        assert self.final_status == model_status, (
            f"FREQ_STATUS {self.final_status:#010x} after the input, model {model_status:#010x}")
        assert not strange, [f"cycle {read.cycle}: {read.value:#010x}" for read in strange[:5]]

    def report_figures(self, freq):
        applied = [entry for entry in freq.estimates if entry[2]]
        assert applied, "the model applied no training estimate"
        accepted_cycles = [cycle for cycle, _ in self.env.input.accepted]
        symbols_per_beat = 15.0 * self.lanes / 16.0
        estimate_cycle = applied[0][0]
        estimate_symbol = np.searchsorted(accepted_cycles, estimate_cycle) * symbols_per_beat
        after = [read for read in self.status_reads if read.cycle > estimate_cycle + 200]
        estimate_error = f"{step_error(after[0].value, self.offset_hz):+.0f}" if after else "(no read)"
        final_error = step_error(self.final_status, self.offset_hz)
        per_unit = channel.BAUD / TURN
        self.logger.info(
            f"{self.offset_hz / 1e6:+.0f} MHz: estimate applied at input symbol {estimate_symbol:.0f} (model), "
            f"first read after it off by {estimate_error} step units; final step off by {final_error:+.0f} step units "
            f"({final_error * per_unit / 1e3:+.1f} kHz)")
        assert abs(final_error) < TURN / (4 * self.frame.p), (
            f"final step {final_error:+.0f} step units from the offset, beyond a quarter alias")


@pyuvm.test()
class TimingPlus100ppmInputGaps(TimingAcquisition):
    """A fifth of the input cycles idle, so the loop delay of 22 cycles spans fewer beats."""

    seed = 504
    ppm = 100.0
    input_idle_fraction = 0.2
    max_cycles = 500_000


@pyuvm.test()
class TimingSweep(TimingAcquisition):
    """The symbol rate swept from -100 to about +100 ppm during traffic.

    Under a drift the proportional path carries part of the correction, so
    INTEGRAL trails the true step, and the second half is held to the drift
    tolerance of the specification's timing loop section.
    """

    seed = 505
    ppm = -100.0
    ppm_drift = 56.0
    symbols = 36_000
    drift_tolerance_lsb = 140

    def channel_config(self):
        config = super().channel_config()
        config.ppm_drift = self.ppm_drift
        return config

    def report_figures(self, readings):
        integral = np.array([reading.integral for reading in readings])
        samples = np.arange(len(integral)) * 2 * self.lanes
        ppm = channel.ppm_at_sample(self.traffic_output.config, samples)
        true = 2**22 * 16.0 / 15.0 / (1.0 + ppm * 1e-6) - STEP_NOMINAL
        late = slice(len(integral) // 2, None)
        lag = integral[late] - true[late]
        self.logger.info(
            f"sweep {ppm[0]:+.1f} to {ppm[-1]:+.1f} ppm: second half INTEGRAL less the true step "
            f"{lag.min():+.1f} to {lag.max():+.1f} LSB, mean {lag.mean():+.1f} LSB")
        assert ppm[-1] >= 95.0, f"the sweep ends at {ppm[-1]:+.1f} ppm"
        assert np.abs(lag).max() <= self.drift_tolerance_lsb, (
            f"INTEGRAL off the true step by up to {np.abs(lag).max():.1f} LSB in the second half")


@pyuvm.test()
class FrequencyMinus500MHz(FrequencyAcquisition):
    seed = 511
    offset_hz = -500e6


@pyuvm.test()
class FrequencyMinus250MHz(FrequencyAcquisition):
    seed = 512
    offset_hz = -250e6


@pyuvm.test()
class FrequencyZero(FrequencyAcquisition):
    seed = 513
    offset_hz = 0.0


@pyuvm.test()
class FrequencyPlus250MHz(FrequencyAcquisition):
    seed = 514
    offset_hz = 250e6


@pyuvm.test()
class FrequencyPlus500MHz(FrequencyAcquisition):
    seed = 515
    offset_hz = 500e6


@pyuvm.test()
class FrequencyPlus250MHzInputGaps(FrequencyAcquisition):
    """A fifth of the input cycles idle, which moves the fine loop's pairs and estimate in beats."""

    seed = 516
    offset_hz = 250e6
    input_idle_fraction = 0.2
    max_cycles = 500_000


# =============================================================================
# Alias check
# =============================================================================
PAUSE_CYCLES = 1500
# Rotation that the taps of AliasMixedTrueStep leave in, a signal to interference ratio of 4.2 dB
MIXED_ANGLE = 0.55


class AliasAcquisition(AcquisitionTest):
    """Fine loop and alias check in MANUAL from a FREQ_STEP that is alias_offset aliases off.

    The input pauses after first_symbols, ALIAS_STATUS is read, and when the
    model's verdict is a false lock FREQ_CTRL.STEP_ALIAS moves the step in the
    verdict's direction before the rest of the stream.
    """

    frame = Settings(format=1, p=64, m=32, k=2, pn_var=pn_var_at(1e-5))
    offset_hz = 100e6
    alias_offset = 0
    symbols = 36_000
    first_symbols = 22_000
    status_register = "ALIAS_STATUS"

    def alias_units(self):
        return 65536 // self.frame.p

    def controls(self):
        units = int(round(self.offset_hz / channel.BAUD * 65536)) + self.alias_offset * self.alias_units()
        return default_controls(n0_default=n0_at(self.snr_db), freq_step=units)

    def channel_config(self):
        config = super().channel_config()
        config.freq_offset_hz = self.offset_hz
        return config

    def ctrl_word(self):
        return freq_ctrl_word(LOOP | ALIAS, self.lanes)

    async def run_phase(self):
        self.raise_objection()
        await self.begin(self.controls())
        await self.load_rotation()
        word = self.ctrl_word()
        await self.write_controls("FREQ_CTRL", word, freq_ctrl=word)
        self.traffic_output = channel.generate(self.channel_config())
        beats = self.traffic_output.beats
        split = int(self.first_symbols / (15.0 * self.lanes / 16.0))
        self.status_reads = []
        self.polling = True
        poller = cocotb.start_soon(self.poll())

        self.send(beats[:split])
        await self.env.input.wait_sent()
        await self.cycles(PAUSE_CYCLES)
        self.pause_alias = await self.read("ALIAS_STATUS")
        self.pause_freq = await self.read("FREQ_STATUS")
        self.stepped = None
        if self.pause_alias & 1:
            self.stepped = bool(self.pause_alias & 2)
            step_word = word | STEP_ALIAS | (STEP_DOWN if self.stepped else 0)
            self.env.scoreboard.mark("controls", replace(self.live_controls, freq_ctrl=step_word))
            await self.write("FREQ_CTRL", step_word)
        else:
            self.env.scoreboard.mark("controls", replace(self.live_controls))
        await self.cycles(4)

        self.send(beats[split:])
        await self.env.input.wait_sent()
        await self.cycles(PAUSE_CYCLES)
        self.polling = False
        await poller
        self.final_alias = await self.read("ALIAS_STATUS")
        self.final_freq = await self.read("FREQ_STATUS")
        self.drop_objection()

    def check_phase(self):
        chain = self.model()
        chain.freq.flush()
        pause_freq, pause_alias = chain.status_at_writes[-1]
        verdicts = chain.alias.verdicts
        final_error = step_error(self.final_freq, self.offset_hz)
        self.logger.info(
            f"start {self.alias_offset:+d} alias: ALIAS_STATUS {self.pause_alias:#010x} at the pause (model "
            f"{pause_alias:#010x}), stepped {'down' if self.stepped else 'up' if self.stepped is not None else 'no'}, "
            f"final {self.final_alias:#010x} (model {chain.alias.status():#010x}); model verdicts "
            f"{[(v.row, int(v.false_lock), int(v.down), v.metric) for v in verdicts]}; final step off by "
            f"{final_error:+.0f} step units ({final_error * channel.BAUD / TURN / 1e3:+.1f} kHz)")
        self.check_lane_rule()
        assert self.pause_alias == pause_alias, "ALIAS_STATUS at the pause differs from the model"
        assert self.pause_freq == pause_freq, (
            f"FREQ_STATUS {self.pause_freq:#010x} at the pause, model {pause_freq:#010x}")
        assert self.final_alias == chain.alias.status(), "ALIAS_STATUS at the end differs from the model"
        assert self.final_freq == chain.freq.status(), (
            f"FREQ_STATUS {self.final_freq:#010x} at the end, model {chain.freq.status():#010x}")
        self.check_verdicts(verdicts)
        assert abs(final_error) < TURN / (4 * self.frame.p), "the step did not end on the true frequency"

    def check_verdicts(self, verdicts):
        raise NotImplementedError


class AliasStartOff(AliasAcquisition):
    def check_verdicts(self, verdicts):
        assert self.pause_alias & 1, f"ALIAS_STATUS {self.pause_alias:#x}: the false lock was not flagged"
        assert bool(self.pause_alias & 2) == (self.alias_offset > 0), "the verdict points the wrong way"
        assert (self.final_alias >> 8) & 0xFF > (self.pause_alias >> 8) & 0xFF, "no average after the step"
        assert not self.final_alias & 1, f"ALIAS_STATUS {self.final_alias:#x}: false lock after the step"


@pyuvm.test()
class AliasStartHigh(AliasStartOff):
    seed = 521
    alias_offset = 1


@pyuvm.test()
class AliasStartLow(AliasStartOff):
    seed = 522
    alias_offset = -1


@pyuvm.test()
class AliasTrueLock(AliasAcquisition):
    """From the true step, no average may say false lock."""

    seed = 523
    alias_offset = 0

    def check_verdicts(self, verdicts):
        flagged = [read for read in self.status_reads if (read.value >> 8) & 0xFF and read.value & 1]
        counts = (self.final_alias >> 8) & 0xFF
        assert counts >= 2, f"only {counts} averages completed"
        assert not flagged, f"false lock flagged at cycles {[read.cycle for read in flagged][:5]}"
        assert not self.final_alias & 1


@pyuvm.test()
class AliasMixedTrueStep(AliasAcquisition):
    """From the true step with the polarizations left mixed, no average may say false lock.

    The taps undo all but MIXED_ANGLE of the channel rotation, which leaves the
    pilots near 4 dB SNR at 64-QAM and 14 dB, as taps that RDE has not yet
    separated give them. The fourth-power mean at the true alias then lies
    below the threshold, and the check must hold its verdict rather than step
    the NCO away from the true frequency.
    """

    frame = Settings(format=2, p=32, m=32, k=2, pn_var=pn_var_at(1e-4))
    snr_db = 14.0
    linewidth = 1e-4
    offset_hz = 500e6
    seed = 524
    alias_offset = 0
    symbols = 40_000

    async def load_rotation(self):
        await load_inverse(self, rotation(ANGLE - MIXED_ANGLE, RETARDANCE))

    def check_verdicts(self, verdicts):
        chain = self.model()
        flagged = [read for read in self.status_reads if (read.value >> 8) & 0xFF and read.value & 1]
        self.logger.info(f"{chain.alias.averages} averages completed in the model, {len(verdicts)} of them verdicts")
        assert chain.alias.averages >= 3, f"only {chain.alias.averages} averages completed"
        assert not flagged, f"false lock flagged at cycles {[read.cycle for read in flagged][:5]}"
        assert not self.final_alias & 1, f"ALIAS_STATUS {self.final_alias:#x}: false lock at the true step"
