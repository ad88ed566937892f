# =============================================================================
# test_eq_adapt.py : blind adaptation from the centre spike
# =============================================================================
import sys
from pathlib import Path

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge
from pyuvm import uvm_test

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from eq_agents import START_CONTROLS, hold_reset, release_reset, tap_address, tap_word  # noqa: E402
from pkdmodel import beat  # noqa: E402
from pkdmodel.channel import random_jones, root_raised_cosine  # noqa: E402

# EQ_CTRL and EQ_SING fields
MODE_CMA = 1
MODE_RDE = 2
EQ_SING_RESET = 1 | (1 << 1) | (8 << 4) | (128 << 8)

# Conditioned samples at the AGC target of 91 per component
INPUT_RMS = 91.0 * np.sqrt(2.0)
ROLL_OFF = 0.2
PULSE_SPAN = 8
SNR_DB = 25.0

# Acceptance, fixed before any run: both outputs at least 16 dB against their
# own transmitted polarization, and the spread of |y|^2 no more than 0.2 of
# its mean for QPSK.
MIN_SNR_DB = 16.0
MAX_DISPERSION = 0.2
EVALUATED_SYMBOLS = 2000
SEARCH_DELAYS = range(-12, 13)


# =============================================================================
# Channel
# =============================================================================
def qpsk(rng, count):
    return ((2 * rng.integers(0, 2, count) - 1) + 1j * (2 * rng.integers(0, 2, count) - 1)) / np.sqrt(2.0)


def qam16(rng, count):
    levels = np.array([-3.0, -1.0, 1.0, 3.0]) / np.sqrt(10.0)
    return levels[rng.integers(0, 4, count)] + 1j * levels[rng.integers(0, 4, count)]


def dual_pol_samples(rng, symbols, dgd_symbols, jones_in, jones_out, snr_db=SNR_DB):
    """Two samples per symbol, symbol k on sample 2k, through RRC, PMD and RRC."""
    pulse = root_raised_cosine(ROLL_OFF, 2, PULSE_SPAN)
    count = symbols.shape[1]
    length = 2 * count
    upsampled = np.zeros((2, length), dtype=complex)
    upsampled[:, ::2] = symbols
    shaped = np.array([np.convolve(upsampled[pol], pulse, mode="same") for pol in range(2)])

    # First-order PMD between two random rotations, applied as a delay of
    # +-dgd/2 on the principal states
    frequency = np.fft.fftfreq(length, d=0.5)
    spectrum = np.fft.fft(jones_in @ shaped, axis=1)
    spectrum[0] *= np.exp(-1j * np.pi * frequency * dgd_symbols)
    spectrum[1] *= np.exp(1j * np.pi * frequency * dgd_symbols)
    received = jones_out @ np.fft.ifft(spectrum, axis=1)

    noise_power = np.mean(np.abs(received) ** 2) * 10 ** (-snr_db / 10)
    received = received + np.sqrt(noise_power / 2) * (
        rng.standard_normal(received.shape) + 1j * rng.standard_normal(received.shape))
    matched = np.array([np.convolve(received[pol], pulse, mode="same") for pol in range(2)])
    scale = INPUT_RMS / np.sqrt(np.mean(np.abs(matched) ** 2))
    real = np.clip(np.round(matched.real * scale), -512, 511).astype(int)
    imag = np.clip(np.round(matched.imag * scale), -512, 511).astype(int)
    return real, imag


def half_beats(rng, real, imag, lanes):
    """Cuts the sample pairs into T/2 beats of 14 to 16 (3 or 4) symbols."""
    counts = (14, 15, 16) if lanes == 16 else (3, 4)
    symbols = real.shape[1] // 2
    beats = []
    head = 0
    start = 0
    while start < symbols:
        count = min(int(rng.choice(counts)), symbols - start)
        shape = (beat.POLS, lanes, 2)
        beat_i = np.zeros(shape, dtype=int)
        beat_q = np.zeros(shape, dtype=int)
        for position in range(count):
            lane = (head + position) % lanes
            for half in range(2):
                sample = 2 * (start + position) + half
                beat_i[:, lane, half] = real[:, sample]
                beat_q[:, lane, half] = imag[:, sample]
        beats.append(beat.HalfBeat(beat_i, beat_q, beat.lane_run(head, count, lanes), head))
        head = (head + count) % lanes
        start += count
    return beats


# =============================================================================
# Measures
# =============================================================================
def modulus_dispersion(outputs):
    power = np.abs(outputs) ** 2
    return float(np.std(power) / np.mean(power))


def best_match(output, symbols):
    """Best SNR of one output against either polarization, any delay and gain."""
    best = (-np.inf, None, None)
    tail = len(output)
    for pol in range(2):
        for delay in SEARCH_DELAYS:
            reference = symbols[pol]
            start = len(reference) - tail - delay
            if start < 0 or start + tail > len(reference):
                continue
            reference = reference[start:start + tail]
            gain = np.vdot(reference, output) / np.vdot(reference, reference)
            error = output - gain * reference
            snr = 10 * np.log10(np.mean(np.abs(gain * reference) ** 2) / np.mean(np.abs(error) ** 2))
            if snr > best[0]:
                best = (snr, pol, delay)
    return best


# =============================================================================
# Test base
# =============================================================================
class AdaptBase(uvm_test):
    seed = 1
    taps_count = 15
    mode = MODE_CMA
    beats_per_run = 4000
    eq_sing = EQ_SING_RESET
    schedule = None

    def build_phase(self):
        self.dut = cocotb.top
        self.lanes = len(self.dut.s_data) // 80
        self.rng = np.random.default_rng(self.seed)
        self.outputs = [[], []]
        self.sing_restarts = 0
        self.dd_mapping = None

    async def reset(self):
        settings = beat.Settings(eq_taps=self.taps_count, format=self.format).with_recip()
        hold_reset(self.dut, settings, dict(START_CONTROLS, eq_sing=self.eq_sing))
        await release_reset(self.dut)
        await RisingEdge(self.dut.clk)

    async def write_tap(self, output, source, tap, value):
        dut = self.dut
        dut.tap_addr.value = tap_address(output, source, tap)
        dut.tap_wdata.value = tap_word(value.real, value.imag)
        dut.tap_write.value = 1
        await RisingEdge(dut.clk)
        dut.tap_write.value = 0
        await RisingEdge(dut.clk)

    async def monitor(self):
        dut = self.dut
        pending = None
        while True:
            await RisingEdge(dut.clk)
            # A term decided from the previous cycle's outputs is driven now.
            if self.dd_mapping is not None:
                dut.dd_valid.value = int(pending is not None)
                if pending is not None:
                    dut.dd_pilot.value = 1
                    dut.dd_error.value, dut.dd_regressor.value = pending
            pending = None
            await ReadOnly()
            if int(dut.sing_restart.value):
                self.sing_restarts += 1
            if not int(dut.m_valid.value):
                continue
            got = beat.SymBeat.unpack(int(dut.m_data.value), int(dut.m_lane_valid.value),
                                      int(dut.m_head_lane.value), lanes=self.lanes)
            head_index = len(self.outputs[0])
            for lane in got.symbol_order():
                for pol in range(2):
                    self.outputs[pol].append(complex(got.i[pol, lane], got.q[pol, lane]))
            if self.dd_mapping is not None:
                pending = self.known_symbol_term(got, head_index)

    def known_symbol_term(self, got, index):
        raise NotImplementedError

    async def drive(self, beats, tail=True):
        dut = self.dut
        for item in beats:
            dut.s_valid.value = 1
            dut.s_lane_valid.value = item.lane_valid
            dut.s_head_lane.value = item.head_lane
            dut.s_data.value = item.pack()
            await RisingEdge(dut.clk)
        if not tail:
            return
        dut.s_valid.value = 0
        for _ in range(40):
            await RisingEdge(dut.clk)

    def channel(self):
        raise NotImplementedError

    async def prepare(self):
        """Bank set-up before adaptation starts, nothing by default."""

    async def events(self):
        """Pulses beside the beats, none by default."""

    def symbols(self, count):
        source = qam16 if self.format == beat.FMT_QAM16 else qpsk
        return np.array([source(self.rng, count), source(self.rng, count)])

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        await self.prepare()
        average = 15 if self.lanes == 16 else 3.5
        count = int(self.beats_per_run * average)
        self.sent = self.symbols(count)
        real, imag = self.channel()
        beats = half_beats(self.rng, real, imag, self.lanes)
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.events())
        schedule = self.schedule if self.schedule else [(self.mode, len(beats))]
        start = 0
        for index, (mode, count) in enumerate(schedule):
            self.dut.eq_ctrl.value = mode
            last = index == len(schedule) - 1
            stop = len(beats) if last else start + count
            await self.drive(beats[start:stop], tail=last)
            start = stop
        self.status = int(self.dut.eq_status.value)
        self.drop_objection()

    def check_phase(self):
        outputs = [np.array(pol[-EVALUATED_SYMBOLS:]) / 512.0 for pol in self.outputs]
        assert len(outputs[0]) == EVALUATED_SYMBOLS, f"only {len(outputs[0])} output symbols"
        matches = [best_match(outputs[pol], self.sent) for pol in range(2)]
        dispersion = [modulus_dispersion(outputs[pol]) for pol in range(2)]
        updates = self.status >> 16
        self.logger.info(
            f"seed {self.seed}: SNR {matches[0][0]:.1f} / {matches[1][0]:.1f} dB against "
            f"pol {matches[0][1]} / {matches[1][1]} at delays {matches[0][2]} / {matches[1][2]}, "
            f"dispersion {dispersion[0]:.3f} / {dispersion[1]:.3f}, {updates} updates, "
            f"{self.sing_restarts} singularity restarts")
        assert updates > 0, "no update was applied"
        assert {matches[0][1], matches[1][1]} == {0, 1}, "both outputs carry one polarization"
        for pol in range(2):
            assert matches[pol][0] >= MIN_SNR_DB, f"output {pol}: SNR {matches[pol][0]:.1f} dB"
            if self.format == beat.FMT_QPSK:
                assert dispersion[pol] <= MAX_DISPERSION, f"output {pol}: dispersion {dispersion[pol]:.3f}"
        self.check_restarts()

    def check_restarts(self):
        pass


# =============================================================================
# CMA from the centre spike
# =============================================================================
class CmaRotation(AdaptBase):
    """Random rotation uniform over the Poincare sphere and DGD up to T/4."""

    format = beat.FMT_QPSK

    def channel(self):
        jones_in = random_jones(self.rng)
        jones_out = random_jones(self.rng)
        dgd = float(self.rng.uniform(0.0, 0.25))
        self.logger.info(f"seed {self.seed}: DGD {dgd:.3f} symbols")
        return dual_pol_samples(self.rng, self.sent, dgd, jones_in, jones_out)


for _seed in range(1, 9):
    _name = f"CmaRotationSeed{_seed}"
    globals()[_name] = pyuvm.test()(type(_name, (CmaRotation,), {"seed": _seed}))


# =============================================================================
# Both outputs on one polarization
# =============================================================================
class OnePolarizationBase(AdaptBase):
    """Second row loaded to copy X, at the first row's delay or one symbol off."""

    format = beat.FMT_QPSK
    second_tap = 7
    expected_lag = 0

    def channel(self):
        identity = np.eye(2, dtype=complex)
        return dual_pol_samples(self.rng, self.sent, 0.1, identity, identity)

    async def prepare(self):
        await self.write_tap(1, 1, 7, 0j)
        await self.write_tap(1, 0, self.second_tap, 16384 + 0j)
        for _ in range(12):
            await RisingEdge(self.dut.clk)

    def check_restarts(self):
        assert self.sing_restarts >= 1, "no singularity restart"
        lag = (self.status >> 8) & 0xF
        lag = lag - 16 if lag >= 8 else lag
        rule = (self.status >> 12) & 1
        assert rule == 0, "restart by the training rule"
        assert lag == self.expected_lag, f"last detection at lag {lag}"


@pyuvm.test()
class OnePolarizationSameDelay(OnePolarizationBase):
    seed = 11


@pyuvm.test()
class OnePolarizationTrainingRule(OnePolarizationBase):
    """Correlation rule off, one sync_same_training pulse after 1,000 cycles."""

    seed = 13
    eq_sing = (1 << 1) | (8 << 4) | (128 << 8)

    async def events(self):
        for _ in range(1000):
            await RisingEdge(self.dut.clk)
        self.dut.sync_same_training.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.sync_same_training.value = 0

    def check_restarts(self):
        assert self.sing_restarts == 1, f"{self.sing_restarts} singularity restarts"
        lag = (self.status >> 8) & 0xF
        rule = (self.status >> 12) & 1
        assert rule == 1 and lag == 0, f"last detection rule {rule} lag {lag}"


@pyuvm.test()
class OnePolarizationOneSymbol(OnePolarizationBase):
    """Y output ahead of X by one symbol: X at t matches Y at t - 1."""

    seed = 12
    second_tap = 5
    expected_lag = 1


# =============================================================================
# RDE after CMA
# =============================================================================
@pyuvm.test()
class RdeAfterCma16Qam(CmaRotation):
    """16-QAM: CMA opens the eye, RDE then moves the outputs onto the rings."""

    seed = 21
    format = beat.FMT_QAM16
    beats_per_run = 6000
    schedule = [(MODE_CMA, 3000), (MODE_RDE, 3000)]


# =============================================================================
# Known-symbol LMS through the DD term inputs
# =============================================================================
MODE_DD = 3
DD_BEATS = 3000
# Fixed before any run: after LMS the output is the transmitted symbol at the
# constellation scale, so the complex gain is within 10 % and 0.1 rad of one.
MAX_GAIN_ERROR = 0.1
MAX_GAIN_ANGLE = 0.1


def quantize_regressor(value):
    return int(np.clip(np.floor((value + 8) / 16), -32, 31))


@pyuvm.test()
class KnownSymbolLms(CmaRotation):
    """CMA, then LMS on terms formed here from the known transmitted symbols.

    Every output beat gives one term for its head-lane symbol s: the error of
    each output against its own polarization at its CMA delay, scaled to the
    constellation, and the regressor quantized from the input samples.
    """

    seed = 31
    beats_per_run = 3000 + DD_BEATS

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        average = 15 if self.lanes == 16 else 3.5
        count = int(self.beats_per_run * average)
        self.sent = self.symbols(count)
        real, imag = self.channel()
        self.samples = real + 1j * imag
        beats = half_beats(self.rng, real, imag, self.lanes)
        cocotb.start_soon(self.monitor())
        self.dut.eq_ctrl.value = MODE_CMA
        await self.drive(beats[:3000], tail=False)

        # Polarization and delay of each output after CMA
        window = [np.array(pol[-EVALUATED_SYMBOLS:]) / 512.0 for pol in self.outputs]
        produced = len(self.outputs[0])
        mapping = []
        for pol in range(2):
            _, source, delay = best_match(window[pol], self.sent[:, :produced])
            mapping.append((source, delay))
        self.logger.info(f"after CMA: outputs follow {mapping}")
        self.dd_mapping = mapping
        self.dut.eq_ctrl.value = MODE_DD
        await self.drive(beats[3000:])
        self.status = int(self.dut.eq_status.value)
        self.drop_objection()

    def known_symbol_term(self, got, index):
        head = got.head_lane
        error_word = 0
        for pol in range(2):
            source, delay = self.dd_mapping[pol]
            wanted = 512.0 * self.sent[source, index - delay]
            error_i = int(got.i[pol, head]) - int(np.round(wanted.real))
            error_q = int(got.q[pol, head]) - int(np.round(wanted.imag))
            error_word |= ((error_i & 0xFFFF) | ((error_q & 0xFFFF) << 16)) << (32 * pol)
        regressor = 0
        for source in range(2):
            for tap in range(15):
                sample = 2 * index + 1 - tap
                value = self.samples[source, sample] if sample >= 0 else 0j
                part_i = quantize_regressor(value.real) & 0x3F
                part_q = quantize_regressor(value.imag) & 0x3F
                regressor |= (part_i | (part_q << 6)) << (12 * (source * 15 + tap))
        return error_word, regressor

    def check_phase(self):
        super().check_phase()
        outputs = [np.array(pol[-EVALUATED_SYMBOLS:]) / 512.0 for pol in self.outputs]
        for pol in range(2):
            _, source, delay = best_match(outputs[pol], self.sent)
            tail = len(outputs[pol])
            reference = self.sent[source][len(self.sent[source]) - tail - delay:][:tail]
            gain = np.vdot(reference, outputs[pol]) / np.vdot(reference, reference)
            self.logger.info(f"output {pol}: gain {abs(gain):.3f} at {np.angle(gain):+.3f} rad")
            assert abs(abs(gain) - 1.0) <= MAX_GAIN_ERROR, f"output {pol}: gain {abs(gain):.3f}"
            assert abs(np.angle(gain)) <= MAX_GAIN_ANGLE, f"output {pol}: angle {np.angle(gain):+.3f}"
