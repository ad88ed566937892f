#!/usr/bin/env python3
# =============================================================================
# run_bench.py : build and run one cocotb bench on Verilator
# =============================================================================
import argparse
import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.config
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent
TESTS_FAILED = 1
BUILD_FAILED = 3
NO_TEST_RAN = 4


def read_filelist(path):
    sources = []
    includes = []
    base = Path(path).resolve().parent
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            includes.append(str((base / line[len("+incdir+"):]).resolve()))
        elif line.startswith("-f "):
            nested_sources, nested_includes = read_filelist(base / line[3:].strip())
            sources += nested_sources
            includes += nested_includes
        else:
            sources.append(str((base / line).resolve()))
    return sources, includes


def count_failures(results_xml):
    """Tests run and the names of those that failed."""
    if not Path(results_xml).exists():
        return 0, []
    tree = ElementTree.parse(results_xml)
    tests = 0
    failed = []
    for case in tree.iter("testcase"):
        tests += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name"))
    return tests, failed


def build_model(args, sources, includes, parameters, defines, build_dir):
    """Convert the RTL and compile the model.

    Only the top module's own signals are made visible to the testbench, which
    halves the model against marking every signal of the design.
    """
    build_dir.mkdir(parents=True, exist_ok=True)
    visible = build_dir / "visible.vlt"
    visible.write_text('`verilator_config\npublic_flat_rw -module "%s" -var "*"\n' % args.top)
    share = cocotb_tools.config.share_dir
    libs = cocotb_tools.config.libs_dir
    command = [
        "verilator", "-cc", "--exe", "--vpi", "--prefix", "Vtop",
        "-Mdir", str(build_dir), "--top-module", args.top, "-o", args.top,
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
        "-Wno-fatal", "--assert", "--timing", "--timescale", "1ns/1ps",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-WIDTHEXPAND", "-Wno-WIDTHTRUNC", "-Wno-UNUSEDSIGNAL", "-Wno-UNUSEDPARAM",
    ]
    # Dataflow optimization across instances names its temporaries per
    # instance, which keeps instances of the units in sim.vlt from sharing
    # their code.
    command.append("-fno-dfg-scoped")
    if args.coverage:
        command += ["--coverage-line", "--coverage-user"]
    if args.waves:
        command.append("--trace")
    command += [f"-D{name}={value}" for name, value in defines.items()]
    command += [f"-I{path}" for path in includes]
    command += [f"-G{name}={value}" for name, value in parameters.items()]
    command += [str(visible), str(ROOT / "dv" / "sim.vlt")]
    command += [str(share / "lib" / "verilator" / "verilator.cpp")] + sources
    subprocess.run(command, check=True)

    # Code that runs once, at start-up, is compiled without optimization.
    jobs = os.environ.get("PKD_BUILD_JOBS", str(os.cpu_count() or 2))
    subprocess.run(["make", "-j", jobs, "-C", str(build_dir), "-f", "Vtop.mk",
                    f"VM_TRACE={int(args.waves)}", f"OPT_FAST={args.opt}",
                    f"OPT_GLOBAL={args.opt}", "OPT_SLOW=-O0"], check=True)


def exclusion_filter(cases):
    """A test filter that runs every test case but these, or None."""
    if not cases:
        return None
    names = "|".join(re.escape(case) for case in cases)
    return rf"^(?!(.*\.)?(?:{names})$)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", action="append", required=True)
    parser.add_argument("--module", required=True, help="Python test modules, comma separated")
    parser.add_argument("--build", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--testcase", action="append")
    parser.add_argument("--exclude", action="append", help="a test case left out of the run")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--waves", action="store_true")
    parser.add_argument("--opt", default="-O1", help="C++ optimization level of the model build")
    parser.add_argument("--no-build", action="store_true", help="run the model already in --build")
    parser.add_argument("--build-only", action="store_true", help="build the model and run nothing")
    parser.add_argument("--test-dir", help="where the run writes its results, --build unless given")
    args = parser.parse_args()

    sources = []
    includes = []
    for filelist in args.filelist:
        more_sources, more_includes = read_filelist(filelist)
        sources += more_sources
        includes += more_includes

    parameters = dict(item.split("=", 1) for item in args.param)
    defines = {}
    for item in args.define:
        name, _, value = item.partition("=")
        defines[name] = value if value else 1

    build_dir = Path(args.build).resolve()
    if args.no_build:
        if not (build_dir / args.top).exists():
            print(f"no model in {build_dir}", file=sys.stderr)
            return BUILD_FAILED
    else:
        try:
            build_model(args, sources, includes, parameters, defines, build_dir)
        except subprocess.CalledProcessError as error:
            # A build failure is reported apart from a test failure, because a
            # mutant that does not build is no kill.
            print(f"build failed: {error}", file=sys.stderr)
            return BUILD_FAILED
    if args.build_only:
        return 0
    test_dir = Path(args.test_dir).resolve() if args.test_dir else build_dir
    test_dir.mkdir(parents=True, exist_ok=True)

    runner = get_runner("verilator")
    python_path = [str(ROOT / "dv"), str(ROOT / "dv" / "model"), str(ROOT / "dv" / "top")]
    python_path += [str(path) for path in (ROOT / "dv" / "bench").iterdir() if path.is_dir()]
    # The runner hands sys.path to the simulator's Python as its PYTHONPATH.
    sys.path[0:0] = python_path
    # A results file left by an earlier run must not count for this one.
    (test_dir / "results.xml").unlink(missing_ok=True)
    (test_dir / "functional_coverage.json").unlink(missing_ok=True)
    try:
        results = runner.test(
            test_module=args.module.split(","),
            hdl_toplevel=args.top,
            hdl_toplevel_lang="verilog",
            testcase=args.testcase,
            test_filter=exclusion_filter(args.exclude),
            seed=args.seed,
            build_dir=build_dir,
            test_dir=test_dir,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{int(args.seed) + 1}"],
            waves=args.waves,
        )
    except RuntimeError as error:
        # A failed assertion stops the simulator with an error code. The tests
        # it cut short are in the results file as failures.
        print(f"simulator stopped: {error}", file=sys.stderr)
        results = test_dir / "results.xml"
    tests, failed = count_failures(results)
    failures = len(failed)
    print(f"{args.module}: {tests - failures} passed, {failures} failed")
    if failed:
        print(f"failed tests: {' '.join(failed)}")
    if tests == 0:
        print("no test ran", file=sys.stderr)
        return NO_TEST_RAN
    return TESTS_FAILED if failures else 0


if __name__ == "__main__":
    sys.exit(main())
