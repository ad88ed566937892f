# =============================================================================
# test_accuracy.py : BER and GMI of the block against the twin
# =============================================================================
# The twin takes the input beats that the block accepted, so both see the same
# samples and noise. Its superframes and the delivered ones are paired by the
# channel superframe that each decodes to.
import numpy as np
import pyuvm

from top.rx_env import TrafficTest, always_ready, default_controls, whole_superframes
from pkdmodel import accuracy, channel, demap, twin_chain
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
# 64-QAM grid
# =============================================================================
@pyuvm.test()
class Qam64Snr12Linewidth1e5(AccuracyTest):
    """64-QAM at 12 dB and Δν·Ts = 1e-5."""

    seed = 301
    point = accuracy.Point(2, 12.0, 1e-5)


@pyuvm.test()
class Qam64Snr14Linewidth1e5(AccuracyTest):
    """64-QAM at 14 dB and Δν·Ts = 1e-5."""

    seed = 302
    point = accuracy.Point(2, 14.0, 1e-5)


@pyuvm.test()
class Qam64Snr16Linewidth1e5(AccuracyTest):
    """64-QAM at 16 dB and Δν·Ts = 1e-5."""

    seed = 303
    point = accuracy.Point(2, 16.0, 1e-5)


@pyuvm.test()
class Qam64Snr12Linewidth5e5(AccuracyTest):
    """64-QAM at 12 dB and Δν·Ts = 5e-5."""

    seed = 304
    point = accuracy.Point(2, 12.0, 5e-5)


@pyuvm.test()
class Qam64Snr14Linewidth5e5(AccuracyTest):
    """64-QAM at 14 dB and Δν·Ts = 5e-5."""

    seed = 305
    point = accuracy.Point(2, 14.0, 5e-5)


@pyuvm.test()
class Qam64Snr16Linewidth5e5(AccuracyTest):
    """64-QAM at 16 dB and Δν·Ts = 5e-5."""

    seed = 306
    point = accuracy.Point(2, 16.0, 5e-5)


@pyuvm.test()
class Qam64Snr12Linewidth1e4(AccuracyTest):
    """64-QAM at 12 dB and Δν·Ts = 1e-4."""

    seed = 307
    point = accuracy.Point(2, 12.0, 1e-4)


@pyuvm.test()
class Qam64Snr14Linewidth1e4(AccuracyTest):
    """64-QAM at 14 dB and Δν·Ts = 1e-4."""

    seed = 308
    point = accuracy.Point(2, 14.0, 1e-4)


@pyuvm.test()
class Qam64Snr16Linewidth1e4(AccuracyTest):
    """64-QAM at 16 dB and Δν·Ts = 1e-4."""

    seed = 309
    point = accuracy.Point(2, 16.0, 1e-4)


# =============================================================================
# Other formats
# =============================================================================
@pyuvm.test()
class QpskSnr8Linewidth1e4(AccuracyTest):
    """QPSK at 8 dB and Δν·Ts = 1e-4."""

    seed = 310
    point = accuracy.Point(0, 8.0, 1e-4)


@pyuvm.test()
class Qam16Snr14Linewidth1e4(AccuracyTest):
    """16-QAM at 14 dB and Δν·Ts = 1e-4."""

    seed = 311
    point = accuracy.Point(1, 14.0, 1e-4)


@pyuvm.test()
class Qam256Snr24Linewidth1e5(AccuracyTest):
    """256-QAM at 24 dB and Δν·Ts = 1e-5."""

    seed = 312
    point = accuracy.Point(3, 24.0, 1e-5)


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
