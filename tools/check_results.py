#!/usr/bin/env python3
# =============================================================================
# check_results.py : summaries and pass rules for synthesis and layout
# =============================================================================
import argparse
import filecmp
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


# Figures of memory.txt, kB. The peaks come from the synthesis process itself
# and the cap is its address-space limit, "unlimited" where none was set.
MEMORY_LINE = re.compile(r"^(peak virtual|peak resident|cap) kB (\d+|unlimited)$")
KB_PER_GB = 1024 * 1024

# Share of the cap that a build must leave free at its virtual peak, because
# the peak varies from run to run
MEMORY_MARGIN = 0.25


def synth_memory(out_dir):
    """Peak virtual, peak resident and cap in kB (cap None when unlimited), or a reason."""
    path = Path(out_dir) / "memory.txt"
    if not path.is_file():
        return None, f"{path} is missing"
    memory = {}
    for line in path.read_text(errors="replace").splitlines():
        match = MEMORY_LINE.match(line)
        if not match or match.group(1) in memory \
                or (match.group(2) == "unlimited" and match.group(1) != "cap"):
            return None, f"unparsed line in {path}: {line[:160]}"
        memory[match.group(1)] = None if match.group(2) == "unlimited" else int(match.group(2))
    for key in ("peak virtual", "peak resident", "cap"):
        if key not in memory:
            return None, f"{path} has no '{key}' line"
    return memory, None


def free_share(memory):
    """Share of the cap left free at the virtual peak, None without a cap."""
    if memory["cap"] is None:
        return None
    return (memory["cap"] - memory["peak virtual"]) / memory["cap"]


def memory_margin(memory):
    """Cap less peak virtual memory in GB and in percent of the cap."""
    if memory["cap"] is None:
        return "none, the cap is unlimited"
    margin = memory["cap"] - memory["peak virtual"]
    return f"{margin / KB_PER_GB:.2f} GB, {100 * free_share(memory):.1f} % of the cap"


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
    memory, reason = synth_memory(out_dir)
    if memory is None:
        return fail(reason)

    print(f"design           {top}")
    print(f"cells            {results['cells']}")
    print(f"registers        {results['registers']}")
    print(f"area (um2)       {results['area']}")
    print(f"worst slack (ps) {worst:.1f}")
    print(f"TNS (ps)         {float(results['total negative slack']):.1f}")
    for line in estimate:
        print(line.split("] ", 1)[-1])

    # GB of 2^30 bytes, as in the layout summary
    cap = memory["cap"]
    print("\nmemory of the synthesis process (memory.txt)")
    print(f"peak virtual     {memory['peak virtual'] / KB_PER_GB:.2f} GB")
    print(f"peak resident    {memory['peak resident'] / KB_PER_GB:.2f} GB")
    if cap is None:
        print("virtual cap      unlimited")
    else:
        print(f"virtual cap      {cap / KB_PER_GB:.2f} GB ({cap} kB)")
    print(f"margin           {memory_margin(memory)}")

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
    if cap is None:
        return fail("the build ran without a memory cap, so its margin cannot be checked")
    if free_share(memory) < MEMORY_MARGIN:
        return fail(f"peak virtual memory leaves less than {MEMORY_MARGIN:.0%} of the cap free")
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
    memory, reason = synth_memory(out_dir)
    if memory is None:
        return None, reason
    return {
        "cells": int(results["cells"]),
        "registers": results.get("registers", "?"),
        "area": float(results["area"]),
        "slack": worst,
        "tns": float(results["total negative slack"]),
        "failing": len(paths),
        "passed": "PASS" in (out_dir / "summary.txt").read_text(),
        "memory": memory,
    }, None


def memory_cells(memory):
    """Peak virtual GB and the margin in percent of the cap, as table cells."""
    share = free_share(memory)
    margin = "no cap" if share is None else f"{100 * share:.1f}"
    return f"{memory['peak virtual'] / KB_PER_GB:>7.2f}", f"{margin:>8}"


def unit_table(synth_dir, units):
    print(f"{'unit':<16} {'cells':>9} {'registers':>9} {'area um2':>10} "
          f"{'slack ps':>9} {'failing':>8} {'TNS ps':>11} {'virt GB':>7} {'margin %':>8}  result")
    status = 0
    for unit in units:
        figures, reason = synth_figures(Path(synth_dir) / f"{unit}_16")
        if figures is None:
            print(f"{unit:<16} no figures: {reason}")
            status = 1
            continue
        if not figures["passed"]:
            status = 1
        print(f"{unit:<16} {figures['cells']:>9} {figures['registers']:>9} "
              f"{figures['area']:>10.1f} {figures['slack']:>9.1f} {figures['failing']:>8} "
              f"{figures['tns']:>11.1f} {' '.join(memory_cells(figures['memory']))}  "
              f"{'pass' if figures['passed'] else 'FAIL'}")
    return status


# =============================================================================
# Layout
# =============================================================================
CORNERS = ("WC", "BC")
AREA_FIELDS = ("cell_area", "macro_area", "core_area", "utilization", "macros")
NUMBER = re.compile(r"^-?\d+(\.\d+)?$")
MAKE_ERROR = re.compile(r"^make(\[\d+\])?: \*\*\*")

# Sign-off timing targets, ps and fF
CLOCK = "clk"
CLOCK_PERIOD = 3000.0
UNCERTAINTY = {"setup": 60.0, "hold": 20.0}
PORT_DELAY = {"max": 600.0, "min": 50.0}
PORT_LOAD = 2.0
PORT_DRIVER = "BUFx2_ASAP7_75t_R"
CORNER_LIBS = {"WC": "_SS_", "BC": "_FF_"}

SDC_VALUE = r"(-?\d+(?:\.\d+)?)"
SDC_PORTS = re.compile(r"\[get_ports \{([^}]*)\}\]$")
SDC_DELAY = re.compile(rf"^set_(input|output)_delay {SDC_VALUE} -clock \[get_clocks \{{(\S+)\}}\]"
                       r"(?: -rise| -fall)? -(min|max) -add_delay \[get_ports")
SDC_CLOCK = re.compile(rf"^create_clock -name (\S+) -period {SDC_VALUE} \[get_ports \{{(\S+)\}}\]$")
SDC_UNCERTAINTY = re.compile(rf"^set_clock_uncertainty -(setup|hold) {SDC_VALUE} (\S+)$")
SDC_LOAD = re.compile(rf"^set_load -pin_load {SDC_VALUE} ")
SDC_DRIVER = re.compile(r"^set_driving_cell .*-lib_cell (\S+) ")
SDC_KEPT = ("current_design", "set_propagated_clock", "set_max_transition",
            "set_max_capacitance", "set_max_fanout")


def netlist_ports(netlist, top):
    """Input and output bits of the top module, or None on a port it cannot read."""
    ports = {"input": set(), "output": set()}
    in_top = False
    with netlist.open(errors="replace") as lines:
        for line in lines:
            words = line.replace(";", " ").split()
            if not in_top:
                in_top = words[:2] == ["module", top]
                continue
            if not words or words[0] not in ("input", "output", "inout"):
                if ports["input"] or ports["output"]:
                    break
                continue
            if words[0] == "inout" or len(words) not in (2, 3):
                return None
            if len(words) == 2:
                ports[words[0]].add(words[1])
                continue
            bounds = re.match(r"^\[(\d+):(\d+)\]$", words[1])
            if not bounds:
                return None
            low, high = sorted(int(bound) for bound in bounds.groups())
            ports[words[0]] |= {f"{words[2]}[{bit}]" for bit in range(low, high + 1)}
    return ports if ports["input"] and ports["output"] else None


def signoff_constraints(sdc, netlist, report_log, block):
    """Misses of the sign-off constraints and libraries, or a reason they are unread."""
    lines = sdc.read_text().replace("\\\n", " ").splitlines()
    design = [line.split()[1] for line in lines if line.startswith("current_design ")]
    if len(design) != 1:
        return None, f"{sdc} has no single current_design line"
    ports = netlist_ports(netlist, design[0])
    if ports is None:
        return None, f"ports of {design[0]} in {netlist} are unparsed"

    # Constraints of the final report stage
    clocks, uncertainty, loads, drivers = [], {}, {}, {}
    delays = defaultdict(list)
    misses = []
    for line in lines:
        if line.startswith("#") or not line.strip() or line.split()[0] in SDC_KEPT:
            continue
        clock = SDC_CLOCK.match(line)
        margin = SDC_UNCERTAINTY.match(line)
        delay = SDC_DELAY.match(line)
        load = SDC_LOAD.match(line)
        driver = SDC_DRIVER.match(line)
        targets = SDC_PORTS.search(line)
        if clock:
            clocks.append((clock.group(1), float(clock.group(2)), clock.group(3)))
        elif margin and margin.group(3) == CLOCK:
            uncertainty[margin.group(1)] = float(margin.group(2))
        elif delay and targets:
            for port in targets.group(1).split():
                delays[(delay.group(1), port)].append(
                    (delay.group(4), float(delay.group(2)), delay.group(3)))
        elif load and targets:
            loads.update((port, float(load.group(1))) for port in targets.group(1).split())
        elif driver and targets:
            drivers.update((port, driver.group(1)) for port in targets.group(1).split())
        else:
            return None, f"unparsed line in {sdc}: {line[:160]}"
    if clocks != [(CLOCK, CLOCK_PERIOD, CLOCK)]:
        misses.append(f"clocks {clocks} are not {CLOCK} at {CLOCK_PERIOD:.0f} ps")
    if uncertainty != UNCERTAINTY:
        misses.append(f"clock uncertainty {uncertainty}")
    for direction in ("input", "output"):
        open_ports = []
        for port in sorted(ports[direction] - {CLOCK}):
            given = sorted(delays.pop((direction, port), []))
            if {(bound, value) for bound, value, _ in given} != set(PORT_DELAY.items()) \
                    or {clock for _, _, clock in given} != {CLOCK}:
                open_ports.append(port)
        if open_ports:
            misses.append(f"{len(open_ports)} {direction}s without a {PORT_DELAY['min']:.0f} ps "
                          f"minimum and {PORT_DELAY['max']:.0f} ps maximum delay "
                          f"({', '.join(open_ports[:3])})")
    if delays:
        misses.append(f"port delays on {len(delays)} other pins ({list(delays)[0][1]})")
    if any(loads.get(port) != PORT_LOAD for port in ports["output"]):
        misses.append(f"outputs without a {PORT_LOAD} fF load")
    if any(drivers.get(port) != PORT_DRIVER for port in ports["input"] - {CLOCK}):
        misses.append(f"inputs without a {PORT_DRIVER} driver")

    # Libraries, constraints and parasitics of the final report stage
    libraries = defaultdict(set)
    read_sdc, read_spef = [], []
    for line in report_log.read_text(errors="replace").splitlines():
        words = line.split()
        if words[:2] == ["read_liberty", "-corner"] and len(words) == 4:
            libraries[words[2]].add(Path(words[3]).name)
        elif words[:1] == ["read_sdc"]:
            read_sdc.append(line)
        elif words[:1] == ["read"] and len(words) > 1 and words[1].endswith("/6_final.spef"):
            read_spef.append(line)
    families = {}
    for corner, mark in CORNER_LIBS.items():
        cells = {name for name in libraries.pop(corner, ()) if name.startswith("asap7sc7p5t_")}
        if not cells or any(mark not in name for name in cells):
            misses.append(f"corner {corner} is not timed with {mark.strip('_')} libraries only")
        families[corner] = {name.split(mark)[0] for name in cells}
    if libraries or families["WC"] != families["BC"]:
        misses.append("the corners are not timed with the same cell libraries")
    if len(read_sdc) != 1 or not read_sdc[0].endswith(f"/{block}/base/6_1_fill.sdc"):
        misses.append(f"{report_log} does not read exactly {sdc.name}")
    if len(read_spef) != 1:
        misses.append(f"{report_log} times without the extracted parasitics")
    figures = {"period": clocks[0][1] if clocks else None, "uncertainty": uncertainty,
               "inputs": len(ports["input"]), "outputs": len(ports["output"]),
               "libraries": {corner: len(names) for corner, names in families.items()}}
    return (misses, figures), None


def layout_figures(flow_dir, block):
    """Sign-off figures of one routed block, or a reason it has none."""
    flow_dir = Path(flow_dir)
    variant = Path("asap7") / block / "base"
    reports_dir = flow_dir / "reports" / variant
    logs_dir = flow_dir / "logs" / variant
    results_dir = flow_dir / "results" / variant
    summary = reports_dir / "6_signoff.txt"
    drc = reports_dir / "5_route_drc.rpt"
    route_metrics = logs_dir / "5_2_route.json"
    report_log = logs_dir / "6_report.log"
    netlist = results_dir / "6_final.v"
    sdc = results_dir / "6_1_fill.sdc"
    run_netlist = results_dir / "1_2_yosys.v"
    flow_log = flow_dir.parent / "flow.log"
    reports = (summary, drc, route_metrics, report_log, netlist, sdc)
    for path in reports + (run_netlist, flow_log):
        if not path.is_file():
            return None, f"{path} is missing"

    # Reports of this run, from a flow that finished. The layout target copies
    # the netlist in first and the flow log is closed last, so a report outside
    # that span is left from another run.
    for path in reports:
        if path.stat().st_mtime < run_netlist.stat().st_mtime:
            return None, f"{path} is older than this run's netlist"
        if path.stat().st_mtime > flow_log.stat().st_mtime:
            return None, f"{path} is newer than {flow_log}"
    log_lines = flow_log.read_text(errors="replace").splitlines()
    if any(MAKE_ERROR.match(line) for line in log_lines):
        return None, f"{flow_log} shows a failed flow step"
    log_tail = [line for line in log_lines if not line.startswith("make")]
    if not log_tail or not log_tail[-1].startswith("Total "):
        return None, f"{flow_log} does not end with the flow's time summary"

    figures = {"slack": {}}
    for line in summary.read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[0] in ("setup", "hold") and words[1] in CORNERS:
            key = (words[0], words[1])
        elif len(words) == 2 and words[0] in ("routed",) + AREA_FIELDS:
            key = words[0]
        else:
            return None, f"unparsed line in {summary}: {line}"
        if not NUMBER.match(words[-1]) or (key == "routed" and words[1] not in ("0", "1")):
            return None, f"unparsed line in {summary}: {line}"
        if key in figures or key in figures["slack"]:
            return None, f"repeated line in {summary}: {line}"
        if isinstance(key, tuple):
            figures["slack"][key] = float(words[2])
        elif key == "routed":
            figures["routed"] = words[1] == "1"
        else:
            figures[key] = int(words[1]) if key == "macros" else float(words[1])
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in figures["slack"]:
                return None, f"{summary} has no {check} slack for corner {corner}"
    for key in ("routed",) + AREA_FIELDS:
        if key not in figures:
            return None, f"{summary} has no '{key}' line"

    # The router's metrics repeat some keys, so each count must be given once
    # or with one value. Violations that it leaves out of its count still fail.
    metrics = json.loads(route_metrics.read_text(), object_pairs_hook=lambda pairs: pairs)
    figures["drc"] = 0
    for key in ("detailedroute__route__drc_errors", "detailedroute__route__drc_errors_not_counted"):
        counts = {value for name, value in metrics if name == key}
        if len(counts) != 1 or type(min(counts)) is not int:
            return None, f"{route_metrics} has no single '{key}' count"
        figures["drc"] += counts.pop()
    drc_lines = [line for line in drc.read_text().splitlines() if line.strip()]
    figures["drc_listed"] = sum(1 for line in drc_lines if line.startswith("violation type"))
    if drc_lines and not figures["drc_listed"]:
        return None, f"unparsed line in {drc}: {drc_lines[0]}"

    constraints, reason = signoff_constraints(sdc, netlist, report_log, block)
    if constraints is None:
        return None, reason
    figures["constraint_misses"], figures["constraints"] = constraints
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
                stages.append((log.stem, match.group(1), int(match.group(2)) / KB_PER_GB))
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
    return misses + figures["constraint_misses"]


def check_layout(flow_dir, block, cap_kb):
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
    timing = figures["constraints"]
    print(f"sign-off clock {CLOCK} {timing['period']} ps, uncertainty {timing['uncertainty']}, "
          f"{timing['inputs']} inputs, {timing['outputs']} outputs, "
          f"cell libraries per corner {timing['libraries']}")
    stages = stage_resources(flow_dir, block)
    if "5_2_route" not in [stage for stage, _, _ in stages]:
        return fail("the detailed routing log has no time and peak memory line")
    print(f"\n{'stage':<24} {'time':>10} {'peak GB':>8}")
    for stage, wall, peak in stages:
        print(f"{stage:<24} {wall:>10} {peak:>8.2f}")

    # The stage peaks are resident sizes, while the cap bounds virtual memory
    stage, _, peak = max(stages, key=lambda item: item[2])
    cap = "no virtual-memory cap" if cap_kb is None else \
        f"against a virtual-memory cap of {cap_kb / KB_PER_GB:.2f} GB ({cap_kb} kB)"
    print(f"largest stage peak {peak:.2f} GB resident ({stage}), {cap}")
    misses = layout_verdicts(figures)
    if misses:
        return fail("layout misses sign-off: " + ", ".join(misses))
    print("PASS: routed, DRC clean, setup and hold met at WC and BC")
    return 0


# =============================================================================
# Equivalence
# =============================================================================
def equiv_verdict(eq_dir, netlist):
    """pass, FAIL or a reason that no verdict exists for the routed netlist."""
    status_file = Path(eq_dir) / "status.txt"
    proved = Path(eq_dir) / "in" / "net.v"
    if not status_file.is_file():
        return "not run"
    if not proved.is_file() or not netlist.is_file() \
            or not filecmp.cmp(proved, netlist, shallow=False):
        return "stale"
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
    print(f"{'block':<18} {'syn ps':>8} {'fail':>6} {'area um2':>10} {'syn GB':>6} {'WC su':>8} "
          f"{'WC ho':>7} {'BC su':>8} {'BC ho':>7} {'util %':>6} {'mac':>4} {'DRC':>4} "
          f"{'routed':>6} {'equiv':>8}  synthesis from")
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
        verdict = equiv_verdict(build_dir / "pnr" / block / "eqcheck",
                                build_dir / "pnr" / block / "flow" / "results" / "asap7" / block /
                                "base" / "6_final.v")

        cells = [f"{block:<18}"]
        if synth:
            cells += [f"{synth['slack']:>8.1f}", f"{synth['failing']:>6}", f"{synth['area']:>10.1f}",
                      f"{synth['memory']['peak virtual'] / KB_PER_GB:>6.2f}"]
            if not synth["passed"]:
                notes.append(f"{block}: synthesis misses its check, see its summary.txt")
                status = 1
        else:
            cells += [f"{'-':>8}", f"{'-':>6}", f"{'-':>10}", f"{'-':>6}"]
            status = 1
        if layout:
            for check, corner, width in (("setup", "WC", 8), ("hold", "WC", 7),
                                         ("setup", "BC", 8), ("hold", "BC", 7)):
                cells.append(f"{layout['slack'][(check, corner)]:>{width}.1f}")
            cells += [f"{layout['utilization']:>6.1f}", f"{layout['macros']:>4}",
                      f"{max(layout['drc'], layout['drc_listed']):>4}",
                      f"{'yes' if layout['routed'] else 'no':>6}"]
            misses = layout_verdicts(layout)
            if misses:
                notes.append(f"{block}: layout misses sign-off: {', '.join(misses)}")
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


def cap_kb(text):
    """A ulimit -v figure in kB, None for unlimited."""
    if text == "unlimited":
        return None
    if not text.isdigit():
        raise argparse.ArgumentTypeError(f"'{text}' is neither kB nor unlimited")
    return int(text)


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
    layout.add_argument("--cap-kb", type=cap_kb, required=True,
                        help="virtual-memory cap of the flow (ulimit -v), kB or unlimited")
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
    return check_layout(args.flow_dir, args.block, args.cap_kb)


if __name__ == "__main__":
    sys.exit(main())
