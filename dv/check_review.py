#!/usr/bin/env python3
"""Check that every test the design review table names exists in make."""
import argparse
import os
import re
import subprocess
import sys

UNCOVERED = ("none", "not yet covered")


def make_targets(makefile_dir):
    """Targets in make's database, without running any recipe."""
    result = subprocess.run(["make", "-pRrq", "-C", makefile_dir, "--no-print-directory"],
                            stdout=subprocess.PIPE, stderr=subprocess.DEVNULL, text=True)
    targets = set()
    variables = {}
    for line in result.stdout.splitlines():
        match = re.match(r"^([A-Za-z0-9_.+/-]+):(?!=)", line)
        if match and not line.startswith("#"):
            targets.add(match.group(1))
        match = re.match(r"^([A-Z_]+) :?= (.*)$", line)
        if match:
            variables[match.group(1)] = match.group(2)
    if not targets:
        raise RuntimeError("make printed no targets")
    return targets, variables


def proof_names(variables):
    names = set()
    for entry in variables.get("FORMAL_PROOFS", "").split():
        path, _, task = entry.partition(":")
        names.add("formal-" + os.path.splitext(os.path.basename(path))[0] + (f"_{task}" if task else ""))
    return names


def fragment_words(root):
    words = set()
    for name in os.listdir(os.path.join(root, "mk")):
        if name.endswith(".mk"):
            words.update(re.findall(r"[A-Za-z0-9_]+", open(os.path.join(root, "mk", name)).read()))
    return words


def review_rows(path):
    text = open(path).read()
    if ".. list-table::" not in text:
        raise RuntimeError(f"{path}: no list-table")
    rows = []
    for chunk in re.split(r"\n   \* - ", text.split(".. list-table::", 1)[1])[1:]:
        cells = [" ".join(cell.split()) for cell in re.split(r"\n     - ", chunk)]
        if len(cells) != 5:
            raise RuntimeError(f"{path}: row {cells[0]} has {len(cells)} cells, not 5")
        rows.append(cells)
    if not rows or rows[0][0] != "ID":
        raise RuntimeError(f"{path}: the table has no header row")
    return rows[1:]


def known_failures(path):
    known = set()
    for line in open(path):
        line = line.strip()
        if line and not line.startswith("#"):
            known.add(line.partition(",")[0].strip())
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--review", default="doc/design_review.rst")
    parser.add_argument("--known", default="dv/known_failures.txt")
    args = parser.parse_args()
    root = os.getcwd()

    targets, variables = make_targets(root)
    proofs = proof_names(variables)
    words = fragment_words(root)
    known = known_failures(args.known)
    rows = review_rows(args.review)

    errors = []
    uncovered = []
    named_known = []
    for row_id, _, _, _, covered in rows:
        names = re.findall(r"``([^`]+)``", covered)
        commands = [name[len("make "):].strip() for name in names if name.startswith("make ")]
        bare = [name for name in names if not name.startswith("make ")]
        if not commands and not bare:
            if covered.lower().startswith(UNCOVERED):
                uncovered.append(f"{row_id}: {covered}")
            else:
                errors.append(f"{row_id}: names no make target and gives no reason for none")
            continue
        for target in commands:
            if target not in targets:
                errors.append(f"{row_id}: make {target} is not a target")
        for name in bare:
            if name.startswith("formal-"):
                if name not in proofs:
                    errors.append(f"{row_id}: {name} is not a proof of make formal")
            elif name not in targets and name not in words:
                errors.append(f"{row_id}: {name} is neither a target nor run by one")
        # tests of a target given as "``make test-top`` (name: ...)"
        for target, test in re.findall(r"``make ([\w-]+)`` \((\w+):", covered):
            if f"{target}-{test}" not in targets and test not in words:
                errors.append(f"{row_id}: {test} is not a test of make {target}")
            elif f"{target}-{test}" in known:
                named_known.append(f"{row_id}: {target}-{test}")
        for name in commands + bare:
            if name in known:
                named_known.append(f"{row_id}: {name}")

    for line in uncovered:
        print("no test: " + line)
    for line in named_known:
        print("names a known failure: " + line)
    for line in errors:
        print("error: " + line)
    print(f"design review: {len(rows)} rows, {len(uncovered)} without a test, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, RuntimeError) as error:
        print(f"error: {error}")
        sys.exit(1)
