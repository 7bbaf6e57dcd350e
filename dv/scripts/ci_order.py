#!/usr/bin/env python3
import argparse
import math
import pathlib
import sys


def read_seconds(path):
    seconds = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.split("#")[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 2:
            raise ValueError(f"{path}:{number}: expected 'job seconds'")
        seconds[fields[0]] = float(fields[1])
    return seconds


def job_names(target, build, mutants):
    path = pathlib.PurePosixPath(target)
    if target.startswith("formal-"):
        name = target[len("formal-"):]
        return [f"formal/{name}", f"formal/{name}_lint_verilator", f"formal/{name}_lint_slang",
                f"formal/{name}_lint_progress_verilator", f"formal/{name}_lint_progress_slang"]
    if target.startswith("lint-"):
        tool, _, build_name = target[len("lint-"):].partition("-")
        return [f"lint/{tool}_{build_name}"]
    if target == "elab":
        return ["elab/elab"]
    if path.name == "outcome.json" and path.is_relative_to(mutants):
        return ["mutants/" + path.parent.relative_to(mutants).as_posix()]
    if path.name == "results.xml" and path.parent.parent == build:
        return ["suite/" + path.parent.name]
    return []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seconds", type=pathlib.Path, required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--mutants", default="build/mutants")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    try:
        seconds = read_seconds(args.seconds)
    except (OSError, ValueError) as error:
        print(f"ci-order: {error}", file=sys.stderr)
        return 1
    build = pathlib.PurePosixPath(args.build)
    mutants = pathlib.PurePosixPath(args.mutants)

    # A job with no record starts first, since it may be the longest. A
    # target named twice starts once.
    expected = {}
    for target in args.targets:
        if target in expected:
            continue
        names = [name for name in job_names(target, build, mutants) if name in seconds]
        expected[target] = sum(seconds[name] for name in names) if names else math.inf
    for target in sorted(expected, key=lambda target: -expected[target]):
        print(target)
    return 0


if __name__ == "__main__":
    sys.exit(main())
