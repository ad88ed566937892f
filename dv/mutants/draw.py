#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and faults into the table
# =============================================================================
import argparse
import csv
import hashlib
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


def keystream(seed, label):
    """Random source for shuf, a SHAKE-256 stream of the seed and the pool label."""
    source = ROOT / "build" / "mutants" / f"seed_{seed}_{label}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(hashlib.shake_256(f"{seed}:{label}".encode()).digest(1 << 16))
    return source


def shuffled(entries, count, seed, label):
    if count == 0 or not entries:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={keystream(seed, label)}"],
        input="\n".join(entries) + "\n", capture_output=True, text=True, check=True,
    )
    return result.stdout.split()


def read_tests(path):
    tests = {}
    for line in Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            module, test = line.split()[:2]
            tests[module] = test
    return tests


def plan_top_up(units, have, pools, minimum, seed):
    """Rows each unit still needs, as (unit, kind, count), half of them control.

    Units with one kind of line take that kind. The others take control rows,
    one per unit in a seeded order and then a second round, until half of all
    new rows are control, and datapath rows for the rest.
    """
    need = {}
    for unit in units:
        held = have.get(unit, 0)
        available = len(pools[unit][0]) + len(pools[unit][1])
        if min(minimum, held + available) > held:
            need[unit] = min(minimum, held + available) - held
    control = {unit: 0 for unit in need}
    flexible = []
    for unit in sorted(need):
        if not pools[unit][1]:
            control[unit] = need[unit]
        elif pools[unit][0]:
            flexible.append(unit)
    target = (sum(need.values()) + 1) // 2
    order = shuffled(flexible, len(flexible), seed, "balance")
    for round_limit in (1, minimum):
        for unit in order:
            room = min(round_limit, need[unit], len(pools[unit][0])) - control[unit]
            if sum(control.values()) < target and room > 0:
                control[unit] += 1
    plan = []
    for unit in sorted(need):
        datapath = need[unit] - control[unit]
        if datapath > len(pools[unit][1]):
            raise SystemExit(f"{unit}: too few datapath lines for the plan")
        plan += [(unit, "control", control[unit]), (unit, "datapath", datapath)]
    return [entry for entry in plan if entry[2]]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30, help="rows of a draw across all units")
    parser.add_argument("--per-unit", type=int, help="instead, top every unit up to this many rows")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--tests", required=True, help="module to bench map, one 'module bench' a line")
    args = parser.parse_args()
    tests = read_tests(args.tests)

    existing = []
    if TABLE.exists():
        with open(TABLE) as handle:
            existing = list(csv.DictReader(handle))
    # A row whose line has moved still holds its statement, so a line is
    # taken by its number or by the text of a row of the same file.
    taken = {(row["file"], row["line"]) for row in existing}
    for row in existing:
        path = ROOT / row["file"]
        if path.exists():
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if text.strip() == row["old"]:
                    taken.add((row["file"], str(number)))
    have = {}
    for row in existing:
        have[Path(row["file"]).stem] = have.get(Path(row["file"]).stem, 0) + 1

    files = sorted(p for p in (ROOT / "rtl").glob("pkd_*.v") if p.stem != "pkd_rx")
    pools = {}
    for path in files:
        control, datapath = candidate_lines([path])
        pools[path.stem] = (
            [entry for entry in control if tuple(entry.split(":")) not in taken],
            [entry for entry in datapath if tuple(entry.split(":")) not in taken],
        )

    # Draw by unit and kind, or by kind across every unit
    if args.per_unit is not None:
        draws = [(f"{unit}_{kind}", pools[unit][kind == "datapath"], count, kind)
                 for unit, kind, count in plan_top_up(sorted(pools), have, pools,
                                                      args.per_unit, args.seed)]
    else:
        half = args.count // 2
        draws = [(kind, [entry for unit in sorted(pools) for entry in pools[unit][index]],
                  count, kind)
                 for index, (kind, count) in enumerate((("control", half),
                                                         ("datapath", args.count - half)))]

    rows = []
    next_id = max((int(row["id"]) for row in existing), default=0) + 1
    for label, pool, count, kind in draws:
        for entry in shuffled(pool, count, args.seed, label):
            file_name, number = entry.split(":")
            text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            _, _, mutated = mutate(text)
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
    control_rows = sum(row["kind"] == "control" for row in rows)
    print(f"{len(rows)} rows added to {TABLE.relative_to(ROOT)}, {control_rows} in control logic")
    return 0


if __name__ == "__main__":
    sys.exit(main())
