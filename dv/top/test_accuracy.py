# =============================================================================
# test_accuracy.py : BER and GMI of the block against the twin
# =============================================================================
# The twin takes the input beats that the block accepted, so both see the same
# samples and noise. Its superframes and the delivered ones are paired by the
# channel superframe that each decodes to.
import numpy as np
import pyuvm

from top.rx_env import TrafficTest, always_ready, default_controls, whole_superframes
from top.top_settings import results_dir, signed
from pkdmodel import accuracy, channel, demap, regs, twin_chain
from pkdmodel.beat import Settings
from pkdmodel.mimo import centre_spike

P = 32
M = 32
K = 2
GRID_SYMBOLS = 40_960


# =============================================================================
# Base test
# =============================================================================
class AccuracyTest(TrafficTest):
    """One point of the accuracy grid, locked on taps that undo a fixed rotation."""

    point = accuracy.Point(2, 14.0, 1e-4)
    symbols = GRID_SYMBOLS
    min_compared = accuracy.MIN_SUPERFRAMES
    ready_fraction = 1.0
    backpressure = False
    min_superframes = accuracy.MIN_SUPERFRAMES
    drain_cycles = 1200

    @property
    def frame(self):
        return Settings(format=self.point.fmt, p=P, m=M, k=K, pn_var=accuracy.pn_var_register(self.point.linewidth))

    @property
    def snr_db(self):
        return self.point.snr_db

    @property
    def max_cycles(self):
        return self.symbols + 20_000

    def channel_config(self):
        config = super().channel_config()
        config.linewidth_ts = self.point.linewidth
        config.jones = accuracy.ROTATION
        return config

    def ready_pattern(self):
        return always_ready()

    async def run_phase(self):
        self.raise_objection()
        await self.begin(default_controls(n0_default=accuracy.n0_register(self.point.snr_db)))
        self.tap_i, self.tap_q = centre_spike()
        for (output, source, tap), (real, imag) in accuracy.rotation_taps().items():
            await self.write_tap(output, source, tap, real, imag)
            self.tap_i[output, source, tap] = real
            self.tap_q[output, source, tap] = imag
        self.traffic_output = channel.generate(self.channel_config())
        await self.stream(self.traffic_output.beats)
        self.sync_status = await self.read("SYNC_STATUS")
        self.drop_objection()

    def check_phase(self):
        super().check_phase()
        assert self.sync_status & 0x3 == 2, f"SYNC_STATUS {self.sync_status:#x} at the end, expected lock"
        result = self.measure()
        self.logger.info(f"accuracy {type(self).__name__} LANES={self.lanes}: {result.summary()}")
        failures = result.failures(self.point, self.min_compared)
        assert not failures, "; ".join(failures)

    # -------------------------------------------------------------------------
    # Twin
    # -------------------------------------------------------------------------
    def twin_config(self):
        settings = self.frame.with_recip()
        controls = self.live_controls
        return twin_chain.TwinConfig(
            lanes=self.lanes, fmt=settings.format, p=settings.p, m=settings.m, k=settings.k,
            em_iter=settings.em_iter, em_cand=settings.em_cand, ma_len=settings.ma_len, eq_taps=settings.eq_taps,
            pn_var=settings.pn_var / 2**32, n0=float(controls.n0_default), tim_step=controls.tim_step,
            freq_step=controls.freq_step, taps=twin_chain.taps_from_registers(self.tap_i, self.tap_q),
            condition=twin_chain.ConditionSettings(
                enable=controls.cond.enable, dc_shift=controls.cond.dc_shift, iq_shift=controls.cond.iq_shift,
                agc_shift=controls.cond.agc_shift, agc_target=controls.cond.agc_target),
            sync=twin_chain.SyncSettings(
                enable=controls.sync.enable, threshold=controls.sync.threshold, confirm=controls.sync.confirm,
                miss_limit=controls.sync.miss_limit),
        )

    def measure(self):
        config = self.twin_config()
        samples = twin_chain.samples_from_beats([in_beat for _, in_beat in self.env.input.accepted])
        result = twin_chain.run(samples, config)
        assert result.locks, "the twin never locked"
        delivered = [accuracy.payload_llrs([entry.llr_beat for entry in beats])
                     for beats in whole_superframes(self.env.output.received)]
        assert delivered, "no whole superframe delivered"
        pairs, covered, unpaired = accuracy.pair_superframes(delivered, result, self.traffic_output, config,
                                                             demap.LLR_STEP_NATS)
        self.logger.info(f"{len(delivered)} superframes delivered, {len(result.superframes())} from the twin, "
                         f"{len(covered)} paired, unpaired (index, channel start) {unpaired}")

        # the twin's frame sync against the model that every LLR of the block matched
        model_locks = [event.symbol for event in self.env.scoreboard.chain.sync.events if event.kind == "lock"]
        assert [lock.start for lock in result.locks] == model_locks, (
            f"twin locks at {[lock.start for lock in result.locks]}, model at {model_locks}")
        assert pairs, "no delivered superframe is covered by the twin"
        return accuracy.paired(pairs)


# =============================================================================
# Grid
# =============================================================================
FORMAT_TITLES = ("QPSK", "16-QAM", "64-QAM", "256-QAM")


def point_text(point):
    mantissa, exponent = f"{point.linewidth:.0e}".split("e")
    return f"{FORMAT_TITLES[point.fmt]} at {point.snr_db:g} dB and Δν·Ts = {mantissa}e{int(exponent)}"


# pyuvm registers a test in the module that applies its decorator, so the
# case builders stay in the test modules.
def add_case(name, base, doc, **fields):
    fields.update({"__doc__": doc, "__module__": __name__})
    globals()[name] = pyuvm.test()(type(name, (base,), fields))


# seeds 301 to 312 in the order of the model's grid
for _seed, _point in enumerate(accuracy.GRID, start=301):
    add_case(_point.name, AccuracyTest, f"{point_text(_point)}.", seed=_seed, point=_point)


# =============================================================================
# Short point for every test run
# =============================================================================
@pyuvm.test()
class Qam64Snr14Linewidth1e4Short(AccuracyTest):
    """64-QAM at 14 dB and Δν·Ts = 1e-4 over about eight compared superframes."""

    seed = 313
    point = accuracy.Point(2, 14.0, 1e-4)
    symbols = 20_480
    min_compared = 6
    min_superframes = 6


# =============================================================================
# Product configuration from reset
# =============================================================================
LOCK_LIMIT_SYMBOLS = 100_000
POLL_CYCLES = 256
STATUS_READS = ("TIM_STATUS", "FREQ_STATUS", "ALIAS_STATUS", "N0_ESTIMATE", "ACQ_RESTART_COUNT", "ALIAS_FIX_COUNT")
QUEUE_BEATS = 512


class ResetAccuracyTest(TrafficTest):
    """One point from reset in the product configuration, against the acquiring twin.

    Software commits the frame settings, writes MON_CTRL (N0 feedback), EQ_DD
    (TRACK_SHIFT 8, SETTLE 0) and SEQ_CTRL.ENABLE, and nothing else. The channel carries the
    point's own rotation, sampling phase, carrier offset and symbol-rate offset.
    """

    reset_point = accuracy.RESET_POINTS[7]
    eq_dd = accuracy.EQ_DD_PRODUCT
    superframes_after_lock = 24
    min_compared = accuracy.MIN_SUPERFRAMES
    compare_output = False
    ready_fraction = 1.0
    backpressure = False
    min_superframes = 0
    drain_cycles = 1500

    @property
    def point(self):
        return self.reset_point.point

    @property
    def seed(self):
        return self.reset_point.seed

    @property
    def frame(self):
        return Settings(format=self.point.fmt, p=P, m=M, k=K, pn_var=accuracy.pn_var_register(self.point.linewidth))

    @property
    def channel_symbols(self):
        return LOCK_LIMIT_SYMBOLS + (self.superframes_after_lock + 4) * P * M

    @property
    def max_cycles(self):
        return int(self.channel_symbols / (15.0 * self.lanes / 16.0)) + 40_000

    def ready_pattern(self):
        return always_ready()

    def channel_config(self):
        return accuracy.reset_channel(self.reset_point, self.lanes, self.channel_symbols, P, M)

    def symbols_in(self, beats):
        ppm = self.channel_config().ppm
        return beats * 2 * self.lanes * (1.0 + ppm * 1e-6) / channel.ADC_SAMPLES_PER_SYMBOL

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        self.env.registers.apb.log.setLevel("WARNING")
        await self.write("MON_CTRL", accuracy.MON_CTRL_PRODUCT)
        if self.eq_dd is not None:
            await self.write("EQ_DD", self.eq_dd)
        await self.write("SEQ_CTRL", 1)
        self.traffic_output = channel.generate(self.channel_config())
        self.lock_beats = None
        self.states = []
        beats = self.traffic_output.beats
        source = self.env.input.source
        sent = 0
        stop = LOCK_LIMIT_SYMBOLS + P * M
        while sent < len(beats):
            if source.count() < QUEUE_BEATS:
                chunk = beats[sent:sent + QUEUE_BEATS]
                self.send(chunk)
                sent += len(chunk)
            status = await self.read("SEQ_STATUS")
            accepted = len(self.env.input.accepted)
            if not self.states or self.states[-1][0] != status & 0x7:
                self.states.append((status & 0x7, round(self.symbols_in(accepted))))
            if self.lock_beats is None and status & 0x7 == regs.SEQ_LOCKED:
                self.lock_beats = accepted
                stop = self.symbols_in(accepted) + (self.superframes_after_lock + 2) * P * M
            if self.symbols_in(accepted) >= stop:
                break
            await self.cycles(POLL_CYCLES)
        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)
        self.final_status = await self.read("SEQ_STATUS")
        self.final = {name: await self.read(name) for name in STATUS_READS}
        self.final_taps = await self.read_taps()
        self.drop_objection()

    async def read_taps(self):
        """The 60 taps [output, input, tap] in units of 1.0."""
        taps = np.zeros((2, 2, 15), dtype=complex)
        for output in range(2):
            for source in range(2):
                for tap in range(15):
                    await self.write("TAP_INDEX", (output << 5) | (source << 4) | tap)
                    word = await self.read("TAP_DATA")
                    taps[output, source, tap] = complex(signed(word, 16), signed(word >> 16, 16))
        return taps / 16384.0

    def check_phase(self):
        super().check_phase()
        self.logger.info(f"states (state, symbol) {self.states}")
        delivered = [accuracy.payload_llrs([entry.llr_beat for entry in beats])
                     for beats in whole_superframes(self.env.output.received)]
        samples = twin_chain.samples_from_beats([in_beat for _, in_beat in self.env.input.accepted])
        lock_symbol = self.symbols_in(self.lock_beats) if self.lock_beats is not None else -1.0
        self.save(samples, delivered, lock_symbol)
        assert self.lock_beats is not None, f"LOCKED not reached, states {self.states}"
        assert lock_symbol <= LOCK_LIMIT_SYMBOLS, f"LOCKED first read at symbol {lock_symbol:.0f}"
        assert self.final_status & 0x7 == regs.SEQ_LOCKED, f"SEQ_STATUS {self.final_status:#x} at the end"
        assert delivered, "no whole superframe delivered"
        genie = channel.generate(accuracy.genie_channel(self.channel_config()))
        same, perfect, acquired, text = accuracy.against_twins(
            delivered, samples, self.traffic_output, genie, self.point, self.lanes, demap.LLR_STEP_NATS,
            self.acquiring_config())
        self.logger.info(f"block LOCKED at symbol {lock_symbol:.0f}; {text}")
        self.logger.info(f"twin states {[(entry['state'], entry['symbol']) for entry in acquired.state_log]}")
        self.log_stages(acquired)
        if perfect is not None:
            self.logger.info(f"accuracy {self.reset_point.name} LANES={self.lanes} against the perfectly "
                             f"equalized twin: {perfect.summary()}")
        assert same is not None, "no delivered superframe is covered by the acquiring twin"
        self.logger.info(f"accuracy {self.reset_point.name} LANES={self.lanes} against the acquiring twin: "
                         f"{same.summary()}")
        failures = same.failures(self.point, self.min_compared)
        assert not failures, "; ".join(failures)

    def acquiring_config(self):
        """The twin's settings, with EQ_DD as the test wrote it."""
        return accuracy.acquiring_config(self.point, self.lanes, P, M, K, eq_dd=self.eq_dd)

    def log_stages(self, acquired):
        """Loop states of the block at the end of the run beside the twin's."""
        final = self.final
        integral = final["TIM_STATUS"] >> 16
        step = final["FREQ_STATUS"] & 0xFFFFFF
        estimates = acquired.n0_estimates
        self.logger.info(
            f"timing integral {signed(integral, 16)} LSB, twin {acquired.integrator / 2**16:.1f}; "
            f"NCO step {signed(step, 24)}, twin {acquired.freq * 2**24 / (2 * np.pi):.0f}; "
            f"N0 estimate {final['N0_ESTIMATE'] & 0xFFFFFF}, twin {estimates[-1][2] if estimates else None}; "
            f"restarts {final['ACQ_RESTART_COUNT']}, twin {acquired.restarts}; alias fixes "
            f"{final['ALIAS_FIX_COUNT']}, twin {len([e for e in acquired.state_log if e['reason'] == 'alias fix'])}")
        for name, taps in (("block", self.final_taps), ("twin", acquired.taps / 16384.0)):
            centre = np.abs(taps[:, :, 7])
            spread = np.sqrt(np.sum(np.abs(taps) ** 2, axis=2) - np.abs(taps[:, :, 7]) ** 2)
            self.logger.info(f"{name} taps: centre magnitudes {np.round(centre, 3).tolist()}, "
                             f"energy off the centre {np.round(spread, 3).tolist()}")

    def save(self, samples, delivered, lock_symbol):
        """Input samples and delivered LLRs, so that the twin can be run again without the simulation."""
        np.savez_compressed(
            results_dir() / f"{type(self).__name__}.npz", samples=samples,
            delivered=np.stack(delivered) if delivered else np.zeros(0), lock_symbol=lock_symbol,
            lanes=self.lanes, seed=self.seed, symbols=self.channel_symbols, taps=self.final_taps,
            point=np.array([self.point.fmt, self.point.snr_db, self.point.linewidth]),
            eq_dd=-1 if self.eq_dd is None else self.eq_dd,
            status=np.array([self.final[name] for name in STATUS_READS]))


for _reset_point in accuracy.RESET_POINTS:
    add_case(_reset_point.name, ResetAccuracyTest, f"{_reset_point.name[5:]} from reset in the product configuration.",
             reset_point=_reset_point)


@pyuvm.test()
class ResetQam64Snr14Linewidth1e4Short(ResetAccuracyTest):
    """64-QAM at 14 dB and 1e-4 from reset over a short run after lock."""

    reset_point = accuracy.ResetPoint(accuracy.Point(2, 14.0, 1e-4), 480)
    superframes_after_lock = 8
    min_compared = 6
