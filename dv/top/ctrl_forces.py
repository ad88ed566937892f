# =============================================================================
# ctrl_forces.py : forced control inputs for the interrupt and sequencer tests
# =============================================================================
import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from top.rx_env import TrafficTest
from pkdmodel import regs

# Input ports of pkd_ctrl that ctrl_force.vlt makes forceable
FORCED_NETS = ("tim_lock", "agc_settled", "eq_converged", "sing_restart", "freq_acq_done", "alias_valid", "alias_false",
               "alias_down", "sf_sent", "pilot_slip", "sync_state", "sync_xy_offset", "store_loss", "eq_valid",
               "eq_lane_valid")

SYNC_HUNT = 0
SYNC_CONFIRM = 1
SYNC_LOCK = 2
STATE_NAMES = {0: "SETTLE", 1: "CMA", 2: "RDE", 3: "FRAME", 4: "FINE", 5: "LOCKED", 7: "MANUAL"}


class ForcedControlTest(TrafficTest):
    """Traffic with the control inputs of pkd_ctrl forced from the testbench.

    Needs the build of ctl_force.f. Values are forced and released at the
    falling edge, so a one-cycle pulse is seen by exactly one rising edge.
    """

    compare_output = False
    ready_fraction = 1.0
    backpressure = False
    min_superframes = 0

    async def begin(self, controls=None):
        # Forces of an earlier test in the same simulation are dropped first.
        # AGC_SETTLED is held high, so SETTLE ends on tim_lock alone unless a
        # test forces it low.
        for name in FORCED_NETS:
            self.net(name).value = Release()
        record = await super().begin(controls)
        await self.hold("agc_settled", 1)
        return record

    def net(self, name):
        assert name in FORCED_NETS, f"{name} is not forceable in this build"
        return getattr(self.dut.u_ctrl, name)

    async def hold(self, name, value):
        await FallingEdge(self.dut.clk)
        self.net(name).value = Force(value)

    async def release(self, name):
        await FallingEdge(self.dut.clk)
        self.net(name).value = Release()

    async def pulse(self, forces):
        """Force each (name, value) for one cycle and return that cycle's count."""
        await FallingEdge(self.dut.clk)
        for name, value in forces:
            self.net(name).value = Force(value)
        cycle = self.env.counter.count
        await FallingEdge(self.dut.clk)
        for name, _ in forces:
            self.net(name).value = Release()
        return cycle

    async def converge(self, state):
        """End CMA on a forced eq_converged, then hold it low for later passes through CMA."""
        await self.hold("eq_converged", 1)
        await self.expect_state(state)
        await self.hold("eq_converged", 0)

    async def seq_state(self):
        await ReadOnly()
        state = int(self.dut.seq_state.value)
        await RisingEdge(self.dut.clk)
        return state

    async def expect_state(self, state, within=4):
        """Wait up to within cycles for seq_state, then check SEQ_STATUS too."""
        seen = None
        for _ in range(within):
            seen = await self.seq_state()
            if seen == state:
                break
        assert seen == state, f"seq_state {STATE_NAMES.get(seen, seen)}, expected {STATE_NAMES[state]}"
        await self.expect("SEQ_STATUS", state, 0x7)

    async def enable_sequencer(self, timeouts=None, alias_limit=None):
        """Program the timeouts (0 disables) and set SEQ_CTRL.ENABLE."""
        for name in ("SETTLE", "CMA", "RDE", "FINE"):
            value = 0 if timeouts is None else timeouts.get(name, 0)
            await self.write(f"SEQ_TIMEOUT_{name}", value)
        if alias_limit is not None:
            await self.write("SEQ_ALIAS", alias_limit)
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE)

    async def await_access(self, register):
        """First access cycle of the next write to the register."""
        offset = self.env.registers.offset(register)
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            dut = self.dut
            if (int(dut.psel.value) and int(dut.penable.value) and not int(dut.pready.value)
                    and int(dut.pwrite.value) and int(dut.paddr.value) == offset):
                return self.env.counter.count

    async def write_with_pulse(self, register, value, forces):
        """Write a register with the forced pulse in the write's first access cycle."""
        done = {}

        async def watch():
            await self.await_access(register)
            await FallingEdge(self.dut.clk)
            for name, level in forces:
                self.net(name).value = Force(level)
            done["cycle"] = self.env.counter.count
            await FallingEdge(self.dut.clk)
            for name, _ in forces:
                self.net(name).value = Release()

        task = cocotb.start_soon(watch())
        await self.write(register, value)
        await task
        assert "cycle" in done, f"no access cycle seen for {register}"
