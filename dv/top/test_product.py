# =============================================================================
# test_product.py : LANES = 16 cases of the product build
# =============================================================================
from collections import Counter

import numpy as np
import pyuvm

from top.test_carrier import (ReadyMidSuperframe, channel_superframes, delivered_superframes, match_superframe,
                              pause_after_output)
from top.test_front import FrontTest, PilotLaneBase
from pkdmodel import demap, frame

PRODUCT_LANES = 16
TRAINING = 64
# Channel symbol k is symbol k + 3 of the stream, which the equalizer delay and
# the channel's timing offset give at the centre-tap setting.
EQ_DELAY_SYMBOLS = 3
MAX_DATA_BER = 1e-2
END_MARGIN_BEATS = 100


def require_product(test):
    assert test.lanes == PRODUCT_LANES, f"this test needs the LANES = 16 build, not {test.lanes}"


def beat_size(tag):
    return bin(tag.lane_valid).count("1")


# =============================================================================
# Shared checks
# =============================================================================
class ProductChecks:
    """Traffic in one back-to-back stream, delivered whole to an always-ready sink."""

    ready_fraction = 1.0
    backpressure = False

    async def run_phase(self):
        require_product(self)
        await super().run_phase()

    async def drive(self, output):
        self.traffic_output = output
        self.sent = len(output.beats)
        self.stream_start = self.env.counter.count
        await self.stream(output.beats)
        await self.expect_lock()

    def check_input_rate(self):
        """Every beat sent is accepted, one per cycle with no gap."""
        cycles = [cycle for cycle, _ in self.env.input.accepted]
        assert len(cycles) == self.sent, f"{len(cycles)} beats accepted, {self.sent} sent"
        span = cycles[-1] - cycles[0] + 1
        self.logger.info(f"{self.sent} beats sent, {len(cycles)} accepted in {span} cycles, "
                         f"first {cycles[0] - self.stream_start} cycles after the stream start")
        assert span == self.sent, f"{self.sent} beats took {span} cycles"

    def check_whole_delivery(self):
        """The sink saw every beat the model wrote, so every LLR was compared."""
        want = sum(len(item.beats) for segment in self.env.scoreboard.chain.segments() for item in segment)
        got = sum(1 for item in self.env.output.received if item is not None)
        assert self.env.scoreboard.result.llr_mismatches == 0
        assert got == want, f"{got} output beats, the model wrote {want}"
        return got

    def check_against_channel(self):
        """Superframes in channel order, each in the lane of the lane rule, with few bit errors."""
        settings = self.frame
        length = settings.m * settings.p
        bits = 2 * demap.BITS_PER_DIM[settings.format]
        data = frame.FrameLayout(settings.p, settings.m).kinds()[TRAINING:] == frame.KIND_DATA
        output = self.traffic_output
        starts = channel_superframes(output)
        delivered = delivered_superframes(self.env.output.received, self.lanes)
        assert delivered, "no whole superframe delivered"
        matched = []
        errors = 0
        total = 0
        for item in delivered:
            llr = item["llr"][:, :, :bits]
            assert llr.shape[1] == length - TRAINING, f"superframe of {llr.shape[1]} payload symbols"
            hard = [(llr[pol] < 0).astype(int) for pol in range(2)]
            start = match_superframe(hard, output, starts, TRAINING, settings)
            lane = (start + TRAINING + EQ_DELAY_SYMBOLS) % self.lanes
            assert item["start"] == 1, "a whole superframe without its start marker"
            first = [entry for entry in self.env.output.received
                     if entry is not None and entry.cycle == item["cycle"]][0]
            assert first.llr_beat.tuser.sf_lane == lane, (
                f"superframe at channel symbol {start} in lane {first.llr_beat.tuser.sf_lane}, expected {lane}")
            for pol in range(2):
                labels = output.labels[pol][start + TRAINING:start + length][data]
                errors += np.count_nonzero(hard[pol][data] != labels)
                total += labels.size
            matched.append(start)
        steps = set(np.diff(matched).tolist())
        assert steps <= {length}, f"delivered superframes at channel symbols {matched}"
        ber = errors / total
        self.logger.info(f"{len(matched)} whole superframes from channel symbol {matched[0]}, "
                         f"data BER {ber:.3g}")
        assert ber <= MAX_DATA_BER, f"data BER {ber:.3g}"


# =============================================================================
# Lane rule at the edges of the symbol-rate range
# =============================================================================
class RateEdgeBase(ProductChecks, FrontTest):
    """One beat in about 667 holds an odd count at 100 ppm, and lock comes near beat 600.

    32,000 symbols give odd beats near beats 1000 and 1667, both in lock.
    """

    symbols = 32_000
    min_superframes = 20
    odd_size = 15
    min_odd_in_lock = 2

    def check_phase(self):
        super().check_phase()
        tags = self.env.scoreboard.chain.trace.tags
        sizes = Counter(beat_size(tag) for tag in tags)
        self.logger.info(f"beat sizes in the model: {dict(sorted(sizes.items()))}")
        assert set(sizes) <= {14, 15, 16}, f"beat sizes {dict(sizes)}"
        odd = [index for index, tag in enumerate(tags) if beat_size(tag) == self.odd_size]
        locked = [index for index in odd if tags[index].sync and index < len(tags) - END_MARGIN_BEATS]
        self.logger.info(f"{self.odd_size}-symbol beats at input beats {odd}, {len(locked)} in lock")
        assert len(locked) >= self.min_odd_in_lock, f"{len(locked)} {self.odd_size}-symbol beats in lock"
        beats = self.check_whole_delivery()
        self.logger.info(f"{beats} output beats, all compared with the model")
        self.check_against_channel()
        self.check_input_rate()


@pyuvm.test()
class FourteenSymbolBeatsMinus100ppm(RateEdgeBase):
    seed = 301
    ppm = -100.0
    odd_size = 14


@pyuvm.test()
class SixteenSymbolBeatsPlus100ppm(RateEdgeBase):
    """5.0 GBd +100 ppm, the highest symbol rate, with the input accepted in every cycle."""

    seed = 302
    ppm = 100.0
    odd_size = 16


# =============================================================================
# Pilots at both ends of 14-symbol beats
# =============================================================================
class PilotEdgeBase(ProductChecks, PilotLaneBase):
    """The grid point as the first and as the last symbol of a 14-symbol beat.

    The head lane of the 14-symbol beats steps by 9 lanes from one to the next,
    so 18,000 symbols reach both cases in lane 0 and in lane 15.
    """

    symbols = 18_000
    min_superframes = 5

    def check_phase(self):
        super().check_phase()
        tags = self.env.scoreboard.chain.trace.tags
        last = len(tags) - END_MARGIN_BEATS
        hits = [tag.head_lane for tag in tags[:last]
                if beat_size(tag) == 14 and tag.sync and tag.grid and tag.grid_lane == self.lane]
        first = hits.count(self.lane)
        final = hits.count((self.lane - 13) % self.lanes)
        self.logger.info(f"model: pilot in lane {self.lane} of {len(hits)} 14-symbol beats, head lanes "
                         f"{dict(sorted(Counter(hits).items()))}; first symbol {first}, last symbol {final}")
        assert first >= 1, f"no 14-symbol beat starts with the pilot in lane {self.lane}"
        assert final >= 1, f"no 14-symbol beat ends with the pilot in lane {self.lane}"
        self.check_whole_delivery()
        self.check_input_rate()


@pyuvm.test()
class PilotEdgesLaneZero(PilotEdgeBase):
    seed = 111


@pyuvm.test()
class PilotEdgesLaneFifteen(PilotEdgeBase):
    seed = 112
    last_lane = True


# =============================================================================
# FEC ready dropped inside a superframe
# =============================================================================
@pyuvm.test()
class FecReadyDropMidSuperframe(ReadyMidSuperframe):
    """The 40-cycle drop of the LANES = 4 test, checked to fall inside a superframe."""

    seed = 315
    drop_delay = 180
    drop_cycles = 40

    def ready_pattern(self):
        return pause_after_output(self, self.drop_delay, self.drop_cycles)

    async def run_phase(self):
        require_product(self)
        await super().run_phase()

    def check_phase(self):
        super().check_phase()
        received = [item for item in self.env.output.received if item is not None]
        start = received[0].cycle + self.drop_delay
        before = [item for item in received if item.cycle < start]
        after = [item for item in received if item.cycle >= start]
        since_last = 0
        for item in before:
            since_last = 0 if item.llr_beat.tlast else since_last + 1
        self.logger.info(f"ready low from cycle {start} for {self.drop_cycles} cycles, "
                         f"{since_last} beats of the open superframe delivered before it")
        assert since_last > 0, "the drop did not start inside a superframe"
        closing = next(item for item in after if item.llr_beat.tlast)
        assert closing.llr_beat.tuser.discard, "the superframe open at the drop was not cut"
