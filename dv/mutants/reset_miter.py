# =============================================================================
# reset_miter.py : both copies of a block as AIGER, started from reset
# =============================================================================
# Runs inside the synthesis front end's Python (yosys -y), with its arguments
# in the environment: PROOF_GOLD and PROOF_GATE (source folders), PROOF_TOP,
# PROOF_PARAMS (NAME=VALUE ...), PROOF_DEFINES, PROOF_RESETS (input names) and
# PROOF_OUT (folder of gold.aig and gate.aig).
import os

from pyosys import libyosys as ys

ID = ys.IdString
TOP = os.environ["PROOF_TOP"]
RESETS = os.environ["PROOF_RESETS"].split(",")
PARAMS = [item.split("=", 1) for item in os.environ.get("PROOF_PARAMS", "").split()]
DEFINES = " ".join(f"-D{item}" for item in os.environ.get("PROOF_DEFINES", "").split())
OUT = os.environ["PROOF_OUT"]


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
    ys.run_pass("proc; flatten; opt_clean; memory_map; opt_clean; async2sync; dffunmap; opt_clean", design)
    return design


def registers(module):
    """Every register by the names of the bits it drives, so that both copies pair up."""
    found = {}
    for cell in module.cells_.values():
        if cell.type.str() != "$dff":
            continue
        bits = cell.getPort(ID("\\Q")).bits()
        found[tuple((b.wire.name.str(), b.offset) if b.wire is not None else ("", 0) for b in bits)] = cell
    return found


def prepare(design, keys, out):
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

    # Resets held in the first cycle, free after it
    for name in RESETS:
        port = module.wire(ID("\\" + name))
        if port is None or not port.port_input:
            raise SystemExit(f"{TOP} has no input {name}")
        inner = module.addWire(ID("\\proof_inner_" + name), 1)
        for cell in module.cells_.values():
            for pin, signal in list(cell.connections_.items()):
                if any(bit.wire is not None and bit.wire.name == port.name for bit in signal.bits()):
                    signal = ys.SigSpec(signal)
                    signal.replace(ys.SigSpec(port), ys.SigSpec(inner))
                    cell.setPort(pin, signal)
        module.addAnd(ID("$proof_hold_" + name), ys.SigSpec(port), not_first, ys.SigSpec(inner))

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
gold_keys = set(registers(gold.top_module()))
gate_keys = set(registers(gate.top_module()))
shared = sorted(gold_keys & gate_keys)
print(f"reset proof: {len(gold_keys)} and {len(gate_keys)} registers, {len(shared)} paired")
prepare(gold, shared, f"{OUT}/gold.aig")
prepare(gate, shared, f"{OUT}/gate.aig")
