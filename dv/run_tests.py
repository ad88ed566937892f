#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the test list and total the results
# =============================================================================
import argparse
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

from test_list import ACCURACY_BENCHES, BENCHES, FULL_BENCHES, LOCK_BENCHES, SLIP_BENCHES

ROOT = Path(__file__).resolve().parent.parent
MODEL_DIR = ROOT / "build" / "models"


# Lines of the known failures that other scripts read
OTHER_LISTS = ("coverage", "mutants")
KNOWN_LINE = re.compile(r"(\S+) (\S+) /([^/]+)/ (.+)")
# exit code of run_bench.py when a test case fails
TESTS_FAILED = 1


def known_failures(everything):
    """Listed failures by (bench, test case), each as its message pattern and reason.

    A line that does not parse, or that names a bench or test case the lists
    do not run, stops the run, because it would excuse nothing.
    """
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#") or line.split()[0] in OTHER_LISTS:
            continue
        match = KNOWN_LINE.fullmatch(line)
        if not match:
            sys.exit(f"{path.name} line {number}: not of the form bench cases /pattern/ reason")
        name, cases, pattern, reason = match.groups()
        bench = everything.get(name)
        if bench is None:
            sys.exit(f"{path.name} line {number}: no bench is named {name}")
        for case in cases.split(","):
            if "testcases" in bench and case not in bench["testcases"]:
                sys.exit(f"{path.name} line {number}: bench {name} does not run {case}")
            if (name, case) in known:
                sys.exit(f"{path.name} line {number}: {name} {case} is listed twice")
            known[(name, case)] = (re.compile(pattern), reason)
    return known


def read_results(path):
    """Test cases of a results file, each None if it passed, else its failure type and first message line."""
    cases = {}
    for case in ElementTree.parse(path).iter("testcase"):
        problems = [item for item in case if item.tag in ("failure", "error", "skipped")]
        if not problems:
            cases[case.get("name")] = None
            continue
        lines = (problems[0].get("message") or "").splitlines()
        cases[case.get("name")] = (problems[0].get("type", problems[0].tag), lines[0] if lines else "")
    return cases


def sort_failures(bench, code, known):
    """Test cases of a bench that failed as listed, that failed otherwise, and that are listed but pass.

    A listed case is excused only by an AssertionError whose first message
    line matches its pattern in whole. A missing results file, a case of the
    bench without a result and an exit code that does not agree with the
    results each count as a failure of their own.
    """
    path = ROOT / "build" / "test" / bench["name"] / "results.xml"
    if not path.exists():
        return [], [f"no results file, exit code {code}"], []
    try:
        cases = read_results(path)
    except ElementTree.ParseError as error:
        return [], [f"results file does not parse ({error}), exit code {code}"], []
    listed, other, passing = [], [], []
    for case in bench.get("testcases", []):
        if case not in cases:
            other.append(f"{case} has no result")
    for case, problem in cases.items():
        entry = known.get((bench["name"], case))
        if problem is None:
            if entry:
                passing.append(case)
        elif entry and problem[0] == "AssertionError" and entry[0].fullmatch(problem[1]):
            listed.append(case)
        else:
            other.append(f"{case} {problem[0]}: {problem[1]}")
    if not cases:
        other.append("no test case ran")
    if code != (TESTS_FAILED if listed or other else 0):
        other.append(f"exit code {code}")
    return listed, other, passing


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
        return bench, build_code, build_code, build_seconds, 0.0, log
    (ROOT / "build" / "test" / bench["name"] / "results.xml").unlink(missing_ok=True)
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
    return bench, build_code, result.returncode, build_seconds, time.time() - start, log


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

    # A bench with a "model" key runs on the model of the bench it names, so
    # each model is built once and its benches then run side by side.
    everything = {b["name"]: b for b in BENCHES + FULL_BENCHES + ACCURACY_BENCHES + LOCK_BENCHES + SLIP_BENCHES}
    known = known_failures(everything)
    owners = {b["name"]: everything[b.get("model", b["name"])] for b in benches}

    passed = failed = known_failed = 0
    listed_passing = []
    with ThreadPoolExecutor(max_workers=args.jobs) as builds, \
            ThreadPoolExecutor(max_workers=args.jobs) as runs:
        built = {}
        for owner in owners.values():
            if owner["name"] not in built:
                built[owner["name"]] = builds.submit(build_model, owner, args.coverage, log_dir)
        futures = [runs.submit(run_bench, b, owners[b["name"]], built[owners[b["name"]]["name"]],
                               args.coverage, log_dir) for b in benches]
        for future in as_completed(futures):
            bench, build_code, code, build_seconds, run_seconds, log = future.result()
            name = bench["name"]
            if build_code != 0:
                listed, other, passing = [], [f"model {owners[name]['name']} did not build"], []
            else:
                listed, other, passing = sort_failures(bench, code, known)
            if other:
                failed += 1
                verdict = "FAIL"
            elif listed:
                known_failed += 1
                verdict = "KNOWN ISSUE"
            else:
                passed += 1
                verdict = "PASS"
            summary = [line for line in log.read_text().splitlines() if " passed, " in line]
            detail = summary[-1] if summary else "no result line"
            print(f"{name:24s} build {build_seconds:6.0f} s  run {run_seconds:6.0f} s  {verdict}  ({detail})",
                  flush=True)
            for case in listed:
                print(f"    failed as listed: {case}: {known[(name, case)][1]}", flush=True)
            for text in other:
                print(f"    failed otherwise: {text}", flush=True)
            for case in passing:
                print(f"    listed but passes now: {case}", flush=True)
            listed_passing += [f"{name} {case}" for case in passing]

    if known_failed:
        print(f"{known_failed} benches fail only on listed known issues and do not fail the run")
    if listed_passing:
        print(f"{len(listed_passing)} listed test cases pass now: {', '.join(listed_passing)}")
    print(f"benches: {passed} passed, {failed} failed")
    return 1 if failed or passed + known_failed == 0 else 0

if __name__ == "__main__":
    sys.exit(main())
