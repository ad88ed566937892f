# =============================================================================
# test_sequencer.py : acquisition sequencer transitions, timers and output
# =============================================================================
#
# Forced at the input ports of pkd_ctrl: tim_lock, freq_acq_done, alias_valid,
# alias_false and alias_down, whose units are not built yet, and eq_converged,
# sync_state and sync_xy_offset, which walk the sequencer through convergence
# and frame events that the channel would take superframes to produce. Every
# walk ends CMA on eq_converged and holds it low again in RDE, so a later
# restart does not leave CMA at once. SequencerCollisions also forces
# the equalizer beats that the timer counts, so that a timeout falls due in a
# chosen cycle. SequencerOutputStart keeps the real frame sync and forces
# only the unbuilt units' inputs.
import cocotb
import pyuvm
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from top.ctrl_forces import ForcedControlTest, STATE_NAMES, SYNC_CONFIRM, SYNC_HUNT, SYNC_LOCK
from pkdmodel import channel, regs

SETTLE, CMA, RDE, FRAME, FINE, LOCKED, MANUAL = 0, 1, 2, 3, 4, 5, 7
UNIT = regs.SEQ_TIMEOUT_UNIT
TIMEOUT_LIMIT = 4000
ACQ_COUNT_SHIFT = 28
ACQ_COUNT_FIELD = 0xF << ACQ_COUNT_SHIFT
ENGINE_SETTLE = 300


class Recorder:
    """Stamps state changes, pulses and equalizer beats with their cycle."""

    def __init__(self, test):
        self.test = test
        self.states = []
        self.restarts = []
        self.eq_restarts = []
        self.steps = []
        self.shifts = []
        self.beats = []
        self.seq_writes = []

    async def run(self):
        dut = self.test.dut
        offset = self.test.env.registers.offset("SEQ_CTRL")
        previous = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.test.env.counter.count
            state = int(dut.seq_state.value)
            if state != previous:
                self.states.append((cycle, state))
                previous = state
            if int(dut.seq_restart.value):
                self.restarts.append(cycle)
            if int(dut.seq_eq_restart.value):
                self.eq_restarts.append(cycle)
            if int(dut.alias_step.value):
                self.steps.append((cycle, int(dut.alias_step_down.value)))
            if int(dut.row_shift.value):
                self.shifts.append((cycle, int(dut.row_shift_symbols.value)))
            if int(dut.eq_valid.value):
                self.beats.append((cycle, bin(int(dut.eq_lane_valid.value)).count("1")))
            if (int(dut.psel.value) and int(dut.penable.value) and not int(dut.pready.value)
                    and int(dut.pwrite.value) and int(dut.paddr.value) == offset):
                if not self.seq_writes or self.seq_writes[-1] != cycle - 1:
                    self.seq_writes.append(cycle)

    def entered(self, state, after=0):
        """First cycle after the given one in which the state is entered, any state for None."""
        for cycle, seen in self.states:
            if (state is None or seen == state) and cycle > after:
                return cycle
        return None

    def expiry(self, start, units):
        """Cycle of the beat that brings the symbols counted from start to units·256."""
        total = 0
        for cycle, lanes in self.beats:
            if cycle < start:
                continue
            total += lanes
            if total >= units * UNIT:
                return cycle
        return None


class SequencerTest(ForcedControlTest):
    symbols = 16_000

    async def start_recorder(self):
        self.recorder = Recorder(self)
        cocotb.start_soon(self.recorder.run())

    def last_state(self):
        return self.recorder.states[-1][1]

    async def step_to(self, forces, state, delay=1):
        """Force a condition in one cycle and check the state delay cycles later."""
        cycle = await self.pulse(forces) if forces and forces[0][0] in ("freq_acq_done", "alias_valid") \
            else await self.hold_at(forces)
        await self.cycles(delay + 2)
        entered = self.recorder.entered(state, cycle)
        assert entered == cycle + delay, (
            f"{STATE_NAMES[state]} entered in cycle {entered}, expected {cycle + delay} "
            f"after the condition in cycle {cycle}; states {self.recorder.states[-4:]}")
        return cycle

    async def false_verdicts(self, count, down):
        """False verdicts in count cycles in a row, returning the first cycle."""
        forces = (("alias_valid", 1), ("alias_false", 1), ("alias_down", down))
        await FallingEdge(self.dut.clk)
        for name, value in forces:
            self.net(name).value = Force(value)
        cycle = self.env.counter.count
        for _ in range(count):
            await FallingEdge(self.dut.clk)
        for name, _ in forces:
            self.net(name).value = Release()
        return cycle

    async def hold_at(self, forces):
        cycle = None
        for name, value in forces:
            await self.hold(name, value)
            cycle = self.env.counter.count
        return cycle

    async def walk_to_fine(self):
        """SETTLE to FINE on forced inputs, from SETTLE or MANUAL with ENABLE set."""
        await self.hold("sync_state", SYNC_HUNT)
        await self.hold("eq_converged", 0)
        await self.hold("tim_lock", 1)
        await self.expect_state(CMA)
        await self.converge(RDE)
        await self.hold("sync_state", SYNC_CONFIRM)
        await self.expect_state(FRAME)
        await self.hold("sync_state", SYNC_LOCK)
        await self.pulse([("freq_acq_done", 1)])
        await self.expect_state(FINE)

    async def stays(self, state, since, cycles=20):
        """No state change for cycles after since, and the state still shown."""
        await self.cycles(cycles)
        changed = self.recorder.entered(None, since)
        assert changed is None, f"{STATE_NAMES[state]} left in cycle {changed}; states {self.recorder.states[-4:]}"
        assert self.last_state() == state, self.recorder.states[-4:]

    async def check_steps(self, verdict, down):
        """Exactly one alias step, in the cycle after the verdict, the way alias_down said."""
        steps = [item for item in self.recorder.steps if item[0] > verdict]
        expected = [(verdict + 1, down)]
        assert steps == expected, f"alias steps {steps}, expected {expected}"

    async def verdict(self, false_lock, down=0):
        forces = [("alias_valid", 1), ("alias_down", down)] + ([("alias_false", 1)] if false_lock else [])
        cycle = await self.pulse(forces)
        await self.cycles(12)
        return cycle


# =============================================================================
# Transitions
# =============================================================================
@pyuvm.test()
class SequencerTransitions(SequencerTest):
    """Every transition on forced inputs, with the cycle each state is entered."""

    seed = 501

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.start_recorder()
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        await self.expect("SEQ_STATUS", MANUAL | regs.SEQ_STATUS_AGC_SETTLED)
        await self.hold("sync_state", SYNC_HUNT)
        await self.hold("sync_xy_offset", 0)
        await self.hold("eq_converged", 0)

        # ENABLE: SETTLE in the second cycle after the first access cycle
        await self.enable_sequencer()
        await self.cycles(4)
        write = self.recorder.seq_writes[-1]
        assert self.recorder.entered(SETTLE, write) == write + 2, (self.recorder.seq_writes, self.recorder.states)
        assert int(self.dut.seq_out_enable.value) == 0

        # SETTLE to CMA on tim_lock, and a match in CMA ignored
        await self.step_to([("tim_lock", 1)], CMA)
        match = await self.hold_at([("sync_state", SYNC_CONFIRM)])
        await self.stays(CMA, match)

        # CMA to RDE on convergence, and RDE to FRAME on the match in the next cycle
        converged = await self.step_to([("eq_converged", 1)], FRAME, delay=2)
        assert self.recorder.entered(RDE, converged) == converged + 1, self.recorder.states[-4:]
        await self.hold("eq_converged", 0)
        await self.expect("SEQ_STATUS", FRAME, 0x3F)
        assert not self.recorder.shifts, f"row shift {self.recorder.shifts} on a match"

        # FRAME waits for FREQ_DONE once in lock
        await self.hold("sync_state", SYNC_LOCK)
        await self.cycles(20)
        await self.expect("SEQ_STATUS", FRAME, 0x3F)
        await self.step_to([("freq_acq_done", 1)], FINE, delay=2)
        await self.expect("SEQ_STATUS", FINE | regs.SEQ_STATUS_FREQ_DONE, 0xF3F)

        # two alias fixes, up then down as alias_down says, FINE repeated
        verdict = await self.verdict(false_lock=True, down=0)
        await self.check_steps(verdict, 0)
        await self.expect("SEQ_STATUS", FINE | (1 << 8), 0xF07)
        verdict = await self.verdict(false_lock=True, down=1)
        await self.check_steps(verdict, 1)
        await self.expect("SEQ_STATUS", FINE | (2 << 8), 0xF07)
        await self.expect("ALIAS_FIX_COUNT", 2)
        await self.expect("IRQ_STATUS", regs.IRQ_ALIAS_FIX, regs.IRQ_DEFINED)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # a second down verdict steps down again rather than alternating
        verdict = await self.verdict(false_lock=True, down=1)
        await self.check_steps(verdict, 1)
        await self.expect("SEQ_STATUS", FINE | (3 << 8), 0xF07)

        # a verdict in the cycle of the step is ignored
        await self.write("SEQ_ALIAS", 8)
        verdict = await self.false_verdicts(2, down=0)
        await self.cycles(10)
        await self.check_steps(verdict, 0)
        await self.expect("SEQ_STATUS", FINE | (4 << 8), 0xF07)
        await self.expect("ALIAS_FIX_COUNT", 4)
        assert self.last_state() == FINE, f"state {STATE_NAMES[self.last_state()]} after an ignored verdict"

        # true lock, the output enable and SEQ_LOCKED
        await self.step_to([("alias_valid", 1)], LOCKED)
        assert int(self.dut.seq_out_enable.value) == 1, "seq_out_enable low in LOCKED"
        await self.expect("IRQ_STATUS", regs.IRQ_SEQ_LOCKED | regs.IRQ_ALIAS_FIX, regs.IRQ_DEFINED)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # a false verdict in LOCKED steps once and repeats FINE
        verdict = await self.step_to([("alias_valid", 1), ("alias_down", 1), ("alias_false", 1)], FINE)
        await self.cycles(10)
        await self.check_steps(verdict, 1)
        await self.expect("IRQ_STATUS", regs.IRQ_LOCK_LOSS | regs.IRQ_ALIAS_FIX, regs.IRQ_DEFINED)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        await self.step_to([("alias_valid", 1)], LOCKED)

        # loss of frame in LOCKED goes to RDE without a restart
        restarts = await self.read("ACQ_RESTART_COUNT")
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        await self.step_to([("sync_state", SYNC_HUNT)], RDE)
        await self.expect("IRQ_STATUS", regs.IRQ_LOCK_LOSS, regs.IRQ_DEFINED)
        await self.expect("SEQ_STATUS", RDE, 0x3F)
        await self.expect("ACQ_RESTART_COUNT", restarts)
        assert int(self.dut.seq_out_enable.value) == 0

        # an offset event in RDE: FRAME and one row shift by the offset
        await self.step_to([("sync_xy_offset", 2)], FRAME)
        await self.cycles(6)
        assert len(self.recorder.shifts) == 1 and self.recorder.shifts[0][1] == 2, self.recorder.shifts
        await self.expect("SEQ_STATUS", FRAME, 0x3F)
        await self.hold("sync_xy_offset", 0)

        # loss of frame in FRAME, after a match
        await self.hold("sync_state", SYNC_CONFIRM)
        await self.cycles(4)
        await self.step_to([("sync_state", SYNC_HUNT)], RDE)

        # loss of frame in FINE
        await self.step_to([("sync_state", SYNC_CONFIRM)], FRAME)
        await self.hold("sync_state", SYNC_LOCK)
        await self.step_to([("freq_acq_done", 1)], FINE, delay=2)
        await self.expect("SEQ_STATUS", FINE, 0xF07)
        await self.step_to([("sync_state", SYNC_HUNT)], RDE)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # RESTART from RDE, then frame sync falling to hunt in SETTLE changes nothing
        await self.release("tim_lock")
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        await self.cycles(4)
        await self.expect_state(SETTLE)
        await self.expect("ACQ_RESTART_COUNT", restarts + 1)
        await self.hold("sync_state", SYNC_LOCK)
        await self.hold("sync_state", SYNC_HUNT)
        await self.cycles(4)
        await self.expect_state(SETTLE)
        await self.expect("IRQ_STATUS", 0, regs.IRQ_DEFINED)

        # CMA ignores a frame sync that stays in hunt
        await self.step_to([("tim_lock", 1)], CMA)
        await self.cycles(30)
        await self.expect_state(CMA)

        # CMA to RDE on convergence
        await self.step_to([("eq_converged", 1)], RDE)
        await self.hold("eq_converged", 0)

        # With tim_lock high through a RESTART, SETTLE stays for the cycle of
        # seq_restart and CMA follows in the next.
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        await self.cycles(6)
        write = self.recorder.seq_writes[-1]
        assert [cycle for cycle in self.recorder.restarts if cycle > write] == [write + 2], self.recorder.restarts
        assert self.recorder.entered(SETTLE, write) == write + 2, self.recorder.states[-4:]
        assert self.recorder.entered(None, write + 2) == write + 4, self.recorder.states[-4:]
        assert self.recorder.entered(CMA, write) == write + 4, self.recorder.states[-4:]

        # An offset event in CMA is ignored. On convergence RDE follows, and the
        # offset that is still shown moves RDE to FRAME in the next cycle with one shift.
        shifts = len(self.recorder.shifts)
        event = await self.hold_at([("sync_xy_offset", 3)])
        await self.stays(CMA, event)
        assert self.recorder.shifts[shifts:] == [], f"row shifts {self.recorder.shifts[shifts:]} in CMA"
        converged = await self.step_to([("eq_converged", 1)], FRAME, delay=2)
        assert self.recorder.entered(RDE, converged) == converged + 1, self.recorder.states[-4:]
        await self.hold("eq_converged", 0)
        await self.hold("sync_xy_offset", 0)
        await self.cycles(20)
        await self.expect_state(FRAME)
        new_shifts = self.recorder.shifts[shifts:]
        assert len(new_shifts) == 1 and new_shifts[0][1] == 3, f"row shifts {new_shifts} after an offset in CMA"
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        await self.cycles(4)
        restarts += 2

        # RESTART with ENABLE clear is not acted on
        await self.write("SEQ_CTRL", 0)
        await self.expect_state(MANUAL)
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_RESTART)
        await self.cycles(4)
        await self.expect_state(MANUAL)
        await self.expect("ACQ_RESTART_COUNT", restarts + 1)
        await self.expect("IRQ_STATUS", 0, regs.IRQ_DEFINED)
        self.drop_objection()


@pyuvm.test()
class SequencerSettleWaitsForAgc(SequencerTest):
    """SETTLE holds with tim_lock high until agc_settled rises, then CMA in the next cycle."""

    seed = 507

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.start_recorder()
        await self.hold("agc_settled", 0)
        await self.hold("sync_state", SYNC_HUNT)
        await self.hold("sync_xy_offset", 0)
        await self.enable_sequencer()
        await self.hold("tim_lock", 1)
        await self.cycles(200)
        assert self.last_state() == SETTLE, f"left SETTLE without agc_settled: {self.recorder.states}"
        await self.expect("SEQ_STATUS", SETTLE, 0x47)
        await self.step_to([("agc_settled", 1)], CMA)
        await self.expect("SEQ_STATUS", CMA | regs.SEQ_STATUS_AGC_SETTLED, 0x47)

        # a later fall of agc_settled does not move CMA
        await self.hold("agc_settled", 0)
        await self.cycles(20)
        assert self.last_state() == CMA, self.recorder.states[-3:]
        self.drop_objection()


@pyuvm.test()
class SequencerEnableCleared(SequencerTest):
    """ENABLE cleared in LOCKED: MANUAL without a restart, LOCK_LOSS, output by frame lock."""

    seed = 502

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.start_recorder()
        await self.enable_sequencer()
        await self.walk_to_fine()
        await self.step_to([("alias_valid", 1)], LOCKED)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        restarts = len(self.recorder.restarts)
        await self.write("SEQ_CTRL", 0)
        await self.cycles(4)
        write = self.recorder.seq_writes[-1]
        assert self.recorder.entered(MANUAL, write) == write + 2, (self.recorder.seq_writes, self.recorder.states)
        assert len(self.recorder.restarts) == restarts, "seq_restart on leaving for MANUAL"
        await self.expect("IRQ_STATUS", regs.IRQ_LOCK_LOSS, regs.IRQ_DEFINED)
        await self.expect("SEQ_STATUS", MANUAL, 0xFFFF0F3F)

        # in MANUAL the output enable is frame lock as pkd_ctrl sees it
        assert int(self.dut.seq_out_enable.value) == 1
        await self.hold("sync_state", SYNC_CONFIRM)
        await self.cycles(2)
        assert int(self.dut.seq_out_enable.value) == 0
        self.drop_objection()


@pyuvm.test()
class SequencerAliasLimit(SequencerTest):
    """A false verdict once SEQ_ALIAS.LIMIT fixes are made restarts as a timeout."""

    seed = 503

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.start_recorder()
        await self.enable_sequencer(alias_limit=2)
        await self.walk_to_fine()
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        for fixes in (1, 2):
            await self.verdict(false_lock=True)
            await self.expect("SEQ_STATUS", FINE | (fixes << 8), 0xF07)
        await self.release("tim_lock")
        verdict = await self.step_to([("alias_valid", 1), ("alias_false", 1)], SETTLE)
        assert self.recorder.restarts[-1] == verdict + 1, (self.recorder.restarts, verdict)
        await self.expect("IRQ_STATUS", regs.IRQ_SEQ_TIMEOUT | regs.IRQ_ALIAS_FIX, regs.IRQ_DEFINED)
        await self.expect("ALIAS_FIX_COUNT", 2)
        await self.expect("ACQ_RESTART_COUNT", 1)
        await self.expect("SEQ_STATUS", SETTLE, 0xF3F)

        # RESTART from FINE is no timeout
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        await self.walk_to_fine()
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        await self.cycles(4)
        write = self.recorder.seq_writes[-1]
        assert self.recorder.restarts[-1] == write + 2, (self.recorder.restarts, write)

        # tim_lock still holds, so CMA follows the seq_restart cycle of SETTLE, and
        # the frame lock still forced does not end CMA
        assert self.recorder.entered(SETTLE, write) == write + 2, self.recorder.states[-4:]
        assert self.recorder.entered(CMA, write) == write + 4, self.recorder.states[-4:]
        await self.stays(CMA, write + 4)
        await self.expect_state(CMA)
        await self.expect("ACQ_RESTART_COUNT", 2)
        await self.expect("IRQ_STATUS", 0, regs.IRQ_SEQ_TIMEOUT)
        self.drop_objection()


@pyuvm.test()
class SequencerAliasSpentInLocked(SequencerTest):
    """A false verdict in LOCKED, and in FINE at LIMIT 0, with the fixes spent restarts as a timeout.

    The restart pulses seq_restart in the cycle after the verdict and sends no
    alias step. Leaving LOCKED sets LOCK_LOSS, and the restart clears
    ALIAS_FIXES.
    """

    seed = 508

    async def spent_verdict(self, restarts, fixes, expected_irq):
        await self.hold("tim_lock", 0)
        steps = len(self.recorder.steps)
        verdict = await self.step_to([("alias_valid", 1), ("alias_false", 1), ("alias_down", 1)], SETTLE)
        await self.cycles(10)
        assert self.recorder.restarts[-1] == verdict + 1, (self.recorder.restarts[-2:], verdict)
        assert self.recorder.steps[steps:] == [], f"alias steps {self.recorder.steps[steps:]} at a spent verdict"
        assert int(self.dut.seq_out_enable.value) == 0
        await self.expect("IRQ_STATUS", expected_irq, regs.IRQ_DEFINED)
        await self.expect("ACQ_RESTART_COUNT", restarts + 1)
        await self.expect("ALIAS_FIX_COUNT", fixes)
        await self.expect("SEQ_STATUS", SETTLE, 0xF07)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.start_recorder()
        await self.enable_sequencer(alias_limit=1)
        await self.walk_to_fine()
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # one fix, then true lock with the fix still counted
        verdict = await self.verdict(false_lock=True, down=1)
        await self.check_steps(verdict, 1)
        await self.expect("SEQ_STATUS", FINE | (1 << 8), 0xF07)
        await self.step_to([("alias_valid", 1)], LOCKED)
        await self.expect("SEQ_STATUS", LOCKED | (1 << 8), 0xF07)
        await self.expect("IRQ_STATUS", regs.IRQ_ALIAS_FIX | regs.IRQ_SEQ_LOCKED, regs.IRQ_DEFINED)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        restarts = await self.read("ACQ_RESTART_COUNT")

        # false lock in LOCKED with LIMIT fixes made
        await self.spent_verdict(restarts, 1, regs.IRQ_SEQ_TIMEOUT | regs.IRQ_LOCK_LOSS)

        # LIMIT 0: the first false verdict in FINE restarts
        await self.write("SEQ_ALIAS", 0)
        await self.walk_to_fine()
        await self.expect("SEQ_STATUS", FINE, 0xF07)
        await self.spent_verdict(restarts + 1, 1, regs.IRQ_SEQ_TIMEOUT)
        self.drop_objection()


@pyuvm.test()
class FreqAcquisitionCount(SequencerTest):
    """FREQ_STATUS.ACQ_COUNT counts the freq_acq_done pulses modulo 16 and restarts at aresetn.

    The sequencer stays in MANUAL with FREQ_CTRL.ACQUIRE at 0, so no training
    estimate of the real unit adds to the forced pulses.
    """

    seed = 509

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.expect("FREQ_STATUS", 0, ACQ_COUNT_FIELD)
        applied = 0
        for count in (3, 14):
            for _ in range(count):
                await self.pulse([("freq_acq_done", 1)])
            applied += count
            await self.cycles(2)
            await self.expect("FREQ_STATUS", (applied % 16) << ACQ_COUNT_SHIFT, ACQ_COUNT_FIELD)
        await self.reset_datapath()
        await self.cycles(ENGINE_SETTLE)
        await self.expect("FREQ_STATUS", 0, ACQ_COUNT_FIELD)
        self.drop_objection()


# =============================================================================
# Timers
# =============================================================================
@pyuvm.test()
class SequencerTimeouts(SequencerTest):
    """A timeout in each state, on the symbols counted at the equalizer output."""

    seed = 504

    async def expect_timeout(self, state, units, start):
        """The state times out three cycles after the beat that completes units·256.

        CMA and RDE go back to CMA with seq_eq_restart, the other states to
        SETTLE with seq_restart.
        """
        repeats_cma = state in (CMA, RDE)
        pulses = self.recorder.eq_restarts if repeats_cma else self.recorder.restarts
        others = self.recorder.restarts if repeats_cma else self.recorder.eq_restarts
        before = len(others)
        for _ in range(TIMEOUT_LIMIT):
            await RisingEdge(self.dut.clk)
            if pulses and pulses[-1] > start:
                break
        await self.cycles(4)
        restart = [cycle for cycle in pulses if cycle > start]
        assert restart, f"no timeout in {STATE_NAMES[state]}"
        assert len(others) == before, f"the other restart pulse at {others[before:]}"
        beat = self.recorder.expiry(start, units)
        assert beat is not None and restart[0] == beat + 3, (
            f"{STATE_NAMES[state]} timeout at cycle {restart[0]}, expected {beat} + 3 from entry {start}")
        target = CMA if repeats_cma else SETTLE
        if state != target:
            assert self.recorder.entered(target, start) == restart[0], self.recorder.states[-4:]
        else:
            assert self.recorder.entered(None, start) is None, self.recorder.states[-4:]
        await self.expect("IRQ_STATUS", regs.IRQ_SEQ_TIMEOUT, regs.IRQ_SEQ_TIMEOUT)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        return restart[0]

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.start_recorder()
        await self.hold("sync_state", SYNC_HUNT)
        await self.hold("sync_xy_offset", 0)
        await self.hold("eq_converged", 0)
        # The timing loop runs from SETTLE on, so its lock is held low here.
        await self.hold("tim_lock", 0)
        self.send(channel.generate(self.channel_config()).beats)
        await self.cycles(100)
        await self.expect("SEQ_TIMEOUT_FRAME", regs.frame_timeout(self.frame.length))

        # SETTLE twice in a row, each from its own start
        await self.enable_sequencer({"SETTLE": 1})
        await self.cycles(4)
        entry = self.recorder.entered(SETTLE, self.recorder.seq_writes[-1])
        restart = await self.expect_timeout(SETTLE, 1, entry)
        restart = await self.expect_timeout(SETTLE, 1, restart)

        # CMA, with the timer shown in SEQ_STATUS on the way
        await self.write("SEQ_TIMEOUT_SETTLE", 0)
        await self.write("SEQ_TIMEOUT_CMA", 3)
        await self.hold("tim_lock", 1)
        await self.cycles(4)
        entry = self.recorder.entered(CMA, restart)
        await self.cycles(100)
        timer = (await self.read("SEQ_STATUS")) >> 16
        assert 1 <= timer <= 2, f"SEQ_STATUS.TIMER {timer} about 100 cycles into CMA"
        restart = await self.expect_timeout(CMA, 3, entry)
        restart = await self.expect_timeout(CMA, 3, restart)
        await self.write("SEQ_TIMEOUT_CMA", 0)
        await self.cycles(4)

        # RDE after a loss of frame in FRAME
        await self.write("SEQ_TIMEOUT_RDE", 2)
        await self.converge(RDE)
        await self.hold("sync_state", SYNC_CONFIRM)
        await self.hold("sync_state", SYNC_HUNT)
        await self.cycles(4)
        frame = self.recorder.entered(FRAME, restart)
        assert frame is not None, self.recorder.states[-4:]
        entry = self.recorder.entered(RDE, frame)
        assert entry is not None, self.recorder.states[-4:]
        restart = await self.expect_timeout(RDE, 2, entry)
        await self.write("SEQ_TIMEOUT_RDE", 0)

        # FRAME, whose timeout comes from L
        await self.converge(RDE)
        await self.hold("sync_state", SYNC_CONFIRM)
        await self.cycles(4)
        entry = self.recorder.entered(FRAME, restart)
        restart = await self.expect_timeout(FRAME, regs.frame_timeout(self.frame.length), entry)

        # FINE, and an alias fix that starts its count again
        await self.write("SEQ_TIMEOUT_FINE", 2)
        await self.expect_state(CMA)
        await self.converge(FRAME)
        await self.hold("sync_state", SYNC_LOCK)
        await self.pulse([("freq_acq_done", 1)])
        await self.cycles(4)
        entry = self.recorder.entered(FINE, restart)
        restart = await self.expect_timeout(FINE, 2, entry)
        await self.expect_state(CMA)
        await self.converge(FRAME)
        await self.pulse([("freq_acq_done", 1)])
        await self.cycles(4)
        entry = self.recorder.entered(FINE, restart)
        await self.cycles(80)
        verdict = await self.pulse([("alias_valid", 1), ("alias_false", 1)])
        await self.expect_timeout(FINE, 2, verdict + 1)
        await self.write("SEQ_CTRL", 0)
        self.drop_objection()


# =============================================================================
# Output start
# =============================================================================
@pyuvm.test()
class SequencerOutputStart(SequencerTest):
    """Real frame sync: no output before LOCKED, then from a superframe start."""

    seed = 505
    symbols = 24_000
    max_cycles = 60_000

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.start_recorder()
        await self.enable_sequencer()
        await self.hold("tim_lock", 1)
        self.send(channel.generate(self.channel_config()).beats)

        # frame sync finds and confirms the frame on its own
        for _ in range(20_000):
            await RisingEdge(self.dut.clk)
            if int(self.dut.sync_state.value) == SYNC_LOCK:
                break
        assert int(self.dut.sync_state.value) == SYNC_LOCK, "no frame lock"
        await self.expect_state(FRAME)
        await self.pulse([("freq_acq_done", 1)])
        await self.expect_state(FINE)

        # FINE holds the output for about four superframes. The alias check's
        # own verdicts are held off, because one average is shorter than that.
        await self.hold("alias_valid", 0)
        await self.cycles(1100)
        assert not self.env.output.received, "output before LOCKED"
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        locked = await self.step_to([("alias_valid", 1), ("alias_false", 0)], LOCKED) + 1
        for _ in range(20_000):
            await RisingEdge(self.dut.clk)
            if len(self.env.output.received) >= 2:
                break
        received = self.env.output.received
        assert received, "no output in LOCKED"
        first = received[0]
        assert first.cycle > locked, f"first output beat in cycle {first.cycle}, LOCKED from {locked}"
        assert first.llr_beat.tuser.sf_start == 1, "the first output beat holds no superframe start"

        # LOCKED left on a loss of frame that only the sequencer sees cuts the superframe
        await self.wait_sent_superframe()
        await self.expect("DISCARD_COUNT", 0)
        await self.hold("sync_state", SYNC_HUNT)
        await self.cycles(20)
        await self.expect_state(RDE)
        await self.expect("DISCARD_COUNT", 1)
        await self.expect("IRQ_STATUS", regs.IRQ_SF_DISCARD | regs.IRQ_LOCK_LOSS | regs.IRQ_SEQ_LOCKED,
                          regs.IRQ_DEFINED)
        self.drop_objection()

    async def wait_sent_superframe(self):
        """Wait until a whole superframe has left and the next one has begun."""
        for _ in range(20_000):
            await RisingEdge(self.dut.clk)
            beats = [item for item in self.env.output.received if item is not None]
            ends = [index for index, item in enumerate(beats) if item.llr_beat.tlast]
            if ends and len(beats) > ends[0] + 2:
                assert not any(item.llr_beat.tuser.discard for item in beats[:ends[0] + 1])
                return
        raise AssertionError("no whole superframe left the output in LOCKED")


# =============================================================================
# Collisions with a timeout
# =============================================================================
@pyuvm.test()
class SequencerCollisions(SequencerTest):
    """A timeout meets a RESTART write and a loss of frame in the same cycle."""

    seed = 506
    full_beat = 0xFFFF

    async def beats(self, count):
        """Force count beats of 16 symbols and return the cycle of the last."""
        await FallingEdge(self.dut.clk)
        self.net("eq_valid").value = Force(1)
        self.net("eq_lane_valid").value = Force(self.full_beat)
        last = self.env.counter.count + count - 1
        for _ in range(count):
            await FallingEdge(self.dut.clk)
        self.net("eq_valid").value = Force(0)
        return last

    async def last_beat_in_setup(self, register, value):
        """Write a register with the last beat of a count in the write's setup cycle."""
        offset = self.env.registers.offset(register)
        task = cocotb.start_soon(self.write(register, value))
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            dut = self.dut
            if (int(dut.psel.value) and not int(dut.penable.value) and int(dut.pwrite.value)
                    and int(dut.paddr.value) == offset):
                break
        last = await self.beats(1)
        await task
        return last

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.start_recorder()
        await self.hold("eq_valid", 0)
        await self.hold("sync_state", SYNC_HUNT)
        await self.hold("sync_xy_offset", 0)
        await self.hold("eq_converged", 0)
        await self.enable_sequencer({"SETTLE": 1})
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # alone, the 16th beat of 16 symbols times SETTLE out three cycles later
        await self.beats(15)
        last = await self.beats(1)
        await self.cycles(6)
        assert self.recorder.restarts[-1:] == [last + 3], (self.recorder.restarts, last)
        await self.expect("IRQ_STATUS", regs.IRQ_SEQ_TIMEOUT, regs.IRQ_DEFINED)
        await self.expect("ACQ_RESTART_COUNT", 1)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # RESTART reaching the sequencer in the cycle the timeout falls due
        await self.beats(15)
        last = await self.last_beat_in_setup("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        await self.cycles(6)
        write = self.recorder.seq_writes[-1]
        assert write == last + 1, (write, last)
        assert [cycle for cycle in self.recorder.restarts if cycle > last] == [last + 3], self.recorder.restarts
        await self.expect("IRQ_STATUS", 0, regs.IRQ_DEFINED)
        await self.expect("ACQ_RESTART_COUNT", 2)

        # FRAME alone times out on its 2,048th symbol
        await self.write("SEQ_TIMEOUT_SETTLE", 0)
        units = regs.frame_timeout(self.frame.length)
        await self.hold("tim_lock", 1)
        await self.expect_state(CMA)
        await self.converge(RDE)
        await self.hold("sync_state", SYNC_CONFIRM)
        await self.expect_state(FRAME)
        await self.beats(units * UNIT // 16 - 1)
        last = await self.beats(1)
        await self.cycles(6)
        assert self.recorder.restarts[-1:] == [last + 3], (self.recorder.restarts, last)
        await self.expect("IRQ_STATUS", regs.IRQ_SEQ_TIMEOUT, regs.IRQ_DEFINED)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # frame sync falling to hunt in the cycle the FRAME timeout falls due
        await self.expect_state(CMA)
        await self.converge(FRAME)
        entry = self.recorder.states[-1][0]
        await self.beats(units * UNIT // 16 - 1)
        last = await self.beats(1)
        await FallingEdge(self.dut.clk)
        self.net("sync_state").value = Force(SYNC_HUNT)
        await self.cycles(6)
        assert self.recorder.entered(RDE, entry) == last + 3, self.recorder.states[-4:]
        assert not [cycle for cycle in self.recorder.restarts if cycle > entry], self.recorder.restarts
        await self.expect("IRQ_STATUS", 0, regs.IRQ_DEFINED)
        await self.expect("ACQ_RESTART_COUNT", 3)
        await self.write("SEQ_CTRL", 0)
        self.net("eq_valid").value = Release()
        self.net("eq_lane_valid").value = Release()
        self.drop_objection()


# =============================================================================
# Convergence after a restart
# =============================================================================
@pyuvm.test()
class SequencerConvergenceAfterRestart(SequencerTest):
    """eq_converged is ignored in the cycle of a restart pulse and the next, and SETTLE in the pulse cycle."""

    seed = 510
    full_beat = 0xFFFF

    async def converge_after_access(self, register, delay):
        """Force eq_converged high from the falling edge delay cycles after the access cycle."""
        access = await self.await_access(register)
        for _ in range(delay + 1):
            await FallingEdge(self.dut.clk)
        assert self.env.counter.count == access + delay, (self.env.counter.count, access)
        self.net("eq_converged").value = Force(1)
        return access

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.start_recorder()
        await self.hold("eq_valid", 0)
        await self.hold("sync_state", SYNC_HUNT)
        await self.hold("sync_xy_offset", 0)
        await self.hold("eq_converged", 0)
        await self.enable_sequencer({"CMA": 1})
        await self.hold("tim_lock", 1)
        await self.expect_state(CMA)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # CMA timeout on full beats, with eq_converged high from its seq_eq_restart cycle
        await FallingEdge(self.dut.clk)
        self.net("eq_lane_valid").value = Force(self.full_beat)
        self.net("eq_valid").value = Force(1)
        pulse = None
        for _ in range(TIMEOUT_LIMIT):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.seq_eq_restart.value):
                pulse = self.env.counter.count
                break
        assert pulse is not None, "no CMA timeout"
        await FallingEdge(self.dut.clk)
        assert self.env.counter.count == pulse, (self.env.counter.count, pulse)
        self.net("eq_converged").value = Force(1)
        self.net("eq_valid").value = Force(0)
        await self.cycles(8)
        assert self.recorder.eq_restarts[-1:] == [pulse], (self.recorder.eq_restarts, pulse)
        assert self.recorder.entered(None, pulse) == pulse + 3, (pulse, self.recorder.states[-4:])
        assert self.recorder.entered(RDE, pulse) == pulse + 3, (pulse, self.recorder.states[-4:])
        await self.expect_state(RDE)
        await self.expect("IRQ_STATUS", regs.IRQ_SEQ_TIMEOUT, regs.IRQ_DEFINED)
        await self.expect("ACQ_RESTART_COUNT", 1)
        await self.write("SEQ_TIMEOUT_CMA", 0)
        await self.hold("eq_converged", 0)

        # back to CMA by a RESTART with tim_lock high
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        await self.cycles(6)
        write = self.recorder.seq_writes[-1]
        assert self.recorder.entered(SETTLE, write) == write + 2, self.recorder.states[-4:]
        assert self.recorder.entered(CMA, write) == write + 4, self.recorder.states[-4:]
        await self.stays(CMA, write + 4)

        # RESTART from CMA, with eq_converged high from the cycle in which the
        # write reaches the sequencer. The restart takes precedence there, and
        # convergence counts again in the first CMA cycle.
        task = cocotb.start_soon(self.converge_after_access("SEQ_CTRL", 1))
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        access = await task
        await self.cycles(10)
        assert self.recorder.seq_writes[-1] == access, (self.recorder.seq_writes, access)
        states = [item for item in self.recorder.states if item[0] > access]
        expected = [(access + 2, SETTLE), (access + 4, CMA), (access + 5, RDE)]
        assert states == expected, f"states {states}, expected {expected}"
        restarts = [cycle for cycle in self.recorder.restarts if cycle > access]
        assert restarts == [access + 2], f"seq_restart in cycles {restarts}, expected {access + 2}"
        assert [cycle for cycle in self.recorder.eq_restarts if cycle > access] == [], self.recorder.eq_restarts
        await self.expect("ACQ_RESTART_COUNT", 3)
        await self.write("SEQ_CTRL", 0)
        for name in ("eq_converged", "eq_valid", "eq_lane_valid"):
            await self.release(name)
        self.drop_objection()
