# =============================================================================
# freq.py : bit-true model of frequency recovery
# =============================================================================
import math
from dataclasses import dataclass
from bisect import bisect_left
from functools import lru_cache

import numpy as np

from .beat import POLS, TRAIN_LEN, SymBeat, to_signed
from .frame import training_codes

# =============================================================================
# Shared arithmetic
# =============================================================================
PHASE_MOD = 1 << 16
CORDIC_STEPS = 15
CORDIC_ANGLES = (32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5, 3)
CORDIC_GAIN_INVERSE = 39797
SYM_MIN = -2048
SYM_MAX = 2047
FRACTION = 8
STEP_MOD = 1 << 24
SLOPE_FACTOR = 49164
LOOP_WRITE_CYCLES = 24
PILOT_VALID_CYCLES = 20
M_DATA_CYCLES = 7
ESTIMATE_WRITE_CYCLES = 175

# FREQ_CTRL and FREQ_LOOP
CTRL_ACQUIRE = 1 << 0
CTRL_LOOP = 1 << 1
CTRL_ALIAS = 1 << 2
CTRL_STEP_ALIAS = 1 << 4
CTRL_STEP_DOWN = 1 << 5
FREQ_CTRL_RESET = (8 << 8) | (2 << 12)
FREQ_LOOP_RESET = 6 << 8


@lru_cache(maxsize=None)
def sine_table():
    return tuple(int(math.floor(2**18 * math.sin(math.pi / 2 * (index + 0.5) / 1024) + 0.5))
                 for index in range(1024))


def sincos(phase, out_w=16):
    """pkd_sincos: (cos_out, sin_out) of a 16-bit phase."""
    table = sine_table()
    phase = int(phase) % PHASE_MOD
    quadrant = phase >> 14
    index = (phase >> 4) & 0x3FF
    drop = 19 - out_w
    top = (1 << (out_w - 1)) - 1
    half = (1 << (drop - 1)) if drop > 0 else 0
    magnitude_sin = min((table[index] + half) >> drop, top)
    magnitude_cos = min((table[1023 - index] + half) >> drop, top)
    if quadrant == 0:
        return magnitude_cos, magnitude_sin
    if quadrant == 1:
        return -magnitude_sin, magnitude_cos
    if quadrant == 2:
        return -magnitude_cos, -magnitude_sin
    return magnitude_sin, -magnitude_cos


def cordic(real, imag, in_w=13):
    """pkd_cordic: (out_phase, out_mag) of an integer complex input."""
    real = int(real)
    imag = int(imag)
    if real < 0:
        x, y, z = -real, -imag, 1 << 17
    else:
        x, y, z = real, imag, 0
    x <<= 5
    y <<= 5
    for step in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> step), y - (x >> step), z + CORDIC_ANGLES[step]
        else:
            x, y, z = x - (y >> step), y + (x >> step), z - CORDIC_ANGLES[step]
    z %= 1 << 18
    phase = ((z + 2) >> 2) % PHASE_MOD
    magnitude = ((x >> 5) * CORDIC_GAIN_INVERSE + (1 << 15)) >> 16
    return phase, magnitude


# =============================================================================
# Model
# =============================================================================
@dataclass
class PilotPhase:
    phase_x: int
    phase_y: int
    block_seq: int
    sf: int
    epoch: int
    gen: int


def known_signs(code):
    return 2 * (code & 1) - 1, 2 * ((code >> 1) & 1) - 1


class FreqRec:
    """NCO derotator, pilot phase measurement, training estimate, fine loop and alias step.

    Beats carry the cycle in which they are at s_valid; only differences of
    cycles matter. Register writes (markers) are taken to happen after every
    write that earlier beats started, with the input idle.
    """

    def __init__(self, lanes=16):
        self.lanes = lanes
        self.status_log = []
        self.estimates = []
        self.dropped = []
        self.loop_updates = []
        # loop_at(cycle), when given, says whether the loop ran in a past cycle
        self.loop_at = None
        self.reset()

    def reset(self, freq_step=0):
        """aresetn or seq_restart: the step reloads and every acquisition state clears."""
        self.freq_step = to_signed(freq_step, 16)
        self.nco_step = (self.freq_step << FRACTION) % STEP_MOD
        self.phase = 0
        self.cycle = -1
        self.scheduled = []
        self.write_cycles = [-(1 << 40)]
        self.last_pilot = None
        self.e_last = 0
        self.training = None
        self.applied = False
        self.acq_count = 0
        self.seen_gen = None
        self.ctrl = FREQ_CTRL_RESET
        self.loop_word = FREQ_LOOP_RESET
        self.alias_restarts = []
        self.pilot_epoch = 0

    # -------------------------------------------------------------------------
    # Controls and status
    # -------------------------------------------------------------------------
    def acquire(self):
        return bool(self.ctrl & CTRL_ACQUIRE)

    def pending(self):
        return self.acquire() and not self.applied

    def loop_running(self):
        return bool(self.ctrl & CTRL_LOOP) and not self.pending()

    def status(self):
        """FREQ_STATUS as the register shows it."""
        return (self.nco_step | (int(self.pending()) << 24) | (int(self.loop_running()) << 25)
                | ((self.acq_count % 16) << 28))

    def set_controls(self, freq_step, ctrl, loop_word, banks=None, epoch=None):
        """A register write with the input idle."""
        self.flush()
        cycle = self._marker_cycle()
        was_pending = self.pending()
        if not (self.ctrl & CTRL_ACQUIRE) and ctrl & CTRL_ACQUIRE:
            self.applied = False
        if not (ctrl & CTRL_LOOP):
            self.e_last = 0
        self.ctrl = ctrl & ~(CTRL_STEP_ALIAS | CTRL_STEP_DOWN)
        if was_pending and not self.pending():
            self.end_pending(cycle)
        self.loop_word = loop_word
        freq_step = to_signed(freq_step, 16)
        if freq_step != self.freq_step:
            self.freq_step = freq_step
            self._write(cycle, (freq_step << FRACTION) % STEP_MOD, False)
        if ctrl & CTRL_STEP_ALIAS:
            self.alias_step(bool(ctrl & CTRL_STEP_DOWN), banks, epoch)

    def alias_step(self, down, banks, epoch=None):
        """One-cycle alias_step request with the input idle."""
        self.flush()
        epoch = self.pilot_epoch if epoch is None else epoch
        alias = banks[epoch].recip_p * 8
        self._write(self._marker_cycle(), (self.nco_step + (-alias if down else alias)) % STEP_MOD, False)

    def _marker_cycle(self):
        return max(self.cycle, self.write_cycles[-1]) + 1

    def end_pending(self, cycle):
        """The estimate stops being pending in cycle other than by its own write.

        The training being collected and an estimate not yet written are
        dropped, so the next estimate takes a training that starts once the
        estimate is pending again.
        """
        self.training = None
        kept = []
        for item in self.scheduled:
            if item[2] == "estimate" and item[0] >= cycle:
                self.dropped.append((cycle, item[0], item[3][0]))
            else:
                kept.append(item)
        self.scheduled = kept

    # -------------------------------------------------------------------------
    # Step writes
    # -------------------------------------------------------------------------
    def _write(self, cycle, value, by_loop):
        self.nco_step = value
        self.write_cycles.append(cycle)
        if not by_loop:
            self.e_last = 0
            self.alias_restarts.append(cycle)
        self.status_log.append((cycle, self.status()))

    def _changed_between(self, first, last):
        """A step write in any cycle from first to last."""
        index = bisect_left(self.write_cycles, first)
        return index < len(self.write_cycles) and self.write_cycles[index] <= last

    def flush(self, until=None):
        """Apply the scheduled writes of cycles up to until, all when until is None."""
        self.scheduled.sort(key=lambda item: (item[0], item[1]))
        keep = []
        done_cycle = None
        for item in self.scheduled:
            cycle, priority, kind, payload = item
            if until is not None and cycle > until:
                keep.append(item)
                continue
            if cycle == done_cycle:
                continue
            if kind == "estimate":
                applied = self._apply_estimate(cycle, payload)
            elif kind == "restart":
                applied = self._apply_restart(cycle)
            elif kind == "alias":
                applied = self._apply_alias(cycle, payload)
            else:
                applied = self._apply_loop(cycle, payload)
            if applied:
                done_cycle = cycle
        self.scheduled = keep

    def _apply_estimate(self, cycle, payload):
        estimate, first_cycle = payload
        if not self.pending() or self._changed_between(first_cycle - 1, cycle - 1):
            self.estimates.append((cycle, estimate, False))
            return False
        self.applied = True
        self.acq_count += 1
        self._write(cycle, (self.nco_step + estimate) % STEP_MOD, False)
        self.estimates.append((cycle, estimate, True))
        return True

    def _apply_restart(self, cycle):
        # an estimate in flight is dropped by the step change
        self.last_pilot = None
        self.training = None
        self.applied = False
        self._write(cycle, (self.freq_step << FRACTION) % STEP_MOD, False)
        return True

    def _apply_alias(self, cycle, payload):
        down, banks = payload
        alias = banks[self.pilot_epoch].recip_p * 8
        self._write(cycle, (self.nco_step + (-alias if down else alias)) % STEP_MOD, False)
        return True

    def schedule(self, cycle, kind, payload=None):
        """A seq_restart (priority over every write) or sequencer alias step, written in cycle."""
        priority = {"restart": -1, "alias": 1}[kind]
        self.scheduled.append((cycle, priority, kind, payload))

    def _apply_loop(self, cycle, payload):
        earlier, later, banks, running_then = payload
        if self.loop_at is not None:
            running_then = self.loop_at(later.cycle + PILOT_VALID_CYCLES)
        if not (running_then and self.loop_running()):
            self.e_last = 0
            return False
        if self._changed_between(earlier.cycle - 1, cycle - 1):
            return False
        difference = (to_signed(later.phase_x - earlier.phase_x, 16)
                      + to_signed(later.phase_y - earlier.phase_y, 16))
        error = (difference * banks[later.epoch].recip_p) >> 14
        kp = self.loop_word & 0xF
        ki = (self.loop_word >> 8) & 0xF
        update = 0
        if ki:
            update += (error + (1 << (ki - 1))) >> ki
        if kp:
            update += (error - self.e_last + (1 << (kp - 1))) >> kp
        self.e_last = error
        self._write(cycle, (self.nco_step + update) % STEP_MOD, True)
        self.loop_updates.append((cycle, error, update))
        return True

    # -------------------------------------------------------------------------
    # Beats
    # -------------------------------------------------------------------------
    def lane_phases(self, sym_beat, step):
        phases = {}
        for position, lane in enumerate(sym_beat.symbol_order()):
            phases[lane] = (self.phase + position * step) % STEP_MOD
        return phases

    def step(self, sym_beat, freq_step=0, cycle=None, banks=None, collect=True):
        """One beat at s_valid in cycle.

        With collect false the caller hands the derotated beat to collect()
        in the cycle that it is at m_data.
        """
        cycle = self.cycle + 1 if cycle is None else cycle
        if to_signed(freq_step, 16) != self.freq_step:
            self.set_controls(freq_step, self.ctrl, self.loop_word)
        self.flush(until=cycle - 2)
        self.cycle = cycle
        step = self.nco_step
        phases = self.lane_phases(sym_beat, step)
        angles = {lane: ((-phase) % STEP_MOD) >> FRACTION for lane, phase in phases.items()}
        out_i = np.zeros_like(sym_beat.i)
        out_q = np.zeros_like(sym_beat.q)
        for lane, angle in angles.items():
            cosine, sine = sincos(angle)
            for pol in range(POLS):
                y_re = int(sym_beat.i[pol, lane])
                y_im = int(sym_beat.q[pol, lane])
                real = (y_re * cosine - y_im * sine + (1 << 14)) >> 15
                imag = (y_re * sine + y_im * cosine + (1 << 14)) >> 15
                out_i[pol, lane] = min(max(real, SYM_MIN), SYM_MAX)
                out_q[pol, lane] = min(max(imag, SYM_MIN), SYM_MAX)

        pilot = None
        tag = sym_beat.tag
        if tag is not None and tag.sync and tag.grid:
            lane = tag.grid_lane
            measured = []
            for pol, code in enumerate((tag.grid_sym_x, tag.grid_sym_y)):
                sign_i, sign_q = known_signs(code)
                y_re = int(sym_beat.i[pol, lane])
                y_im = int(sym_beat.q[pol, lane])
                angle, _ = cordic(sign_i * y_re + sign_q * y_im, sign_i * y_im - sign_q * y_re, 13)
                measured.append((angle + angles[lane]) % PHASE_MOD)
            block = (tag.block_seq + 1) % 1024 if tag.block_ofs else tag.block_seq
            pilot = PilotPhase(measured[0], measured[1], block, tag.sf_start, tag.epoch, tag.gen)
            self._fine_loop(pilot, cycle, banks)

        out = SymBeat(out_i, out_q, sym_beat.lane_valid, sym_beat.head_lane, tag)
        if collect:
            self.collect(out, cycle + M_DATA_CYCLES)
        self.phase = (self.phase + len(phases) * step) % STEP_MOD
        return out, pilot

    def _fine_loop(self, pilot, cycle, banks):
        measured = TimedPilot(cycle, pilot.phase_x, pilot.phase_y, pilot.block_seq, pilot.epoch, pilot.gen)
        earlier = self.last_pilot
        self.last_pilot = measured
        self.pilot_epoch = pilot.epoch
        if earlier is None or banks is None:
            return
        if earlier.gen != measured.gen or earlier.epoch != measured.epoch:
            return
        if (earlier.block_seq + 1) % 1024 != measured.block_seq:
            return
        self.scheduled.append((cycle + LOOP_WRITE_CYCLES, 2, "loop",
                               (earlier, measured, banks, self.loop_running())))

    def collect(self, out, cycle):
        """Training collection from the derotated beat at m_data in cycle."""
        tag = out.tag
        if tag is not None and tag.sync:
            if self.seen_gen is not None and tag.gen != self.seen_gen:
                self.applied = False
            self.seen_gen = tag.gen
        collecting = self.training
        if collecting is not None:
            if tag is None or not tag.sync or tag.gen != collecting["gen"]:
                self.training = None
                collecting = None
        if collecting is None:
            in_flight = any(item[2] == "estimate" and item[0] >= cycle for item in self.scheduled)
            if not (self.pending() and not in_flight and tag is not None and tag.sync and tag.sf_start):
                return
            collecting = {"gen": tag.gen, "first": cycle - M_DATA_CYCLES, "symbols": [[], []]}
            self.training = collecting
            order = [lane for lane in out.symbol_order()]
            order = order[order.index(tag.sf_lane):]
        else:
            order = out.symbol_order()
        for lane in order:
            for pol in range(POLS):
                if len(collecting["symbols"][pol]) < TRAIN_LEN:
                    collecting["symbols"][pol].append((int(out.i[pol, lane]), int(out.q[pol, lane])))
        if len(collecting["symbols"][0]) == TRAIN_LEN:
            estimate = training_estimate(collecting["symbols"])
            self.scheduled.append((cycle + ESTIMATE_WRITE_CYCLES, 0, "estimate", (estimate, collecting["first"])))
            self.training = None


@dataclass
class TimedPilot:
    cycle: int
    phase_x: int
    phase_y: int
    block_seq: int
    epoch: int
    gen: int


def training_estimate(symbols):
    """E of the training estimate from the derotated training symbols [pol][t] = (re, im)."""
    rotated = []
    for pol in range(POLS):
        codes = training_codes(pol)
        values = []
        for index, (y_re, y_im) in enumerate(symbols[pol]):
            sign_i, sign_q = known_signs(codes[index])
            values.append((sign_i * y_re + sign_q * y_im, sign_i * y_im - sign_q * y_re))
        rotated.append(values)
    sum_re = 0
    sum_im = 0
    for pol in range(POLS):
        for index in range(1, TRAIN_LEN):
            a_re, a_im = rotated[pol][index]
            b_re, b_im = rotated[pol][index - 1]
            sum_re += a_re * b_re + a_im * b_im
            sum_im += a_im * b_re - a_re * b_im
    shift = 0
    while not (-(1 << 13) <= sum_re >> shift < (1 << 13) and -(1 << 13) <= sum_im >> shift < (1 << 13)):
        shift += 1
    coarse, _ = cordic(sum_re >> shift, sum_im >> shift, 14)
    weighted = 0
    for pol in range(POLS):
        angles = [cordic(re, im, 13)[0] for re, im in rotated[pol]]
        for index in range(1, TRAIN_LEN):
            residual = to_signed(angles[index] - angles[index - 1] - coarse, 16)
            weighted += index * (TRAIN_LEN - index) * residual
    return (coarse << FRACTION) + (((weighted >> 6) * SLOPE_FACTOR) >> 18)


# =============================================================================
# Alias check
# =============================================================================
ALIAS_SKIP_ROWS = 256
METRIC_LIMIT = 32767


@dataclass
class AliasVerdict:
    row: int
    false_lock: bool
    down: bool
    metric: int


def alias_verdict(sums, length):
    """(false_lock, down, metric) of a completed average, None when it shows neither.

    The margin of the NCO's alias over the better neighbour decides: true
    lock when 16 times the margin reaches the limit, false lock when 16 times
    the margin of the neighbour does.
    """
    true_sum, down_sum, up_sum, limit = sums
    down = down_sum > up_sum
    margin = true_sum - (down_sum if down else up_sum)
    metric = min(max(true_sum >> (length + 1), -METRIC_LIMIT - 1), METRIC_LIMIT)
    if 16 * margin >= limit:
        return False, down, metric
    if -16 * margin >= limit:
        return True, down, metric
    return None


class AliasCheck:
    """Fourth-power test of the store's rows against the pilot-interpolated phase."""

    def __init__(self, lanes=16):
        self.lanes = lanes
        self.lane_mask = lanes - 1
        self.verdicts = []
        self.averages = 0
        self.rows_seen = 0
        self.reset()

    def reset(self):
        self.lfsr = 1
        self.running = False
        self.restart()

    def restart(self, row_in_cycle=False):
        """Clear the average. With row_in_cycle, a row at s_valid in the restart cycle is not used either."""
        self.sums = [0, 0, 0, 0]
        self.count = 0
        self.skip = ALIAS_SKIP_ROWS + int(row_in_cycle)

    def set_running(self, running, row_in_cycle=False):
        if running and not self.running:
            self.restart(row_in_cycle)
        self.running = running
        if not running:
            self.sums = [0, 0, 0, 0]
            self.count = 0

    def status(self):
        """ALIAS_STATUS as the register shows it."""
        if not self.verdicts:
            return 0
        last = self.verdicts[-1]
        return (int(last.false_lock) | (int(last.down) << 1) | ((len(self.verdicts) % 256) << 8)
                | ((last.metric & 0xFFFF) << 16))

    def row(self, row, banks, length, threshold):
        lane = self.lfsr & self.lane_mask
        feedback = ((self.lfsr >> 6) ^ (self.lfsr >> 5)) & 1
        self.lfsr = ((self.lfsr << 1) | feedback) & 0x7F
        self.rows_seen += 1
        if not self.running:
            return
        if self.skip:
            self.skip -= 1
            return
        tag = row.tag
        if not tag.sync or tag.sf_start or (tag.train_mask >> lane) & 1:
            return
        if tag.grid and lane == tag.grid_lane:
            return
        settings = banks[tag.epoch]
        if tag.grid and tag.grid_lane != 0 and lane > tag.grid_lane:
            position = lane - tag.grid_lane
            record = row.rec_next
        else:
            position = tag.block_ofs + lane
            record = row.rec_head
        for pol, (mean, delta) in enumerate(((record.mean_x, record.delta_x), (record.mean_y, record.delta_y))):
            phase = (mean + (((record.j0 + position * record.j1) * to_signed(delta, 16)) >> 24)) % PHASE_MOD
            cosine, sine = sincos((-phase) % PHASE_MOD)
            y_re = int(row.beat.i[pol, lane])
            y_im = int(row.beat.q[pol, lane])
            v_re = min(max((y_re * cosine - y_im * sine + (1 << 14)) >> 15, SYM_MIN), SYM_MAX)
            v_im = min(max((y_re * sine + y_im * cosine + (1 << 14)) >> 15, SYM_MIN), SYM_MAX)
            w_re = (v_re * v_re - v_im * v_im) >> 8
            w_im = (2 * v_re * v_im) >> 8
            q_re = (w_re * w_re - w_im * w_im) >> 12
            q_im = (2 * w_re * w_im) >> 12
            power = (w_re * w_re + w_im * w_im) >> 12
            turn = ((position * settings.recip_p) >> 3) % PHASE_MOD
            cos_h, sin_h = sincos(turn)
            self.sums[0] += -q_re
            self.sums[1] += -((q_re * cos_h - q_im * sin_h) >> 15)
            self.sums[2] += -((q_re * cos_h + q_im * sin_h) >> 15)
            self.sums[3] += power * threshold
        self.count += 1
        if self.count == 1 << length:
            self.averages += 1
            verdict = alias_verdict(self.sums, length)
            if verdict is not None:
                false_lock, down, metric = verdict
                self.verdicts.append(AliasVerdict(self.rows_seen, false_lock, down, metric))
            self.sums = [0, 0, 0, 0]
            self.count = 0
