#!/usr/bin/env python3
"""Recompute every keystream block a top-level test used with the cryptography
package, and find counter blocks used twice under one key."""

import argparse
import os
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes


def aes_block(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--min-ds", type=int, default=0, help="fewest downstream blocks accepted")
    parser.add_argument("--min-us", type=int, default=0, help="fewest upstream blocks accepted")
    args = parser.parse_args()

    if not os.path.isfile(args.dump):
        print(f"{args.dump}: no keystream dump")
        print("0 passed, 1 failed")
        return 1

    counts = {"ds": 0, "us": 0}
    failures = 0
    owners = {}
    with open(args.dump) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 5 or fields[0] not in ("ds", "us") or any(
                    len(field) != 32 for field in fields[1:4]):
                print(f"{args.dump}:{number}: unparsable line")
                print(f"{sum(counts.values())} passed, {failures + 1} failed")
                return 1
            side, key, counter, stream, use = fields
            expected = aes_block(bytes.fromhex(key), bytes.fromhex(counter)).hex()
            counts[side] += 1
            if expected != stream:
                failures += 1
                if failures <= 5:
                    print(f"{args.dump}:{number}: keystream {stream}, AES gives {expected}")

            # one counter block under one key serves one place on the line only
            first = owners.setdefault((key, counter), use)
            if first != use:
                failures += 1
                if failures <= 5:
                    print(f"{args.dump}:{number}: counter block {counter} under key {key} "
                          f"serves {first} and {use}")

    print(f"keystream blocks checked: {counts['ds']} downstream, {counts['us']} upstream, "
          f"{len(owners)} distinct, {failures} failing")
    passed = counts["ds"] + counts["us"] - failures
    if counts["ds"] < args.min_ds or counts["us"] < args.min_us:
        print(f"too few keystream blocks: need {args.min_ds} downstream and {args.min_us} upstream")
        print(f"{passed} passed, {failures + 1} failed")
        return 1
    print(f"{passed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
