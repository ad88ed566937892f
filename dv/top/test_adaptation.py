# =============================================================================
# test_adaptation.py : equalizer adaptation at the top level
# =============================================================================
from dataclasses import replace

import numpy as np
import pyuvm

from top.rx_env import Marker, TrafficTest, always_ready, default_controls
from top.test_carrier import (BER_MARGIN, GMI_MARGIN, TAPE, CarrierTest, channel_superframes, delivered_superframes,
                              match_superframe, tape_superframes)
from top.top_settings import n0_at, pn_var_at
from pkdmodel import chain as chain_module
from pkdmodel import channel, demap, frame, metrics, twin, twin_eq
from pkdmodel.beat import Settings
from pkdmodel.eq_adapt import CMA, DD, EQ_BLOCK_RESET, EQ_DD_RESET, EQ_STEP_RESET, RDE, inverse_rows
from pkdmodel.phase_out import PhaseOutModel
from pkdmodel.store import StoreModel, beat_symbols

# The sequencer is not used, so the modes are forced through EQ_CTRL. The
# training rule is left off because frame sync's same-training pulse is not
# part of the chain model.
SING_CORRELATION_ONLY = 1 | (8 << 4) | (128 << 8)
# DD starts from the RDE taps, so the first superframes in DD are left out of
# the accuracy figures.
DD_SETTLE_SUPERFRAMES = 8
BEST_SCALES = np.arange(0.3, 1.51, 0.05)


def step_word(cma=4, rde=5, dd=7, pilot_gain=0):
    return cma | (rde << 8) | (dd << 16) | (pilot_gain << 24)


# =============================================================================
# Base test
# =============================================================================
class AdaptationTest(TrafficTest):
    """A random rotation acquired from the centre spike, CMA and then RDE.

    The input stops while EQ_CTRL changes, so the model can take every
    control change between the same two beats as the block.
    """

    frame = Settings(format=2, p=32, m=32, k=2, pn_var=pn_var_at(1e-4))
    snr_db = 14.0
    linewidth = 1e-4
    cma_symbols = 14_000
    rde_symbols = 20_000
    eq_step = step_word(cma=4, rde=5)
    ready_fraction = 1.0
    backpressure = False
    min_superframes = 8
    drain_cycles = 1200
    sop_rate = 0.0
    sop_start = 0

    @property
    def max_cycles(self):
        per_beat = 15 if self.lanes == 16 else 3.75
        return int((self.cma_symbols + self.rde_symbols + self.extra_symbols()) / per_beat) + 30_000

    def extra_symbols(self):
        return 0

    def controls(self):
        return default_controls(n0_default=n0_at(self.snr_db))

    def channel_config(self):
        # drawn once, because the frame offset comes from the test's generator
        if getattr(self, "drawn_config", None) is not None:
            return replace(self.drawn_config)
        config = super().channel_config()
        config.symbols = self.cma_symbols + self.rde_symbols + self.extra_symbols()
        config.linewidth_ts = self.linewidth
        # drawn apart from the channel's own generator, so that the twin's
        # channel without the rotation keeps the same data and noise
        config.jones = channel.random_jones(np.random.default_rng([self.seed, 3]))
        config.sop_rate = self.sop_rate
        config.sop_start = self.sop_start
        self.drawn_config = replace(config)
        return config

    def ready_pattern(self):
        return always_ready()

    async def eq_write(self, name, value):
        """Write an adaptation register while the input is idle and give the model the same control."""
        await self.drain_input()
        await self.write(name, value)
        cycle = self.env.counter.count
        ports = {"EQ_CTRL": [("eq_ctrl", value)], "EQ_STEP": [("eq_step", value)], "EQ_BLOCK": [("eq_block", value)],
                 "EQ_SING": [("eq_sing", value)],
                 # pkd_eq_adapt sees TRACK_SHIFT and SETTLE of EQ_DD, and phase output its REF_SCALE
                 "EQ_DD": [("eq_dd_track", (value >> 8) & 0x1F), ("eq_dd_settle", (value >> 16) & 0xFF)]}[name]
        for port, field in ports:
            self.env.scoreboard.markers.append(
                Marker("model", len(self.env.input.accepted),
                       lambda chain, when=cycle, what=port, word=field: chain.eq_control(when, what, word)))
        await self.cycles(4)

    def beat_of(self, symbols):
        per_beat = 2 * self.lanes * 15.0 / 32.0
        return int(symbols / per_beat)

    async def run_phase(self):
        self.raise_objection()
        await self.begin(self.controls())
        self.env.scoreboard.markers.append(Marker("model", 0, lambda chain: chain.enable_adaptation()))
        self.traffic_output = channel.generate(self.channel_config())
        beats = self.traffic_output.beats
        first = self.beat_of(self.cma_symbols)
        second = self.beat_of(self.cma_symbols + self.rde_symbols)

        await self.eq_write("EQ_SING", SING_CORRELATION_ONLY)
        await self.eq_write("EQ_STEP", self.eq_step)
        await self.eq_write("EQ_CTRL", CMA)
        await self.stream(beats[:first], drain=False)
        await self.eq_write("EQ_CTRL", RDE)
        await self.stream(beats[first:second], drain=False)
        await self.after_rde(beats[second:])
        await self.cycles(self.drain_cycles)
        self.sync_status = await self.read("SYNC_STATUS")
        self.eq_status = await self.read("EQ_STATUS")
        self.drop_objection()

    async def after_rde(self, beats):
        if beats:
            await self.stream(beats, drain=False)

    def check_phase(self):
        super().check_phase()
        assert self.sync_status & 0x3 == 2, f"SYNC_STATUS {self.sync_status:#x} at the end, expected lock"
        self.check_status()

    def check_status(self):
        model = self.env.scoreboard.chain
        model.adapt.advance(model.last_cycle + 100)
        model_status = model.eq_status()
        updates = self.eq_status >> 16
        self.logger.info(f"EQ_STATUS {self.eq_status:#010x}, model {model_status:#010x}; "
                         f"{len(self.env.scoreboard.chain.adapt.sing_pulses)} singularity restarts in the model")
        assert updates > 0, "no adaptation update counted"
        assert self.eq_status == model_status, f"EQ_STATUS {self.eq_status:#010x}, model {model_status:#010x}"


# =============================================================================
# Acquisition from the centre spike
# =============================================================================
@pyuvm.test()
class AdaptationLock64Qam(AdaptationTest):
    """64-QAM at 14 dB and 1e-4, P = 32, K = 2: lock with every LLR as the model gives it."""

    seed = 701


# =============================================================================
# Decision-directed tracking
# =============================================================================
class RecordingStore(StoreModel):
    """Store that keeps the derotated beats that reach it, for the twin."""

    tape = []

    def beat(self, sym_beat):
        RecordingStore.tape.append(sym_beat)
        super().beat(sym_beat)


@pyuvm.test()
class DecisionDirectedTracking(AdaptationTest):
    """DD and pilot LMS after lock while the polarization turns, against the twin.

    The chain model does not time the DD terms, which come from the store's
    release, so the LLRs are not compared with it. BER and GMI of the
    superframes sent in DD are compared with a twin whose equalizer runs DD
    and pilot LMS in double precision with the test's step settings, on the
    bit-true front end's T/2 samples of the same channel. It starts at the
    switch to DD from the inverse of the channel's rotation at the centre tap,
    in place of its own CMA and RDE, and takes each error without the loop
    delay of the store. That comparison holds the targets. A second twin,
    given the channel without the rotation and the centre spike, tracks the
    polarization perfectly, and its figures are logged for information. Only
    superframes that start at least eight superframes after the switch to DD
    are counted.
    """

    seed = 711
    compare_output = False
    dd_symbols = 40_000
    sop_rate = 3e-5

    # The reset values are set for LANES = 16, which forms a quarter of the DD
    # terms per symbol of LANES = 4. LANES = 4 keeps the steps of its own study.
    @property
    def eq_step(self):
        if self.lanes == 16:
            return EQ_STEP_RESET
        return step_word(cma=4, rde=5, dd=9, pilot_gain=2)

    @property
    def eq_dd(self):
        if self.lanes == 16:
            return EQ_DD_RESET
        return 12 | (8 << 8) | (10 << 16)

    def extra_symbols(self):
        return self.dd_symbols

    @property
    def sop_start_symbol(self):
        return self.cma_symbols + self.rde_symbols

    def channel_config(self):
        config = super().channel_config()
        config.sop_start = self.sop_start_symbol
        return config

    async def after_rde(self, beats):
        await self.eq_write("EQ_DD", self.eq_dd)
        await self.eq_write("EQ_CTRL", DD)
        self.status_at_dd = await self.read("EQ_STATUS")
        await self.stream(beats, drain=False)

    def check_status(self):
        assert self.eq_status & 0x3 == DD, f"EQ_STATUS {self.eq_status:#010x}, expected mode DD"
        dd_updates = ((self.eq_status >> 16) - (self.status_at_dd >> 16)) & 0xFFFF
        self.logger.info(f"{dd_updates} updates in DD")
        assert dd_updates > 0, "no update counted in DD"

    def check_phase(self):
        TrafficTest.check_phase(self)
        assert self.sync_status & 0x3 == 2, f"SYNC_STATUS {self.sync_status:#x} at the end, expected lock"
        self.check_status()
        self.measure_against_twin()

    def twin_tape(self):
        config = self.channel_config()
        config.jones = np.eye(2)
        config.sop_rate = 0.0
        genie = channel.generate(config)
        saved = chain_module.StoreModel
        RecordingStore.tape = []
        chain_module.StoreModel = RecordingStore
        try:
            model = chain_module.Chain(self.lanes, self.initial_settings, replace(self.initial_controls))
            model.commit(self.frame.with_recip())
            model.set_controls(self.controls())
            model.run(genie.beats)
        finally:
            chain_module.StoreModel = saved
        return genie, RecordingStore.tape

    def twin_settings(self, settings):
        return twin.CarrierSettings(
            fmt=settings.format, p=settings.p, k=settings.k, em_iter=settings.em_iter, em_cand=settings.em_cand,
            ma_len=settings.ma_len, pn_var=settings.pn_var / 2**32, n0=float(self.controls().n0_default))

    def recover_superframe(self, symbols, settings):
        """Twin LLRs and valid mask of one superframe's payload, per polarization."""
        length = settings.m * settings.p
        layout = frame.FrameLayout(settings.p, settings.m)
        known = layout.kinds() != frame.KIND_DATA
        llr = []
        for pol in range(2):
            reference = np.array([frame.known_point_exact(int(code)) if code >= 0 else 0j
                                  for code in layout.known_codes(pol)[:length]])
            result = twin.recover(np.asarray(symbols[pol]), known, reference, 0, self.twin_settings(settings))
            llr.append((result["llr"][64:], result["valid"][64:]))
        return llr

    def perfect_twin(self, settings, starts):
        """Twin on the channel without the rotation, through the bit-true front end and the centre spike."""
        genie, tape = self.twin_tape()
        pieces = tape_superframes(tape, settings)
        assert pieces, "no whole locked superframe in the twin's input"
        by_start = {}
        for piece in pieces:
            llr = self.recover_superframe(piece["symbols"], settings)
            hard = [(item[0] < 0).astype(int) for item in llr]
            by_start[match_superframe(hard, genie, starts, 64, settings)] = llr
        return by_start

    def adaptive_twin(self, settings, dd_starts):
        """Twin with DD and pilot LMS of its own from the DD switch on."""
        output = self.traffic_output
        length = settings.m * settings.p
        stream = twin_eq.t2_stream(chain_module.front_half_beats(output.beats, self.lanes))
        tap_i, tap_q = inverse_rows(self.drawn_config.jones)
        taps = tap_i + 1j * tap_q
        offset = twin_eq.symbol_offset(twin_eq.equalize(taps, twin_eq.regressors(stream, 0, 4000)), output.tx_exact)
        dd = twin_eq.DdSettings(dd_shift=(self.eq_step >> 16) & 0x1F, pilot_gain=(self.eq_step >> 24) & 0x3,
                                track_shift=(self.eq_dd >> 8) & 0x1F, ref_scale=self.eq_dd & 0x3F,
                                settle=(self.eq_dd >> 16) & 0xFF,
                                block=EQ_BLOCK_RESET + 1, lanes=self.lanes)
        model = twin_eq.AdaptiveTwin(stream, taps, self.twin_settings(settings), dd, output, offset)
        first = self.sop_start_symbol - offset
        last = min(stream.shape[1] // 2 - 8, len(output.positions) - offset - 1)
        outputs = model.run(first, last)
        self.logger.info(f"adaptive twin: outputs {offset:+d} symbols from the channel, {model.updates} DD updates")
        by_start = {}
        for start in dd_starts:
            if start - offset + length <= last:
                by_start[start] = self.recover_superframe(outputs[:, start - offset:start - offset + length], settings)
        return by_start

    def compare(self, label, by_start, delivered, dd_starts, settings):
        """BER and GMI of the delivered DD superframes against one twin."""
        output = self.traffic_output
        length = settings.m * settings.p
        data = frame.FrameLayout(settings.p, settings.m).kinds()[64:] == frame.KIND_DATA
        fixed, twin_llr, labels_all, trend = [], [], [], []
        for start, llr in delivered:
            if start not in dd_starts or start not in by_start:
                continue
            for pol in range(2):
                reference, valid = by_start[start][pol]
                chosen = data & valid
                fixed.append(demap.llr_nats(llr[pol][chosen]))
                twin_llr.append(reference[chosen])
                labels_all.append(output.labels[pol][start + 64:start + length][chosen])
            trend.append((metrics.ber(np.concatenate(fixed[-2:]), np.concatenate(labels_all[-2:])),
                          metrics.ber(np.concatenate(twin_llr[-2:]), np.concatenate(labels_all[-2:]))))
        assert len(labels_all) >= 2 * 16, f"only {len(labels_all) // 2} settled superframes in DD matched the {label}"
        labels = np.concatenate(labels_all)
        figures = (metrics.ber(np.concatenate(fixed), labels), metrics.ber(np.concatenate(twin_llr), labels),
                   metrics.gmi(np.concatenate(fixed), labels), metrics.gmi(np.concatenate(twin_llr), labels))
        self.logger.info(f"DD tracking at {self.sop_rate:g} rad per symbol against the {label}: "
                         f"{len(labels_all) // 2} superframes, BER {figures[0]:.4g} against {figures[1]:.4g}, "
                         f"GMI {figures[2]:.4f} against {figures[3]:.4f}")
        self.logger.info(f"BER by superframe, block against the {label}: "
                         + ", ".join(f"{ours:.3f}/{theirs:.3f}" for ours, theirs in trend))
        # GMI at the LLR scale that suits each set best, which tells a wrong N0 from a lower SNR
        best = [max((metrics.gmi(scale * np.concatenate(llrs), labels), scale) for scale in BEST_SCALES)
                for llrs in (fixed, twin_llr)]
        self.logger.info(f"GMI at the best LLR scale, block {best[0][0]:.4f} at x{best[0][1]:.2f} against the "
                         f"{label} {best[1][0]:.4f} at x{best[1][1]:.2f} (information only)")
        return figures

    def measure_against_twin(self):
        settings = self.frame.with_recip()
        output = self.traffic_output
        per_dim = demap.BITS_PER_DIM[settings.format]
        starts = channel_superframes(output)
        settled = self.sop_start_symbol + DD_SETTLE_SUPERFRAMES * settings.m * settings.p
        dd_starts = [start for start in starts if start >= settled]
        delivered = []
        for item in delivered_superframes(self.env.output.received, self.lanes):
            llr = item["llr"][:, :, :2 * per_dim]
            hard = [(llr[pol] < 0).astype(int) for pol in range(2)]
            delivered.append((match_superframe(hard, output, starts, 64, settings), llr))

        # the perfectly equalized twin is logged only, because it has no LMS misadjustment
        self.compare("perfectly equalized twin", self.perfect_twin(settings, starts), delivered, dd_starts, settings)
        fixed_ber, twin_ber, fixed_gmi, twin_gmi = self.compare(
            "adaptive twin", self.adaptive_twin(settings, dd_starts), delivered, dd_starts, settings)
        misses = []
        if not fixed_ber <= BER_MARGIN * twin_ber:
            misses.append(f"BER {fixed_ber:.4g} over {BER_MARGIN} x twin {twin_ber:.4g}")
        if not abs(fixed_gmi - twin_gmi) <= GMI_MARGIN:
            misses.append(f"GMI {fixed_gmi:.4f} against twin {twin_gmi:.4f}")
        assert not misses, f"against the adaptive twin: {'; '.join(misses)}"


@pyuvm.test()
class DecisionDirectedStill(DecisionDirectedTracking):
    """DD and pilot LMS after lock with the polarization held still, against the same twins."""

    sop_rate = 0.0


# =============================================================================
# DD terms of the store's row regressors
# =============================================================================
DD_ROWS = []


class RowRecordingPhaseOut(PhaseOutModel):
    """Phase output that notes the tag of every row it releases, with the input beat it came in."""

    def row(self, em_row, banks):
        out = super().row(em_row, banks)
        for phase_row in out:
            DD_ROWS.append((len(TAPE) - 1, phase_row.tag))
        return out


def row_key(gen, block, offset):
    return gen, block, offset


def rows_with_regressor(tape, lanes):
    """Regressor validity of every row formed from the taped beats, by its lane 0 symbol.

    A beat gives the regressor of its lane λ, the grid lane when it holds a
    grid point and lane LANES - 1 otherwise, when that lane is valid. The
    regressor symbol of a row is its grid point, or its lane LANES - 1 symbol
    when it holds none, and the row's regressor is valid only when that symbol
    was its beat's lane λ.
    """
    rows = {}
    current = None
    for sym_beat in tape:
        tag = sym_beat.tag
        if tag is None or not tag.sync:
            current = None
            continue
        regressor_lane = tag.grid_lane if tag.grid else lanes - 1
        has_regressor = bool((tag.lane_valid >> regressor_lane) & 1)
        symbols = beat_symbols(sym_beat, lanes)
        for lane in sorted(symbols, key=lambda item: (item - tag.head_lane) % lanes):
            symbol = symbols[lane]
            if lane == 0:
                key = row_key(symbol.gen, symbol.block, symbol.offset)
                assert key not in rows, f"row {key} formed twice"
                current = {"grid": None, "given": set()}
                rows[key] = current
            if current is None:
                continue
            if symbol.grid:
                current["grid"] = lane
            if has_regressor and lane == regressor_lane:
                current["given"].add(lane)
    return {key: (lanes - 1 if row["grid"] is None else row["grid"]) in row["given"] for key, row in rows.items()}


@pyuvm.test()
class DecisionDirectedRowTerms(CarrierTest):
    """DD with one term a block: UPDATES rises by the rows that leave with a valid regressor.

    The input stops while the registers are read, so every row that can
    leave has left and the count is exact. Rows without a grid point whose
    lane LANES - 1 came in a beat whose grid point is in the next row carry no
    regressor and give no term. The LLRs are not compared, because the chain
    model does not time the DD terms, and only the beats that reach the store
    are taken from it. The model's row release is the same either way.
    """

    seed = 721
    snr_db = 24.0
    linewidth = 1e-5
    frame = Settings(format=2, p=32, m=32, k=2, pn_var=pn_var_at(1e-5))
    symbols = 19_000
    dd_from_symbol = 14_000
    dd_symbols = 3_000
    quiet_cycles = 400
    compare_output = False
    measure = False
    min_superframes = 0

    # Superframes start on stream symbol 513, which puts every grid point of
    # P = 32 in a low lane (4 at LANES = 16, 0 at LANES = 4), so that a beat
    # that wraps from lane LANES - 1 can hold it.
    first_start = 513

    def channel_config(self):
        config = super().channel_config()
        config.frame_offset = self.frame.length - self.first_start
        return config

    def start_of_simulation_phase(self):
        super().start_of_simulation_phase()
        DD_ROWS.clear()
        self.saved_phase_out = chain_module.PhaseOutModel
        chain_module.PhaseOutModel = RowRecordingPhaseOut

    def final_phase(self):
        super().final_phase()
        chain_module.PhaseOutModel = self.saved_phase_out

    async def quiet_updates(self):
        await self.env.input.wait_sent()
        await self.cycles(self.quiet_cycles)
        status = await self.read("EQ_STATUS")
        return status, len(self.env.input.accepted)

    async def traffic(self):
        beats = self.traffic_output.beats
        first = self.beat_of_symbol(self.dd_from_symbol)
        second = self.beat_of_symbol(self.dd_from_symbol + self.dd_symbols)
        self.send(beats[:first])
        await self.env.input.wait_sent()
        await self.cycles(self.quiet_cycles)
        sync_status = await self.read("SYNC_STATUS")
        assert sync_status & 0x3 == 2, f"SYNC_STATUS {sync_status:#x} before DD, expected lock"
        await self.write("EQ_BLOCK", 0)
        await self.write("EQ_CTRL", DD)
        self.before, self.first_beat = await self.quiet_updates()
        self.send(beats[first:second])
        self.after, self.second_beat = await self.quiet_updates()
        self.send(beats[second:])
        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)

    async def after_traffic(self):
        await super().after_traffic()
        self.lof_count = await self.read("LOF_COUNT")

    def check_phase(self):
        super().check_phase()
        assert self.lof_count == 0, f"LOF_COUNT {self.lof_count}"
        assert self.before & 0x3 == DD and self.after & 0x3 == DD, (
            f"EQ_STATUS {self.before:#x} and {self.after:#x}, mode is not DD")
        self.env.scoreboard.run_model()
        valid = rows_with_regressor(TAPE, self.lanes)
        left = [tag for index, tag in DD_ROWS if self.first_beat <= index < self.second_beat]
        keys = [row_key(tag.gen, tag.block_seq, tag.block_ofs) for tag in left]
        missing = [key for key in keys if key not in valid]
        assert not missing, f"{len(missing)} released rows not formed from the taped beats, first {missing[0]}"
        expected = sum(valid[key] for key in keys)
        updates = ((self.after >> 16) - (self.before >> 16)) & 0xFFFF
        self.logger.info(f"{len(keys)} rows left phase output between the reads, {expected} with a valid "
                         f"regressor; UPDATES rose by {updates}")
        grid_lanes = sorted({sym_beat.tag.grid_lane for sym_beat in TAPE if sym_beat.tag.sync and sym_beat.tag.grid})
        self.logger.info(f"grid points in lanes {grid_lanes}")
        assert expected < len(keys), "every row had a valid regressor, so the case does not occur"
        assert updates == expected, f"UPDATES rose by {updates}, {expected} rows with a valid regressor"
