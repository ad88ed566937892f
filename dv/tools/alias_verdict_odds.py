#!/usr/bin/env python3
# =============================================================================
# alias_verdict_odds.py : wrong-verdict odds of the alias check
# =============================================================================
import argparse
from math import erfc, sqrt

import numpy as np

# =============================================================================
# Settings
# =============================================================================
POINTS = ((0, 10.0), (1, 12.0), (2, 10.0), (2, 14.0), (3, 20.0))
FORMAT_NAMES = {0: "QPSK", 1: "16-QAM", 2: "64-QAM", 3: "256-QAM"}
SPACINGS = (32, 256)
PRIOR_ERROR_RAD = 0.1
THRESHOLD = 2 / 16


def tail(z):
    return 0.5 * erfc(z / sqrt(2.0))


def constellation(fmt):
    side = {0: 2, 1: 4, 2: 8, 3: 16}[fmt]
    levels = np.arange(-(side - 1), side, 2)
    points = (levels[:, None] + 1j * levels[None, :]).ravel()
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def chance_at_least_zero(terms, count):
    """Normal law for the sum of count independent copies of the per-sample term."""
    return tail(-terms.mean() / terms.std() * sqrt(count))


# =============================================================================
# Per-sample terms
# =============================================================================
def odds(fmt, snr_db, spacing, rows, samples, rng):
    symbols = rng.choice(constellation(fmt), samples)
    noise = np.sqrt(10 ** (-snr_db / 10) / 2) * (rng.normal(size=samples) + 1j * rng.normal(size=samples))
    received = (symbols + noise) * np.exp(1j * PRIOR_ERROR_RAD * rng.normal(size=samples))
    turn = 8 * np.pi * rng.integers(1, spacing, samples) / spacing
    fourth = received ** 4
    power = np.abs(received) ** 4
    true_metric = -fourth.real
    down_metric = -(fourth * np.exp(-1j * turn)).real
    up_metric = -(fourth * np.exp(1j * turn)).real
    count = 2 * rows

    # Margin rule at true lock: a neighbour ahead of the true alias by the threshold
    wrong = (chance_at_least_zero(down_metric - true_metric - THRESHOLD * power, count)
             + chance_at_least_zero(up_metric - true_metric - THRESHOLD * power, count))
    silent = (chance_at_least_zero(down_metric - true_metric + THRESHOLD * power, count)
              + chance_at_least_zero(up_metric - true_metric + THRESHOLD * power, count))

    # S0 alone against the threshold, one alias off
    turned = -(fourth * np.exp(1j * turn)).real
    alone = chance_at_least_zero(turned - THRESHOLD * power, count)
    return true_metric.mean() / power.mean(), wrong, silent, alone


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--samples", type=int, default=1_000_000)
    parser.add_argument("--rows", type=int, default=256)
    parser.add_argument("--alone-rows", type=int, default=1024)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    print(f"{'format':8s} {'SNR':>6s} {'P':>4s} {'S0/Sa':>6s}  {'wrong':>8s}  {'no verdict':>10s}  "
          f"{'S0 alone':>8s}")
    for fmt, snr_db in POINTS:
        for spacing in SPACINGS:
            ratio, wrong, silent, _ = odds(fmt, snr_db, spacing, args.rows, args.samples, rng)
            _, _, _, alone = odds(fmt, snr_db, spacing, args.alone_rows, args.samples, rng)
            print(f"{FORMAT_NAMES[fmt]:8s} {snr_db:5.0f}  {spacing:4d} {ratio:6.3f}  {wrong:8.1e}  {silent:10.1e}  "
                  f"{alone:8.1e}")


if __name__ == "__main__":
    main()
