# =============================================================================
# monitor.py : bit-true model of the signal monitors and pilot slips
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

from .beat import BSEQ_W, POLS, QPSK_AMP

AVG_LOG2_MIN = 6
AVG_LOG2_MAX = 12
AVG_LOG2_RESET = 8
U16_MAX = (1 << 16) - 1
U24_MAX = (1 << 24) - 1
COUNT_MOD = 1 << 16
BLOCK_MOD = 1 << BSEQ_W


def window_log2(avg_log2):
    return min(max(int(avg_log2), AVG_LOG2_MIN), AVG_LOG2_MAX)


NUM_W = 45
DEN_W = 37


def quotient(numerator, denominator):
    """pkd_seq_div with NUM_W = 45 and DEN_W = 37, all ones for a zero divisor."""
    numerator = int(numerator)
    denominator = int(denominator)
    if not (0 <= numerator < 1 << NUM_W and 0 <= denominator < 1 << DEN_W):
        raise ValueError(f"divider operands {numerator} / {denominator} out of range")
    if denominator == 0:
        return (1 << NUM_W) - 1
    return numerator // denominator


def sat16(value):
    return max(0, min(int(value), U16_MAX))


def pilot_point(code):
    """Known point {I, Q} of a 2-bit code, bit 0 for I and bit 1 for Q."""
    code = np.asarray(code, dtype=np.int64)
    return np.where(code & 1, QPSK_AMP, -QPSK_AMP), np.where(code & 2, QPSK_AMP, -QPSK_AMP)


# =============================================================================
# Results
# =============================================================================
@dataclass
class MonitorReading:
    """Every reading of one completed window."""

    snr: tuple
    evm_pilot: tuple
    evm_data: tuple
    n0: int
    count: int
    block: int
    gen: int
    log2: int
    pilot_sums: tuple = ()
    amplitude_sums: tuple = ()
    square_sums: tuple = ()
    data_sums: tuple = ()
    data_count: int = 0

    def register(self, name):
        """Value of a monitor register as software reads it."""
        if name == "MON_SNR":
            return self.snr[0] | (self.snr[1] << 16)
        if name == "MON_EVM_PILOT":
            return self.evm_pilot[0] | (self.evm_pilot[1] << 16)
        if name == "MON_EVM_DATA":
            return self.evm_data[0] | (self.evm_data[1] << 16)
        if name == "N0_ESTIMATE":
            return self.n0 | (1 << 31)
        if name == "MON_STATUS":
            return self.count
        raise KeyError(name)


def window_reading(pilot_sums, amplitude_sums, square_sums, data_sums, data_count, log2, count, block, gen):
    """Readings of a window; SNR and N0 come from the mean and variance of u."""
    variance = [int(square) - ((int(amplitude) * int(amplitude)) >> log2)
                for amplitude, square in zip(amplitude_sums, square_sums)]
    power = [int(amplitude) * int(amplitude) for amplitude in amplitude_sums]
    snr = tuple(sat16(quotient(power[pol] >> (log2 - 5), variance[pol])) for pol in range(POLS))
    evm_pilot = tuple(sat16(total >> (log2 + 2)) for total in pilot_sums)
    evm_data = tuple(sat16(quotient(total, 4 * data_count)) for total in data_sums)
    n0 = max(1, min(quotient(64 * (variance[0] + variance[1]), (power[0] + power[1]) >> (log2 + 13)), U24_MAX))
    return MonitorReading(snr, evm_pilot, evm_data, n0, count, block, gen, log2, tuple(pilot_sums),
                          tuple(amplitude_sums), tuple(square_sums), tuple(data_sums), data_count)


# =============================================================================
# Monitor
# =============================================================================
@dataclass
class RowEvents:
    """What one row at the demapper input gives: slips per polarization and a window."""

    slip: tuple = (0, 0)
    reading: MonitorReading = None


@dataclass
class SignalMonitor:
    """Pilot, in-phase pilot and data error sums of pkd_demap, one row at a time."""

    readings: list = field(default_factory=list)
    slips: list = field(default_factory=lambda: [0, 0])

    def __post_init__(self):
        self.reset()

    def reset(self):
        """aresetn: window, readings and count cleared."""
        self.readings = []
        self.slips = [0, 0]
        self.count = 0
        self.last_gen = None
        self._empty()

    def _empty(self):
        self.pilot_sums = [0, 0]
        self.amplitude_sums = [0, 0]
        self.square_sums = [0, 0]
        self.data_sums = [0, 0]
        self.pilots = 0
        self.data_count = 0
        self.log2 = None

    @property
    def latest(self):
        return self.readings[-1] if self.readings else None

    def empty(self):
        """A cycle with out_enable low or a new lock_gen: the window in progress is dropped."""
        self._empty()

    def row(self, phase_row, lock_gen, avg_log2=AVG_LOG2_RESET, out_enable=True, added=True):
        """Take the row at s_valid with the lock_gen, out_enable and MON_CTRL.AVG_LOG2 of its cycle.

        added is low for a counted row that does not reach the window five
        cycles later, which still gives its pilot slips.
        """
        if self.last_gen is not None and lock_gen != self.last_gen:
            self._empty()
        self.last_gen = lock_gen
        if not out_enable:
            self._empty()
        tag = phase_row.tag
        if not tag.sync or tag.gen != lock_gen or not out_enable:
            return RowEvents()
        lanes = phase_row.beat.i.shape[1]
        real = np.asarray(phase_row.beat.i, dtype=np.int64)
        imag = np.asarray(phase_row.beat.q, dtype=np.int64)
        lane = np.arange(lanes)
        valid = ((tag.lane_valid >> lane) & 1).astype(bool)
        train = ((tag.train_mask >> lane) & 1).astype(bool)
        has_pilot = bool(tag.grid) and bool(valid[tag.grid_lane])
        data = valid & ~train
        if has_pilot:
            data[tag.grid_lane] = False

        slip = (0, 0)
        if has_pilot:
            codes = np.array([tag.grid_sym_x, tag.grid_sym_y], dtype=np.int64)
            z_i = real[:, tag.grid_lane]
            z_q = imag[:, tag.grid_lane]

            # the sign bit of a part equal to its code bit puts it in the wrong half
            sign_i = (z_i < 0).astype(np.int64)
            sign_q = (z_q < 0).astype(np.int64)
            wrong = (sign_i == (codes & 1)) | (sign_q == ((codes >> 1) & 1))
            slip = tuple(int(item) for item in wrong)
            for pol in range(POLS):
                self.slips[pol] += slip[pol]
        if not added:
            return RowEvents(slip)

        # data lanes against the hard decisions
        error_i = real - np.asarray(phase_row.decision_i, dtype=np.int64)
        error_q = imag - np.asarray(phase_row.decision_q, dtype=np.int64)
        power = error_i**2 + error_q**2
        for pol in range(POLS):
            self.data_sums[pol] += int(power[pol, data].sum())
        self.data_count += int(np.count_nonzero(data))

        reading = None
        if has_pilot:
            if self.pilots == 0:
                self.log2 = window_log2(avg_log2)
            known_i, known_q = pilot_point(codes)
            pilot_power = (z_i - known_i) ** 2 + (z_q - known_q) ** 2
            # amplitude along the known point times sqrt(2), 724 at the nominal scale
            sign_known_i = np.where(codes & 1, 1, -1)
            sign_known_q = np.where(codes & 2, 1, -1)
            amplitude = sign_known_i * z_i + sign_known_q * z_q
            for pol in range(POLS):
                self.pilot_sums[pol] += int(pilot_power[pol])
                self.amplitude_sums[pol] += int(amplitude[pol])
                self.square_sums[pol] += int(amplitude[pol]) ** 2
            self.pilots += 1
            if self.pilots == 1 << self.log2:
                self.count = (self.count + 1) % COUNT_MOD
                block = tag.block_seq if tag.grid_lane == 0 else (tag.block_seq + 1) % BLOCK_MOD
                reading = window_reading(self.pilot_sums, self.amplitude_sums, self.square_sums, self.data_sums,
                                         self.data_count, self.log2, self.count, block, tag.gen)
                self.readings.append(reading)
                self._empty()
        return RowEvents(slip, reading)
