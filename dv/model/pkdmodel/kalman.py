# =============================================================================
# kalman.py : bit-true model of the Kalman smoother
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

from .beat import BSEQ_W, Record, Settings, wrap_phase

DIV_NUM_W = 40
U24_MAX = (1 << 24) - 1
U28_MAX = (1 << 28) - 1
REGISTER_DEPTH = 16
DEFAULT_DISTANCE = 12288
ESTIMATE_DISTANCE = 8192
ESTIMATE_JOB_DELAY = 3
POSITION_MOD = 1 << 20
ENGINE_CYCLES = 250
LATENCY = 24


def job_cycles(k):
    """Last cycle of an N0 job after its start, when the set is written."""
    return 79 + 27 * k


# =============================================================================
# Gain engine arithmetic
# =============================================================================
def sat29(value):
    return max(0, min(value, (1 << 29) - 1))


def sat24(value):
    return max(0, min(int(value), U24_MAX))


def sat28(value):
    return max(0, min(int(value), U28_MAX))


def divide(numerator, denominator):
    """pkd_seq_div with NUM_W = 40, all ones for a zero divisor."""
    if denominator == 0:
        return (1 << DIV_NUM_W) - 1
    return (int(numerator) // int(denominator)) & ((1 << DIV_NUM_W) - 1)


def ratio(numerator, denominator):
    """U0.24 quotient of two values normalized to a 16-bit divisor."""
    shift = max(0, int(denominator).bit_length() - 16)
    return sat24(divide((numerator >> shift) << 24, denominator >> shift))


@dataclass
class GainSet:
    n0: int
    k: int
    p: int
    llr_scale: int
    j0: int
    j1: int
    v0: int
    v1: int
    v2: int
    forward: dict = field(default_factory=dict)
    backward: dict = field(default_factory=dict)


def compute_gains(settings, n0):
    """Gain set of a settings bank and an N0, as the gain engine forms it."""
    k = settings.k
    p = settings.p
    two_k = 2 * k

    llr_scale = sat28((divide(1 << 35, n0) + 1) >> 1)
    s29 = sat29(divide(settings.pn_var << 11, n0))
    v1 = sat24((s29 + 16) >> 5)
    q19 = sat29((p * s29 + 16) >> 5)

    # forward ratio sequences
    a = {1: 1 << 23}
    b = {1: 1 << 23}
    t = {}
    for i in range(2, two_k + 1):
        t[i] = a[i - 1] + ((q19 * b[i - 1]) >> 19)
        u = t[i] + b[i - 1]
        shift = max(0, u.bit_length() - 24)
        a[i] = t[i] >> shift
        b[i] = u >> shift

    gain24 = {i: ratio(a[i], b[i]) for i in range(2, two_k + 1)}
    smooth24 = {i: ratio(a[i], t[i + 1]) for i in range(k + 1, two_k)}
    j0 = ratio(a[k], t[k + 1])

    # variances in U5.19
    v19 = {1: 1 << 19}
    for i in range(2, two_k + 1):
        v19[i] = (gain24[i] + 16) >> 5
    w19 = {two_k: v19[two_k]}
    for i in range(two_k - 1, k, -1):
        c = (smooth24[i] ** 2 + (1 << 23)) >> 24
        d = max(0, v19[i] + q19 - w19[i + 1])
        w19[i] = max(0, v19[i] - ((c * d + (1 << 23)) >> 24))

    v0 = v19[k]
    v2 = max(0, v19[k] + q19 - w19[k + 1])
    j1 = sat24((min((1 << 24) - j0, U24_MAX) * settings.recip_p + (1 << 20)) >> 21)

    forward = {i: min((gain24[i] + 128) >> 8, 65535) for i in gain24}
    backward = {i: min((smooth24[i] + 128) >> 8, 65535) for i in smooth24}
    return GainSet(n0, k, p, llr_scale, j0, j1, v0, v1, v2, forward, backward)


# =============================================================================
# Window arithmetic
# =============================================================================
def run_window(phases, gains):
    """Forward mean m_K and delta of one polarization over 2K pilot phases."""
    k = gains.k
    two_k = 2 * k
    mean = {1: wrap_phase(phases[0])}
    for i in range(2, two_k + 1):
        error = wrap_phase(phases[i - 1] - mean[i - 1])
        mean[i] = wrap_phase((gains.forward[i] * error + (mean[i - 1] << 16) + (1 << 15)) >> 16)
    smooth = mean[two_k]
    for i in range(two_k - 1, k, -1):
        error = wrap_phase(smooth - mean[i])
        smooth = wrap_phase((gains.backward[i] * error + (mean[i] << 16) + (1 << 15)) >> 16)
    return mean[k], wrap_phase(smooth - mean[k])


def window_record(block_seq, gen, epoch, phases_x, phases_y, gains):
    mean_x, delta_x = run_window(phases_x, gains)
    mean_y, delta_y = run_window(phases_y, gains)
    return Record(
        block_seq=block_seq % (1 << BSEQ_W),
        gen=gen,
        epoch=epoch,
        mean_x=mean_x,
        delta_x=delta_x,
        mean_y=mean_y,
        delta_y=delta_y,
        j0=gains.j0,
        j1=gains.j1,
        v0=gains.v0,
        v1=gains.v1,
        v2=gains.v2,
        llr_scale=gains.llr_scale,
    )


# =============================================================================
# Transaction-level unit
# =============================================================================
@dataclass
class Pilot:
    phase_x: int
    phase_y: int
    block_seq: int
    sf: int
    epoch: int
    gen: int
    gains: GainSet = None
    position: int = 0


@dataclass
class PendingN0:
    """An N0 change from its request to its switch pilot."""

    bank: int
    gains: GainSet
    reference: int = 0
    distance: int = DEFAULT_DISTANCE
    start_cycle: int = None


def position_after(later, earlier):
    """Signed distance of two pilot positions modulo 2^20."""
    difference = (later - earlier) % POSITION_MOD
    return difference - POSITION_MOD if difference >= POSITION_MOD // 2 else difference


class KalmanModel:
    """pkd_kalman at the level of pilots in and records out.

    Cycle-dependent behaviour enters only through the optional cycle numbers,
    which tell the model whether an N0 job is still running when a commit
    stops it. Without them every job counts as complete.

    The N0 source is n0_default, or the monitors' estimate once one has
    arrived while n0_feedback is set. The switch point of every change is a
    pilot position, which follows from the stream alone. An estimate is taken
    with the state of the smoother when its window completes in stream order.
    The conditions that the unit takes in the cycle of the estimate (an open
    commit, lock_gen, the epoch of the last pilot, a commit in the three cycles
    after it) can differ from that state near a commit or a loss of frame, so
    tests keep estimates away from both.
    """

    def __init__(self, bank0=None, bank1=None, n0_default=10436):
        self.banks = [bank0 or Settings().with_recip(), bank1 or Settings().with_recip()]
        self.reset(n0_default)

    def reset(self, n0_default, cycle=0):
        self.bound = [compute_gains(self.banks[0], n0_default), None]
        self.lock_gen = 0
        self.pending = None
        self.open_commit = 0
        self.last_taken = None
        self.epoch_change = None
        self.last_switch = None
        self.estimate = None
        self.switches = []
        self._clear()

    def _clear(self):
        self.pilots = []
        self.dropped = 0
        self.next_block = 0

    # -------------------------------------------------------------------------
    # Settings and coefficients
    # -------------------------------------------------------------------------
    def newest_n0(self, n0_default, n0_feedback=False):
        """N0 that a commit computes with: the last estimate or n0_default."""
        if n0_feedback and self.estimate is not None:
            return self.estimate
        return n0_default

    def commit(self, bank, settings, n0_default, cycle=None, n0_feedback=False):
        self.banks[bank] = settings
        self.bound[bank] = compute_gains(settings, self.newest_n0(n0_default, n0_feedback))
        self.open_commit = bank
        pending = self.pending
        if pending is not None and (pending.bank == bank or self._job_running(pending, cycle)):
            self.pending = None

    def _job_running(self, pending, cycle):
        if cycle is None or pending.start_cycle is None:
            return False
        return cycle <= pending.start_cycle + job_cycles(pending.gains.k)

    def set_lock_gen(self, gen):
        if gen != self.lock_gen:
            self.lock_gen = gen
            self._clear()

    # -------------------------------------------------------------------------
    # N0 estimates
    # -------------------------------------------------------------------------
    def pilot_position(self, block):
        """Position of the pilot of a block, placed back from the last pilot taken."""
        last = self.last_taken
        back = (last.block_seq - block) % (1 << BSEQ_W)
        change = self.epoch_change
        if change is not None:
            since_change = (last.block_seq - change["block"]) % (1 << BSEQ_W)
            if since_change < back:
                return (change["position"] - ((change["block"] - block) % (1 << BSEQ_W)) * change["p"]) \
                    % POSITION_MOD
        return (last.position - back * self.banks[last.epoch].p) % POSITION_MOD

    def n0_update(self, value, block, gen, n0_feedback=True, cycle=None):
        """An n0_update of the monitors; returns True when it requests a change."""
        self.estimate = int(value)
        if not n0_feedback:
            return False
        if gen != self.lock_gen or self.pending is not None or self.open_commit is not None:
            return False
        if self.last_taken is None:
            return False
        reference = self.pilot_position(block)
        if self.last_switch is not None and position_after(reference, self.last_switch) < 0:
            return False
        bank = self.last_taken.epoch
        if self.bound[bank] is None or value == self.bound[bank].n0:
            return False
        start = None if cycle is None else cycle + ESTIMATE_JOB_DELAY
        self.pending = PendingN0(bank, compute_gains(self.banks[bank], int(value)), reference,
                                 ESTIMATE_DISTANCE, start)
        return True

    # -------------------------------------------------------------------------
    # Pilots in, records out
    # -------------------------------------------------------------------------
    def pilot(self, phase_x, phase_y, block_seq, sf, epoch, gen, n0_default=None, cycle=None,
              n0_feedback=False):
        """Take one pilot and return the records it makes ready, in order."""
        if gen != self.lock_gen:
            return []
        pilot = Pilot(wrap_phase(phase_x), wrap_phase(phase_y), block_seq, sf, epoch, gen)

        # position in the stream
        last = self.last_taken
        if last is not None:
            pilot.position = (last.position + self.banks[last.epoch].p) % POSITION_MOD
            if epoch != last.epoch:
                self.epoch_change = {"block": block_seq, "position": pilot.position,
                                     "p": self.banks[last.epoch].p}

        # a commit stays open up to its first pilot, which still sees it open
        commit_open = self.open_commit is not None
        if commit_open and epoch == self.open_commit:
            self.open_commit = None

        # switch of a pending change; the switch pilot finds it pending
        found_pending = self.pending is not None
        pending = self.pending
        if pending is not None and sf and position_after(pilot.position, pending.reference) >= pending.distance:
            self.bound[pending.bank] = pending.gains
            self.pending = None
            self.last_switch = pilot.position
            self.switches.append((block_seq, gen, pending.bank, pending.gains.n0))
        pilot.gains = self.bound[epoch]
        if pilot.gains is None:
            raise ValueError(f"pilot of epoch {epoch} before its bank was computed")

        # N0 change from n0_default
        uses_default = not (n0_feedback and self.estimate is not None)
        if (
            uses_default
            and n0_default is not None
            and not found_pending
            and not commit_open
            and n0_default != pilot.gains.n0
        ):
            self.pending = PendingN0(epoch, compute_gains(self.banks[epoch], n0_default), pilot.position,
                                     DEFAULT_DISTANCE, cycle)

        # register restart
        previous = self.pilots[-1].block_seq if self.pilots else None
        if previous is None or block_seq != (previous + 1) % (1 << BSEQ_W):
            self._clear()
        self.pilots.append(pilot)
        self.last_taken = pilot
        records = self._launch()

        # keep the register short
        surplus = len(self.pilots) - REGISTER_DEPTH
        oldest_needed = self.next_block - 4 - self.dropped
        if surplus > 0 and oldest_needed > 0:
            trim = min(surplus, oldest_needed)
            del self.pilots[:trim]
            self.dropped += trim
        return records

    def _launch(self):
        records = []
        while self.next_block - self.dropped < len(self.pilots):
            block = self.next_block
            local = block - self.dropped
            head = self.pilots[local]
            k = head.gains.k
            if block < k - 1:
                self.next_block += 1
                continue
            if local + k >= len(self.pilots):
                break
            window = self.pilots[local - k + 1 : local + k + 1]
            records.append(
                window_record(
                    head.block_seq,
                    head.gen,
                    head.epoch,
                    [item.phase_x for item in window],
                    [item.phase_y for item in window],
                    head.gains,
                )
            )
            self.next_block += 1
        return records


# =============================================================================
# Phase units
# =============================================================================
def phase_units(radians):
    return np.round(np.asarray(radians) * 65536.0 / (2.0 * np.pi)).astype(np.int64)


def radians(units):
    return np.asarray(units, dtype=float) * (2.0 * np.pi / 65536.0)
