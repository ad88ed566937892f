# =============================================================================
# test_accuracy.py : bit-true chain against the twin from samples
# =============================================================================
# Both models take the same 8-bit input beats of a rotated channel with laser
# phase noise and AWGN. The bit-true chain gives the LLRs that the top-level
# tests require of the RTL, so this grid predicts the top-level accuracy runs
# on loaded taps. make test runs three points of the grid and make accuracy all
# twelve. The bit-true chain model has no timed DD path, so the runs from reset
# check the acquiring twin against the channel instead.
import os

import numpy as np
import pytest

from pkdmodel import accuracy, channel, demap, twin_acq, twin_chain
from pkdmodel.beat import Settings
from pkdmodel.chain import Chain, Controls
from pkdmodel.cond import CondControls
from pkdmodel.sync import SyncControls

LANES = 16
P = 32
M = 32
K = 2
SYMBOLS = 34_000
SEED = 7
POINTS = accuracy.GRID
if os.environ.get("PKD_ACCURACY_GRID") != "full":
    POINTS = [point for point in accuracy.GRID if point.name in
              ("Qam64Snr12Linewidth1e5", "Qam64Snr14Linewidth1e4", "QpskSnr8Linewidth1e4")]


def run_point(point, symbols=SYMBOLS, seed=SEED):
    """Bit-true chain and twin over one channel; returns the paired result."""
    config = channel.ChannelConfig(
        fmt=point.fmt, p=P, m=M, symbols=symbols, seed=seed, snr_db=point.snr_db,
        linewidth_ts=point.linewidth, jones=accuracy.ROTATION, timing_offset=15.0 / 16.0, lanes=LANES,
        frame_offset=int(np.random.default_rng(seed).integers(0, P * M)),
    )
    output = channel.generate(config)
    settings = Settings(format=point.fmt, p=P, m=M, k=K, pn_var=accuracy.pn_var_register(point.linewidth))
    controls = Controls(cond=CondControls(), sync=SyncControls(), n0_default=accuracy.n0_register(point.snr_db))

    chain = Chain(LANES, settings, controls)
    for (out, source, tap), (real, imag) in accuracy.rotation_taps().items():
        chain.write_tap(out, source, tap, real, imag)
    chain.run(output.beats)
    delivered = [accuracy.payload_llrs(item.beats) for item in chain.finished_superframes()
                 if item.complete and not item.discarded]

    twin_config = twin_chain.TwinConfig(
        lanes=LANES, fmt=point.fmt, p=P, m=M, k=K, em_iter=settings.em_iter, em_cand=settings.em_cand,
        ma_len=settings.ma_len, eq_taps=settings.eq_taps, pn_var=settings.pn_var / 2**32,
        n0=float(controls.n0_default), tim_step=controls.tim_step, freq_step=controls.freq_step,
        taps=twin_chain.taps_from_registers(chain.tap_i, chain.tap_q),
    )
    result = twin_chain.run(twin_chain.samples_from_beats(output.beats), twin_config)
    pairs, _, _ = accuracy.pair_superframes(delivered, result, output, twin_config, demap.LLR_STEP_NATS)
    return accuracy.paired(pairs)


@pytest.mark.parametrize("point", POINTS, ids=lambda point: point.name)
def test_chain_against_twin(point):
    result = run_point(point)
    print(f"{point.name}: {result.summary()}")
    failures = result.failures(point)
    assert not failures, "; ".join(failures)


# =============================================================================
# Acquiring twin from reset
# =============================================================================
# The acquiring twin must reach LOCKED on its own within the acquisition
# limit and deliver superframes that decode to consecutive channel
# superframes. Its penalty against the perfectly equalized twin is printed.
LOCK_LIMIT_SYMBOLS = 100_000
SYMBOL_RATE = 5.0e9
AFTER_LOCK_SUPERFRAMES = 22
# Known misses of the algorithm, in double precision as in the block
RESET_MISSES = {
    "ResetQam64Snr12Linewidth5e5": "frame sync loses lock on the RDE taps and the alias averages give no verdict, "
                                   "no lock in 125,600 symbols",
}
RESET_CASES = [(16, accuracy.RESET_POINTS[7]), (4, accuracy.RESET_POINTS[9])]
if os.environ.get("PKD_ACCURACY_GRID") == "full":
    RESET_CASES = [(16, point) for point in accuracy.RESET_POINTS] + [(4, accuracy.RESET_POINTS[9])]
RESET_CASES = [pytest.param(lanes, point, marks=pytest.mark.xfail(reason=RESET_MISSES[point.name], strict=True))
               if point.name in RESET_MISSES else (lanes, point) for lanes, point in RESET_CASES]


def reset_run(lanes, reset_point, symbols):
    config = accuracy.reset_channel(reset_point, lanes, symbols, P, M)
    output = channel.generate(config)
    samples = twin_chain.samples_from_beats(output.beats)
    acquired = twin_acq.run(samples, accuracy.acquiring_config(reset_point.point, lanes, P, M, K))
    return config, output, acquired


@pytest.mark.parametrize("lanes,reset_point", RESET_CASES, ids=lambda value: str(getattr(value, "name", value)))
def test_acquiring_twin(lanes, reset_point):
    length = P * M
    symbols = LOCK_LIMIT_SYMBOLS + (AFTER_LOCK_SUPERFRAMES + 3) * length
    config, output, acquired = reset_run(lanes, reset_point, symbols)
    states = [(entry["state"], entry["symbol"]) for entry in acquired.state_log]
    print(f"{reset_point.name} LANES={lanes}: states {states}")
    assert acquired.lock_symbol is not None, f"LOCKED not reached in {symbols} symbols, states {states}"
    assert acquired.lock_symbol <= LOCK_LIMIT_SYMBOLS

    # the NCO ends inside the fine loop's pull-in of the channel's offset
    sign = -1.0 if acquired.hypothesis & 2 else 1.0
    residual = wrap_turn(acquired.freq - sign * 2.0 * np.pi * config.freq_offset_hz / SYMBOL_RATE)
    assert abs(residual) <= np.pi / P, f"NCO step {residual:.5f} rad per symbol from the channel's"

    superframes = acquired.superframes()
    assert len(superframes) >= accuracy.MIN_SUPERFRAMES, f"{len(superframes)} superframes after lock"
    layout_data = twin_chain.FrameLayout(P, M).kinds()[accuracy.TRAIN_LEN:] == twin_chain.KIND_DATA
    starts = np.flatnonzero(output.positions == 0)
    found = []
    for item in superframes:
        hard = [(item["llr"][pol][layout_data] < 0).astype(int) for pol in range(2)]
        found.append(accuracy.channel_start(hard, output.labels, starts, layout_data, length))
    assert np.all(np.diff(found) == length), f"superframes decode to channel starts {found}"

    delivered_like = [np.stack(item["llr"]) for item in superframes]
    genie = channel.generate(accuracy.genie_channel(config))
    genie_config = twin_chain.TwinConfig(lanes=lanes, fmt=reset_point.point.fmt, p=P, m=M, k=K,
                                         pn_var=accuracy.pn_var_register(reset_point.point.linewidth) / 2**32,
                                         n0=float(accuracy.n0_register(reset_point.point.snr_db)))
    perfect = twin_chain.run(twin_chain.samples_from_beats(genie.beats), genie_config)
    pairs, _, _ = accuracy.pair_superframes(delivered_like, perfect, output, genie_config, 1.0)
    assert pairs, "no superframe of the acquiring twin is covered by the perfectly equalized one"
    print(f"{reset_point.name} LANES={lanes}: acquiring twin against the perfectly equalized twin: "
          f"{accuracy.paired(pairs).summary()}")


def wrap_turn(phase):
    return (phase + np.pi) % (2.0 * np.pi) - np.pi
