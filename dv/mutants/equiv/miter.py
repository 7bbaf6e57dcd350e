import json
import os

from pyosys import libyosys as ys

# Settings come from the environment, since yosys -y passes no arguments.
CONFIG = json.loads(open(os.environ["MITER_CONFIG"]).read())
RAMS = "t:sm_ram_1r1w* t:sm_ram_sp*"
PLAIN_FFS = ("$dff", "$dffe")
RESET_FFS = ("$adff", "$adffe", "$aldff", "$aldffe")

design = ys.Design()


def run(command):
    ys.run_pass(command, design)


def name(text):
    return ys.IdString("\\" + text)


# UNIT UNDER PROOF
# The instances of the config sit in one module with their ports brought out
# under the instance name. A link joins an output of one to an input of
# another and leaves the ports.
def build_unit():
    unit = design.addModule(name("unit"))
    joined = {}
    for source, sink in CONFIG.get("links", []):
        joined[source] = joined[sink] = source.replace(".", "_")
    wires = {}
    for instance, module_name in CONFIG["instances"].items():
        module = design.module(name(module_name))
        cell = unit.addCell(name(instance), name(module_name))
        for port in module.ports:
            port_name = port.str()[1:]
            key = f"{instance}.{port_name}"
            if port_name in ("clk", "rst_n"):
                wire_name = port_name
            else:
                wire_name = joined.get(key, f"{instance}_{port_name}")
            if wire_name not in wires:
                wire = unit.addWire(name(wire_name), module.wire(port).width)
                wire.port_input = module.wire(port).port_input and key not in joined
                wire.port_output = module.wire(port).port_output and key not in joined
                wires[wire_name] = wire
            cell.setPort(port, ys.SigSpec(wires[wire_name]))
    unit.fixup_ports()


def register_key(cell, q):
    bits = [bit for bit in q.bits() if bit.wire is not None]
    if not bits:
        return cell.name.str()
    return f"{bits[0].wire.name.str()[1:]}[{bits[0].offset}+:{q.size()}]"


# Each register without a reset is cut into an input for its value and an
# output for its next value.
def cut_plain_registers():
    unit = design.module(name("unit"))
    found = []
    for cell in list(unit.cells_.values()):
        if cell.type.str() in PLAIN_FFS:
            found.append((register_key(cell, cell.getPort(ys.IdString("\\Q"))), cell))
    for key, cell in sorted(found, key=lambda item: item[0]):
        q = cell.getPort(ys.IdString("\\Q"))
        d = cell.getPort(ys.IdString("\\D"))
        value = unit.addWire(name(f"cut:{key}.q"), q.size())
        value.port_input = True
        if cell.type.str() == "$dffe":
            enable = cell.getPort(ys.IdString("\\EN"))
            if not cell.getParam(ys.IdString("\\EN_POLARITY")).as_bool():
                enable = unit.Not(name(f"cut:{key}.en_n"), enable)
            d = unit.Mux(name(f"cut:{key}.hold"), ys.SigSpec(value), d, enable)
        unit.remove(cell)
        following = unit.addWire(name(f"cut:{key}.d"), q.size())
        following.port_output = True
        unit.connect(q, ys.SigSpec(value))
        unit.connect(ys.SigSpec(following), d)
    unit.fixup_ports()


# One copy. Its RAMs and unreset registers become inputs that both copies
# share and outputs that the miter compares. That holds for two copies that
# power up with the same contents, since what they write is checked equal.
def read_copy(rtl, label):
    tops = " ".join(f"--top {module}" for module in CONFIG["instances"].values())
    run(f"read_slang --best-effort-hierarchy -F {rtl}/{CONFIG['file_list']} {tops}")
    build_unit()
    run("hierarchy -top unit")
    run("proc")
    run("blackbox sm_ram_1r1w* sm_ram_sp*")
    run("flatten")
    run("memory -nomap")
    run("memory_map")
    run("opt_clean")

    run(f"expose -evert unit/{RAMS.replace(' t:', ' unit/t:')}")
    cut_plain_registers()

    # A register of any other kind would be left out of the comparison.
    unit = design.module(name("unit"))
    for cell in unit.cells_.values():
        kind = cell.type.str()
        if (cell.is_builtin_ff() or cell.is_mem_cell() or not kind.startswith("$")) and kind not in RESET_FFS:
            raise SystemExit(f"miter: {kind} {cell.name.str()} in the {label} copy is not handled")
    for module in list(design.modules_.values()):
        if module.name.str() != "\\unit":
            design.remove(module)
    run(f"rename unit {label}")


# Registers with a reset stay registers, and each one but the mutated
# register is brought out, so the miter also holds the two states equal.
def expose_resets(label):
    module = design.module(name(label))
    found = []
    skipped = 0
    for cell in list(module.cells_.values()):
        if cell.type.str() not in RESET_FFS:
            continue
        q = cell.getPort(ys.IdString("\\Q"))
        bits = [bit for bit in q.bits() if bit.wire is not None]
        wires = {bit.wire.name.str()[1:] for bit in bits}
        if CONFIG["mutated"] in wires:
            skipped += 1
            continue
        key = register_key(cell, q)
        found.append((key, q))
    for key, q in sorted(found, key=lambda item: item[0]):
        wire = module.addWire(name("state:" + key), q.size())
        wire.port_output = True
        module.connect(ys.SigSpec(wire), q)
    module.fixup_ports()
    if skipped != 1:
        raise SystemExit(f"miter: {skipped} registers named {CONFIG['mutated']} in the {label} copy, expected one")
    return len(found)


read_copy(os.environ["MITER_GOLD"], "gold")
run("design -stash gold")
read_copy(os.environ["MITER_GATE"], "gate")
run("design -copy-from gold -as gold gold")
counts = [expose_resets(label) for label in ("gold", "gate")]
if counts[0] != counts[1]:
    raise SystemExit(f"miter: {counts[0]} reset registers in the clean copy, {counts[1]} in the mutated one")
run("miter -equiv -flatten -make_assert gold gate miter")

# The miter starts in reset, so the proof covers every run that begins
# with rst_n low, whatever the later resets.
miter = design.module(name("miter"))
first = miter.addWire(name("first_cycle"), 1)
miter.addDff(name("first_cycle_ff"), ys.SigSpec(miter.wire(name("in_clk"))), ys.SigSpec(ys.Const(0, 1)),
             ys.SigSpec(first))
in_reset = miter.LogicNot(name("in_reset"), ys.SigSpec(miter.wire(name("in_rst_n"))))
not_first = miter.LogicNot(name("not_first_cycle"), ys.SigSpec(first))
miter.addAssume(name("reset_first"), miter.LogicOr(name("reset_or_later"), not_first, in_reset),
                ys.SigSpec(ys.Const(1, 1)))
run("setattr -set init 1'1 miter/w:first_cycle")
run(f"write_rtlil {os.environ.get('MITER_OUTPUT', 'miter.il')}")
ys.log(f"miter: {counts[0]} reset registers compared beside the outputs\n")
