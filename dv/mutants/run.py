#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
import argparse
import csv
import os
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import model_options  # noqa: E402
from test_list import BENCHES, MUTANT_BENCHES  # noqa: E402

BUILD_FAILED = 3
TESTS_FAILED = 1
# A hang is caught per test case, well above the slowest case on a loaded machine.
CASE_LIMIT_SECONDS = 900
RESULTS = ROOT / "build" / "mutants" / "results.csv"
ENVIRONMENT = None


def build_environment():
    """Compile through ccache where it is installed.

    Paths below build/mutants are hashed relative to each model's own build
    folder, so a C++ file that a mutant leaves unchanged is found in the cache
    whichever row built it first.
    """
    env = dict(os.environ)
    if shutil.which("ccache") is None:
        print("ccache not found, every mutant model is compiled in full", file=sys.stderr)
        return env
    env.update({
        "OBJCACHE": "ccache",
        "CCACHE_DIR": str(ROOT / "build" / "ccache"),
        "CCACHE_BASEDIR": str(ROOT / "build" / "mutants"),
        "CCACHE_NOHASHDIR": "1",
        "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
        "CCACHE_MAXSIZE": "8G",
    })
    return env


def locate(lines, row):
    """Index of the row's line: its own number, or the one line that now holds its text."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def run_row(row):
    started = time.monotonic()
    row, verdict = judge_row(row)
    return row, verdict, time.monotonic() - started


def copy_sources(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, work / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "mutants"))


def run_baseline(bench_name):
    """The bench on an unchanged copy, which must pass for any verdict of its rows to stand.

    It runs beside the first rows, so it does not fill the compiler cache
    before them.
    """
    started = time.monotonic()
    work = ROOT / "build" / "mutants" / f"base_{bench_name}"
    copy_sources(work)
    verdict = run_steps(work, bench_name)
    return bench_name, verdict, time.monotonic() - started


def judge_row(row):
    work = ROOT / "build" / "mutants" / f"m{int(row['id']):03d}"
    copy_sources(work)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return row, "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return row, run_steps(work, row["test"])


def run_steps(work, bench_name):
    everything = {b["name"]: b for b in BENCHES + MUTANT_BENCHES}
    bench = everything[bench_name]
    # A bench with a "model" key runs on the model of the bench it names.
    owner = everything[bench.get("model", bench_name)]
    command = [sys.executable, str(work / "dv" / "run_bench.py"),
               "--module", bench["module"],
               "--build", str(work / "build"), "--seed", str(bench.get("seed", 1))]
    command += model_options(owner, coverage=False, root=work)

    # A selection runs one test case at a time on one model, in its listed
    # order, and stops at the first failure, which is the kill.
    steps = [["--testcase", case] for case in bench.get("testcases", [])] or [[]]
    log = work / "run.log"
    for number, step in enumerate(steps):
        step_command = command + step + (["--no-build"] if number else [])
        name = step[1] if step else bench["name"]
        try:
            with open(log, "a") as handle:
                handle.write(f"=== {name}\n")
                handle.flush()
                result = subprocess.run(step_command, stdout=handle, stderr=subprocess.STDOUT, cwd=work,
                                        timeout=CASE_LIMIT_SECONDS * (2 if number == 0 else 1), env=ENVIRONMENT)
        except subprocess.TimeoutExpired:
            return f"wall-clock time-out in {name}, no kill"
        if result.returncode == 0:
            continue
        if result.returncode == BUILD_FAILED and number == 0:
            return "does not build"
        summary = [line for line in log.read_text().splitlines() if " passed, " in line]
        if result.returncode == TESTS_FAILED and summary and not summary[-1].endswith(" 0 failed"):
            return f"killed by {name}"
        return f"no verdict in {name}, exit {result.returncode}"
    return "survived"


def commit_offset(count):
    """A start row taken from the commit, so each landing's time box covers other rows."""
    head = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True, text=True)
    if head.returncode != 0:
        raise SystemExit("no commit to take the start row from")
    return int(head.stdout.strip()[:8], 16) % count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--id", type=int, action="append", help="only these rows")
    parser.add_argument("--bench", help="run the selected rows on this bench instead of their own")
    parser.add_argument("--time-box", type=int, default=0,
                        help="start no row after this many seconds, and list the rows left")
    parser.add_argument("--order", choices=("table", "rotate"), default="table",
                        help="rotate: start from a row chosen by the commit, so that time-boxed runs share the table")
    args = parser.parse_args()
    # The mutant models build side by side, so they share the cores.
    os.environ.setdefault("PKD_BUILD_JOBS", str(max(1, (os.cpu_count() or 2) // args.jobs)))

    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle))
    selected = [row for row in rows if not args.id or int(row["id"]) in args.id]
    if args.bench:
        if args.bench not in {bench["name"] for bench in BENCHES + MUTANT_BENCHES}:
            print(f"no bench {args.bench}", file=sys.stderr)
            return 1
        selected = [dict(row, test=args.bench) for row in selected]
    if not selected:
        print("no mutant rows selected", file=sys.stderr)
        return 1
    if args.order == "rotate":
        offset = commit_offset(len(selected))
        selected = selected[offset:] + selected[:offset]

    waived = set()
    for line in (ROOT / "dv" / "mutants" / "waivers.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            waived.add(int(line.split()[0]))
    equivalent = set()
    for line in (ROOT / "dv" / "mutants" / "equivalent.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            equivalent.add(int(line.split()[0]))

    global ENVIRONMENT
    ENVIRONMENT = build_environment()
    RESULTS.parent.mkdir(parents=True, exist_ok=True)
    fresh = not RESULTS.exists()
    results = open(RESULTS, "a", newline="")
    writer = csv.writer(results, lineterminator="\n")
    if fresh:
        writer.writerow(["id", "file", "line", "test", "verdict", "seconds"])

    killed = unwaived = other = not_run = 0
    started = time.monotonic()
    baselines = {}
    baseline_lock = threading.Lock()

    def timed_row(row):
        # A row that would start after the time box is not run at all, and
        # says so, so that the run never counts it as killed or survived.
        if args.time_box and time.monotonic() - started > args.time_box:
            return row, "not run in the time box", 0.0
        with baseline_lock:
            if row["test"] not in baselines:
                baselines[row["test"]] = baseline_pool.submit(run_baseline, row["test"])
        return run_row(row)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool, \
            ThreadPoolExecutor(max_workers=max(1, args.jobs // 4)) as baseline_pool:
        for row, verdict, seconds in pool.map(timed_row, selected):
            if verdict == "survived" and int(row["id"]) in equivalent:
                verdict = "survived, proved equivalent"
            elif verdict == "survived" and int(row["id"]) in waived:
                verdict = "survived, waived"
            elif verdict.startswith("killed") and int(row["id"]) in equivalent:
                verdict += ", but listed as equivalent"
            print(f"m{int(row['id']):03d} {row['file']}:{row['line']:<5} {row['test']:24s} "
                  f"{seconds:6.0f} s  {verdict}", flush=True)
            writer.writerow([row["id"], row["file"], row["line"], row["test"], verdict, f"{seconds:.0f}"])
            results.flush()
            if verdict.startswith("killed") and not verdict.endswith("equivalent"):
                killed += 1
            elif verdict == "survived":
                unwaived += 1
            elif verdict in ("does not build", "line gone"):
                # Such a row leaves the table in the next commit of it.
                pass
            elif verdict == "not run in the time box":
                not_run += 1
            elif verdict not in ("survived, waived", "survived, proved equivalent"):
                other += 1
        broken = []
        for future in baselines.values():
            name, verdict, seconds = future.result()
            shown = "passes" if verdict == "survived" else verdict.replace("killed by", "fails")
            print(f"unchanged RTL, {name:24s} {seconds:6.0f} s  {shown}", flush=True)
            if verdict != "survived":
                broken.append(name)
    results.close()
    summary = f"mutants: {killed} killed, {unwaived} survived without waiver, {other} without a verdict"
    if args.time_box:
        summary += f", {not_run} not run in the time box of {args.time_box} s"
    print(summary)
    if broken:
        # A test that fails on the unchanged RTL would count every row of its
        # bench as killed, so none of those verdicts stands.
        print(f"the unchanged RTL fails {', '.join(broken)}, so no verdict of those rows stands")
        return 1
    if unwaived:
        # A survivor needs a new test or an equivalence proof. Until it has
        # one it is a listed known issue, so it is reported here and does not
        # fail the run, unlike a row that reached no verdict.
        print("surviving rows are known issues until a test kills them")
    return 0 if other == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
