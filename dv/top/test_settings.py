# =============================================================================
# test_settings.py : frame settings changed in traffic, and latency
# =============================================================================
from dataclasses import dataclass, field, replace

import numpy as np
import pyuvm

from top.rx_env import Marker, whole_superframes
from top.test_carrier import (FRONT_LATENCY, TAPE, CarrierTest, RecordingStore, latency_limit, payload_llrs,
                              payload_spots, sync_starts)
from top.top_settings import pn_var_at
from pkdmodel import chain as chain_module
from pkdmodel import channel, frame, regs
from pkdmodel.beat import BITS_PER_DIM, FLIP_SYMBOLS, TRAIN_LEN, Settings
from pkdmodel.regs import STATUS_FLIP_WAIT, STATUS_GAINS_BUSY, STATUS_HELD, STATUS_PENDING

CAPACITY_ERROR = 1 << 7
# A superframe demapped in the wrong frame or format has about half its bits wrong
MAX_BIT_ERROR_RATE = 0.05
FLIP_BEAT_TOLERANCE = 4
COMMIT_CHECK_CYCLES = 29
SYNC_STATE_MASK = 0x3
SYNC_LOCK = 2
# HELD falls this many cycles before the beat of the row that changed out_epoch
# would be taken on m_axis (specification, section Commit and epochs)
HELD_BEFORE_ROW = 11
READ_CYCLES = 3
# beats of input that pass while the programmed registers are written
COMMIT_LEAD_BEATS = 16

# Store occupancy by epoch after every beat, in step with TAPE
HELD = []


class HoldingStore(RecordingStore):
    def beat(self, sym_beat):
        super().beat(sym_beat)
        held = [0, 0]
        for row in self.rows:
            held[row.tag.epoch] += 1
        HELD.append(tuple(held))


# =============================================================================
# Delivered superframes against the transmitter
# =============================================================================
@dataclass
class Delivered:
    """A whole superframe from m_axis and the channel superframe it carries."""

    beats: list
    fmt: int
    start: int = None
    segment: object = None
    bit_errors: int = 0
    bits: int = 0
    latency: int = None
    payload: list = field(default_factory=list)


def delivered(received):
    return [Delivered(beats, beats[0].llr_beat.tuser.format) for beats in whole_superframes(received)]


def match_transmitter(delivered, output, lanes):
    """Channel superframe of the same format and length with the fewest data bit errors."""
    spots = payload_spots(delivered.beats, lanes)
    llr = payload_llrs(delivered.beats, spots)
    best = None
    for start, segment in output.superframe_starts():
        if segment.length - TRAIN_LEN != len(spots) or segment.fmt != delivered.fmt:
            continue
        width = 2 * BITS_PER_DIM[segment.fmt]
        span = slice(start + TRAIN_LEN, start + segment.length)
        data = output.kinds[span] == frame.KIND_DATA
        errors = 0
        for pol in range(2):
            hard = (llr[pol][data][:, :width] < 0).astype(np.int64)
            errors += int(np.count_nonzero(hard != output.labels[pol][span][data][:, :width]))
        if best is None or errors < best[0]:
            best = (errors, start, segment, 2 * width * int(np.count_nonzero(data)))
    if best is None:
        return delivered
    delivered.bit_errors, delivered.start, delivered.segment, delivered.bits = best
    delivered.payload = spots
    return delivered


def superframe_latency(delivered, config, accepted):
    """Largest cycle count from a symbol's centre at the input to its LLR at the output."""
    worst = None
    previous = None
    for index, (number, _) in enumerate(delivered.payload):
        if number == previous:
            continue
        previous = number
        symbol = delivered.start + TRAIN_LEN + index
        input_beat = channel.beat_of_symbol(config, symbol)
        if input_beat >= len(accepted):
            return None
        latency = delivered.beats[number].cycle - accepted[input_beat][0]
        worst = latency if worst is None else max(worst, latency)
    return worst


# =============================================================================
# Base test
# =============================================================================
class SettingsTest(CarrierTest):
    """CarrierTest traffic with the delivered stream checked against the transmitter."""

    measure = False
    check_latency = False
    snr_db = 24.0
    linewidth = 1e-5
    min_superframes = 3
    # read after the traffic
    end_registers = ()

    def build_phase(self):
        super().build_phase()
        self.frame = replace(self.frame, pn_var=pn_var_at(self.linewidth))

    def start_of_simulation_phase(self):
        TAPE.clear()
        HELD.clear()
        self.saved_store = chain_module.StoreModel
        chain_module.StoreModel = HoldingStore

    async def observed_commit(self, settings, at_beat):
        """Commit in traffic and give the model the cycle at which commit_pending was seen to rise.

        COMMIT_STATUS is read back to back from the COMMIT write on, so the
        rise of FLIP_WAIT is known to within one read of three cycles. A hold
        before the check delays it, and the model takes the commit where frame
        sync starts counting, 3 cycles before commit_pending.
        """
        self.commit_cycle = await self.commit_at_beat(settings, at_beat)
        self.held_cycles = 0
        self.held_end = None
        rise = None
        previous = self.env.counter.count
        while rise is None:
            status = await self.read("COMMIT_STATUS")
            now = self.env.counter.count
            if status & STATUS_HELD:
                self.held_cycles += now - previous
            elif self.held_cycles and self.held_end is None:
                self.held_end = now
            if status & STATUS_FLIP_WAIT:
                rise = now - 2
            assert status & STATUS_PENDING, f"COMMIT_STATUS {status:#x}, the commit is not pending"
            assert now - self.commit_cycle < 2000, "commit_pending never rose"
            previous = now
        self.pending_delay = rise - self.commit_cycle
        first_counted = rise - 3 - FRONT_LATENCY
        record = {"settings": settings}
        counted_from = self.beats_before(first_counted)
        self.env.scoreboard.markers.append(Marker("commit", counted_from, record))
        self.logger.info(f"commit_pending seen {self.pending_delay} cycles after the COMMIT access, "
                         f"HELD seen for {self.held_cycles} cycles, limit {COMMIT_CHECK_CYCLES} without a hold")
        return counted_from

    async def wait_lock(self):
        """Read SYNC_STATUS until frame sync is in lock, before the stream runs out."""
        sync_status = 0
        while sync_status & SYNC_STATE_MASK != SYNC_LOCK:
            sync_status = await self.read("SYNC_STATUS")
            assert len(self.env.input.accepted) < len(self.traffic_output.beats), "frame sync did not lock"

    async def after_traffic(self):
        await super().after_traffic()
        self.end_values = {name: await self.read(name) for name in self.end_registers}

    def check_end_values(self, settings, accepted):
        """No loss of frame, the accepted commits counted, and the set active at the end."""
        expected = {"LOF_COUNT": 0, "COMMIT_ACCEPT_COUNT": accepted,
                    "ACTIVE_FRAME": regs.frame_word(settings), "ACTIVE_MODE": regs.mode_word(settings)}
        for name, value in self.end_values.items():
            assert value == expected[name], f"{name} {value:#x}, expected {expected[name]:#x}"

    def delivered(self):
        output = self.traffic_output
        found = [match_transmitter(item, output, self.lanes)
                 for item in delivered(self.env.output.received)]
        for item in found:
            if item.start is not None:
                item.latency = superframe_latency(item, output.config, self.env.input.accepted)
        return found

    def check_transmitter(self, found):
        assert found, "no whole superframe delivered"
        rates = [f"{item.bit_errors / max(item.bits, 1):.2g}" for item in found]
        self.logger.info(f"bit error rate by delivered superframe: {', '.join(rates)}")
        for number, item in enumerate(found):
            assert item.start is not None, (f"delivered superframe {number} (format {item.fmt}, "
                                            f"{len(payload_spots(item.beats, self.lanes))} payload symbols) "
                                            f"fits no transmitted superframe")
            rate = item.bit_errors / max(item.bits, 1)
            assert rate <= MAX_BIT_ERROR_RATE, (f"delivered superframe {number} at symbol {item.start}: "
                                                f"{item.bit_errors} of {item.bits} bits wrong")


# =============================================================================
# Frame change at a chosen superframe
# =============================================================================
class FrameChangeTest(SettingsTest):
    """The transmitter changes its frame at the superframe start where the commit flips.

    The commit waits a variable time before its check (COMMIT_STATUS.HELD),
    so the superframe of the flip is known only once commit_pending is seen.
    The stream is therefore sent in two parts. The part up to shortly after
    the commit is the same for every choice of change, and the rest comes
    from the channel with the change at the superframe that frame sync will
    flip at.
    """

    changed = None
    superframes_after = 3
    extra_symbols = 1500
    lead_beats = 9
    spare_superframes = 5
    edge_symbols = 48
    end_registers = ("LOF_COUNT", "COMMIT_ACCEPT_COUNT", "ACTIVE_FRAME", "ACTIVE_MODE")

    def new_settings(self):
        return replace(self.changed, pn_var=pn_var_at(self.linewidth)).with_recip()

    def start_symbol(self, ordinal):
        return self.first_start + ordinal * self.frame.length

    def channel_config(self):
        config = super().channel_config()
        old = self.frame
        new = self.new_settings()
        self.first_start = (old.length - config.frame_offset % old.length) % old.length

        # lock at most two superframes after the hold-off, then the commit and its flip
        earliest_commit = FLIP_SYMBOLS + 2 * old.length + 512
        ordinal = -(-(earliest_commit + FLIP_SYMBOLS + old.length - self.first_start) // old.length)
        self.change_ordinal = self.choose_ordinal(ordinal)
        self.earliest_change = self.start_symbol(self.change_ordinal)
        config.change = channel.FrameChange(self.change_ordinal, fmt=new.format, p=new.p, m=new.m)
        self.change_symbol = self.earliest_change
        last = self.start_symbol(self.change_ordinal + self.spare_superframes)
        config.symbols = last + self.superframes_after * new.length + self.extra_symbols
        return config

    def choose_ordinal(self, ordinal):
        return ordinal

    def commit_beat(self):
        count_from = self.earliest_change - FLIP_SYMBOLS - self.frame.length + self.frame.length // 8
        return channel.beat_of_symbol(self.traffic_output.config, count_from) - self.lead_beats

    def flip_ordinal(self, counted_from):
        """First superframe start with 8,192 symbols counted before its beat."""
        config = self.traffic_output.config
        per_beat = 2 * self.lanes / channel.ADC_SAMPLES_PER_SYMBOL
        for ordinal in range(self.change_ordinal, self.change_ordinal + self.spare_superframes + 1):
            counted = (channel.beat_of_symbol(config, self.start_symbol(ordinal)) - counted_from) * per_beat
            if counted >= FLIP_SYMBOLS:
                if counted < FLIP_SYMBOLS + self.edge_symbols:
                    self.logger.warning(f"the flip falls within {self.edge_symbols} symbols of a superframe edge")
                return ordinal
        raise AssertionError("commit_pending came too late for the stream")

    async def traffic(self):
        old = self.frame
        new = self.new_settings()
        errors = regs.commit_errors(new, old, self.lanes)
        assert errors == 0, f"the change is refused at LANES = {self.lanes}, COMMIT_ERROR {errors:#x}"
        config = self.traffic_output.config
        prefix = channel.beat_of_symbol(config, self.earliest_change - 4 * channel.PULSE_SPAN)
        self.send(self.traffic_output.beats[:prefix])
        counted_from = await self.observed_commit(new, self.commit_beat())
        assert len(self.env.input.accepted) < prefix, "the first part of the stream ran out before the commit"

        # the rest of the stream from the channel with the change where the flip will be
        ordinal = self.flip_ordinal(counted_from)
        if ordinal != self.change_ordinal:
            config.change = replace(config.change, at_superframe=ordinal)
            output = channel.generate(config)
            for number in range(prefix):
                assert output.beats[number].pack() == self.traffic_output.beats[number].pack(), (
                    f"input beat {number} differs between the two changes")
            self.traffic_output = output
            self.change_ordinal = ordinal
            self.change_symbol = self.start_symbol(ordinal)
        self.logger.info(f"change at superframe {ordinal} of the stream, symbol {self.change_symbol}")
        self.send(self.traffic_output.beats[prefix:])
        await self.run_until_sent(self.drain_cycles)

    def flip_beat(self):
        """Tape beat that carries the change's superframe start."""
        chain = self.env.scoreboard.chain
        flips = [event for event in chain.sync.events if event.kind == "epoch_flip"]
        assert len(flips) == 2, f"{len(flips)} epoch flips in the model, expected the first commit's and one more"
        epoch = flips[-1].detail["epoch"]
        for index, sym_beat in enumerate(TAPE):
            tag = sym_beat.tag
            if tag.sync and tag.sf_start and tag.epoch == epoch:
                return index
        raise AssertionError("no tagged superframe start of the new epoch in the model")

    def check_phase(self):
        super().check_phase()
        new = self.new_settings()
        self.check_end_values(new, 2)
        kinds = [event.kind for event in self.env.scoreboard.chain.sync.events]
        assert "miss" not in kinds and "lof" not in kinds, "the model missed a training peak"

        # the flip lands on the transmitter's change, with old rows still held
        config = self.traffic_output.config
        flip = self.flip_beat()
        expected = channel.beat_of_symbol(config, self.change_symbol)
        assert abs(flip - expected) <= FLIP_BEAT_TOLERANCE, (
            f"flip in input beat {flip}, the change's training is in beat {expected}")
        old_rows = HELD[flip][self.frame_epoch(flip)]
        self.logger.info(f"flip in input beat {flip} with {old_rows} rows of the old epoch in the store")
        assert old_rows > 0, "no row of the old epoch was held in the store at the flip"

        # whole superframes on both sides, against the transmitted bits
        found = self.delivered()
        self.check_transmitter(found)
        before = [item for item in found if item.start < self.change_symbol]
        after = [item for item in found if item.start >= self.change_symbol]
        self.logger.info(f"{len(before)} superframes before the change and {len(after)} after, "
                         f"{sum(item.bit_errors for item in found)} bit errors in "
                         f"{sum(item.bits for item in found)} bits")
        assert len(before) >= 2 and len(after) >= 2, f"{len(before)} superframes before, {len(after)} after"
        assert all(item.segment.fmt == new.format and item.segment.p == new.p for item in after)
        self.after_change = after

    def frame_epoch(self, flip):
        return TAPE[flip - 1].tag.epoch


@pyuvm.test()
class PilotSpacingFall(FrameChangeTest):
    """P from 64 to 32 at 64-QAM, committed with old pilots in the store."""

    seed = 301
    frame = Settings(format=2, p=64, m=16, k=2)
    changed = Settings(format=2, p=32, m=32, k=2)


@pyuvm.test()
class PilotSpacingRise(FrameChangeTest):
    """P from 16 to 256 at 64-QAM, which the store holds only at LANES = 16."""

    seed = 302
    frame = Settings(format=2, p=16, m=64, k=2)
    changed = Settings(format=2, p=256, m=4, k=2)


@pyuvm.test()
class FormatFall(FrameChangeTest):
    """64-QAM to 16-QAM at P = 32."""

    seed = 303
    frame = Settings(format=2, p=32, m=32, k=2)
    changed = Settings(format=1, p=32, m=32, k=2)


@pyuvm.test()
class FormatRise(FrameChangeTest):
    """QPSK to 256-QAM at P = 32."""

    seed = 304
    snr_db = 28.0
    frame = Settings(format=0, p=32, m=32, k=2)
    changed = Settings(format=3, p=32, m=32, k=2)


@pyuvm.test()
class StoreDrain(FrameChangeTest):
    """K·P falls from 1,024 to 16 and the store's backlog drains to the new latency.

    At 15/16 of a row in and one row out per cycle, a backlog of 64 rows takes
    about 1,024 cycles, so the stream runs 16 superframes past the change.
    """

    seed = 305
    frame = Settings(format=2, p=256, m=4, k=4)
    changed = Settings(format=2, p=16, m=64, k=1)
    superframes_after = 16
    settled_superframes = 3

    def check_phase(self):
        super().check_phase()
        new = self.new_settings()
        limit = latency_limit(new)
        profile = [item.latency for item in self.after_change]
        self.logger.info(f"latency by superframe after the change: {profile}, limit {limit:.1f}")
        assert None not in profile, "a superframe after the change has no latency"
        settled = profile[-self.settled_superframes:]
        assert max(settled) <= limit, f"latency {settled} in the last superframes, limit {limit:.1f}"


@pyuvm.test()
class StoreDrainReduced(StoreDrain):
    """K·P falls from 192 to 16, the largest fall that the reduced build's store holds."""

    seed = 307
    frame = Settings(format=2, p=64, m=16, k=3)
    changed = Settings(format=2, p=16, m=64, k=1)
    superframes_after = 8


@pyuvm.test()
class CommitNearSuperframe(FrameChangeTest):
    """K, P and format committed within 10 cycles of a superframe start at L = 1,024.

    The commit follows the superframe start by a few cycles, so frame sync
    starts counting after it. 8,192 symbols are exactly eight superframes, so
    without a hold the flip comes at the ninth superframe start after it.
    """

    seed = 306
    frame = Settings(format=2, p=32, m=32, k=2)
    changed = Settings(format=1, p=64, m=16, k=1)
    commit_delay_beats = 1

    def choose_ordinal(self, ordinal):
        return ordinal + 1

    def near_symbol(self):
        return self.earliest_change - FLIP_SYMBOLS - self.frame.length

    def commit_beat(self):
        return channel.beat_of_symbol(self.traffic_output.config, self.near_symbol()) + self.commit_delay_beats

    def check_phase(self):
        super().check_phase()
        near = self.near_symbol()
        near_beat = channel.beat_of_symbol(self.traffic_output.config, near)
        tagged = min(sync_starts(), key=lambda index: abs(index - near_beat))
        gap = self.commit_cycle - self.env.input.accepted[tagged][0]
        self.logger.info(f"commit {gap} cycles after the superframe start's input beat")
        assert abs(gap) <= 10, f"commit {gap} cycles from the superframe start"


@pyuvm.test()
class CommitWithoutHold(SettingsTest):
    """A commit in lock with no hold condition raises commit_pending 29 cycles after the access."""

    seed = 308
    symbols = 16_000
    compare_output = False
    min_superframes = 0

    async def traffic(self):
        self.send(self.traffic_output.beats)
        await self.wait_beats(channel.beat_of_symbol(self.traffic_output.config, 12_000))
        for _ in range(2000):
            if self.env.output.received:
                break
            await self.cycles(1)
        sync_status = await self.read("SYNC_STATUS")
        status = await self.read("COMMIT_STATUS")
        assert sync_status & 0x3 == 2, f"SYNC_STATUS {sync_status:#x}, not in lock"
        assert status & (STATUS_PENDING | STATUS_GAINS_BUSY) == 0, f"COMMIT_STATUS {status:#x} before the commit"
        assert self.env.output.received, "no output beat of the active epoch yet"
        await self.observed_commit(replace(self.frame, k=1).with_recip(), 0)
        await self.env.input.wait_sent()

    def check_phase(self):
        super().check_phase()
        assert self.held_cycles == 0, f"COMMIT_STATUS.HELD seen for {self.held_cycles} cycles with no hold condition"
        assert self.pending_delay <= COMMIT_CHECK_CYCLES + 3, (
            f"commit_pending {self.pending_delay} cycles after the access, {COMMIT_CHECK_CYCLES} expected")


@pyuvm.test()
class CommitHeldAfterFlip(SettingsTest):
    """A commit made just after an epoch flip is held until the output stage has a row of the new epoch.

    The first commit changes the format, and the second follows as soon as
    FLIP_WAIT falls. The first row of the new epoch holds the first training
    symbol of the first superframe in the new format. HELD falls HELD_BEFORE_ROW cycles before that row's
    beat would be taken on m_axis, and the training rows that follow it are not
    sent, so the beat with sf_start comes after them. They pass in 64/LANES
    cycles at the fastest and in the time of their arrival at the input at
    the slowest. COMMIT_STATUS is read back to back, so the fall is seen
    within one read.
    """

    seed = 309
    symbols = 30_000
    compare_output = False
    min_superframes = 0
    frame = Settings(format=2, p=64, m=16, k=3)

    async def traffic(self):
        self.send(self.traffic_output.beats)
        await self.wait_lock()
        self.changed = replace(self.frame, format=1).with_recip()
        await self.observed_commit(self.changed, 0)
        status = STATUS_FLIP_WAIT
        while status & STATUS_FLIP_WAIT:
            status = await self.read("COMMIT_STATUS")
            assert len(self.env.input.accepted) < len(self.traffic_output.beats), "the epoch did not flip"
        self.flip_seen = self.env.counter.count
        await self.observed_commit(replace(self.changed, k=1).with_recip(), 0)
        await self.env.input.wait_sent()

    def check_phase(self):
        super().check_phase()
        # superframes of the old epoch can still be in flight after the flip
        starts = [item for item in self.env.output.received
                  if item is not None and item.cycle > self.commit_cycle and item.llr_beat.tuser.sf_start
                  and item.llr_beat.tuser.format == self.changed.format]
        assert starts, "no superframe start of the new format on m_axis after the second commit"
        first = starts[0]
        fastest = TRAIN_LEN // self.lanes
        slowest = -(-TRAIN_LEN * 16 // (15 * self.lanes))
        earliest = first.cycle - HELD_BEFORE_ROW - slowest
        latest = first.cycle - HELD_BEFORE_ROW - fastest + READ_CYCLES
        self.logger.info(f"FLIP_WAIT clear at cycle {self.flip_seen}, COMMIT access at {self.commit_cycle}, "
                         f"HELD for {self.held_cycles} cycles and clear at {self.held_end}, first superframe "
                         f"start of the new epoch on m_axis at {first.cycle}, HELD expected to be seen clear "
                         f"from {earliest} to {latest}")
        assert self.held_cycles > 0, "the commit was not held"
        assert self.held_end is not None, "HELD was never seen to fall"
        assert earliest <= self.held_end <= latest, (
            f"HELD clear at cycle {self.held_end}, expected from {earliest} to {latest}")


# =============================================================================
# Latency over P and K
# =============================================================================
class LatencyPoint(SettingsTest):
    """Latency of every delivered symbol against (K+1)·P/15 + 200 cycles.

    A set that the build's store cannot hold is refused by the commit check,
    which the test then checks instead.
    """

    symbols = 15_000
    min_superframes = 3

    async def run_phase(self):
        self.raise_objection()
        active = Settings().with_recip()
        self.expected_errors = regs.commit_errors(self.frame.with_recip(), active, self.lanes)
        if self.expected_errors:
            self.compare_output = False
            # the gain engine works on bank 0 after reset and holds the commit
            await self.start(self.ready_pattern())
            await self.cycles(300)
            await self.commit(self.frame, wait_cycles=64)
            self.commit_status = await self.read("COMMIT_STATUS")
            self.commit_error = await self.read("COMMIT_ERROR")
            self.refuse_count = await self.read("COMMIT_REFUSE_COUNT")
        else:
            await super().run_phase()
        self.drop_objection()

    def check_phase(self):
        settings = self.frame
        if self.expected_errors:
            self.logger.info(f"P = {settings.p}, K = {settings.k}: refused at LANES = {self.lanes}, "
                             f"COMMIT_ERROR {self.commit_error:#x}")
            assert self.expected_errors == CAPACITY_ERROR, f"model refuses with {self.expected_errors:#x}"
            assert self.commit_status & 1 == 0, f"COMMIT_STATUS {self.commit_status:#x}, still pending"
            assert self.commit_error == CAPACITY_ERROR, f"COMMIT_ERROR {self.commit_error:#x}"
            assert self.refuse_count == 1, f"COMMIT_REFUSE_COUNT {self.refuse_count}"
            return
        super().check_phase()
        found = self.delivered()
        self.check_transmitter(found)
        latencies = [item.latency for item in found if item.latency is not None]
        limit = latency_limit(settings)
        assert len(latencies) >= 2, f"{len(latencies)} superframes with a latency"
        self.logger.info(f"P = {settings.p}, K = {settings.k}, LANES = {self.lanes}: latency "
                         f"{min(latencies)} to {max(latencies)} cycles over {len(latencies)} superframes, "
                         f"limit {limit:.1f}")
        assert max(latencies) <= limit, f"latency {max(latencies)} cycles, limit {limit:.1f}"


def latency_frame(p, k):
    return Settings(format=2, p=p, m=1024 // p, k=k)


def declare_latency_cases():
    """LatencyP<P>K<K> for P of 16, 64 and 256 and K of 1, 2 and 4, with seeds from 311 in that order."""
    points = [(p, k) for p in (16, 64, 256) for k in (1, 2, 4)]
    for number, (p, k) in enumerate(points):
        name = f"LatencyP{p}K{k}"
        case = type(name, (LatencyPoint,), {"seed": 311 + number, "frame": latency_frame(p, k)})
        globals()[name] = pyuvm.test()(case)


declare_latency_cases()


# =============================================================================
# EM modes in traffic
# =============================================================================
class EmModeSweep(SettingsTest):
    """Every format and EM iteration count of one candidate set, one commit each.

    The transmitter keeps 64-QAM, and the LLRs of every mode are checked
    against the model. Consecutive sets differ in format, so that the stream
    shows where each takes effect. Each commit is written half a superframe
    after a superframe start at the input, once the previous set has reached
    m_axis, which keeps the flip away from a superframe edge and the commit
    free of a hold.
    """

    frame = Settings(format=2, p=32, m=32, k=1)
    em_cand = None
    snr_db = 24.0
    min_superframes = 16
    drain_cycles = 600
    end_registers = ("LOF_COUNT", "COMMIT_ACCEPT_COUNT", "ACTIVE_MODE")

    def modes(self):
        return [replace(self.frame, format=fmt, em_cand=self.em_cand, em_iter=iterations,
                        pn_var=pn_var_at(self.linewidth)).with_recip()
                for iterations in range(4) for fmt in (3, 0, 1, 2)]

    def step_symbols(self):
        """Input symbols from one commit to the next.

        A commit half a superframe after a start flips at the first start
        8,192 symbols on, and the next commit waits for the first
        mid-superframe point after the new set's first beat on m_axis, at
        most the latency limit and the training after the flip.
        """
        length = self.frame.length
        latency = latency_limit(self.frame) * self.lanes * 15 / 16
        to_flip = -(-(length // 2 + FLIP_SYMBOLS) // length)
        to_commit = max(0, -(-(latency + TRAIN_LEN + COMMIT_LEAD_BEATS * self.lanes - length // 2) // length))
        return int(to_flip + to_commit) * length

    def channel_config(self):
        config = super().channel_config()
        length = self.frame.length
        self.first_start = (length - config.frame_offset % length) % length
        lock = FLIP_SYMBOLS + 4 * length
        config.symbols = lock + len(self.modes()) * self.step_symbols() + 3 * length
        return config

    def commit_beat_after(self, beats):
        """Input beat of the first mid-superframe point after input beat `beats`."""
        config = self.traffic_output.config
        length = self.frame.length
        ordinal = 0
        while True:
            beat_number = channel.beat_of_symbol(config, self.first_start + ordinal * length + length // 2)
            if beat_number > beats:
                return beat_number
            ordinal += 1

    async def wait_format_start(self, settings, after_cycle):
        """Wait for a superframe start of the set's format on m_axis after a cycle."""
        received = self.env.output.received
        checked = 0
        while True:
            for item in received[checked:]:
                if (item is not None and item.cycle > after_cycle and item.llr_beat.tuser.sf_start
                        and item.llr_beat.tuser.format == settings.format):
                    return item.cycle
            checked = len(received)
            assert len(self.env.input.accepted) < len(self.traffic_output.beats), (
                f"format {settings.format} never reached m_axis")
            await self.cycles(16)

    async def traffic(self):
        self.send(self.traffic_output.beats)
        await self.wait_lock()
        await self.wait_format_start(self.frame, 0)
        self.mode_cycles = []
        for settings in self.modes():
            at_beat = self.commit_beat_after(len(self.env.input.accepted) + COMMIT_LEAD_BEATS)
            await self.observed_commit(settings, at_beat)
            assert self.held_cycles == 0, f"the commit of {settings} was held for {self.held_cycles} cycles"
            commit_cycle = self.commit_cycle
            seen = await self.wait_format_start(settings, commit_cycle)
            self.mode_cycles.append((settings, commit_cycle, seen))
        await self.run_until_sent(self.drain_cycles)

    def check_phase(self):
        super().check_phase()
        modes = self.modes()
        self.check_end_values(modes[-1], len(modes) + 1)

        # a whole superframe of every mode, sent after its format first reached m_axis
        ends = [seen for _, _, seen in self.mode_cycles[1:]] + [None]
        found = delivered(self.env.output.received)
        for (settings, commit_cycle, seen), end in zip(self.mode_cycles, ends):
            whole = [item for item in found if item.beats[0].cycle >= seen and item.fmt == settings.format
                     and (end is None or item.beats[-1].cycle < end)]
            self.logger.info(f"format {settings.format}, EM_CAND {settings.em_cand}, EM_ITER "
                             f"{settings.em_iter}: committed at cycle {commit_cycle}, first on m_axis at "
                             f"{seen}, {len(whole)} whole superframes")
            assert whole, f"no whole superframe of {settings} on m_axis"


@pyuvm.test()
class EmModesOnePoint(EmModeSweep):
    seed = 321
    em_cand = 0


@pyuvm.test()
class EmModesFourPoints(EmModeSweep):
    seed = 322
    em_cand = 1


@pyuvm.test()
class EmModesNinePoints(EmModeSweep):
    seed = 323
    em_cand = 2
