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


def failing_endpoints(out_dir, worst):
    """Failing endpoints of failing.txt as (slack, start, end); None on an unparsed line."""
    paths = []
    for line in (Path(out_dir) / "failing.txt").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        if line.strip() == "no path is found" and worst >= 0:
            continue
        match = ENDPOINT.match(line)
        if not match:
            print(f"FAIL: unparsed line in {Path(out_dir) / 'failing.txt'}: {line}")
            return None
        slack = float(match.group(2))
        if slack < 0:
            paths.append((slack, match.group(3) or "?", match.group(1)))
    return paths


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
    paths = failing_endpoints(out_dir, worst)
    if paths is None:
        return 1
    by_unit = defaultdict(list)
    for slack, start, end in paths:
        by_unit[unit_of(end)].append((slack, start, end))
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


def synth_figures(out_dir):
    """Slack, failing endpoints, cells and area of one build, or a reason it has none."""
    out_dir = Path(out_dir)
    for name in ("results.txt", "failing.txt", "summary.txt"):
        if not (out_dir / name).is_file():
            return None, f"{out_dir / name} is missing"
    results = read_fields(out_dir / "results.txt")
    for key in ("cells", "area", "worst slack", "total negative slack"):
        if key not in results:
            return None, f"{out_dir / 'results.txt'} has no '{key}' line"
    if results["worst slack"] == "none":
        return None, f"no path was timed in {out_dir}"
    worst = float(results["worst slack"])
    paths = failing_endpoints(out_dir, worst)
    if paths is None:
        return None, f"unparsed line in {out_dir / 'failing.txt'}"
    return {
        "cells": int(results["cells"]),
        "registers": results.get("registers", "?"),
        "area": float(results["area"]),
        "slack": worst,
        "tns": float(results["total negative slack"]),
        "failing": len(paths),
        "passed": "PASS" in (out_dir / "summary.txt").read_text(),
    }, None


def unit_table(synth_dir, units):
    print(f"{'unit':<16} {'cells':>9} {'registers':>9} {'area um2':>10} "
          f"{'slack ps':>9} {'failing':>8} {'TNS ps':>11}  result")
    status = 0
    for unit in units:
        figures, reason = synth_figures(Path(synth_dir) / f"{unit}_16")
        if figures is None:
            print(f"{unit:<16} not built: {reason}")
            status = 1
            continue
        if not figures["passed"]:
            status = 1
        print(f"{unit:<16} {figures['cells']:>9} {figures['registers']:>9} "
              f"{figures['area']:>10.1f} {figures['slack']:>9.1f} {figures['failing']:>8} "
              f"{figures['tns']:>11.1f}  {'pass' if figures['passed'] else 'FAIL'}")
    return status


# =============================================================================
# Layout
# =============================================================================
CORNERS = ("WC", "BC")
AREA_FIELDS = ("cell_area", "macro_area", "core_area", "utilization", "macros")


def layout_figures(flow_dir, block):
    """Sign-off figures of one routed block, or a reason it has none."""
    variant = Path("asap7") / block / "base"
    reports_dir = Path(flow_dir) / "reports" / variant
    summary = reports_dir / "6_signoff.txt"
    drc = reports_dir / "5_route_drc.rpt"
    route_metrics = Path(flow_dir) / "logs" / variant / "5_2_route.json"
    netlist = Path(flow_dir) / "results" / variant / "6_final.v"
    for path in (summary, drc, route_metrics, netlist):
        if not path.is_file():
            return None, f"{path} is missing"

    figures = {"slack": {}}
    for line in summary.read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[0] in ("setup", "hold") and words[1] in CORNERS:
            figures["slack"][(words[0], words[1])] = float(words[2])
        elif len(words) == 2 and words[0] == "routed" and words[1] in ("0", "1"):
            figures["routed"] = words[1] == "1"
        elif len(words) == 2 and words[0] in AREA_FIELDS:
            figures[words[0]] = int(words[1]) if words[0] == "macros" else float(words[1])
        else:
            return None, f"unparsed line in {summary}: {line}"
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in figures["slack"]:
                return None, f"{summary} has no {check} slack for corner {corner}"
    for key in ("routed",) + AREA_FIELDS:
        if key not in figures:
            return None, f"{summary} has no '{key}' line"

    metrics = json.loads(route_metrics.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        return None, f"{route_metrics} has no DRC count"
    figures["drc"] = int(metrics["detailedroute__route__drc_errors"])
    figures["drc_listed"] = sum(1 for line in drc.read_text().splitlines()
                                if line.startswith("violation type"))
    return figures, None


STAGE_TIME = re.compile(r"^Elapsed time: (\S+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.")


def stage_resources(flow_dir, block):
    """Wall time and peak memory of each flow stage, from the stage logs."""
    logs_dir = Path(flow_dir) / "logs" / "asap7" / block / "base"
    stages = []
    for log in sorted(logs_dir.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = STAGE_TIME.match(line)
            if match:
                stages.append((log.stem, match.group(1), int(match.group(2)) / 1024 / 1024))
    return stages


def layout_verdicts(figures):
    """Reasons that a routed block misses sign-off, empty when it passes."""
    misses = []
    for (check, corner), slack in sorted(figures["slack"].items()):
        if abs(slack) > NOT_TIMED:
            misses.append(f"{check} {corner} not timed")
        elif slack < 0:
            misses.append(f"{check} {corner} {slack:.1f} ps")
    if not figures["routed"]:
        misses.append("not routed")
    if figures["drc"] or figures["drc_listed"]:
        misses.append(f"{max(figures['drc'], figures['drc_listed'])} DRC violations")
    return misses


def check_layout(flow_dir, block):
    figures, reason = layout_figures(flow_dir, block)
    if figures is None:
        return fail(reason)
    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack = figures["slack"][(check, corner)]
            verdict = "ok"
            if abs(slack) > NOT_TIMED:
                verdict = "not timed"
            elif slack < 0:
                verdict = "VIOLATED"
            print(f"{check:<6} {corner:<3} {slack:>10.1f} ps  {verdict}")
    print(f"routed {figures['routed']}")
    print(f"router DRC violations {figures['drc']} (listed in report {figures['drc_listed']})")
    print(f"cell area {figures['cell_area']:.1f} um2, macros {figures['macros']} "
          f"({figures['macro_area']:.1f} um2), core {figures['core_area']:.1f} um2, "
          f"utilization {figures['utilization']:.1f} %")
    stages = stage_resources(flow_dir, block)
    if stages:
        print(f"\n{'stage':<24} {'time':>10} {'peak GB':>8}")
        for stage, wall, peak in stages:
            print(f"{stage:<24} {wall:>10} {peak:>8.2f}")
    misses = layout_verdicts(figures)
    if misses:
        return fail("layout misses sign-off: " + ", ".join(misses))
    print("PASS: routed, DRC clean, setup and hold met at WC and BC")
    return 0


# =============================================================================
# Equivalence
# =============================================================================
def equiv_verdict(eq_dir):
    """pass, FAIL or a reason that no verdict exists."""
    status_file = Path(eq_dir) / "status.txt"
    if not status_file.is_file():
        return "not run"
    words = status_file.read_text().split()
    if len(words) != 2 or words[0] != "exit" or not words[1].lstrip("-").isdigit():
        return "unparsed status"
    return "pass" if words[1] == "0" else f"FAIL (exit {words[1]})"


# =============================================================================
# Table of every block
# =============================================================================
def block_table(build_dir, blocks):
    """Synthesis, layout and equivalence of every block in one table."""
    build_dir = Path(build_dir)
    print(f"{'block':<18} {'syn ps':>8} {'fail':>6} {'area um2':>10} {'WC su':>8} {'WC ho':>7} "
          f"{'BC su':>8} {'BC ho':>7} {'util %':>6} {'mac':>4} {'DRC':>4} {'routed':>6} "
          f"{'equiv':>8}  synthesis from")
    status = 0
    notes = []
    for block in blocks:
        synth_sources = [(build_dir / "synth" / block, f"make synth-{block.rsplit('_', 1)[0]}"),
                         (build_dir / "pnr" / block / "synth", f"make pnr-{block}")]
        if block.startswith("pkd_rx_"):
            synth_sources[0] = (build_dir / "synth" / block, f"make synth-whole-{block.rsplit('_', 1)[1]}")
        synth, source = None, "none"
        for out_dir, target in synth_sources:
            if (out_dir / "results.txt").is_file():
                synth, reason = synth_figures(out_dir)
                if synth is None:
                    notes.append(f"{block}: {reason}")
                source = target
                break
        layout, reason = layout_figures(build_dir / "pnr" / block / "flow", block)
        if layout is None:
            notes.append(f"{block}: layout: {reason}")
        verdict = equiv_verdict(build_dir / "pnr" / block / "eqcheck")

        cells = [f"{block:<18}"]
        if synth:
            cells += [f"{synth['slack']:>8.1f}", f"{synth['failing']:>6}", f"{synth['area']:>10.1f}"]
            if synth["slack"] < 0:
                status = 1
        else:
            cells += [f"{'-':>8}", f"{'-':>6}", f"{'-':>10}"]
            status = 1
        if layout:
            for check, corner, width in (("setup", "WC", 8), ("hold", "WC", 7),
                                         ("setup", "BC", 8), ("hold", "BC", 7)):
                cells.append(f"{layout['slack'][(check, corner)]:>{width}.1f}")
            cells += [f"{layout['utilization']:>6.1f}", f"{layout['macros']:>4}",
                      f"{max(layout['drc'], layout['drc_listed']):>4}",
                      f"{'yes' if layout['routed'] else 'no':>6}"]
            if layout_verdicts(layout):
                status = 1
        else:
            cells += [f"{'-':>8}", f"{'-':>7}", f"{'-':>8}", f"{'-':>7}", f"{'-':>6}", f"{'-':>4}",
                      f"{'-':>4}", f"{'no':>6}"]
            status = 1
        if verdict != "pass":
            status = 1
        cells += [f"{verdict:>8}", f" {source}"]
        print(" ".join(cells))
    for note in notes:
        print(f"  {note}")
    return status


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
    blocks = commands.add_parser("blocks")
    blocks.add_argument("build_dir")
    blocks.add_argument("blocks", nargs="+")
    args = parser.parse_args()
    if args.command == "synth":
        return check_synth(args.out_dir, args.top)
    if args.command == "table":
        return unit_table(args.synth_dir, args.units)
    if args.command == "blocks":
        return block_table(args.build_dir, args.blocks)
    return check_layout(args.flow_dir, args.block)


if __name__ == "__main__":
    sys.exit(main())
