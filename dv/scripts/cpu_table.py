#!/usr/bin/env python3
import argparse
import pathlib
import sys


def read_record(path):
    values = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        values[key] = float(value)
    return values


def job_name(build, path):
    relative = path.relative_to(build)
    parts = relative.parts
    if parts[0] == "mutants":
        return "mutants/" + "/".join(parts[1:-1])
    if parts[0] == "verilator":
        return "verilator/" + parts[1]
    if len(parts) == 2 and path.name == "sim.time":
        return "suite/" + parts[0]
    return relative.with_suffix("").as_posix()


def group_name(name):
    if name.startswith("mutants/baseline/"):
        return "mutants, clean runs"
    if name.startswith("mutants/"):
        return "mutants, rows"
    if name.startswith("suite/"):
        return "suites"
    return name.split("/")[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", nargs="?", default="build")
    parser.add_argument("--seconds", action="store_true", help="print 'job seconds' lines for dv/ci_seconds.txt")
    args = parser.parse_args()
    build = pathlib.Path(args.build)

    # A mutant's own simulation is counted in its row, so only the run
    # record of each row and clean run is read under mutants/.
    jobs = []
    for path in sorted(build.rglob("*.time")):
        relative = path.relative_to(build).parts
        if relative[0] == "mutants" and path.name != "run.time":
            continue
        try:
            record = read_record(path)
        except (OSError, ValueError) as error:
            print(f"cpu-table: {path} unreadable ({error})")
            return 1
        name = job_name(build, path)
        cpu = record.get("user", 0.0) + record.get("system", 0.0)
        jobs.append((cpu, record.get("wall", 0.0), int(record.get("status", -1)), name))
    if not jobs:
        print(f"cpu-table: no .time records under {build}")
        return 1

    if args.seconds:
        for cpu, _, _, name in sorted(jobs, reverse=True):
            print(f"{name} {cpu:.0f}")
        return 0

    print(f"{'CPU s':>8} {'wall s':>8} {'status':>6}  job")
    for cpu, wall, status, name in sorted(jobs, reverse=True):
        print(f"{cpu:8.0f} {wall:8.0f} {status:6d}  {name}")

    groups = {}
    for cpu, wall, _, name in jobs:
        total = groups.setdefault(group_name(name), [0.0, 0.0, 0])
        total[0] += cpu
        total[1] += wall
        total[2] += 1
    print()
    print(f"{'CPU s':>8} {'wall s':>8} {'jobs':>6}  group")
    for name, (cpu, wall, count) in sorted(groups.items(), key=lambda item: -item[1][0]):
        print(f"{cpu:8.0f} {wall:8.0f} {count:6d}  {name}")
    cpu = sum(job[0] for job in jobs)
    print(f"{cpu:8.0f} {'':8} {len(jobs):6d}  all, {cpu / 60:.1f} CPU minutes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
