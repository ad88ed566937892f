# =============================================================================
# accuracy.py : accuracy grid and paired BER and GMI statistics
# =============================================================================
from dataclasses import dataclass

import numpy as np

from . import twin
from .frame import KIND_DATA, FrameLayout

TRAIN_LEN = 64
BER_MARGIN = 1.10
GMI_MARGIN = 0.05
CONFIDENCE_Z = 1.959964
MIN_SUPERFRAMES = 20
OTHER_FORMAT_BER = (1e-3, 5e-2)

# Fixed polarization rotation, undone by taps loaded at the centre tap
ANGLE = 0.5
RETARDANCE = 0.3
ROTATION = np.array([
    [np.cos(ANGLE), -np.sin(ANGLE) * np.exp(-1j * RETARDANCE)],
    [np.sin(ANGLE) * np.exp(1j * RETARDANCE), np.cos(ANGLE)],
])


# =============================================================================
# Grid
# =============================================================================
@dataclass(frozen=True)
class Point:
    fmt: int
    snr_db: float
    linewidth: float

    @property
    def name(self):
        """Test name, with the linewidth written without its minus sign (Linewidth5e5 is 5e-5)."""
        names = ("Qpsk", "Qam16", "Qam64", "Qam256")
        mantissa, exponent = f"{self.linewidth:.0e}".split("e")
        return f"{names[self.fmt]}Snr{self.snr_db:g}Linewidth{mantissa}e{-int(exponent)}"

    @property
    def other_format(self):
        return self.fmt != 2


# 64-QAM over the required grid, and each other format at one SNR whose BER
# lies from 1e-3 to 5e-2. 256-QAM reaches that window only at 1e-5.
GRID = [Point(2, snr, linewidth) for linewidth in (1e-5, 5e-5, 1e-4) for snr in (12.0, 14.0, 16.0)]
GRID += [Point(0, 8.0, 1e-4), Point(1, 14.0, 1e-4), Point(3, 24.0, 1e-5)]


def pn_var_register(linewidth):
    return int(round(2.0 * np.pi * linewidth * 2**32))


def n0_register(snr_db):
    return int(round(512**2 / 10 ** (snr_db / 10.0)))


def rotation_taps(centre=7, one=16384):
    """Tap words [output, input] at the centre tap that undo ROTATION."""
    inverse = ROTATION.conj().T
    words = {}
    for output in range(2):
        for source in range(2):
            value = inverse[output, source] * one
            words[(output, source, centre)] = (int(round(value.real)), int(round(value.imag)))
    return words


# =============================================================================
# Paired statistics
# =============================================================================
def student_quantile(degrees, z=CONFIDENCE_Z):
    """Two-sided Student t quantile from the normal one, Cornish-Fisher to 1/degrees^2."""
    return z + (z**3 + z) / (4.0 * degrees) + (5 * z**5 + 16 * z**3 + 3 * z) / (96.0 * degrees**2)


@dataclass
class PairedResult:
    """Bit errors of the block and of the twin on the same bits, one entry per superframe."""

    fixed_errors: np.ndarray
    twin_errors: np.ndarray
    bits: np.ndarray
    fixed_only: float
    twin_only: float
    fixed_gmi: float
    twin_gmi: float
    gmi_differences: np.ndarray

    @property
    def superframes(self):
        return len(self.bits)

    @property
    def fixed_ber(self):
        return self.fixed_errors.sum() / self.bits.sum()

    @property
    def twin_ber(self):
        return self.twin_errors.sum() / self.bits.sum()

    @property
    def ratio(self):
        return self.fixed_errors.sum() / self.twin_errors.sum()

    def ratio_half_width(self):
        """95 % half-width of the BER ratio, paired by superframe.

        The residuals e_f - r·e_t of the ratio estimator are taken per
        superframe, so errors that come in bursts (a phase excursion, the bits
        of one symbol) stay inside one sample.
        """
        count = self.superframes
        if count < 2 or self.twin_errors.sum() == 0:
            return np.inf
        residual = self.fixed_errors - self.ratio * self.twin_errors
        spread = np.sqrt(np.sum(residual**2) / (count * (count - 1)))
        return student_quantile(count - 1) * spread / self.twin_errors.mean()

    def gmi_half_width(self):
        count = len(self.gmi_differences)
        if count < 2:
            return np.inf
        return student_quantile(count - 1) * np.std(self.gmi_differences, ddof=1) / np.sqrt(count)

    def summary(self):
        return (f"{self.superframes} superframes, {int(self.bits.sum())} bits: BER {self.fixed_ber:.4g} against "
                f"{self.twin_ber:.4g}, ratio {self.ratio:.4f} ± {self.ratio_half_width():.4f} "
                f"(discordant errors {self.fixed_only:g} block, {self.twin_only:g} twin); "
                f"GMI {self.fixed_gmi:.4f} against {self.twin_gmi:.4f} bit, "
                f"difference ± {self.gmi_half_width():.4f}")

    def failures(self, point=None, min_superframes=MIN_SUPERFRAMES):
        """Every target that this result misses, as text."""
        found = []
        if self.superframes < min_superframes:
            found.append(f"{self.superframes} superframes compared, {min_superframes} needed")
        if not self.ratio_half_width() <= BER_MARGIN - 1.0:
            found.append(f"BER ratio known only to ± {self.ratio_half_width():.4f}, "
                         f"a {BER_MARGIN - 1.0:.0%} difference is not resolved")
        if not self.fixed_ber <= BER_MARGIN * self.twin_ber:
            found.append(f"BER {self.fixed_ber:.4g} over {BER_MARGIN} x twin {self.twin_ber:.4g}")
        if not abs(self.fixed_gmi - self.twin_gmi) <= GMI_MARGIN:
            found.append(f"GMI {self.fixed_gmi:.4f} against twin {self.twin_gmi:.4f}")
        if point is not None and point.other_format:
            low, high = OTHER_FORMAT_BER
            if not low <= self.twin_ber <= high:
                found.append(f"twin BER {self.twin_ber:.3g} outside {low:g} to {high:g}")
        return found


def gmi_of(llr_nats, bits):
    signed = np.where(bits.astype(bool), -llr_nats, llr_nats)
    penalty = np.logaddexp(0.0, -signed) / np.log(2.0)
    return float(llr_nats.shape[1] - penalty.mean(axis=0).sum())


def bit_errors(llr, labels):
    """Errors per bit, with a zero LLR counted as half an error."""
    ones = labels.astype(bool)
    return np.where(ones, llr > 0, llr < 0) + 0.5 * (llr == 0)


def paired(pairs):
    """Statistics of (block LLRs, twin LLRs, labels) triples, one per superframe, LLRs in nats."""
    if not pairs:
        raise ValueError("no superframe to compare")
    fixed_errors, twin_errors, bits, gmi_differences = [], [], [], []
    fixed_only = twin_only = 0.0
    for fixed, twin_llr, labels in pairs:
        fixed_error = bit_errors(fixed, labels)
        twin_error = bit_errors(twin_llr, labels)
        fixed_errors.append(fixed_error.sum())
        twin_errors.append(twin_error.sum())
        bits.append(labels.size)
        fixed_only += float(np.maximum(fixed_error - twin_error, 0.0).sum())
        twin_only += float(np.maximum(twin_error - fixed_error, 0.0).sum())
        gmi_differences.append(gmi_of(fixed, labels) - gmi_of(twin_llr, labels))
    labels = np.concatenate([item[2] for item in pairs])
    return PairedResult(
        np.array(fixed_errors), np.array(twin_errors), np.array(bits, dtype=float), fixed_only, twin_only,
        gmi_of(np.concatenate([item[0] for item in pairs]), labels),
        gmi_of(np.concatenate([item[1] for item in pairs]), labels),
        np.array(gmi_differences),
    )


# =============================================================================
# Superframe pairing
# =============================================================================
def payload_llrs(beats):
    """LLR slots [pol, symbol, slot] of the payload lanes of one superframe's output beats."""
    rows = []
    for item in beats:
        valid = item.tuser.lane_valid
        for lane in range(item.llr.shape[1]):
            if (valid >> lane) & 1:
                rows.append(item.llr[:, lane, :])
    return np.stack(rows, axis=1)


def channel_start(hard, labels, starts, data, length):
    """Channel superframe whose data labels agree best with hard decisions [pol][symbol, bit]."""
    best = None
    width = hard[0].shape[1]
    for start in starts:
        if start + length > labels[0].shape[0]:
            continue
        wrong = 0
        for pol in range(2):
            chosen = labels[pol][start + TRAIN_LEN:start + length][data][:, :width]
            wrong += np.count_nonzero(hard[pol] != chosen)
        if best is None or wrong < best[1]:
            best = (int(start), wrong)
    return None if best is None else best[0]


def pair_superframes(fixed_payloads, result, output, config, step_nats):
    """Block and twin LLRs of the channel superframes that both delivered whole.

    fixed_payloads holds the integer LLR slots [pol, symbol, slot] of each
    delivered superframe, and step_nats is one LLR step in nats. Both
    polarizations of a superframe form one pair. Returns the pairs, the
    channel superframe starts that they cover and, for each delivered
    superframe left unpaired, its index and the start it decodes to.
    """
    width = 2 * twin.BITS_PER_DIM[config.fmt]
    layout = FrameLayout(config.p, config.m)
    data = layout.kinds()[TRAIN_LEN:] == KIND_DATA
    starts = np.flatnonzero(output.positions == 0)
    labels = [output.labels[pol] for pol in range(2)]

    twin_by_start = {}
    for item in result.superframes():
        llr = [item["llr"][pol][data] for pol in range(2)]
        start = channel_start([(value < 0).astype(int) for value in llr], labels, starts, data, config.length)
        if start is not None:
            twin_by_start[start] = llr

    pairs, covered, unpaired = [], [], []
    for index, payload in enumerate(fixed_payloads):
        llr = [payload[pol][data][:, :width] for pol in range(2)]
        start = channel_start([(value < 0).astype(int) for value in llr], labels, starts, data, config.length)
        if start is None or start not in twin_by_start or start in covered:
            unpaired.append((index, start))
            continue
        covered.append(start)
        truth = [labels[pol][start + TRAIN_LEN:start + config.length][data][:, :width] for pol in range(2)]
        pairs.append((np.concatenate(llr) * step_nats, np.concatenate(twin_by_start[start]),
                      np.concatenate(truth)))
    return pairs, covered, unpaired


# =============================================================================
# Acquisition from reset
# =============================================================================
# Product configuration: LANES = 16, the sequencer on and the Kalman gains on
# the block's own N0 estimate. Each point draws its own rotation, sampling
# phase, carrier offset and symbol-rate offset from its seed.
RESET_GRID = GRID
RESET_OFFSET_MHZ = 500.0
RESET_OFFSET_PPM = 100.0
MON_CTRL_PRODUCT = (1 << 8) | 8
# REF_SCALE 12, TRACK_SHIFT 8 and SETTLE 0
EQ_DD_PRODUCT = 12 | (8 << 8)


@dataclass(frozen=True)
class ResetPoint:
    point: Point
    seed: int

    @property
    def name(self):
        return "Reset" + self.point.name

    def offsets(self):
        """Rotation, sampling phase, carrier offset (Hz) and symbol-rate offset (ppm) of the point."""
        from .channel import random_jones
        draws = np.random.default_rng([self.seed, 3])
        jones = random_jones(draws)
        timing = float(draws.random())
        freq = float(draws.uniform(-RESET_OFFSET_MHZ, RESET_OFFSET_MHZ)) * 1e6
        ppm = float(draws.uniform(-RESET_OFFSET_PPM, RESET_OFFSET_PPM))
        return jones, timing, freq, ppm


RESET_POINTS = [ResetPoint(point, 401 + index) for index, point in enumerate(RESET_GRID)]


def reset_channel(reset_point, lanes, symbols, p=32, m=32):
    from .channel import ChannelConfig
    jones, timing, freq, ppm = reset_point.offsets()
    point = reset_point.point
    return ChannelConfig(fmt=point.fmt, p=p, m=m, symbols=symbols, seed=reset_point.seed, snr_db=point.snr_db,
                         linewidth_ts=point.linewidth, jones=jones, timing_offset=timing, freq_offset_hz=freq,
                         ppm=ppm, lanes=lanes,
                         frame_offset=int(np.random.default_rng(reset_point.seed).integers(0, p * m)))


def genie_channel(config):
    """The same data, phase noise and noise without rotation, offsets or symbol-rate error."""
    from dataclasses import replace
    return replace(config, jones=np.eye(2), freq_offset_hz=0.0, ppm=0.0, timing_offset=15.0 / 16.0)


def acquiring_config(point, lanes, p=32, m=32, k=2, em_iter=2, em_cand=1, ma_len=7, n0_feedback=True,
                     eq_dd=EQ_DD_PRODUCT):
    """Settings of the acquiring twin for a point, with every register at reset but MON_CTRL and EQ_DD.

    An eq_dd of None leaves EQ_DD at reset.
    """
    from . import twin_acq
    config = twin_acq.AcqConfig(lanes=lanes, fmt=point.fmt, p=p, m=m, k=k, em_iter=em_iter, em_cand=em_cand,
                                ma_len=ma_len, pn_var=pn_var_register(point.linewidth) / 2**32)
    config.settings.n0_feedback = n0_feedback
    if eq_dd is not None:
        config.settings.ref_scale = eq_dd & 0x3F
        config.settings.track_shift = (eq_dd >> 8) & 0x1F
        config.settings.settle = (eq_dd >> 16) & 0xFF
    return config


def against_twins(delivered, samples, output, genie_output, point, lanes, step_nats, acq_config=None):
    """Delivered superframes against the acquiring twin and the perfectly equalized one.

    delivered holds the LLR slots [pol, symbol, slot] of each whole superframe
    that the block or the bit-true chain delivered after lock. Returns the
    paired result of each twin, the acquiring twin itself and a text line.
    """
    from . import twin_acq, twin_chain
    config = acq_config or acquiring_config(point, lanes)
    acquired = twin_acq.run(samples, config)
    result = twin_acq.AcquiringResult(acquired)
    pairs, covered, unpaired = pair_superframes(delivered, result, output, config, step_nats)
    genie_config = twin_chain.TwinConfig(lanes=lanes, fmt=point.fmt, p=config.p, m=config.m, k=config.k,
                                         em_iter=config.em_iter, em_cand=config.em_cand, ma_len=config.ma_len,
                                         pn_var=config.pn_var, n0=float(n0_register(point.snr_db)))
    genie = twin_chain.run(twin_chain.samples_from_beats(genie_output.beats), genie_config)
    genie_pairs, _, _ = pair_superframes(delivered, genie, output, genie_config, step_nats)
    text = (f"{len(delivered)} superframes delivered, {len(result.superframes())} from the acquiring twin "
            f"(LOCKED at symbol {acquired.lock_symbol}), {len(covered)} paired, unpaired {unpaired}")
    same = paired(pairs) if pairs else None
    perfect = paired(genie_pairs) if genie_pairs else None
    return same, perfect, acquired, text
