#!/usr/bin/env python3
"""Lint each build with Verilator -Wall and slang; any warning fails."""
import subprocess
import sys

WAIVERS = "rtl/lint/cw_waivers.vlt"


def parse(entry):
    parts = entry.split(":")
    top, filelist = parts[0], parts[1]
    params = [p for p in parts[2].split(",") if p] if len(parts) > 2 else []
    return top, filelist, params


def run(label, command):
    result = subprocess.run(command, capture_output=True, text=True)
    text = result.stdout + result.stderr
    bad = [line for line in text.splitlines()
           if "%Warning" in line or "%Error" in line
           or " warning:" in line or " error:" in line]
    if result.returncode != 0 or bad:
        print(f"FAIL {label}")
        print("\n".join(bad[:40]) if bad else text[-3000:])
        return False
    print(f"PASS {label}")
    return True


def main(entries):
    if not entries:
        print("no lint tops defined")
        return 1
    passed = failed = 0
    for entry in entries:
        top, filelist, params = parse(entry)
        tag = top + ("[" + ",".join(params) + "]" if params else "")
        gopts = [f"-G{p}" for p in params]
        verilator = ["verilator", "--lint-only", "-Wall", WAIVERS, "-F", filelist,
                     "--top-module", top] + gopts
        slang = ["slang", "-F", filelist, "--top", top, "-q"] + gopts
        for label, command in ((f"verilator {tag}", verilator), (f"slang {tag}", slang)):
            if run(label, command):
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
