#!/usr/bin/env python3
"""Self-test of the LDPC model."""

import sys

import numpy as np

import ldpc

passed = 0
failed = 0


def expect(name, condition):
    global passed, failed
    if condition:
        passed += 1
    else:
        failed += 1
        print(f"FAIL {name}")


def check_lists():
    """Bits of every check, listed bit by bit from the stated circulant convention."""
    lists = [[] for _ in range(ldpc.ROWS * ldpc.Z)]
    for r in range(ldpc.ROWS):
        for c in range(ldpc.COLS):
            s = ldpc.BASE[r, c]
            if s >= 0:
                for i in range(ldpc.Z):
                    lists[r * ldpc.Z + i].append(c * ldpc.Z + (i + s) % ldpc.Z)
    return np.array(lists)


def main():
    rng = np.random.default_rng(7)
    checks = check_lists()

    # table properties
    present = ldpc.BASE >= 0
    expect("row weight", (present.sum(axis=1) == 32).all())
    expect("circulants", int(present.sum()) == 224)
    degree = present.sum(axis=0)
    expect("info degrees", set(degree[:38].tolist()) == {5, 6})
    expect("parity degrees", degree[38:].tolist() == [3, 2, 2, 2, 2, 2, 2])

    # full and shortened codewords
    for k_bytes in (ldpc.K_BYTES, 1120, 1823, 8, 1, 48):
        line = ldpc.random_codewords(3, k_bytes, rng)
        expect(f"line length {k_bytes}", line.shape == (3, k_bytes + ldpc.PARITY_BYTES))
        bits = ldpc.line_to_bits(line, k_bytes)
        expect(f"H.c = 0 at {k_bytes}", ldpc.check(bits).all())
        expect(f"listed H.c = 0 at {k_bytes}", not (bits[:, checks].sum(axis=2) % 2).any())
        expect(f"info kept at {k_bytes}", (ldpc.bits_to_bytes(bits[:, :8 * k_bytes]) == line[:, :k_bytes]).all())
        expect(f"shortened bits zero at {k_bytes}", not bits[:, 8 * k_bytes:ldpc.K].any())

    # a shortened codeword equals the full codeword of the zero-padded information
    info = rng.integers(0, 256, size=500, dtype=np.uint8)
    padded = np.concatenate([info, np.zeros(ldpc.K_BYTES - 500, dtype=np.uint8)])
    expect("shortening is zero padding",
           (ldpc.encode(info, 500)[500:] == ldpc.encode(padded, ldpc.K_BYTES)[ldpc.K_BYTES:]).all())

    # first byte goes out MSB first
    info = np.zeros(ldpc.K_BYTES, dtype=np.uint8)
    info[0] = 0x80
    bits = ldpc.line_to_bits(ldpc.encode(info, ldpc.K_BYTES), ldpc.K_BYTES)
    expect("bit 0 is the first byte's MSB", bits[0] == 1 and not bits[1:8].any())

    # a corrupted codeword fails the check
    line = ldpc.random_codewords(1, ldpc.K_BYTES, rng)
    bits = ldpc.line_to_bits(line, ldpc.K_BYTES)
    for n in (0, 7, 14591, 14592, 17279):
        bad = bits.copy()
        bad[0, n] ^= 1
        expect(f"single error at bit {n} detected", not ldpc.check(bad)[0])

    # known error patterns are corrected, in hard and soft mode
    for k_bytes, errors in ((ldpc.K_BYTES, [0, 1, 2, 3, 384, 5000, 14591, 14592, 17279]),
                            (1120, [0, 8959, 8960, 10000, 11647]),
                            (8, [0, 63, 64, 65, 2751])):
        line = ldpc.random_codewords(1, k_bytes, rng)
        sent = ldpc.line_to_bits(line, k_bytes)
        line_bits = ldpc.bytes_to_bits(line)
        for hard in (True, False):
            samples = ((line_bits << 3) | 7).astype(np.uint8)
            samples[0, errors] ^= 8
            samples[0, errors] &= 0xF8
            decoded, iters, ok = ldpc.decode(samples, k_bytes, hard=hard)
            expect(f"pattern at {k_bytes} hard={hard} corrected", ok[0] and (decoded[0] == sent[0]).all())
            expect(f"pattern at {k_bytes} hard={hard} iterations", 1 < iters[0] <= ldpc.MAX_ITER)

    # clean input stops after one iteration
    line = ldpc.random_codewords(2, ldpc.K_BYTES, rng)
    samples = ldpc.bsc_samples(ldpc.bytes_to_bits(line), 0.0, rng)
    decoded, iters, ok = ldpc.decode(samples, ldpc.K_BYTES, hard=True)
    expect("clean word one iteration", ok.all() and (iters == 1).all())

    # random errors at 1e-2 decode
    line = ldpc.random_codewords(20, ldpc.K_BYTES, rng)
    samples = ldpc.bsc_samples(ldpc.bytes_to_bits(line), 1e-2, rng)
    decoded, iters, ok = ldpc.decode(samples, ldpc.K_BYTES, hard=True)
    expect("BER 1e-2 decodes", ok.all() and (decoded == ldpc.line_to_bits(line, ldpc.K_BYTES)).all())

    # heavy noise fails at the cap and is flagged
    line = ldpc.random_codewords(4, ldpc.K_BYTES, rng)
    samples = ldpc.bsc_samples(ldpc.bytes_to_bits(line), 0.08, rng)
    decoded, iters, ok = ldpc.decode(samples, ldpc.K_BYTES, hard=True)
    expect("heavy noise flagged", not ok.any() and (iters == ldpc.MAX_ITER).all())
    samples = ldpc.soft_samples(ldpc.bytes_to_bits(line), 0.1, rng)
    decoded, iters, ok = ldpc.decode(samples, ldpc.K_BYTES, hard=False)
    expect("heavy soft noise flagged", not ok.any())

    # soft channel: measured BER and reliability mapping
    bits = rng.integers(0, 2, size=400000, dtype=np.uint8)
    samples = ldpc.soft_samples(bits, 2.1e-2, rng)
    ber = float(((samples >> 3) != bits).mean())
    expect("soft channel BER", abs(ber - 2.1e-2) < 1.5e-3)
    llr = ldpc.sample_llr(np.array([0x0, 0x7, 0x8, 0xF], dtype=np.uint8), hard=False)
    expect("soft LLR mapping", llr.tolist() == [1.0, 8.0, -1.0, -8.0])
    llr = ldpc.sample_llr(np.array([0x0, 0x7, 0x8, 0xF], dtype=np.uint8), hard=True)
    expect("hard LLR mapping", llr.tolist() == [4.0, 4.0, -4.0, -4.0])

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
