#!/usr/bin/env python3
"""Run a command and keep its wall and CPU seconds, or gather such records into tables."""
import argparse
import os
import subprocess
import sys
import time


def run(record, append, command):
    start = time.time()
    process = subprocess.Popen(command)
    _, status, usage = os.wait4(process.pid, 0)
    wall = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    os.makedirs(os.path.dirname(os.path.abspath(record)), exist_ok=True)
    with open(record, "a" if append else "w") as handle:
        handle.write(f"{wall:.1f} {cpu:.1f}\n")
    return os.waitstatus_to_exitcode(status)


# wall and CPU seconds summed over the lines of a record
def read_record(path):
    wall = cpu = 0.0
    lines = open(path).read().splitlines()
    if not lines:
        raise ValueError("empty record")
    for line in lines:
        fields = line.split()
        if len(fields) != 2:
            raise ValueError(f"record line not understood: {line}")
        wall += float(fields[0])
        cpu += float(fields[1])
    return wall, cpu


def write_rows(handle, rows):
    handle.write(f"{'job':<40} {'wall s':>8} {'cpu s':>8}\n")
    for name, wall, cpu in rows:
        handle.write(f"{name:<40} {wall:8.0f} {cpu:8.0f}\n")


# one row a record, named by its folder below the base; builds are the
# folders at the base, runs those below run/
def table(output, base, records):
    rows = []
    for path in records:
        try:
            wall, cpu = read_record(path)
        except ValueError as error:
            print(f"timed: {path}: {error}")
            return 1
        name = os.path.relpath(os.path.dirname(os.path.abspath(path)), base)
        rows.append((name, wall, cpu))
    rows.sort(key=lambda row: -row[2])
    runs = [row for row in rows if row[0].startswith("run" + os.sep)]
    builds = [row for row in rows if row not in runs]
    with open(output, "w") as handle:
        write_rows(handle, rows)
        for name, part in (("sum of builds", builds), ("sum of runs", runs), ("sum", rows)):
            handle.write(f"{name:<40} {sum(row[1] for row in part):8.0f} {sum(row[2] for row in part):8.0f}\n")
    return 0


# The sum row of a table, or the sum of a record's lines
def group_times(path):
    lines = open(path).read().splitlines()
    if lines and lines[0].split()[:1] in (["job"], ["target"]):
        # the total row alone, not partial sums such as "sum of builds"
        for line in lines:
            fields = line.split()
            if len(fields) == 3 and fields[0] == "sum":
                return float(fields[1]), float(fields[2])
        raise ValueError("table without a sum row")
    return read_record(path)


# name=file pairs, one row each, then their sum
def groups(output, pairs):
    rows = []
    failed = False
    for pair in pairs:
        name, _, path = pair.partition("=")
        if not os.path.exists(path):
            print(f"timed: {name}: {path} is missing")
            failed = True
            continue
        try:
            wall, cpu = group_times(path)
        except ValueError as error:
            print(f"timed: {path}: {error}")
            failed = True
            continue
        rows.append((name, wall, cpu))
    with open(output, "w") as handle:
        write_rows(handle, rows)
        handle.write(f"{'sum':<40} {sum(row[1] for row in rows):8.0f} {sum(row[2] for row in rows):8.0f}\n")
    print(open(output).read(), end="")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", help="write a table of the records given")
    parser.add_argument("--groups", help="write a table of the name=file pairs given")
    parser.add_argument("--base", default=".", help="folder that the table names records from")
    parser.add_argument("--record", help="file for the times of the command")
    parser.add_argument("--append", action="store_true", help="add a line to the record")
    parser.add_argument("rest", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    rest = args.rest[1:] if args.rest[:1] == ["--"] else args.rest
    if args.table:
        return table(args.table, args.base, rest)
    if args.groups:
        return groups(args.groups, rest)
    if not args.record or not rest:
        parser.error("give --record FILE -- COMMAND, --table FILE RECORDS or --groups FILE NAME=FILE...")
    return run(args.record, args.append, rest)


if __name__ == "__main__":
    sys.exit(main())
