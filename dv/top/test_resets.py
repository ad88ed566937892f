# =============================================================================
# test_resets.py : each reset alone in mid-traffic
# =============================================================================
import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from top.rx_env import RESET_CYCLES, TrafficTest, default_controls, whole_superframes
from top.top_settings import pn_var_at
from top.test_monitors import MonitorTest
from pkdmodel import channel, regs
from pkdmodel.beat import Settings


class ResetTest(TrafficTest):
    symbols = 34_000
    min_superframes = 3

    def channel_config(self):
        config = super().channel_config()
        config.frame_offset = 0
        return config

    async def watch_pready(self, errors):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.presetn.value) and int(dut.pready.value):
                errors.append(f"cycle {self.env.counter.count}: pready high while presetn is low")

    async def status_in_reset(self, errors):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.aresetn.value) and int(dut.m_axis_tvalid.value):
                errors.append(f"cycle {self.env.counter.count}: m_axis_tvalid high in aresetn")


# =============================================================================
# Datapath reset
# =============================================================================
@pyuvm.test()
class DatapathResetMidTraffic(ResetTest):
    """aresetn alone while beats stream in, with an APB read and a beat in the first cycle after."""

    seed = 201

    async def run_phase(self):
        self.raise_objection()
        await self.begin(default_controls())
        await self.write("N0_DEFAULT", 10436)
        await self.write("CFG_FRAME", 0x00400040)
        output = channel.generate(self.channel_config())
        beats = output.beats
        self.send(beats)

        # wait for lock and some output, then reset the datapath in mid-stream
        while len(self.env.output.received) < 200:
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        self.env.scoreboard.mark("aresetn")
        self.dut.aresetn.value = 0
        await self.cycles(2)
        status = await self.read("SYNC_STATUS")
        assert status == 0, f"SYNC_STATUS {status:#x} in aresetn"
        await self.cycles(RESET_CYCLES - 1)

        # queue a read one cycle early so its setup phase is the first cycle after release
        read_task = cocotb.start_soon(self.read("CFG_FRAME"))
        await RisingEdge(self.dut.clk)
        self.dut.aresetn.value = 1
        await ReadOnly()
        release = self.env.counter.count
        value = await read_task
        assert value == 0x00400040, f"CFG_FRAME {value:#x} after aresetn"
        assert await self.read("N0_DEFAULT") == 10436

        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)

        # samples are stamped with the edge before them, so the second cycle after the release is release + 1
        after = [cycle for cycle, _ in self.env.input.accepted if cycle >= release]
        assert after and after[0] == release + 1, f"first beat at {after[:1]}, release at {release}"
        state = await self.read("SYNC_STATUS")
        assert state & 0x3 == 2 and (state >> 16) & 0x7 == 0, f"SYNC_STATUS {state:#x} after relock"
        self.drop_objection()


# =============================================================================
# Register reset
# =============================================================================
@pyuvm.test()
class RegisterResetMidTraffic(ResetTest):
    """presetn alone while locked: registers return to reset, the datapath and its output go on."""

    seed = 202

    async def run_phase(self):
        self.raise_objection()
        errors = []
        cocotb.start_soon(self.watch_pready(errors))
        await self.begin(default_controls())
        await self.write("IRQ_ENABLE", 0xF)
        await self.write("CFG_MODE", 0x0F1F3373)
        await self.write("TAP_INDEX", 33)
        output = channel.generate(self.channel_config())
        self.send(output.beats)

        while len(self.env.output.received) < 200:
            await RisingEdge(self.dut.clk)
        before = await self.read("SYNC_STATUS")
        assert before & 0x3 == 2, f"not locked before presetn, SYNC_STATUS {before:#x}"

        await RisingEdge(self.dut.clk)
        self.env.scoreboard.mark("presetn")
        self.dut.presetn.value = 0
        await self.cycles(RESET_CYCLES - 1)
        read_task = cocotb.start_soon(self.read("CFG_MODE"))
        await RisingEdge(self.dut.clk)
        self.dut.presetn.value = 1
        value = await read_task
        assert value == regs.CFG_MODE_RESET, f"CFG_MODE {value:#x} after presetn"

        table = regs.register_map(self.lanes)
        for name in ("IRQ_ENABLE", "IRQ_STATUS", "TAP_INDEX", "CFG_FRAME", "COND_CTRL", "TIM_STEP",
                     "LOF_COUNT", "COMMIT_ACCEPT_COUNT", "COMMIT_ERROR"):
            got = await self.read(name)
            assert got == table[name].reset, f"{name} {got:#x} after presetn"
        # the epoch is datapath state and stays at the bank of the frame commit
        status = await self.read("COMMIT_STATUS")
        assert status & 0x7 == 0 and (status >> 4) & 1 == 1, f"COMMIT_STATUS {status:#x} after presetn"
        # the datapath keeps its active settings and its lock
        active = await self.read("ACTIVE_FRAME")
        assert active == regs.frame_word(self.frame), f"ACTIVE_FRAME {active:#x} after presetn"
        after = await self.read("SYNC_STATUS")
        assert after == before, f"SYNC_STATUS {after:#x} after presetn, {before:#x} before"

        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)
        assert not errors, errors[:4]
        self.drop_objection()


# =============================================================================
# Traffic right after a datapath reset
# =============================================================================
@pyuvm.test()
class MonitorsAfterDatapathReset(MonitorTest):
    """aresetn in mid-traffic before lock, with beats from the first cycle after its release.

    aresetn falls in the cycle after an accepted beat, while earlier beats are
    still in the datapath. K = 1, so the Kalman smoother writes a record for
    the first block of the generation. Every LLR and tuser field, every set of monitor readings and
    the pilot_slip and sf_sent pulses after the release must equal the model,
    which restarts with the reset.
    """

    seed = 203
    frame = Settings(format=2, p=32, m=32, k=1, pn_var=pn_var_at(1e-4))
    avg_log2 = 6
    symbols = 26_000
    max_cycles = 200_000
    min_superframes = 8
    reset_symbols = 600

    def channel_config(self):
        # aresetn returns the taps to the centre spike, so the channel keeps the polarizations apart
        config = super().channel_config()
        config.jones = np.eye(2)
        return config

    async def load_rotation(self):
        pass

    async def traffic(self):
        self.samples = []
        beats = self.traffic_output.beats
        reset_beats = int(self.reset_symbols / (15.0 * self.lanes / 16.0))
        # The source drops the beat it holds when aresetn falls, which would
        # move the sampling phase, so aresetn falls in the cycle after the
        # last beat before it and the next beats wait in the source.
        self.send(beats[:reset_beats])
        await self.env.input.wait_sent()
        self.env.scoreboard.mark("aresetn")
        self.dut.aresetn.value = 0
        self.send(beats[reset_beats:])
        await self.cycles(RESET_CYCLES)
        self.dut.aresetn.value = 1
        await ReadOnly()
        release = self.env.counter.count
        cocotb.start_soon(self.count_pulses())
        sampler = cocotb.start_soon(self.sample_readings())
        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)
        sampler.cancel()
        after = [cycle for cycle, _ in self.env.input.accepted if cycle >= release]
        assert after and after[0] == release + 1, f"first beat at {after[:1]}, release at {release}"
        self.final = None
        for _ in range(4):
            self.final = await self.read_set()
            if self.final is not None:
                break


# =============================================================================
# Output markers in the first cycle of aresetn
# =============================================================================
TUSER_LANE_VALID = 0xFFFF
FIRST_PART = 0.45
HOLD_SEARCH_CYCLES = 400


def held_ready(pattern, control):
    """The ready pattern, with m_axis_tready held low while control["hold"] is set."""
    while True:
        pause = next(pattern)
        yield True if control["hold"] else pause


@pyuvm.test()
class OutputMarkersInDatapathReset(ResetTest):
    """aresetn falls while a beat of an open superframe is held on m_axis.

    tuser and tlast must read as zero in every cycle with tvalid low, the
    first cycle of aresetn included, and the output after the relock must
    equal the model.
    """

    seed = 204

    def ready_pattern(self):
        self.ready_control = {"hold": False}
        return held_ready(super().ready_pattern(), self.ready_control)

    async def watch_markers(self, errors):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_axis_tvalid.value):
                continue
            tuser = int(dut.m_axis_tuser.value)
            tlast = int(dut.m_axis_tlast.value)
            if (tuser or tlast) and len(errors) < 8:
                errors.append(f"cycle {self.env.counter.count}: tvalid low with tuser {tuser:#x}, tlast {tlast}, "
                              f"aresetn {int(dut.aresetn.value)}")

    async def run_phase(self):
        self.raise_objection()
        errors = []
        await self.begin(default_controls())
        cocotb.start_soon(self.watch_markers(errors))
        beats = channel.generate(self.channel_config()).beats
        split = int(len(beats) * FIRST_PART)

        # The source drops the beat it holds when aresetn falls, which would
        # move the sampling phase, so the input is idle at the reset and the
        # output drains the rows still in the datapath.
        self.send(beats[:split])
        await self.env.input.wait_sent()
        assert whole_superframes(self.env.output.received), "no whole superframe sent before the reset"

        # stall the output until a beat inside a superframe is held
        self.ready_control["hold"] = True
        dut = self.dut
        held = None
        for _ in range(HOLD_SEARCH_CYCLES):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if (int(dut.m_axis_tvalid.value) and not int(dut.m_axis_tready.value)
                    and not int(dut.m_axis_tlast.value) and int(dut.m_axis_tuser.value) & TUSER_LANE_VALID):
                held = int(dut.m_axis_tuser.value)
                break
        assert held is not None, f"no beat of an open superframe on m_axis in {HOLD_SEARCH_CYCLES} cycles"

        # aresetn in the next cycle, in which that beat is still held
        await RisingEdge(dut.clk)
        self.env.scoreboard.mark("aresetn")
        dut.aresetn.value = 0
        await ReadOnly()
        first = (int(dut.m_axis_tvalid.value), int(dut.m_axis_tuser.value), int(dut.m_axis_tlast.value))
        await RisingEdge(dut.clk)
        self.ready_control["hold"] = False
        self.send(beats[split:])
        await self.cycles(RESET_CYCLES - 1)
        dut.aresetn.value = 1

        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)
        if first != (0, 0, 0):
            errors.insert(0, f"first cycle of aresetn with tuser {held:#x} held: tvalid {first[0]}, "
                             f"tuser {first[1]:#x}, tlast {first[2]}")
        state = await self.read("SYNC_STATUS")
        if state & 0x3 != 2:
            errors.append(f"SYNC_STATUS {state:#x} after relock")
        self.marker_errors = errors
        self.drop_objection()

    def check_phase(self):
        # the output is compared with the model first, so its result is logged either way
        super().check_phase()
        assert not self.marker_errors, self.marker_errors


# =============================================================================
# One-cycle datapath reset at lock
# =============================================================================
SHORT_RESETS = 2
OUTPUT_BEFORE_SECOND = 150


@pyuvm.test()
class OneCycleDatapathResetAtLock(ResetTest):
    """aresetn low for exactly one cycle at frame lock, with an input beat in every cycle.

    The first pulse comes as soon as SYNC_STATUS reads lock and the second
    after the relock has sent output. The block must relock after each, no
    checker may fire, and the output must equal the model.
    """

    seed = 205
    symbols = 40_000
    ready_fraction = 1.0
    min_superframes = 4

    async def run_phase(self):
        self.raise_objection()
        errors = []
        cocotb.start_soon(self.status_in_reset(errors))
        await self.begin(default_controls())
        output = channel.generate(self.channel_config())
        self.send(output.beats)
        dut = self.dut
        for pulse in range(SHORT_RESETS):
            while (await self.read("SYNC_STATUS")) & 0x3 != 2:
                pass
            if pulse:
                seen = len(self.env.output.received)
                while len(self.env.output.received) < seen + OUTPUT_BEFORE_SECOND:
                    await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            self.env.scoreboard.mark("aresetn")
            dut.aresetn.value = 0
            await RisingEdge(dut.clk)
            dut.aresetn.value = 1
            self.logger.info(f"one-cycle aresetn {pulse + 1} at cycle {self.env.counter.count - 1}")

        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)
        state = await self.read("SYNC_STATUS")
        assert state & 0x3 == 2, f"SYNC_STATUS {state:#x} at the end, no relock"
        received = self.env.output.received
        start = max((number for number, item in enumerate(received) if item is None), default=-1) + 1
        complete = whole_superframes(received[start:])
        assert len(complete) >= 2, f"{len(complete)} whole superframes after the last reset"
        assert not errors, errors[:4]
        self.drop_objection()
