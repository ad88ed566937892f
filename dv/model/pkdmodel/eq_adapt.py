# =============================================================================
# eq_adapt.py : cycle model of the equalizer tap bank
# =============================================================================
from collections import defaultdict

import numpy as np

from .beat import MAX_TAPS, POLS, to_signed
from .mimo import CENTRE_TAP, centre_spike

# =============================================================================
# Request timing
# =============================================================================
WRITE_DELAY = 2
RESET_DELAY = 2
SHIFT_DELAY = 2
RELOAD_DELAY = 10
RELOAD_ENERGY_AT = 1
RELOAD_MIRROR_AT = 8
TAP_MIN = -32768
TAP_MAX = 32767
# Guard bits below a tap LSB. The fine value of a tap part is tap·2^8 plus its
# guard bits, which hold the accumulated tap plus half an LSB, so the tap is
# the accumulator rounded.
FRAC_BITS = 8
FRAC_HALF = 1 << (FRAC_BITS - 1)
FINE_MIN = TAP_MIN << FRAC_BITS
FINE_MAX = (TAP_MAX << FRAC_BITS) | ((1 << FRAC_BITS) - 1)


def negate(value):
    return TAP_MAX if value == TAP_MIN else -value


def window_mask(taps_count):
    half = (taps_count - 1) // 2
    keep = np.zeros(MAX_TAPS, dtype=bool)
    keep[CENTRE_TAP - half:CENTRE_TAP + half + 1] = True
    return keep


def decode_address(address):
    """Output, input and tap of a window address, or None when it is ignored."""
    tap = address & 0xF
    if tap == 15 or (address >> 6) & 0x3:
        return None
    return (address >> 5) & 1, (address >> 4) & 1, tap


def centroid(tap_i, tap_q):
    energy = []
    for tap in range(MAX_TAPS):
        total = 0
        for source in range(POLS):
            total += int(tap_i[0, source, tap]) ** 2 + int(tap_q[0, source, tap]) ** 2
        energy.append(total >> 10)
    total_energy = sum(energy)
    if total_energy == 0:
        return CENTRE_TAP
    weighted = sum(tap * value for tap, value in enumerate(energy))
    return sum(1 for index in range(14) if 2 * weighted >= (2 * index + 1) * total_energy)


def reload_row(tap_i, tap_q, centre):
    """Second row as the conjugate-reversed complement of the first, about centre."""
    new_i = np.zeros((POLS, MAX_TAPS), dtype=np.int64)
    new_q = np.zeros((POLS, MAX_TAPS), dtype=np.int64)
    for tap in range(MAX_TAPS):
        mirror = 2 * centre - tap
        if not 0 <= mirror < MAX_TAPS:
            continue
        # hyy = conj(hxx)
        new_i[1, tap] = tap_i[0, 0, mirror]
        new_q[1, tap] = negate(int(tap_q[0, 0, mirror]))
        # hyx = -conj(hxy)
        new_i[0, tap] = negate(int(tap_i[0, 1, mirror]))
        new_q[0, tap] = tap_q[0, 1, mirror]
    return new_i, new_q


def shift_row(row, symbols):
    shifted = np.zeros_like(row)
    for tap in range(MAX_TAPS):
        source = tap + 2 * symbols
        if 0 <= source < MAX_TAPS:
            shifted[..., tap] = row[..., source]
    return shifted


# =============================================================================
# Model
# =============================================================================
class TapBank:
    """Tap bus, taps_load and tap_rdata cycle by cycle for stamped requests."""

    def __init__(self, taps_count=15, keep_history=True):
        self.tap_i, self.tap_q = centre_spike()
        self.frac_i = np.full_like(self.tap_i, FRAC_HALF)
        self.frac_q = np.full_like(self.tap_q, FRAC_HALF)
        self.keep_history = keep_history
        self.reload_ids = 0
        self.cycle = 0
        self.events = defaultdict(list)
        self.history = {}
        self.fractions = {}
        self.loads = {}
        self.reads = {}
        self.read_request = {}
        self.count_at = {}
        self.taps_count = taps_count
        self.last_count = taps_count
        self.reload_energy = {}
        self.reload_mirror = {}
        self._pending = {}
        self.history[0] = (self.tap_i.copy(), self.tap_q.copy())
        self.loads[0] = 0

    # requests sampled in a cycle
    def tap_write(self, cycle, address, data):
        decoded = decode_address(address)
        if decoded is not None:
            real = to_signed(data, 16)
            imag = to_signed(data >> 16, 16)
            self.events[cycle + WRITE_DELAY].append(("write", decoded, real, imag))

    def tap_read(self, cycle, address):
        self.read_request[cycle] = address

    def bank_reset(self, cycle):
        self.events[cycle + RESET_DELAY].append(("reset",))

    def row_shift(self, cycle, symbols):
        self.events[cycle + SHIFT_DELAY].append(("shift", to_signed(symbols, 4)))

    def row_reload(self, cycle):
        """Reload requested at the port in cycle; returns the request's id."""
        request = self.reload_ids
        self.reload_ids += 1
        self.events[cycle + RELOAD_DELAY].append(("reload", request))
        self.reload_energy.setdefault(cycle + RELOAD_ENERGY_AT, []).append(request)
        self.reload_mirror.setdefault(cycle + RELOAD_MIRROR_AT, []).append(request)
        return request

    def set_taps_count(self, cycle, taps_count):
        self.count_at[cycle] = taps_count

    def _count(self, cycle):
        chosen = self.taps_count
        for when in sorted(self.count_at):
            if when <= cycle:
                chosen = self.count_at[when]
        return chosen

    def advance(self, cycle):
        """Compute every cycle up to and including cycle."""
        while self.cycle < cycle:
            self.cycle += 1
            self._step(self.cycle)

    def _before_step(self, cycle):
        """Hook for the adaptation, which adds its own events for this cycle."""

    def _applied(self, cycle, events, reset):
        """Hook called with the events that took effect in this cycle."""

    def _step(self, cycle):
        self._before_step(cycle)
        events = self.events.pop(cycle, [])
        kinds = [event[0] for event in events]
        tap_i = self.tap_i.copy()
        tap_q = self.tap_q.copy()
        frac_i = self.frac_i.copy()
        frac_q = self.frac_q.copy()
        changed = bool(events)

        if "reset" in kinds:
            tap_i, tap_q = centre_spike()
            frac_i[:] = FRAC_HALF
            frac_q[:] = FRAC_HALF
            for event in events:
                if event[0] == "reload":
                    self._pending.pop(event[1], None)
        else:
            # an update first, then row operations, then window writes
            for event in events:
                if event[0] == "update":
                    fine_i = np.clip((tap_i << FRAC_BITS) + frac_i - event[1], FINE_MIN, FINE_MAX)
                    fine_q = np.clip((tap_q << FRAC_BITS) + frac_q - event[2], FINE_MIN, FINE_MAX)
                    tap_i, frac_i = fine_i >> FRAC_BITS, fine_i & ((1 << FRAC_BITS) - 1)
                    tap_q, frac_q = fine_q >> FRAC_BITS, fine_q & ((1 << FRAC_BITS) - 1)
            reloads = [event for event in events if event[0] == "reload"]
            shifts = [event for event in events if event[0] == "shift"]
            if reloads:
                centre, row_i, row_q = self._pending.pop(reloads[-1][1])
                new_i, new_q = reload_row(row_i, row_q, centre)
                tap_i[1] = new_i
                tap_q[1] = new_q
            elif shifts:
                # the shift reads the bus of the cycle before, so it replaces
                # an update of the second row that shows in the same cycle
                symbols = shifts[-1][1]
                tap_i[1] = shift_row(self.tap_i[1], symbols)
                tap_q[1] = shift_row(self.tap_q[1], symbols)
            if reloads or shifts:
                frac_i[1] = FRAC_HALF
                frac_q[1] = FRAC_HALF
            for event in events:
                if event[0] == "write":
                    (output, source, tap), real, imag = event[1], event[2], event[3]
                    tap_i[output, source, tap] = real
                    tap_q[output, source, tap] = imag
                    frac_i[output, source, tap] = FRAC_HALF
                    frac_q[output, source, tap] = FRAC_HALF

        count = self._count(cycle - 1)
        previous_count = self._count(cycle - 2)
        keep = window_mask(count)
        tap_i[..., ~keep] = 0
        tap_q[..., ~keep] = 0
        frac_i[..., ~keep] = FRAC_HALF
        frac_q[..., ~keep] = FRAC_HALF
        self.frac_i, self.frac_q = frac_i, frac_q
        if count != previous_count:
            changed = True

        self.tap_i, self.tap_q = tap_i, tap_q
        self._applied(cycle, events, "reset" in kinds)
        if self.keep_history:
            self.history[cycle] = (tap_i.copy(), tap_q.copy())
            self.fractions[cycle] = (frac_i.copy(), frac_q.copy())
            self.loads[cycle] = int(changed)
        else:
            self.history = {cycle: (tap_i, tap_q)}
            self.loads = {cycle: int(changed)}

        # reload snapshots read the bus as it stands in this cycle
        for request in self.reload_energy.pop(cycle, []):
            self._pending[request] = (centroid(tap_i, tap_q), None, None)
        for request in self.reload_mirror.pop(cycle, []):
            centre = self._pending[request][0]
            self._pending[request] = (centre, tap_i.copy(), tap_q.copy())

        address = self.read_request.pop(cycle - 1, None)
        if address is not None:
            previous = self.history.get(cycle - 1)
            decoded = decode_address(address)
            if decoded is None or previous is None:
                self.reads[cycle] = 0 if decoded is None else None
            else:
                output, source, tap = decoded
                real = int(previous[0][output, source, tap]) & 0xFFFF
                imag = int(previous[1][output, source, tap]) & 0xFFFF
                self.reads[cycle] = real | (imag << 16)

    def bus(self, cycle):
        self.advance(cycle)
        return self.history[cycle]

    def taps_load(self, cycle):
        self.advance(cycle)
        return self.loads[cycle]

    def fine(self, cycle):
        """Tap parts with their guard bits, tap·2^8 + guard, as held at the end of cycle."""
        self.advance(cycle)
        tap_i, tap_q = self.history[cycle]
        frac_i, frac_q = self.fractions.get(cycle, (np.full_like(tap_i, FRAC_HALF), np.full_like(tap_q, FRAC_HALF)))
        return (tap_i << FRAC_BITS) + frac_i, (tap_q << FRAC_BITS) + frac_q

    def read_data(self, cycle):
        self.advance(cycle)
        return self.reads.get(cycle)


# =============================================================================
# Adaptation formats
# =============================================================================
FROZEN = 0
CMA = 1
RDE = 2
DD = 3

SEQ_CMA = 1
SEQ_LOCKED = 5

REG_DELAY = 20
TERM_ADDED_AT = 15
DD_ADDED_AT = 3
UPDATE_SHOWS_AFTER = 3
STAT_ADDED_AT = 10
DETECT_AFTER_BLOCK = 6
THRESHOLD_AFTER_BLOCK = 2
DETECT_RELOAD_AT = 9
RESTART_DELAY = 2

REG_BITS = 6
REG_LIMIT = 1 << (REG_BITS - 1)
ERROR_W = 16
STAT_MEAN_LIMIT = 1 << 15
STAT_ENERGY_LIMIT = (1 << 16) - 1
LAGS = np.arange(-7, 8)
SPAN = MAX_TAPS

EQ_STEP_RESET = 4 | (5 << 8) | (8 << 16) | (2 << 24)
EQ_BLOCK_RESET = 15
EQ_DD_RESET = 12 | (6 << 8) | (1 << 16)
TRACK_SHIFT_RESET = (EQ_DD_RESET >> 8) & 0x1F
SETTLE_RESET = (EQ_DD_RESET >> 16) & 0xFF
SETTLE_BLOCKS = 16
SETTLE_SHIFT_DROP = 2
DD_COUNT_MAX = (1 << 12) - 1
VELOCITY_W = 24
VELOCITY_MIN = -(1 << (VELOCITY_W - 1))
VELOCITY_MAX = (1 << (VELOCITY_W - 1)) - 1
EQ_SING_RESET = 1 | (1 << 1) | (8 << 4) | (128 << 8)
EQ_CONV_RESET = 7 | (84 << 8) | (4 << 16) | (4 << 20) | (94 << 24)
COST_LIMIT = 65535
RUN_LIMIT = 15
STALL_LIMIT = 7
AVG_LIMIT = 255
SMOOTH_FRAC = 16
SETTLED_AFTER_BLOCK = 3


def fixed_levels(fmt):
    from .frame import FIXED_LEVELS
    return FIXED_LEVELS[fmt]


def cma_radius(fmt):
    """round(E|x|^4 / E|x|^2) over the fixed constellation of a format."""
    levels = np.array(fixed_levels(fmt), dtype=np.int64)
    both = np.concatenate([-levels, levels])
    power = (both[:, None] ** 2 + both[None, :] ** 2).ravel()
    fourth = int(np.sum(power**2))
    second = int(np.sum(power))
    return (2 * fourth + second) // (2 * second)


def rde_rings(fmt):
    levels = fixed_levels(fmt)
    return sorted({a * a + b * b for a in levels for b in levels})


def nearest_ring(power, rings):
    """Ring of the format for power p, ties to the larger ring."""
    rings = np.asarray(rings, dtype=np.int64)
    bounds = (rings[:-1] + rings[1:] + 1) // 2
    return rings[np.searchsorted(bounds, power, side="right")]


def blind_error(y_i, y_q, radius):
    """CMA or RDE error of one output: (eI, eQ) for symbol parts and R^2."""
    power = y_i * y_i + y_q * y_q
    distance = (power - radius + (1 << 9)) >> 10
    return (y_i * distance + (1 << 9)) >> 10, (y_q * distance + (1 << 9)) >> 10


def quantize_regressor(samples):
    return np.clip((samples + 8) >> 4, -REG_LIMIT, REG_LIMIT - 1)


def pack_regressor(reg_i, reg_q):
    """reg_[iq][input, tap] into the 360-bit regressor word."""
    word = 0
    for source in range(POLS):
        for tap in range(MAX_TAPS):
            offset = (source * MAX_TAPS + tap) * 2 * REG_BITS
            part = (int(reg_i[source, tap]) & 0x3F) | ((int(reg_q[source, tap]) & 0x3F) << REG_BITS)
            word |= part << offset
    return word


def unpack_regressor(word):
    reg_i = np.zeros((POLS, MAX_TAPS), dtype=np.int64)
    reg_q = np.zeros((POLS, MAX_TAPS), dtype=np.int64)
    for source in range(POLS):
        for tap in range(MAX_TAPS):
            part = word >> ((source * MAX_TAPS + tap) * 2 * REG_BITS)
            reg_i[source, tap] = to_signed(part & 0x3F, REG_BITS)
            reg_q[source, tap] = to_signed((part >> REG_BITS) & 0x3F, REG_BITS)
    return reg_i, reg_q


def pack_error(err_i, err_q):
    """Errors of outputs X and Y into the 64-bit DD error word."""
    word = 0
    for output in range(POLS):
        part = (int(err_i[output]) & 0xFFFF) | ((int(err_q[output]) & 0xFFFF) << ERROR_W)
        word |= part << (32 * output)
    return word


def unpack_error(word):
    err_i = np.array([to_signed((word >> (32 * output)) & 0xFFFF, ERROR_W) for output in range(POLS)])
    err_q = np.array([to_signed((word >> (32 * output + ERROR_W)) & 0xFFFF, ERROR_W) for output in range(POLS)])
    return err_i.astype(np.int64), err_q.astype(np.int64)


def gradient(err_i, err_q, reg_i, reg_q):
    """g[o, i, k] = e_o conj(r_i[k]) as real and imaginary parts."""
    g_re = err_i[:, None, None] * reg_i[None] + err_q[:, None, None] * reg_q[None]
    g_im = err_q[:, None, None] * reg_i[None] - err_i[:, None, None] * reg_q[None]
    return g_re, g_im


def update_step(block_sum, shift):
    """Δ of a block sum in units of 2^-8 of a tap LSB."""
    fine = block_sum << FRAC_BITS
    if shift == 0:
        return fine
    return (fine + (1 << (shift - 1))) >> shift


def tracking_step(velocity, block_sum, track_shift):
    """Tap step ν of a DD block and the velocity V' that it leaves.

    V and ν are both in units of 2^-8 of a tap LSB, the unit of the fine tap
    value, so ν is V.
    """
    if track_shift == 0:
        zero = np.zeros_like(block_sum)
        return zero, zero.copy()
    nu = velocity.copy()
    increment = (block_sum + (1 << (track_shift - 1))) >> track_shift
    return nu, np.clip(velocity + increment, VELOCITY_MIN, VELOCITY_MAX)


def effective_mode(eq_ctrl, seq_state):
    if (eq_ctrl >> 4) & 1:
        return FROZEN
    forced = eq_ctrl & 0x3
    if forced:
        return forced
    if seq_state == SEQ_CMA:
        return CMA
    if SEQ_CMA < seq_state < SEQ_LOCKED:
        return RDE
    if seq_state == SEQ_LOCKED:
        return DD
    return FROZEN


def step_shift(eq_step, mode):
    return (eq_step >> {CMA: 0, RDE: 8, DD: 16}[mode]) & 0x1F


def sing_fields(eq_sing):
    log_terms = min(max((eq_sing >> 4) & 0xF, 4), 10)
    return eq_sing & 1, (eq_sing >> 1) & 1, log_terms, (eq_sing >> 8) & 0xFF


def round8(value):
    return (value + (1 << 7)) >> 8


def statistic_term(x_i, x_q, y_i, y_q):
    """Correlation and energy terms for X at symbol s - 7 and Y at s - m, m = 0 to 14.

    y_[iq][m] is the Y output of symbol s - m. Lag d uses y[7 + d].
    """
    chosen_i = y_i[7 + LAGS]
    chosen_q = y_q[7 + LAGS]
    corr_re = round8(x_i * chosen_i + x_q * chosen_q)
    corr_im = round8(x_q * chosen_i - x_i * chosen_q)
    energy_x = round8(x_i * x_i + x_q * x_q)
    energy_y = round8(y_i[7] * y_i[7] + y_q[7] * y_q[7])
    return corr_re, corr_im, energy_x, energy_y


def singular_lags(sums, log_terms, threshold):
    """Lags whose block means pass the threshold, from the block sums."""
    corr_re, corr_im, energy_x, energy_y = sums
    mean_re = np.clip(corr_re >> log_terms, -STAT_MEAN_LIMIT, STAT_MEAN_LIMIT - 1)
    mean_im = np.clip(corr_im >> log_terms, -STAT_MEAN_LIMIT, STAT_MEAN_LIMIT - 1)
    mean_x = min(max(energy_x >> log_terms, 0), STAT_ENERGY_LIMIT)
    mean_y = min(max(energy_y >> log_terms, 0), STAT_ENERGY_LIMIT)
    left = 256 * (mean_re * mean_re + mean_im * mean_im)
    return LAGS[left >= threshold * mean_x * mean_y]


# =============================================================================
# Adaptation model
# =============================================================================
class Schedule:
    """A value on an input port from a cycle on."""

    def __init__(self, initial):
        self.cycles = [0]
        self.values = [initial]

    def set(self, cycle, value):
        while self.cycles and self.cycles[-1] >= cycle and len(self.cycles) > 1:
            self.cycles.pop()
            self.values.pop()
        if self.cycles[-1] >= cycle:
            self.values[-1] = value
        else:
            self.cycles.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        index = int(np.searchsorted(self.cycles, cycle, side="right")) - 1
        return self.values[max(index, 0)]


class EqAdapt(TapBank):
    """pkd_eq_adapt with pkd_mimo_eq, cycle by cycle.

    Every input other than the T/2 beats is given ahead with its cycle. T/2
    beats are given in cycle order through beat(), which returns the
    equalizer output of that beat.
    """

    def __init__(self, lanes=16, taps_count=15, fmt=2, keep_history=True):
        super().__init__(taps_count, keep_history)
        from .mimo import MimoEq
        self.lanes = lanes
        self.mimo = MimoEq(lanes)
        self.format = Schedule(fmt)
        self.eq_ctrl = Schedule(0)
        self.seq_state = Schedule(7)
        self.eq_step = Schedule(EQ_STEP_RESET)
        self.eq_block = Schedule(EQ_BLOCK_RESET)
        self.eq_sing = Schedule(EQ_SING_RESET)
        self.eq_conv = Schedule(EQ_CONV_RESET)
        self.cost_sum = 0
        self.cost_count = 0
        self.cost_mean = 0
        self.cost_run = 0
        self.run_level = Schedule(0)
        self.conv_status_log = []
        self.smooth = 0
        self.smooth_low = 0
        self.stall = 0
        self.smooth_first = True
        self.settle_level = Schedule((0, 0, 0))
        self.settle_log = []
        self.eq_dd_track = Schedule(TRACK_SHIFT_RESET)
        self.eq_dd_settle = Schedule(SETTLE_RESET)
        self.restarts = set()
        self.trainings = set()
        self.dd_terms = {}
        self.bank_resets = set()

        self.mode = FROZEN
        self.beats_seen = 0
        self.symbols_seen = 0
        self.samples = np.zeros((2, POLS, SPAN - 2), dtype=np.int64)
        self.outputs = np.zeros((2, POLS, SPAN), dtype=np.int64)
        self.t2_beats = {}

        self.blind_terms = {}
        self.stat_terms = {}
        self.accumulator = np.zeros((2, POLS, POLS, MAX_TAPS), dtype=np.int64)
        self.velocity = np.zeros((2, POLS, POLS, MAX_TAPS), dtype=np.int64)
        self.dd_blocks = 0
        self.count = 0
        self.updates = {}
        self.stat_sums = None
        self.stat_count = 0
        self.detections = {}
        self.skip_next = False
        self.status_pending = {}

        self.statuses = {}
        self.status_lag = 0
        self.status_rule = 0
        self.update_count = 0
        self.status_log = []
        self.sing_pulses = []
        self.reload_pulse = {}
        self.blocks_done = 0
        self.terms_added = 0
        self.moving_blocks = 0
        self.saturated_blocks = 0

    # -------------------------------------------------------------------------
    # Inputs given ahead
    # -------------------------------------------------------------------------
    def set_format(self, cycle, fmt):
        self.format.set(cycle, fmt)

    def set_eq_ctrl(self, cycle, value):
        self.eq_ctrl.set(cycle, value)

    def set_seq_state(self, cycle, value):
        self.seq_state.set(cycle, value)

    def set_eq_step(self, cycle, value):
        self.eq_step.set(cycle, value)

    def set_eq_block(self, cycle, value):
        self.eq_block.set(cycle, value)

    def set_eq_sing(self, cycle, value):
        self.eq_sing.set(cycle, value)

    def set_eq_conv(self, cycle, value):
        self.eq_conv.set(cycle, value)

    def set_eq_dd_track(self, cycle, value):
        self.eq_dd_track.set(cycle, value)

    def set_eq_dd_settle(self, cycle, value):
        self.eq_dd_settle.set(cycle, value)

    def seq_restart(self, cycle):
        self.restarts.add(cycle)
        self.events[cycle + RESTART_DELAY].append(("reset",))

    def bank_reset(self, cycle):
        self.bank_resets.add(cycle)
        super().bank_reset(cycle)

    def same_training(self, cycle):
        self.trainings.add(cycle)

    def dd_term(self, cycle, pilot, error_word, regressor_word):
        self.dd_terms[cycle] = (bool(pilot), error_word, regressor_word)

    # -------------------------------------------------------------------------
    # Modes
    # -------------------------------------------------------------------------
    def mode_at(self, cycle):
        """Effective mode in a cycle, registered from the controls a cycle earlier."""
        if cycle <= 0:
            return FROZEN
        return effective_mode(self.eq_ctrl.at(cycle - 1), self.seq_state.at(cycle - 1))

    def clear_at(self, cycle):
        return ((cycle - 1) in self.bank_resets or (cycle - 1) in self.restarts
                or self.mode_at(cycle) != self.mode_at(cycle - 1))

    # -------------------------------------------------------------------------
    # Cycle
    # -------------------------------------------------------------------------
    def _before_step(self, cycle):
        mode = self.mode_at(cycle)
        self.mode = mode
        clear = self.clear_at(cycle)
        blind = self.blind_terms.pop(cycle, None)
        stat = self.stat_terms.pop(cycle, None)
        dd = self.dd_terms.get(cycle - DD_ADDED_AT)

        if clear:
            # the velocity that a block completed in the cycle before would leave is lost too
            self.accumulator[:] = 0
            self.velocity[:] = 0
            self.dd_blocks = 0
            self.count = 0
            self.stat_sums = None
            self.stat_count = 0
            self.skip_next = False
            self._measure_clear(cycle)
            for when in [when for when in self.updates if when >= cycle + 2]:
                del self.updates[when]
            for when in [when for when in self.detections if when >= cycle + 1]:
                del self.detections[when]
        else:
            term = None
            if blind is not None and blind[0] == mode:
                term = blind[1]
                if mode == CMA:
                    self._measure(cycle, blind[2])
            elif dd is not None and mode == DD and self.mode_at(cycle - DD_ADDED_AT) == DD:
                term = self._dd_gradient(cycle, dd)
            if term is not None:
                self._accumulate(cycle, mode, term)
            if stat is not None and stat[0] == mode and mode in (CMA, RDE):
                self._statistic(cycle, stat[1])

        # status of the detection a cycle earlier
        if cycle in self.status_pending:
            self.status_lag, self.status_rule = self.status_pending.pop(cycle)

        # both rules; a detection made in the cycle of a clear stands
        training = sing_fields(self.eq_sing.at(cycle - 1))[1]
        # a clear in the pulse's own cycle cancels the detection due a cycle later
        training_hit = bool(training and (cycle - 1) in self.trainings and self.mode_at(cycle - 1) in (CMA, RDE)
                            and not self.clear_at(cycle - 1))
        lag = None
        block = self.detections.pop(cycle, None)
        if block is not None:
            sums, log_terms = block
            threshold = sing_fields(self.eq_sing.at(cycle - DETECT_AFTER_BLOCK + THRESHOLD_AFTER_BLOCK))[3]
            lags = singular_lags(sums, log_terms, threshold)
            if len(lags):
                lag = int(lags.min())
        if lag is not None or training_hit:
            self._detect(cycle, lag)

        update = self.updates.pop(cycle, None)
        if update is not None:
            self.events[cycle].insert(0, ("update", update[0], update[1]))

    # -------------------------------------------------------------------------
    # Convergence measure
    # -------------------------------------------------------------------------
    def _measure(self, cycle, cost):
        """A CMA cost term added in cycle, so in the sum from cycle + 1."""
        terms = 1 << min(max(self.eq_conv.at(cycle) & 0xF, 4), 10)
        self.cost_sum += cost
        self.cost_count += 1
        if self.cost_count < terms:
            return
        self.cost_mean = min(self.cost_sum // terms, COST_LIMIT)
        passed = self.cost_mean <= (self.eq_conv.at(cycle + 1) >> 8) & 0xFF
        self.cost_run = min(self.cost_run + 1, RUN_LIMIT) if passed else 0
        self.cost_sum = 0
        self.cost_count = 0
        self.run_level.set(cycle + 2, self.cost_run)
        self.conv_status_log.append((cycle + 2, self.cost_mean | (self.cost_run << 16)))
        self._smooth(cycle + SETTLED_AFTER_BLOCK, self.cost_mean)

    def _smooth(self, when, mean):
        # smoothed mean and low mark in U16.4
        target = SMOOTH_FRAC * mean
        if self.smooth_first:
            self.smooth = target
            self.smooth_low = target
            self.stall = 0
            self.smooth_first = False
        else:
            self.smooth += (target - self.smooth) >> 2
            if self.smooth <= self.smooth_low - SMOOTH_FRAC:
                self.smooth_low = self.smooth
                self.stall = 0
            else:
                self.stall = min(self.stall + 1, STALL_LIMIT)
        state = (self.smooth, self.smooth_low, self.stall)
        self.settle_level.set(when, state)
        self.settle_log.append((when,) + state)

    def _measure_clear(self, cycle):
        self.cost_sum = 0
        self.cost_count = 0
        self.cost_run = 0
        if self.run_level.at(cycle + 1):
            self.run_level.set(cycle + 1, 0)
            self.conv_status_log.append((cycle + 1, self.cost_mean))

        # The result of a block whose mean shows in cycle + 1 is still in
        # flight and is dropped with the older one, so the first block after
        # the clear is one that completes after it.
        self.smooth = 0
        self.smooth_low = 0
        self.stall = 0
        self.smooth_first = True
        if self.settle_level.at(cycle + 1) != (0, 0, 0) or self.settle_level.cycles[-1] > cycle + 1:
            self.settle_level.set(cycle + 1, (0, 0, 0))
            self.settle_log.append((cycle + 1, 0, 0, 0))

    def settled(self, cycle):
        """Settled rule of the measure in cycle, with SETTLE and CEILING of that cycle."""
        self.advance(cycle - 1)
        smooth, _, stall = self.settle_level.at(cycle)
        conv = self.eq_conv.at(cycle)
        return stall >= max((conv >> 20) & 0x7, 1) and smooth <= SMOOTH_FRAC * ((conv >> 24) & 0xFF)

    def eq_converged(self, cycle):
        """eq_converged in cycle, once every cycle before it is computed."""
        self.advance(cycle - 1)
        run = self.run_level.at(cycle) >= max((self.eq_conv.at(cycle) >> 16) & 0xF, 1)
        return run or self.settled(cycle)

    def conv_status(self, cycle):
        """EQ_CONV_STATUS in cycle."""
        self.advance(cycle - 1)
        run = self.run_level.at(cycle)
        mean = next((word & 0xFFFF for when, word in reversed(self.conv_status_log) if when <= cycle), 0)
        smooth, _, stall = self.settle_level.at(cycle)
        average = min(smooth // SMOOTH_FRAC, AVG_LIMIT)
        return mean | (run << 16) | (int(self.eq_converged(cycle)) << 20) | (stall << 21) | (average << 24)

    def _dd_gradient(self, cycle, dd):
        pilot, error_word, regressor_word = dd
        err_i, err_q = unpack_error(error_word)
        if pilot:
            gain = (self.eq_step.at(cycle - DD_ADDED_AT) >> 24) & 0x3
            err_i = np.clip(err_i << gain, TAP_MIN, TAP_MAX)
            err_q = np.clip(err_q << gain, TAP_MIN, TAP_MAX)
        reg_i, reg_q = unpack_regressor(regressor_word)
        return gradient(err_i, err_q, reg_i, reg_q)

    def _accumulate(self, cycle, mode, term):
        self.accumulator[0] += term[0]
        self.accumulator[1] += term[1]
        self.count += 1
        self.terms_added += 1
        length = (self.eq_block.at(cycle) & 0x3FF) + 1
        if self.count >= length:
            shift = step_shift(self.eq_step.at(cycle), mode)
            if mode == DD:
                if self.dd_blocks < SETTLE_BLOCKS * self.eq_dd_settle.at(cycle):
                    shift = max(shift - SETTLE_SHIFT_DROP, 0)
                self.dd_blocks = min(self.dd_blocks + 1, DD_COUNT_MAX)
            delta = update_step(self.accumulator, shift)
            if mode == DD:
                nu, self.velocity = tracking_step(self.velocity, self.accumulator, self.eq_dd_track.at(cycle))
                delta = delta + nu
                self.moving_blocks += int(nu.any())
                self.saturated_blocks += int(((self.velocity == VELOCITY_MIN) | (self.velocity == VELOCITY_MAX)).any())
            self.updates[cycle + UPDATE_SHOWS_AFTER] = (delta[0].copy(), delta[1].copy())
            self.accumulator[:] = 0
            self.count = 0
            self.blocks_done += 1

    def _statistic(self, cycle, term):
        log_terms = sing_fields(self.eq_sing.at(cycle))[2]
        if self.stat_sums is None:
            self.stat_sums = [np.zeros(len(LAGS), dtype=np.int64), np.zeros(len(LAGS), dtype=np.int64), 0, 0]
        for index in range(4):
            self.stat_sums[index] = self.stat_sums[index] + term[index]
        self.stat_count += 1
        if self.stat_count >= (1 << log_terms):
            sums = self.stat_sums
            self.stat_sums = None
            self.stat_count = 0
            if self.skip_next:
                self.skip_next = False
                return
            self.detections[cycle + DETECT_AFTER_BLOCK] = (sums, log_terms)

    def _detect(self, cycle, lag):
        # a detection acts as a reload requested at the port a cycle earlier
        request = self.row_reload(cycle - 1)
        self.reload_pulse[cycle + DETECT_RELOAD_AT] = request
        self.skip_next = True
        status = (lag, 0) if lag is not None else (0, 1)
        self.status_pending[cycle + 1] = status
        self.status_log.append((cycle,) + status)

    def _applied(self, cycle, events, reset):
        if reset:
            self.reload_pulse.pop(cycle, None)
        else:
            if any(event[0] == "update" for event in events):
                self.update_count = (self.update_count + 1) & 0xFFFF
            if cycle in self.reload_pulse:
                self.reload_pulse.pop(cycle)
                self.sing_pulses.append(cycle)
        if self.keep_history:
            self.statuses[cycle] = self.current_status()

    # -------------------------------------------------------------------------
    # Beats
    # -------------------------------------------------------------------------
    def beat(self, cycle, half_beat):
        """Filter a T/2 beat at s_valid in cycle and form its terms."""
        self.advance(cycle)
        self.mimo.load(self.tap_i, self.tap_q)
        out = self.mimo.step(half_beat)
        order = half_beat.symbol_order()
        lanes = self.lanes

        # T/2 and output streams in symbol order
        new_samples = np.stack([half_beat.i[:, order, :], half_beat.q[:, order, :]]).reshape(2, POLS, -1)
        samples = np.concatenate([self.samples, new_samples], axis=2)
        new_outputs = np.stack([out.i[:, order], out.q[:, order]])
        outputs = np.concatenate([self.outputs, new_outputs], axis=2)

        lane = self.beats_seen % lanes
        first_symbol = self.symbols_seen
        self.t2_beats[cycle] = (half_beat, first_symbol, samples.copy())
        for old in [when for when in self.t2_beats if when < cycle - REG_DELAY - 4]:
            del self.t2_beats[old]

        if (half_beat.lane_valid >> lane) & 1:
            position = order.index(lane)
            mode = self.mode_at(cycle + 1)
            reg_i, reg_q = regressor_at(samples, position)
            if mode in (CMA, RDE):
                fmt = self.format.at(cycle + 7)
                y_i = outputs[0, :, SPAN + position]
                y_q = outputs[1, :, SPAN + position]
                if mode == CMA:
                    radius = np.full(POLS, cma_radius(fmt), dtype=np.int64)
                else:
                    radius = nearest_ring(y_i * y_i + y_q * y_q, rde_rings(fmt))
                err_i, err_q = blind_error(y_i, y_q, radius)
                distance = (y_i * y_i + y_q * y_q - radius + (1 << 9)) >> 10
                cost = min(int(distance[0] ** 2 + distance[1] ** 2) >> 10, COST_LIMIT)
                self.blind_terms[cycle + TERM_ADDED_AT] = (mode, gradient(err_i, err_q, reg_i, reg_q), cost)
            enable = sing_fields(self.eq_sing.at(cycle + 1))[0]
            if enable and mode in (CMA, RDE):
                newest = SPAN + position
                x_i, x_q = outputs[0, 0, newest - 7], outputs[1, 0, newest - 7]
                ys = outputs[:, 1, newest - np.arange(SPAN)]
                self.stat_terms[cycle + STAT_ADDED_AT] = (mode, statistic_term(x_i, x_q, ys[0], ys[1]))

        self.samples = samples[:, :, -(SPAN - 2):]
        self.outputs = outputs[:, :, -SPAN:]
        self.beats_seen += 1
        self.symbols_seen += len(order)
        return out

    def store_regressor(self, cycle, tag):
        """st_reg_valid and st_regressor for a beat with st_tag at st_valid in cycle."""
        held = self.t2_beats.get(cycle - REG_DELAY)
        if held is None or not tag.sync:
            return 0, 0
        half_beat, _, samples = held
        lane = tag.grid_lane if tag.grid else self.lanes - 1
        if not (tag.lane_valid >> lane) & 1:
            return 0, 0
        order = half_beat.symbol_order()
        if lane not in order:
            return 1, None
        reg_i, reg_q = regressor_at(samples, order.index(lane))
        return 1, pack_regressor(reg_i, reg_q)

    def current_status(self):
        return self.mode | ((self.status_lag & 0xF) << 8) | (self.status_rule << 12) | (self.update_count << 16)

    def status(self, cycle):
        """EQ_STATUS as the model holds it at the end of cycle."""
        self.advance(cycle)
        return self.statuses.get(cycle, self.current_status())

    def sing_restart(self, cycle):
        self.advance(cycle)
        return int(cycle in self.sing_pulses)


def regressor_at(samples, position):
    """Quantized regressor of the symbol at position of a beat, from the T/2 stream.

    samples holds the 13 samples before the beat and then the beat's own, in
    stream order, as [part, input, sample].
    """
    newest = (SPAN - 2) + 2 * position + 1
    window = samples[:, :, newest - np.arange(MAX_TAPS)]
    quantized = quantize_regressor(window)
    return quantized[0], quantized[1]


# =============================================================================
# Tap sets
# =============================================================================
def inverse_rows(jones, centre=CENTRE_TAP):
    """Taps that undo a rotation at one tap, [output, input, tap] in S1.14."""
    from .mimo import SPIKE
    inverse = np.linalg.inv(np.asarray(jones, dtype=complex))
    tap_i = np.zeros((POLS, POLS, MAX_TAPS), dtype=np.int64)
    tap_q = np.zeros((POLS, POLS, MAX_TAPS), dtype=np.int64)
    tap_i[:, :, centre] = np.clip(np.round(inverse.real * SPIKE), TAP_MIN, TAP_MAX)
    tap_q[:, :, centre] = np.clip(np.round(inverse.imag * SPIKE), TAP_MIN, TAP_MAX)
    return tap_i, tap_q


def singular_rows(jones, lag_symbols=0):
    """Both outputs on X: the second row is the first, lag_symbols later on Y."""
    tap_i, tap_q = inverse_rows(jones)
    tap_i[1] = shift_row(tap_i[0], -lag_symbols)
    tap_q[1] = shift_row(tap_q[0], -lag_symbols)
    return tap_i, tap_q
