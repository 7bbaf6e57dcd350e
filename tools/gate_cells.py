"""Usage: gate_cells.py CELL_REPORT OUT_FILE LIBERTY...

Writes a module (gate_cells) with one instance of every standard cell that
the cell report of a synthesis run lists, each pin on a port of its own.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
from gate_flat import read_liberty  # noqa: E402


def main(report, out_file, liberty_files):
    cells = {}
    for path in liberty_files:
        read_liberty(path, cells)
    used = []
    for line in Path(report).read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[2] in cells:
            used.append(words[2])
    if not used:
        sys.exit("gate_cells: no standard cell of the libraries in the cell report")

    ports = []
    instances = []
    for number, name in enumerate(used):
        connections = []
        for pin, direction in cells[name].directions.items():
            port = f"cell{number}_{pin}"
            ports.append(("output" if direction == "output" else "input", port))
            connections.append(f"    .{pin}({port})")
        instances.append(f"  {name} u_cell{number} (\n" + ",\n".join(connections) + "\n  );\n")
    lines = ["module gate_cells (\n", ",\n".join(f"    {direction} {port}" for direction, port in ports), "\n);\n\n"]
    Path(out_file).write_text("".join(lines + instances) + "\nendmodule\n")
    print(f"gate_cells: {len(used)} cell types")


if __name__ == "__main__":
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    main(sys.argv[1], sys.argv[2], [Path(path) for path in sys.argv[3:]])
