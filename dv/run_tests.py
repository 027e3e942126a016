#!/usr/bin/env python3
"""Run make test targets side by side, report each, and fail on any failure not listed as known."""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time


def read_known(path):
    known = {}
    for line in open(path):
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(",")
            known[name.strip()] = reason.strip()
    return known


def run_target(target, log_dir):
    log_path = os.path.join(log_dir, target + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        result = subprocess.run(["make", "--no-print-directory", target],
                                stdout=log, stderr=subprocess.STDOUT)
    return target, result.returncode == 0, time.time() - start, log_path


def tail(path, lines):
    with open(path, errors="replace") as handle:
        return handle.readlines()[-lines:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", required=True)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("TEST_JOBS", "4")))
    parser.add_argument("--logs", default=os.path.join("build", "test-logs"))
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    known = read_known(args.known)
    if not args.targets:
        print("no test targets defined")
        return 1
    os.makedirs(args.logs, exist_ok=True)

    passed = failed = known_failed = 0
    unexpected_pass = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        runs = [pool.submit(run_target, target, args.logs) for target in args.targets]
        for run in concurrent.futures.as_completed(runs):
            target, ok, seconds, log_path = run.result()
            if ok:
                passed += 1
                if target in known:
                    unexpected_pass.append(target)
                print(f"PASS {target} ({seconds:.0f} s)", flush=True)
            elif target in known:
                known_failed += 1
                print(f"KNOWN FAIL {target} ({seconds:.0f} s): {known[target]}", flush=True)
            else:
                failed += 1
                print(f"FAIL {target} ({seconds:.0f} s), last lines of {log_path}:", flush=True)
                for line in tail(log_path, 25):
                    print("    " + line.rstrip(), flush=True)
    for target in unexpected_pass:
        print(f"note: {target} is listed as a known failure but passed")
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
