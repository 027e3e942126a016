#!/usr/bin/env python3
"""Run make test targets, report each, and fail on any failure not listed as known."""
import argparse
import subprocess
import sys
import time


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", required=True)
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    known = {}
    for line in open(args.known):
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(",")
            known[name.strip()] = reason.strip()
    if not args.targets:
        print("no test targets defined")
        return 1
    passed = failed = known_failed = 0
    unexpected_pass = []
    for target in args.targets:
        start = time.time()
        result = subprocess.run(["make", "--no-print-directory", target])
        seconds = time.time() - start
        ok = result.returncode == 0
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
            print(f"FAIL {target} ({seconds:.0f} s)", flush=True)
    for target in unexpected_pass:
        print(f"note: {target} is listed as a known failure but passed")
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
