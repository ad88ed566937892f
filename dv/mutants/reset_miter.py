# =============================================================================
# reset_miter.py : both copies of a block as AIGER, started from reset
# =============================================================================
# Runs inside the synthesis front end's Python (yosys -y), with its arguments
# in the environment: PROOF_GOLD and PROOF_GATE (source folders), PROOF_TOP,
# PROOF_PARAMS (NAME=VALUE ...), PROOF_DEFINES, PROOF_RESETS (input names),
# PROOF_CUTS (modules cut out of both copies), PROOF_CUT_TYPES (cell
# types such as $mul cut out in the same way), PROOF_SETTLED (PORT=VALUE,
# inputs at a value in the first cycle after the reset), PROOF_MASKS (OUT:VALID,
# outputs compared only with their valid high), PROOF_GATE_MASKS (IN:VALID,
# inputs of the gate copy alone cleared with their valid low) and PROOF_OUT
# (folder of gold.aig and gate.aig).
import fnmatch
import os

from pyosys import libyosys as ys

ID = ys.IdString
TOP = os.environ["PROOF_TOP"]
RESETS = [name for name in os.environ["PROOF_RESETS"].split(",") if name]
PARAMS = [item.split("=", 1) for item in os.environ.get("PROOF_PARAMS", "").split()]
DEFINES = " ".join(f"-D{item}" for item in os.environ.get("PROOF_DEFINES", "").split())
OUT = os.environ["PROOF_OUT"]
CUTS = os.environ.get("PROOF_CUTS", "").split()
CUT_TYPES = os.environ.get("PROOF_CUT_TYPES", "").split()
CUT_NAMES = []
SETTLED = [item.split("=", 1) for item in os.environ.get("PROOF_SETTLED", "").split()]
MASKS = [item.split(":", 1) for item in os.environ.get("PROOF_MASKS", "").split()]
GATE_MASKS = [item.split(":", 1) for item in os.environ.get("PROOF_GATE_MASKS", "").split()]


def flat(folder):
    design = ys.Design()
    # Set for every file, also the ones that the hierarchy loads from the folder
    if DEFINES:
        ys.run_pass(f"verilog_defines {DEFINES}", design)
    ys.run_pass(f"read_verilog -sv -I{folder} {folder}/{TOP}.v", design)
    # The parameters are set on the top before hierarchy runs. With
    # hierarchy -chparam, a top that is derived again once its submodules
    # arrive from -libdir fails an internal check (pkd_timing_rec at LANES = 4).
    for name, value in PARAMS:
        ys.run_pass(f"chparam -set {name} {value} {TOP}", design)
    ys.run_pass(f"hierarchy -top {TOP} -libdir {folder}", design)
    cut_modules(design)
    ys.run_pass("proc; flatten; opt_clean; memory_map; opt_clean; async2sync; dffunmap; opt_clean", design)
    cut_cells(design)
    return design


def module_base(name):
    """pkd_cmul for \\pkd_cmul and for its derived forms.

    A module derived with a few parameters is named $paramod\\pkd_cmul\\W=...,
    and one with many $paramod$hash\\pkd_cmul.
    """
    if name.startswith("$paramod\\"):
        return name.split("\\")[1]
    return name.rsplit("\\", 1)[-1]


def cut_modules(design):
    """Cut modules become black boxes, which flatten leaves as cells."""
    top = design.top_module().name.str()
    names = [module.name.str() for module in design.modules_.values()
             if module.name.str() != top
             and any(fnmatch.fnmatchcase(module_base(module.name.str()), pattern) for pattern in CUTS)]
    for name in names:
        ys.run_pass(f"blackbox {name}", design)
    print("reset proof: cut " + " ".join(sorted(module_base(name) for name in names)))


def cut_cells(design):
    """Each cut cell's inputs leave as outputs and its outputs enter as inputs.

    Both copies cut the same cells, so a cell whose inputs are equal in both
    copies at every cycle also shows equal outputs: its free outputs are one
    shared input of the proof. Its own state is dropped, which only widens
    what the proof covers.
    """
    module = design.top_module()
    port_id = max(wire.port_id for wire in module.wires_.values()) + 1
    cut = sorted((cell for cell in module.cells_.values()
                  if (design.module(cell.type) is not None and design.module(cell.type).get_blackbox_attribute())
                  or cell.type.str() in CUT_TYPES),
                 key=lambda cell: cell.name.str())
    CUT_NAMES.append([cell.name.str() for cell in cut])
    for index, cell in enumerate(cut):
        box = design.module(cell.type)
        for pin, signal in sorted(cell.connections_.items(), key=lambda item: item[0].str()):
            label = f"\\proof_cut_{index:04d}_{pin.str().lstrip(chr(92))}"
            if box.wire(pin).port_output if box is not None else cell.output(pin):
                free = module.addWire(ID(label + "_out"), signal.size())
                free.port_input = True
                free.port_id = port_id
                port_id += 1
                module.connect(ys.SigSpec(signal), ys.SigSpec(free))
            else:
                seen = module.addWire(ID(label + "_in"), signal.size())
                seen.port_output = True
                seen.port_id = port_id
                port_id += 1
                module.connect(ys.SigSpec(seen), ys.SigSpec(signal))
        module.remove(cell)
    print(f"reset proof: {len(cut)} cells cut")
    module.fixup_ports()
    for name in [box.name for box in design.modules_.values() if box.get_blackbox_attribute()]:
        design.remove(design.module(name))


def registers(module):
    """Every register by the names of the bits it drives, so that both copies pair up."""
    found = {}
    for cell in module.cells_.values():
        if cell.type.str() != "$dff":
            continue
        bits = cell.getPort(ID("\\Q")).bits()
        found[tuple((b.wire.name.str(), b.offset) if b.wire is not None else ("", 0) for b in bits)] = cell
    return found


def input_port(module, name):
    port = module.wire(ID("\\" + name))
    if port is None or not port.port_input:
        raise SystemExit(f"{TOP} has no input {name}")
    return port


def reroute(module, port):
    """A wire that replaces the input at every cell pin that reads it."""
    inner = module.addWire(ID("\\proof_inner_" + port.name.str().lstrip(chr(92))), port.width)
    for cell in list(module.cells_.values()):
        for pin, signal in list(cell.connections_.items()):
            if any(bit.wire is not None and bit.wire.name == port.name for bit in signal.bits()):
                signal = ys.SigSpec(signal)
                signal.replace(ys.SigSpec(port), ys.SigSpec(inner))
                cell.setPort(pin, signal)
    return inner


def prepare(design, keys, out, gate_copy):
    module = design.top_module()
    cells = registers(module)
    clock = module.wire(ID("\\clk"))
    if clock is None:
        raise SystemExit(f"{TOP} has no input clk")

    # First cycle flag, high until the first edge
    after = module.addWire(ID("\\proof_after_first"), 1)
    first = module.addWire(ID("\\proof_first"), 1)
    module.addDff(ID("$proof_first_reg"), ys.SigSpec(clock), ys.SigSpec(ys.Const(1, 1)), ys.SigSpec(after))
    module.addNot(ID("$proof_first_not"), ys.SigSpec(after), ys.SigSpec(first))
    not_first = module.Not(ID("$proof_not_first"), ys.SigSpec(first))

    # First cycle after the reset, between the first and second edges
    after_second = module.addWire(ID("\\proof_after_second"), 1)
    module.addDff(ID("$proof_second_reg"), ys.SigSpec(clock), ys.SigSpec(after), ys.SigSpec(after_second))
    second = module.And(ID("$proof_second"), ys.SigSpec(after), module.Not(ID("$proof_not_second"),
                                                                       ys.SigSpec(after_second)))

    # Resets held in the first cycle, free after it
    for name in RESETS:
        port = input_port(module, name)
        inner = reroute(module, port)
        module.addAnd(ID("$proof_hold_" + name), ys.SigSpec(port), not_first, ys.SigSpec(inner))

    # Inputs that the level above drives from registers of the same reset
    # show their reset value in the first cycle after the reset.
    for name, value in SETTLED:
        port = input_port(module, name)
        inner = reroute(module, port)
        module.addMux(ID("$proof_settle_" + name), ys.SigSpec(port), ys.SigSpec(ys.Const(int(value), port.width)),
                      second, ys.SigSpec(inner))

    # Inputs of the gate copy cleared while their valid is low
    for name, valid in (GATE_MASKS if gate_copy else []):
        port = input_port(module, name)
        qualifier = input_port(module, valid)
        inner = reroute(module, port)
        module.addAnd(ID("$proof_gate_mask_" + name), ys.SigSpec(port), ys.SigSpec(qualifier).repeat(port.width),
                      ys.SigSpec(inner))

    # Outputs compared only while their valid is high
    for name, valid in MASKS:
        port = module.wire(ID("\\" + name))
        qualifier = module.wire(ID("\\" + valid))
        if port is None or not port.port_output or qualifier is None or qualifier.width != 1:
            raise SystemExit(f"{TOP} has no output {name} with a one-bit {valid}")
        shown = module.addWire(ID("\\proof_masked_" + name), port.width)
        module.addAnd(ID("$proof_mask_" + name), ys.SigSpec(port), ys.SigSpec(qualifier).repeat(port.width),
                      ys.SigSpec(shown))
        shown.port_output = True
        shown.port_id = port.port_id
        port.port_output = False
        port.port_id = 0

    # Every register of both copies shows the same free value in the first
    # cycle, given by an added input, so that a register without reset
    # starts equal in both copies and otherwise unconstrained.
    port_id = max(wire.port_id for wire in module.wires_.values()) + 1
    for index, key in enumerate(keys):
        cell = cells[key]
        q = cell.getPort(ID("\\Q"))
        held = module.addWire(ID(f"\\proof_held_{index:05d}"), q.size())
        start = module.addWire(ID(f"\\proof_start_{index:05d}"), q.size())
        start.port_input = True
        start.port_id = port_id
        port_id += 1
        cell.setPort(ID("\\Q"), ys.SigSpec(held))
        module.addMux(ID(f"$proof_start_mux_{index:05d}"), ys.SigSpec(held), ys.SigSpec(start), ys.SigSpec(first), q)
    module.fixup_ports()

    ys.run_pass("setundef -init -zero; opt_clean; techmap; opt -fast -nosdff -nodffe; dffunmap; abc -g AND; opt_clean",
                design)
    ys.run_pass(f"write_aiger -zinit -map {out}.map {out}", design)


gold = flat(os.environ["PROOF_GOLD"])
gate = flat(os.environ["PROOF_GATE"])
# The shared inputs of the cut cells pair up by order
if CUT_NAMES[0] != CUT_NAMES[1]:
    raise SystemExit("the copies cut different cells")
gold_keys = set(registers(gold.top_module()))
gate_keys = set(registers(gate.top_module()))
shared = sorted(gold_keys & gate_keys)
print(f"reset proof: {len(gold_keys)} and {len(gate_keys)} registers, {len(shared)} paired")
prepare(gold, shared, f"{OUT}/gold.aig", False)
prepare(gate, shared, f"{OUT}/gate.aig", True)
