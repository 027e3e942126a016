#!/usr/bin/env python3
"""Draw mutant lines for one unit and append their rows to the mutant table.

Lines are drawn with shuf from the unit's RTL, half from control lines and
half from datapath lines, and each line's fault is the first operator of the
fixed list below that applies to it. Existing rows are never rewritten.
"""
import argparse
import csv
import os
import re
import subprocess
import sys

TABLE = os.path.join(os.path.dirname(__file__), "mutants.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fixed operator list, tried in order on the right-hand side or condition
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("+ 1'b1", "- 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|req|ack|last|first|busy|full|empty|done|"
    r"enable|_en\b|stall|pop|push|grant|sel|phase|if \(")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|localparam|parameter|input|output|wire|reg|"
                  r"integer|module|endmodule|function|endfunction|genvar|assert|"
                  r"\.|\)|end|begin|case|default)")


def candidate(text):
    """Return (old, new) for the first operator that applies, or None."""
    if SKIP.match(text) or "rst_n" in text:
        return None
    stripped = text.lstrip()
    if stripped.startswith(("if (", "end else if (")):
        start = 0
    elif "<=" in text:
        start = text.index("<=") + 2
    elif stripped.startswith("assign") and "=" in text:
        start = text.index("=") + 1
    else:
        return None
    code = text.split("//")[0]
    for old, new in OPERATORS:
        position = code.find(old, start)
        while position >= 0 and old == "!" and code[position:position + 2] == "!=":
            position = code.find(old, position + 2)
        if position >= 0:
            mutated = text[:position] + new + text[position + len(old):]
            if mutated != text:
                return text, mutated
    return None


def lines_of(unit_dir):
    found = []
    for name in sorted(os.listdir(unit_dir)):
        if not name.endswith(".v"):
            continue
        path = os.path.join(unit_dir, name)
        reset_depth = 0
        for number, text in enumerate(open(path), start=1):
            text = text.rstrip("\n")
            # reset values of registers qualified by a reset valid bit are
            # often equivalent faults, so the reset branch is not drawn from;
            # its end is found by counting begin and end, as it may hold loops
            code = text.split("//")[0]
            if re.search(r"if \(!rst_n\)", code):
                reset_depth = max(1, len(re.findall(r"\bbegin\b", code)))
                continue
            if reset_depth:
                reset_depth -= len(re.findall(r"\bend\b", code))
                if reset_depth <= 0:
                    reset_depth = 0
                else:
                    reset_depth += len(re.findall(r"\bbegin\b", code))
                continue
            pair = candidate(text)
            if pair:
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                found.append((path, number, kind, pair[0], pair[1]))
    return found


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = f"/tmp/cw_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return [items[int(value)] for value in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--more", action="store_true",
                        help="add rows to a unit that has rows, for its new logic or for rows whose lines are gone")
    args = parser.parse_args()

    rows = list(csv.DictReader(open(TABLE))) if os.path.exists(TABLE) else []
    if any(row["unit"] == args.unit for row in rows) and not args.more:
        print(f"{args.unit} already has rows; use --more to add rows for its new logic")
        return 1
    drawn = {(row["file"], row["old"]) for row in rows}
    found = [item for item in lines_of(os.path.join("rtl", args.unit))
             if (item[0], item[3].strip()) not in drawn]
    control = [item for item in found if item[2] == "control"]
    data = [item for item in found if item[2] == "data"]
    half = args.count // 2
    picked = shuf(control, args.count - half, args.seed) + shuf(data, half, args.seed + 1)
    if len(picked) < args.count:
        print(f"only {len(picked)} candidate lines in {args.unit}")
        return 1
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for path, number, kind, old, new in picked:
        rows.append({"id": next_id, "unit": args.unit, "file": path, "line": number,
                     "kind": kind, "old": old.strip(), "new": new.strip(), "test": args.test})
        next_id += 1
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"added {len(picked)} rows for {args.unit}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
