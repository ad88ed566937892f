# =============================================================================
# test_restart_causes.py : acquisition restarts of every cause at the top level
# =============================================================================
import math
from dataclasses import replace

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from top.rx_env import Marker
from top.test_seq_chain import SequencedAcquisition, run_sequenced
from top.top_settings import TAP_ONE, load_inverse, pn_var_at, rotation
from pkdmodel import accuracy, channel, demap, frame, regs
from pkdmodel.beat import InputBeat, Settings, SymBeat
from pkdmodel.chain import EQ_AT
from pkdmodel.freq import CTRL_STEP_ALIAS, FREQ_CTRL_RESET
from pkdmodel.sequencer import CMA, FINE, FRAME, LOCKED, MANUAL, RDE, SETTLE, STATE_NAMES
from pkdmodel.sync import OFFSET_ORDER, History, peak_floor

SYNC_HUNT = 0
SYNC_LOCK = 2
HELD_STATES = (SETTLE, CMA)
TRACED = ("seq_state", "seq_restart", "seq_eq_restart", "sync_state", "sync_xy_offset", "sync_enable", "sync_lof",
          "tim_lock", "agc_settled", "eq_converged", "row_shift", "row_shift_symbols", "alias_valid", "alias_false",
          "alias_step")
SIGNED_NETS = ("sync_xy_offset", "row_shift_symbols")
# Frame sync shows a hunt event one cycle after its decision, which falls six
# cycles after the beat that completes the next row (chapter Frame sync, Latency).
EVENT_AFTER_ROW = 7
FEED_BEATS = 4
FEED_CYCLES = 2
# Model cycles run ahead of the input handshake by the equalizer's latency,
# so a marker for cycle c must precede the beats accepted from c - EQ_AT on.
MODEL_LEAD = EQ_AT + 1
REPORTED = 6
TAP_BANK_BUSY = 12
# The receiver may lose up to half of the channel's Es/N0 to phase noise,
# equalization and fixed point, and the count of a superframe may lie four
# deviations above its mean.
SNR_ALLOWANCE_DB = 3.0
BER_SIGMAS = 4.0
# CMA moves a tap by far less than this between the entry of SETTLE and the
# reads, while a reload to the centre spike moves the cross taps by more.
TAP_KEPT_TOLERANCE = TAP_ONE // 8


# =============================================================================
# Independent bit error bound
# =============================================================================
def gray_pam_ber(bits, snr_db):
    """Bit error rate of Gray-coded square QAM on a Gaussian channel, per dimension."""
    levels = 1 << bits
    points = [2 * index - (levels - 1) for index in range(levels)]
    sigma = math.sqrt((levels * levels - 1) / 3.0 / 10.0 ** (snr_db / 10.0))

    def above(edge, point):
        return 0.5 * math.erfc((edge - point) / (sigma * math.sqrt(2.0)))

    total = 0.0
    for sent, point in enumerate(points):
        for decided in range(levels):
            low = above(points[decided] - 1, point) if decided else 1.0
            high = above(points[decided] + 1, point) if decided < levels - 1 else 0.0
            flips = bin((sent ^ (sent >> 1)) ^ (decided ^ (decided >> 1))).count("1")
            total += (low - high) * flips
    return total / (levels * bits)


def error_limit(bits, fmt, snr_db):
    """Most bit errors that a superframe of the given data bits may hold."""
    rate = gray_pam_ber(demap.BITS_PER_DIM[fmt], snr_db - SNR_ALLOWANCE_DB)
    mean = bits * rate
    return mean + BER_SIGMAS * math.sqrt(mean * (1.0 - rate)) + 1.0


# =============================================================================
# Cycle trace of the sequencer and frame sync
# =============================================================================
class CycleTrace:
    """Nets of the sequencer and frame sync, one row per cycle, with watchers called on every row."""

    def __init__(self, dut):
        self.handles = [getattr(dut, name) for name in TRACED]
        self.signed = [len(handle) if name in SIGNED_NETS else 0 for name, handle in zip(TRACED, self.handles)]
        self.index = {name: number for number, name in enumerate(TRACED)}
        self.rows = []
        self.first = None
        self.last = None
        self.watchers = []
        self.columns = {}

    def sample(self, cycle):
        row = [int(handle.value) for handle in self.handles]
        for number, width in enumerate(self.signed):
            if width and row[number] >> (width - 1):
                row[number] -= 1 << width
        if self.first is None:
            self.first = cycle
        assert self.last is None or cycle == self.last + 1, f"trace skipped from cycle {self.last} to {cycle}"
        self.last = cycle
        self.rows.append(row)
        for watcher in list(self.watchers):
            watcher(cycle, row)

    def value(self, row, name):
        return row[self.index[name]]

    def finish(self):
        table = np.array(self.rows, dtype=np.int64)
        self.columns = {name: table[:, number] for number, name in enumerate(TRACED)}

    def __getitem__(self, name):
        return self.columns[name]

    def cycle(self, position):
        return self.first + int(position)

    def position(self, cycle):
        return cycle - self.first

    def pulses(self, name):
        return [self.cycle(position) for position in np.flatnonzero(self.columns[name])]


# =============================================================================
# Frame sync hunt from the equalizer output
# =============================================================================
class HuntPredictor:
    """Hunt events of frame sync, found from the equalizer output by the rule of chapter Frame sync.

    Every row is decided whatever state frame sync is in, so an event is only
    a prediction for the rows that frame sync decides in hunt.
    """

    def __init__(self, dut, lanes, threshold):
        self.handles = (dut.eq_valid, dut.eq_lane_valid, dut.eq_head_lane, dut.eq_data)
        self.lanes = lanes
        self.floor = peak_floor(threshold)
        self.history = History()
        self.events = []
        self.listeners = []

    def sample(self, cycle):
        valid, lane_valid, head, data = self.handles
        if not int(valid.value):
            return
        sym_beat = SymBeat.unpack(int(data.value), int(lane_valid.value), int(head.value), self.lanes)
        order = sym_beat.symbol_order()
        before = self.history.size // self.lanes
        self.history.append(sym_beat.i[:, order], sym_beat.q[:, order], self.floor)
        for complete in range(max(before, 1), self.history.size // self.lanes):
            event = self.decide(complete - 1)
            if event is not None:
                entry = (cycle + EVENT_AFTER_ROW,) + event
                self.events.append(entry)
                for listener in list(self.listeners):
                    listener(cycle, entry)

    def decide(self, row):
        """(kind, hypothesis, delta) of the row's event, or None."""
        first = row * self.lanes
        last = first + self.lanes
        if not self.history.passes[0, :, :, first:last].any():
            return None
        passes = self.history.passes_under
        for hypothesis in range(4):
            for symbol in range(first, last):
                if not passes(hypothesis, 0, symbol):
                    continue
                if passes(hypothesis, 1, symbol):
                    return ("match", hypothesis, 0)
                for delta in OFFSET_ORDER:
                    if passes(hypothesis, 1, symbol + delta):
                        return ("offset", hypothesis, delta)
        return None


# =============================================================================
# Base test
# =============================================================================
class RestartCause(SequencedAcquisition):
    """Acquisition from reset, one restart of the case's cause, and acquisition again to LOCKED.

    The sequencer's state and inputs, frame sync and the row shifts are taken
    every cycle from the nets of the top and held to the transitions and
    conditions of chapter Acquisition sequencer. ACQ_RESTART_COUNT, LOF_COUNT
    and IRQ_STATUS must agree with the pulses seen. Every superframe sent
    complete in LOCKED must decode to the channel within the bit error bound
    of its constellation, and every LLR and tuser field, the states and their
    cycles, the restart count and the taps at the end must equal the
    sequenced chain model.

    The DD updates round to zero, as the model needs, so the taps keep what
    RDE left in them. QPSK has a constant modulus, so CMA and RDE leave no
    error of their own in the taps, and the bound of the channel applies.
    """

    frame = Settings(format=0, p=32, m=32, k=2, pn_var=pn_var_at(1e-4))
    snr_db = 10.0
    expected_restarts = 1
    expected_timeouts = True
    superframes_after_lock = 3
    min_superframes = 3
    drain_cycles = 1200
    start_enabled = True
    model_compare = True

    @property
    def symbols(self):
        return 48_000 if self.lanes == 4 else 72_000

    @property
    def max_cycles(self):
        return int(self.symbols / (15.0 * self.lanes / 16.0)) + 30_000

    def connect_phase(self):
        self.compare_output = self.model_compare
        scoreboard = self.env.scoreboard
        scoreboard.run_model = lambda: run_sequenced(scoreboard)
        # The stream comparison runs inside this test's check, so that a
        # failure there does not hide the sequencer checks.
        self.compare_streams = scoreboard.check_phase
        scoreboard.check_phase = lambda: None
        self.trace = CycleTrace(self.dut)
        self.predictor = None
        sample = self.env.input.sample

        def sample_all(cycle, reset):
            sample(cycle, reset)
            self.trace.sample(cycle)
            if self.predictor is not None:
                self.predictor.sample(cycle)

        self.env.input.sample = sample_all

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    async def run_phase(self):
        self.raise_objection()
        cocotb.start_soon(self.watch_reset())
        self.problems = []
        self.dark = False
        self.next_beat = 0
        self.lock_entry = None
        self.output_seen = 0
        self.sent_in_lock = 0
        self.restart_pulses = []
        self.enable_written = False
        await self.begin(self.controls())
        self.sync_enable_writes = [(self.env.counter.count, self.live_controls.sync.enable)]
        self.env.registers.apb.log.setLevel("WARNING")
        await self.write_model_eq_settings()
        for state, value in (self.timeouts or {}).items():
            await self.write(self.timeout_register(state), value)
        if self.alias_limit != regs.SEQ_ALIAS_LIMIT_RESET:
            await self.write("SEQ_ALIAS", self.alias_limit)
        await self.prepare()
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        if self.start_enabled:
            await self.enable()
        self.traffic_output = channel.generate(self.channel_config())
        self.signal = list(self.traffic_output.beats)
        self.trace.watchers += [self.watch_lock, self.count_restarts, self.watch]
        await self.feed()
        await self.cycles(self.drain_cycles)
        self.final = {name: await self.read(name) for name in (
            "SEQ_STATUS", "IRQ_STATUS", "ACQ_RESTART_COUNT", "LOF_COUNT", "ALIAS_FIX_COUNT")}
        self.taps = await self.read_taps() if self.model_compare else None
        self.drop_objection()

    @staticmethod
    def timeout_register(state):
        return f"SEQ_TIMEOUT_{STATE_NAMES[state]}"

    async def prepare(self):
        pass

    def watch(self, cycle, row):
        pass

    def watch_lock(self, cycle, row):
        state = self.trace.value(row, "seq_state")
        if state == LOCKED and self.lock_entry is None:
            self.lock_entry = cycle
        elif state != LOCKED:
            self.lock_entry = None

    def done(self):
        """Enough superframes whole in LOCKED after every restart of the case."""
        if self.lock_entry is None:
            self.sent_in_lock = 0
            self.output_seen = len(self.env.output.received)
            return False
        received = self.env.output.received
        for item in received[self.output_seen:]:
            if item is not None and item.llr_beat.tlast and item.cycle > self.lock_entry:
                self.sent_in_lock += 1
        self.output_seen = len(received)
        return len(self.restart_pulses) >= self.expected_restarts and self.sent_in_lock > self.superframes_after_lock

    async def feed(self):
        """Input beats from the channel, or zero beats while dark, until the case is done."""
        source = self.env.input.source
        zero = np.zeros((2, 2 * self.lanes), dtype=np.int64)
        while not self.done():
            if source.count() < FEED_BEATS:
                if self.dark:
                    beats = [InputBeat(zero.copy(), zero.copy()) for _ in range(FEED_BEATS)]
                else:
                    beats = self.signal[self.next_beat:self.next_beat + FEED_BEATS]
                    self.next_beat += len(beats)
                if not beats:
                    self.problems.append(f"the channel's {len(self.signal)} beats ran out before the case ended")
                    return
                self.send(beats)
            await ClockCycles(self.dut.clk, FEED_CYCLES)

    def count_restarts(self, cycle, row):
        if self.trace.value(row, "seq_restart") or self.trace.value(row, "seq_eq_restart"):
            self.restart_pulses.append(cycle)

    # -------------------------------------------------------------------------
    # Helpers of the cases
    # -------------------------------------------------------------------------
    async def enable(self):
        self.enable_written = True
        return await self.timed_write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE)

    def model_at(self, cycle, action):
        """A model action that must take effect before the model runs cycle."""
        accepted = self.env.input.accepted
        position = len(accepted)
        while position and accepted[position - 1][0] >= cycle - MODEL_LEAD:
            position -= 1
        self.env.scoreboard.markers.append(Marker("model", position, action))

    async def restart_write(self):
        """SEQ_CTRL.RESTART with ENABLE; the model takes it from the first access cycle."""
        first_access = await self.timed_write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        self.model_at(first_access + 1, lambda chain: chain.seq_restart_write(first_access))
        return first_access

    async def write_timeout(self, state, value):
        """A timeout written back while the state is not current; the model takes it at once."""
        await self.write(self.timeout_register(state), value)

        def apply(chain):
            chain.sequencer.timeouts[state] = value

        self.env.scoreboard.markers.append(Marker("model", len(self.env.input.accepted), apply))

    async def write_sync_enable(self, enable):
        """SYNC_CTRL.ENABLE written in SETTLE or CMA, where sync_enable is low whatever the model's cycle for it."""
        sync = replace(self.live_controls.sync, enable=enable)
        first_access = await self.timed_write("SYNC_CTRL", sync.enable | (sync.confirm << 8) | (sync.miss_limit << 16))
        self.sync_enable_writes.append((first_access + 1, enable))
        self.live_controls = replace(self.live_controls, sync=sync)
        self.env.scoreboard.mark("controls", replace(self.live_controls))

    def react(self, coroutine):
        """Start a reaction from a watcher; it runs from the next falling edge."""

        async def later():
            await FallingEdge(self.dut.clk)
            await coroutine

        cocotb.start_soon(later())

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_phase(self):
        trace = self.trace
        trace.finish()
        errors = list(self.problems)
        errors += self.check_transitions()
        errors += self.check_hold()
        errors += self.check_loss_of_frame()
        errors += self.check_timing_clear()
        errors += self.check_row_shifts()
        errors += self.check_registers()
        errors += self.check_case()
        errors += self.check_locked_superframes()
        if self.model_compare:
            errors += self.check_model()
        try:
            self.compare_streams()
        except AssertionError as error:
            errors.append(f"input and output streams: {str(error).splitlines()[0]}")
        for text in errors[:REPORTED * 2]:
            self.logger.error(text)
        assert not errors, f"{len(errors)} errors, first: {errors[0]}"

    def path(self):
        """(cycle, state, pulse) of every state change and restart pulse, pulse 'restart', 'eq' or ''."""
        trace = self.trace
        state = trace["seq_state"]
        restart = trace["seq_restart"]
        eq_restart = trace["seq_eq_restart"]
        start = trace.position(self.reset_release)
        changed = np.flatnonzero((state[1:] != state[:-1]) | (restart[1:] != 0) | (eq_restart[1:] != 0)) + 1
        entries = []
        for position in changed[changed > start]:
            pulse = "restart" if restart[position] else "eq" if eq_restart[position] else ""
            entries.append((trace.cycle(position), int(state[position]), pulse))
        return entries

    def check_transitions(self):
        """Every transition from its cause, with the inputs of the cycle before the new state shows."""
        trace = self.trace
        state, sync_state, offset = trace["seq_state"], trace["sync_state"], trace["sync_xy_offset"]
        pulses = trace["seq_restart"] | trace["seq_eq_restart"]
        errors = []
        entries = self.path()
        self.logger.info("states: " + ", ".join(f"{STATE_NAMES[new]} at {cycle}{' (' + pulse + ')' if pulse else ''}"
                                                for cycle, new, pulse in entries))
        for cycle, new, pulse in entries:
            position = trace.position(cycle)
            before = position - 1
            old = int(state[before])
            move = f"{STATE_NAMES[old]} to {STATE_NAMES[new]} in cycle {cycle}"
            if pulse == "restart":
                reason = None if new == SETTLE else f"seq_restart with {STATE_NAMES[new]}"
            elif pulse == "eq":
                reason = None if old in (CMA, RDE) and new == CMA else "seq_eq_restart outside CMA and RDE"
            elif old == MANUAL and new == SETTLE:
                reason = None if self.enable_written else "SETTLE without a write of ENABLE"
            elif old == SETTLE and new == CMA:
                reason = None
                if not (trace["tim_lock"][before] and trace["agc_settled"][before]):
                    reason = "tim_lock or agc_settled low in the cycle before"
                elif trace["seq_restart"][before]:
                    reason = "SETTLE left in the cycle of seq_restart"
            elif old == CMA and new == RDE:
                reason = None
                if not trace["eq_converged"][before]:
                    reason = "eq_converged low in the cycle before"
                elif pulses[before] or pulses[before - 1]:
                    reason = "eq_converged taken in a restart cycle or the cycle after it"
            elif old == RDE and new == FRAME:
                found = sync_state[before] != SYNC_HUNT or offset[before] != 0
                reason = None if found else "no training found in RDE in the cycle before"
            elif old == FRAME and new == FINE:
                reason = None if sync_state[before] == SYNC_LOCK else "frame sync not locked in the cycle before"
            elif old == FINE and new == LOCKED:
                verdict = trace["alias_valid"][before] and not trace["alias_false"][before]
                reason = None if verdict else "no alias verdict of true lock in the cycle before"
            elif old in (FRAME, FINE, LOCKED) and new == RDE:
                fell = sync_state[before] == SYNC_HUNT and sync_state[before - 1] != SYNC_HUNT
                reason = None if fell else "frame sync did not fall to hunt in the cycle before"
            else:
                reason = "not a transition of the sequencer"
            if reason:
                errors.append(f"{move}: {reason}")
        return errors[:REPORTED]

    def check_hold(self):
        """Frame sync in hunt with no offset from the cycle after SETTLE or CMA is entered until RDE."""
        trace = self.trace
        state = trace["seq_state"]
        start = trace.position(self.reset_release)
        held = np.isin(state[start:-1], HELD_STATES)
        later = slice(start + 1, None)
        errors = []
        for name in ("sync_state", "sync_xy_offset"):
            wrong = np.flatnonzero(held & (trace[name][later] != 0))
            if len(wrong):
                cycles = [trace.cycle(start + 1 + position) for position in wrong]
                errors.append(f"{name} not 0 in {len(cycles)} cycles after the sequencer was in SETTLE or CMA, "
                              f"from cycle {cycles[0]}: {self.spans(cycles)}")
        # SYNC_CTRL as written from the end of the set-up writes on
        start = trace.position(self.sync_enable_writes[0][0])
        register = np.zeros(len(state), dtype=np.int64)
        for cycle, value in self.sync_enable_writes:
            register[trace.position(cycle):] = value
        enable = np.where(np.isin(state[start:], HELD_STATES), 0, register[start:])
        wrong = np.flatnonzero(trace["sync_enable"][start:] != enable)
        if len(wrong):
            cycles = [trace.cycle(start + position) for position in wrong]
            errors.append(f"sync_enable differs from SYNC_CTRL.ENABLE held low in SETTLE and CMA in "
                          f"{len(cycles)} cycles: {self.spans(cycles)}")
        return errors

    @staticmethod
    def spans(cycles):
        runs = []
        for cycle in cycles:
            if runs and cycle == runs[-1][1] + 1:
                runs[-1][1] = cycle
            else:
                runs.append([cycle, cycle])
        return ", ".join(f"{low}-{high}" if high > low else f"{low}" for low, high in runs[:REPORTED])

    def check_timing_clear(self):
        """tim_lock low in the cycle after every seq_restart, whose clear wins at the edge that ends its cycle."""
        trace = self.trace
        tim_lock = trace["tim_lock"]
        held = [cycle for cycle in trace.pulses("seq_restart") if tim_lock[trace.position(cycle) + 1]]
        for cycle in trace.pulses("seq_restart"):
            after = slice(trace.position(cycle) + 1, None)
            rises = [trace.cycle(trace.position(cycle) + 1 + int(np.argmax(trace[name][after])))
                     if trace[name][after].any() else None for name in ("tim_lock", "agc_settled")]
            self.logger.info(f"after seq_restart in cycle {cycle}: tim_lock high from {rises[0]}, "
                             f"agc_settled from {rises[1]}")
        if held:
            return [f"tim_lock high in the cycle after seq_restart in cycles {held}"]
        return []

    def check_loss_of_frame(self):
        """A lock held when SETTLE or CMA is entered ends with sync_lof in the next cycle."""
        trace = self.trace
        state, sync_state, lof = trace["seq_state"], trace["sync_state"], trace["sync_lof"]
        errors = []
        self.entry_lof = []
        for cycle, new, _ in self.path():
            position = trace.position(cycle)
            if new not in HELD_STATES or state[position - 1] in HELD_STATES:
                continue
            locked = sync_state[position] == SYNC_LOCK
            if position + 1 >= len(lof):
                errors.append(f"{STATE_NAMES[new]} entered in cycle {cycle} at the end of the trace")
                continue
            if bool(lof[position + 1]) != locked:
                errors.append(f"{STATE_NAMES[new]} entered in cycle {cycle} with sync_state {sync_state[position]}: "
                              f"sync_lof {lof[position + 1]} in the next cycle")
            if locked:
                self.entry_lof.append(cycle + 1)
        return errors

    def check_row_shifts(self):
        """One shift by the offset of each event that enters FRAME, and no other.

        With the tap bank idle the shift comes in the second cycle of FRAME. A
        restart reloads the taps, and a shift within the bank's busy time
        after it may come up to that time later.
        """
        trace = self.trace
        offset = trace["sync_xy_offset"]
        reloads = trace.pulses("seq_restart") + trace.pulses("seq_eq_restart")
        expected = []
        for cycle, new, pulse in self.path():
            position = trace.position(cycle)
            if new == FRAME and not pulse and trace["seq_state"][position - 1] == RDE and offset[position - 1]:
                busy = any(cycle - TAP_BANK_BUSY <= reload < cycle for reload in reloads)
                expected.append((cycle + 1, cycle + 1 + (TAP_BANK_BUSY if busy else 0), int(offset[position - 1])))
        shifts = [(cycle, int(trace["row_shift_symbols"][trace.position(cycle)])) for cycle in trace.pulses("row_shift")]
        self.logger.info(f"row shifts (cycle, symbols) {shifts}, expected (from, to, symbols) {expected}")
        matched = len(shifts) == len(expected) and all(
            low <= cycle <= high and symbols == want for (cycle, symbols), (low, high, want) in zip(shifts, expected))
        if not matched:
            return [f"row shifts (cycle, symbols) {shifts}, expected (from, to, symbols) {expected} "
                    f"from the offset events in RDE"]
        return []

    def check_registers(self):
        """Counters and interrupt events against the pulses and states seen."""
        trace = self.trace
        errors = []
        restarts = sorted(trace.pulses("seq_restart") + trace.pulses("seq_eq_restart"))
        lofs = trace.pulses("sync_lof")
        entries = self.path()
        left_lock = any(new != LOCKED and trace["seq_state"][trace.position(cycle) - 1] == LOCKED
                        for cycle, new, _ in entries)
        entered_lock = any(new == LOCKED for _, new, _ in entries)
        final = self.final
        self.logger.info(f"restart pulses {restarts}, sync_lof {lofs}; ACQ_RESTART_COUNT "
                         f"{final['ACQ_RESTART_COUNT']}, LOF_COUNT {final['LOF_COUNT']}, IRQ_STATUS "
                         f"{final['IRQ_STATUS']:#05x}, SEQ_STATUS {final['SEQ_STATUS']:#010x}")
        if final["ACQ_RESTART_COUNT"] != len(restarts):
            errors.append(f"ACQ_RESTART_COUNT {final['ACQ_RESTART_COUNT']}, {len(restarts)} restart pulses seen")
        extra = self.settle_timeouts(restarts)
        if len(restarts) - len(extra) != self.expected_restarts:
            errors.append(f"{len(restarts)} restarts at {restarts}, the case makes {self.expected_restarts}")
        if final["LOF_COUNT"] != len(lofs):
            errors.append(f"LOF_COUNT {final['LOF_COUNT']}, {len(lofs)} sync_lof pulses seen")
        irq = final["IRQ_STATUS"]
        for bit, name, wanted in ((regs.IRQ_LOSS_OF_FRAME, "LOSS_OF_FRAME", bool(lofs)),
                                  (regs.IRQ_SEQ_TIMEOUT, "SEQ_TIMEOUT", self.expected_timeouts),
                                  (regs.IRQ_LOCK_LOSS, "LOCK_LOSS", left_lock),
                                  (regs.IRQ_SEQ_LOCKED, "SEQ_LOCKED", entered_lock),
                                  (regs.IRQ_ALIAS_FIX, "ALIAS_FIX", final["ALIAS_FIX_COUNT"] > 0)):
            if bool(irq & bit) != wanted:
                errors.append(f"IRQ_STATUS.{name} {int(bool(irq & bit))}, expected {int(wanted)}")
        if final["SEQ_STATUS"] & 0x7 != LOCKED:
            errors.append(f"SEQ_STATUS {final['SEQ_STATUS']:#010x} at the end, not LOCKED")
        return errors

    def settle_timeouts(self, restarts):
        """Restarts that the case allows beyond its own, none unless it says so."""
        return []

    def check_case(self):
        return []

    def restart_cause(self, pulse, before, check):
        """The first restart: its pulse, the state before it, and a condition on the cycle before it."""
        trace = self.trace
        cycles = trace.pulses("seq_restart" if pulse == "restart" else "seq_eq_restart")
        if not cycles:
            return [f"no {'seq_restart' if pulse == 'restart' else 'seq_eq_restart'} pulse"]
        cycle = cycles[0]
        position = trace.position(cycle)
        old = int(trace["seq_state"][position - 1])
        if old != before:
            return [f"first restart in cycle {cycle} from {STATE_NAMES[old]}, expected from {STATE_NAMES[before]}"]
        reason = check(position - 1)
        self.restart_cycle = cycle
        return [f"restart in cycle {cycle}: {reason}"] if reason else []

    def check_locked_superframes(self):
        """Every superframe sent complete in LOCKED decodes to the channel within the bound."""
        trace = self.trace
        state = trace["seq_state"]
        fmt = self.frame.format
        layout = frame.FrameLayout(self.frame.p, self.frame.m)
        data = layout.kinds()[accuracy.TRAIN_LEN:] == frame.KIND_DATA
        width = 2 * demap.BITS_PER_DIM[fmt]
        starts = [int(start) for start in np.flatnonzero(self.traffic_output.positions == 0)]
        length = self.frame.p * self.frame.m
        errors = []
        rates = []
        current = []
        for item in self.env.output.received:
            if item is None:
                current = []
                continue
            current.append(item)
            if not item.llr_beat.tlast:
                continue
            beats, current = current, []
            span = state[trace.position(beats[0].cycle):trace.position(beats[-1].cycle) + 1]
            if any(entry.llr_beat.tuser.discard for entry in beats) or not np.all(span == LOCKED):
                continue
            payload = accuracy.payload_llrs([entry.llr_beat for entry in beats])
            if payload.shape[1] != length - accuracy.TRAIN_LEN:
                errors.append(f"superframe from cycle {beats[0].cycle}: {payload.shape[1]} symbols")
                continue
            hard = [(payload[pol][data][:, :width] < 0).astype(int) for pol in range(2)]
            start = accuracy.channel_start(hard, self.traffic_output.labels, starts, data, length)
            wrong = sum(np.count_nonzero(hard[pol] != self.traffic_output.labels[pol][
                start + accuracy.TRAIN_LEN:start + length][data][:, :width]) for pol in range(2))
            bits = 2 * hard[0].size
            limit = error_limit(bits, fmt, self.snr_db)
            rates.append(round(float(wrong) / bits, 4))
            if wrong > limit:
                errors.append(f"superframe from cycle {beats[0].cycle} (channel symbol {start}): {wrong} of {bits} "
                              f"bits wrong, limit {limit:.0f}")
        bound = gray_pam_ber(demap.BITS_PER_DIM[fmt], self.snr_db - SNR_ALLOWANCE_DB)
        self.logger.info(f"{len(rates)} superframes sent complete in LOCKED, bit error rates "
                         f"{rates}, bound {bound:.4f} and {BER_SIGMAS:g} deviations")
        if len(rates) < self.superframes_after_lock:
            errors.append(f"{len(rates)} superframes sent complete in LOCKED, {self.superframes_after_lock} needed")
        return errors

    def check_model(self):
        """States, restart count and taps at the end against the sequenced chain model."""
        chain = self.model()
        errors = []
        model = [(cycle, state) for cycle, state, restart, events in chain.seq_events
                 if restart or "SEQ_TIMEOUT" in events or state != chain.state_level.at(cycle - 1)]
        # the write of ENABLE before the input has no entry in the model, which starts in SETTLE
        first_beat = self.env.input.accepted[0][0]
        seen = [(cycle, state) for cycle, state, _ in self.path() if cycle > first_beat]
        self.logger.info("model states: " + ", ".join(f"{STATE_NAMES[state]} at {cycle}" for cycle, state in model))
        if seen != model:
            first = next((index for index, pair in enumerate(zip(seen, model)) if pair[0] != pair[1]),
                         min(len(seen), len(model)))
            errors.append(f"states differ from the model from entry {first}: "
                          f"{seen[first:first + 3]}, model {model[first:first + 3]}")
        if self.final["ACQ_RESTART_COUNT"] != chain.sequencer.restarts:
            errors.append(f"ACQ_RESTART_COUNT {self.final['ACQ_RESTART_COUNT']}, model {chain.sequencer.restarts}")
        fixes = sum("ALIAS_FIX" in events for _, _, _, events in chain.seq_events)
        if self.final["ALIAS_FIX_COUNT"] != fixes:
            errors.append(f"ALIAS_FIX_COUNT {self.final['ALIAS_FIX_COUNT']}, model {fixes}")
        if self.final["SEQ_STATUS"] != chain.sequencer.status():
            errors.append(f"SEQ_STATUS {self.final['SEQ_STATUS']:#010x}, model {chain.sequencer.status():#010x}")
        differ = [(output, source, tap, real, imag) for output, source, tap, real, imag in self.taps
                  if (real, imag) != (chain.adapt.tap_i[output, source, tap], chain.adapt.tap_q[output, source, tap])]
        if differ:
            errors.append(f"{len(differ)} of 60 taps differ from the model at the end, first {differ[:3]}")
        return errors


class OffsetEventCase(RestartCause):
    """The Y polarization two symbols late, so frame sync finds an offset event in RDE and FRAME shifts the second row.

    Every offset event and match that frame sync shows must come in the cycle
    that the hunt rule gives from the equalizer output.
    """

    xy_delay = 2

    def channel_config(self):
        config = super().channel_config()
        config.xy_delay = self.xy_delay
        return config

    async def prepare(self):
        self.predictor = HuntPredictor(self.dut, self.lanes, self.initial_controls.sync.threshold)

    def check_case(self):
        return self.check_predictions() + self.check_restart()

    def check_restart(self):
        return []

    def check_predictions(self):
        """Offset events and matches that frame sync shows, each in the cycle and with the offset predicted."""
        trace = self.trace
        offset, sync_state = trace["sync_xy_offset"], trace["sync_state"]
        predicted = {cycle: (kind, delta) for cycle, kind, _, delta in self.predictor.events}
        shown = np.flatnonzero(((offset[1:] != 0) & (offset[:-1] != offset[1:]))
                               | ((sync_state[1:] == 1) & (sync_state[:-1] == SYNC_HUNT))) + 1
        errors = []
        for position in shown:
            cycle = trace.cycle(position)
            want = ("offset", int(offset[position])) if offset[position] else ("match", 0)
            if predicted.get(cycle) != want:
                near = {key: value for key, value in predicted.items() if abs(key - cycle) <= 16}
                errors.append(f"frame sync shows {want} in cycle {cycle}, predicted near it {near}")
        self.logger.info(f"{len(shown)} hunt events shown, {len(self.predictor.events)} predicted")
        if not len(shown):
            errors.append("frame sync showed no hunt event")
        return errors


# =============================================================================
# Cases
# =============================================================================
@pyuvm.test()
class FineTimeoutLocked(RestartCause):
    """SEQ_TIMEOUT_FINE of one unit, shorter than an alias average, so FINE times out with frame sync locked.

    The timeout is written back to its reset value once the restart is seen.
    """

    seed = 1101
    timeouts = {FINE: 1}

    async def prepare(self):
        self.rewritten = False

    def watch(self, cycle, row):
        if self.trace.value(row, "seq_restart") and not self.rewritten:
            self.rewritten = True
            self.react(self.write_timeout(FINE, regs.SEQ_TIMEOUT_RESET["FINE"]))

    def check_case(self):
        sync_state = self.trace["sync_state"]
        return self.restart_cause("restart", FINE, lambda before: None if sync_state[before] == SYNC_LOCK
                                  else f"sync_state {sync_state[before]} in FINE")


@pyuvm.test()
class FrameTimeoutOffsetHeld(OffsetEventCase):
    """Zero input from the entry of FRAME on an offset event until the FRAME timeout restarts acquisition.

    With no training in the input frame sync stays in hunt and keeps the
    offset, so FRAME neither moves on nor falls to hunt. After the zero input
    the AGC and the timing loop may take longer than the SETTLE timeout to
    settle together, so SETTLE timeouts after the FRAME timeout are allowed
    and checked as transitions like any other.
    """

    seed = 1102

    async def prepare(self):
        await super().prepare()
        self.darkened = False

    def watch(self, cycle, row):
        trace = self.trace
        if not self.darkened and trace.value(row, "seq_state") == FRAME and trace.value(row, "sync_xy_offset"):
            self.darkened = True
            self.dark = True
        elif self.dark and trace.value(row, "seq_restart"):
            self.dark = False

    def settle_timeouts(self, restarts):
        trace = self.trace
        return [cycle for cycle in restarts[1:] if trace["seq_state"][trace.position(cycle) - 1] == SETTLE]

    def check_restart(self):
        trace = self.trace
        offset, sync_state = trace["sync_xy_offset"], trace["sync_state"]
        return self.restart_cause("restart", FRAME, lambda before: None if offset[before] and not sync_state[before]
                                  else f"sync_state {sync_state[before]}, sync_xy_offset {offset[before]}")


@pyuvm.test()
class AliasLimitFalseLock(RestartCause):
    """SEQ_ALIAS.LIMIT 0 and the NCO stepped one alias up by FREQ_CTRL.STEP_ALIAS once FINE is entered.

    The first verdict, a false lock, then restarts acquisition. LIMIT is
    written back to its reset value once the restart is seen.
    """

    seed = 1103
    alias_limit = 0

    async def prepare(self):
        self.stepped = None
        self.rewritten = False

    def watch(self, cycle, row):
        trace = self.trace
        if self.stepped is None and trace.value(row, "seq_state") == FINE:
            self.stepped = []
            self.react(self.step_alias())
        elif self.stepped and trace.value(row, "seq_restart") and not self.rewritten:
            self.rewritten = True
            self.react(self.write_limit())

    async def step_alias(self):
        """One alias up, and the model's step and alias restart in the cycles of the alias_step pulse seen."""
        first_access = await self.timed_write("FREQ_CTRL", FREQ_CTRL_RESET | CTRL_STEP_ALIAS)
        column = self.trace.index["alias_step"]
        start = self.trace.position(first_access)
        pulses = [self.trace.cycle(start + number) for number, row in enumerate(self.trace.rows[start:]) if row[column]]
        self.stepped += [first_access] + pulses
        if pulses:
            self.model_at(pulses[0], lambda chain, pulse=pulses[0]: (
                chain.freq.schedule(pulse, "alias", (False, chain.banks)), chain.alias_restarts.append(pulse + 1)))

    async def write_limit(self):
        await self.write("SEQ_ALIAS", regs.SEQ_ALIAS_LIMIT_RESET)

        def apply(chain):
            chain.sequencer.alias_limit = regs.SEQ_ALIAS_LIMIT_RESET

        self.env.scoreboard.markers.append(Marker("model", len(self.env.input.accepted), apply))

    def check_case(self):
        trace = self.trace
        errors = []
        if not self.stepped or self.stepped[1:] != [self.stepped[0] + 1]:
            errors.append(f"FREQ_CTRL.STEP_ALIAS written in cycle (first access, alias_step pulses) {self.stepped}, "
                          f"one pulse expected in the next cycle")
        valid, false = trace["alias_valid"], trace["alias_false"]
        return errors + self.restart_cause("restart", FINE, lambda before: None if valid[before] and false[before]
                                           else "no alias verdict of false lock in the cycle before")


@pyuvm.test()
class RestartInFrameOffsetHeld(OffsetEventCase):
    """SEQ_CTRL.RESTART written once FRAME is entered on the offset event, while frame sync holds the offset."""

    seed = 1104
    expected_timeouts = False

    async def prepare(self):
        await super().prepare()
        self.written = False

    def watch(self, cycle, row):
        trace = self.trace
        if not self.written and trace.value(row, "seq_state") == FRAME and trace.value(row, "sync_xy_offset"):
            self.written = True
            self.react(self.restart_write())

    def check_restart(self):
        offset = self.trace["sync_xy_offset"]
        return self.restart_cause("restart", FRAME, lambda before: None if offset[before]
                                  else "sync_xy_offset 0 in the cycle before")


@pyuvm.test()
class RestartInRdeOffsetEvent(OffsetEventCase):
    """SEQ_CTRL.RESTART timed so that the sequencer takes it in the cycle in which RDE shows the offset event.

    The cycle comes from the hunt rule applied to the equalizer output, seven
    cycles after the beat that completes the row after the event's row, and
    the write is started so that its first access cycle falls in the cycle
    before.
    """

    seed = 1105
    expected_timeouts = False

    async def prepare(self):
        await super().prepare()
        self.planned = None
        self.first_access = None
        self.predictor.listeners.append(self.plan)

    def plan(self, cycle, event):
        event_cycle, kind, _, _ = event
        if self.planned is not None or kind != "offset":
            return
        row = self.trace.rows[-1]
        state = self.trace.value(row, "seq_state")
        # a frame sync that hunts in CMA moves CMA to RDE on the event, and RDE shows it a cycle later
        if state == RDE:
            self.planned = event_cycle - 1
        elif state == CMA and self.trace.value(row, "sync_enable"):
            self.planned = event_cycle
        else:
            return
        self.react(self.timed_restart())

    async def timed_restart(self):
        while self.env.counter.count < self.planned - 2:
            await FallingEdge(self.dut.clk)
        if self.env.counter.count != self.planned - 2:
            self.problems.append(f"restart planned with its first access in cycle {self.planned}, "
                                 f"started in cycle {self.env.counter.count}")
        self.first_access = await self.restart_write()

    def check_restart(self):
        trace = self.trace
        offset = trace["sync_xy_offset"]
        errors = []
        if self.first_access is None or self.first_access != self.planned:
            errors.append(f"first access cycle {self.first_access}, planned {self.planned}")
        return errors + self.restart_cause("restart", RDE, lambda before: None if offset[before]
                                           else "sync_xy_offset 0 in the cycle before")


@pyuvm.test()
class EnableFromManualLocked(RestartCause):
    """SEQ_CTRL.ENABLE set while frame sync is locked in MANUAL, on taps written to undo the channel's rotation.

    SETTLE holds frame sync in hunt, so the lock ends with one LOF, and the
    centre taps read once ENABLE is written are still near those written.
    The channel has no carrier or symbol-rate offset and is sampled on the
    symbol centres, so MANUAL locks without its loops. The timing loop's lock
    indicator then sets on its first update, so SETTLE lasts a few cycles
    and the reads fall in CMA.
    """

    seed = 1106
    start_enabled = False
    expected_restarts = 0
    expected_timeouts = False
    superframes_in_manual = 2
    angle = 0.7
    retardance = -0.4
    # The sequenced chain model starts with ENABLE set and has no MANUAL output.
    model_compare = False

    def channel_config(self):
        config = super().channel_config()
        config.freq_offset_hz = 0.0
        config.ppm = 0.0
        config.timing_offset = 15.0 / 16.0
        config.jones = rotation(self.angle, self.retardance)
        return config

    async def prepare(self):
        await load_inverse(self, rotation(self.angle, self.retardance))
        self.loaded = {}
        inverse = rotation(self.angle, self.retardance).conj().T
        for output in range(2):
            for source in range(2):
                value = inverse[output, source] * TAP_ONE
                self.loaded[(output, source)] = (int(round(value.real)), int(round(value.imag)))
        self.manual_superframes = 0
        self.scanned = 0
        self.enabled_at = None
        self.centre_taps = None

    def watch(self, cycle, row):
        if self.enabled_at is not None or self.trace.value(row, "seq_state") != MANUAL:
            return
        received = self.env.output.received
        for item in received[self.scanned:]:
            if item is not None and item.llr_beat.tlast and not item.llr_beat.tuser.discard:
                self.manual_superframes += 1
        self.scanned = len(received)
        if self.manual_superframes >= self.superframes_in_manual:
            self.enabled_at = cycle
            self.react(self.enable_and_read())

    async def enable_and_read(self):
        self.enabled_at = await self.enable()
        while self.trace.value(self.trace.rows[-1], "seq_state") == MANUAL:
            await FallingEdge(self.dut.clk)
        taps = {}
        for output, source in self.loaded:
            await self.write("TAP_INDEX", (output << 5) | (source << 4) | 7)
            word = await self.read("TAP_DATA")
            real, imag = word & 0xFFFF, word >> 16
            taps[(output, source)] = (real - (real >> 15 << 16), imag - (imag >> 15 << 16))
        self.centre_taps = taps

    def check_case(self):
        errors = []
        lofs = self.trace.pulses("sync_lof")
        if self.enabled_at is None:
            return [f"{self.manual_superframes} superframes sent in MANUAL, ENABLE never written"]
        if lofs != self.entry_lof or len(lofs) != 1:
            errors.append(f"sync_lof in cycles {lofs}, one expected in the cycle after SETTLE ({self.entry_lof})")
        if self.centre_taps is None:
            return errors + ["centre taps not read after ENABLE"]
        self.logger.info(f"centre taps read after ENABLE {self.centre_taps}, written {self.loaded}")
        moved = [key for key, (real, imag) in self.centre_taps.items()
                 if max(abs(real - self.loaded[key][0]), abs(imag - self.loaded[key][1])) > TAP_KEPT_TOLERANCE]
        if moved:
            errors.append(f"centre taps {self.centre_taps} after ENABLE, written {self.loaded}")
        return errors


@pyuvm.test()
class RdeTimeoutCmaRestart(RestartCause):
    """SYNC_CTRL.ENABLE clear and SEQ_TIMEOUT_RDE of one unit, so RDE finds no training and times out.

    CMA then starts again from the centre spike. ENABLE is set and the
    timeout written back to its reset value once the restart is seen, while
    frame sync is held in CMA.
    """

    seed = 1107
    timeouts = {RDE: 1}

    def controls(self):
        controls = super().controls()
        return replace(controls, sync=replace(controls.sync, enable=0))

    async def prepare(self):
        self.rewritten = False

    def watch(self, cycle, row):
        if self.trace.value(row, "seq_eq_restart") and not self.rewritten:
            self.rewritten = True
            self.react(self.after_restart())

    async def after_restart(self):
        await self.write_sync_enable(1)
        await self.write_timeout(RDE, regs.SEQ_TIMEOUT_RESET["RDE"])
        if self.trace.value(self.trace.rows[-1], "seq_state") != CMA:
            self.problems.append("CMA left before SYNC_CTRL.ENABLE and SEQ_TIMEOUT_RDE were written")

    def check_case(self):
        errors = self.restart_cause("eq", RDE, lambda before: None)
        if not errors:
            position = self.trace.position(self.restart_cycle)
            converged = self.trace["eq_converged"][position:position + 2].tolist()
            self.logger.info(f"CMA restart in cycle {self.restart_cycle}, eq_converged {converged} there and after")
        return errors
