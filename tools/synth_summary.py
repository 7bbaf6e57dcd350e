"""Usage: synth_summary.py OUT_DIR TOP"""

import re
import sys
from pathlib import Path

GROUPS = 10

out_dir, top = Path(sys.argv[1]), sys.argv[2]
log = (out_dir / "synth.log").read_text()
results = dict(
    line.rsplit(" ", 1) for line in (out_dir / "results.txt").read_text().splitlines()
    if not line.startswith("#") and re.search(r" -?[0-9.]+$", line)
)


def group(point):
    """Names a start or end point by its RTL signal, without bit indexes."""
    point = re.sub(r"\$\w*", "", point.split("/")[0] if "/" in point else point)
    return re.sub(r"\[\d+\]", "[*]", point).strip()


def distinct(paths):
    """Keeps the worst path of each pair of start and end signals."""
    worst = {}
    for slack, start, end, depth in sorted(paths):
        worst.setdefault((group(start), group(end)), (slack, depth))
    return sorted(worst.items(), key=lambda item: item[1][0])[:GROUPS]


def logic_depth(start, cells):
    """Cells on the path, without the register or macro that launches it."""
    return len(cells) - (1 if "/" in start and cells else 0)


# PATHS
# The estimate counts wires, the clock tree and buffering as the layout
# will. The ideal-clock report leaves wide nets unbuffered, which makes it
# pessimistic there, but it lists many more endpoints.
estimate_paths = []
module = top
for block in re.split(r"\n(?=Path from |Module )", (out_dir / "estimate.txt").read_text()):
    header = re.match(r"Module (\S+?)(__\w+)?:", block)
    if header:
        module = header[1]
    head = re.match(r"Path from (\S+) to (\S+): .*slack (-?[0-9.]+)", block)
    if head:
        prefix = "" if module == top else f"{module}: "
        cells = re.findall(r"^\s+[-0-9.]+\s+[-0-9.]+\s+[-0-9.]+\s+\d+\s+(\S+) \(", block, re.M)
        estimate_paths.append((float(head[3]), prefix + head[1], prefix + head[2], logic_depth(head[1], cells)))

def checked_paths(path):
    paths = []
    for block in path.read_text().split("\nEndpoint "):
        head = re.search(r"(\S+), slack (-?[0-9.]+)\nStartpoint (\S+?),", block)
        if head:
            cells = re.findall(r"^\s+[-0-9.]+\s+[-0-9.]+ [v^].*-> \S+ \((\S+)\)", block, re.M)
            start = re.sub(r"/(CLK|CK|clk)$", "/Q", head[3])
            paths.append((float(head[2]), start, head[1], logic_depth(start, cells)))
    return paths


ideal_paths = checked_paths(out_dir / "paths.txt")
group_paths = {path.name[6:-4]: checked_paths(path) for path in sorted(out_dir.glob("paths.*.txt"))}

# MACROS
macro_rows = [line.split("\t") for line in (out_dir / "macros.tsv").read_text().splitlines()[1:]]

# REPORT
notes = {code: text for code, text in re.findall(r"(FLOW-04[012346])\] (.*)", log)}
print(f"design {top}")
print(f"cells {results.get('cells', '?')}, registers {results.get('registers', '?')}, area {results.get('area', '?')} um2")
for code in ("FLOW-040", "FLOW-041", "FLOW-042", "FLOW-044", "FLOW-046"):
    if code in notes:
        text = notes[code] if code == "FLOW-040" else re.split(r"[.;] ", notes[code])[0]
        print(f"{code}: {text}")
print(f"worst slack {results.get('worst slack', '?')} ps, total negative slack "
      f"{results.get('total negative slack', '?')} ps (ideal clocks, wires by fan-out)")
macro_area = sum(float(row[4]) for row in macro_rows)
print(f"RAM wrappers over the memory limit, built as macro models: {len(macro_rows)}, area {macro_area:.1f} um2")
for instance, cell, *_ in macro_rows:
    print(f"  {cell:28} {instance}")
lists = [("by estimate", estimate_paths), ("by ideal clocks", ideal_paths)]
lists += [(f"into {group} by ideal clocks", paths) for group, paths in group_paths.items()]
for title, paths in lists:
    print(f"worst paths {title}, one for each start and end signal:")
    print(f"  {'slack':>9} {'depth':>5}  start -> end")
    for (start, end), (slack, depth) in distinct(paths)[:GROUPS if title.startswith("by") else 5]:
        print(f"  {slack:9.1f} {depth:5d}  {start} -> {end}")
