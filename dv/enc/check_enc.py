#!/usr/bin/env python3
"""Check the encoder testbench's dumped codewords against the NumPy LDPC model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import ldpc  # noqa: E402


def read_dump(path):
    rows = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            fields = line.split()
            if len(fields) != 3:
                raise ValueError(f"{path}:{number}: expected three fields")
            rows.append((int(fields[0]), int(fields[1]), np.frombuffer(bytes.fromhex(fields[2]), dtype=np.uint8)))
    return rows


def main():
    if len(sys.argv) != 3:
        print("usage: check_enc.py SENT OUT")
        return 2
    try:
        sent = read_dump(sys.argv[1])
        out = read_dump(sys.argv[2])
    except (OSError, ValueError) as error:
        print(f"FAIL unreadable dump: {error}")
        print("0 passed, 1 failed")
        return 1
    passed = failed = 0

    def expect(condition, what):
        nonlocal passed, failed
        if condition:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {what}")

    expect(len(sent) > 0, "no codewords dumped")
    expect(len(sent) == len(out), f"{len(sent)} codewords sent, {len(out)} dumped")
    lengths = {}
    for index, ((words, frame, info), (out_words, out_frame, line)) in enumerate(zip(sent, out)):
        k_bytes = 32 * words
        lengths[words] = lengths.get(words, 0) + 1
        expect(len(info) == k_bytes, f"codeword {index}: {len(info)} information bytes sent")
        expect(out_words == words and out_frame == frame, f"codeword {index}: header")
        expect(len(line) == k_bytes + ldpc.PARITY_BYTES, f"codeword {index}: {len(line)} bytes")
        if len(line) != k_bytes + ldpc.PARITY_BYTES or len(info) != k_bytes:
            continue
        expect((line[:k_bytes] == info).all(), f"codeword {index}: information part differs")
        expect(bool(ldpc.check(ldpc.line_to_bits(line, k_bytes))), f"codeword {index}: H.c != 0")
        expect((ldpc.encode(info, k_bytes) == line).all(), f"codeword {index}: parity differs from the model")
    summary = ", ".join(f"{n} of {w} words" for w, n in sorted(lengths.items()))
    print(f"codewords checked: {len(out)} ({summary})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
