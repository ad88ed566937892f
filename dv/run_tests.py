#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the test list and total the results
# =============================================================================
import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

from test_list import ACCURACY_BENCHES, BENCHES, FULL_BENCHES, LOCK_BENCHES, SLIP_BENCHES

ROOT = Path(__file__).resolve().parent.parent
MODEL_DIR = ROOT / "build" / "models"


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


def model_options(bench, coverage, root=ROOT):
    """Options of run_bench.py that say which model a bench needs, from a tree at root."""
    options = ["--top", bench["top"]]
    for filelist in bench["filelists"]:
        options += ["--filelist", str(root / filelist)]
    for name, value in bench.get("params", {}).items():
        options += ["--param", f"{name}={value}"]
    for name in bench.get("defines", []):
        options += ["--define", name]
    if bench.get("opt"):
        options.append(f"--opt={bench['opt']}")
    if coverage and bench.get("coverage", True):
        options.append("--coverage")
    return options


def build_model(owner, coverage, log_dir):
    command = [sys.executable, str(ROOT / "dv" / "run_bench.py"), "--build-only",
               "--module", owner["module"], "--build", str(MODEL_DIR / owner["name"])]
    command += model_options(owner, coverage)
    log = log_dir / f"{owner['name']}.build.log"
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT)
    return result.returncode, time.time() - start


def run_bench(bench, owner, built, coverage, log_dir):
    """Runs one bench on its model once that model is built."""
    build_code, build_seconds = built.result()
    log = log_dir / f"{bench['name']}.log"
    if build_code != 0:
        log.write_text(f"model {owner['name']} did not build, see {owner['name']}.build.log\n")
        return bench, build_code, build_seconds, 0.0, log
    command = [
        sys.executable, str(ROOT / "dv" / "run_bench.py"), "--no-build",
        "--module", bench["module"],
        "--build", str(MODEL_DIR / owner["name"]),
        "--test-dir", str(ROOT / "build" / "test" / bench["name"]),
        "--seed", str(bench.get("seed", 1)),
    ]
    command += model_options(owner, coverage)
    for case in bench.get("testcases", []):
        command += ["--testcase", case]
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT)
    return bench, result.returncode, build_seconds, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--only", action="append", help="bench names to run")
    parser.add_argument("--full", action="store_true", help="the LANES = 16 top level instead")
    parser.add_argument("--accuracy", action="store_true", help="the accuracy grid instead")
    parser.add_argument("--lock", action="store_true", help="the lock grid from reset instead")
    parser.add_argument("--slips", action="store_true", help="the cycle slip run instead")
    args = parser.parse_args()

    # The benches build side by side, so they share the cores between them.
    os.environ.setdefault("PKD_BUILD_JOBS", str(max(2, (os.cpu_count() or 2) // args.jobs)))

    log_dir = ROOT / "build" / "test" / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    chosen = ACCURACY_BENCHES if args.accuracy else FULL_BENCHES if args.full else BENCHES
    if args.lock or args.slips:
        chosen = LOCK_BENCHES if args.lock else SLIP_BENCHES
    benches = [b for b in chosen if not args.only or b["name"] in args.only]
    unknown = sorted(set(args.only or []) - {b["name"] for b in chosen})
    if unknown or not benches:
        sys.exit(f"no bench of this list is named {', '.join(unknown) or 'in --only'}")
    known = known_failures()

    # A bench with a "model" key runs on the model of the bench it names, so
    # each model is built once and its benches then run side by side.
    everything = {b["name"]: b for b in BENCHES + FULL_BENCHES + ACCURACY_BENCHES + LOCK_BENCHES + SLIP_BENCHES}
    owners = {b["name"]: everything[b.get("model", b["name"])] for b in benches}

    passed = failed = known_failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as builds, \
            ThreadPoolExecutor(max_workers=args.jobs) as runs:
        built = {}
        for owner in owners.values():
            if owner["name"] not in built:
                built[owner["name"]] = builds.submit(build_model, owner, args.coverage, log_dir)
        futures = [runs.submit(run_bench, b, owners[b["name"]], built[owners[b["name"]]["name"]],
                               args.coverage, log_dir) for b in benches]
        for future in as_completed(futures):
            bench, code, build_seconds, run_seconds, log = future.result()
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
            print(f"{name:24s} build {build_seconds:6.0f} s  run {run_seconds:6.0f} s  {verdict}  ({detail})",
                  flush=True)

    if known_failed:
        print(f"{known_failed} benches fail on listed known issues and do not fail the run")
    print(f"benches: {passed} passed, {failed} failed")
    return 1 if failed or passed + known_failed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
