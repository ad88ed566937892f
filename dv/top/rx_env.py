# =============================================================================
# rx_env.py : pyuvm environment for the pkd_rx top level
# =============================================================================
import sys
from dataclasses import dataclass, replace
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.simtime import convert, get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_test

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pkdmodel import beat, channel, regs  # noqa: E402
from pkdmodel.chain import Chain, Controls  # noqa: E402
from pkdmodel.cond import CondControls  # noqa: E402
from pkdmodel.sync import SyncControls  # noqa: E402
from top.func_coverage import COVERAGE  # noqa: E402
from top.stream_check import Comparison, compare_streams  # noqa: E402

CLOCK_NS = 3.0
RESET_CYCLES = 8
DRAIN_CYCLES = 64
MAX_REPORTED = 12


# =============================================================================
# Ready patterns
# =============================================================================
def always_ready():
    while True:
        yield False


def random_ready(seed, ready_fraction):
    rng = np.random.default_rng(seed)
    while True:
        yield bool(rng.random() >= ready_fraction)


def burst_ready(period, low_cycles, offset=0):
    cycle = offset
    while True:
        yield cycle % period < low_cycles
        cycle += 1


# =============================================================================
# Cycle loop
# =============================================================================
class CycleCounter(uvm_component):
    """Counts rising edges and samples both streams once per cycle."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.limit = ConfigDB().get(self, "", "MAX_CYCLES")
        self.period = convert(CLOCK_NS, "ns", to="step")
        self.first_edge = None
        self.skip_cycles = 0

    @property
    def count(self):
        """Rising edges up to now, the current one included.

        It follows from the simulation time, so every task sees the same count
        in the time step of an edge, whatever order the tasks resume in.
        """
        if self.first_edge is None:
            return 0
        return 1 + (get_sim_time("step") - self.first_edge) // self.period

    async def run_unsampled(self, cycles):
        """Let the simulator run without sampling the streams, which costs no Python per cycle.

        Nothing the block accepts or sends in those cycles reaches the monitors
        or the model, so a test that uses it checks status registers only.
        """
        self.skip_cycles = cycles
        await Timer(cycles * self.period, "step")
        await RisingEdge(self.dut.clk)

    async def run_phase(self):
        stream_in = ConfigDB().get(self, "", "INPUT")
        stream_out = ConfigDB().get(self, "", "OUTPUT")
        edge = RisingEdge(self.dut.clk)
        read_only = ReadOnly()
        count = 0
        while True:
            await edge
            if self.first_edge is None:
                self.first_edge = get_sim_time("step")
            count += 1
            if self.skip_cycles:
                count += self.skip_cycles
                await Timer(self.skip_cycles * self.period, "step")
                self.skip_cycles = 0
            if count > self.limit:
                raise TimeoutError(f"watchdog: test ran past {self.limit} cycles")
            await read_only
            reset = self.dut.aresetn.value
            stream_in.sample(count, reset)
            stream_out.sample(count, reset)


# =============================================================================
# Registers
# =============================================================================
class RegisterAgent(uvm_component):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.lanes = ConfigDB().get(self, "", "LANES")
        self.map = regs.register_map(self.lanes)

    def start(self):
        self.apb = ApbMaster(ApbBus.from_entity(self.dut), self.dut.clk, timeout_max=64)
        self.apb.return_int = True

    def offset(self, name):
        return self.map[name].offset if isinstance(name, str) else name

    async def read(self, name, error=False):
        return await self.apb.read(self.offset(name), error_expected=error)

    async def write(self, name, value, strb=-1, error=False):
        await self.apb.write(self.offset(name), value, strb=strb, error_expected=error)


# =============================================================================
# Input stream
# =============================================================================
class InputAgent(uvm_component):
    """Sends input beats back to back and records every accepted one."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.lanes = ConfigDB().get(self, "", "LANES")
        self.accepted = []
        self.errors = []
        self.previous_reset = 0
        self.seen_reset = False

    def start(self):
        dut = self.dut
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk, dut.aresetn,
                                      reset_active_level=False)
        # Every beat would otherwise be logged at INFO level.
        self.source.log.setLevel("WARNING")

    def send(self, beats):
        for in_beat in beats:
            self.source.send_nowait(AxiStreamFrame(in_beat.to_bytes()))

    async def wait_sent(self):
        await self.source.wait()

    # -------------------------------------------------------------------------
    # Monitor
    # -------------------------------------------------------------------------
    def sample(self, cycle, reset_value):
        dut = self.dut
        ready_value = dut.s_axis_tready.value
        if not (reset_value.is_resolvable and ready_value.is_resolvable):
            # A four-state simulator shows unknown values until the first
            # reset cycle, which is the only time they are allowed.
            if self.seen_reset and len(self.errors) < MAX_REPORTED:
                self.errors.append(f"cycle {cycle}: s_axis_tready or aresetn unknown")
            return
        reset = int(reset_value)
        self.seen_reset = self.seen_reset or not reset
        ready = int(ready_value)
        # tready is low in reset and in the first cycle after its release
        expected_ready = 1 if (reset and self.previous_reset) else 0
        if ready != expected_ready and len(self.errors) < MAX_REPORTED:
            self.errors.append(f"cycle {cycle}: s_axis_tready {ready}, expected {expected_ready}")
        self.previous_reset = reset
        if reset and ready and int(dut.s_axis_tvalid.value):
            word = int(dut.s_axis_tdata.value)
            self.accepted.append((cycle, beat.InputBeat.unpack(word, self.lanes)))


# =============================================================================
# Output stream
# =============================================================================
@dataclass
class OutputBeat:
    cycle: int
    llr_beat: object


class OutputAgent(uvm_component):
    """Drives m_axis_tready from a ready pattern and checks the output stream."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.lanes = ConfigDB().get(self, "", "LANES")
        self.received = []
        self.errors = []
        self.stalled_cycles = 0
        self.held = None
        self.previous_reset = 0

    def start(self, pattern=None):
        dut = self.dut
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.aresetn,
                                  reset_active_level=False)
        self.sink.log.setLevel("WARNING")
        self.sink.set_pause_generator(pattern or always_ready())
        COVERAGE.start(self.lanes, ConfigDB().get(self, "", "TEST").initial_settings)
        cocotb.start_soon(self._drain())

    def set_pattern(self, pattern):
        self.sink.set_pause_generator(pattern)

    async def _drain(self):
        while True:
            await self.sink.recv()

    def error(self, text):
        if len(self.errors) < MAX_REPORTED:
            self.errors.append(text)

    # -------------------------------------------------------------------------
    # Monitor
    # -------------------------------------------------------------------------
    def sample(self, cycle, reset_value):
        dut = self.dut
        reset = int(reset_value)
        valid = int(dut.m_axis_tvalid.value)
        if not reset:
            if valid:
                self.error(f"cycle {cycle}: m_axis_tvalid high in reset")
            # a datapath reset starts a new output segment
            if self.previous_reset:
                self.received.append(None)
                COVERAGE.sample_reset()
            self.previous_reset = reset
            self.held = None
            return
        self.previous_reset = reset
        if valid:
            ready = int(dut.m_axis_tready.value)
            current = (int(dut.m_axis_tdata.value), int(dut.m_axis_tuser.value), int(dut.m_axis_tlast.value))
            if self.held is not None and current != self.held:
                self.error(f"cycle {cycle}: m_axis changed while stalled")
            if ready:
                out_beat = beat.LlrBeat.unpack(*current, lanes=self.lanes)
                self.received.append(OutputBeat(cycle, out_beat))
                COVERAGE.sample_beat(out_beat.tuser, out_beat.tlast)
                self.held = None
            else:
                self.held = current
                self.stalled_cycles += 1
                COVERAGE.sample_stall()
        elif self.held is not None:
            self.error(f"cycle {cycle}: m_axis_tvalid fell while stalled")
            self.held = None


def whole_superframes(received):
    """Superframes received whole and not discarded, each as its output beats.

    A None in received marks a datapath reset, which ends any open superframe.
    """
    found = []
    current = []
    for item in received:
        if item is None:
            current = []
            continue
        current.append(item)
        if item.llr_beat.tlast:
            if not any(entry.llr_beat.tuser.discard for entry in current):
                found.append(current)
            current = []
    return found


# =============================================================================
# Scoreboard
# =============================================================================
@dataclass
class Marker:
    """A change applied between two accepted input beats."""

    kind: str
    beats_before: int
    value: object = None


class Scoreboard(uvm_component):
    """Runs the chain over the accepted beats and checks the output stream."""

    def build_phase(self):
        self.input = ConfigDB().get(self, "", "INPUT")
        self.output = ConfigDB().get(self, "", "OUTPUT")
        self.test = ConfigDB().get(self, "", "TEST")
        self.markers = []
        self.chain = None
        self.result = None

    def mark(self, kind, value=None):
        self.markers.append(Marker(kind, len(self.input.accepted), value))

    def run_model(self):
        test = self.test
        chain = Chain(test.lanes, test.initial_settings, replace(test.initial_controls),
                      lof_delay_beats=test.lof_delay_beats, keep_trace=True)
        markers = sorted(self.markers, key=lambda item: item.beats_before)
        index = 0
        for position, (cycle, in_beat) in enumerate(self.input.accepted):
            while index < len(markers) and markers[index].beats_before <= position:
                self.apply(chain, markers[index])
                index += 1
            chain.step(in_beat, cycle)
        while index < len(markers):
            self.apply(chain, markers[index])
            index += 1
        self.chain = chain
        return chain

    def apply(self, chain, marker):
        if marker.kind == "aresetn":
            chain.reset()
        elif marker.kind == "presetn":
            chain.reset_registers()
        elif marker.kind == "controls":
            chain.set_controls(marker.value)
        elif marker.kind == "commit":
            marker.value["errors"] = chain.commit(marker.value["settings"])
        elif marker.kind == "tap":
            chain.write_tap(*marker.value)
        elif marker.kind == "model":
            marker.value(chain)
        else:
            raise ValueError(f"unknown marker {marker.kind}")

    def check_phase(self):
        COVERAGE.save()
        errors = list(self.input.errors) + list(self.output.errors)
        if self.test.compare_output:
            chain = self.run_model()
            segments = chain.segments()
            got_segments = [[]]
            for item in self.output.received:
                if item is None:
                    got_segments.append([])
                else:
                    got_segments[-1].append(item.llr_beat)
            # a reset before any output leaves an empty segment on both sides
            total = Comparison()
            if len(got_segments) > len(segments):
                errors.append(f"{len(got_segments)} output segments between resets, model {len(segments)}")
            for number, got in enumerate(got_segments):
                if number >= len(segments):
                    break
                part = compare_streams(got, segments[number], self.test.backpressure)
                total.superframes += part.superframes
                total.beats += part.beats
                total.discards += part.discards
                total.skipped += part.skipped
                total.lost_to_lock += part.lost_to_lock
                total.llr_mismatches += part.llr_mismatches
                total.errors += [f"segment {number}: {text}" for text in part.errors]
            self.result = total
            errors += total.errors
            counted = sum(len(segment) for segment in segments)
            self.logger.info(f"model: {len(self.input.accepted)} input beats, {counted} superframes; "
                             f"compared {total.superframes} superframes and {total.beats} beats, "
                             f"{total.discards} cut, {total.skipped} skipped, "
                             f"{total.lost_to_lock} lost at a loss of lock, "
                             f"{total.llr_mismatches} LLRs differ")
            if self.result.superframes < self.test.min_superframes:
                errors.append(f"only {self.result.superframes} superframes compared, "
                              f"{self.test.min_superframes} needed")
        for text in errors[:MAX_REPORTED]:
            self.logger.error(text)
        assert not errors, f"{len(errors)} errors"


# =============================================================================
# Environment and base test
# =============================================================================
class RxEnv(uvm_env):
    def build_phase(self):
        self.counter = CycleCounter("counter", self)
        ConfigDB().set(None, "*", "COUNTER", self.counter)
        self.registers = RegisterAgent("registers", self)
        self.input = InputAgent("input", self)
        self.output = OutputAgent("output", self)
        ConfigDB().set(None, "*", "INPUT", self.input)
        ConfigDB().set(None, "*", "OUTPUT", self.output)
        self.scoreboard = Scoreboard("scoreboard", self)


class RxBaseTest(uvm_test):
    """Clock, resets, register helpers and the channel feed of every top-level test."""

    seed = 1
    max_cycles = 200_000
    compare_output = True
    min_superframes = 1
    backpressure = False
    lof_delay_beats = 3

    def build_phase(self):
        self.dut = cocotb.top
        self.lanes = len(self.dut.s_axis_tdata) // 64
        self.rng = np.random.default_rng(self.seed)
        self.initial_settings = beat.Settings().with_recip()
        self.committed_settings = self.initial_settings
        self.initial_controls = Controls()
        self.live_controls = replace(self.initial_controls)
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "LANES", self.lanes)
        ConfigDB().set(None, "*", "MAX_CYCLES", self.max_cycles)
        ConfigDB().set(None, "*", "TEST", self)
        self.env = RxEnv("env", self)

    # -------------------------------------------------------------------------
    # Clock and resets
    # -------------------------------------------------------------------------
    async def start(self, pattern=None):
        dut = self.dut
        dut.aresetn.value = 0
        dut.presetn.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.m_axis_tready.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start()
        # The agents start two cycles into reset. A four-state netlist shows
        # its ports as unknown until the first reset edge, and the stream
        # agents refuse an unknown ready or valid.
        await self.cycles(2)
        self.env.registers.start()
        self.env.input.start()
        self.env.output.start(pattern)
        await self.cycles(RESET_CYCLES - 2)
        dut.aresetn.value = 1
        dut.presetn.value = 1
        await self.cycles(2)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def hold_resets(self, datapath=True, registers=False, cycles=RESET_CYCLES):
        """Hold aresetn, presetn or both low for a number of cycles; the model and the coverage reset with them."""
        if registers:
            self.env.scoreboard.mark("presetn")
            COVERAGE.sample_register_reset(self.initial_settings)
        if datapath:
            self.env.scoreboard.mark("aresetn")
        held = [net for net, chosen in ((self.dut.aresetn, datapath), (self.dut.presetn, registers)) if chosen]
        for net in held:
            net.value = 0
        await self.cycles(cycles)
        for net in held:
            net.value = 1

    async def reset_datapath(self, cycles=RESET_CYCLES):
        await self.hold_resets(cycles=cycles)

    async def reset_registers(self, cycles=RESET_CYCLES):
        await self.hold_resets(datapath=False, registers=True, cycles=cycles)

    # -------------------------------------------------------------------------
    # Stream helpers
    # -------------------------------------------------------------------------
    def send(self, beats):
        self.env.input.send(beats)

    async def drain_input(self):
        """Wait until every queued beat is accepted and the front units are empty."""
        await self.env.input.wait_sent()
        await self.cycles(DRAIN_CYCLES)

    async def run_until_sent(self, extra_cycles=0):
        await self.env.input.wait_sent()
        await self.cycles(extra_cycles)

    # -------------------------------------------------------------------------
    # Register helpers
    # -------------------------------------------------------------------------
    async def read(self, name, error=False):
        return await self.env.registers.read(name, error)

    async def write(self, name, value, strb=-1, error=False):
        await self.env.registers.write(name, value, strb, error)

    async def expect(self, name, value, mask=0xFFFFFFFF):
        got = await self.read(name)
        assert got & mask == value & mask, f"{name}: read {got:#010x}, expected {value & mask:#010x}"
        return got

    async def program(self, settings):
        """Write a set to the programmed registers, CFG_FRAME, CFG_MODE and CFG_PN_VAR."""
        await self.write("CFG_FRAME", regs.frame_word(settings))
        await self.write("CFG_MODE", regs.mode_word(settings))
        await self.write("CFG_PN_VAR", settings.pn_var)

    async def apply_controls(self, controls):
        """Write every live control while the input is idle and tell the model."""
        await self.drain_input()
        await self.write("COND_CTRL", regs.cond_word(controls.cond))
        await self.write("TIM_STEP", controls.tim_step)
        sync_word = controls.sync.enable | (controls.sync.confirm << 8) | (controls.sync.miss_limit << 16)
        await self.write("SYNC_CTRL", sync_word)
        await self.write("SYNC_THRESHOLD", controls.sync.threshold)
        await self.write("FREQ_STEP", controls.freq_step & 0xFFFF)
        await self.write("N0_DEFAULT", controls.n0_default)
        self.live_controls = replace(controls)
        self.env.scoreboard.mark("controls", replace(controls))
        await self.cycles(4)

    async def commit(self, settings, wait_cycles=DRAIN_CYCLES):
        """Write a set and commit it while the input is idle; the model checks it too."""
        await self.drain_input()
        await self.program(settings)
        record = {"settings": settings}
        self.env.scoreboard.mark("commit", record)
        await self.write("COMMIT", 1)
        self.note_commit(settings, at_once=self.idle_since_reset())
        await self.cycles(wait_cycles)
        return record

    def idle_since_reset(self):
        """No input beat taken since the last aresetn, so frame sync is out of lock."""
        resets = [marker.beats_before for marker in self.env.scoreboard.markers if marker.kind == "aresetn"]
        return len(self.env.input.accepted) == max(resets, default=0)

    def note_commit(self, settings, at_once=False):
        """Track the last accepted set, and tell the coverage of an accepted commit."""
        if not regs.commit_errors(settings, self.committed_settings, self.lanes):
            COVERAGE.sample_commit(self.committed_settings, settings, at_once)
            self.committed_settings = settings

    async def write_tap(self, output, source, tap, real, imag):
        await self.drain_input()
        await self.write("TAP_INDEX", (output << 5) | (source << 4) | tap)
        await self.write("TAP_DATA", (real & 0xFFFF) | ((imag & 0xFFFF) << 16))
        self.env.scoreboard.mark("tap", (output, source, tap, real, imag))
        await self.cycles(4)

    # -------------------------------------------------------------------------
    # APB and irq pins
    # -------------------------------------------------------------------------
    def write_access(self, name, waiting=False):
        """The current cycle, sampled in ReadOnly, is an access cycle of a write to a register.

        The setup cycle has penable low, so an access cycle has both psel and
        penable high. With waiting, pready must also be low, as in the wait
        state that every transfer starts its access phase with.
        """
        dut = self.dut
        return bool(int(dut.psel.value) and int(dut.penable.value)
                    and not (waiting and int(dut.pready.value))
                    and int(dut.pwrite.value) and int(dut.paddr.value) == self.env.registers.offset(name))

    async def first_access_cycle(self, name, waiting=False):
        """Wait for the first access cycle of the next write to a register and return its cycle count."""
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if self.write_access(name, waiting):
                return self.env.counter.count

    async def timed_write(self, name, value):
        """Write a register and return the cycle count of the write's first access cycle."""
        watcher = cocotb.start_soon(self.first_access_cycle(name))
        await self.write(name, value)
        return await watcher

    async def irq_level(self):
        """irq two cycles on, sampled in ReadOnly, then one more cycle."""
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        level = int(self.dut.irq.value)
        await RisingEdge(self.dut.clk)
        return level


def default_controls(**changes):
    controls = Controls(cond=CondControls(), sync=SyncControls())
    return replace(controls, **changes)


# =============================================================================
# Traffic
# =============================================================================
class TrafficTest(RxBaseTest):
    """Commits a frame before any input, then streams a channel into the block.

    The channel uses a timing offset of 15/16 symbol, which puts the earlier
    half of every T/2 pair on a symbol centre, and the equalizer keeps its
    centre spike, so the block locks without adaptation.
    """

    frame = beat.Settings(p=16, m=64, k=2)
    symbols = 14_000
    snr_db = 24.0
    ready_fraction = 0.98
    backpressure = True
    min_superframes = 2
    drain_cycles = 1500

    def channel_config(self):
        return channel.ChannelConfig(
            fmt=self.frame.format, p=self.frame.p, m=self.frame.m, symbols=self.symbols,
            frame_offset=int(self.rng.integers(0, self.frame.length)), seed=self.seed,
            snr_db=self.snr_db, timing_offset=15.0 / 16.0, lanes=self.lanes,
        )

    def ready_pattern(self):
        if self.ready_fraction >= 1.0:
            return always_ready()
        return random_ready(self.seed + 1000, self.ready_fraction)

    async def begin(self, controls=None):
        await self.start(self.ready_pattern())
        await self.cycles(300)
        if controls is not None:
            await self.apply_controls(controls)
        record = await self.commit(self.frame, wait_cycles=300)
        return record

    async def stream(self, beats, drain=True):
        self.send(beats)
        await self.run_until_sent(self.drain_cycles if drain else 0)
