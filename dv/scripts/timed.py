#!/usr/bin/env python3
import os
import resource
import subprocess
import sys
import time


def main():
    if len(sys.argv) < 3:
        print("usage: timed.py RECORD COMMAND [ARGUMENT...]", file=sys.stderr)
        return 2
    record, command = sys.argv[1], sys.argv[2:]

    start = time.monotonic()
    try:
        status = subprocess.call(command)
    except OSError as error:
        print(f"{command[0]}: {error}", file=sys.stderr)
        status = 127
    wall = time.monotonic() - start

    # A command ended by a signal exits as the shell reports it.
    if status < 0:
        status = 128 - status

    # The children's usage covers every process that the command waited for,
    # simulators and compilers below make included.
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    os.makedirs(os.path.dirname(os.path.abspath(record)), exist_ok=True)
    with open(record, "w") as handle:
        handle.write(f"user {usage.ru_utime:.1f}\nsystem {usage.ru_stime:.1f}\nwall {wall:.1f}\nstatus {status}\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
