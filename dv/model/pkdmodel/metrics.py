# =============================================================================
# metrics.py : pre-FEC BER and GMI from LLRs
# =============================================================================
import numpy as np


def bit_errors(llr, bits):
    """Hard-decision errors of LLRs that are positive for a 0 bit.

    A zero LLR carries no decision, so it is counted as half an error, which is
    the expected count of a fair coin and keeps the result deterministic.
    """
    llr = np.asarray(llr, dtype=float)
    bits = np.asarray(bits).astype(bool)
    wrong = np.where(bits, llr > 0, llr < 0)
    return float(wrong.sum() + 0.5 * (llr == 0).sum())


def ber(llr, bits):
    llr = np.asarray(llr)
    if llr.size == 0:
        raise ValueError("no bits to count")
    return bit_errors(llr, bits) / llr.size


def gmi(llr_nats, bits):
    """GMI in bits per symbol, one row of LLRs (in nats) per symbol.

    GMI = sum over the label bits of 1 - E[log2(1 + exp(-s·LLR))], with s = +1
    for a 0 bit and -1 for a 1 bit.
    """
    llr = np.asarray(llr_nats, dtype=float)
    bits = np.asarray(bits).astype(bool)
    if llr.ndim != 2 or llr.shape != bits.shape or llr.shape[0] == 0:
        raise ValueError("LLRs and bits must be matching non-empty (symbols, bits) arrays")
    signed = np.where(bits, -llr, llr)
    penalty = np.logaddexp(0.0, -signed) / np.log(2.0)
    return float(llr.shape[1] - penalty.mean(axis=0).sum())
