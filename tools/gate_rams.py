"""Usage: gate_rams.py SYNTH_DIR OUT_FILE

Writes a simulation model for every RAM macro cell of a synthesis run: a
module of the cell's name around the RAM wrapper's own model.
"""

import csv
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
from synth_rams import sv_value  # noqa: E402


def main(synth_dir, out_file):
    state = json.loads((synth_dir / "rams.json").read_text())
    rows = list(csv.DictReader(open(synth_dir / "macros.tsv"), delimiter="\t"))
    if not rows:
        sys.exit("gates: no RAM macro cells in the synthesis run")
    lines = []
    for cell in sorted({row["cell"] for row in rows}):
        name, size = cell.rsplit("_", 1)
        depth, width = (int(value) for value in size.split("x"))
        wrapper = state["wrappers"][name]
        names = {"DEPTH": depth, "WIDTH": width}
        for local, expression in wrapper["localparams"]:
            names[local] = sv_value(expression, names)
        ports = []
        for direction, expression, port in wrapper["ports"]:
            bits = sv_value(expression, names) if expression else 1
            ports.append(f"    {direction} logic [{bits - 1}:0] {port}")
        lines += [f"module {cell} (", ",\n".join(ports), ");", "",
                  f"  {name} #(", f"      .DEPTH({depth}),", f"      .WIDTH({width})", "  ) u_model (.*);", "",
                  "endmodule", ""]
    Path(out_file).write_text("\n".join(lines))


if __name__ == "__main__":
    main(Path(sys.argv[1]), sys.argv[2])
