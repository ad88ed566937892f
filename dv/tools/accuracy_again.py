#!/usr/bin/env python3
# =============================================================================
# accuracy_again.py : saved accuracy run against the twins once more
# =============================================================================
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from pkdmodel import accuracy, channel, demap  # noqa: E402

P = 32
M = 32
K = 2


def reset_point(saved):
    seed = int(saved["seed"])
    if "point" in saved:
        fmt, snr_db, linewidth = saved["point"]
        return accuracy.ResetPoint(accuracy.Point(int(fmt), float(snr_db), float(linewidth)), seed)
    for item in accuracy.RESET_POINTS:
        if item.seed == seed:
            return item
    sys.exit(f"no accuracy point has seed {seed}; the file predates the saved point")


def main():
    parser = argparse.ArgumentParser(description="compare the LLRs of a saved run from reset with both twins")
    parser.add_argument("saved", nargs="+", help=".npz files that test_accuracy wrote")
    parser.add_argument("--per-superframe", action="store_true", help="print BER and GMI of every superframe")
    args = parser.parse_args()
    missed = 0
    for path in args.saved:
        saved = np.load(path)
        point = reset_point(saved)
        lanes = int(saved["lanes"])
        config = accuracy.reset_channel(point, lanes, int(saved["symbols"]), P, M)
        eq_dd = int(saved["eq_dd"]) if "eq_dd" in saved else -1
        acq_config = accuracy.acquiring_config(point.point, lanes, P, M, K, eq_dd=None if eq_dd < 0 else eq_dd)
        delivered = list(saved["delivered"]) if saved["delivered"].ndim == 4 else []
        same, perfect, acquired, text = accuracy.against_twins(
            delivered, saved["samples"], channel.generate(config), channel.generate(accuracy.genie_channel(config)),
            point.point, lanes, demap.LLR_STEP_NATS, acq_config)
        print(f"{Path(path).name}: block LOCKED at symbol {float(saved['lock_symbol']):.0f}; {text}")
        print(f"  twin states {[(entry['state'], entry['symbol']) for entry in acquired.state_log]}")
        if perfect is not None:
            print(f"  against the perfectly equalized twin: {perfect.summary()}")
        if same is None:
            print("  no delivered superframe is covered by the acquiring twin")
            missed += 1
            continue
        print(f"  against the acquiring twin: {same.summary()}")
        failures = same.failures(point.point)
        if failures:
            missed += 1
            print("  misses: " + "; ".join(failures))
        if args.per_superframe:
            print("  BER block " + " ".join(f"{value:.4f}" for value in same.fixed_errors / same.bits))
            print("  BER twin  " + " ".join(f"{value:.4f}" for value in same.twin_errors / same.bits))
            print("  GMI block - twin " + " ".join(f"{value:+.3f}" for value in same.gmi_differences))
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
