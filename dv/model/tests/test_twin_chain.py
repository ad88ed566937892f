# =============================================================================
# test_twin_chain.py : double-precision twin against truth and bit-true units
# =============================================================================
from dataclasses import replace

import numpy as np
import pytest

from pkdmodel import accuracy, channel, demap, twin, twin_chain
from pkdmodel.beat import Settings, SymBeat, lanes_in_order
from pkdmodel.chain import Chain, Controls
from pkdmodel.cond import CondControls, InputCond
from pkdmodel.freq import FreqRec
from pkdmodel.mimo import MimoEq, centre_spike
from pkdmodel.sync import SyncControls
from pkdmodel.timing import STEP_NOMINAL, TimingRec

P = 32
M = 32
K = 2
PHASE_TO_RAD = 2.0 * np.pi / 65536.0


def channel_config(fmt=2, symbols=16_000, lanes=16, seed=11, **changes):
    config = channel.ChannelConfig(fmt=fmt, p=P, m=M, symbols=symbols, seed=seed, timing_offset=15.0 / 16.0,
                                   lanes=lanes, jones=accuracy.ROTATION, frame_offset=313)
    return replace(config, **changes)


def twin_config(fmt=2, lanes=16, snr_db=14.0, linewidth=1e-4, **changes):
    taps = np.zeros((2, 2, twin_chain.TAPS), dtype=complex)
    for (out, source, tap), (real, imag) in accuracy.rotation_taps().items():
        taps[out, source, tap] = complex(real, imag) / twin_chain.TAP_ONE
    config = twin_chain.TwinConfig(lanes=lanes, fmt=fmt, p=P, m=M, k=K, pn_var=2.0 * np.pi * linewidth,
                                   n0=float(accuracy.n0_register(snr_db)), taps=taps)
    return replace(config, **changes)


def stream_of(beats, lanes):
    """Symbols or T/2 samples of a list of lane beats in stream order, [pol, ...]."""
    parts = []
    for item in beats:
        order = lanes_in_order(item.head_lane, item.lane_valid, lanes)
        parts.append(item.i[:, order] + 1j * item.q[:, order])
    return np.concatenate(parts, axis=1)


def front_models(output, lanes, controls=None):
    """Bit-true conditioning, timing and equalizer outputs of every beat."""
    controls = controls or CondControls()
    cond = InputCond(lanes)
    timing = TimingRec(lanes)
    mimo = MimoEq(lanes)
    tap_i, tap_q = centre_spike()
    for (out, source, tap), (real, imag) in accuracy.rotation_taps().items():
        tap_i[out, source, tap] = real
        tap_q[out, source, tap] = imag
    mimo.load(tap_i, tap_q)
    conditioned, halves, symbols = [], [], []
    for in_beat in output.beats:
        cond_beat = cond.step(in_beat, controls)
        half_beat = timing.step(cond_beat, STEP_NOMINAL)
        conditioned.append(cond_beat.i + 1j * cond_beat.q)
        halves.append(half_beat)
        symbols.append(mimo.step(half_beat))
    half_stream = []
    for item in halves:
        order = lanes_in_order(item.head_lane, item.lane_valid, lanes)
        pairs = item.i[:, order, :] + 1j * item.q[:, order, :]
        half_stream.append(pairs.reshape(2, -1))
    return np.concatenate(conditioned, axis=1), np.concatenate(half_stream, axis=1), stream_of(symbols, lanes)


# =============================================================================
# Clean channel
# =============================================================================
# Without channel noise the front end leaves an error vector about 30 dB below
# the signal (ADC rounding and cubic interpolation at 32/15 samples per
# symbol), so 256-QAM keeps a few errors and is held to a BER of 1e-3.
@pytest.mark.parametrize("fmt", [0, 1, 2, 3])
def test_clean_channel_recovers_every_bit(fmt):
    output = channel.generate(channel_config(fmt=fmt, symbols=20_000))
    config = twin_config(fmt=fmt, snr_db=30.0, linewidth=1e-5)
    result = twin_chain.run(twin_chain.samples_from_beats(output.beats), config)
    assert len(result.locks) == 1, result.locks
    assert result.locks[0].hypothesis == 0
    superframes = result.superframes()
    assert len(superframes) >= 8, f"{len(superframes)} superframes"

    width = 2 * twin.BITS_PER_DIM[fmt]
    data = superframes[0]["kinds"] == 0
    starts = np.flatnonzero(output.positions == 0)
    errors = bits = 0
    for item in superframes:
        hard = [(item["llr"][pol][data] < 0).astype(int) for pol in range(2)]
        start = accuracy.channel_start(hard, output.labels, starts, data, P * M)
        for pol in range(2):
            truth = output.labels[pol][start + 64:start + P * M][data][:, :width]
            errors += np.count_nonzero(hard[pol] != truth)
            bits += truth.size
    if fmt == 3:
        assert errors <= 1e-3 * bits, f"{errors} errors in {bits} bits"
    else:
        assert errors == 0, f"{errors} errors in {bits} bits"


def test_clean_channel_reduced_lanes():
    output = channel.generate(channel_config(fmt=2, symbols=16_000, lanes=4))
    result = twin_chain.run(twin_chain.samples_from_beats(output.beats), twin_config(lanes=4, snr_db=30.0))
    assert len(result.locks) == 1 and len(result.superframes()) >= 4
    pairs, covered, _ = accuracy.pair_superframes(
        [np.stack([np.where(item["llr"][pol] < 0, -1, 1) for pol in range(2)]) for item in result.superframes()],
        result, output, twin_config(lanes=4), 1.0)
    assert len(covered) == len(result.superframes())
    assert accuracy.paired(pairs).twin_ber == 0.0


# =============================================================================
# Stages against the bit-true units
# =============================================================================
def test_conditioning_within_rounding():
    output = channel.generate(channel_config(symbols=40_000, snr_db=20.0, iq_gain=(0.1, -0.08),
                                             iq_phase=(0.05, -0.04), dc=(3 + 2j, -2 + 1j)))
    conditioned, _, _ = front_models(output, 16)
    samples = twin_chain.samples_from_beats(output.beats)
    exact = twin_chain.condition(samples, 16, twin_chain.ConditionSettings())

    # the DC mean settles within about 1,500 beats at the default shift
    settled = slice(50_000, None)
    error = conditioned[:, settled] - exact[:, settled]
    worst = max(np.abs(error.real).max(), np.abs(error.imag).max())
    rms = np.sqrt(np.mean(np.abs(error) ** 2) / 2.0)
    assert worst <= 1.0, f"largest difference {worst:.3f}"
    assert rms <= 0.5, f"RMS difference {rms:.3f} per component"


def test_farrow_within_rounding():
    output = channel.generate(channel_config(symbols=8_000, snr_db=20.0))
    conditioned, halves, _ = front_models(output, 16)
    positions = twin_chain.timing_positions(conditioned.shape[1], STEP_NOMINAL)
    exact = twin_chain.interpolate(conditioned, positions)
    count = min(exact.shape[1], halves.shape[1])
    error = halves[:, :count] - exact[:, :count]
    worst = max(np.abs(error.real).max(), np.abs(error.imag).max())
    assert worst <= 1.0, f"largest difference {worst:.3f}"


def test_equalizer_within_rounding():
    output = channel.generate(channel_config(symbols=8_000, snr_db=20.0))
    _, halves, symbols = front_models(output, 16)
    exact = twin_chain.equalize(halves, twin_config().tap_set())
    count = min(exact.shape[1], symbols.shape[1])
    error = symbols[:, :count] - exact[:, :count]
    worst = max(np.abs(error.real).max(), np.abs(error.imag).max())
    # one rounding of the sum, half up
    assert worst <= 0.5 + 1e-9, f"largest difference {worst:.6f}"


@pytest.mark.parametrize("swap, conjugate", [(False, False), (True, False), (False, True), (True, True)])
def test_frame_sync_locks_where_the_model_does(swap, conjugate):
    # the loaded taps undo the rotation, so the equalizer outputs carry the swap
    jones = np.conj(accuracy.ROTATION) if conjugate else accuracy.ROTATION
    if swap:
        jones = jones @ np.array([[0, 1], [1, 0]])
    output = channel.generate(channel_config(symbols=14_000, snr_db=16.0, jones=jones, conjugate=conjugate))
    settings = Settings(format=2, p=P, m=M, k=K)
    chain = Chain(16, settings, Controls(cond=CondControls(), sync=SyncControls()))
    for (out, source, tap), (real, imag) in accuracy.rotation_taps().items():
        chain.write_tap(out, source, tap, real, imag)
    chain.run(output.beats)
    locks = [event for event in chain.sync.events if event.kind == "lock"]
    assert len(locks) == 1

    result = twin_chain.run(twin_chain.samples_from_beats(output.beats), twin_config())
    assert len(result.locks) == 1
    assert result.locks[0].start == locks[0].symbol
    assert result.locks[0].hypothesis == locks[0].detail["hypothesis"] == swap + 2 * conjugate


def test_loss_of_frame_and_relock_where_the_model_does():
    output = channel.generate(channel_config(symbols=24_000, snr_db=16.0, scrambled_trainings=(13, 14, 15)))
    chain = Chain(16, Settings(format=2, p=P, m=M, k=K), Controls(cond=CondControls(), sync=SyncControls()))
    for (out, source, tap), (real, imag) in accuracy.rotation_taps().items():
        chain.write_tap(out, source, tap, real, imag)
    chain.run(output.beats)
    model_locks = [event.symbol for event in chain.sync.events if event.kind == "lock"]
    assert len(model_locks) == 2

    result = twin_chain.run(twin_chain.samples_from_beats(output.beats), twin_config())
    assert [lock.start for lock in result.locks] == model_locks
    # the third missed training ends the first generation
    assert result.locks[0].stop < result.locks[1].start


def test_derotation_within_rounding():
    rng = np.random.default_rng(5)
    lanes = 16
    freq = FreqRec(lanes)
    step = 0x0123
    heads, received, derotated = 0, [], []
    for _ in range(300):
        count = int(rng.integers(14, 17))
        order = [(heads + index) % lanes for index in range(count)]
        real = np.zeros((2, lanes), dtype=np.int64)
        imag = np.zeros((2, lanes), dtype=np.int64)
        real[:, order] = rng.integers(-700, 700, (2, count))
        imag[:, order] = rng.integers(-700, 700, (2, count))
        valid = sum(1 << lane for lane in order)
        sym_beat = SymBeat(real, imag, valid, heads)
        out, _ = freq.step(sym_beat, step)
        received.append(real[:, order] + 1j * imag[:, order])
        derotated.append(out.i[:, order] + 1j * out.q[:, order])
        heads = (heads + count) % lanes
    received = np.concatenate(received, axis=1)
    derotated = np.concatenate(derotated, axis=1)
    exact = received * np.exp(-1j * twin_chain.nco_phase(received.shape[1], step))[None, :]
    # the sine table is read at the centre of bins of 16 phase codes, within
    # pi/4096 rad, and each part is rounded once
    bound = np.sqrt(0.5) + np.abs(received) * (np.pi / 4096.0 + 2.0**-14)
    excess = np.abs(derotated - exact) - bound
    assert excess.max() <= 1e-9, f"difference {excess.max():.4f} over its bound"


def test_smoothed_pilot_phases_within_a_hundredth_radian():
    """The bit-true Kalman records against the twin's windows on the same pilot phases."""
    output = channel.generate(channel_config(symbols=20_000, snr_db=12.0, linewidth_ts=1e-4))
    settings = Settings(format=2, p=P, m=M, k=K, pn_var=accuracy.pn_var_register(1e-4))
    n0 = accuracy.n0_register(12.0)
    chain = Chain(16, settings, Controls(cond=CondControls(), sync=SyncControls(), n0_default=n0),
                  keep_trace=True)
    for (out, source, tap), (real, imag) in accuracy.rotation_taps().items():
        chain.write_tap(out, source, tap, real, imag)
    chain.run(output.beats)
    pilots = chain.trace.pilots
    records = chain.trace.records
    assert len(records) > 300

    carrier = twin.CarrierSettings(fmt=2, p=P, k=K, pn_var=settings.pn_var / 2**32, n0=float(n0))
    worst = 0.0
    first_block = pilots[0].block_seq
    for pol, name in enumerate(("x", "y")):
        phases = np.array([(item.phase_x, item.phase_y)[pol] for item in pilots], dtype=float)
        phases = twin.wrap(phases * PHASE_TO_RAD)
        forward, delta = twin.kalman_windows(phases, carrier)
        for record in records:
            window = (record.block_seq - first_block) % 1024 - (K - 1)
            mean = getattr(record, f"mean_{name}") * PHASE_TO_RAD
            smoothed = mean + ((getattr(record, f"delta_{name}") + 0x8000) % 0x10000 - 0x8000) * PHASE_TO_RAD
            worst = max(worst, abs(twin.wrap(mean - forward[window])),
                        abs(twin.wrap(smoothed - forward[window] - delta[window])))
    assert worst <= 0.01, f"largest difference {worst:.4f} rad"


# =============================================================================
# Whole chain
# =============================================================================
def test_decisions_agree_with_the_bit_true_chain():
    """Where the twin is sure of a bit, the bit-true chain decides it the same way."""
    point = accuracy.Point(2, 14.0, 1e-4)
    output = channel.generate(channel_config(symbols=16_000, snr_db=point.snr_db, linewidth_ts=point.linewidth))
    settings = Settings(format=2, p=P, m=M, k=K, pn_var=accuracy.pn_var_register(point.linewidth))
    chain = Chain(16, settings, Controls(cond=CondControls(), sync=SyncControls(),
                                         n0_default=accuracy.n0_register(point.snr_db)))
    for (out, source, tap), (real, imag) in accuracy.rotation_taps().items():
        chain.write_tap(out, source, tap, real, imag)
    chain.run(output.beats)
    delivered = [accuracy.payload_llrs(item.beats) for item in chain.finished_superframes() if item.complete]
    config = twin_config(snr_db=point.snr_db, linewidth=point.linewidth)
    result = twin_chain.run(twin_chain.samples_from_beats(output.beats), config)
    pairs, covered, _ = accuracy.pair_superframes(delivered, result, output, config, demap.LLR_STEP_NATS)
    assert len(covered) >= 4
    fixed = np.concatenate([item[0] for item in pairs])
    exact = np.concatenate([item[1] for item in pairs])
    sure = np.abs(exact) >= 1.0
    disagree = np.count_nonzero(np.sign(fixed[sure]) != np.sign(exact[sure]))
    assert disagree <= 1e-4 * sure.sum(), f"{disagree} of {sure.sum()} sure bits decided otherwise"


def test_comparison_detects_a_worse_chain():
    """A twin given an N0 four times too large, taken as the block, fails both targets."""
    point = accuracy.Point(2, 14.0, 1e-4)
    output = channel.generate(channel_config(symbols=30_000, snr_db=point.snr_db, linewidth_ts=point.linewidth))
    samples = twin_chain.samples_from_beats(output.beats)
    config = twin_config(snr_db=point.snr_db, linewidth=point.linewidth)
    reference = twin_chain.run(samples, config)
    worse_config = replace(config, n0=4.0 * config.n0)
    worse = twin_chain.run(samples, worse_config)
    payloads = [np.stack([np.round(np.clip(item["llr"][pol] * 2.0, -15, 15)) for pol in range(2)])
                for item in worse.superframes()]
    pairs, _, _ = accuracy.pair_superframes(payloads, reference, output, config, demap.LLR_STEP_NATS)
    result = accuracy.paired(pairs)
    failures = result.failures(point, min_superframes=10)
    assert any("BER" in text and "over" in text for text in failures), result.summary()
    assert any(text.startswith("GMI") for text in failures), result.summary()

    # the same comparison of the twin with itself passes
    same = [np.stack([np.round(np.clip(item["llr"][pol] * 2.0, -15, 15)) for pol in range(2)])
            for item in reference.superframes()]
    pairs, _, _ = accuracy.pair_superframes(same, reference, output, config, demap.LLR_STEP_NATS)
    assert not accuracy.paired(pairs).failures(point, min_superframes=10)
