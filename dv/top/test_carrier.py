# =============================================================================
# test_carrier.py : carrier recovery and output at the top level
# =============================================================================
from dataclasses import replace

import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge

from top.rx_env import Marker, TrafficTest, always_ready, burst_ready, default_controls, whole_superframes
from top.top_settings import n0_at, pn_var_at, rotation
from pkdmodel import chain as chain_module
from pkdmodel import channel, demap, frame, metrics, regs, twin
from pkdmodel.beat import Settings
from pkdmodel.store import StoreModel

CENTRE_TAP = 7
TAP_ONE = 16384
BER_MARGIN = 1.10
GMI_MARGIN = 0.05
LATENCY_SLACK = 200

# Frame sync counts a commit from the beats at its input 3 cycles before
# commit_pending rises, which is 29 cycles after the first access cycle of the
# COMMIT write. Those beats entered 22 cycles earlier, through conditioning,
# timing and the equalizer.
COMMIT_COUNT_DELAY = 29 - 3
FRONT_LATENCY = 5 + 10 + 7

# Fixed polarization rotation, undone by the taps loaded at the centre tap
ROTATION = rotation(0.5, 0.3)


# =============================================================================
# Store input tape
# =============================================================================
# The chain model is built inside the scoreboard, so the derotated beats that
# reach its store are caught by a store class that records them. The tape gives
# the twin the same symbols that carrier recovery sees.
TAPE = []


class RecordingStore(StoreModel):
    def beat(self, sym_beat):
        TAPE.append(sym_beat)
        super().beat(sym_beat)


# =============================================================================
# Stream helpers
# =============================================================================
def tape_superframes(tape, settings):
    """Symbols of whole locked superframes from the tape, per polarization.

    Returns a list of dicts with the symbols of each superframe from its first
    symbol and the tape beat that holds each symbol.
    """
    found = []
    current = None
    for index, sym_beat in enumerate(tape):
        tag = sym_beat.tag
        lanes = sym_beat.lanes
        order = [(lane - tag.head_lane) % lanes for lane in range(lanes)]
        valid = sorted((lane for lane in range(lanes) if (tag.lane_valid >> lane) & 1),
                       key=lambda lane: order[lane])
        if not tag.sync:
            current = None
            continue
        for lane in valid:
            if tag.sf_start and lane == tag.sf_lane:
                current = {"symbols": [[], []], "beats": []}
                found.append(current)
            if current is None:
                continue
            for pol in range(2):
                current["symbols"][pol].append(complex(sym_beat.i[pol, lane], sym_beat.q[pol, lane]))
            current["beats"].append(index)
    length = settings.m * settings.p
    return [item for item in found if len(item["beats"]) == length]


def payload_spots(beats, lanes):
    """(beat number, lane) of every payload symbol of a superframe's output beats, in order."""
    return [(number, lane) for number, entry in enumerate(beats)
            for lane in range(lanes) if (entry.llr_beat.tuser.lane_valid >> lane) & 1]


def payload_llrs(beats, spots):
    """LLRs of the payload symbols at spots, stacked as (polarization, symbol, bit)."""
    return np.stack([beats[number].llr_beat.llr[:, lane, :] for number, lane in spots], axis=1)


def delivered_superframes(received, lanes):
    """Whole superframes seen on m_axis: payload LLRs and the cycle of the first beat."""
    return [{"llr": payload_llrs(beats, payload_spots(beats, lanes)), "cycle": beats[0].cycle,
             "start": beats[0].llr_beat.tuser.sf_start} for beats in whole_superframes(received)]


def sync_starts():
    """Tape beats that frame sync tagged as superframe starts."""
    return [index for index, sym_beat in enumerate(TAPE) if sym_beat.tag.sync and sym_beat.tag.sf_start]


def latency_limit(settings):
    """Latency budget of a set, (K+1)·P/15 + 200 cycles."""
    return (settings.k + 1) * settings.p / 15.0 + LATENCY_SLACK


def channel_superframes(output):
    starts = np.flatnonzero(output.positions == 0)
    length = output.config.p * output.config.m
    return [start for start in starts if start + length <= len(output.positions)]


def match_superframe(bits_by_pol, output, starts, payload_from, settings):
    """Channel superframe whose data bits best agree with the hard decisions."""
    layout = frame.FrameLayout(settings.p, settings.m)
    data = layout.kinds()[payload_from:] == frame.KIND_DATA
    best = None
    for start in starts:
        span = slice(start + payload_from, start + settings.m * settings.p)
        wrong = 0
        for pol in range(2):
            wrong += np.count_nonzero(bits_by_pol[pol][data] != output.labels[pol][span][data])
        if best is None or wrong < best[1]:
            best = (start, wrong)
    return best[0]


# =============================================================================
# Base test
# =============================================================================
class CarrierTest(TrafficTest):
    """A rotated channel with laser phase noise, locked on the centre tap."""

    frame = Settings(format=2, p=32, m=32, k=2, pn_var=pn_var_at(1e-4))
    snr_db = 14.0
    linewidth = 1e-4
    symbols = 22_000
    ready_fraction = 1.0
    backpressure = False
    min_superframes = 6
    measure = True
    check_latency = True
    drain_cycles = 1200

    def start_of_simulation_phase(self):
        TAPE.clear()
        self.saved_store = chain_module.StoreModel
        chain_module.StoreModel = RecordingStore

    def final_phase(self):
        chain_module.StoreModel = self.saved_store

    def controls(self):
        return default_controls(n0_default=n0_at(self.snr_db))

    def channel_config(self):
        config = super().channel_config()
        config.linewidth_ts = self.linewidth
        config.jones = ROTATION
        return config

    def ready_pattern(self):
        return always_ready()

    async def load_rotation(self):
        inverse = ROTATION.conj().T
        for output in range(2):
            for source in range(2):
                value = inverse[output, source] * TAP_ONE
                await self.write_tap(output, source, CENTRE_TAP, int(round(value.real)), int(round(value.imag)))

    async def wait_beats(self, count):
        while len(self.env.input.accepted) < count:
            await RisingEdge(self.dut.clk)

    def beat_of_symbol(self, symbol):
        """Input beat that holds channel symbol s at the symbol centre."""
        config = self.traffic_output.config
        step = channel.TX_OVERSAMPLE / channel.ADC_SAMPLES_PER_SYMBOL * (1.0 + config.ppm * 1e-6)
        sample = (channel.TX_OVERSAMPLE * symbol - config.timing_offset * channel.TX_OVERSAMPLE) / step
        return int(sample) // (2 * self.lanes)

    async def run_phase(self):
        self.raise_objection()
        await self.begin(self.controls())
        await self.load_rotation()
        self.traffic_output = channel.generate(self.channel_config())
        await self.traffic()
        await self.after_traffic()
        self.drop_objection()

    async def traffic(self):
        await self.stream(self.traffic_output.beats)

    async def after_traffic(self):
        self.sync_status = await self.read("SYNC_STATUS")

    # -------------------------------------------------------------------------
    # Live writes at a chosen point of the stream
    # -------------------------------------------------------------------------
    def beats_before(self, cycle):
        return sum(1 for accepted_cycle, _ in self.env.input.accepted if accepted_cycle < cycle)

    async def commit_at_beat(self, settings, at_beat=None):
        """Program a set, write COMMIT once at_beat input beats are taken, and return the write's first access cycle."""
        await self.program(settings)
        if at_beat is not None:
            await self.wait_beats(at_beat)
        cycle = await self.timed_write("COMMIT", 1)
        self.note_commit(settings)
        return cycle

    async def live_commit(self, settings, at_beat=None):
        """Commit during traffic; the model takes it where frame sync starts counting."""
        cycle = await self.commit_at_beat(settings, at_beat)
        record = {"settings": settings}
        first_counted = cycle + COMMIT_COUNT_DELAY - FRONT_LATENCY
        while self.env.counter.count <= first_counted:
            await RisingEdge(self.dut.clk)
        self.env.scoreboard.markers.append(Marker("commit", self.beats_before(first_counted), record))
        return cycle, record

    async def live_n0(self, value, pilot_delay=55):
        """Write N0_DEFAULT during traffic, taken by pilots of beats from the write on."""
        cycle = await self.timed_write("N0_DEFAULT", value)
        self.live_controls = replace(self.live_controls, n0_default=value)
        self.env.scoreboard.markers.append(
            Marker("controls", self.beats_before(cycle - pilot_delay), replace(self.live_controls)))
        return cycle

    # -------------------------------------------------------------------------
    # Accuracy and latency against the twin
    # -------------------------------------------------------------------------
    def check_phase(self):
        super().check_phase()
        assert self.sync_status & 0x3 == 2, f"SYNC_STATUS {self.sync_status:#x} at the end, expected lock"
        if self.measure:
            self.measure_against_twin()

    def compared_piece(self, piece):
        return True

    def run_twin(self, stream, known, reference, twin_settings, positions, compared):
        return [twin.recover(stream[pol], known, reference[pol], 0, twin_settings) for pol in range(2)]

    def measure_against_twin(self):
        settings = self.frame.with_recip()
        output = self.traffic_output
        starts = channel_superframes(output)
        per_dim = demap.BITS_PER_DIM[settings.format]
        length = settings.m * settings.p
        layout = frame.FrameLayout(settings.p, settings.m)
        kinds = layout.kinds()
        codes = [layout.known_codes(pol) for pol in range(2)]

        # twin over the locked symbol stream
        pieces = tape_superframes(TAPE, settings)
        assert pieces, "no whole locked superframe reached the store in the model"
        stream = [np.concatenate([np.array(piece["symbols"][pol]) for piece in pieces]) for pol in range(2)]
        positions = np.concatenate([np.arange(length)] * len(pieces))
        known = kinds[positions] != frame.KIND_DATA
        twin_settings = twin.CarrierSettings(
            fmt=settings.format, p=settings.p, k=settings.k, em_iter=settings.em_iter, em_cand=settings.em_cand,
            ma_len=settings.ma_len, pn_var=settings.pn_var / 2**32, n0=float(self.live_controls.n0_default))
        reference = [np.array([frame.known_point_exact(int(code)) if code >= 0 else 0j
                               for code in codes[pol][positions]]) for pol in range(2)]
        compared = [self.compared_piece(piece) for piece in pieces]
        twin_llr = self.run_twin(stream, known, reference, twin_settings, positions, np.repeat(compared, length))

        # twin superframes by channel superframe
        twin_by_start = {}
        for number, piece in enumerate(pieces):
            span = slice(number * length, (number + 1) * length)
            if not compared[number]:
                continue
            if not all(twin_llr[pol]["valid"][span].all() for pol in range(2)):
                continue
            llr = [twin_llr[pol]["llr"][span][64:] for pol in range(2)]
            hard = [(item < 0).astype(int) for item in llr]
            start = match_superframe(hard, output, starts, 64, settings)
            twin_by_start[start] = (llr, piece)

        # delivered superframes by channel superframe
        delivered = delivered_superframes(self.env.output.received, self.lanes)
        assert delivered, "no whole superframe delivered"
        fixed_all, twin_all, fixed_soft, twin_soft, labels_all = [], [], [], [], []
        latencies = []
        for item in delivered:
            llr = item["llr"][:, :, :2 * per_dim]
            assert llr.shape[1] == length - 64, f"superframe of {llr.shape[1]} payload symbols"
            hard = [(llr[pol] < 0).astype(int) for pol in range(2)]
            start = match_superframe(hard, output, starts, 64, settings)
            if start not in twin_by_start:
                continue
            twin_llr_sf, piece = twin_by_start[start]
            data = kinds[64:] == frame.KIND_DATA
            for pol in range(2):
                labels = output.labels[pol][start + 64:start + length][data]
                fixed_all.append(llr[pol][data])
                fixed_soft.append(demap.llr_nats(llr[pol][data]))
                twin_all.append(twin_llr_sf[pol][data])
                twin_soft.append(twin_llr_sf[pol][data])
                labels_all.append(labels)
            input_beat = piece["beats"][64]
            latencies.append(item["cycle"] - self.env.input.accepted[input_beat][0])

        assert labels_all, "no delivered superframe is covered by the twin"
        self.compared_superframes = len(labels_all) // 2
        labels = np.concatenate(labels_all)
        fixed_ber = metrics.ber(np.concatenate(fixed_all), labels)
        twin_ber = metrics.ber(np.concatenate(twin_all), labels)
        fixed_gmi = metrics.gmi(np.concatenate(fixed_soft), labels)
        twin_gmi = metrics.gmi(np.concatenate(twin_soft), labels)
        budget = latency_limit(settings)
        self.logger.info(
            f"{len(labels_all) // 2} superframes, {labels.shape[0]} data symbols: BER {fixed_ber:.4g} "
            f"against twin {twin_ber:.4g}, GMI {fixed_gmi:.4f} against {twin_gmi:.4f}; "
            f"latency {min(latencies)} to {max(latencies)} cycles, budget {budget:.1f}")
        assert fixed_ber <= BER_MARGIN * twin_ber, f"BER {fixed_ber:.4g} over {BER_MARGIN} x twin {twin_ber:.4g}"
        assert abs(fixed_gmi - twin_gmi) <= GMI_MARGIN, f"GMI {fixed_gmi:.4f} against twin {twin_gmi:.4f}"
        if self.check_latency:
            assert max(latencies) <= budget, f"latency {max(latencies)} cycles over {budget:.1f}"


# =============================================================================
# End to end, one format each
# =============================================================================
@pyuvm.test()
class EndToEnd64Qam(CarrierTest):
    """64-QAM at 14 dB and 1e-4, P = 32 and K = 2."""

    seed = 201


@pyuvm.test()
class EndToEndQpsk(CarrierTest):
    seed = 202
    frame = Settings(format=0, p=32, m=32, k=2, pn_var=pn_var_at(1e-4))
    snr_db = 8.0


@pyuvm.test()
class EndToEnd16Qam(CarrierTest):
    seed = 203
    frame = Settings(format=1, p=32, m=32, k=2, pn_var=pn_var_at(1e-4))
    snr_db = 14.0


@pyuvm.test()
class EndToEnd256Qam(CarrierTest):
    seed = 204
    frame = Settings(format=3, p=32, m=32, k=2, pn_var=pn_var_at(1e-5))
    snr_db = 24.0
    linewidth = 1e-5


@pyuvm.test()
class MovingAverage31(CarrierTest):
    seed = 205
    frame = Settings(format=2, p=32, m=32, k=2, ma_len=31, pn_var=pn_var_at(1e-4))


# =============================================================================
# FEC backpressure
# =============================================================================
class ReadyTest(CarrierTest):
    backpressure = True
    check_latency = False
    min_superframes = 3
    expect_cut = None

    async def after_traffic(self):
        await super().after_traffic()
        self.discard_count = await self.read("DISCARD_COUNT")
        self.irq_status = await self.read("IRQ_STATUS")
        assert await self.read("LOF_COUNT") == 0, "lock lost under backpressure"

    def check_phase(self):
        super().check_phase()
        cuts = sum(1 for item in self.env.output.received
                   if item is not None and item.llr_beat.tuser.discard)
        self.logger.info(f"{cuts} cut superframes, DISCARD_COUNT {self.discard_count}")
        assert self.discard_count == cuts, f"DISCARD_COUNT {self.discard_count}, {cuts} discard beats seen"
        assert bool(self.irq_status & (1 << 3)) == (cuts > 0), f"IRQ_STATUS {self.irq_status:#x}"
        if self.expect_cut is not None:
            assert (cuts > 0) == self.expect_cut, f"{cuts} cuts"


@pyuvm.test()
class ReadyOneCycle(ReadyTest):
    """One-cycle drops every 97 cycles are absorbed by the idle cycle in sixteen."""

    seed = 211
    expect_cut = False

    def ready_pattern(self):
        return burst_ready(97, 1)


@pyuvm.test()
class ReadyFifteenCycles(ReadyTest):
    seed = 212

    def ready_pattern(self):
        return burst_ready(300, 15, offset=100)


def pause_after_output(test, delay, length):
    """tready low for length cycles, delay cycles after the first output beat."""
    first = None
    while True:
        received = [item for item in test.env.output.received if item is not None]
        if first is None and received:
            first = received[0].cycle
        now = test.env.counter.count
        yield first is not None and first + delay <= now < first + delay + length


@pyuvm.test()
class ReadySeveralSuperframes(ReadyTest):
    """tready low for three superframes from mid-superframe."""

    seed = 213
    expect_cut = True
    symbols = 28_000

    def ready_pattern(self):
        return pause_after_output(self, 150, 3 * 1024 // 15 + 40)


@pyuvm.test()
class ReadyMidSuperframe(ReadyTest):
    """A 40-cycle drop in the middle of a superframe cuts it."""

    seed = 214
    expect_cut = True

    def ready_pattern(self):
        return pause_after_output(self, 180, 40)


# =============================================================================
# Settings changes during traffic
# =============================================================================
@pyuvm.test()
class KFallAndRiseNearSuperframe(CarrierTest):
    """K falls from 4 to 1 with the commit within 10 cycles of a superframe start, then rises."""

    seed = 221
    frame = Settings(format=2, p=32, m=32, k=4, pn_var=pn_var_at(1e-4))
    symbols = 40_000
    measure = False

    async def traffic(self):
        self.send(self.traffic_output.beats)
        starts = channel_superframes(self.traffic_output)

        # first commit, in lock, aimed a few cycles before the input beat of a superframe start
        target = self.beat_of_symbol(int(starts[13]))
        self.first_commit, _ = await self.live_commit(replace(self.frame, k=1), at_beat=target - 6)

        # second commit once the first epoch has flipped and left the output
        target = self.beat_of_symbol(int(starts[25]) + 500)
        await self.wait_beats(target)
        await self.live_commit(replace(self.frame, k=4))
        await self.run_until_sent(self.drain_cycles)

    async def after_traffic(self):
        await super().after_traffic()
        assert await self.read("COMMIT_ACCEPT_COUNT") == 3, "three accepted commits expected"

    def check_phase(self):
        super().check_phase()
        # the superframe start that frame sync tagged, against the commit's first access cycle
        nearest = min(sync_starts(), key=lambda index: abs(self.env.input.accepted[index][0] - self.first_commit))
        gap = self.env.input.accepted[nearest][0] - self.first_commit
        self.logger.info(f"first commit {gap} cycles before a superframe start")
        assert abs(gap) <= 10, f"commit {gap} cycles from the nearest superframe start"
        flips = [event for event in self.env.scoreboard.chain.sync.events if event.kind == "epoch_flip"]
        assert len(flips) >= 3, f"{len(flips)} epoch flips in the model"


@pyuvm.test()
class NoiseChanges(CarrierTest):
    """Two N0_DEFAULT changes in mid-superframe while records wait in the store."""

    seed = 231
    symbols = 44_000
    measure = False

    async def traffic(self):
        self.send(self.traffic_output.beats)
        starts = channel_superframes(self.traffic_output)

        # the second change waits while the first is pending
        for number, snr in ((12, 12.0), (16, 16.0)):
            await self.wait_beats(self.beat_of_symbol(int(starts[number]) + 512))
            await self.live_n0(n0_at(snr))
        await self.run_until_sent(self.drain_cycles)


@pyuvm.test()
class LossOfFrameRelock(CarrierTest):
    """Loss of frame at P = 16 and K = 4, with LLRs after relock against the model."""

    seed = 241
    frame = Settings(format=2, p=16, m=64, k=4, pn_var=pn_var_at(1e-4))
    symbols = 36_000
    min_superframes = 4
    measure = False
    backpressure = True

    def channel_config(self):
        config = super().channel_config()
        config.frame_offset = 0
        # lock comes near superframe 9, after the settings hold-off
        config.scrambled_trainings = (13, 14, 15)
        return config

    async def after_traffic(self):
        await super().after_traffic()
        assert await self.read("LOF_COUNT") == 1, "one loss of frame expected"

    def check_phase(self):
        super().check_phase()
        kinds = [event.kind for event in self.env.scoreboard.chain.sync.events]
        assert kinds.count("lof") == 1 and kinds.count("lock") == 2, kinds
        delivered = delivered_superframes(self.env.output.received, self.lanes)
        # superframes of the second lock follow the last cut
        last_cut = max((number for number, item in enumerate(self.env.output.received)
                        if item is not None and item.llr_beat.tuser.discard), default=None)
        assert last_cut is not None, "the superframe in flight at the loss of frame was not cut"
        after = [item for item in delivered if item["cycle"] > self.env.output.received[last_cut].cycle]
        assert after, "no whole superframe after relock"


# =============================================================================
# Reduced build
# =============================================================================
@pyuvm.test()
class ReducedBuildTransitions(CarrierTest):
    """At LANES = 4 a transition past the store is refused and the largest accepted one runs."""

    seed = 251
    frame = Settings(format=2, p=110, m=10, k=2, pn_var=pn_var_at(1e-4))
    symbols = 30_000
    measure = False
    min_superframes = 4

    async def traffic(self):
        assert self.lanes == 4, f"this test needs the LANES = 4 build, not {self.lanes}"
        assert regs.largest_span(self.lanes) == 221
        self.send(self.traffic_output.beats)
        starts = channel_superframes(self.traffic_output)

        # X = max(2·111, 110 + 111) = 222 is one past the span
        await self.wait_beats(self.beat_of_symbol(int(starts[12]) + 300))
        await self.live_commit(replace(self.frame, p=111))
        await self.cycles(40)
        self.refused_error = await self.read("COMMIT_ERROR")

        # K from 2 to 1 at P = 110 gives X = 110 + 110 = 220, the largest with P kept
        await self.live_commit(replace(self.frame, k=1))
        await self.run_until_sent(self.drain_cycles)

    async def after_traffic(self):
        await super().after_traffic()
        assert self.refused_error & (1 << 7), f"COMMIT_ERROR {self.refused_error:#x}, capacity bit expected"
        assert await self.read("COMMIT_REFUSE_COUNT") == 1
