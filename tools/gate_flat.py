"""Usage: gate_flat.py NETLIST OUT_FILE LIBERTY...

Writes a flat netlist in which every standard cell of the Liberty files
becomes assigns of its pin functions and, for a register, a reg with its
own always block. Instances of other cells, such as the RAM macros, are
copied as they stand.
"""

import gzip
import re
import sys
from pathlib import Path

GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\)\s*,?\s*$")
TOKEN = re.compile(r"\s*(?:([A-Za-z_]\w*)|([01])|(.))")
PLACE = re.compile(r"@(=?\w+)@")


class Cell:
    def __init__(self, name):
        self.name = name
        self.directions = {}
        self.functions = {}
        self.state = None  # ff or latch group: kind, variables, attributes


def fail(message):
    sys.exit(f"gate_flat: {message}")


# LIBERTY
def read_liberty(path, cells):
    opener = gzip.open if str(path).endswith(".gz") else open
    stack = []
    cell = pin = None
    with opener(path, "rt") as text:
        for line in text:
            group = GROUP.match(line)
            if group:
                kind, name = group.group(1), group.group(2).strip().strip('"')
                stack.append(kind)
                if kind == "cell":
                    cell = cells.setdefault(name, Cell(name))
                elif kind == "pin" and cell and len(stack) == 3:
                    pin = name
                elif kind in ("ff", "latch", "statetable") and cell and len(stack) == 3:
                    variables = [part.strip() for part in name.split(",")]
                    cell.state = (kind, variables, {})
                if line.count("}") >= line.count("{"):
                    stack.pop()
                continue
            if "}" in line:
                stack.pop()
                if not stack or stack[-1] == "library":
                    cell = None
                if len(stack) == 2:
                    pin = None
                continue
            attribute = ATTRIBUTE.match(line)
            if not attribute or cell is None:
                continue
            key, value = attribute.group(1), attribute.group(2).strip()
            if len(stack) == 3 and stack[-1] == "pin" and pin:
                if key == "direction":
                    cell.directions[pin] = value
                elif key == "function":
                    cell.functions[pin] = value
            elif len(stack) == 3 and cell.state and stack[-1] == cell.state[0]:
                cell.state[2][key] = value


# FUNCTIONS
# Liberty's precedence is inversion, then XOR, then AND, then OR, and two
# operands side by side are an AND.
def parse_function(text, names):
    tokens = []
    for match in TOKEN.finditer(text):
        name, constant, other = match.groups()
        if name:
            tokens.append(("name", name))
        elif constant:
            tokens.append(("const", constant))
        elif other and not other.isspace():
            tokens.append(("op", other))
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else (None, None)

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def primary():
        kind, value = take()
        if kind == "name":
            if value not in names:
                fail(f"unknown name {value} in function {text!r}")
            result = names[value]
        elif kind == "const":
            result = f"1'b{value}"
        elif value == "(":
            result = f"({any_or()})"
            if take() != ("op", ")"):
                fail(f"unbalanced function {text!r}")
        elif value == "!":
            return f"(~{primary()})"
        else:
            fail(f"unexpected {value!r} in function {text!r}")
        while peek() == ("op", "'"):
            take()
            result = f"(~{result})"
        return result

    def any_xor():
        result = primary()
        while peek() == ("op", "^"):
            take()
            result = f"({result} ^ {primary()})"
        return result

    def starts_operand(token):
        return token[0] in ("name", "const") or token in (("op", "("), ("op", "!"))

    def any_and():
        result = any_xor()
        while peek() in (("op", "*"), ("op", "&")) or starts_operand(peek()):
            if not starts_operand(peek()):
                take()
            result = f"({result} & {any_xor()})"
        return result

    def any_or():
        result = any_and()
        while peek() in (("op", "+"), ("op", "|")):
            take()
            result = f"({result} | {any_and()})"
        return result

    result = any_or()
    if position != len(tokens):
        fail(f"trailing text in function {text!r}")
    return result


# SMALLER FORMS
# The Liberty functions of the OA cells are sums of every product term
# (54 names for OA332), and the full adder's sum is written the same way.
# Each output is rewritten in the smallest of the given form, a parity, a
# minimal sum of products and a minimal product of sums. On the gate build
# that cut Verilator's peak memory from 5.5 to 4.4 GB.
def names_in(template):
    return sorted(set(PLACE.findall(template)))


def truth_table(template, inputs):
    code = template.replace("1'b0", "0").replace("1'b1", "1")
    code = compile(PLACE.sub(lambda match: f"value[{inputs.index(match.group(1))}]", code), "function", "eval")
    rows = []
    for row in range(1 << len(inputs)):
        value = [(row >> bit) & 1 for bit in range(len(inputs))]
        rows.append(eval(code, {"value": value}) & 1)
    return rows


def prime_implicants(minterms):
    level = {(term, 0) for term in minterms}
    primes = set()
    while level:
        merged = set()
        used = set()
        for value, mask in level:
            for other, other_mask in level:
                difference = value ^ other
                if mask == other_mask and difference and not difference & (difference - 1) and value < other:
                    merged.add((value, mask | difference))
                    used.update({(value, mask), (other, other_mask)})
        primes |= level - used
        level = merged
    return primes


def minimal_cover(minterms, width):
    primes = prime_implicants(minterms)
    covers = {prime: {term for term in minterms if term & ~prime[1] == prime[0]} for prime in primes}
    left = set(minterms)
    chosen = []
    while left:
        essential = [prime for prime in primes if any(
            term in covers[prime] and sum(term in covers[other] for other in primes) == 1 for term in left)]
        prime = essential[0] if essential else max(
            primes, key=lambda other: (len(covers[other] & left), bin(other[1]).count("1")))
        chosen.append(prime)
        left -= covers[prime]
    return [[(bit, (value >> bit) & 1) for bit in range(width) if not mask >> bit & 1] for value, mask in chosen]


def literal(name, positive):
    return f"@{name}@" if positive else f"(~@{name}@)"


def smallest_form(template):
    inputs = names_in(template)
    if len(inputs) > 10:
        return template
    rows = truth_table(template, inputs)
    if all(rows) or not any(rows):
        return f"1'b{rows[0]}"
    forms = [template]
    parity = [bin(row).count("1") & 1 for row in range(len(rows))]
    if rows in (parity, [1 - bit for bit in parity]):
        chain = " ^ ".join(f"@{name}@" for name in inputs)
        forms.append(f"({chain})" if rows == parity else f"(~({chain}))")
    ones = [row for row, bit in enumerate(rows) if bit]
    zeros = [row for row, bit in enumerate(rows) if not bit]
    sums = [" & ".join(literal(inputs[bit], value) for bit, value in term) for term in minimal_cover(ones, len(inputs))]
    forms.append("(" + " | ".join(f"({term})" for term in sums) + ")")
    products = [" | ".join(literal(inputs[bit], not value) for bit, value in term)
                for term in minimal_cover(zeros, len(inputs))]
    forms.append("(" + " & ".join(f"({term})" for term in products) + ")")
    return min(forms, key=lambda form: len(PLACE.findall(form)))


# CELLS
def state_name(instance, variable):
    return "\\" + instance.lstrip("\\") + "/" + variable + " "


def edge(text, pins):
    match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", text)
    if not match or not pins.get(match.group(2), "").strip():
        fail(f"no single-pin edge in {text!r}")
    return ("negedge " if match.group(1) else "posedge ") + pins[match.group(2)].strip() + " "


def cell_templates(cell):
    # Every pin and state variable stands as @NAME@ until an instance fills it.
    names = {pin: f"@{pin}@" for pin in cell.directions}
    templates = {"outputs": {}}
    if cell.state:
        kind, variables, attributes = cell.state
        if kind != "ff" or len(variables) != 2:
            fail(f"{cell.name}: only edge-triggered registers are modelled")
        names[variables[0]] = "@=state@"
        names[variables[1]] = "(~@=state@)"
        branches = []
        for key, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if key in attributes:
                branches.append((key, parse_function(attributes[key], names), value))
        if len(branches) == 2 and attributes.get("clear_preset_var1") == "H":
            branches.reverse()
        elif len(branches) == 2 and attributes.get("clear_preset_var1") != "L":
            fail(f"{cell.name}: clear and preset together give no known value")
        templates["branches"] = branches
        templates["next"] = smallest_form(parse_function(attributes["next_state"], names))
    for pin, direction in cell.directions.items():
        if direction != "output":
            continue
        if pin not in cell.functions:
            fail(f"{cell.name}: output {pin} has no function")
        function = parse_function(cell.functions[pin], names)
        templates["outputs"][pin] = function if "@=state@" in function else smallest_form(function)
    return templates


def write_cell(cell, templates, instance, pins, out):
    nets = {pin: f"({value.strip()} )" for pin, value in pins.items() if value.strip()}

    def fill(template):
        def one(match):
            if match.group(1) not in nets:
                fail(f"{instance}: pin {match.group(1)} is not connected")
            return nets[match.group(1)]
        return PLACE.sub(one, template)

    body = []
    if cell.state:
        state = state_name(instance, cell.state[1][0])
        nets["=state"] = state
        attributes = cell.state[2]
        events = [edge(attributes["clocked_on"], pins)] + [
            edge(attributes[key], pins) for key, _, _ in templates["branches"]]
        body.append(f"  reg {state};\n")
        body.append(f"  always @({' or '.join(events)})\n")
        for number, (_, condition, value) in enumerate(templates["branches"]):
            body.append(f"    {'else ' if number else ''}if ({fill(condition)}) {state} <= {value};\n")
        body.append(f"    {'else ' if templates['branches'] else ''}{state} <= {fill(templates['next'])};\n")
    for pin, template in templates["outputs"].items():
        if pins.get(pin, "").strip():
            body.append(f"  assign {pins[pin].strip()} = {fill(template)};\n")
    out.writelines(body)


def main(netlist, out_file, liberty_files):
    cells = {}
    for path in liberty_files:
        read_liberty(path, cells)
    if not cells:
        fail("no cells in the Liberty files")
    counts = {"flat": 0, "copied": 0}
    templates = {}
    with open(netlist) as text, open(out_file, "w") as out:
        lines = iter(text)
        for line in lines:
            instance = INSTANCE.match(line)
            if not instance or instance.group(1) not in cells:
                if instance and instance.group(1) != "module":
                    counts["copied"] += 1
                out.write(line)
                continue
            cell_name, name = instance.groups()
            pins = {}
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                pin = PIN.match(pin_line)
                if not pin:
                    fail(f"unread pin line of {name}: {pin_line.strip()}")
                pins[pin.group(1)] = pin.group(2)
            else:
                fail(f"netlist ends inside {name}")
            if cell_name not in templates:
                templates[cell_name] = cell_templates(cells[cell_name])
            write_cell(cells[cell_name], templates[cell_name], name, pins, out)
            counts["flat"] += 1
    print(f"gate_flat: {counts['flat']} cells written as logic, {counts['copied']} instances copied")


if __name__ == "__main__":
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    main(Path(sys.argv[1]), sys.argv[2], [Path(path) for path in sys.argv[3:]])
