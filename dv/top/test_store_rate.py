# =============================================================================
# test_store_rate.py : lookahead store row rate at short pilot spacing
# =============================================================================
from dataclasses import replace

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from top.rx_env import TrafficTest, default_controls
from pkdmodel import channel, regs
from pkdmodel.beat import FMT_QAM16, FMT_QAM64, FMT_QPSK, Settings


class StoreRateTest(TrafficTest):
    """Noiseless traffic in MANUAL with the timing loop on and tready high throughout.

    At P = 18 to 20 nearly every row touches two blocks and needs both of its
    records queued before it can leave. Each run stays in lock long enough
    for a store that falls behind by four rows in 110 cycles to fill its 128
    rows.
    """

    snr_db = None
    ready_fraction = 1.0
    backpressure = False
    drain_cycles = 2000
    max_cycles = 400_000

    def controls(self):
        return default_controls()

    async def enable_timing_loop(self):
        await self.write("TIM_LOOP", regs.tim_loop_word(1))
        self.live_controls = replace(self.live_controls, tim_enable=True)
        self.env.scoreboard.mark("controls", replace(self.live_controls))

    async def watch_irq(self):
        while True:
            await RisingEdge(self.dut.irq)
            self.irq_cycles.append(self.env.counter.count)

    async def run_phase(self):
        self.raise_objection()
        await self.begin(self.controls())
        await self.write("IRQ_ENABLE", regs.IRQ_STORE_LOSS)
        await self.enable_timing_loop()
        self.irq_cycles = []
        watcher = cocotb.start_soon(self.watch_irq())
        beats = self.traffic_beats()
        self.sent = len(beats)
        await self.stream(beats)
        watcher.cancel()
        self.store_loss = await self.read("STORE_LOSS_COUNT")
        self.irq_status = await self.read("IRQ_STATUS")
        self.discard_count = await self.read("DISCARD_COUNT")
        self.lof_count = await self.read("LOF_COUNT")
        self.sync_status = await self.read("SYNC_STATUS")
        self.drop_objection()

    def traffic_beats(self):
        return channel.generate(self.channel_config()).beats

    def check_phase(self):
        self.logger.info(f"STORE_LOSS_COUNT {self.store_loss}, IRQ_STATUS {self.irq_status:#x}, "
                         f"DISCARD_COUNT {self.discard_count}, LOF_COUNT {self.lof_count}, "
                         f"irq rose in cycles {self.irq_cycles[:4]}")
        super().check_phase()
        assert self.store_loss == 0, f"STORE_LOSS_COUNT {self.store_loss}"
        assert not self.irq_status & regs.IRQ_STORE_LOSS, f"IRQ_STATUS {self.irq_status:#x}"
        assert not self.irq_cycles, f"irq rose in cycles {self.irq_cycles[:4]}"
        assert self.discard_count == 0, f"DISCARD_COUNT {self.discard_count}"
        assert self.lof_count == 0 and self.sync_status & 0x3 == 2, (
            f"LOF_COUNT {self.lof_count}, SYNC_STATUS {self.sync_status:#x}")
        assert len(self.env.input.accepted) == self.sent, (
            f"{len(self.env.input.accepted)} input beats accepted, {self.sent} sent")
        self.check_whole_delivery()

    def check_whole_delivery(self):
        """Every beat the model wrote reached the sink, in order and equal."""
        result = self.env.scoreboard.result
        segments = self.env.scoreboard.chain.segments()
        want = sum(len(item.beats) for segment in segments for item in segment)
        got = sum(1 for item in self.env.output.received if item is not None)
        self.logger.info(f"{got} output beats, the model wrote {want}; {result.superframes} superframes compared")
        assert result.llr_mismatches == 0 and result.discards == 0 and result.skipped == 0
        assert got == want, f"{got} output beats, the model wrote {want}"


# =============================================================================
# Cases
# =============================================================================
@pyuvm.test()
class StoreRateP19M93K4(StoreRateTest):
    seed = 711
    frame = Settings(format=FMT_QAM64, p=19, m=93, k=4)
    symbols = 40_000
    min_superframes = 15


@pyuvm.test()
class StoreRateP20M84K3(StoreRateTest):
    seed = 712
    frame = Settings(format=FMT_QAM16, p=20, m=84, k=3)
    symbols = 34_000
    min_superframes = 12


@pyuvm.test()
class StoreRateP18M119K1(StoreRateTest):
    seed = 713
    frame = Settings(format=FMT_QPSK, p=18, m=119, k=1)
    symbols = 58_000
    min_superframes = 20
