#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and faults into the table
# =============================================================================
import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]

CONTROL_WORDS = re.compile(
    r"state|valid|count|ptr|pointer|pending|enable|ready|epoch|gen|commit|"
    r"lock|flush|full|empty|busy|start|done|last|discard|miss|hunt|confirm|"
    r"select|write|read|launch|release|drop"
)

# Operators, tried in this order on a line until one applies.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    (">=", ">"),
    ("<=", "<"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (">>>", ">>"),
    ("~", ""),
]

SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|parameter|localparam|wire|reg|"
                  r"end|begin|else\b|always|initial|generate|endgenerate|genvar|for\b|\)|\(|"
                  r"case|endcase)")
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[\w\[\]\.:+\-\s`{},']+?\s*)(<=|=)(?!=)")
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)(\()")


def split_line(text):
    """Left part that stays, and the expression that a fault may change."""
    code = text.split("//")[0]
    match = ASSIGNMENT.match(code) or CONDITION.match(code)
    if not match:
        return None
    cut = match.end(2)
    return code[:cut], code[cut:]


def mutate(text):
    parts = split_line(text)
    if parts is None:
        return None
    head, expression = parts
    for old, new in OPERATORS:
        if old in expression:
            return old, new, head + expression.replace(old, new, 1)
    return None


def candidate_lines(paths):
    control = []
    datapath = []
    for path in paths:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP.match(text) and not CONDITION.match(text):
                continue
            if re.search(r"\bassert\b|\$|\bfor\b", text) or mutate(text) is None:
                continue
            entry = f"{path.relative_to(ROOT)}:{number}"
            (control if CONTROL_WORDS.search(text) else datapath).append(entry)
    return control, datapath


def shuffled(entries, count, seed):
    source = ROOT / "build" / "mutants" / f"seed_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(entries), capture_output=True, text=True, check=True,
    )
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--tests", required=True, help="file:test map, one 'module test' a line")
    args = parser.parse_args()

    tests = {}
    for line in Path(args.tests).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            module, test = line.split()[:2]
            tests[module] = test

    units = sorted(p for p in (ROOT / "rtl").glob("pkd_*.v") if p.stem != "pkd_rx")
    control, datapath = candidate_lines(units)
    rows = []
    existing = []
    if TABLE.exists():
        with open(TABLE) as handle:
            existing = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in existing}
    next_id = len(existing) + 1
    half = args.count // 2
    for kind, pool, count in (("control", control, half), ("datapath", datapath, args.count - half)):
        pool = [entry for entry in pool if tuple(entry.split(":")) not in taken]
        for entry in shuffled(pool, count, args.seed + len(kind)):
            file_name, number = entry.split(":")
            text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            old_text, new_text, mutated = mutate(text)
            module = Path(file_name).stem
            rows.append({
                "id": next_id, "file": file_name, "line": number, "kind": kind,
                "old": text.strip(), "new": mutated.strip(),
                "test": tests.get(module, tests.get("*", "")),
            })
            next_id += 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(existing + rows)
    print(f"{len(rows)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
