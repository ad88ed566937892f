# =============================================================================
# test_front.py : front half at the top level against the chain model
# =============================================================================
from collections import Counter
from dataclasses import replace

import numpy as np
import pyuvm

from top.rx_env import TrafficTest, default_controls
from top.top_settings import sync_status
from pkdmodel import channel, regs
from pkdmodel.cond import CondControls


class FrontTest(TrafficTest):
    ppm = 0.0

    def controls(self):
        return default_controls(tim_step=channel.compensating_step(self.ppm))

    def channel_config(self):
        config = super().channel_config()
        config.ppm = self.ppm
        return config

    async def expect_lock(self, hypothesis=None, lock_gen=None):
        status = sync_status(await self.read("SYNC_STATUS"))
        assert status["state"] == 2, f"SYNC_STATUS {status}, expected lock"
        if hypothesis is not None:
            assert status["hypothesis"] == hypothesis, f"SYNC_STATUS {status}, hypothesis {hypothesis}"
        if lock_gen is not None:
            assert status["lock_gen"] == lock_gen, f"SYNC_STATUS {status}, lock_gen {lock_gen}"
        return status

    def model_beat_sizes(self):
        return Counter(self.env.scoreboard.chain.trace.symbol_counts)

    async def run_phase(self):
        self.raise_objection()
        await self.begin(self.controls())
        await self.drive(channel.generate(self.channel_config()))
        self.drop_objection()

    async def drive(self, output):
        """Stimulus after the controls and the frame are in, from the channel's output."""
        await self.stream(output.beats)
        await self.expect_lock()


# =============================================================================
# Lane rule under symbol-rate offsets
# =============================================================================
class LaneRuleBase(FrontTest):
    symbols = 14_000

    def check_phase(self):
        super().check_phase()
        sizes = self.model_beat_sizes()
        self.logger.info(f"beat sizes in the model: {dict(sorted(sizes.items()))}")
        allowed = {14, 15, 16} if self.lanes == 16 else {3, 4}
        assert set(sizes) <= allowed


@pyuvm.test()
class LaneRuleMinus100ppm(LaneRuleBase):
    seed = 101
    ppm = -100.0


@pyuvm.test()
class LaneRuleNominal(LaneRuleBase):
    seed = 102
    ppm = 0.0


@pyuvm.test()
class LaneRulePlus100ppm(LaneRuleBase):
    seed = 103
    ppm = 100.0


class OddBeatsBase(LaneRuleBase):
    """A symbol-rate offset far past the product range, which makes 14- or 16-symbol beats frequent."""

    def check_phase(self):
        super().check_phase()
        sizes = self.model_beat_sizes()
        wanted = 14 if self.ppm < 0 else 16
        if self.lanes == 16:
            assert sizes[wanted] >= 20, f"only {sizes[wanted]} beats of {wanted} symbols"


@pyuvm.test()
class OddBeatsFourteen(OddBeatsBase):
    seed = 104
    ppm = -3000.0


@pyuvm.test()
class OddBeatsSixteen(OddBeatsBase):
    seed = 105
    ppm = 3000.0


# =============================================================================
# Pilots at the lane edges of 14-symbol beats
# =============================================================================
class PilotLaneBase(FrontTest):
    """P = 16 keeps every grid point in one lane, chosen by the frame offset.

    With the timing offset of the channel and the equalizer's delay of three
    symbols, channel symbol k leaves the equalizer in lane (k + 3) mod 16.
    """

    ppm = -3000.0
    last_lane = False

    @property
    def lane(self):
        return self.lanes - 1 if self.last_lane else 0

    def channel_config(self):
        config = super().channel_config()
        config.frame_offset = (3 - self.lane) % 16 + 16 * int(self.rng.integers(0, 60))
        return config

    def check_phase(self):
        super().check_phase()
        trace = self.env.scoreboard.chain.trace
        short = 14 if self.lanes == 16 else 3
        hits = sum(1 for size, tag in zip(trace.symbol_counts, trace.tags)
                   if size == short and tag.sync and tag.grid and tag.grid_lane == self.lane)
        self.logger.info(f"model: {hits} tagged {short}-symbol beats with the grid point in lane {self.lane}")
        assert hits >= 3

        # independent of the model: every delivered pilot sits in the chosen lane
        pilots = [item.llr_beat.tuser.pilot for item in self.env.output.received
                  if item is not None and item.llr_beat.tuser.pilot]
        assert pilots, "no pilot marked in the output"
        assert all(mask == 1 << self.lane for mask in pilots), f"pilot masks {set(pilots)}"


@pyuvm.test()
class PilotInLaneZero(PilotLaneBase):
    seed = 111


@pyuvm.test()
class PilotInLaneFifteen(PilotLaneBase):
    seed = 112
    last_lane = True


# =============================================================================
# Frame lock under each hypothesis
# =============================================================================
class HypothesisBase(FrontTest):
    hypothesis = 0

    def channel_config(self):
        config = super().channel_config()
        if self.hypothesis & 1:
            config.jones = np.array([[0, 1], [1, 0]], dtype=complex)
        config.conjugate = bool(self.hypothesis & 2)
        return config

    async def drive(self, output):
        await self.stream(output.beats)
        await self.expect_lock(hypothesis=self.hypothesis)


@pyuvm.test()
class LockPlain(HypothesisBase):
    seed = 121
    hypothesis = 0


@pyuvm.test()
class LockSwapped(HypothesisBase):
    seed = 122
    hypothesis = 1


@pyuvm.test()
class LockConjugated(HypothesisBase):
    seed = 123
    hypothesis = 2


@pyuvm.test()
class LockSwappedConjugated(HypothesisBase):
    seed = 124
    hypothesis = 3


# =============================================================================
# Loss of frame and relock
# =============================================================================
@pyuvm.test()
class LossOfFrameRelock(FrontTest):
    """Three trainings in a row are scrambled after lock, so the third miss declares loss of frame."""

    seed = 131
    symbols = 30_000
    min_superframes = 3

    def channel_config(self):
        config = super().channel_config()
        config.frame_offset = 0
        # superframe 10 is well inside lock at L = 1024; 10 to 12 miss
        config.scrambled_trainings = (10, 11, 12)
        return config

    async def drive(self, output):
        await self.write("IRQ_ENABLE", 1 << 2)
        await self.stream(output.beats)
        await self.expect_lock(lock_gen=1)
        assert await self.read("LOF_COUNT") == 1
        assert (await self.read("IRQ_STATUS")) & (1 << 2)

    def check_phase(self):
        super().check_phase()
        kinds = [event.kind for event in self.env.scoreboard.chain.sync.events]
        assert kinds.count("lof") == 1 and kinds.count("lock") == 2, Counter(kinds)


# =============================================================================
# Input conditioning
# =============================================================================
@pyuvm.test()
class ConditioningImpairments(FrontTest):
    """DC, I/Q gain and phase errors, and two gain steps, with a change of loop shifts."""

    seed = 141
    symbols = 16_000

    def channel_config(self):
        config = super().channel_config()
        config.dc = (5.0 + 3.0j, -4.0 - 2.0j)
        config.iq_gain = (0.12, -0.08)
        config.iq_phase = (0.09, -0.06)
        config.adc_rms = 24.0
        samples_per_symbol = 32.0 / 15.0
        config.gain_steps = ((int(3000 * samples_per_symbol), 1.6), (int(6000 * samples_per_symbol), 0.55))
        return config

    async def drive(self, output):
        split = len(output.beats) // 3
        await self.stream(output.beats[:split], drain=False)

        # faster loops for the rest of the run, applied while the input pauses
        faster = replace(self.live_controls, cond=CondControls(enable=0b111, dc_shift=6, iq_shift=7, agc_shift=5,
                                                                agc_target=91))
        await self.apply_controls(faster)
        await self.stream(output.beats[split:])
        await self.expect_lock()


@pyuvm.test()
class ConditioningLoopsOff(FrontTest):
    """The DC and I/Q loops switched off and on again in mid-traffic, restarting from reset values."""

    seed = 142
    symbols = 15_000

    def channel_config(self):
        config = super().channel_config()
        config.dc = (2.0 - 1.0j, 1.0 + 1.0j)
        config.iq_gain = (0.05, 0.05)
        return config

    async def drive(self, output):
        controls = self.live_controls
        pieces = np.array_split(np.arange(len(output.beats)), 5)
        enables = (0b111, 0b110, 0b111, 0b101, 0b111)
        for piece, enable in zip(pieces, enables):
            changed = replace(controls, cond=replace(controls.cond, enable=enable))
            await self.apply_controls(changed)
            await self.stream([output.beats[index] for index in piece], drain=False)
        await self.cycles(self.drain_cycles)


# =============================================================================
# X to Y offset
# =============================================================================
@pyuvm.test()
class XyOffsetThenShift(FrontTest):
    """Y one symbol behind X: the offset is reported without lock, and a row shift brings lock."""

    seed = 131
    compare_output = False

    def channel_config(self):
        config = super().channel_config()
        config.xy_delay = 1
        return config

    async def drive(self, output):
        self.send(output.beats)

        # the hunt reports the offset and stays out of lock
        offset = 0
        for _ in range(100):
            await self.cycles(100)
            word = await self.read("SYNC_STATUS")
            assert sync_status(word)["state"] != 2, f"SYNC_STATUS {word:#x}: lock with Y one symbol behind"
            offset = (word >> 8) & 0xF
            if offset:
                break
        assert offset == 1, f"XY_OFFSET {offset}, expected 1"

        # shifting the second row by the offset lets the peaks meet
        await self.write("TAP_CTRL", regs.TAP_CTRL_ROW_SHIFT | (offset << 8))
        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)
        await self.expect_lock()
