# =============================================================================
# test_accuracy.py : fixed-point carrier recovery against the twin
# =============================================================================
# Both models read the same 12-bit symbol files from the channel generator's
# symbol-rate path, which applies ideal timing and equalization, so the symbols
# carry only Wiener phase noise and AWGN at the constellation scale and no
# frequency offset. The comparison therefore isolates carrier recovery.
from dataclasses import dataclass

import numpy as np
import pytest

from pkdmodel import channel, demap, em, frame, freq, kalman, metrics, phase_out, twin
from pkdmodel.beat import Settings

P = 32
M = 64
K = 2
SUPERFRAME = P * M
BER_MARGIN = 1.10
GMI_MARGIN = 0.05
SYM_LIMIT = 2047


@dataclass
class Case:
    fmt: int
    snr_db: float
    linewidth: float
    symbols: int
    ber_window: tuple = None


# 64-QAM over the whole grid and the other formats at one point each whose BER
# lies in range. Symbol counts are per polarization.
CASES = [Case(2, snr, linewidth, 40960) for linewidth in (1e-5, 5e-5, 1e-4) for snr in (12.0, 14.0, 16.0)]
CASES += [
    Case(0, 8.0, 1e-4, 61440, (1e-3, 5e-2)),
    Case(1, 14.0, 1e-4, 61440, (1e-3, 5e-2)),
    Case(3, 24.0, 1e-5, 61440, (1e-3, 5e-2)),
]


def case_id(case):
    return f"fmt{case.fmt}-{case.snr_db:g}dB-{case.linewidth:g}"


# =============================================================================
# Fixed-point path
# =============================================================================
def quantize(values):
    real = np.clip(np.round(values.real), -SYM_LIMIT - 1, SYM_LIMIT).astype(np.int64)
    imag = np.clip(np.round(values.imag), -SYM_LIMIT - 1, SYM_LIMIT).astype(np.int64)
    return real, imag


def pilot_phase(y_i, y_q, code):
    sign_i, sign_q = freq.known_signs(int(code))
    angle, _ = freq.cordic(sign_i * int(y_i) + sign_q * int(y_q), sign_i * int(y_q) - sign_q * int(y_i), 13)
    return angle


def fixed_point_recovery(y_i, y_q, positions, codes, settings, n0):
    """Bit-true Kalman, EM, moving average, derotation and LLRs over a stream.

    The arithmetic is that of the unit models. The stream is one generation
    and one epoch, so the row packing of the store does not change any value.
    """
    count = y_i.shape[1]
    grid = np.flatnonzero(positions % settings.p == 0)
    smoother = kalman.KalmanModel(bank0=settings, n0_default=n0)
    # records by absolute block, since REC_BLOCK_SEQ wraps at 1024
    records = {}
    for block, index in enumerate(grid):
        phases = [pilot_phase(y_i[pol, index], y_q[pol, index], codes[pol][index]) for pol in range(2)]
        made = smoother.pilot(phases[0], phases[1], block % 1024, int(positions[index] == 0), 0, 0, n0)
        for lag, record in enumerate(reversed(made)):
            records[block - settings.k - lag] = record
            assert record.block_seq == (block - settings.k - lag) % 1024

    # block and position of every symbol
    block = np.searchsorted(grid, np.arange(count), side="right") - 1
    offset = np.arange(count) - grid[np.maximum(block, 0)]
    valid = np.array([item in records for item in block])

    def field(name):
        return np.array([getattr(records[item], name) if ok else 0 for item, ok in zip(block, valid)],
                        dtype=np.int64)

    known = codes[0] >= 0
    k_scale, k_shift = em.ratio_scale(field("llr_scale"), settings.format)
    theta = np.zeros((2, count), dtype=np.int64)
    for pol, suffix in enumerate(("x", "y")):
        mu, am, a_shift, b = em.prior(offset, field(f"mean_{suffix}"), field(f"delta_{suffix}"), field("j0"),
                                      field("j1"), field("v0"), field("v1"), field("v2"))
        known_i, known_q = em.known_levels(np.maximum(codes[pol], 0))
        theta[pol] = em.em_iterations(y_i[pol], y_q[pol], known, known_i, known_q, mu, am, a_shift, b, k_scale,
                                      k_shift, settings.format, settings.em_cand, settings.em_iter)

    phase = np.zeros((2, count), dtype=np.int64)
    llr = np.zeros((2, count, 2 * frame.BITS_PER_DIM[settings.format]), dtype=np.int64)
    region = np.flatnonzero(valid)
    for pol in range(2):
        phase[pol, region] = phase_out.smooth_track(theta[pol, region], settings.ma_len)
        z_i, z_q = phase_out.derotate(y_i[pol, region], y_q[pol, region], phase[pol, region])
        llr[pol, region] = demap.symbol_llrs(z_i, z_q, settings.format,
                                             field("llr_scale")[region] >> em.LLR_SCALE_SHIFT)
    return llr, valid


# =============================================================================
# Test
# =============================================================================
@pytest.mark.parametrize("case", CASES, ids=case_id)
def test_fixed_point_against_twin(case):
    samples = channel.symbol_channel(case.fmt, P, M, case.symbols, case.snr_db, case.linewidth, seed=7)
    y_i, y_q = quantize(samples["rx"])
    positions = samples["positions"]
    layout = frame.FrameLayout(P, M)
    codes = [np.where(samples["kinds"] != frame.KIND_DATA, layout.known_codes(pol)[positions], -1)
             for pol in range(2)]
    n0 = int(round(samples["n0"]))
    pn_var = int(round(2.0 * np.pi * case.linewidth * 2**32))
    settings = Settings(format=case.fmt, p=P, m=M, k=K, pn_var=pn_var).with_recip()

    fixed_llr, fixed_valid = fixed_point_recovery(y_i, y_q, positions, codes, settings, n0)

    twin_settings = twin.CarrierSettings(fmt=case.fmt, p=P, k=K, em_iter=settings.em_iter,
                                         em_cand=settings.em_cand, ma_len=settings.ma_len,
                                         pn_var=pn_var / 2**32, n0=samples["n0"])
    first_grid = int(np.flatnonzero(positions % P == 0)[0])
    known = samples["kinds"] != frame.KIND_DATA
    fixed_bits, twin_bits, fixed_soft, twin_soft, labels = [], [], [], [], []
    for pol in range(2):
        result = twin.recover(y_i[pol] + 1j * y_q[pol], known, samples["tx"][pol], first_grid, twin_settings)

        # data symbols after the first superframe that both models cover
        chosen = fixed_valid & result["valid"] & ~known
        chosen[:SUPERFRAME] = False
        fixed_soft.append(demap.llr_nats(fixed_llr[pol, chosen]))
        twin_soft.append(result["llr"][chosen])
        labels.append(samples["labels"][pol][chosen])
        fixed_bits.append(fixed_llr[pol, chosen])
        twin_bits.append(result["llr"][chosen])

    labels = np.concatenate(labels)
    assert labels.shape[0] > 0.6 * 2 * case.symbols, "too few data symbols compared"
    fixed_ber = metrics.ber(np.concatenate(fixed_bits), labels)
    twin_ber = metrics.ber(np.concatenate(twin_bits), labels)
    fixed_gmi = metrics.gmi(np.concatenate(fixed_soft), labels)
    twin_gmi = metrics.gmi(np.concatenate(twin_soft), labels)
    print(f"{case_id(case)}: {labels.shape[0]} symbols, BER {fixed_ber:.4g} against {twin_ber:.4g}, "
          f"GMI {fixed_gmi:.4f} against {twin_gmi:.4f}")

    if case.ber_window:
        low, high = case.ber_window
        assert low <= twin_ber <= high, f"twin BER {twin_ber:.3g} outside the chosen window"
    assert fixed_ber <= BER_MARGIN * twin_ber, f"BER {fixed_ber:.4g} over {BER_MARGIN} x {twin_ber:.4g}"
    assert abs(fixed_gmi - twin_gmi) <= GMI_MARGIN, f"GMI {fixed_gmi:.4f} against {twin_gmi:.4f}"
