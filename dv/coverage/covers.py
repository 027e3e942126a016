#!/usr/bin/env python3
"""List the cover properties and covergroup bins of a merged coverage file and hold them to the plan."""
import argparse
import os
import re
import sys


def fail(message):
    print(f"covers: {message}")
    sys.exit(1)


# C '<key fields>' count, fields joined by \x01 and split from their value by \x02
def read_points(path, root, sources=None):
    points = {}
    for number, text in enumerate(open(path, encoding="utf-8", errors="replace"), 1):
        if not text.startswith("C '"):
            continue
        match = re.match(r"C '(.*)' (\d+)\s*$", text)
        if not match:
            fail(f"{path}:{number}: line not understood")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        kind = fields.get("t", "")
        if kind not in ("user", "covergroup"):
            continue
        source = os.path.relpath(os.path.normpath(os.path.join(root, fields.get("f", ""))), root)
        if not source.startswith("dv" + os.sep):
            continue
        if kind == "user":
            name = fields.get("o", "")
            # a cover in a generate loop is told apart by its loop index
            for index in re.findall(r"\[(\d+)\]", fields.get("h", "").rsplit(".", 1)[0]):
                name += f"[{index}]"
            # a module built with other parameters gets a suffix
            module = re.sub(r"__.*$", "", fields.get("page", "").split("/", 1)[-1])
        else:
            hierarchy = fields.get("h", "")
            module = fields.get("page", "").split("/", 1)[-1].replace("__vlAnonCG_", "")
            name = hierarchy.split(".", 1)[-1] if "." in hierarchy else hierarchy
        key = f"{module}.{name}"
        points[key] = points.get(key, 0) + int(match.group(2))
        if sources is not None:
            sources[key] = (os.path.basename(source), kind)
    return points


# name, reason: a point that no test of make test reaches
def read_waivers(path):
    waivers = {}
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = (part.strip() for part in text.partition(","))
        if not name or not reason:
            fail(f"{path}:{number}: a waiver needs a cover point and a reason")
        waivers[name] = reason
    return waivers


# Fill a cell's text into lines of a column
def wrap(text, width):
    lines = [""]
    for word in text.split():
        if lines[-1] and len(lines[-1]) + 1 + len(word) > width:
            lines.append("")
        lines[-1] += (" " if lines[-1] else "") + word
    return lines


# the cover point table of the test plan, to paste
def write_rst(path, points, sources, hit_by, waivers):
    rows = []
    for name in sorted(points, key=lambda key: (sources[key][0], key)):
        source, kind = sources[name]
        coded = f"``{source.rsplit('.', 1)[0]}`` (covergroup)" if kind == "covergroup" else f"``{source}``"
        runs = hit_by.get(name, [])
        if points[name]:
            state = " ".join(runs[:4]) + (f" and {len(runs) - 4} more" if len(runs) > 4 else "")
        else:
            state = "not hit: " + waivers.get(name, "no waiver")
        rows.append((f"``{name.split('.', 1)[1]}``", coded, state))
    widths = [max(len(row[0]) for row in rows), max(len(row[1]) for row in rows), 60]
    header = ("Cover point", "Coded in", "Hit by")
    rule = " ".join("=" * width for width in widths)
    lines = [rule, " ".join(cell.ljust(width) for cell, width in zip(header, widths)).rstrip(), rule]
    for point, coded, state in rows:
        for index, text in enumerate(wrap(state, widths[2])):
            first = (point, coded) if index == 0 else ("", "")
            lines.append(" ".join(cell.ljust(width) for cell, width in zip(first + (text,), widths)).rstrip())
    lines.append(rule)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--summary")
    parser.add_argument("--root", default=".")
    parser.add_argument("--runs", nargs="*", default=[], help="data files of single runs, to name the runs that hit each point")
    parser.add_argument("--rst", help="also write the points as a reStructuredText table")
    args = parser.parse_args()
    if not os.path.exists(args.data):
        fail(f"{args.data} is missing")
    root = os.path.abspath(args.root)
    sources = {}
    points = read_points(args.data, root, sources)
    if not points:
        fail(f"{args.data} holds no cover point of the testbench")
    waivers = read_waivers(args.waivers)
    hit_by = {}
    for path in sorted(args.runs):
        run = os.path.splitext(os.path.basename(path))[0]
        for name, count in read_points(path, root).items():
            if count:
                hit_by.setdefault(name, []).append(run)

    if args.rst:
        write_rst(args.rst, points, sources, hit_by, waivers)

    rows = []
    failures = []
    hit = 0
    for name in sorted(points):
        count = points[name]
        if count:
            hit += 1
            state = "hit"
            if name in waivers:
                state = "hit, waiver no longer needed"
        elif name in waivers:
            state = f"not hit: {waivers[name]}"
        else:
            state = "NOT HIT"
            failures.append(name)
        runs = hit_by.get(name, [])
        if runs:
            state += ": " + " ".join(runs[:4]) + (f" and {len(runs) - 4} more" if len(runs) > 4 else "")
        rows.append(f"{count:10} {name}  {state}")
    for name in sorted(set(waivers) - set(points)):
        failures.append(f"{name} (waived, but no such cover point)")
    rows.append(f"{hit} of {len(points)} cover points hit, {len(points) - hit} not hit")
    report = "\n".join(rows)
    print(report)
    if args.summary:
        with open(args.summary, "w") as handle:
            handle.write(report + "\n")
    if failures:
        for name in failures:
            print(f"covers: FAIL {name}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
