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


# wall and CPU seconds of one target, its child processes included
def run_target(target, log_dir):
    log_path = os.path.join(log_dir, target + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(["make", "--no-print-directory", target],
                                   stdout=log, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return target, process.returncode == 0, time.time() - start, cpu, log_path


def write_times(path, times):
    with open(path, "w") as table:
        table.write(f"{'target':<40} {'wall s':>8} {'cpu s':>8}\n")
        for target, wall, cpu in sorted(times, key=lambda row: -row[1]):
            table.write(f"{target:<40} {wall:8.0f} {cpu:8.0f}\n")
        wall_sum = sum(row[1] for row in times)
        cpu_sum = sum(row[2] for row in times)
        table.write(f"{'sum':<40} {wall_sum:8.0f} {cpu_sum:8.0f}\n")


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
    times = []
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        runs = [pool.submit(run_target, target, args.logs) for target in args.targets]
        for run in concurrent.futures.as_completed(runs):
            target, ok, seconds, cpu, log_path = run.result()
            times.append((target, seconds, cpu))
            if ok:
                passed += 1
                if target in known:
                    unexpected_pass.append(target)
                print(f"PASS {target} ({seconds:.0f} s, {cpu:.0f} s CPU)", flush=True)
            elif target in known:
                known_failed += 1
                print(f"KNOWN FAIL {target} ({seconds:.0f} s, {cpu:.0f} s CPU): {known[target]}", flush=True)
            else:
                failed += 1
                print(f"FAIL {target} ({seconds:.0f} s, {cpu:.0f} s CPU), last lines of {log_path}:", flush=True)
                for line in tail(log_path, 25):
                    print("    " + line.rstrip(), flush=True)
    write_times(os.path.join(args.logs, "times.txt"), times)
    print(f"{len(times)} targets in {time.time() - start:.0f} s, "
          f"{sum(row[1] for row in times):.0f} s of target time and {sum(row[2] for row in times):.0f} s of CPU, "
          f"table in {os.path.join(args.logs, 'times.txt')}")
    for target in unexpected_pass:
        print(f"note: {target} is listed as a known failure but passed")
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
