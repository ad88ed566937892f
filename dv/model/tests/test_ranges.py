# =============================================================================
# test_ranges.py : record, EM and demapper ranges from 5 to 30 dB
# =============================================================================
import numpy as np
import pytest

from pkdmodel import demap, em, kalman, twin
from pkdmodel.accuracy import n0_register as n0_at
from pkdmodel.accuracy import pn_var_register as pn_var_at
from pkdmodel.beat import Record, Settings


# =============================================================================
# Gain engine
# =============================================================================
@pytest.mark.parametrize("snr_db", [5.0, 20.0, 30.0])
@pytest.mark.parametrize("p, k", [(16, 1), (256, 4), (256, 1)])
def test_record_variances_against_twin(snr_db, p, k):
    n0 = n0_at(snr_db)
    settings = Settings(p=p, k=k, m=max(4, -(-1024 // p)), pn_var=pn_var_at(1e-4)).with_recip()
    gains = kalman.compute_gains(settings, n0)
    assert gains.llr_scale == round(2**34 / n0)
    assert gains.llr_scale < 1 << 28

    exact = twin.CarrierSettings(p=p, k=k, pn_var=settings.pn_var / 2**32, n0=float(n0))
    v_k, v_s, span = twin.prior_coefficients(exact)
    r = exact.r
    v2 = (span - v_s) / r
    # V2 is U11.19 and never saturates in the range
    assert gains.v2 / 2**19 == pytest.approx(v2, rel=2e-3, abs=2e-4)
    assert gains.v2 < 1 << 30
    assert gains.v0 / 2**19 == pytest.approx(v_k / r, rel=2e-3, abs=2e-4)


def test_llr_scale_saturates_at_n0_of_64():
    settings = Settings().with_recip()
    assert kalman.compute_gains(settings, 65).llr_scale == round(2**34 / 65)
    # 2^34 / 64 is 2^28, one past the field
    assert kalman.compute_gains(settings, 64).llr_scale == (1 << 28) - 1
    assert Record.LAYOUT[-2:] == (("v2", 30), ("llr_scale", 28))


# =============================================================================
# EM prior and scales
# =============================================================================
@pytest.mark.parametrize("snr_db", [5.0, 20.0, 30.0])
def test_prior_variance_against_twin(snr_db):
    n0 = n0_at(snr_db)
    settings = Settings(p=256, k=2, m=4, pn_var=pn_var_at(1e-4)).with_recip()
    gains = kalman.compute_gains(settings, n0)
    offset = np.arange(256)
    _, am, a_shift, b = em.prior(offset, 0, 0, gains.j0, gains.j1, gains.v0, gains.v1, gains.v2)
    an = (am << a_shift) / 2**11
    exact = twin.CarrierSettings(p=256, k=2, pn_var=settings.pn_var / 2**32, n0=float(n0))
    _, variance = twin.prior(offset, exact)
    # an is the prior variance in units of R, and b is 2·am/π
    assert np.allclose(an, variance / exact.r, rtol=4e-3, atol=2e-3)
    assert np.allclose(b, 2 * am / np.pi, atol=1)
    assert am.max() < 1 << 15


@pytest.mark.parametrize("fmt", range(4))
@pytest.mark.parametrize("snr_db", [5.0, 30.0])
def test_ratio_scale_keeps_its_precision(fmt, snr_db):
    n0 = n0_at(snr_db)
    scale = kalman.compute_gains(Settings().with_recip(), n0).llr_scale
    k_scale, k_shift = em.ratio_scale(scale, fmt)
    assert k_scale < 1 << 16
    assert (k_scale << k_shift) == pytest.approx(2**20 * em.SPACING[fmt] / n0, rel=2e-3 + 2.0**-15 * 2**k_shift)


# =============================================================================
# Demapper
# =============================================================================
@pytest.mark.parametrize("fmt", range(4))
@pytest.mark.parametrize("snr_db", [5.0, 14.0, 30.0])
def test_llr_is_twice_d_over_n0(fmt, snr_db):
    n0 = n0_at(snr_db)
    port_scale = kalman.compute_gains(Settings().with_recip(), n0).llr_scale >> em.LLR_SCALE_SHIFT
    values = np.arange(-2048, 2048)
    difference = demap.axis_differences(values, fmt)
    got = demap.quantize_llr(difference, port_scale)
    exact = np.clip(2 * difference / n0, -15, 15)
    # Rounding gives half a unit, and the floor of D_j / 32 up to 64 / N0 more
    assert np.abs(got - exact).max() <= 0.5 + 64 / n0 + 2e-3 * np.abs(exact).max()
    assert np.abs(got).max() == 15


def test_ratio_scale_limit():
    # LS is held at 2^20 - 1 for the largest record scales
    top, shift = em.ratio_scale((1 << 28) - 1, 0)
    assert (top << shift) >> shift == top
    assert top == (((1 << 20) - 1) * em.SPACING[0] + 32) >> 6 >> shift
