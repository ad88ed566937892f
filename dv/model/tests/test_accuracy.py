# =============================================================================
# test_accuracy.py : bit-true chain against the twin from samples
# =============================================================================
# Both models take the same 8-bit input beats of a rotated channel with laser
# phase noise and AWGN. The bit-true chain gives the LLRs that the top-level
# tests require of the RTL, so this grid predicts the top-level accuracy runs.
# make test runs three points of the grid and make accuracy all twelve.
import os

import numpy as np
import pytest

from pkdmodel import accuracy, channel, demap, twin_chain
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
