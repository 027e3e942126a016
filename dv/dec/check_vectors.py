#!/usr/bin/env python3
"""Output entries for the syndrome check testbench, each with ok from NumPy's H.c."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import ldpc  # noqa: E402


def parity_for_syndrome(target):
    """Parity bits p with H_p.p equal to a (7, 384) syndrome, by the encoder's
    back-substitution over the dual-diagonal parity part."""
    par = np.zeros((ldpc.ROWS, ldpc.Z), dtype=np.uint8)
    par[0] = np.bitwise_xor.reduce(target, axis=0)
    par[1] = target[0] ^ ldpc.rotate(par[0], ldpc.PAR0_EDGE)
    for j in range(2, ldpc.ROWS):
        par[j] = target[j - 1] ^ par[j - 1]
        if j - 1 == ldpc.table.PAR0_ROWS[1]:
            par[j] ^= par[0]
    return par.reshape(-1)


def codeword(rng):
    info = rng.integers(0, 256, size=(1, ldpc.K_BYTES), dtype=np.uint8)
    return ldpc.bytes_to_bits(ldpc.encode(info, ldpc.K_BYTES))[0]


def cases(rng):
    """Named decision words: codewords, one check of each row left
    unsatisfied, single flips and channel noise."""
    yield "zero", np.zeros(ldpc.N, dtype=np.uint8)
    for n in range(3):
        yield f"codeword {n}", codeword(rng)
    for row in range(ldpc.ROWS):
        target = np.zeros((ldpc.ROWS, ldpc.Z), dtype=np.uint8)
        target[row, rng.integers(ldpc.Z)] = 1
        bits = codeword(rng)
        bits[ldpc.K:] ^= parity_for_syndrome(target)
        yield f"row {row} alone", bits
    for n in range(3):
        bits = codeword(rng)
        bits[rng.integers(ldpc.N)] ^= 1
        yield f"one flip {n}", bits
    bits = codeword(rng)
    yield "noise", bits ^ (rng.random(ldpc.N) < 1e-2).astype(np.uint8)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    count = 0
    for name, bits in cases(rng):
        syndrome = ldpc.syndrome(bits)
        if name.startswith("row"):
            row = int(name.split()[1])
            assert syndrome.sum() == 1 and syndrome[row].sum() == 1, name
        ok = int(not syndrome.any())
        lines.append(f"E {ok} {name.replace(' ', '_')}")
        weights = np.array([1, 2, 4, 8])
        for col in range(ldpc.COLS):
            nibbles = bits[col * ldpc.Z:(col + 1) * ldpc.Z].reshape(-1, 4).dot(weights)
            lines.append("".join("%x" % v for v in nibbles[::-1]))
        count += 1
    with open(args.out, "w") as f:
        f.write("\n".join(lines) + "\n")
    print(f"{count} output entries for the syndrome check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
