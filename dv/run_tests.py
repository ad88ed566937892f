#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the test list and total the results
# =============================================================================
import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from test_list import BENCHES, FULL_BENCHES

ROOT = Path(__file__).resolve().parent.parent


def known_failures():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def run_bench(bench, coverage, log_dir):
    command = [
        sys.executable, str(ROOT / "dv" / "run_bench.py"),
        "--top", bench["top"],
        "--module", bench["module"],
        "--build", str(ROOT / "build" / "test" / bench["name"]),
        "--seed", str(bench.get("seed", 1)),
    ]
    for filelist in bench["filelists"]:
        command += ["--filelist", str(ROOT / filelist)]
    for name, value in bench.get("params", {}).items():
        command += ["--param", f"{name}={value}"]
    for case in bench.get("testcases", []):
        command += ["--testcase", case]
    for name in bench.get("defines", []):
        command += ["--define", name]
    if bench.get("opt"):
        command.append(f"--opt={bench['opt']}")
    if coverage and bench.get("coverage", True):
        command.append("--coverage")
    log = log_dir / f"{bench['name']}.log"
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT)
    return bench, result.returncode, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--only", action="append", help="bench names to run")
    parser.add_argument("--full", action="store_true", help="the LANES = 16 top level instead")
    args = parser.parse_args()

    # The benches build side by side, so they share the cores between them.
    os.environ.setdefault("PKD_BUILD_JOBS", str(max(2, (os.cpu_count() or 2) // args.jobs)))

    log_dir = ROOT / "build" / "test" / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    benches = [b for b in (FULL_BENCHES if args.full else BENCHES)
               if not args.only or b["name"] in args.only]
    known = known_failures()

    passed = failed = known_failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for bench, code, seconds, log in pool.map(
            lambda b: run_bench(b, args.coverage, log_dir), benches
        ):
            name = bench["name"]
            if code == 0:
                passed += 1
                verdict = "PASS"
            elif name in known:
                known_failed += 1
                verdict = "KNOWN ISSUE: " + known[name]
            else:
                failed += 1
                verdict = "FAIL"
            summary = [line for line in log.read_text().splitlines() if " passed, " in line]
            detail = summary[-1] if summary else "no result line"
            print(f"{name:32s} {seconds:7.1f} s  {verdict}  ({detail})", flush=True)

    if known_failed:
        print(f"{known_failed} benches fail on listed known issues and do not fail the run")
    print(f"benches: {passed} passed, {failed} failed")
    return 1 if failed or passed + known_failed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
