"""Usage: results.py UNIT_DIR...

Prints the layout results of each unit as a table and exits 1 when a unit
misses a target or a figure is missing.
"""

import json
import re
import sys
from pathlib import Path

CHECKS = [("setup", "WC"), ("hold", "WC"), ("setup", "BC"), ("hold", "BC")]


def unit_row(unit_dir):
    unit = unit_dir.name
    problems = []
    logs = list(unit_dir.glob(f"logs/*/{unit}/base/6_report.json"))
    drc_reports = list(unit_dir.glob(f"reports/*/{unit}/base/5_route_drc.rpt"))
    results = unit_dir / "results.txt"
    if not logs or not drc_reports or not results.exists():
        return [unit] + ["-"] * 9 + ["no results"]

    metrics = json.loads(logs[0].read_text())
    cells = metrics.get("finish__design__instance__count__stdcell")
    macros = metrics.get("finish__design__instance__count__macros")
    area = metrics.get("finish__design__die__area")

    # DRC
    drc = len(re.findall(r"violation type", drc_reports[0].read_text()))
    if drc:
        problems.append(f"{drc} DRC")

    # SLACK AND ROUTING
    figures = {}
    for line in results.read_text().splitlines():
        words = line.split()
        if len(words) != 4 or words[0] != "result":
            problems.append(f"unparsed line '{line}'")
            continue
        figures[(words[1], words[2])] = float(words[3])
    slacks = []
    for check in CHECKS:
        slack = figures.get(check)
        if slack is None:
            problems.append(f"no {check[0]} slack at {check[1]}")
            slacks.append("-")
            continue
        if slack < 0:
            problems.append(f"{check[0]} {check[1]} {slack:+.1f} ps")
        slacks.append(f"{slack:+.1f}")
    unrouted = figures.get(("unrouted", "-"))
    if unrouted is None:
        problems.append("no routing count")
    elif unrouted:
        problems.append(f"{int(unrouted)} unrouted nets")
    equivalence = figures.get(("equivalence", "-"))
    if equivalence is None:
        problems.append("equivalence not run")
    elif equivalence != 0:
        problems.append(f"equivalence exit {int(equivalence)}")
    if cells is None or area is None:
        problems.append("no cell count")

    verdict = "pass" if not problems else ", ".join(problems)
    return [unit, f"{cells:,}" if cells else "-", f"{macros}", f"{area:,.0f}" if area else "-",
            *slacks, str(drc), "-" if equivalence is None else f"exit {int(equivalence)}", verdict]


def main(unit_dirs):
    header = ["unit", "cells", "macros", "die um2", "setup WC", "hold WC", "setup BC", "hold BC",
              "DRC", "equivalence", "result"]
    rows = [unit_row(Path(path)) for path in unit_dirs]
    widths = [max(len(row[index]) for row in rows + [header]) for index in range(len(header))]
    for row in [header] + rows:
        print("  ".join(field.ljust(width) for field, width in zip(row, widths)).rstrip())
    return 0 if rows and all(row[-1] == "pass" for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
