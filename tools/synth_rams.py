"""Usage:
synth_rams.py probe OUT_DIR FILE_LIST MAX_BITS WRAPPER...
synth_rams.py macros OUT_DIR PROBE_NETLIST CLOCK_TO_OUTPUT SETUP AREA_PER_BIT
"""

import json
import os
import re
import sys
from pathlib import Path


# FILE LISTS
def expand(path, defines, includes, files):
    words = []
    for line in path.read_text().splitlines():
        words += line.split("//")[0].split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            index += 1
            nested = Path(words[index])
            if not nested.is_absolute():
                nested = (path.parent if word == "-F" else Path.cwd()) / nested
            expand(nested.resolve(), defines, includes, files)
        elif word.startswith("+define+"):
            defines += [d for d in word.split("+")[2:] if d]
        elif word.startswith("+incdir+"):
            includes += [str((path.parent / d).resolve()) for d in word.split("+")[2:] if d]
        elif word[0] in "+-":
            sys.exit(f"synth: unsupported word {word} in {path}")
        else:
            files.append(str((path.parent / word).resolve()))
        index += 1


# WRAPPER HEADERS
def sv_value(text, names):
    """Evaluates a width or localparam of a wrapper header, such as
    (DEPTH > 1) ? $clog2(DEPTH) : 1, in Python."""
    expression = text.replace("$clog2", "clog2")
    ternary = re.fullmatch(r"\s*\((.*)\)\s*\?\s*(.*?)\s*:\s*(.*?)\s*", expression)
    if ternary:
        expression = f"({ternary[2]}) if ({ternary[1]}) else ({ternary[3]})"
    scope = dict(names, clog2=lambda value: (value - 1).bit_length())
    return int(eval(expression, {"__builtins__": {}}, scope))


def header_of(text, name):
    pattern = re.compile(rf"^\s*module\s+{name}\b", re.M)
    match = pattern.search(text)
    end = re.compile(r"^\s*\);", re.M).search(text, match.end()).end()
    header = text[match.start():end]
    parameters = re.findall(r"\bparameter\s+(?:\w+\s+)?(\w+)\s*=", header)
    localparams = re.findall(r"\blocalparam\s+(?:\w+\s+)?(\w+)\s*=\s*([^,\n]+?)\s*,?\s*$", header, re.M)
    ports = re.findall(r"^\s*(input|output)\s+logic\s*(?:\[(.+?)-1\s*:\s*0\])?\s*(\w+)", header, re.M)
    return pattern, header, parameters, localparams, ports


# SHELLS
def probe(out_dir, file_list, max_bits, wrappers):
    defines, includes, files = [], [], []
    expand(file_list.resolve(), defines, includes, files)
    ram_dir = out_dir / "rams"
    ram_dir.mkdir(exist_ok=True)

    state = {"defines": defines, "includes": includes, "files": files, "max_bits": max_bits, "wrappers": {}}
    for name in wrappers:
        hits = [f for f in files if re.search(rf"^\s*module\s+{name}\b", Path(f).read_text(), re.M)]
        if len(hits) != 1:
            sys.exit(f"synth: RAM wrapper {name} found in {len(hits)} files")
        text = Path(hits[0]).read_text()
        pattern, header, parameters, localparams, ports = header_of(text, name)
        if "DEPTH" not in parameters or "WIDTH" not in parameters:
            sys.exit(f"synth: RAM wrapper {name} has no DEPTH and WIDTH parameters")
        (ram_dir / f"{name}_model.sv").write_text(pattern.sub(f"module {name}_model", text, 1))
        (ram_dir / f"{name}_box.sv").write_text(pattern.sub(f"module {name}_box", text, 1))
        state["wrappers"][name] = {
            "file": hits[0],
            "header": header,
            "parameters": parameters,
            "localparams": localparams,
            "ports": ports,
        }
        write_shell(ram_dir, name, state["wrappers"][name], max_bits, None)

    (out_dir / "rams.json").write_text(json.dumps(state, indent=1))
    words = [f"-D{d}" for d in defines] + [f"-I{i}" for i in includes] + sources(ram_dir, state, True)
    (out_dir / "probe.args").write_text("\n".join(words) + "\n")


def sources(ram_dir, state, with_boxes):
    result = []
    for path in state["files"]:
        for name, wrapper in state["wrappers"].items():
            if path == wrapper["file"]:
                result += [str(ram_dir / f"{name}_model.sv"), str(ram_dir / f"{name}.sv")]
                if with_boxes:
                    result.append(str(ram_dir / f"{name}_box.sv"))
                break
        else:
            result.append(path)
    return result


def write_shell(ram_dir, name, wrapper, max_bits, sizes):
    overrides = ", ".join(f".{p}({p})" for p in wrapper["parameters"])
    branches = []
    for depth, width, cell, widths in sizes or []:
        body = [f'    if ($bits({port}) != {bits}) $error("{cell}: {port} is not {bits} bits");'
                for port, bits in widths.items()]
        branches.append((f"DEPTH == {depth} && WIDTH == {width}", body + [f"    {cell} u_box (.*);"]))
    if sizes is None:
        branches.append((f"DEPTH * WIDTH > {max_bits}", [f"    {name}_box #({overrides}) u_box (.*);"]))
    else:
        branches.append((f"DEPTH * WIDTH > {max_bits}", [f'    $error("{name}: no macro for %0d x %0d", DEPTH, WIDTH);']))

    lines = [wrapper["header"], ""]
    for index, (condition, body) in enumerate(branches):
        keyword = "if" if index == 0 else "end else if"
        lines.append(f"  {keyword} ({condition}) begin : g_box")
        lines += body
    lines += [
        "  end else begin : g_model",
        f"    {name}_model #({overrides}) u_model (.*);",
        "  end",
        "",
        "endmodule",
        "",
    ]
    (ram_dir / f"{name}.sv").write_text("\n".join(lines))


# MACRO MODELS
# Pin loads are those of the platform's fakeram macros, 25 fF on the clock
# and 5 fF on every other input.
def liberty_cell(cell, ports, widths, clock_to_output, setup, area):
    lines = [f"  cell ({cell}) {{", f"    area : {area:.3f};"]
    for direction, _, port in ports:
        bits = widths.get(port, 1)
        if bits > 1:
            lines += [f"    bus ({port}) {{", f"      bus_type : bus{bits};"]
        else:
            lines.append(f"    pin ({port}) {{")
        lines.append(f"      direction : {direction};")
        if port == "clk":
            lines += ["      clock : true;", "      capacitance : 25;"]
        elif direction == "input":
            lines += [
                "      capacitance : 5;",
                "      timing () {",
                "        related_pin : clk;",
                "        timing_type : setup_rising;",
                f'        rise_constraint (scalar) {{ values ("{setup}"); }}',
                f'        fall_constraint (scalar) {{ values ("{setup}"); }}',
                "      }",
            ]
        else:
            lines += [
                "      timing () {",
                "        related_pin : clk;",
                "        timing_type : rising_edge;",
                f'        cell_rise (scalar) {{ values ("{clock_to_output}"); }}',
                f'        cell_fall (scalar) {{ values ("{clock_to_output}"); }}',
                '        rise_transition (scalar) { values ("20"); }',
                '        fall_transition (scalar) { values ("20"); }',
                "      }",
            ]
        lines.append("    }")
    lines.append("  }")
    return lines


def macros(out_dir, probe_netlist, clock_to_output, setup, area_per_bit):
    state = json.loads((out_dir / "rams.json").read_text())
    ram_dir = out_dir / "rams"
    text = probe_netlist.read_text()
    found = {}
    instance_re = re.compile(r"^\s*(\w+)_box\s+#\((.*?)\)\s+(\\\S+|\w+)\s*\(", re.M)
    for wrapper, parameter_text, instance in instance_re.findall(text):
        values = {key: int(value, 16) for key, value in re.findall(r"\.(\w+)\(\d+'s?h([0-9a-fA-F]+)\)", parameter_text)}
        found.setdefault(wrapper, []).append((instance.lstrip("\\"), values))

    library = [
        "library (sm_ram_macros) {",
        "  delay_model : table_lookup;",
        '  time_unit : "1ps";',
        '  voltage_unit : "1V";',
        "  capacitive_load_unit (1, ff);",
        "  nom_process : 1;",
        "  nom_temperature : 100;",
        "  nom_voltage : 0.63;",
    ]
    bus_widths = set()
    cells = []
    rows = []
    for name, wrapper in state["wrappers"].items():
        sizes = {}
        for instance, values in found.get(name, []):
            depth, width = values["DEPTH"], values["WIDTH"]
            cell = f"{name}_{depth}x{width}"
            if cell not in sizes:
                names = dict(values)
                for local, expression in wrapper["localparams"]:
                    names[local] = sv_value(expression, names)
                widths = {port: sv_value(expression, names) for _, expression, port in wrapper["ports"] if expression}
                bus_widths.update(bits for bits in widths.values() if bits > 1)
                sizes[cell] = (depth, width, cell, widths)
                cells += liberty_cell(cell, wrapper["ports"], widths, clock_to_output, setup,
                                      depth * width * area_per_bit)
            rows.append((instance, cell, depth, width, f"{depth * width * area_per_bit:.1f}"))
        write_shell(ram_dir, name, wrapper, state["max_bits"], list(sizes.values()))

    for bits in sorted(bus_widths):
        library += [
            f"  type (bus{bits}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {bits};",
            f"    bit_from : {bits - 1};",
            "    bit_to : 0;",
            "    downto : true;",
            "  }",
        ]
    (out_dir / "rams.lib").write_text("\n".join(library + cells + ["}", ""]))

    with open(out_dir / "macros.tsv", "w") as handle:
        handle.write("instance\tcell\tdepth\twidth\tarea\n")
        for row in sorted(rows):
            handle.write("\t".join(str(field) for field in row) + "\n")

    words = [f"-define {d}" for d in state["defines"]] + [f"-include {{{i}}}" for i in state["includes"]]
    # Macro cells come from their libraries, so their simulation models are
    # read by the probe only.
    cells = set(os.environ.get("SYNTH_MACRO_CELLS", "").split())
    words += [f"{{{path}}}" for path in sources(ram_dir, state, False) if Path(path).stem not in cells]
    (out_dir / "sources.tcl").write_text("read_rtl " + " \\\n  ".join(words) + "\n")


if __name__ == "__main__":
    command, out = sys.argv[1], Path(sys.argv[2])
    if command == "probe":
        probe(out, Path(sys.argv[3]), int(sys.argv[4]), sys.argv[5:])
    elif command == "macros":
        macros(out, Path(sys.argv[3]), sys.argv[4], sys.argv[5], float(sys.argv[6]))
    else:
        sys.exit(f"synth: unknown command {command}")
