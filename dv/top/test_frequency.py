# =============================================================================
# test_frequency.py : frequency acquisition, fine loop and alias check
# =============================================================================
import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge

from top.rx_env import default_controls
from top.test_carrier import CarrierTest, channel_superframes, delivered_superframes, match_superframe
from top.top_settings import (ACQUIRE, ALIAS, LOOP, STEP_ALIAS, STEP_DOWN, TURN, freq_ctrl_word, n0_at, pn_var_at,
                              signed, step_of, wrapped_error)
from pkdmodel import channel, demap, frame, metrics
from pkdmodel.beat import Settings

# The specification bounds the training estimate by 1/(4·P·Ts) at P = 256.
RESIDUAL_LIMIT = TURN // (4 * 256)
HYPOTHESIS_CONJUGATE = 1 << 5
POLL_CYCLES = 100
HIGH_SNR_BER = 1e-3


# =============================================================================
# Base test
# =============================================================================
class FrequencyTest(CarrierTest):
    """A rotated channel with a carrier offset, taken in MANUAL through FREQ_CTRL.

    The chain model has no frequency acquisition, so the output is checked
    against the channel's own data instead of the model.
    """

    frame = Settings(format=1, p=64, m=32, k=2, pn_var=pn_var_at(1e-5))
    snr_db = 24.0
    linewidth = 1e-5
    symbols = 30_000
    compare_output = False
    measure = False
    check_latency = False
    min_superframes = 0
    offset_hz = 0.0
    conjugate = False
    initial_step = 0
    freq_ctrl = ACQUIRE | LOOP | ALIAS
    freq_loop = None
    check_decisions = True

    def controls(self):
        return default_controls(n0_default=n0_at(self.snr_db), freq_step=self.initial_step & 0xFFFF)

    def channel_config(self):
        config = super().channel_config()
        config.freq_offset_hz = self.offset_hz
        config.conjugate = self.conjugate
        return config

    def ctrl_word(self, extra=0):
        return freq_ctrl_word(self.freq_ctrl | extra, self.lanes)

    def true_step_at(self, symbol):
        return step_of(self.offset_hz)

    async def traffic(self):
        self.samples = []
        self.polling = True
        if self.freq_loop is not None:
            await self.write("FREQ_LOOP", self.freq_loop)
        await self.write("FREQ_CTRL", self.ctrl_word())
        poller = cocotb.start_soon(self.poll_status())
        await self.stream_with_actions()
        self.polling = False
        await poller

    async def stream_with_actions(self):
        await self.stream(self.traffic_output.beats)

    async def poll_status(self):
        while self.polling:
            freq = await self.read("FREQ_STATUS")
            alias = await self.read("ALIAS_STATUS")
            self.samples.append((self.env.counter.count, freq, alias))
            for _ in range(POLL_CYCLES):
                await RisingEdge(self.dut.clk)

    # -------------------------------------------------------------------------
    # Status helpers
    # -------------------------------------------------------------------------
    @staticmethod
    def step_field(freq):
        return signed(freq & 0xFFFFFF, 24)

    @staticmethod
    def acq_count(freq):
        return freq >> 28

    def verdicts(self):
        """Alias verdicts seen by polling, as (cycle, false, down)."""
        found = []
        last_count = 0
        for cycle, _, alias in self.samples:
            count = (alias >> 8) & 0xFF
            if count != last_count:
                assert (count - last_count) % 256 == 1, \
                    f"alias verdict count went from {last_count} to {count} between polls"
                found.append((cycle, alias & 1, (alias >> 1) & 1))
                last_count = count
        return found

    def first_acquisition_cycle(self):
        for cycle, freq, _ in self.samples:
            if self.acq_count(freq) > 0:
                return cycle
        return None

    # -------------------------------------------------------------------------
    # Decisions against the channel
    # -------------------------------------------------------------------------
    def settled_cycle(self, cycle):
        """First cycle whose delivered superframes were derotated after an event.

        One superframe of input and the store's own depth lie between a beat at
        the input and its LLRs, so later superframes carry only new steps.
        """
        length = self.frame.m * self.frame.p
        return cycle + int(length * 2 / channel.ADC_SAMPLES_PER_SYMBOL / self.lanes) + 400

    def decision_ber(self, after_cycle):
        settings = self.frame.with_recip()
        output = self.traffic_output
        starts = channel_superframes(output)
        per_dim = demap.BITS_PER_DIM[settings.format]
        length = settings.m * settings.p
        data = frame.FrameLayout(settings.p, settings.m).kinds()[64:] == frame.KIND_DATA
        llrs, labels = [], []
        for item in delivered_superframes(self.env.output.received, self.lanes):
            if item["cycle"] <= after_cycle:
                continue
            llr = item["llr"][:, :, :2 * per_dim]
            assert llr.shape[1] == length - 64, f"superframe of {llr.shape[1]} payload symbols"
            hard = [(llr[pol] < 0).astype(int) for pol in range(2)]
            start = match_superframe(hard, output, starts, 64, settings)
            for pol in range(2):
                llrs.append(llr[pol][data])
                labels.append(output.labels[pol][start + 64:start + length][data])
        assert llrs, f"no whole superframe delivered after cycle {after_cycle}"
        return metrics.ber(np.concatenate(llrs), np.concatenate(labels)), len(llrs) // 2

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_phase(self):
        super().check_phase()
        assert self.samples, "FREQ_STATUS was never read"
        self.check_frequency()

    def check_frequency(self):
        acquired = self.first_acquisition_cycle()
        assert acquired is not None, "no training estimate was applied"
        first = next(self.step_field(freq) for cycle, freq, _ in self.samples if cycle == acquired)
        first_error = wrapped_error(first, self.true_step_at(0))
        self.logger.info(f"offset {self.offset_hz / 1e6:+.1f} MHz: STEP {first} after the estimate, "
                         f"error {first_error:.0f} ({first_error / TURN * channel.BAUD / 1e3:+.1f} kHz)")
        assert abs(first_error) <= RESIDUAL_LIMIT, f"estimate STEP {first} is {first_error:.0f} from the offset"
        _, freq, _ = self.samples[-1]
        assert self.acq_count(freq) == 1, f"ACQ_COUNT {self.acq_count(freq)}, expected one estimate"
        step = self.step_field(freq)
        target = self.true_step_at(self.symbols)
        error = wrapped_error(step, target)
        self.logger.info(f"offset {self.offset_hz / 1e6:+.1f} MHz: STEP {step}, expected {target:.0f}, "
                         f"error {error:.0f} ({error / TURN * channel.BAUD / 1e3:+.1f} kHz), "
                         f"limit {RESIDUAL_LIMIT}")
        assert abs(error) <= RESIDUAL_LIMIT, f"STEP {step} is {error:.0f} from {target:.0f}"
        verdicts = self.verdicts()
        assert verdicts, "the alias check gave no verdict"
        flagged = [item for item in verdicts if item[1]]
        assert not flagged, f"alias check flagged a true lock at cycles {[item[0] for item in flagged]}"
        if self.check_decisions:
            ber, count = self.decision_ber(self.settled_cycle(acquired))
            self.logger.info(f"hard decisions of {count} superframes after the estimate: BER {ber:.3g}")
            assert ber <= HIGH_SNR_BER, f"BER {ber:.3g} over {HIGH_SNR_BER} after the estimate"


# =============================================================================
# Training estimate over the offset range
# =============================================================================
class EdgeOffset(FrequencyTest):
    """An offset at the end of the coarse range.

    The channel puts the offset ahead of the receive filter and the equalizer
    keeps its centre spike, so at ±500 MHz the filter cuts one band edge and
    the decisions carry errors whatever the NCO does. Only the step and the
    alias verdicts are checked here.
    """

    check_decisions = False


@pyuvm.test()
class AcquireMinus500(EdgeOffset):
    seed = 401
    offset_hz = -500e6


@pyuvm.test()
class AcquireMinus250(FrequencyTest):
    seed = 402
    offset_hz = -250e6


@pyuvm.test()
class AcquireZero(FrequencyTest):
    seed = 403
    offset_hz = 0.0


@pyuvm.test()
class AcquirePlus250(FrequencyTest):
    seed = 404
    offset_hz = 250e6


@pyuvm.test()
class AcquirePlus500(EdgeOffset):
    seed = 405
    offset_hz = 500e6


@pyuvm.test()
class InvertedPlus500(EdgeOffset):
    """Spectral inversion after a +500 MHz offset; the fixed frame sees +500 MHz."""

    seed = 406
    offset_hz = 500e6
    conjugate = True

    async def after_traffic(self):
        await super().after_traffic()
        assert self.sync_status & HYPOTHESIS_CONJUGATE, \
            f"SYNC_STATUS {self.sync_status:#x}, expected the conjugated hypothesis"


@pyuvm.test()
class InvertedMinus500(InvertedPlus500):
    seed = 407
    offset_hz = -500e6


# =============================================================================
# Fine loop on a slow ramp
# =============================================================================
@pyuvm.test()
class RampTracked(FrequencyTest):
    """The offset rises by 6 MHz after the estimate, and the fine loop follows.

    The ramp is put on the ADC samples, where a slow change of offset acts as
    it would before the receive filter.
    """

    seed = 408
    offset_hz = 120e6
    symbols = 36_000
    ramp_start = 16_000
    ramp_hz = 6e6
    freq_loop = 4 << 8

    def ramp_rate(self):
        return self.ramp_hz / (self.symbols - self.ramp_start)

    def true_step_at(self, symbol):
        return step_of(self.offset_hz + self.ramp_rate() * max(0, symbol - self.ramp_start))

    async def run_phase(self):
        self.raise_objection()
        await self.begin(self.controls())
        await self.load_rotation()
        output = channel.generate(self.channel_config())
        # phase of the ramp at every ADC sample, in symbols from the stream start
        config = output.config
        count = output.samples.shape[1]
        time = config.timing_offset + np.arange(count) / channel.ADC_SAMPLES_PER_SYMBOL
        since = np.maximum(0.0, time - self.ramp_start)
        phase = np.pi * self.ramp_rate() / channel.BAUD * since**2
        output.samples = output.samples * np.exp(1j * phase)[None, :]
        output.adc_i, output.adc_q = channel.quantize(output.samples)
        output.beats = channel.to_beats(output.adc_i, output.adc_q, config.lanes)
        self.traffic_output = output
        await self.traffic()
        await self.after_traffic()
        self.drop_objection()

    def check_frequency(self):
        super().check_frequency()
        # the step must have moved with the ramp, not stayed at the estimate
        acquired = self.first_acquisition_cycle()
        after = [self.step_field(freq) for cycle, freq, _ in self.samples if cycle > acquired]
        moved = after[-1] - after[0]
        expected = step_of(self.ramp_hz)
        self.logger.info(f"step moved by {moved} during the ramp, ramp {expected:.0f}")
        assert moved >= 0.5 * expected, f"step moved by {moved}, ramp is {expected:.0f}"


# =============================================================================
# Alias check from a start one alias off
# =============================================================================
class AliasStart(FrequencyTest):
    """The NCO starts one alias from the true step, with no training estimate.

    The fine loop holds the alias, because every pilot sees a whole turn. The
    first verdict must say false lock and give the direction back, and after
    STEP_ALIAS in that direction every verdict must say true lock.
    """

    offset_hz = 1310 * channel.BAUD / 65536
    freq_ctrl = LOOP | ALIAS
    symbols = 36_000
    alias_sign = 1

    @property
    def alias_phase(self):
        return 65536 // self.frame.p

    @property
    def initial_step(self):
        return 1310 + self.alias_sign * self.alias_phase

    async def stream_with_actions(self):
        self.send(self.traffic_output.beats)
        self.fixed_cycle = None
        total = len(self.traffic_output.beats)
        while self.fixed_cycle is None and len(self.env.input.accepted) < total:
            verdicts = self.verdicts()
            if verdicts:
                _, false, down = verdicts[0]
                self.first_verdict = (false, down)
                direction = STEP_DOWN if down else 0
                await self.write("FREQ_CTRL", self.ctrl_word(STEP_ALIAS | direction))
                self.fixed_cycle = self.env.counter.count
                break
            await RisingEdge(self.dut.clk)
        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)

    def check_frequency(self):
        assert self.fixed_cycle is not None, "no alias verdict before the end of the stream"
        false, down = self.first_verdict
        assert false == 1, "the first verdict did not flag the alias start"
        assert down == (1 if self.alias_sign > 0 else 0), \
            f"the first verdict said DOWN={down} for a start {self.alias_sign:+d} alias"
        later = [item for item in self.verdicts() if item[0] > self.fixed_cycle]
        assert later, "no verdict after the alias step"
        flagged = [item for item in later if item[1]]
        assert not flagged, f"false lock flagged after the step at cycles {[item[0] for item in flagged]}"
        _, freq, _ = self.samples[-1]
        step = self.step_field(freq)
        error = wrapped_error(step, step_of(self.offset_hz))
        self.logger.info(f"alias start {self.alias_sign:+d}: STEP {step} after the step, error {error:.0f}")
        assert abs(error) <= RESIDUAL_LIMIT, f"STEP {step} is {error:.0f} from the true step"
        if self.check_decisions:
            ber, count = self.decision_ber(self.settled_cycle(self.fixed_cycle))
            self.logger.info(f"hard decisions of {count} superframes after the alias step: BER {ber:.3g}")
            assert ber <= HIGH_SNR_BER, f"BER {ber:.3g} over {HIGH_SNR_BER} after the alias step"


@pyuvm.test()
class AliasStartHigh(AliasStart):
    seed = 409
    alias_sign = 1


@pyuvm.test()
class AliasStartLow(AliasStart):
    seed = 410
    alias_sign = -1



@pyuvm.test()
class AliasStart64Qam10dB(AliasStart):
    """The second review's case: 64-QAM at 10 dB, where pilots and data EVM agree.

    Decisions at 10 dB carry errors at any step, so only the verdicts and the
    step are checked.
    """

    seed = 411
    frame = Settings(format=2, p=64, m=32, k=2, pn_var=pn_var_at(1e-5))
    snr_db = 10.0
    alias_sign = 1
    check_decisions = False
