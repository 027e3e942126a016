#!/usr/bin/env python3
"""Prove waived mutants equal to the RTL they were made from.

Each row of equivalent.csv names a mutant of mutants.csv, the module that holds
its line, the files that module needs and the parameters of the size checked.
The mutated file is written to a copy, both sides are flattened with Verilator's
preprocessor, and the equivalence checker compares them from reset. A row whose
module is a .sby file instead names the proof that its waiver argues from, which
must pass in SymbiYosys.
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.csv")
INCLUDES = ["rtl/include", "rtl/common", "rtl/enc", "rtl/bwa"]


def mutated_text(row):
    """The mutant's file with its line replaced, found as run.py finds it."""
    lines = open(os.path.join(ROOT, row["file"])).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return None
        index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    return "\n".join(lines)


def flatten(files, output):
    command = ["verilator", "-E", "-P"] + [f"-I{os.path.join(ROOT, path)}" for path in INCLUDES]
    result = subprocess.run(command + files, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(result.stderr)
    open(output, "w").write(result.stdout)


def run_proof(entry, work):
    """Run the proof of a row that waives its mutant on a property of the RTL."""
    path = os.path.join(ROOT, entry["top"])
    log_path = work + ".log"
    os.makedirs(os.path.dirname(work), exist_ok=True)
    # ABC can hang with a long TMPDIR and no terminal, so keep it short.
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log_path, "w") as log:
        result = subprocess.run(["sby", "-f", "-d", work, os.path.basename(path)],
                                cwd=os.path.dirname(path), env=env, stdout=log,
                                stderr=subprocess.STDOUT)
    status = "ERROR"
    for line in open(log_path, errors="replace"):
        match = re.search(r"DONE \((\w+), rc=(\d+)\)", line)
        if match:
            status = match.group(1)
    proved = result.returncode == 0 and status == "PASS"
    print(f"mutant {entry['id']} ({entry['top']}): " +
          ("property proved" if proved else f"not proved ({status}, see {log_path})"))
    return 0 if proved else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", required=True, help="script that runs the check")
    parser.add_argument("--libs", required=True)
    parser.add_argument("--dont-use", default="")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    mutants = {row["id"]: row for row in csv.DictReader(open(TABLE))}
    failed = 0
    for entry in csv.DictReader(open(EQUIVALENT)):
        if args.ids and entry["id"] not in args.ids:
            continue
        row = mutants.get(entry["id"])
        if row is None:
            print(f"mutant {entry['id']}: not in the table")
            failed += 1
            continue
        work = os.path.join(args.out, f"equiv{entry['id']}")
        shutil.rmtree(work, ignore_errors=True)
        if entry["top"].endswith(".sby"):
            failed += run_proof(entry, work)
            continue
        os.makedirs(os.path.join(work, "in"))
        text = mutated_text(row)
        if text is None:
            print(f"mutant {entry['id']}: line gone")
            failed += 1
            continue
        mutant_file = os.path.join(work, os.path.basename(row["file"]))
        open(mutant_file, "w").write(text)
        files = [os.path.join(ROOT, path) for path in entry["files"].split()]
        flatten(files, os.path.join(work, "in", "golden.v"))
        flatten([mutant_file if path == os.path.join(ROOT, row["file"]) else path for path in files],
                os.path.join(work, "in", "mutant.v"))
        result = subprocess.run([args.tool, entry["top"], work, entry["parameters"], args.libs,
                                 args.dont_use, args.sdc], capture_output=True, text=True)
        status = "equivalent" if result.returncode == 0 else f"not proved (exit {result.returncode})"
        print(f"mutant {entry['id']} ({entry['top']}, {entry['parameters'] or 'default size'}): {status}")
        for line in result.stdout.splitlines():
            print("    " + line[:300])
        if result.returncode != 0:
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
