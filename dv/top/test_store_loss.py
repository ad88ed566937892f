# =============================================================================
# test_store_loss.py : lookahead store losses forced into locked traffic
# =============================================================================
import pyuvm
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from top.rx_env import TrafficTest, default_controls
from pkdmodel import channel, regs

# Rows at the output before the generation counts as released
RELEASED_BEATS = 16
SEARCH_CYCLES = 2000
SETTLE_CYCLES = 8


class StoreLossTest(TrafficTest):
    """Locked traffic into which each loss path is forced for one cycle.

    This bench is built with public store signals and without the checker's
    no-loss assertions, because no legal stimulus reaches these paths.
    """

    compare_output = False
    ready_fraction = 1.0
    backpressure = False
    seed = 301

    @property
    def store(self):
        return self.dut.u_sym_store

    def traffic_beats(self):
        return channel.generate(self.channel_config()).beats

    async def wait_released(self):
        """Wait until rows of the current generation reach the output.

        Returns the cycles with a row dropped by release rule 3 until then,
        which are the legal drops ahead of the generation's first record.
        """
        drops = 0
        while len(self.env.output.received) < RELEASED_BEATS:
            assert self.env.counter.count < self.max_cycles, "no output before the cycle limit"
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            drops += int(self.store.drop_order.value)
        await RisingEdge(self.dut.clk)
        return drops

    # -------------------------------------------------------------------------
    # One-cycle faults
    # -------------------------------------------------------------------------
    def head_waits(self):
        store = self.store
        return int(store.row_count.value) != 0 and not int(store.leave.value)

    def row_completes(self):
        return bool(int(self.store.pack_valid.value))

    async def force_one_cycle(self, forces, ready):
        """Hold each forced value over the first cycle in which ready() holds.

        Values are forced and released at the falling edge, because a write
        made at the rising edge already reaches the registers of that edge.
        """
        for _ in range(SEARCH_CYCLES):
            await FallingEdge(self.dut.clk)
            if ready():
                for handle, value in forces:
                    handle.value = Force(value)
                await FallingEdge(self.dut.clk)
                for handle, _ in forces:
                    handle.value = Release()
                await self.cycles(SETTLE_CYCLES)
                return
        raise AssertionError(f"no cycle for the fault in {SEARCH_CYCLES} cycles")

    async def newer_record(self):
        # release rule 3: a record newer than the head row
        await self.force_one_cycle([(self.store.cand0_newer, 1)], self.head_waits)

    async def store_full(self):
        await self.force_one_cycle(
            [(self.store.store_full, 1)],
            lambda: self.row_completes() and self.head_waits() and not int(self.store.drop_order.value))

    async def unread_limit(self, store_beats):
        await self.force_one_cycle([(self.store.row_unread, store_beats)], self.row_completes)

    async def drop_and_refuse(self, store_beats):
        await self.force_one_cycle(
            [(self.store.cand0_newer, 1), (self.store.row_unread, store_beats)],
            lambda: self.row_completes() and self.head_waits())

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    async def expect_loss(self, count, enabled):
        await self.expect("STORE_LOSS_COUNT", count)
        await self.expect("IRQ_STATUS", regs.IRQ_STORE_LOSS, regs.IRQ_STORE_LOSS)
        level = await self.irq_level()
        assert level == int(enabled), f"irq {level} with STORE_LOSS set, enable {int(enabled)}"

    async def clear_loss(self):
        await self.write("IRQ_STATUS", regs.IRQ_STORE_LOSS)
        await self.expect("IRQ_STATUS", 0, regs.IRQ_STORE_LOSS)
        await self.write("COUNTER_CLEAR", regs.COUNTER_CLEAR_BITS["STORE_LOSS_COUNT"])
        await self.expect("STORE_LOSS_COUNT", 0)
        assert await self.irq_level() == 0, "irq high after STORE_LOSS was cleared"


@pyuvm.test()
class StoreLossPaths(StoreLossTest):
    """Every loss path sets STORE_LOSS and counts its rows, and both clear."""

    async def run_phase(self):
        self.raise_objection()
        await self.begin(default_controls())
        store_beats = (await self.read("BUILD") >> 16) & 0xFF
        self.send(self.traffic_beats())
        startup_drops = await self.wait_released()
        self.logger.info(f"{startup_drops} rows dropped ahead of the first record")
        assert startup_drops > 0, "no row dropped ahead of the first record, so nothing shows they are not counted"

        # drops at the start of the generation are not losses
        await self.expect("STORE_LOSS_COUNT", 0)
        await self.expect("IRQ_STATUS", 0, regs.IRQ_STORE_LOSS)
        await self.write("IRQ_ENABLE", regs.IRQ_STORE_LOSS)
        assert await self.irq_level() == 0, "irq high before any loss"

        await self.newer_record()
        await self.expect_loss(1, enabled=True)
        await self.clear_loss()

        # the status bit is set whatever the enable
        await self.write("IRQ_ENABLE", 0)
        await self.store_full()
        await self.expect_loss(1, enabled=False)
        await self.write("IRQ_ENABLE", regs.IRQ_STORE_LOSS)
        assert await self.irq_level() == 1, "irq low once STORE_LOSS was enabled"
        await self.clear_loss()

        await self.unread_limit(store_beats)
        await self.expect_loss(1, enabled=True)

        # a second loss adds to the count while the bit is still set
        await self.newer_record()
        await self.expect_loss(2, enabled=True)
        await self.clear_loss()

        # a dropped head row and a refused row in the same cycle count two
        await self.drop_and_refuse(store_beats)
        await self.expect_loss(2, enabled=True)
        await self.clear_loss()
        self.drop_objection()


@pyuvm.test()
class StoreLossSaturation(StoreLossTest):
    """STORE_LOSS_COUNT stops at 0xFFFFFFFF, also when two rows arrive at once."""

    seed = 302

    async def run_phase(self):
        self.raise_objection()
        await self.begin(default_controls())
        store_beats = (await self.read("BUILD") >> 16) & 0xFF
        self.send(self.traffic_beats())
        await self.wait_released()

        # the count is loaded just below the top, then two rows arrive in one cycle
        await FallingEdge(self.dut.clk)
        self.dut.u_ctrl.u_regs.u_counters.loss_count_reg.value = regs.COUNTER_MAX - 1
        await self.expect("STORE_LOSS_COUNT", regs.COUNTER_MAX - 1)
        await self.drop_and_refuse(store_beats)
        await self.expect_loss(regs.COUNTER_MAX, enabled=False)
        await self.newer_record()
        await self.expect_loss(regs.COUNTER_MAX, enabled=False)
        await self.clear_loss()
        self.drop_objection()
