#!/usr/bin/env python3
# =============================================================================
# equiv.py : prove a surviving mutant equivalent to the original RTL
# =============================================================================
import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
WORK = ROOT / "build" / "mutants" / "equiv"
MACRO_MODEL = ROOT / "dv" / "sim_models" / "fakeram7_64x256.v"
TIME_LIMIT_SECONDS = 1200


def locate(lines, row):
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def design_script(folder, top, parameters, defines=()):
    """Top file alone, with the modules below it read from their own files.

    The SRAM macro that the RAM wrapper places under PKD_RAM_MACROS is read
    as a black box, so the proof compares the pins that drive it and the use
    of its read data.
    """
    chparam = "".join(f" -chparam {name} {value}" for name, value in parameters.items())
    # Set for every file, also the ones that the hierarchy loads from the folder
    options = "".join(f"verilog_defines -D{name}\n" for name in defines)
    return (f"{options}read_verilog -lib {MACRO_MODEL}\n"
            f"read_verilog -sv -I{folder} {folder / (top + '.v')}\n"
            f"hierarchy -top {top} -libdir {folder}{chparam}\n"
            f"prep -top {top}\n")


def match_section(unmatched):
    """Registers left out of the matching, so that a proof reasons across them."""
    if not unmatched:
        return ""
    lines = "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n" for name in unmatched)
    return f"[match *]\n{lines}\n"


def strategy_section(depth):
    """A combinational proof per partition, or k-induction where registers are unmatched."""
    if depth is None:
        return "[strategy sat]\nuse sat\ndepth 10\n"
    return f"[strategy sby]\nuse sby\ndepth {depth}\nengine smtbmc yices\n"


def mutant_copies(row):
    """Gold and gate folders of the RTL, the gate with the row applied, or None if its line is gone."""
    work = WORK / f"m{int(row['id']):03d}"
    if work.exists():
        shutil.rmtree(work)
    gold = work / "gold"
    gate = work / "gate"
    for folder in (gold, gate):
        folder.mkdir(parents=True)
        for path in (ROOT / "rtl").iterdir():
            if path.suffix in (".v", ".vh"):
                shutil.copy(path, folder / path.name)

    # Mutant on the gate side only
    target = gate / Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return work, gold, gate


def run_limited(command, log, cwd):
    """Exit code of a command within the time limit, or None after a time-out."""
    with open(log, "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                   start_new_session=True)
        try:
            return process.wait(timeout=TIME_LIMIT_SECONDS)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            return None


def prove(row, top, parameters, unmatched=(), depth=None, defines=()):
    copies = mutant_copies(row)
    if copies is None:
        return "line gone"
    work, gold, gate = copies
    config = work / "equiv.eqy"
    config.write_text("[gold]\n" + design_script(gold, top, parameters, defines) + "\n"
                      "[gate]\n" + design_script(gate, top, parameters, defines) + "\n"
                      + match_section(unmatched) + strategy_section(depth))
    log = work / "eqy.log"
    returncode = run_limited(["eqy", "-f", "-d", str(work / "run"), str(config)], log, work)
    if returncode is None:
        return "no verdict, time-out"
    text = log.read_text()
    if returncode == 0 and "Successfully proved designs equivalent" in text:
        return "equivalent"
    if "Failed to prove equivalence" in text:
        return "not proved equivalent"
    return f"no verdict, exit {returncode}"


def prove_from_reset(row, top, parameters, resets, defines, bound=None):
    """Both copies from one arbitrary state, with reset held in the first cycle.

    The sequential check compares every output at every cycle for every input
    sequence. Where it gives no verdict, a bound asks only that no output
    differs within that many cycles of the reset, which is a weaker result
    and is reported as such.
    """
    copies = mutant_copies(row)
    if copies is None:
        return "line gone"
    work, gold, gate = copies
    environment = dict(os.environ, PROOF_GOLD=str(gold), PROOF_GATE=str(gate), PROOF_TOP=top,
                       PROOF_PARAMS=" ".join(f"{name}={value}" for name, value in parameters.items()),
                       PROOF_DEFINES=" ".join(defines), PROOF_RESETS=",".join(resets), PROOF_OUT=str(work))
    with open(work / "miter.log", "w") as handle:
        built = subprocess.run(["yosys", "-q", "-y", str(Path(__file__).with_name("reset_miter.py"))],
                               stdout=handle, stderr=subprocess.STDOUT, cwd=work, env=environment)
    if built.returncode != 0 or not (work / "gate.aig").exists():
        return "no verdict, the copies did not build"
    returncode = run_limited(["yosys-abc", "-c", "dsec gold.aig gate.aig"], work / "dsec.log", work)
    text = (work / "dsec.log").read_text()
    if returncode is None:
        text = ""
    if "Networks are equivalent" in text:
        return "equivalent from reset"
    if "NOT EQUIVALENT" in text:
        return "not equivalent from reset"
    if bound is None:
        return "no verdict from reset" + (", time-out" if returncode is None else "")
    returncode = run_limited(["yosys-abc", "-c", f"miter gold.aig gate.aig; zero; bmc3 -F {bound}"],
                             work / "bmc.log", work)
    text = (work / "bmc.log").read_text()
    if returncode is not None and f"No output asserted in {bound} frames" in text:
        return f"no difference within {bound} cycles of reset"
    if "was asserted in frame" in text:
        return "not equivalent from reset"
    return "no verdict from reset" + (", time-out" if returncode is None else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", type=int, action="append", required=True)
    parser.add_argument("--top", help="module to compare, the row's own module unless given")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    parser.add_argument("--unmatched", action="append", default=[], help="register left unmatched")
    parser.add_argument("--depth", type=int, help="induction depth, for a proof across unmatched registers")
    parser.add_argument("--from-reset", action="store_true",
                        help="compare from one arbitrary state with reset held in the first cycle")
    parser.add_argument("--reset", action="append", help="reset input held in the first cycle (aresetn unless given)")
    parser.add_argument("--define", action="append", default=[], help="preprocessor define of both copies")
    parser.add_argument("--bound", type=int, help="from reset: cycles of a bounded check where the full one has no verdict")
    args = parser.parse_args()
    parameters = dict(item.split("=", 1) for item in args.param)

    with open(TABLE) as handle:
        rows = {int(row["id"]): row for row in csv.DictReader(handle)}
    failed = 0
    for number in args.id:
        row = rows[number]
        top = args.top or Path(row["file"]).stem
        if args.from_reset:
            verdict = prove_from_reset(row, top, parameters, args.reset or ["aresetn"], args.define, args.bound)
        else:
            verdict = prove(row, top, parameters, args.unmatched, args.depth, args.define)
        shown = " ".join(f"{name}={value}" for name, value in parameters.items())
        print(f"m{number:03d} {row['file']}:{row['line']} as {top} {shown}: {verdict}", flush=True)
        failed += not verdict.startswith("equivalent")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
