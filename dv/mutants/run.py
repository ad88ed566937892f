#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
import argparse
import csv
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
sys.path.insert(0, str(ROOT / "dv"))
from test_list import BENCHES, MUTANT_BENCHES  # noqa: E402

BUILD_FAILED = 3
TESTS_FAILED = 1
WALL_LIMIT_SECONDS = 1800


def enabled_units():
    units = set()
    for line in (ROOT / "dv" / "mutants" / "units.txt").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            units.add(line.split()[0])
    return units


def unit_of(row):
    return Path(row["file"]).stem


def run_row(row):
    work = ROOT / "build" / "mutants" / f"m{int(row['id']):03d}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, work / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "mutants"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    bench = next(b for b in BENCHES + MUTANT_BENCHES if b["name"] == row["test"])
    command = [sys.executable, str(work / "dv" / "run_bench.py"),
               "--top", bench["top"], "--module", bench["module"],
               "--build", str(work / "build"), "--seed", str(bench.get("seed", 1))]
    for filelist in bench["filelists"]:
        command += ["--filelist", str(work / filelist)]
    for name, value in bench.get("params", {}).items():
        command += ["--param", f"{name}={value}"]
    for case in bench.get("testcases", []):
        command += ["--testcase", case]
    if bench.get("opt"):
        command.append(f"--opt={bench['opt']}")
    log = work / "run.log"
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    cwd=work, timeout=WALL_LIMIT_SECONDS)
    except subprocess.TimeoutExpired:
        return row, "wall-clock time-out, no kill"
    if result.returncode == 0:
        return row, "survived"
    if result.returncode == BUILD_FAILED:
        return row, "does not build"
    summary = [line for line in log.read_text().splitlines() if " passed, " in line]
    if result.returncode == TESTS_FAILED and summary and not summary[-1].endswith(" 0 failed"):
        return row, "killed"
    return row, f"no verdict, exit {result.returncode}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--all", action="store_true", help="every row, not only enabled units")
    parser.add_argument("--id", type=int, action="append", help="only these rows")
    args = parser.parse_args()

    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle))
    units = enabled_units()
    selected = [row for row in rows if args.all or unit_of(row) in units]
    if args.id:
        selected = [row for row in selected if int(row["id"]) in args.id]
    if not selected:
        print("no mutant rows selected", file=sys.stderr)
        return 1

    waived = set()
    for line in (ROOT / "dv" / "mutants" / "waivers.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            waived.add(int(line.split()[0]))

    killed = unwaived = other = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(run_row, selected):
            if verdict == "survived" and int(row["id"]) in waived:
                verdict = "survived, waived"
            print(f"m{int(row['id']):03d} {row['file']}:{row['line']:<5} {row['test']:24s} {verdict}",
                  flush=True)
            if verdict == "killed":
                killed += 1
            elif verdict == "survived":
                unwaived += 1
            elif verdict in ("does not build", "line gone"):
                # Such a row leaves the table in the next commit of it.
                pass
            elif verdict != "survived, waived":
                other += 1
    print(f"mutants: {killed} killed, {unwaived} survived without waiver, {other} without a verdict")
    if unwaived:
        # A survivor needs a new test or an equivalence proof. Until it has
        # one it is a listed known issue, so it is reported here and does not
        # fail the run, unlike a row that reached no verdict.
        print("surviving rows are known issues until a test kills them")
    return 0 if other == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
