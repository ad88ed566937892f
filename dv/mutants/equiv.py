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
TIME_LIMIT_SECONDS = 2400


def locate(lines, row):
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def design_script(folder, top, parameters, flat=False, defines=()):
    """Top file alone, with the modules below it read from their own files.

    The SRAM macro that the RAM wrapper places under PKD_RAM_MACROS is read
    as a black box, so the proof compares the pins that drive it and the use
    of its read data. Defines are set for every file, also the ones that the
    hierarchy loads from the folder.

    Case tables come out of prep as read-only memories, which the
    combinational strategy does not take, so they are mapped back to logic.
    A signal that reaches a submodule port stays matched at that port, so a
    proof that leaves it unmatched flattens the top first.
    """
    chparam = "".join(f" -chparam {name} {value}" for name, value in parameters.items())
    options = "".join(f"verilog_defines -D{name}\n" for name in defines)
    return (f"{options}read_verilog -lib {MACRO_MODEL}\n"
            f"read_verilog -sv -I{folder} {folder / (top + '.v')}\n"
            f"hierarchy -top {top} -libdir {folder}{chparam}\n"
            f"prep -top {top}\n"
            + ("flatten\nopt_clean\n" if flat else "")
            + "memory_map\n")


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


def equiv_pass_script(gold, gate, top, parameters, defines):
    """Both designs flattened into one Yosys run and matched signal by signal.

    Each pair is proved on its cone back to the matched signals, and the
    pairs left over by induction, so the proof holds from any state.
    """
    script = ""
    for name, folder in (("gold", gold), ("gate", gate)):
        script += design_script(folder, top, parameters, flat=True, defines=defines)
        script += f"rename {top} {name}\ndesign -stash {name}\n"
    script += ("design -copy-from gold -as gold gold\n"
               "design -copy-from gate -as gate gate\n"
               "equiv_make gold gate equiv\n"
               "hierarchy -top equiv\n"
               "equiv_simple -seq 2\n"
               "equiv_induct -seq 2\n"
               "equiv_status -assert\n")
    return script


def prove_equiv_passes(work, gold, gate, top, parameters, defines):
    script = work / "equiv.ys"
    script.write_text(equiv_pass_script(gold, gate, top, parameters, defines))
    log = work / "yosys.log"
    returncode = run_limited(["yosys", "-q", "-l", str(log), str(script)], work / "yosys.out", work)
    if returncode is None:
        return "no verdict, time-out"
    text = log.read_text() if log.exists() else ""
    if returncode == 0 and "Equivalence successfully proven!" in text:
        return "equivalent"
    if "unproven $equiv cells in 'equiv_status -assert'" in text:
        return "not proved equivalent"
    return f"no verdict, exit {returncode}"


def prove(row, top, parameters, unmatched=(), depth=None, engine="eqy", jobs=1, flat=False, defines=()):
    copies = mutant_copies(row)
    if copies is None:
        return "line gone"
    work, gold, gate = copies
    if engine == "equiv":
        return prove_equiv_passes(work, gold, gate, top, parameters, defines)
    config = work / "equiv.eqy"
    config.write_text("[gold]\n" + design_script(gold, top, parameters, flat, defines) + "\n"
                      "[gate]\n" + design_script(gate, top, parameters, flat, defines) + "\n"
                      + match_section(unmatched) + strategy_section(depth))
    log = work / "eqy.log"
    returncode = run_limited(["eqy", "-f", "-j", str(jobs), "-d", str(work / "run"), str(config)], log, work)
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
    parser.add_argument("--unmatched", action="append", default=[], help="signal left unmatched, by name or pattern")
    parser.add_argument("--depth", type=int, help="induction depth, for a proof across unmatched registers")
    parser.add_argument("--jobs", type=int, default=1, help="partitions proved side by side")
    parser.add_argument("--flatten", action="store_true", help="flatten the top before matching")
    parser.add_argument("--from-reset", action="store_true",
                        help="compare from one arbitrary state with reset held in the first cycle")
    parser.add_argument("--reset", action="append", help="reset input held in the first cycle (aresetn unless given)")
    parser.add_argument("--define", action="append", default=[], help="preprocessor define of both copies")
    parser.add_argument("--bound", type=int, help="from reset: cycles of a bounded check where the full one has no verdict")
    parser.add_argument("--engine", choices=("eqy", "equiv"), default="eqy",
                        help="from any state, equiv: the Yosys equivalence passes in one run, for a module of many partitions")
    args = parser.parse_args()
    if args.engine == "equiv" and (args.unmatched or args.depth or args.from_reset):
        parser.error("--engine equiv takes no --unmatched, --depth or --from-reset")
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
            verdict = prove(row, top, parameters, args.unmatched, args.depth, args.engine, args.jobs,
                            args.flatten, args.define)
        shown = " ".join(f"{name}={value}" for name, value in parameters.items())
        if args.engine != "eqy":
            shown = (shown + f" engine={args.engine}").strip()
        print(f"m{number:03d} {row['file']}:{row['line']} as {top} {shown}: {verdict}", flush=True)
        failed += not verdict.startswith("equivalent")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
