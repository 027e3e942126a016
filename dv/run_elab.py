#!/usr/bin/env python3
"""Read each build whole with synthesis lint: no latch, loop, undriven or multiply driven net."""
import os
import shlex
import subprocess
import sys

from run_lint import parse


def main(entries):
    command = shlex.split(os.environ.get("ELAB_CMD", ""))
    if not command:
        print("ELAB_CMD is not set")
        return 1
    if not entries:
        print("no elaboration tops defined")
        return 1
    passed = failed = 0
    seen = set()
    for entry in entries:
        top, filelist, params = parse(entry)
        key = (top, filelist, tuple(params))
        if key in seen:
            continue
        seen.add(key)
        full = command + ["--top", top, "-F", filelist] + [f"-G{p}" for p in params]
        result = subprocess.run(full, capture_output=True, text=True)
        tag = top + ("[" + ",".join(params) + "]" if params else "")
        if result.returncode != 0:
            failed += 1
            print(f"FAIL elab {tag}")
            print((result.stdout + result.stderr)[-3000:])
        else:
            passed += 1
            print(f"PASS elab {tag}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
