# =============================================================================
# test_output_flow.py : output stage under FEC backpressure
# =============================================================================
import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from top.rx_env import TrafficTest, always_ready, burst_ready, default_controls
from pkdmodel import channel, regs
from pkdmodel.beat import FMT_QAM16, FMT_QPSK, Settings

SETTLE_CYCLES = 40
MAX_REPORTED = 8


# =============================================================================
# Ready patterns
# =============================================================================
def drop_after_output(test, delay, length):
    """tready low once for length cycles, delay cycles after the first beat of the segment."""
    first = None
    while True:
        if first is None:
            received = test.env.output.received
            if received and received[-1] is not None and test.segment_started:
                first = received[-1].cycle
        now = test.env.counter.count
        yield first is not None and first + delay <= now < first + delay + length


def random_duty(seed, span, low=0.85, high=1.0):
    """tready high with a duty drawn from low to high afresh every span cycles."""
    rng = np.random.default_rng(seed)
    while True:
        duty = rng.uniform(low, high)
        for _ in range(span):
            yield bool(rng.random() >= duty)


# =============================================================================
# Base test
# =============================================================================
class OutputFlowTest(TrafficTest):
    """Noiseless traffic in MANUAL, with the output stage's counters checked against the stream.

    Each run streams the same channel after a datapath reset, once with
    tready high throughout as a reference when reference is set, and once
    with the ready pattern under test. The segments start at the same cycle
    after the reset, so the datapath writes the output FIFO in the same cycles.
    """

    snr_db = None
    ready_fraction = 1.0
    backpressure = True
    reference = False
    drain_cycles = 2000
    max_cycles = 600_000
    min_discards = 0
    frame = Settings(format=FMT_QPSK, p=64, m=32, k=2)
    symbols = 30_000

    def controls(self):
        return default_controls()

    def flow_pattern(self):
        return always_ready()

    @property
    def superframe_cycles(self):
        return self.frame.length * 16 // (15 * self.lanes)

    async def watch_output(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.aresetn.value):
                continue
            cycle = self.env.counter.count
            valid = int(dut.m_axis_tvalid.value)
            ready = int(dut.m_axis_tready.value)
            if not ready:
                self.ready_low.add(cycle)
            if valid and not ready:
                self.stalls.append(cycle)
            elif ready and not valid:
                self.bubbles.append(cycle)

    async def segment(self, beats, pattern):
        self.segment_started = False
        self.env.output.set_pattern(always_ready())
        await self.reset_datapath()
        self.releases.append(self.env.counter.count)
        self.first_beat.append(len(self.env.input.accepted))
        self.first_output.append(len(self.env.output.received))
        await self.cycles(SETTLE_CYCLES)
        self.segment_started = True
        self.env.output.set_pattern(pattern)
        self.send(beats)
        await self.run_until_sent(self.drain_cycles)
        self.env.output.set_pattern(always_ready())
        await self.cycles(SETTLE_CYCLES)

    async def run_phase(self):
        self.raise_objection()
        await self.begin(self.controls())
        self.stalls = []
        self.bubbles = []
        self.ready_low = set()
        self.releases = []
        self.first_beat = []
        self.first_output = []
        self.segment_started = False
        watcher = cocotb.start_soon(self.watch_output())
        beats = channel.generate(self.channel_config()).beats
        if self.reference:
            await self.segment(beats, always_ready())
        await self.segment(beats, self.flow_pattern())
        watcher.cancel()
        self.counts = {name: await self.read(name)
                       for name in ("DISCARD_COUNT", "SF_SENT_COUNT", "LOF_COUNT", "STORE_LOSS_COUNT")}
        self.irq_status = await self.read("IRQ_STATUS")
        self.sync_status = await self.read("SYNC_STATUS")
        self.drop_objection()

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def segment_beats(self, index):
        """Output beats of one segment, each as (cycle after the reset release, beat)."""
        received = self.env.output.received
        end = self.first_output[index + 1] if index + 1 < len(self.first_output) else len(received)
        release = self.releases[index]
        return [(item.cycle - release, item.llr_beat) for item in received[self.first_output[index]:end]
                if item is not None]

    def check_phase(self):
        counts = self.counts
        self.logger.info(f"counts {counts}, IRQ_STATUS {self.irq_status:#x}, SYNC_STATUS {self.sync_status:#x}, "
                         f"{len(self.stalls)} stall cycles, {len(self.bubbles)} cycles with tvalid low and "
                         f"tready high")
        super().check_phase()
        result = self.env.scoreboard.result
        segments = self.env.scoreboard.chain.segments()
        delivered = result.superframes - result.discards
        self.logger.info(f"{delivered} superframes delivered whole, {result.discards} flagged, "
                         f"{result.unsent} model superframes after the last one seen")
        assert counts["DISCARD_COUNT"] == result.discards, (
            f"DISCARD_COUNT {counts['DISCARD_COUNT']}, {result.discards} superframes flagged on m_axis")
        assert bool(self.irq_status & regs.IRQ_SF_DISCARD) == (result.discards > 0), (
            f"IRQ_STATUS {self.irq_status:#x} with {result.discards} discard beats")
        assert counts["SF_SENT_COUNT"] == delivered, (
            f"SF_SENT_COUNT {counts['SF_SENT_COUNT']}, {delivered} superframes delivered whole")
        assert counts["LOF_COUNT"] == 0 and self.sync_status & 0x3 == 2, (
            f"LOF_COUNT {counts['LOF_COUNT']}, SYNC_STATUS {self.sync_status:#x}: lock not kept")
        assert counts["STORE_LOSS_COUNT"] == 0, f"STORE_LOSS_COUNT {counts['STORE_LOSS_COUNT']}"
        assert result.discards >= self.min_discards, (
            f"{result.discards} superframes flagged, the pattern must discard at least {self.min_discards}")

        # every superframe the model completed is accounted for
        last = segments[-1]
        open_tail = 1 if last and not last[-1].complete and not last[-1].discarded else 0
        assert result.unsent <= open_tail, (
            f"{result.unsent} model superframes after the last one seen on m_axis")


# =============================================================================
# Superframes discarded under a long stall or a slow sink
# =============================================================================
class LongStallTest(OutputFlowTest):
    """tready low once for a number of superframes from inside a superframe."""

    frame = Settings(format=FMT_QAM16, p=48, m=45, k=2)
    symbols = 36_000
    stall_superframes = 2.0
    min_discards = 2

    def flow_pattern(self):
        delay = int(2.4 * self.superframe_cycles)
        return drop_after_output(self, delay, int(self.stall_superframes * self.superframe_cycles))


@pyuvm.test()
class StallOnePointSixSuperframes(LongStallTest):
    seed = 721
    stall_superframes = 1.6


@pyuvm.test()
class StallTwoPointSixSuperframes(LongStallTest):
    seed = 722
    stall_superframes = 2.6


@pyuvm.test()
class ReadyRandomDuty85To100(OutputFlowTest):
    """tready random with a duty of 85 to 100 %, drawn again every half superframe."""

    seed = 723
    frame = Settings(format=FMT_QAM16, p=48, m=45, k=2)
    symbols = 48_000
    min_discards = 1

    def flow_pattern(self):
        return random_duty(self.seed + 1000, self.superframe_cycles // 2)


# =============================================================================
# Isolated ready drops above the row rate
# =============================================================================
class ReadyDropTest(OutputFlowTest):
    """tready low in one cycle of every period, with a reference run of the same input.

    The sink is ready in more cycles than rows are written, so no superframe
    may be cut. A beat written to the output FIFO in cycle w is on m_axis no
    earlier than cycle w + 3, so the reference run gives each beat a cycle by
    which it was written at the latest. In the run under test m_axis_tvalid may
    then be low in a cycle only once every beat written by that bound has left.
    """

    backpressure = False
    reference = True
    period = 200
    offset = 7

    def flow_pattern(self):
        return burst_ready(self.period, 1, self.offset)

    def check_phase(self):
        super().check_phase()
        counts = self.counts
        assert counts["DISCARD_COUNT"] == 0, f"DISCARD_COUNT {counts['DISCARD_COUNT']}"
        want = [item for item in self.env.scoreboard.chain.segments()[-1] if item.complete]
        reference = self.segment_beats(0)
        flow = self.segment_beats(1)
        self.logger.info(f"reference run {len(reference)} beats, run under test {len(flow)} beats, "
                         f"{len(want)} whole superframes in the model")
        assert len(flow) == len(reference), f"{len(flow)} beats under test, {len(reference)} in the reference"
        self.check_same_input()
        self.check_tvalid(reference, flow)

    def check_same_input(self):
        """Both segments took the same input in the same cycles after their reset."""
        accepted = self.env.input.accepted
        runs = []
        for index, first in enumerate(self.first_beat):
            end = self.first_beat[index + 1] if index + 1 < len(self.first_beat) else len(accepted)
            runs.append([(cycle - self.releases[index], in_beat.to_bytes()) for cycle, in_beat in accepted[first:end]])
        assert runs[0] == runs[1], "the two segments took their input in different cycles"

    def check_tvalid(self, reference, flow):
        release = self.releases[1]
        due = [cycle for cycle, _ in reference]
        taken = [cycle for cycle, _ in flow]
        errors = []
        pointer = 0
        for bubble in self.bubbles:
            if bubble <= release:
                continue
            cycle = bubble - release
            while pointer < len(taken) and taken[pointer] < cycle:
                pointer += 1
            # beat number pointer is the next to leave, and it was visible by due[pointer]
            if pointer < len(due) and due[pointer] < cycle:
                errors.append(f"cycle {cycle} after the reset: m_axis_tvalid low with beat {pointer} waiting, "
                              f"which left in cycle {due[pointer]} of the reference run")
        stalls = [cycle - release for cycle in self.stalls if cycle > release]
        self.logger.info(f"{len(stalls)} stall cycles in the run under test, {len(errors)} cycles with a beat "
                         f"waiting and m_axis_tvalid low")
        assert stalls, "no cycle with m_axis_tready low and a beat on m_axis"
        assert not errors, errors[:MAX_REPORTED]


@pyuvm.test()
class ReadyDropOneIn200(ReadyDropTest):
    seed = 731
    period = 200


@pyuvm.test()
class ReadyDropOneIn32(ReadyDropTest):
    seed = 732
    period = 32


@pyuvm.test()
class ReadyDropOneIn24(ReadyDropTest):
    seed = 733
    period = 24
