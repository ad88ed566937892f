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
from concurrent.futures import ThreadPoolExecutor, as_completed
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
HINTS = ROOT / "dv" / "mutants" / "kills.csv"
KNOWN = ROOT / "dv" / "known_failures.txt"
ENVIRONMENT = None
NO_TEST_RAN = 4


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
        "CCACHE_MAXSIZE": "2G",
    })
    return env


def locate(lines, row):
    """Index of the row's line: its own number, or the one line that now holds its text."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def run_row(row, hint, proof):
    started = time.monotonic()
    try:
        if proof is not None:
            verdict = run_proof(row, proof)
        else:
            row, verdict = judge_row(row, hint)
    except OSError as error:
        # A full disk or a lost file gives the row no verdict; the run goes
        # on, so that its summary and exit status still count the row.
        verdict = f"no verdict, the runner failed: {error}"
    return row, verdict, time.monotonic() - started


def run_proof(row, arguments):
    """A row listed as equivalent is judged by its proof, which is run again here."""
    command = [sys.executable, str(ROOT / "dv" / "mutants" / "equiv.py"), "--id", row["id"]] + arguments
    log = ROOT / "build" / "mutants" / f"proof_m{int(row['id']):03d}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT, env=ENVIRONMENT)
    said = log.read_text().strip().splitlines()
    outcome = said[-1].split(": ", 1)[-1] if said else "no output"
    if result.returncode == 0 and outcome.startswith("equivalent"):
        return f"proved {outcome}"
    return f"no verdict, the proof gave {outcome}"


def prune(work):
    """Remove a finished copy but its log, which --write-hints reads.

    A row's copy and model take about 220 MB, so the whole table kept on disk
    would need tens of gigabytes.
    """
    if not work.exists():
        return
    for entry in work.iterdir():
        if entry.name == "run.log":
            continue
        if entry.is_dir() and not entry.is_symlink():
            shutil.rmtree(entry, ignore_errors=True)
        else:
            entry.unlink(missing_ok=True)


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
    try:
        copy_sources(work)
        verdict = run_steps(work, bench_name)
    except OSError as error:
        verdict = f"no verdict, the runner failed: {error}"
    finally:
        prune(work)
    return bench_name, verdict, time.monotonic() - started


def judge_row(row, hint):
    work = ROOT / "build" / "mutants" / f"m{int(row['id']):03d}"
    try:
        copy_sources(work)
        target = work / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        index = locate(lines, row)
        if index is None:
            return row, "line gone"
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
        return row, run_steps(work, row["test"], hint)
    finally:
        prune(work)


def run_steps(work, bench_name, hint=None):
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
    # A whole bench runs without the cases that the known failures list for
    # it, which fail on the unchanged RTL too and so can kill no row.
    steps = [["--testcase", case] for case in bench.get("testcases", [])] \
        or [[word for case in listed_failures(bench_name) for word in ("--exclude", case)]]
    # The case that killed the row in the last runs goes first, so that a
    # row that is still killed usually takes one case. It changes the order
    # only, never the cases run before a row is called a survivor.
    listed = bench.get("testcases")
    if hint and (not listed or hint in listed):
        steps = [["--testcase", hint]] + [step for step in steps if step != ["--testcase", hint]]
    else:
        hint = None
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
        if result.returncode == NO_TEST_RAN and hint and number == 0:
            # The hinted case is gone from the bench
            continue
        text = log.read_text().splitlines()
        summary = [line for line in text if " passed, " in line]
        if result.returncode == TESTS_FAILED and summary and not summary[-1].endswith(" 0 failed"):
            failed = [line.split(": ", 1)[1].split()[0] for line in text if line.startswith("failed tests: ")]
            return f"killed by {failed[-1] if failed else name}"
        return f"no verdict in {name}, exit {result.returncode}"
    return "survived"


def read_hints():
    """Row id to the case that killed it and the seconds it took, from the last runs."""
    hints = {}
    if HINTS.exists():
        for line in HINTS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                number, case, seconds = line.split(",")
                hints[number] = (case, float(seconds))
    return hints


def first_failure(log):
    """Name of the first test that failed in a row's log, if the log names one."""
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            words = line.split()
            if len(words) >= 3 and words[0] == "**" and words[2] == "FAIL" and "." in words[1]:
                return words[1].rsplit(".", 1)[1]
    return ""


def write_hints(folder):
    results = folder / "results.csv"
    if not results.exists():
        print(f"no results in {results}", file=sys.stderr)
        return 1
    latest = {}
    with open(results) as handle:
        for row in csv.DictReader(handle):
            latest[row["id"]] = row
    # A run of some rows leaves the hints of the other rows of the table as they were
    with open(TABLE) as handle:
        table = {row["id"] for row in csv.DictReader(handle)}
    entries = {}
    if HINTS.exists():
        for line in HINTS.read_text().splitlines():
            if line.strip() and not line.startswith("#") and line.split(",")[0] in table:
                entries[line.split(",")[0]] = line
    kept = len(set(entries) - set(latest))
    for number, row in latest.items():
        case = ""
        if row["verdict"].startswith("killed by "):
            case = first_failure(folder / f"m{int(number):03d}" / "run.log") or row["verdict"][len("killed by "):]
        entries[number] = f"{number},{case},{row['seconds']}"
    lines = ["# Generated by dv/mutants/run.py --write-hints from the results of the last mutant runs:",
             "# row id, the test case that killed it (empty for a row that was not killed), seconds."]
    lines += [entries[number] for number in sorted(entries, key=int)]
    HINTS.write_text("\n".join(lines) + "\n")
    print(f"{len(latest)} rows written to {HINTS.relative_to(ROOT)}, {kept} kept from the earlier hints")
    return 0


def listed_failures(bench_name):
    """Test cases that the known failures list as failing on this bench."""
    cases = []
    for line in KNOWN.read_text().splitlines():
        words = line.split(None, 2)
        if len(words) == 3 and words[0] == bench_name:
            cases += words[1].split(",")
    return cases


def known_survivors():
    """Rows that survive as listed known issues, from the mutants line of the known failures."""
    for line in KNOWN.read_text().splitlines():
        if line.startswith("mutants "):
            return {int(word) for word in line.split(None, 2)[1].split(",") if word}
    return set()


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
    parser.add_argument("--order", choices=("longest", "table", "rotate"), default="longest",
                        help="longest: rows that took longest in the last runs start first; "
                             "rotate: start from a row chosen by the commit, so that time-boxed runs share the table")
    parser.add_argument("--no-hints", action="store_true", help="run every bench in its own order")
    parser.add_argument("--write-hints", action="store_true",
                        help="write the killing cases and times of the last run to kills.csv and stop")
    parser.add_argument("--results", type=Path, default=RESULTS.parent,
                        help="folder of the results and row logs that --write-hints reads")
    args = parser.parse_args()
    if args.write_hints:
        return write_hints(args.results.resolve())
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
    hints = {} if args.no_hints else read_hints()
    if args.order == "rotate":
        offset = commit_offset(len(selected))
        selected = selected[offset:] + selected[:offset]
    elif args.order == "longest":
        selected.sort(key=lambda row: -hints.get(row["id"], ("", 1e9))[1])

    waived = set()
    for line in (ROOT / "dv" / "mutants" / "waivers.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            waived.add(int(line.split()[0]))
    # Proofs: the row id, then the arguments of equiv.py
    proofs = {}
    for line in (ROOT / "dv" / "mutants" / "equivalent.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            words = line.split()
            proofs[words[0]] = words[1:]
    known = known_survivors()

    global ENVIRONMENT
    ENVIRONMENT = build_environment()
    RESULTS.parent.mkdir(parents=True, exist_ok=True)
    fresh = not RESULTS.exists()
    results = open(RESULTS, "a", newline="")
    writer = csv.writer(results, lineterminator="\n")
    if fresh:
        writer.writerow(["id", "file", "line", "test", "verdict", "seconds"])

    killed = proved = waived_count = known_count = unlisted = other = not_run = 0
    survivors = []
    started = time.monotonic()
    baselines = {}
    baseline_lock = threading.Lock()

    def timed_row(row):
        # A row that would start after the time box is not run at all, and
        # says so, so that the run never counts it as killed or survived.
        if args.time_box and time.monotonic() - started > args.time_box:
            return row, "not run in the time box", 0.0
        proof = proofs.get(row["id"])
        if proof is None:
            with baseline_lock:
                if row["test"] not in baselines:
                    baselines[row["test"]] = baseline_pool.submit(run_baseline, row["test"])
        return run_row(row, hints.get(row["id"], ("", 0))[0], proof)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool, \
            ThreadPoolExecutor(max_workers=max(1, args.jobs // 4)) as baseline_pool:
        futures = [pool.submit(timed_row, row) for row in selected]
        for future in as_completed(futures):
            row, verdict, seconds = future.result()
            number = int(row["id"])
            if verdict == "survived" and number in waived:
                verdict = "survived, waived"
            elif verdict == "survived" and number in known:
                verdict = "survived, a listed known issue"
            elif verdict == "survived":
                verdict = "survived, not listed"
            print(f"m{number:03d} {row['file']}:{row['line']:<5} {row['test']:24s} "
                  f"{seconds:6.0f} s  {verdict}", flush=True)
            writer.writerow([row["id"], row["file"], row["line"], row["test"], verdict, f"{seconds:.0f}"])
            results.flush()
            if verdict.startswith("killed"):
                killed += 1
                if number in known:
                    print(f"m{number:03d} is listed as a known survivor but is killed now", flush=True)
            elif verdict.startswith("proved"):
                proved += 1
            elif verdict == "survived, waived":
                waived_count += 1
            elif verdict == "survived, a listed known issue":
                known_count += 1
                survivors.append(number)
            elif verdict == "survived, not listed":
                unlisted += 1
                survivors.append(number)
            elif verdict == "not run in the time box":
                not_run += 1
            else:
                # No build, a lost line, a time-out or a crash: the row has no
                # verdict, and the table must be mended.
                other += 1
        broken = []
        for future in baselines.values():
            name, verdict, seconds = future.result()
            shown = "passes" if verdict == "survived" else verdict.replace("killed by", "fails")
            print(f"unchanged RTL, {name:24s} {seconds:6.0f} s  {shown}", flush=True)
            if verdict != "survived":
                broken.append(name)
    results.close()
    summary = (f"mutants: {len(selected)} rows, {killed} killed, {proved} proved equivalent, {waived_count} waived, "
               f"{known_count} surviving as listed known issues, {unlisted} surviving and not listed, "
               f"{other} without a verdict")
    if args.time_box:
        summary += f", {not_run} not run in the time box of {args.time_box} s"
    print(summary)
    if survivors:
        print("surviving rows: " + " ".join(str(number) for number in sorted(survivors)))
    if broken:
        # A test that fails on the unchanged RTL would count every row of its
        # bench as killed, so none of those verdicts stands.
        print(f"the unchanged RTL fails {', '.join(broken)}, so no verdict of those rows stands")
        return 1
    if len(waived) > 2:
        print(f"{len(waived)} rows are waived, more than the two allowed")
        return 1
    # A survivor that the known issues do not list fails the run, like a row
    # without a verdict.
    return 0 if other == 0 and unlisted == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
