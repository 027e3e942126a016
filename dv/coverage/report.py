#!/usr/bin/env python3
"""Sum line and branch coverage of the RTL per unit and hold it to the thresholds."""
import argparse
import os
import re
import sys

METRICS = ("lines", "branches")


class Figure:
    def __init__(self):
        self.covered = 0
        self.excluded = 0
        self.total = 0

    def add(self, other):
        self.covered += other.covered
        self.excluded += other.excluded
        self.total += other.total

    def percent(self):
        counted = self.total - self.excluded
        return 100.0 * self.covered / counted if counted else 100.0


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def rtl_path(path, root):
    path = os.path.normpath(os.path.join(root, path) if not os.path.isabs(path) else path)
    relative = os.path.relpath(path, root)
    return relative if relative.startswith("rtl" + os.sep) else None


# lcov records written by verilator_coverage --write-info
def read_info(path, root):
    lines = {}
    branches = {}
    seen = {}
    current = None
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if text.startswith("SF:"):
            seen = {}
            current = rtl_path(text[3:], root)
        elif text == "end_of_record":
            current = None
        elif current is None:
            continue
        elif text.startswith("DA:"):
            fields = text[3:].split(",")
            line, count = int(fields[0]), int(fields[1])
            key = (current, line)
            lines[key] = max(lines.get(key, 0), count)
        elif text.startswith("BRDA:"):
            line, block, branch, taken = text[5:].split(",")
            # several conditions on one line share a block number, so the
            # order inside the record tells them apart
            place = (current, int(line), block, branch)
            seen[place] = seen.get(place, 0) + 1
            key = place + (seen[place],)
            count = 0 if taken == "-" else int(taken)
            branches[key] = max(branches.get(key, 0), count)
        elif text.startswith(("FN", "LF", "LH", "BRF", "BRH", "TN:")):
            continue
        else:
            fail(f"{path}:{number}: line not understood: {text}")
    return lines, branches


# file, lines (all, functions, N or N-M), reason
def read_exclusions(path, root):
    entries = []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split(",", 2)]
        if len(fields) != 3 or not fields[2]:
            fail(f"{path}:{number}: an exclusion needs a file, lines and a reason")
        name, span, reason = fields
        if span == "all":
            ranges = [(1, 1 << 30)]
        elif span == "functions":
            ranges = function_lines(os.path.join(root, name))
            if not ranges:
                fail(f"{path}:{number}: {name} has no function")
        else:
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                fail(f"{path}:{number}: lines must be all, functions, N or N-M: {span}")
            ranges = [(int(match.group(1)), int(match.group(2) or match.group(1)))]
        entries.append({"file": os.path.normpath(name), "ranges": ranges,
                        "whole": span == "all", "where": f"{path}:{number}", "used": 0})
    return entries


# first and last line of each function of a Verilog file
def function_lines(path):
    if not os.path.exists(path):
        return []
    ranges = []
    first = None
    for number, text in enumerate(open(path), 1):
        code = text.split("//")[0]
        if first is None and re.search(r"\bfunction\b", code):
            first = number
        elif first is not None and re.search(r"\bendfunction\b", code):
            ranges.append((first, number))
            first = None
    return ranges


# unit, metric, recorded percent, reason
def read_known(path):
    known = {}
    if not path or not os.path.exists(path):
        return known
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split(",", 3)]
        if len(fields) != 4 or fields[1] not in METRICS or not fields[3]:
            fail(f"{path}:{number}: a known miss needs a unit, lines or branches, a figure and a reason")
        known[(fields[0], fields[1])] = float(fields[2])
    return known


def excluded_by(entries, name, line):
    for entry in entries:
        if entry["file"] == name and any(first <= line <= last for first, last in entry["ranges"]):
            entry["used"] += 1
            return True
    return False


# A file left out of the builds has no points; its statements count as excluded lines.
def statement_lines(root, name):
    with open(os.path.join(root, name)) as handle:
        return sum(1 for text in handle if ";" in text.split("//")[0])


def unit_of(name):
    return name.split(os.sep)[1]


def rst_cell(item):
    counted = item.total - item.excluded
    text = f"{item.percent():.1f}% ({item.covered:,} of {counted:,}"
    return text + (f"; {item.excluded:,} excluded)" if item.excluded else ")")


# the unit table of the README, to paste
def write_rst(path, figures, whole):
    rows = [(f"``{unit}``", figures[unit]) for unit in sorted(figures)] + [("All RTL", whole)]
    cells = [(name, rst_cell(item["lines"]), rst_cell(item["branches"])) for name, item in rows]
    widths = [max(len(row[column]) for row in cells + [("Unit", "Lines", "Branches")]) for column in range(3)]
    rule = " ".join("=" * width for width in widths)

    def line(row):
        return " ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()

    with open(path, "w") as handle:
        handle.write("\n".join([rule, line(("Unit", "Lines", "Branches")), rule] +
                               [line(row) for row in cells] + [rule]) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info", nargs="?")
    parser.add_argument("--write-vlt", help="write the builds' coverage_off lines for whole files and stop")
    parser.add_argument("--root", default=".")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--summary")
    parser.add_argument("--rst", help="also write the figures as a reStructuredText table")
    args = parser.parse_args()
    root = os.path.abspath(args.root)

    if args.write_vlt:
        # Testbench code keeps its cover points but counts no lines. Unit
        # file lists reach the RTL through dv/, so only testbench suffixes
        # are matched.
        text = (f'`verilator_config\ncoverage_off -file "{root}/dv/*.sv"\n'
                f'coverage_off -file "{root}/dv/*.svh"\n')
        for entry in read_exclusions(args.exclusions, root):
            if entry["whole"]:
                # file lists reach a file by several relative paths, so the
                # name alone is matched (module files have unique names)
                text += f'coverage_off -file "*/{os.path.basename(entry["file"])}"\n'
        if not os.path.exists(args.write_vlt) or open(args.write_vlt).read() != text:
            with open(args.write_vlt, "w") as handle:
                handle.write(text)
        return 0
    if not args.info:
        fail("no coverage file given")

    if not os.path.exists(args.info):
        fail(f"{args.info} is missing")
    lines, branches = read_info(args.info, root)
    if not lines:
        fail(f"{args.info} holds no RTL line")
    entries = read_exclusions(args.exclusions, root)
    known = read_known(args.known)

    figures = {}

    def figure(unit, metric):
        return figures.setdefault(unit, {m: Figure() for m in METRICS})[metric]

    for (name, line), count in lines.items():
        item = figure(unit_of(name), "lines")
        item.total += 1
        if excluded_by(entries, name, line):
            item.excluded += 1
        elif count > 0:
            item.covered += 1
    for (name, line, _, _, _), count in branches.items():
        item = figure(unit_of(name), "branches")
        item.total += 1
        if excluded_by(entries, name, line):
            item.excluded += 1
        elif count > 0:
            item.covered += 1

    for entry in entries:
        if entry["whole"] and entry["used"] == 0:
            if not os.path.exists(os.path.join(root, entry["file"])):
                fail(f"{entry['where']}: {entry['file']} does not exist")
            count = statement_lines(root, entry["file"])
            item = figure(unit_of(entry["file"]), "lines")
            item.total += count
            item.excluded += count
            entry["used"] = count
    stale = [entry["where"] for entry in entries if entry["used"] == 0]

    # Every unit with procedural code must have been measured. A unit of
    # continuous assignments and instances alone has no points.
    missing = []
    pointless = []
    for unit in sorted(os.listdir(os.path.join(root, "rtl"))):
        folder = os.path.join(root, "rtl", unit)
        sources = [os.path.join(folder, f) for f in os.listdir(folder) if f.endswith(".v")]
        if not sources or unit in figures:
            continue
        if any(re.search(r"\balways\b", open(path).read()) for path in sources):
            missing.append(unit)
        else:
            pointless.append(unit)

    whole = {m: Figure() for m in METRICS}
    for unit in figures:
        for metric in METRICS:
            whole[metric].add(figures[unit][metric])

    rows = []
    failures = []
    header = (f"{'unit':8} {'lines':>8} {'covered':>8} {'excluded':>8} {'total':>7}   "
              f"{'branches':>8} {'covered':>8} {'excluded':>8} {'total':>7}   result")
    rows.append(header)
    for unit in sorted(figures) + ["all"]:
        unit_figures = whole if unit == "all" else figures[unit]
        verdicts = []
        for metric in METRICS:
            item = unit_figures[metric]
            value = item.percent()
            if value + 1e-9 >= args.threshold:
                continue
            recorded = known.get((unit, metric))
            if recorded is None:
                verdicts.append(f"{metric} below {args.threshold:g}%")
                failures.append(f"{unit} {metric} {value:.1f}%")
            elif value + 0.05 < recorded:
                verdicts.append(f"{metric} below its recorded {recorded:.1f}%")
                failures.append(f"{unit} {metric} {value:.1f}% (recorded {recorded:.1f}%)")
            else:
                verdicts.append(f"known miss in {metric} (recorded {recorded:.1f}%)")
        line_figure = unit_figures["lines"]
        branch_figure = unit_figures["branches"]
        rows.append(
            f"{unit:8} {line_figure.percent():7.1f}% {line_figure.covered:8} {line_figure.excluded:8} "
            f"{line_figure.total:7}   {branch_figure.percent():7.1f}% {branch_figure.covered:8} "
            f"{branch_figure.excluded:8} {branch_figure.total:7}   {'; '.join(verdicts) or 'ok'}")

    for unit in pointless:
        rows.append(f"{unit:8} no line or branch points (continuous assignments and instances only)")
    if args.rst:
        write_rst(args.rst, figures, whole)
    report = "\n".join(rows)
    print(report)
    if args.summary:
        with open(args.summary, "w") as handle:
            handle.write(report + "\n")
    for where in stale:
        failures.append(f"exclusion at {where} matches no coverage point")
    for unit in missing:
        failures.append(f"unit {unit} has RTL but no coverage data")
    for unit, metric in known:
        if unit not in figures and unit != "all":
            failures.append(f"known miss for unit {unit}, which has no data")
    if failures:
        for text in failures:
            print(f"coverage: FAIL {text}")
        return 1
    print(f"coverage: every unit at or above {args.threshold:g}% of lines and branches, or at its recorded figure")
    return 0


if __name__ == "__main__":
    sys.exit(main())
