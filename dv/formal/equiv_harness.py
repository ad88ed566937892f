#!/usr/bin/env python3
# =============================================================================
# equiv_harness.py : reference sources and miter of one RTL module
# =============================================================================
"""Writes the reference copy of a module and a miter harness against it.

The reference sources are taken from a git commit and their module names get
the prefix ref_. Register changes that later commits made to the sources in
their earlier form are merged into them, so that the reference holds the
register map of the present design. The harness drives both copies from the same inputs, holds
both resets low in the first cycle and asserts every output equal from the
second cycle on. It also asserts every register of the reference equal to its
counterpart in the new design, which the proof must show as well.
"""
import argparse
import re
import subprocess
import tempfile
from pathlib import Path

REGISTER = re.compile(r"^  reg\s*(?:\[[^\]]*\])?\s*(\w+_reg)\s*;", re.MULTILINE)

# Registers of the unit blocks before the shared block module, and the word of
# the block that holds each now
BLOCK_WORDS = {
    "pkd_ctrl_adapt": {"eq_ctrl_reg": 0, "eq_step_reg": 1, "eq_block_reg": 2, "eq_sing_reg": 3,
                       "eq_conv_reg": 5, "eq_dd_reg": 7},
    "pkd_ctrl_freq": {"freq_ctrl_reg": 0, "freq_loop_reg": 1},
    "pkd_ctrl_monitor": {"mon_ctrl_reg": 0},
    "pkd_ctrl_seq_fields": {"seq_enable_reg": 0, "timeout_settle_reg": 2, "timeout_cma_reg": 3,
                            "timeout_rde_reg": 4, "timeout_fine_reg": 5, "alias_limit_reg": 7},
    "pkd_ctrl_timing": {"tim_loop_reg": 0},
}
INSTANCE = re.compile(r"^\s*(pkd_\w+)\s*(?:#\s*\([^;]*?\))?\s*(u_\w+)\s*\(", re.MULTILINE | re.DOTALL)

PORT = re.compile(r"^\s*(input|output)\s+(?:wire|reg)\s*(\[[^\]]*\])?\s*(\w+)\s*,?\s*$")
PARAMETER = re.compile(r"^\s*parameter\s+(\w+)\s*=\s*([^,\s]+)")


def ports(text):
    header = text[text.index("module"):text.index(");")]
    found = []
    for line in header.splitlines():
        match = PORT.match(line)
        if match:
            found.append((match.group(1), match.group(2) or "", match.group(3)))
    return found


def parameters(text):
    header = text[text.index("module"):text.index(");")]
    return [match.groups() for match in map(PARAMETER.match, header.splitlines()) if match]


def git_text(root, commit, path):
    return subprocess.run(["git", "-C", str(root), "show", f"{commit}:{path}"],
                          check=True, capture_output=True, text=True).stdout


def merged_text(root, commit, changes, path):
    """The source at commit with the change of each later commit merged in.

    Each change is the commit's own diff of the file, merged three ways, so a
    conflict stops the harness instead of giving a reference nobody wrote.
    """
    text = git_text(root, commit, path)
    for change in changes:
        touched = subprocess.run(["git", "-C", str(root), "diff", "--quiet", f"{change}^", change, "--", path])
        if touched.returncode == 0:
            continue
        with tempfile.TemporaryDirectory() as folder:
            ours, base, theirs = (Path(folder) / name for name in ("ours", "base", "theirs"))
            ours.write_text(text)
            base.write_text(git_text(root, f"{change}^", path))
            theirs.write_text(git_text(root, change, path))
            result = subprocess.run(["git", "merge-file", "-q", str(ours), str(base), str(theirs)])
            if result.returncode != 0:
                raise SystemExit(f"{path}: the change of {change} does not merge into {commit}")
            text = ours.read_text()
    return text


def reference(text, modules):
    """The reference text with every module of the reference sources renamed."""
    for name in modules:
        text = re.sub(rf"\b{name}\b", f"ref_{name}", text)
    return text


def correspondence(root, commit, changes, top):
    """Assertions that pair every register of the reference with its new place.

    They hold in every reachable state and make the miter inductive.
    """
    pairs = []

    def walk(module, path):
        old = merged_text(root, commit, changes, f"rtl/{module}.v")
        new = (root / "rtl" / f"{module}.v").read_text()
        moved = BLOCK_WORDS.get(module, {})
        kept = set(REGISTER.findall(new))
        for name in REGISTER.findall(old):
            if name in moved:
                word = f"u_block.g_word[{moved[name]}].g_register.word_reg"
                pairs.append((f"{path}{name}", f"{path}{word}"))
            else:
                assert name in kept, f"{module}: register {name} has no counterpart"
                pairs.append((f"{path}{name}", f"{path}{name}"))
        for child, instance in INSTANCE.findall(old):
            walk(child, f"{path}{instance}.")

    walk(top, "")
    return [f"      assert (u_new.{new} == u_ref.{old});" for old, new in pairs]


def harness(top, text, helpers):
    port_list = ports(text)
    names = {name for _, _, name in port_list}
    resets = [name for name in ("presetn", "aresetn") if name in names]
    assert "clk" in names and resets, f"{top} has no clk or no reset"
    settings = parameters(text)
    lines = ['`include "pkd_defines.vh"', "", f"module {top}_equiv #("]
    lines += [f"    parameter {name} = {value}{',' if index < len(settings) - 1 else ''}"
              for index, (name, value) in enumerate(settings)]
    lines.append(") (")
    inputs = [(width, name) for direction, width, name in port_list if direction == "input"]
    lines += [f"    input wire {width} {name}{',' if index < len(inputs) - 1 else ''}"
              for index, (width, name) in enumerate(inputs)]
    lines += [");", "", "  reg started = 1'b0;", "", "  always @(posedge clk) begin",
              "    started <= 1'b1;", "  end", "", "  always @* begin", "    if (!started) begin"]
    lines += [f"      assume (!{name});" for name in resets]
    lines += ["    end", "  end", ""]
    outputs = [(width, name) for direction, width, name in port_list if direction == "output"]
    for width, name in outputs:
        lines += [f"  wire {width} ref_{name};", f"  wire {width} new_{name};"]
    overrides = ", ".join(f".{name}({name})" for name, _ in settings)
    overrides = f" #({overrides})" if overrides else ""
    for prefix, module in (("ref", f"ref_{top}"), ("new", top)):
        connections = [f".{name}({name})" for _, name in inputs]
        connections += [f".{name}({prefix}_{name})" for _, name in outputs]
        lines.append(f"  {module}{overrides} u_{prefix} (")
        lines += [f"      {item}{',' if index < len(connections) - 1 else ''}"
                  for index, item in enumerate(connections)]
        lines.append("  );")
    lines += ["", "  always @* begin", "    if (started) begin"]
    lines += [f"      assert (ref_{name} == new_{name});" for _, name in outputs]
    lines += helpers
    lines += ["    end", "  end", "", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--commit", required=True)
    parser.add_argument("--change", action="append", default=[],
                        help="a later commit whose change of the sources in their earlier form is merged in")
    parser.add_argument("--out", required=True)
    parser.add_argument("sources", nargs="+", help="RTL files of the reference, relative to the tree")
    options = parser.parse_args()
    root = Path(__file__).resolve().parents[2]
    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    texts = {path: merged_text(root, options.commit, options.change, path) for path in options.sources}
    modules = [name for text in texts.values() for name in re.findall(r"^module\s+(\w+)", text, re.MULTILINE)]
    for path, text in texts.items():
        (out / ("ref_" + Path(path).name)).write_text(reference(text, modules))
    text = (root / "rtl" / f"{options.top}.v").read_text()
    helpers = correspondence(root, options.commit, options.change, options.top)
    (out / f"{options.top}_equiv.sv").write_text(harness(options.top, text, helpers))


if __name__ == "__main__":
    main()
