#!/usr/bin/env python3
"""Parity check H.c = 0 on every codeword a top-level test dumped."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import ldpc  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--min-ds", type=int, default=1, help="fewest downstream codewords accepted")
    parser.add_argument("--min-us", type=int, default=0, help="fewest upstream codewords accepted")
    args = parser.parse_args()

    groups = {}
    if not os.path.isfile(args.dump):
        print(f"{args.dump}: no codeword dump")
        print("0 passed, 1 failed")
        return 1
    with open(args.dump) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 3 or fields[0] not in ("ds", "us"):
                print(f"{args.dump}:{number}: unparsable line")
                return 1
            kind, k_bytes, text = fields[0], int(fields[1]), fields[2]
            if not 1 <= k_bytes <= ldpc.K_BYTES or len(text) != 2 * (k_bytes + ldpc.PARITY_BYTES):
                print(f"{args.dump}:{number}: bad length")
                return 1
            groups.setdefault((kind, k_bytes), []).append(np.frombuffer(bytes.fromhex(text), dtype=np.uint8))

    counts = {"ds": 0, "us": 0}
    failures = 0
    for (kind, k_bytes), rows in sorted(groups.items()):
        for first in range(0, len(rows), 200):
            block = np.stack(rows[first:first + 200])
            ok = ldpc.check(ldpc.line_to_bits(block, k_bytes))
            failures += int((~ok).sum())
            counts[kind] += len(block)
    print(f"codewords checked: {counts['ds']} downstream, {counts['us']} upstream, {failures} failing")
    passed = counts["ds"] + counts["us"] - failures
    if counts["ds"] < args.min_ds or counts["us"] < args.min_us:
        print(f"too few codewords: need {args.min_ds} downstream and {args.min_us} upstream")
        print(f"{passed} passed, {failures + 1} failed")
        return 1
    print(f"{passed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
