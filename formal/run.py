#!/usr/bin/env python3
"""Run the SymbiYosys proofs side by side and fail on any that is not proved."""
import argparse
import concurrent.futures
import configparser
import os
import re
import shutil
import subprocess
import sys
import time

TOOLS = ["sby", "yosys", "yosys-smtbmc", "yosys-abc", "yices-smt2"]


def read_known(path):
    known = {}
    for line in open(path):
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(",")
            known[name.strip()] = reason.strip()
    return known


def sby_sections(path):
    sections = {}
    name = None
    for line in open(path):
        line = line.rstrip("\n")
        match = re.match(r"^\[(\w+)\]", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name and line.strip():
            sections[name].append(line.strip())
    return sections


def task_lines(lines, task):
    """Lines of a section that apply to the task: shared ones and its own."""
    picked = []
    for line in lines:
        match = re.match(r"^(\w+):\s+(.*)$", line)
        if not match:
            picked.append(line)
        elif match.group(1) == task:
            picked.append(match.group(2))
    return picked


def describe(path, task):
    """Mode, depth, engine and time limit of one proof, from its .sby file."""
    sections = sby_sections(path)
    options = {}
    for line in task_lines(sections.get("options", []), task):
        key, _, value = line.partition(" ")
        options[key] = value.strip()
    engines = task_lines(sections.get("engines", []), task)
    if "mode" not in options or "timeout" not in options or not engines:
        raise ValueError(f"{path}: mode, timeout and an engine are required")
    engine = engines[0]
    if options["mode"] == "prove" and engine.startswith("abc pdr"):
        depth = "unbounded (PDR)"
    elif options["mode"] == "prove":
        depth = f"k-induction, k = {options.get('depth', '20')}"
    elif options["mode"] == "cover":
        depth = f"cover, depth {options.get('depth', '20')}"
    else:
        depth = f"bounded, depth {options.get('depth', '20')}"
    return depth, engine, int(options["timeout"])


def run_proof(entry, out_dir):
    path, _, task = entry.partition(":")
    name = os.path.splitext(os.path.basename(path))[0] + (f"_{task}" if task else "")
    depth, engine, limit = describe(path, task)
    work = os.path.join(out_dir, name)
    log_path = os.path.join(out_dir, name + ".log")
    command = ["sby", "-f", "-d", work, os.path.basename(path)] + ([task] if task else [])
    # ABC can hang with a long TMPDIR and no terminal, as in CI, so keep it short.
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, cwd=os.path.dirname(os.path.abspath(path)), env=env,
                                    stdout=log, stderr=subprocess.STDOUT, timeout=limit + 60)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.time() - start
    status = "TIMEOUT" if code is None else "ERROR"
    for line in open(log_path, errors="replace"):
        match = re.search(r"DONE \((\w+), rc=(\d+)\)", line)
        if match:
            status = match.group(1)
    if code != 0 and status == "PASS":
        status = "ERROR"
    return name, status, depth, engine, seconds, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", default=os.path.join("build", "formal"))
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("FORMAL_JOBS", "4")))
    parser.add_argument("proofs", nargs="*", help="file.sby or file.sby:task")
    args = parser.parse_args()

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print("missing tools: " + ", ".join(missing))
        return 1
    if not args.proofs:
        print("no proofs given")
        return 1
    known = read_known(args.known)
    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)

    start = time.time()
    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        runs = [pool.submit(run_proof, entry, out_dir) for entry in args.proofs]
        for run in concurrent.futures.as_completed(runs):
            rows.append(run.result())
            name, status, depth, engine, seconds, log_path = rows[-1]
            print(f"{status} formal-{name} ({seconds:.0f} s, {depth}, {engine})", flush=True)
    total = time.time() - start

    passed = failed = known_failed = 0
    lines = [f"{'proof':<16} {'status':<8} {'depth':<26} {'engine':<14} time"]
    for name, status, depth, engine, seconds, log_path in sorted(rows):
        target = "formal-" + name
        lines.append(f"{name:<16} {status:<8} {depth:<26} {engine:<14} {seconds:.0f} s")
        if status == "PASS":
            passed += 1
            if target in known:
                print(f"note: {target} is listed as a known failure but passed")
        elif target in known:
            known_failed += 1
            print(f"KNOWN FAIL {target}: {known[target]}")
        else:
            failed += 1
            print(f"FAIL {target}, last lines of {log_path}:")
            for line in open(log_path, errors="replace").readlines()[-15:]:
                print("    " + line.rstrip())
    lines.append(f"total wall time {total:.0f} s with {args.jobs} proofs side by side")
    with open(os.path.join(out_dir, "summary.txt"), "w") as summary:
        summary.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
