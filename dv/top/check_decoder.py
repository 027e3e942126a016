#!/usr/bin/env python3
"""Decoder failures of a top-level run against the NumPy layered min-sum on the same inputs."""

import argparse
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import ldpc  # noqa: E402


def fail(text):
    print(text)
    print("0 passed, 1 failed")
    return 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log", help="simulation log with the decoder line")
    parser.add_argument("dump", help="codeword dump of the run")
    parser.add_argument("flips", help="hard-decision flips per upstream codeword, in line order")
    parser.add_argument("--chunk", type=int, default=250)
    args = parser.parse_args()

    for path in (args.log, args.dump, args.flips):
        if not os.path.isfile(path):
            return fail(f"{path}: missing")
    found = None
    bit_errors = None
    with open(args.log) as handle:
        for line in handle:
            match = re.match(r"decoder: (\d+) codewords, \d+ corrected bits, (\d+) uncorrectable", line)
            if match:
                found = int(match.group(1)), int(match.group(2))
            match = re.search(r", (\d+) bit errors", line)
            if match:
                bit_errors = int(match.group(1))
    if found is None:
        return fail(f"{args.log}: no decoder counters")
    decoded, failures = found

    # codewords in line order, and the same codewords' flips
    codewords = []
    with open(args.dump) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3 and fields[0] == "us":
                codewords.append((int(fields[1]), bytes.fromhex(fields[2])))
    flips = []
    with open(args.flips) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                return fail(f"{args.flips}:{number}: unparsable line")
            flips.append((int(fields[0]), [int(x) for x in fields[1:]]))
    if len(flips) != len(codewords) or len(codewords) < decoded:
        return fail(f"{len(codewords)} codewords dumped, {len(flips)} with flips, {decoded} decoded")
    total_flips = sum(len(positions) for _, positions in flips)
    if bit_errors is None or total_flips != bit_errors:
        return fail(f"{total_flips} flips listed, the receiver model injected {bit_errors}")

    # the decoder has seen the first ones on the line
    reference_failures = 0
    groups = {}
    for index in range(decoded):
        k_bytes, line_bytes = codewords[index]
        if flips[index][0] != k_bytes:
            return fail(f"codeword {index}: {k_bytes} information bytes, flips for {flips[index][0]}")
        groups.setdefault(k_bytes, []).append(index)
    for k_bytes, indices in groups.items():
        for first in range(0, len(indices), args.chunk):
            part = indices[first:first + args.chunk]
            bits = np.stack([np.unpackbits(np.frombuffer(codewords[i][1], dtype=np.uint8)) for i in part])
            for row, i in enumerate(part):
                bits[row, flips[i][1]] ^= 1
            samples = (bits.astype(np.uint8) << 3) | 7
            decoded_bits, _, success = ldpc.decode(samples, k_bytes, hard=True)
            # a word that converges elsewhere is a failure too
            clean = ldpc.line_to_bits(np.stack([np.frombuffer(codewords[i][1], dtype=np.uint8)
                                                for i in part]), k_bytes)
            right = (decoded_bits == clean).all(axis=-1)
            reference_failures += int((~(success & right)).sum())

    bound = 1.5 * reference_failures + 2
    print(f"decoder failures: {failures} of {decoded} codewords, NumPy layered min-sum {reference_failures}, "
          f"bound {bound:g}")
    if failures > bound:
        print("0 passed, 1 failed")
        return 1
    print("1 passed, 0 failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
