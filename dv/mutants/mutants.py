#!/usr/bin/env python3
import argparse
import csv
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(os.environ.get("MUTANT_TABLE", ROOT / "dv" / "mutants" / "table.csv"))
README = pathlib.Path(__file__).resolve().parent / "README.rst"
EQUIV = pathlib.Path(__file__).resolve().parent / "equiv"
MAX_WAIVERS = 2
PROOF_KINDS = ("eqy", "json")
OUTCOMES = ["killed", "proved", "waived", "survived", "not proved", "error", "no build", "timeout",
            "not applied", "clean fails", "no outcome"]
FIELDS = ["id", "unit", "file", "line", "old_text", "new_text", "kind", "test"]

# Failure types that count as a kill: a failed check, an HDL assertion that
# ended the run, or a watchdog of the testbench.
KILL_TYPES = re.compile(r"^(AssertionError|SimFailure|SimTimeoutError|.*Watchdog.*)$")

DECLARATION = re.compile(
    r"^(`|(input|output|inout|logic|wire|reg|bit|int|integer|genvar|parameter|localparam|"
    r"typedef|import|module|endmodule|package|endpackage|function|endfunction|task|"
    r"endtask|interface|endinterface|struct|enum|union)(?!\w))"
)
SKIPPED = re.compile(
    r"\$(display|error|fatal|warning|info)|\b(assert|assume|cover)\b|!\s*rst_n\b|\bunused\w*\s*="
)
CONTROL_NAME = re.compile(
    r"(valid|ready|_en\b|enable|state|req|ack|grant|full|empty|busy|done|stall|last|"
    r"start|flush|abort|cancel|error|fail|push|pop|advance|hit)"
)
SIZED = re.compile(r"\b(\d+)'([dh])([0-9a-fA-F_]+)\b")
BARE = re.compile(r"(?<![\w'.\[:])(\d+)(?![\w'.\]:])")
CONDITION = re.compile(r"\b(if|while)\s*\(")


# TABLE
def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return [row for row in csv.DictReader(handle) if row.get("id")]


def append_row(row):
    new_file = not TABLE.exists() or TABLE.stat().st_size == 0
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if new_file:
            writer.writeheader()
        writer.writerow(row)


# FAULT OPERATORS
def split_comment(line):
    code, marker, comment = line.partition("//")
    return code, marker + comment


def balanced_end(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def replace_at(text, start, end, new):
    return text[:start] + new + text[end:]


def token_faults(code, pattern, replacement, name):
    for match in re.finditer(pattern, code):
        yield name, replace_at(code, match.start(), match.end(), replacement)


def constant_faults(code):
    for match in SIZED.finditer(code):
        width, base, digits = match.groups()
        value = int(digits.replace("_", ""), 10 if base == "d" else 16)
        for step in (1, -1):
            changed = (value + step) % (1 << int(width))
            text = f"{width}'{base}{changed:x}" if base == "h" else f"{width}'d{changed}"
            yield f"constant {step:+d}", replace_at(code, match.start(), match.end(), text)
    for match in BARE.finditer(code):
        value = int(match.group(1))
        for step in (1, -1):
            if value + step >= 0:
                yield f"constant {step:+d}", replace_at(
                    code, match.start(), match.end(), str(value + step)
                )


def condition_faults(code):
    for match in CONDITION.finditer(code):
        open_index = match.end() - 1
        close_index = balanced_end(code, open_index)
        if close_index < 0:
            continue
        inner = code[open_index + 1 : close_index]
        yield "invert condition", replace_at(code, open_index, close_index + 1, f"(!({inner}))")
        if re.fullmatch(r"\s*[A-Za-z_]\w*(\[[^\]]*\])?\s*", inner) and CONTROL_NAME.search(inner):
            yield "enable to 1'b1", replace_at(code, open_index, close_index + 1, "(1'b1)")


def port_enable_faults(code):
    pattern = r"(\.(?:\w*_)?(?:en|enable|valid|ready)\s*\()\s*([A-Za-z_][\w\[\]:]*)\s*\)"
    for match in re.finditer(pattern, code):
        yield "enable to 1'b1", replace_at(code, match.start(), match.end(), f"{match.group(1)}1'b1)")


def faults(line):
    code, comment = split_comment(line.rstrip("\n"))
    stripped = code.strip()
    if not stripped or DECLARATION.match(stripped) or SKIPPED.search(stripped):
        return []
    found = []
    found += token_faults(code, r"==(?!=)", "!=", "swap == to !=")
    found += token_faults(code, r"!=(?!=)", "==", "swap != to ==")
    found += token_faults(code, r"&&", "||", "swap && to ||")
    found += token_faults(code, r"\|\|", "&&", "swap || to &&")
    found += token_faults(code, r"(?<![<=!>])<(?![<=])", ">=", "swap < to >=")
    found += token_faults(code, r"(?<![>=\-])>=", "<", "swap >= to <")
    found += token_faults(code, r"(?<![>=\-])>(?![>=])", "<=", "swap > to <=")
    found += token_faults(code, r"(?<![&])&(?![&])", "|", "swap & to |")
    found += token_faults(code, r"(?<![|])\|(?![|])", "&", "swap | to &")
    found += token_faults(code, r"(?<![~])\^(?![~])", "|", "swap ^ to |")
    found += token_faults(code, r"(?<=\S) \+ (?=[\w(])", " - ", "swap + to -")
    found += token_faults(code, r"(?<=\S) - (?=[\w(])", " + ", "swap - to +")
    found += token_faults(code, r"~(?![&|^])", "", "drop ~")
    found += token_faults(code, r"!(?!=)", "", "drop !")
    found += token_faults(code, r"1'b0", "1'b1", "constant 1'b0 to 1'b1")
    found += token_faults(code, r"1'b1", "1'b0", "constant 1'b1 to 1'b0")
    found += constant_faults(code)
    found += condition_faults(code)
    found += port_enable_faults(code)
    indent = code[: len(code) - len(code.lstrip())]
    control = bool(CONDITION.search(code) or "?" in code or CONTROL_NAME.search(code))
    result = []
    for name, new_code in found:
        if new_code.strip() == stripped:
            continue
        new_line = (indent + new_code.strip() + (" " + comment if comment else "")).rstrip()
        kind = "control" if control or name.startswith(("swap &&", "swap ||", "invert", "enable")) else "data"
        result.append((kind, name, new_line.strip()))
    return result


def rtl_lines(path):
    in_block = False
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if in_block:
            if "*/" in text:
                in_block = False
            continue
        if text.startswith("/*"):
            in_block = "*/" not in text
            continue
        yield number, line


def command_candidates(args):
    taken = {(row["file"], int(row["line"])) for row in read_table()}
    for name in args.files:
        path = ROOT / name
        first = path.read_text().splitlines()[:1]
        if first and "generated" in first[0].lower():
            continue
        relative = path.resolve().relative_to(ROOT).as_posix()
        for number, line in rtl_lines(path):
            if (relative, number) not in taken and faults(line):
                print(f"{relative}:{number}")
    return 0


def command_faults(args):
    line = (ROOT / args.file).read_text().splitlines()[args.line - 1]
    for kind, name, new_text in faults(line):
        print(f"{kind}\t{name}\t{new_text}")
    return 0


def command_add(args):
    rows = read_table()
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    old_text = (ROOT / args.file).read_text().splitlines()[args.line - 1].strip()
    row = {
        "id": str(next_id),
        "unit": args.unit,
        "file": args.file,
        "line": str(args.line),
        "old_text": old_text,
        "new_text": args.new_text,
        "kind": args.kind,
        "test": args.test,
    }
    append_row(row)
    print(f"{next_id}: {args.file}:{args.line} ({args.kind}) {old_text}  ->  {args.new_text}")
    return 0


# RUNS
def apply_row(row, work):
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # Lines compare with runs of spaces taken as one, because a formatter
    # realigns a statement when its neighbours change.
    def squeeze(text):
        return " ".join(text.split())

    wanted = squeeze(row["old_text"])
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and squeeze(lines[index]) == wanted):
        # A moved line is the copy of its text nearest to where it was drawn.
        matches = sorted(
            (abs(number - index), number) for number, line in enumerate(lines) if squeeze(line) == wanted
        )
        if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
            return f"old text not found once in {row['file']}"
        index = matches[0][1]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new_text"].strip() + "\n"
    target.write_text("".join(lines))
    return None


def run_test(test, build, rtl, timeout):
    suite, _, name = test.partition("::")
    results = build / suite / "results.xml"
    command = [
        "make",
        "--no-print-directory",
        "-C",
        str(ROOT),
        f"BUILD={build}",
        f"RTL_DIR={rtl}",
        f"SIM_TIMEOUT={timeout}",
        f"{suite}_TIMEOUT={timeout}",
        str(results),
    ]
    if name:
        command.insert(-1, f"TEST_FILTER=\\.{re.escape(name)}\\Z")
    build.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)

    # The make and the simulator under it share a process group, so a run
    # past the limit ends whole.
    with (build / "make.log").open("w") as log:
        process = subprocess.Popen(
            command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            process.wait(timeout=timeout + 120)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", "wall-clock limit"

    if not results.exists():
        rc_file = build / suite / "sim.rc"
        status = rc_file.read_text().strip() if rc_file.exists() else ""
        if status in ("124", "137"):
            return "timeout", "wall-clock limit"
        return "no build", f"no results, see {build.relative_to(ROOT) if build.is_relative_to(ROOT) else build}/make.log"
    try:
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    except ElementTree.ParseError:
        return "error", "results unreadable"
    if not cases:
        return "error", "test not found"
    for case in cases:
        for child in case:
            if child.tag in ("failure", "error"):
                kind = child.get("type", child.tag)
                if KILL_TYPES.match(kind):
                    return "killed", f"{case.get('name')}: {kind}"
                return "error", f"{case.get('name')}: {kind} is not a check"
    return "survived", ""


def proof_config(row_id):
    for kind in PROOF_KINDS:
        path = EQUIV / f"{row_id}.{kind}"
        if path.exists():
            return path
    return None


def proved_rows():
    return {path.stem for kind in PROOF_KINDS for path in EQUIV.glob(f"*.{kind}")}


def run_tool(command, work, log_name, timeout, env=None):
    """Exit status of a proof tool, or None at the wall-clock limit."""
    with (work / log_name).open("w") as log:
        try:
            process = subprocess.Popen(
                command, cwd=work, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                start_new_session=True, env=env,
            )
        except OSError as error:
            log.write(f"{command[0]}: {error}\n")
            return -1
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def prove_eqy(row, work, timeout):
    """Equivalence of the clean and the mutated RTL by eqy, from the row's config."""
    template = (EQUIV / f"{row['id']}.eqy").read_text()
    config = work / "equiv.eqy"
    config.write_text(template.replace("{gold}", str(ROOT / "rtl")).replace("{gate}", str(work / "rtl")))
    status = run_tool(["eqy", "-f", config.name, "-d", "equiv", "-j", "2"], work, "eqy.log", timeout)
    if status is None:
        return "timeout", "eqy wall-clock limit"
    if status != 0:
        return "not proved", f"eqy exit {status}, see {work.name}/eqy.log"
    return "proved", "equivalent by eqy"


MITER_SBY = """[options]
mode prove
depth {depth}

[engines]
smtbmc bitwuzla

[script]
read_rtlil miter.il
prep -top miter

[files]
miter.il
"""


def prove_miter(row, work, timeout):
    """Equivalence from reset by k-induction on a miter of the clean and the mutated unit."""
    config = json.loads((EQUIV / f"{row['id']}.json").read_text())
    (work / "miter.json").write_text(json.dumps(config) + "\n")
    env = dict(os.environ, MITER_CONFIG=str(work / "miter.json"), MITER_GOLD=str(ROOT / "rtl"),
               MITER_GATE=str(work / "rtl"), MITER_OUTPUT=str(work / "miter.il"))
    start = time.monotonic()
    status = run_tool(["yosys", "-q", "-y", str(EQUIV / "miter.py")], work, "miter.log", timeout, env)
    if status is None:
        return "timeout", "miter build wall-clock limit"
    if status != 0 or not (work / "miter.il").exists():
        return "error", f"miter build exit {status}, see {work.name}/miter.log"
    (work / "miter.sby").write_text(MITER_SBY.format(depth=config["depth"]))
    left = max(1, timeout - int(time.monotonic() - start))
    status = run_tool(["sby", "-f", "miter.sby"], work, "sby.log", left)
    if status is None:
        return "timeout", "sby wall-clock limit"
    # Only a finished proof counts. A failed base case, a failed or undecided
    # induction step and a tool error all leave the row unproved.
    summary = (work / "sby.log").read_text() if (work / "sby.log").exists() else ""
    if status != 0 or "DONE (PASS" not in summary or "successful proof by k-induction" not in summary:
        return "not proved", f"sby exit {status}, see {work.name}/sby.log"
    return "proved", f"equal from reset by {config['depth']}-induction"


def prove_row(row, work, timeout):
    if proof_config(row["id"]).suffix == ".eqy":
        return prove_eqy(row, work, timeout)
    return prove_miter(row, work, timeout)


def run_row(row, out, timeout, waived):
    work = out / row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    problem = apply_row(row, work)
    if problem:
        return "not applied", problem
    # A waived row is only applied, which shows that its line is still there.
    if waived:
        return "waived", "see README.rst"
    if proof_config(row["id"]):
        return prove_row(row, work, timeout)
    return run_test(row["test"], work, work / "rtl", timeout)


def timed(function, *args):
    start = time.monotonic()
    outcome, detail = function(*args)
    return outcome, detail, time.monotonic() - start


def read_waivers(wanted="Waivers"):
    """Row numbers listed in one section of the README, the Waivers by default."""
    waived = set()
    section = ""
    lines = README.read_text().splitlines() if README.exists() else []
    for number, line in enumerate(lines):
        following = lines[number + 1] if number + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"-{3,}", following.strip()):
            section = line.strip()
            continue
        match = re.match(r"^(\d+)\s{2,}\S", line)
        if section == wanted and match:
            waived.add(match.group(1))
    return waived


def read_seconds():
    """Seconds of each row in the Results table of the README, by row number."""
    seconds = {}
    section = ""
    lines = README.read_text().splitlines() if README.exists() else []
    for number, line in enumerate(lines):
        following = lines[number + 1] if number + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"-{3,}", following.strip()):
            section = line.strip()
            continue
        match = re.match(r"^(\d+)\s{2,}[a-z][a-z ]*?\s{2,}([\d,]+)(\s|$)", line)
        if section == "Results" and match:
            seconds[match.group(1)] = int(match.group(2).replace(",", ""))
    return seconds


def clean_key(test):
    return re.sub(r"\W+", "_", test)


def select_rows(ids):
    rows = read_table()
    return [row for row in rows if row["id"] in ids] if ids else rows


def plan(rows):
    """Row ids and clean tests to run, longest first, and the tests that need a clean run."""
    waived = read_waivers()
    proved = proved_rows()
    tests = sorted({row["test"] for row in rows if row["id"] not in waived | proved})

    # Runs start longest first, so that a long row never starts last and
    # holds up the end. A row is expected to take the seconds recorded for
    # it in the README, and a clean run as long as its longest row. Runs
    # with no record start first, since they may be the longest.
    recorded = read_seconds()
    unknown = float("inf")
    jobs = [(recorded.get(row["id"], unknown), "row", row["id"]) for row in rows]
    for test in tests:
        times = [recorded.get(row["id"], unknown) for row in rows if row["test"] == test]
        jobs.append((max(times), "clean", test))
    jobs.sort(key=lambda job: -job[0])
    return jobs, tests


def write_outcome(path, outcome, detail, seconds):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(json.dumps({"outcome": outcome, "detail": detail, "seconds": round(seconds)}) + "\n")


def read_outcome(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return {"outcome": "no outcome", "detail": f"{path.name} missing or unreadable", "seconds": 0}


def command_targets(args):
    """Make targets of every run, longest first, one a line."""
    out = pathlib.Path(args.build)
    jobs, _ = plan(select_rows(args.ids))
    for _, kind, item in jobs:
        if kind == "row":
            print(out / item / "outcome.json")
        else:
            print(out / "baseline" / clean_key(item) / "outcome.json")
    return 0


def command_row(args):
    rows = [row for row in read_table() if row["id"] == args.id]
    if not rows:
        print(f"mutants: no row {args.id}")
        return 1
    row = rows[0]
    out = (ROOT / args.build).resolve()
    outcome, detail, seconds = timed(run_row, row, out, args.timeout, row["id"] in read_waivers())
    write_outcome(out / row["id"] / "outcome.json", outcome, detail, seconds)
    print(f"mutant {row['id']}: {outcome} ({seconds:.0f} s) {row['test']} {detail}".rstrip())
    return 0


def command_clean(args):
    tests = {clean_key(row["test"]): row["test"] for row in read_table()}
    if args.key not in tests:
        print(f"mutants: no test for {args.key}")
        return 1
    test = tests[args.key]
    out = (ROOT / args.build).resolve()
    build = out / "baseline" / args.key
    outcome, detail, seconds = timed(run_test, test, build, ROOT / "rtl", args.timeout)
    write_outcome(build / "outcome.json", outcome, detail, seconds)
    verdict = "passes" if outcome == "survived" else f"fails, {outcome}: {detail}"
    print(f"clean {test}: {verdict} ({seconds:.0f} s)")
    return 0


def command_summary(args):
    rows = select_rows(args.ids)
    if not rows:
        print("mutants: no rows to run")
        return 1
    out = (ROOT / args.build).resolve()
    waived = read_waivers()
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    proved = proved_rows()
    if waived & proved:
        print(f"mutants: rows {', '.join(sorted(waived & proved, key=int))} are both waived and proved")
        return 1
    _, tests = plan(rows)

    # A mutant counts only when the clean run of its test passed, because a
    # test that fails on the clean RTL can kill nothing.
    baseline = {}
    for test in tests:
        clean = read_outcome(out / "baseline" / clean_key(test) / "outcome.json")
        baseline[test] = clean["outcome"] == "survived"
        verdict = "passes" if baseline[test] else f"fails, {clean['outcome']}: {clean['detail']}"
        print(f"clean {test}: {verdict} ({clean['seconds']} s)")

    results = []
    for row in rows:
        result = read_outcome(out / row["id"] / "outcome.json")
        outcome, detail = result["outcome"], result["detail"]
        if row["id"] not in waived | proved and not baseline.get(row["test"], True):
            outcome, detail = "clean fails", f"{row['test']} fails on the clean RTL"
        results.append((row, outcome, detail, result["seconds"]))

    for row, outcome, detail, seconds in results:
        place = f"{row['file']}:{row['line']}"
        print(f"{row['id']:>4} {row['kind']:<7} {outcome:<12} {seconds:5d} s  {place}  {row['test']}  {detail}".rstrip())

    summary = out / "summary.csv"
    with summary.open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "kind", "test", "outcome", "seconds", "detail"])
        for row, outcome, detail, seconds in results:
            writer.writerow([row["id"], row["kind"], row["test"], outcome, seconds, detail])

    counts = dict.fromkeys(OUTCOMES, 0)
    for _, outcome, _, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    passed = counts["killed"] + counts["waived"] + counts["proved"]
    listing = ", ".join(f"{count} {outcome}" for outcome, count in counts.items())
    verdict = "PASS" if passed == len(results) else "FAIL"
    total = sum(seconds for _, _, _, seconds in results)
    print(f"mutants: {verdict}, {len(results)} rows: {listing} ({total} s of runs)")
    left = len(read_table()) - len(results)
    if left:
        print(f"mutants: {left} rows of the table were not selected, so this is no result for the table")
    return 0 if passed == len(results) else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    targets = commands.add_parser("targets")
    targets.add_argument("ids", nargs="*")
    targets.add_argument("--build", default="build/mutants")
    targets.set_defaults(handler=command_targets)

    row = commands.add_parser("row")
    row.add_argument("id")
    row.add_argument("--build", default="build/mutants")
    row.add_argument("--timeout", type=int, default=1800)
    row.set_defaults(handler=command_row)

    clean = commands.add_parser("clean")
    clean.add_argument("key")
    clean.add_argument("--build", default="build/mutants")
    clean.add_argument("--timeout", type=int, default=1800)
    clean.set_defaults(handler=command_clean)

    summary = commands.add_parser("summary")
    summary.add_argument("ids", nargs="*")
    summary.add_argument("--build", default="build/mutants")
    summary.set_defaults(handler=command_summary)

    candidates = commands.add_parser("candidates")
    candidates.add_argument("files", nargs="+")
    candidates.set_defaults(handler=command_candidates)

    listing = commands.add_parser("faults")
    listing.add_argument("file")
    listing.add_argument("line", type=int)
    listing.set_defaults(handler=command_faults)

    add = commands.add_parser("add")
    add.add_argument("unit")
    add.add_argument("file")
    add.add_argument("line", type=int)
    add.add_argument("kind", choices=["control", "data"])
    add.add_argument("new_text")
    add.add_argument("test")
    add.set_defaults(handler=command_add)

    args = parser.parse_args()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
