#!/usr/bin/env python3
# =============================================================================
# equiv_harness.py : reference sources and miter of one RTL module
# =============================================================================
"""Writes the reference copy of a module and a miter harness against it.

The reference sources are taken from a git commit and their module names get
the prefix ref_. The harness drives both copies from the same inputs, holds
both resets low in the first cycle and asserts every output equal from the
second cycle on.
"""
import argparse
import re
import subprocess
from pathlib import Path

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


def reference(root, commit, path):
    text = subprocess.run(["git", "-C", str(root), "show", f"{commit}:{path}"],
                          check=True, capture_output=True, text=True).stdout
    return re.sub(r"\bpkd_(ctrl\w*)", r"ref_pkd_\1", text)


def harness(top, text):
    port_list = ports(text)
    names = {name for _, _, name in port_list}
    for reset in ("clk", "presetn"):
        assert reset in names, f"{top} has no port {reset}"
    resets = [name for name in ("presetn", "aresetn") if name in names]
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
    lines += ["    end", "  end", "", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--commit", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("sources", nargs="+", help="RTL files of the reference, relative to the tree")
    options = parser.parse_args()
    root = Path(__file__).resolve().parents[2]
    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    for path in options.sources:
        (out / ("ref_" + Path(path).name)).write_text(reference(root, options.commit, path))
    text = (root / "rtl" / f"{options.top}.v").read_text()
    (out / f"{options.top}_equiv.sv").write_text(harness(options.top, text))


if __name__ == "__main__":
    main()
