#!/usr/bin/env python3
"""Summary of the stitched whole-block timing and of the unit runs in it.

Reads OpenSTA's path report of the stitched netlist (sta_paths.rpt) and the
summary of each unit run and of the top's own run, and prints the lines of
the whole block's summary: the slack under an ideal clock (the lower of the
stitched netlist and the unit runs), the slack by the layout estimate (the
lowest of the runs), the worst path between units, and the three tightest
paths of the stitched netlist, one for each pair of start and end bus.
"""

import argparse
import re
import sys


def bus(pin):
    pin = re.sub(r"/[A-Za-z0-9_]+$", "", pin) if "/" in pin else pin
    pin = re.sub(r"\$_[A-Z0-9_]+_$", "", pin)
    return re.sub(r"\[[0-9]+\]", "", pin)


def unit_of(name):
    return name.split("/")[0] if "/" in name else "top"


def read_paths(path):
    paths = []
    start = end = None
    depth = 0
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^Startpoint: (\S+)", line)
            if match:
                start, depth = match.group(1), 0
                continue
            match = re.match(r"^Endpoint: (\S+)", line)
            if match:
                end = match.group(1)
                continue
            if re.match(r"^\s+\d+\s", line):
                depth += 1
                continue
            match = re.match(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line)
            if match and start is not None:
                paths.append((float(match.group(1)), start, end, depth))
                start = end = None
    return paths


def read_summary(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2 and words[0] != "path":
                values[words[0]] = words[1]
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("sta_dir", help="folder of the stitched timing")
    parser.add_argument("runs", nargs="+", help="summary.txt of the top run and of each unit run")
    args = parser.parse_args()

    sta = read_summary(f"{args.sta_dir}/sta_summary.txt")
    paths = read_paths(f"{args.sta_dir}/sta_paths.rpt")
    if not paths:
        sys.exit("olt_timing: no timed path in the stitched path report")

    ideal = [(float(sta["slack_ideal"]), "stitched")]
    estimate = []
    ram = []
    cells = registers = 0
    for path in args.runs:
        values = read_summary(path)
        name = path.split("/")[-2]
        ideal.append((float(values["slack_ideal"]), name))
        estimate.append((float(values["slack_estimate"]), name))
        if "ram_slack" in values:
            ram.append(float(values["ram_slack"]))
        cells += int(values["cells"])
        registers += int(values["registers"])
    print(f"cells {cells}")
    print(f"registers {registers}")
    print(f"slack_estimate {min(estimate)[0]:.0f}")
    print(f"slack_estimate_run {min(estimate)[1]}")
    print(f"slack_ideal {min(ideal)[0]:.0f}")
    print(f"slack_ideal_run {min(ideal)[1]}")
    print(f"slack_stitched {float(sta['slack_ideal']):.0f}")
    if ram:
        print(f"ram_slack {min(ram):.0f}")
    crossing = [p for p in paths if unit_of(p[1]) != unit_of(p[2])]
    if crossing:
        slack, start, end, depth = min(crossing)
        print(f"crossing {slack:.0f} {bus(start)} {bus(end)} {depth}")
    seen = set()
    for slack, start, end, depth in sorted(paths):
        key = (bus(start), bus(end))
        if key in seen:
            continue
        seen.add(key)
        print(f"path {slack:.0f} {key[0]} {key[1]} {depth}")
        if len(seen) == 3:
            break


if __name__ == "__main__":
    main()
