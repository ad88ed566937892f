# =============================================================================
# test_irq.py : every interrupt source, the new counters and their snapshot
# =============================================================================
#
# Sources provoked through the datapath and the registers: COMMIT_REFUSED,
# EPOCH_FLIP, COMMIT_ACCEPTED, LOSS_OF_FRAME and SF_DISCARD (frame sync turned
# off in lock while a superframe is being sent), SEQ_TIMEOUT (a SETTLE timeout
# counted on the real symbol stream) and ACQ_RESTART_COUNT (SEQ_CTRL.RESTART).
#
# Sources forced at the input ports of pkd_ctrl, because their units are not built
# yet or cannot fail in legal operation: sing_restart, sf_sent, pilot_slip,
# store_loss, tim_lock, eq_converged, sync_state, freq_acq_done, alias_valid and
# alias_false.
# The sequencer events SEQ_LOCKED, LOCK_LOSS and ALIAS_FIX come from a walk of
# the sequencer on those forced inputs.
import pyuvm
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from top.ctrl_forces import ForcedControlTest, SYNC_CONFIRM, SYNC_HUNT, SYNC_LOCK
from pkdmodel import channel, regs

LOCK_CYCLES = 20_000
OUTPUT_CYCLES = 20_000

NEW_COUNTERS = ("SF_SENT_COUNT", "ACQ_RESTART_COUNT", "SING_RESTART_COUNT", "ALIAS_FIX_COUNT",
                "PILOT_SLIP_COUNT")
ALL_COUNTERS = tuple(regs.COUNTER_CLEAR_BITS)


class IrqTest(ForcedControlTest):
    symbols = 20_000

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if condition():
                await RisingEdge(self.dut.clk)
                return
        raise AssertionError(f"no {what} within {limit} cycles")

    async def wait_commit_done(self, limit=2000):
        for _ in range(limit // 3):
            if not (await self.read("COMMIT_STATUS")) & regs.STATUS_PENDING:
                return
        raise AssertionError("COMMIT_STATUS.PENDING stayed high")

    async def check_source(self, bit, provoke):
        """The event sets its bit, drives irq when enabled, is masked and clears."""
        name = f"bit {bit}"
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        await self.write("IRQ_ENABLE", 1 << bit)
        await self.expect("IRQ_STATUS", 0, 1 << bit)
        assert await self.irq_level() == 0, f"{name}: irq high before the event"
        await provoke()
        await self.expect("IRQ_STATUS", 1 << bit, 1 << bit)
        assert await self.irq_level() == 1, f"{name}: irq low with the bit set and enabled"

        # masked by its enable, and the status bit stays
        await self.write("IRQ_ENABLE", 0)
        assert await self.irq_level() == 0, f"{name}: irq high with its enable cleared"
        await self.expect("IRQ_STATUS", 1 << bit, 1 << bit)

        # a W1C of the other bits leaves it, its own W1C clears it
        await self.write("IRQ_ENABLE", 1 << bit)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED & ~(1 << bit))
        await self.expect("IRQ_STATUS", 1 << bit, 1 << bit)
        await self.write("IRQ_STATUS", 1 << bit)
        await self.expect("IRQ_STATUS", 0, 1 << bit)
        assert await self.irq_level() == 0, f"{name}: irq high after the W1C"
        await self.write("IRQ_ENABLE", 0)


# =============================================================================
# Every source on irq
# =============================================================================
@pyuvm.test()
class IrqEverySource(IrqTest):
    """Bits 0 to 10, each provoked, seen on irq, masked and cleared."""

    seed = 401

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # commit check outcomes, before any traffic
        async def refused():
            await self.write("CFG_MODE", regs.mode_word(self.frame.replace(ma_len=0)))
            await self.write("COMMIT", 1)
            await self.wait_commit_done()
            await self.write("CFG_MODE", regs.mode_word(self.frame))

        async def accepted():
            await self.write("COMMIT", 1)
            await self.wait_commit_done()

        await self.check_source(0, refused)
        await self.check_source(9, accepted)
        await self.check_source(1, accepted)

        # forced unit events
        async def singularity():
            await self.pulse([("sing_restart", 1)])

        async def store_loss():
            await self.pulse([("store_loss", 1)])

        await self.check_source(4, singularity)
        await self.check_source(7, store_loss)

        # a SETTLE timeout of one unit on the real symbol stream
        self.send(channel.generate(self.channel_config()).beats)

        # The timing loop runs from SETTLE on, so its lock is held low here.
        async def settle_timeout():
            await self.hold("tim_lock", 0)
            await self.enable_sequencer({"SETTLE": 1})
            await self.wait_for(lambda: int(self.dut.seq_restart.value), 2000, "SETTLE timeout")
            await self.write("SEQ_CTRL", 0)
            await self.release("tim_lock")

        await self.check_source(6, settle_timeout)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # a forced walk to LOCKED, an alias fix and a lock loss
        await self.hold("eq_converged", 0)
        await self.enable_sequencer()

        async def to_locked():
            await self.hold("tim_lock", 1)
            await self.expect_state(1)
            await self.converge(2)
            await self.hold("sync_state", SYNC_CONFIRM)
            await self.hold("sync_state", SYNC_LOCK)
            await self.pulse([("freq_acq_done", 1)])
            await self.expect_state(4)
            await self.pulse([("alias_valid", 1)])
            await self.expect_state(5)

        async def alias_fix():
            await self.pulse([("alias_valid", 1), ("alias_false", 1)])
            await self.expect_state(4)

        async def lock_loss():
            await self.pulse([("alias_valid", 1)])
            await self.expect_state(5)
            await self.write("IRQ_STATUS", regs.IRQ_SEQ_LOCKED)
            await self.hold("sync_state", SYNC_HUNT)
            await self.expect_state(2)

        await self.check_source(5, to_locked)
        await self.check_source(10, alias_fix)
        await self.check_source(8, lock_loss)
        await self.write("SEQ_CTRL", 0)
        for name in ("tim_lock", "sync_state", "eq_converged"):
            await self.release(name)

        # loss of frame in lock, with the superframe being sent cut
        await self.wait_for(lambda: int(self.dut.sync_state.value) == SYNC_LOCK, LOCK_CYCLES, "frame lock")
        await self.wait_for(lambda: int(self.dut.m_axis_tvalid.value), OUTPUT_CYCLES, "output")
        await self.write("COUNTER_CLEAR", (1 << len(regs.COUNTER_CLEAR_BITS)) - 1)
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        await self.write("IRQ_ENABLE", (1 << 2) | (1 << 3))
        await self.expect("IRQ_STATUS", 0, (1 << 2) | (1 << 3))
        await self.write("SYNC_CTRL", regs.SYNC_CTRL_RESET & ~1)
        await self.cycles(20)
        await self.expect("IRQ_STATUS", (1 << 2) | (1 << 3), (1 << 2) | (1 << 3))
        await self.expect("LOF_COUNT", 1)
        await self.expect("DISCARD_COUNT", 1)
        assert await self.irq_level() == 1, "irq low with LOSS_OF_FRAME and SF_DISCARD set and enabled"
        for bit in (2, 3):
            await self.write("IRQ_ENABLE", 1 << bit)
            assert await self.irq_level() == 1, f"bit {bit}: irq low with the bit set and enabled alone"
        await self.write("IRQ_ENABLE", regs.IRQ_DEFINED & ~((1 << 2) | (1 << 3)))
        assert await self.irq_level() == 0, "irq high with both bits masked"
        await self.write("IRQ_ENABLE", 0)
        assert await self.irq_level() == 0, "irq high with every enable cleared"
        await self.expect("IRQ_STATUS", (1 << 2) | (1 << 3), (1 << 2) | (1 << 3))
        await self.write("IRQ_STATUS", 1 << 2)
        await self.expect("IRQ_STATUS", 1 << 3, (1 << 2) | (1 << 3))
        await self.write("IRQ_STATUS", 1 << 3)
        await self.expect("IRQ_STATUS", 0, (1 << 2) | (1 << 3))
        self.drop_objection()


# =============================================================================
# New counters
# =============================================================================
@pyuvm.test()
class NewCountersCountAndClear(IrqTest):
    """Each new counter counts its forced events, and only its clear bit clears it."""

    seed = 402

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        for _ in range(3):
            await self.pulse([("sf_sent", 1)])
        for _ in range(2):
            await self.pulse([("sing_restart", 1)])
        # both polarizations slip in one cycle, then X alone
        await self.pulse([("pilot_slip", 3)])
        await self.pulse([("pilot_slip", 1)])
        await self.enable_sequencer()
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        await self.write("SEQ_CTRL", 0)

        # four alias fixes in FINE, each a single count
        await self.write("SEQ_ALIAS", 8)
        await self.hold("eq_converged", 0)
        await self.enable_sequencer()
        await self.hold("tim_lock", 1)
        await self.expect_state(1)
        await self.converge(2)
        await self.hold("sync_state", SYNC_LOCK)
        await self.pulse([("freq_acq_done", 1)])
        await self.expect_state(4)
        for _ in range(4):
            await self.pulse([("alias_valid", 1), ("alias_false", 1)])
            await self.cycles(12)
        await self.write("SEQ_CTRL", 0)
        for name in ("tim_lock", "sync_state", "eq_converged"):
            await self.release(name)

        counts = {name: 0 for name in ALL_COUNTERS}
        counts.update({"SF_SENT_COUNT": 3, "SING_RESTART_COUNT": 2, "PILOT_SLIP_COUNT": 3,
                       "ACQ_RESTART_COUNT": 2, "ALIAS_FIX_COUNT": 4, "COMMIT_ACCEPT_COUNT": 1})
        for name, value in counts.items():
            await self.expect(name, value)
        for name in NEW_COUNTERS:
            await self.write("COUNTER_CLEAR", regs.COUNTER_CLEAR_BITS[name])
            counts[name] = 0
            for other, value in counts.items():
                await self.expect(other, value)
        self.drop_objection()


@pyuvm.test()
class NewCountersSaturate(IrqTest):
    """Each new counter stops at 0xFFFFFFFF, PILOT_SLIP_COUNT also on a double slip."""

    seed = 403

    async def load(self, register, value):
        await FallingEdge(self.dut.clk)
        getattr(self.dut.u_ctrl.u_regs.u_counters, register).value = value

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        top = regs.COUNTER_MAX

        await self.load("sent_count_reg", top - 1)
        await self.pulse([("sf_sent", 1)])
        await self.expect("SF_SENT_COUNT", top)
        await self.pulse([("sf_sent", 1)])
        await self.expect("SF_SENT_COUNT", top)

        await self.load("sing_count_reg", top - 1)
        for _ in range(2):
            await self.pulse([("sing_restart", 1)])
        await self.expect("SING_RESTART_COUNT", top)

        await self.load("slip_count_reg", top - 1)
        await self.pulse([("pilot_slip", 3)])
        await self.expect("PILOT_SLIP_COUNT", top)
        await self.pulse([("pilot_slip", 2)])
        await self.expect("PILOT_SLIP_COUNT", top)

        await self.load("restart_count_reg", top)
        await self.hold("eq_converged", 0)
        await self.enable_sequencer()
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        await self.expect("ACQ_RESTART_COUNT", top)

        await self.load("alias_count_reg", top - 1)
        await self.hold("tim_lock", 1)
        await self.expect_state(1)
        await self.converge(2)
        await self.hold("sync_state", SYNC_LOCK)
        await self.pulse([("freq_acq_done", 1)])
        await self.expect_state(4)
        for _ in range(2):
            await self.pulse([("alias_valid", 1), ("alias_false", 1)])
            await self.cycles(8)
        await self.expect("ALIAS_FIX_COUNT", top)

        # a clear at the top starts again from zero
        await self.write("COUNTER_CLEAR", sum(regs.COUNTER_CLEAR_BITS[name] for name in NEW_COUNTERS))
        for name in NEW_COUNTERS:
            await self.expect(name, 0)
        self.drop_objection()


# =============================================================================
# Snapshot and clear against events
# =============================================================================
@pyuvm.test()
class CounterSnapshotAndClear(IrqTest):
    """HOLD freezes the reads, CLEAR clears with the capture, and no event is lost."""

    seed = 404

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        for _ in range(5):
            await self.pulse([("sf_sent", 1)])
        await self.pulse([("pilot_slip", 3)])

        # an event in the cycle of the capture goes to the live count only
        await self.write_with_pulse("COUNTER_SNAPSHOT", regs.SNAPSHOT_HOLD, [("sf_sent", 1)])
        await self.expect("COUNTER_SNAPSHOT", regs.SNAPSHOT_HOLD)
        await self.expect("SF_SENT_COUNT", 5)
        await self.pulse([("sing_restart", 1)])
        await self.expect("SING_RESTART_COUNT", 0)
        await self.expect("PILOT_SLIP_COUNT", 2)
        await self.write("COUNTER_SNAPSHOT", 0)
        await self.expect("SF_SENT_COUNT", 6)
        await self.expect("SING_RESTART_COUNT", 1)

        # a clear while held clears the live count and keeps the snapshot
        await self.write("COUNTER_SNAPSHOT", regs.SNAPSHOT_HOLD)
        await self.write("COUNTER_CLEAR", regs.COUNTER_CLEAR_BITS["SF_SENT_COUNT"])
        await self.expect("SF_SENT_COUNT", 6)
        await self.write("COUNTER_SNAPSHOT", 0)
        await self.expect("SF_SENT_COUNT", 0)

        # capture and clear in one write, with an event in that cycle
        for _ in range(4):
            await self.pulse([("sf_sent", 1)])
        await self.write_with_pulse("COUNTER_SNAPSHOT", regs.SNAPSHOT_HOLD | regs.SNAPSHOT_CLEAR,
                                    [("sf_sent", 1), ("pilot_slip", 2)])
        await self.expect("SF_SENT_COUNT", 4)
        await self.expect("PILOT_SLIP_COUNT", 2)
        await self.expect("SING_RESTART_COUNT", 1)
        await self.write("COUNTER_SNAPSHOT", 0)
        await self.expect("SF_SENT_COUNT", 1)
        await self.expect("PILOT_SLIP_COUNT", 1)
        await self.expect("SING_RESTART_COUNT", 0)

        # a COUNTER_CLEAR in the cycle of an event keeps that event
        await self.write_with_pulse("COUNTER_CLEAR", regs.COUNTER_CLEAR_BITS["SING_RESTART_COUNT"],
                                    [("sing_restart", 1)])
        await self.expect("SING_RESTART_COUNT", 1)
        await self.write_with_pulse("COUNTER_CLEAR", regs.COUNTER_CLEAR_BITS["PILOT_SLIP_COUNT"],
                                    [("pilot_slip", 3)])
        await self.expect("PILOT_SLIP_COUNT", 2)

        # a W1C in the cycle the event sets the bit leaves it set
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        await self.write_with_pulse("IRQ_STATUS", regs.IRQ_SINGULARITY, [("sing_restart", 1)])
        await self.expect("IRQ_STATUS", regs.IRQ_SINGULARITY, regs.IRQ_DEFINED)
        self.drop_objection()
