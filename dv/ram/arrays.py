"""Usage: arrays.py TREE_JSON MAX_BITS

Lists every RAM wrapper instance of an elaborated design (a tree written by
Verilator's --json-only) that holds more than MAX_BITS bits, with the
macros that its wrapper tiled it from, and exits 1 when any of them stayed
flops.
"""

import json
import re
import sys
from collections import Counter

WRAPPERS = ("sm_ram_1r1w", "sm_ram_sp")


def children(node):
    for value in node.values():
        if isinstance(value, dict):
            yield value
        elif isinstance(value, list):
            yield from (item for item in value if isinstance(item, dict))


def parameter(module, name):
    for node in children(module):
        if node.get("type") == "VAR" and node.get("name") == name:
            for value in children(node):
                if value.get("type") == "CONST":
                    return int(re.sub(r"^.*'[sS]?[hH]", "0x", value["name"]), 0)
    sys.exit(f"arrays: no value for {name} in {module['name']}")


def cells(node, path, found):
    """Yields (path, module address) for every instance below node."""
    for child in children(node):
        kind = child.get("type")
        if kind == "CELL":
            found.append((path + [child["name"]], child["modp"]))
        elif kind in ("GENBLOCK", "BEGIN") and child.get("name"):
            cells(child, path + [child["name"]], found)
        else:
            cells(child, path, found)
    return found


def main(tree_file, max_bits):
    tree = json.load(open(tree_file))
    modules = {module["addr"]: module for module in tree["modulesp"]}
    top = next(module for module in tree["modulesp"] if module.get("level") == 1)
    rows = []
    stack = [([], top)]
    while stack:
        path, module = stack.pop()
        for cell_path, address in cells(module, [], []):
            child = modules[address]
            full = path + cell_path
            if child.get("origName") in WRAPPERS:
                depth, width = parameter(child, "DEPTH"), parameter(child, "WIDTH")
                if depth * width > max_bits:
                    tiles = Counter(modules[a]["origName"] for p, a in cells(child, [], [])
                                    if p[-1] == "u_tile")
                    rows.append((".".join(full), child["origName"], depth, width, tiles))
            else:
                stack.append((full, child))
    missing = 0
    for path, wrapper, depth, width, tiles in sorted(rows):
        count = sum(tiles.values())
        if tiles:
            tiling = ", ".join(f"{n} x {cell}" for cell, n in sorted(tiles.items()))
        else:
            tiling = "flops"
            missing += 1
        print(f"{path:60s} {wrapper:12s} {depth:6d} x {width:<4d} {depth * width:9,d} bits  {tiling}"
              + ("" if count <= 16 else "  (over 16 macros)"))
        missing += count > 16
    print(f"{len(rows)} arrays over {max_bits:,} bits, {missing} not on at most 16 macros")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], int(sys.argv[2])))
