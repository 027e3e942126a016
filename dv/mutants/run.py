#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run its test.

A mutant is killed when its test fails after the mutated RTL has built. A
mutant whose copy does not build, or whose old text stands nowhere in its file
(a row follows its text when edits have moved it),
is reported so that its row can leave the table; either way it is no kill.
"""
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
WAIVED = os.path.join(ROOT, "dv", "mutants", "waived.csv")
TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "900"))


def prepare(row):
    work = os.path.join(ROOT, "build", "mutants", f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for name in ("rtl", "dv", "mk", "tools", "Makefile"):
        source = os.path.join(ROOT, name)
        target = os.path.join(work, name)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        else:
            shutil.copy(source, target)
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # edits above a drawn line move it, so the row follows its text to
        # the nearest line that still holds it
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return work, "line gone"
        index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return work, None


def builds(work, row):
    unit_list = os.path.join(work, "rtl", row["unit"], row["unit"] + ".f")
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-F", unit_list],
                            cwd=work, capture_output=True, text=True)
    return result.returncode == 0


def run_one(row):
    work, problem = prepare(row)
    if problem:
        return row, problem, ""
    if not builds(work, row):
        return row, "does not build", ""
    start = time.time()
    process = subprocess.Popen(["make", "--no-print-directory", row["test"]], cwd=work,
                               stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    # wait4 gives the CPU time of the test and its child processes
    while True:
        pid, code, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if time.time() - start > TIMEOUT:
            process.kill()
            os.wait4(process.pid, 0)
            return row, "survived (wall-clock time-out is no kill)", ""
        time.sleep(1)
    spent = f" ({time.time() - start:.0f} s, {usage.ru_utime + usage.ru_stime:.0f} s CPU)"
    status = "killed" if os.waitstatus_to_exitcode(code) != 0 else "survived"
    if status == "killed":
        shutil.rmtree(work, ignore_errors=True)
    return row, status, spent


def main():
    if not os.path.exists(TABLE):
        print("mutant table missing")
        return 1
    rows = list(csv.DictReader(open(TABLE)))
    if not rows:
        print("mutant table is empty")
        return 1
    waived = set()
    if os.path.exists(WAIVED):
        waived = {row["id"] for row in csv.DictReader(open(WAIVED))}
    jobs = max(1, int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 2)) // 2)
    killed = survived = broken = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, status, spent in pool.map(run_one, rows):
            print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"({row['test']}): {status}{spent}", flush=True)
            if status == "killed":
                killed += 1
            elif row["id"] in waived and status.startswith("survived"):
                print(f"  waived: {row['id']}")
            elif status.startswith("survived"):
                survived += 1
            else:
                broken += 1
    print(f"killed {killed}, survived {survived}, not built or line gone {broken}")
    print(f"{killed} passed, {survived + broken} failed")
    return 1 if survived or broken else 0


if __name__ == "__main__":
    sys.exit(main())
