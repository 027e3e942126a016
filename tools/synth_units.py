#!/usr/bin/env python3
"""Cells, registers and RAM boxes per kept module, from the cell report of
one synthesis run."""

import argparse
import re
import sys

SECTION = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+[\d.]+\s+cells$")
CELL_TYPE = re.compile(r"^\s+(\d+)\s+[\d.]+\s+(\S+)$")
REGISTER = re.compile(r"^(DFF|DHL|DLL|SDF)")


def base_module(name):
    # kept modules are written as name__hash by parameters, and variants as name$n
    name = name.lstrip("\\")
    name = re.sub(r"\$\d+$", "", name)
    return re.sub(r"__[0-9a-f]+$", "", name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cells", help="cell report, by module")
    parser.add_argument("top", help="top module")
    parser.add_argument("kept", nargs="+", help="modules kept apart")
    args = parser.parse_args()

    kept = set(args.kept)
    units = {}
    section = None
    with open(args.cells) as handle:
        for line in handle:
            match = SECTION.match(line)
            if match:
                section = None if match.group(1) == "design hierarchy" else base_module(match.group(1))
                continue
            if section is None:
                continue
            entry = units.setdefault(section, {"cells": 0, "registers": 0, "boxes": 0})
            match = CELLS.match(line)
            if match:
                entry["cells"] += int(match.group(1))
                continue
            match = CELL_TYPE.match(line)
            if not match:
                continue
            count, cell = int(match.group(1)), match.group(2)
            if base_module(cell) in kept:
                # an instance of a kept module counts in its own section
                entry["cells"] -= count
            elif cell.startswith("cw_ram_"):
                entry["boxes"] += count
            elif REGISTER.match(cell):
                entry["registers"] += count

    missing = [name for name in [args.top] + args.kept if name not in units]
    if missing:
        sys.exit(f"synth_units: no section for {' '.join(missing)} in {args.cells}")
    for name in [args.top] + sorted(kept):
        entry = units[name]
        print(f"unit {name} {entry['cells']} {entry['registers']} {entry['boxes']}")


if __name__ == "__main__":
    main()
