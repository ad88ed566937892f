#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line, branch and cover-point totals
# =============================================================================
import argparse
import json
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0


def read_points(paths):
    """Count per source point, merged over instances and runs."""
    points = defaultdict(int)
    for path in paths:
        for raw in path.read_bytes().splitlines():
            if not raw.startswith(b"C '"):
                continue
            key, _, count = raw[3:].rpartition(b"' ")
            fields = {}
            for item in key.split(b"\x01"):
                if item:
                    name, _, value = item.partition(b"\x02")
                    fields[name.decode()] = value.decode()
            point = (fields.get("f", ""), fields.get("l", ""), fields.get("n", ""),
                     fields.get("t", ""), fields.get("o", ""))
            points[point] += int(count)
    return points


def known_miss():
    """Reason of a listed coverage miss, which then does not fail the run."""
    for line in (ROOT / "dv" / "known_failures.txt").read_text().splitlines():
        if line.startswith("coverage "):
            return line.partition(" ")[2].strip()
    return ""


def functional_bins(folder):
    """Port bins of the top-level runs, hit counts summed per build."""
    sys.path.insert(0, str(ROOT / "dv"))
    from top.func_coverage import CROSS_BINS, PORT_BINS, RESULTS_FILE

    counts = {(name, lanes): 0 for name, builds in PORT_BINS.items() for lanes in builds}
    cross = {(name, lanes): 0 for name, builds in CROSS_BINS.items() for lanes in builds}
    runs = sorted(Path(folder).glob(f"*/{RESULTS_FILE}"))
    for path in runs:
        data = json.loads(path.read_text())
        for name, count in data["bins"].items():
            key = (name, data["lanes"])
            if key in counts:
                counts[key] += count
            elif key in cross:
                cross[key] += count
    return counts, cross, len(runs)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", default=str(ROOT / "build" / "test"))
    parser.add_argument("--files", action="store_true", help="per-file table")
    args = parser.parse_args()

    data = sorted(Path(args.dir).glob("*/coverage.dat"))
    if not data:
        print("no coverage data found", file=sys.stderr)
        return 1
    points = read_points(data)

    rtl = str(ROOT / "rtl")
    totals = defaultdict(lambda: [0, 0])
    per_file = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    covers = []
    for (file_name, line, column, kind, comment), count in points.items():
        if kind == "user":
            covers.append((file_name, line, comment, count))
            continue
        if not file_name.startswith(rtl):
            continue
        kind = "branch" if kind == "branch" else "line"
        totals[kind][0] += count > 0
        totals[kind][1] += 1
        per_file[Path(file_name).name][kind][0] += count > 0
        per_file[Path(file_name).name][kind][1] += 1

    if args.files:
        for name in sorted(per_file):
            row = per_file[name]
            cells = []
            for kind in ("line", "branch"):
                hit, total = row[kind]
                cells.append(f"{kind} {100.0 * hit / total:5.1f}% of {total:5d}" if total else f"{kind}   n/a")
            print(f"{name:28s} " + "   ".join(cells))

    missed_covers = [cover for cover in covers if cover[3] == 0]
    print(f"cover points: {len(covers) - len(missed_covers)} of {len(covers)} hit")
    for file_name, line, comment, _ in missed_covers:
        print(f"  not hit: {Path(file_name).name}:{line} {comment}")

    status = 0
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        percent = 100.0 * hit / total if total else 0.0
        verdict = "meets" if percent >= TARGET else "below"
        print(f"RTL {kind} coverage: {percent:.1f}% ({hit} of {total}), {verdict} the {TARGET:.0f}% target")
        status |= percent < TARGET

    bins, cross, runs = functional_bins(args.dir)
    missed_bins = [key for key, count in bins.items() if count == 0]
    print(f"functional bins: {len(bins) - len(missed_bins)} of {len(bins)} hit over {runs} top-level runs")
    for name, lanes in missed_bins:
        print(f"  not hit: {name} at LANES = {lanes}")
    cross_hit = sorted(key for key, count in cross.items() if count)
    print(f"format, candidate set and iteration cross: {len(cross_hit)} of {len(cross)} hit")
    for name, lanes in cross_hit:
        print(f"  hit: {name} at LANES = {lanes}")
    if runs == 0:
        print("no top-level functional coverage found", file=sys.stderr)
        status = 1

    # Only a cover point or bin that the known issue names by its own name is
    # let through; a line or branch total below target always fails.
    reason = known_miss()
    unlisted = [cover for cover in missed_covers if not cover[2] or cover[2] not in reason]
    unlisted += [key for key in missed_bins if f"{key[0]} at LANES = {key[1]}" not in reason]
    if (missed_covers or missed_bins) and not unlisted:
        print(f"KNOWN ISSUE: {reason}")
    status |= bool(unlisted)
    return status


if __name__ == "__main__":
    sys.exit(main())
