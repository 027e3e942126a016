#!/usr/bin/env python3
"""Check that the top-level file list names exactly the sources of the unit lists."""

import argparse
import os
import sys


def read_list(path, seen=None):
    """Source files and include folders of a file list, following -F."""
    seen = set() if seen is None else seen
    path = os.path.abspath(path)
    if path in seen:
        return [], []
    seen.add(path)
    base = os.path.dirname(path)
    sources, includes = [], []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-F ") or line.startswith("-f "):
                inner = os.path.join(base, line[3:].strip())
                more_sources, more_includes = read_list(inner, seen)
                sources += more_sources
                includes += more_includes
            elif line.startswith("+incdir+"):
                includes.append(os.path.normpath(os.path.join(base, line[len("+incdir+"):])))
            elif line.startswith(("-", "+")):
                sys.exit(f"{path}:{number}: option not understood: {line}")
            else:
                sources.append(os.path.normpath(os.path.join(base, line)))
    return sources, includes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("top", help="top-level file list")
    parser.add_argument("units", nargs="+", help="unit file lists")
    args = parser.parse_args()

    top_sources, top_includes = read_list(args.top)
    failures = []
    duplicates = sorted({s for s in top_sources if top_sources.count(s) > 1})
    for source in duplicates:
        failures.append(f"{source} is listed more than once in {args.top}")

    unit_sources, unit_includes = set(), set()
    for unit in args.units:
        sources, includes = read_list(unit)
        unit_sources.update(sources)
        unit_includes.update(includes)
    for source in sorted(unit_sources - set(top_sources)):
        failures.append(f"{source} is in a unit list but not in {args.top}")
    for include in sorted(unit_includes - set(top_includes)):
        failures.append(f"include folder {include} is in a unit list but not in {args.top}")
    top_own = {s for s in top_sources if os.path.dirname(s) == os.path.dirname(os.path.abspath(args.top))}
    for source in sorted(set(top_sources) - unit_sources - top_own):
        failures.append(f"{source} is in {args.top} but in no unit list")
    for source in sorted(set(top_sources) | unit_sources):
        if not os.path.isfile(source):
            failures.append(f"{source} does not exist")

    for failure in failures:
        print(failure)
    print(f"file lists: {len(set(top_sources))} sources in the top list, "
          f"{len(failures)} problems")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
