#!/usr/bin/env python3
import argparse
import pathlib
import sys
import xml.etree.ElementTree as ElementTree

DEFAULT_KNOWN = pathlib.Path(__file__).resolve().parent.parent / "known_failures.txt"


def read_known(path):
    known = {}
    if path is None or not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.replace("\t", " ").partition(" ")
        if "::" not in name or not reason.strip():
            raise ValueError(f"{path}:{number}: expected 'suite::test  reason'")
        known[name] = reason.strip()
    return known


def first_line(text):
    for line in (text or "").splitlines():
        if line.strip():
            return line.strip()
    return ""


def read_suite(path):
    # The suite is named after the folder that holds results.xml.
    suite = path.parent.name
    root = ElementTree.parse(path).getroot()
    cases = []
    for case in root.iter("testcase"):
        name = case.get("name")
        module = case.get("classname", "")
        outcome, message = "passed", ""
        for child in case:
            if child.tag in ("failure", "error"):
                outcome = "failed"
                kind = child.get("type", child.tag)
                message = first_line(child.get("message")) or first_line(child.text)
                if kind == "SimFailure":
                    message = f"the simulation ended early, see {path.parent / 'sim.log'}"
                message = f"{kind}: {message}"
                break
            if child.tag == "skipped":
                outcome = "skipped"
        cases.append((name, module, outcome, message))
    return suite, cases


def simulator_status(path):
    status_file = path.parent / "sim.rc"
    if not status_file.exists():
        return 0
    text = status_file.read_text().strip()
    return int(text) if text.lstrip("-").isdigit() else -1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", nargs="*", type=pathlib.Path)
    parser.add_argument("--known", type=pathlib.Path, default=DEFAULT_KNOWN)
    args = parser.parse_args()

    try:
        known = read_known(args.known)
    except ValueError as error:
        print(f"error: {error}")
        return 1

    passed = failed = skipped = expected = 0

    for path in args.results:
        if not path.exists():
            print(f"{path.parent.name}: FAIL, results file missing ({path})")
            failed += 1
            continue
        try:
            suite, cases = read_suite(path)
        except (ElementTree.ParseError, OSError) as error:
            print(f"{path.parent.name}: FAIL, results file unreadable ({path}: {error})")
            failed += 1
            continue

        counts = {"passed": 0, "failed": 0, "skipped": 0, "known": 0}
        lines = []
        for name, module, outcome, message in cases:
            keys = (f"{suite}::{name}", f"{suite}::{module}.{name}")
            reason = next((known[key] for key in keys if key in known), None)
            if outcome == "failed" and reason is not None:
                counts["known"] += 1
                lines.append(f"  known failure {suite}::{name} ({reason})")
            elif outcome == "failed":
                counts["failed"] += 1
                lines.append(f"  FAILED {suite}::{name}: {message}")
            else:
                counts[outcome] += 1
                if outcome == "passed" and reason is not None:
                    lines.append(f"  {suite}::{name} passes but is listed as a known failure")

        # An HDL error after the last test leaves every test passed but a
        # nonzero simulator status, so count it against the suite. A known
        # failure that ended the simulation accounts for the status.
        status = simulator_status(path)
        if status != 0 and counts["failed"] == 0 and counts["known"] == 0:
            counts["failed"] += 1
            lines.append(f"  FAILED {suite}: simulator exited with status {status}")

        if not cases:
            counts["failed"] += 1
            lines.append(f"  FAILED {suite}: no tests ran")

        verdict = "FAIL" if counts["failed"] else "ok"
        summary = f"{suite}: {verdict}, {counts['passed']} passed, {counts['failed']} failed"
        if counts["known"]:
            summary += f", {counts['known']} known"
        if counts["skipped"]:
            summary += f", {counts['skipped']} skipped"
        print(summary)
        for line in lines:
            print(line)

        passed += counts["passed"]
        failed += counts["failed"]
        skipped += counts["skipped"]
        expected += counts["known"]

    if expected:
        print(f"{expected} known failure" + ("s" if expected != 1 else ""))
    total = f"{passed} passed, {failed} failed"
    if skipped:
        total += f", {skipped} skipped"
    print(total)

    if passed + failed + expected == 0:
        print("error: no tests ran")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
