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
TIME_LIMIT_SECONDS = 1200


def locate(lines, row):
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def design_script(folder, top, parameters):
    """Top file alone, with the modules below it read from their own files.

    Case tables come out of prep as read-only memories, which the
    combinational strategy does not take, so they are mapped back to logic.
    """
    chparam = "".join(f" -chparam {name} {value}" for name, value in parameters.items())
    return (f"read_verilog -sv -I{folder} {folder / (top + '.v')}\n"
            f"hierarchy -top {top} -libdir {folder}{chparam}\n"
            f"prep -top {top}\n"
            f"memory_map\n")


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


def prove(row, top, parameters, unmatched=(), depth=None, jobs=1):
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
        return "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    config = work / "equiv.eqy"
    config.write_text("[gold]\n" + design_script(gold, top, parameters) + "\n"
                      "[gate]\n" + design_script(gate, top, parameters) + "\n"
                      + match_section(unmatched) + strategy_section(depth))
    log = work / "eqy.log"
    with open(log, "w") as handle:
        process = subprocess.Popen(["eqy", "-f", "-j", str(jobs), "-d", str(work / "run"), str(config)],
                                   stdout=handle, stderr=subprocess.STDOUT, cwd=work,
                                   start_new_session=True)
        try:
            returncode = process.wait(timeout=TIME_LIMIT_SECONDS)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            return "no verdict, time-out"
    text = log.read_text()
    if returncode == 0 and "Successfully proved designs equivalent" in text:
        return "equivalent"
    if "Failed to prove equivalence" in text:
        return "not proved equivalent"
    return f"no verdict, exit {returncode}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", type=int, action="append", required=True)
    parser.add_argument("--top", help="module to compare, the row's own module unless given")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    parser.add_argument("--unmatched", action="append", default=[], help="signal left unmatched, by name or pattern")
    parser.add_argument("--depth", type=int, help="induction depth, for a proof across unmatched registers")
    parser.add_argument("--jobs", type=int, default=1, help="partitions proved side by side")
    args = parser.parse_args()
    parameters = dict(item.split("=", 1) for item in args.param)

    with open(TABLE) as handle:
        rows = {int(row["id"]): row for row in csv.DictReader(handle)}
    failed = 0
    for number in args.id:
        row = rows[number]
        top = args.top or Path(row["file"]).stem
        verdict = prove(row, top, parameters, args.unmatched, args.depth, args.jobs)
        shown = " ".join(f"{name}={value}" for name, value in parameters.items())
        print(f"m{number:03d} {row['file']}:{row['line']} as {top} {shown}: {verdict}", flush=True)
        failed += verdict != "equivalent"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
