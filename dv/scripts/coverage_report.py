#!/usr/bin/env python3
import argparse
import collections
import datetime
import fnmatch
import pathlib
import re
import sys
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[2]
UNITS = ("sm_regs", "sm_queue", "sm_admin", "sm_dma", "sm_vector", "sm_chunk", "sm_wbuf", "sm_sched", "sm_chan",
         "sm_bch", "sm_recover")
TARGET = 90.0


class ReportError(Exception):
    pass


# INPUTS
def read_known(path):
    known = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.replace("\t", " ").partition(" ")
        if not reason.strip():
            raise ReportError(f"{path}:{number}: a known failure needs a reason")
        if name.startswith("coverage::"):
            known[name.removeprefix("coverage::")] = reason.strip()
    return known


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)", line)
        if not match:
            raise ReportError(f"{path}:{number}: expected 'path[:first[-last]]  reason'")
        pattern, first, last, reason = match.groups()
        lines = None if first is None else range(int(first), int(last or first) + 1)
        exclusions.append({"pattern": pattern, "lines": lines, "reason": reason, "where": f"{path.name}:{number}",
                           "used": False})
    return exclusions


def read_plan(path):
    """Cover point names from the first column of the plan's cover point table."""
    names = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.startswith("``") or not re.match(r"``[a-z]\w*\.", line):
            continue
        match = re.match(r"``([a-z]\w*(?:\.\w+)+)``(\s|$)", line)
        if not match:
            raise ReportError(f"{path}:{number}: cover point row not understood: {line.strip()}")
        names.append(match.group(1))
    if not names:
        raise ReportError(f"{path}: no cover points listed")
    return names


def parse_dat(path):
    """Points of one Verilator coverage file as (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: line not understood")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        if not {"f", "l", "page"} <= fields.keys():
            raise ReportError(f"{path}:{number}: point without file, line or page")
        points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError(f"{path}: no coverage points")
    return points


def run_start(folder):
    """Start of the suite's last run in seconds, from its results file."""
    path = folder / "results.xml"
    if not path.is_file():
        raise ReportError(f"{folder.name}: no results.xml, the suite did not run or had not finished")
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError as error:
        raise ReportError(f"{path}: {error}")
    # A test module's timestamp is taken when its first test ends, so the
    # run began that test's wall time earlier.
    starts = []
    for suite in root.iter("testsuite"):
        case = suite.find("testcase")
        if suite.get("timestamp") is None or case is None:
            continue
        stamp = datetime.datetime.fromisoformat(suite.get("timestamp")).timestamp()
        starts.append(stamp - float(case.get("time", "0")))
    if not starts:
        raise ReportError(f"{path}: no test ran")
    return min(starts)


def written_in_run(folder, name, start):
    """A file of the suite folder that its last run wrote."""
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{folder.name}: no {name}, the suite did not run under coverage")
    # The slack covers the rounding of the timestamps, not a whole run.
    if path.stat().st_mtime < start - 2.0:
        raise ReportError(f"{folder.name}: {name} is older than the suite's last run, so it is left from "
                          f"an earlier one")
    return path


def span(text, default):
    lines = set()
    for part in (text or str(default)).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def source_path(name):
    """Repository path of a source, or None for one outside rtl/."""
    parts = pathlib.PurePath(name).parts
    if "rtl" not in parts:
        return None
    start = len(parts) - 1 - parts[::-1].index("rtl")
    return "/".join(parts[start:])


# MERGE
def merge(suites):
    """Hit counts per point, summed over suites, instances and parameter sets."""
    counts = collections.Counter()
    for folder in suites:
        for fields, count in parse_dat(folder / "coverage.dat"):
            kind = fields["page"].split("/")[0]
            if kind not in ("v_line", "v_branch"):
                continue
            path = source_path(fields["f"])
            if path is None:
                continue
            key = (path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""), fields.get("S", ""), kind)
            counts[key] += count
    return counts


def excluded(exclusions, path, lines):
    hits = []
    for exclusion in exclusions:
        if not fnmatch.fnmatch(path, exclusion["pattern"]):
            continue
        if exclusion["lines"] is None or lines <= set(exclusion["lines"]):
            hits.append(exclusion)
    return hits


def unit_of(path):
    name = pathlib.PurePath(path).name
    if path.startswith("rtl/common/"):
        return "common"
    for unit in UNITS:
        if name == f"{unit}.sv" or name.startswith(f"{unit}_"):
            return unit
    return "top"


def tally(counts, exclusions):
    lines = collections.defaultdict(dict)       # path: line -> hit
    branches = collections.defaultdict(dict)    # path: point -> hit
    for (path, line, column, comment, spans, kind), count in counts.items():
        covered = span(spans, line)
        matches = excluded(exclusions, path, covered)
        for exclusion in matches:
            exclusion["used"] = True
        if matches:
            continue
        for number in covered:
            lines[path][number] = lines[path].get(number, False) or count > 0
        # Every arm of an if, case or conditional operator is a branch, and
        # the entry of a process is not.
        if kind == "v_branch" or comment != "block":
            point = (line, column, comment, spans)
            branches[path][point] = branches[path].get(point, False) or count > 0
    return lines, branches


# COVER POINTS
def merge_points(files):
    bins = collections.defaultdict(collections.Counter)
    for path in files:
        try:
            root = ElementTree.parse(path).getroot()
        except ElementTree.ParseError as error:
            raise ReportError(f"{path}: {error}")
        for element in root.iter():
            if element.get("bin") is not None:
                point = element.get("abs_name").rsplit(".", 1)[0]
                bins[point][element.get("bin")] += int(element.get("hits"))
    return bins


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suites", nargs="+", type=pathlib.Path)
    parser.add_argument("--exclusions", type=pathlib.Path, default=ROOT / "dv/coverage_exclusions.txt")
    parser.add_argument("--plan", type=pathlib.Path, default=ROOT / "doc/test_plan.rst")
    parser.add_argument("--known", type=pathlib.Path, default=ROOT / "dv/known_failures.txt")
    parser.add_argument("--missed", type=pathlib.Path, help="file for the lines and branches not hit")
    parser.add_argument("--points", nargs="*", type=pathlib.Path, default=[],
                        help="more suite folders whose cover points count, from runs on any simulator")
    args = parser.parse_args()

    problems = []
    try:
        known = read_known(args.known)
        exclusions = read_exclusions(args.exclusions)
        plan = read_plan(args.plan)
    except (OSError, ValueError, ReportError) as error:
        print(f"coverage: FAIL, {error}")
        return 1

    # Each file must come from the suite's last finished run. A report that
    # runs beside a suite would otherwise read the samples of its first tests
    # only, or those of an earlier run. A suite that fails this is left out
    # and fails the target, and the figures are still given without it.
    def fresh_files(folder, names, optional=()):
        try:
            start = run_start(folder)
            return [written_in_run(folder, name, start) for name in names] + \
                   [written_in_run(folder, name, start) for name in optional if (folder / name).is_file()]
        except (OSError, ValueError, ReportError) as error:
            problems.append(str(error))
            return None

    suites = []
    point_files = []
    for folder in args.suites:
        files = fresh_files(folder, ["coverage.dat"], optional=["coverage.xml"])
        if files is not None:
            suites.append(folder)
            point_files += files[1:]
    for folder in args.points:
        files = fresh_files(folder, ["coverage.xml"])
        if files is not None:
            point_files += files
    try:
        counts = merge(suites)
        bins = merge_points(point_files)
    except (OSError, ValueError, ReportError) as error:
        print(f"coverage: FAIL, {error}")
        return 1

    lines, branches = tally(counts, exclusions)
    for exclusion in exclusions:
        if not exclusion["used"]:
            problems.append(f"exclusion {exclusion['where']} ({exclusion['pattern']}) matches no point")

    # Lines and branches per unit
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path in set(lines) | set(branches):
        figures = units[unit_of(path)]
        figures[0] += sum(lines[path].values())
        figures[1] += len(lines[path])
        figures[2] += sum(branches[path].values())
        figures[3] += len(branches[path])
    print(f"{'unit':<12}{'lines':>18}{'':>9}{'branches':>18}")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        print(f"{unit:<12}{figures[0]:>8} of {figures[1]:<6}{percent(figures[0], figures[1]):6.1f}%"
              f"{figures[2]:>10} of {figures[3]:<6}{percent(figures[2], figures[3]):6.1f}%")
    line_figure, branch_figure = percent(total[0], total[1]), percent(total[2], total[3])
    print(f"{'overall':<12}{total[0]:>8} of {total[1]:<6}{line_figure:6.1f}%"
          f"{total[2]:>10} of {total[3]:<6}{branch_figure:6.1f}%")
    print(f"from {len(suites)} suites, {len(exclusions)} exclusions, target {TARGET:.0f}% of each, "
          f"over the units listed")

    shortfalls = []
    # A unit counts as measured once a module of its own was run, not only
    # the functions of its package.
    measured = {unit_of(path) for path in lines if not path.endswith("_pkg.sv")}
    for unit in ("common", *UNITS):
        if unit not in measured:
            shortfalls.append((f"unmeasured.{unit}", f"unit {unit} was not run under line and branch counting"))
            continue
        figures = units[unit]
        for kind, hit, count in (("lines", figures[0], figures[1]), ("branches", figures[2], figures[3])):
            if percent(hit, count) < TARGET:
                shortfalls.append((f"unit.{unit}.{kind}", f"{unit} {kind} at {percent(hit, count):.1f}%"))
    if total[1] == 0 or total[3] == 0:
        problems.append("no RTL lines or branches counted")
    if line_figure < TARGET:
        shortfalls.append(("lines", f"lines at {line_figure:.1f}%, below {TARGET:.0f}%"))
    if branch_figure < TARGET:
        shortfalls.append(("branches", f"branches at {branch_figure:.1f}%, below {TARGET:.0f}%"))

    # Cover points of the test plan
    hit_points = 0
    for name in plan:
        # The export puts every point under one root named top.
        if name not in bins and f"top.{name}" in bins:
            bins[name] = bins[f"top.{name}"]
        if name not in bins:
            shortfalls.append((name, f"cover point {name} was never defined or exported"))
            continue
        missed = [value for value, hits in bins[name].items() if hits == 0]
        if not missed:
            hit_points += 1
            continue
        for value in missed:
            shortfalls.append((f"{name}.{value}", f"cover point {name} missed bin {value}"))
    print(f"cover points: {hit_points} of {len(plan)} with every bin hit, from {len(point_files)} suites")

    failed = False
    for key, message in shortfalls:
        # A known shortfall names a key or any dotted prefix of it.
        prefixes = [key.rsplit(".", cut)[0] for cut in range(key.count(".") + 1)]
        reason = next((known[prefix] for prefix in prefixes if prefix in known), None)
        if reason is not None:
            print(f"  known shortfall {message} ({reason})")
        else:
            print(f"  FAILED {message}")
            failed = True
    listed = {key.rsplit(".", cut)[0] for key, _ in shortfalls for cut in range(key.count(".") + 1)}
    for name in sorted(set(known) - listed):
        print(f"  coverage::{name} is listed as a known shortfall but is met")
    for message in problems:
        print(f"  FAILED {message}")
        failed = True

    if args.missed:
        with args.missed.open("w") as out:
            for path in sorted(set(lines) | set(branches)):
                gaps = sorted(number for number, hit in lines[path].items() if not hit)
                arms = sorted(f"{line}:{comment}" for (line, _, comment, _), hit in branches[path].items() if not hit)
                if gaps or arms:
                    out.write(f"{path}\n  lines {' '.join(map(str, gaps))}\n  branches {' '.join(arms)}\n")
        print(f"lines and branches not hit: {args.missed}")

    print("coverage: FAIL" if failed else "coverage: ok")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
