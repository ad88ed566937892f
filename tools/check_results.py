#!/usr/bin/env python3
# =============================================================================
# check_results.py : summaries and pass rules for synthesis and layout
# =============================================================================
import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?")
MESSAGE = re.compile(r"^(Warning|ERROR): \[([A-Z]+-\d+)\]\s*(.*)")
NOT_TIMED = 1e29

# Design warnings of the log, by kind
DESIGN_WARNINGS = {
    "read past the end of an array": ("SV-276", "SV-277"),
    "latch":                         ("SV-226", "SV-227"),
    "multiply driven net":           ("WIR-002", "SV-232", "SV-233", "SV-249"),
    "undriven net":                  ("WIR-001",),
    "combinational loop":            ("WIR-003",),
}


def fail(message):
    print(f"FAIL: {message}")
    return 1


def read_fields(path):
    fields = {}
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        key, _, value = line.rpartition(" ")
        fields[key] = value
    return fields


def design_warnings(log_text):
    found = defaultdict(list)
    for line in log_text.splitlines():
        match = MESSAGE.match(line)
        if not match:
            continue
        for kind, codes in DESIGN_WARNINGS.items():
            if match.group(2) in codes:
                found[kind].append(f"[{match.group(2)}] {match.group(3)}")
    return found


def unit_of(name):
    instance = name.rsplit("/", 1)[0]
    head = re.split(r"[./]", instance, maxsplit=1)
    return head[0] if len(head) > 1 else "(top)"


# =============================================================================
# Synthesis
# =============================================================================
def check_synth(out_dir, top):
    out_dir = Path(out_dir)
    for name in ("results.txt", "endpoints.txt", "failing.txt", "paths.txt", "synth.log",
                 f"{top}.v"):
        if not (out_dir / name).is_file():
            return fail(f"{out_dir / name} is missing")

    results = read_fields(out_dir / "results.txt")
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in results:
            return fail(f"results.txt has no '{key}' line")
    if results["worst slack"] == "none":
        return fail("no path was timed")
    worst = float(results["worst slack"])

    log_text = (out_dir / "synth.log").read_text()
    estimate = [line for line in log_text.splitlines()
                if "[FLOW-040]" in line or "[FLOW-042]" in line]
    if not estimate:
        return fail("synth.log has no FLOW-040 summary")

    print(f"design           {top}")
    print(f"cells            {results['cells']}")
    print(f"registers        {results['registers']}")
    print(f"area (um2)       {results['area']}")
    print(f"worst slack (ps) {worst:.1f}")
    print(f"TNS (ps)         {float(results['total negative slack']):.1f}")
    for line in estimate:
        print(line.split("] ", 1)[-1])

    # The log shows at most 20 messages of one code, so a count of 20 or more
    # is a lower bound.
    found = design_warnings(log_text)
    print("\ndesign warnings in synth.log")
    for kind in DESIGN_WARNINGS:
        print(f"{kind:<32} {len(found[kind]):>5}")
        for message in found[kind][:3]:
            print(f"    {message[:160]}")

    # Failing endpoints by unit
    by_unit = defaultdict(list)
    for line in (out_dir / "failing.txt").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        if line.strip() == "no path is found" and worst >= 0:
            continue
        match = ENDPOINT.match(line)
        if not match:
            return fail(f"unparsed line in failing.txt: {line}")
        end, slack, start = match.group(1), float(match.group(2)), match.group(3)
        if slack < 0:
            by_unit[unit_of(end)].append((slack, start or "?", end))
    failing = sum(len(paths) for paths in by_unit.values())
    if worst < 0 and not failing:
        return fail("failing.txt lists no endpoint, but the worst slack is negative")
    if by_unit:
        print(f"\nfailing endpoints by unit ({failing} in all)")
        print(f"{'unit':<16} {'ends':>5} {'worst':>9}  worst path")
        for unit, paths in sorted(by_unit.items(), key=lambda item: min(item[1])[0]):
            slack, start, end = min(paths)
            print(f"{unit:<16} {len(paths):>5} {slack:>9.1f}  {start} -> {end}")

    if worst < 0:
        return fail(f"worst setup slack {worst:.1f} ps at the slow corner")
    print("PASS: synthesis meets the clock at the slow corner")
    return 0


def unit_table(synth_dir, units):
    print(f"{'unit':<16} {'cells':>9} {'registers':>9} {'area um2':>10} "
          f"{'slack ps':>9} {'TNS ps':>11}  result")
    status = 0
    for unit in units:
        results_file = Path(synth_dir) / f"{unit}_16" / "results.txt"
        summary_file = Path(synth_dir) / f"{unit}_16" / "summary.txt"
        if not results_file.is_file() or not summary_file.is_file():
            print(f"{unit:<16} {'':>9} {'':>9} {'':>10} {'':>9} {'':>11}  not built")
            status = 1
            continue
        results = read_fields(results_file)
        passed = "PASS" in summary_file.read_text()
        if not passed:
            status = 1
        print(f"{unit:<16} {results['cells']:>9} {results['registers']:>9} "
              f"{float(results['area']):>10.1f} {float(results['worst slack']):>9.1f} "
              f"{float(results['total negative slack']):>11.1f}  "
              f"{'pass' if passed else 'FAIL'}")
    return status


# =============================================================================
# Layout
# =============================================================================
def check_layout(flow_dir, block):
    variant = Path("asap7") / block / "base"
    reports_dir = Path(flow_dir) / "reports" / variant
    summary = reports_dir / "6_signoff.txt"
    drc = reports_dir / "5_route_drc.rpt"
    route_metrics = Path(flow_dir) / "logs" / variant / "5_2_route.json"
    netlist = Path(flow_dir) / "results" / variant / "6_final.v"
    for path in (summary, drc, route_metrics, netlist):
        if not path.is_file():
            return fail(f"{path} is missing")

    status = 0
    seen = set()
    for line in summary.read_text().splitlines():
        words = line.split()
        if words[0] in ("setup", "hold") and len(words) == 3:
            check, corner, slack = words[0], words[1], float(words[2])
            seen.add((check, corner))
            verdict = "ok"
            if abs(slack) > NOT_TIMED:
                verdict = "not timed"
                status = 1
            elif slack < 0:
                verdict = "VIOLATED"
                status = 1
            print(f"{check:<6} {corner:<3} {slack:>10.1f} ps  {verdict}")
        elif words[0] == "routed" and len(words) == 2:
            seen.add(("routed", ""))
            print(f"routed {words[1] == '1'}")
            if words[1] != "1":
                status = 1
        else:
            return fail(f"unparsed line in {summary}: {line}")
    for check in ("setup", "hold"):
        for corner in ("WC", "BC"):
            if (check, corner) not in seen:
                return fail(f"no {check} slack for corner {corner}")
    if ("routed", "") not in seen:
        return fail("no routing state")

    metrics = json.loads(route_metrics.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        return fail(f"{route_metrics} has no DRC count")
    violations = metrics["detailedroute__route__drc_errors"]
    listed = sum(1 for line in drc.read_text().splitlines()
                 if line.startswith("violation type"))
    print(f"router DRC violations {violations} (listed in report {listed})")
    if violations or listed:
        status = 1

    if status:
        return fail("layout misses sign-off")
    print("PASS: routed, DRC clean, setup and hold met at WC and BC")
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    synth = commands.add_parser("synth")
    synth.add_argument("out_dir")
    synth.add_argument("top")
    table = commands.add_parser("table")
    table.add_argument("synth_dir")
    table.add_argument("units", nargs="+")
    layout = commands.add_parser("layout")
    layout.add_argument("flow_dir")
    layout.add_argument("block")
    args = parser.parse_args()
    if args.command == "synth":
        return check_synth(args.out_dir, args.top)
    if args.command == "table":
        return unit_table(args.synth_dir, args.units)
    return check_layout(args.flow_dir, args.block)


if __name__ == "__main__":
    sys.exit(main())
