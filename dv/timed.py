#!/usr/bin/env python3
"""Run a command and keep its wall and CPU seconds, or gather such records into a table."""
import argparse
import os
import subprocess
import sys
import time


def run(record, command):
    start = time.time()
    process = subprocess.Popen(command)
    _, status, usage = os.wait4(process.pid, 0)
    wall = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    with open(record, "w") as handle:
        handle.write(f"{wall:.1f} {cpu:.1f}\n")
    return os.waitstatus_to_exitcode(status)


# one row a record, named by its folder below the base
def table(output, base, records):
    rows = []
    for path in records:
        fields = open(path).read().split()
        if len(fields) != 2:
            print(f"timed: {path}: record not understood")
            return 1
        name = os.path.relpath(os.path.dirname(os.path.abspath(path)), base)
        rows.append((name, float(fields[0]), float(fields[1])))
    rows.sort(key=lambda row: -row[2])
    with open(output, "w") as handle:
        handle.write(f"{'job':<40} {'wall s':>8} {'cpu s':>8}\n")
        for name, wall, cpu in rows:
            handle.write(f"{name:<40} {wall:8.0f} {cpu:8.0f}\n")
        handle.write(f"{'sum':<40} {sum(row[1] for row in rows):8.0f} {sum(row[2] for row in rows):8.0f}\n")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", help="write a table of the records given")
    parser.add_argument("--base", default=".", help="folder that the table names records from")
    parser.add_argument("--record", help="file for the times of the command")
    parser.add_argument("rest", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    rest = args.rest[1:] if args.rest[:1] == ["--"] else args.rest
    if args.table:
        return table(args.table, args.base, rest)
    if not args.record or not rest:
        parser.error("give --record FILE -- COMMAND, or --table FILE RECORDS")
    return run(args.record, rest)


if __name__ == "__main__":
    sys.exit(main())
