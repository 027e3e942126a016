#!/usr/bin/env python3
"""QC-LDPC (17280, 14592) model: encoder, parity check, layered normalized min-sum decoder, channels."""

import argparse
import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_ldpc_table as table  # noqa: E402

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE_PATH = os.path.join(REPO, "rtl", "include", "cw_ldpc_table.vh")

BASE, ORDER = table.read_table(TABLE_PATH)

Z = table.Z
ROWS = table.ROWS
COLS = table.COLS
INFO_COLS = table.INFO_COLS
ROW_WEIGHT = table.ROW_WEIGHT
N = COLS * Z
K = INFO_COLS * Z
K_BYTES = K // 8
PARITY_BYTES = (N - K) // 8
PAR0_EDGE = int(BASE[0, INFO_COLS])

ALPHA = 0.75
MAX_ITER = 12
HARD_MAGNITUDE = 4.0
SOFT_STEP = 0.25

# Code bit read by check r*Z+i through the k-th circulant of row r, in read order
ROW_INDEX = np.stack([
    np.stack([ORDER[r, k] * Z + (np.arange(Z) + BASE[r, ORDER[r, k]]) % Z for k in range(ROW_WEIGHT)])
    for r in range(ROWS)
])


def bytes_to_bits(data):
    return np.unpackbits(np.asarray(data, dtype=np.uint8), axis=-1)


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8), axis=-1)


def rotate(block, shift):
    """Circulant of the given shift applied to a 384-bit block (check i sees bit i+shift)."""
    return np.roll(block, -int(shift), axis=-1)


def parity_bits(info_bits):
    """Parity bits (..., 2688) of full 14,592-bit information words, by back-substitution."""
    info = np.asarray(info_bits, dtype=np.uint8).reshape(info_bits.shape[:-1] + (INFO_COLS, Z))
    lam = np.zeros(info.shape[:-2] + (ROWS, Z), dtype=np.uint8)
    for r in range(ROWS):
        for c in range(INFO_COLS):
            if BASE[r, c] >= 0:
                lam[..., r, :] ^= rotate(info[..., c, :], BASE[r, c])

    par = np.zeros(info.shape[:-2] + (ROWS, Z), dtype=np.uint8)
    par[..., 0, :] = np.bitwise_xor.reduce(lam, axis=-2)
    par[..., 1, :] = lam[..., 0, :] ^ rotate(par[..., 0, :], PAR0_EDGE)
    for j in range(2, ROWS):
        par[..., j, :] = lam[..., j - 1, :] ^ par[..., j - 1, :]
        if j - 1 == table.PAR0_ROWS[1]:
            par[..., j, :] ^= par[..., 0, :]
    last = lam[..., ROWS - 1, :] ^ rotate(par[..., 0, :], PAR0_EDGE) ^ par[..., ROWS - 1, :]
    assert not last.any(), "back-substitution left row 6 unsatisfied"
    return par.reshape(info.shape[:-2] + (ROWS * Z,))


def full_info_bits(info_bytes, k_bytes):
    info_bytes = np.asarray(info_bytes, dtype=np.uint8)
    assert info_bytes.shape[-1] == k_bytes and 1 <= k_bytes <= K_BYTES
    bits = np.zeros(info_bytes.shape[:-1] + (K,), dtype=np.uint8)
    bits[..., :8 * k_bytes] = bytes_to_bits(info_bytes)
    return bits


def encode(info_bytes, k_bytes):
    """Line bytes of a codeword: the k_bytes information bytes, then 336 parity bytes."""
    info_bytes = np.asarray(info_bytes, dtype=np.uint8)
    parity = parity_bits(full_info_bits(info_bytes, k_bytes))
    return np.concatenate([info_bytes, bits_to_bytes(parity)], axis=-1)


def line_to_bits(line_bytes, k_bytes):
    """All 17,280 code bits of a line codeword, with the shortened bits as zeros."""
    line_bytes = np.asarray(line_bytes, dtype=np.uint8)
    assert line_bytes.shape[-1] == k_bytes + PARITY_BYTES
    bits = np.zeros(line_bytes.shape[:-1] + (N,), dtype=np.uint8)
    bits[..., :8 * k_bytes] = bytes_to_bits(line_bytes[..., :k_bytes])
    bits[..., K:] = bytes_to_bits(line_bytes[..., k_bytes:])
    return bits


def line_positions(k_bytes):
    """Code bit index of every line bit, in transmission order."""
    return np.concatenate([np.arange(8 * k_bytes), np.arange(K, N)])


def syndrome(codeword_bits):
    """H.c for (..., 17280) bits, as (..., 7, 384)."""
    bits = np.asarray(codeword_bits, dtype=np.uint8)
    return np.bitwise_xor.reduce(bits[..., ROW_INDEX], axis=-2)


def check(codeword_bits):
    """True where H.c = 0."""
    return ~syndrome(codeword_bits).reshape(np.shape(codeword_bits)[:-1] + (-1,)).any(axis=-1)


def sample_llr(samples, hard):
    """LLR of 4-bit samples (bit 3 the hard decision, bits 2:0 the reliability); positive means 0."""
    samples = np.asarray(samples, dtype=np.uint8)
    sign = np.where(samples & 8, -1.0, 1.0)
    magnitude = np.full(samples.shape, HARD_MAGNITUDE) if hard else (samples & 7) + 1.0
    return (sign * magnitude).astype(np.float32)


def decode(samples, k_bytes, hard=False, max_iter=MAX_ITER, alpha=ALPHA):
    """Layered normalized min-sum over line samples (..., 8*k_bytes + 2688).

    Returns (bits, iterations, success): bits are the 17,280 hard decisions. A codeword
    stops after an iteration in which every layer's check holds on the hard decisions it
    reads and no layer changes a hard decision, so the final word satisfies H.c = 0.
    """
    samples = np.asarray(samples, dtype=np.uint8)
    lead = samples.shape[:-1]
    samples = samples.reshape(-1, samples.shape[-1])
    count = samples.shape[0]
    assert samples.shape[1] == 8 * k_bytes + N - K

    post = np.full((count, N), np.inf, dtype=np.float32)
    post[:, line_positions(k_bytes)] = sample_llr(samples, hard)
    msg = np.zeros((count, ROWS, ROW_WEIGHT, Z), dtype=np.float32)
    iterations = np.full(count, max_iter, dtype=np.int64)
    success = np.zeros(count, dtype=bool)
    result = np.zeros((count, N), dtype=np.uint8)

    active = np.arange(count)
    slot = np.arange(ROW_WEIGHT)[None, :, None]
    for it in range(1, max_iter + 1):
        holds = np.ones(len(active), dtype=bool)
        steady = np.ones(len(active), dtype=bool)
        for r in range(ROWS):
            index = ROW_INDEX[r]
            read = post[:, index]
            hard_read = read < 0
            holds &= ~np.bitwise_xor.reduce(hard_read, axis=1).any(axis=1)

            q = read - msg[:, r]
            negative = q < 0
            mag = np.abs(q)
            parity = np.bitwise_xor.reduce(negative, axis=1)
            first = np.argmin(mag, axis=1)
            min1 = np.take_along_axis(mag, first[:, None, :], axis=1)
            masked = np.where(slot == first[:, None, :], np.inf, mag)
            min2 = masked.min(axis=1, keepdims=True)
            size = np.where(slot == first[:, None, :], min2, min1) * np.float32(alpha)
            new = np.where(negative ^ parity[:, None, :], -size, size)
            msg[:, r] = new
            written = q + new
            post[:, index] = written
            steady &= ~((written < 0) != hard_read).any(axis=(1, 2))

        done = holds & steady
        if done.any() or it == max_iter:
            finish = done if it < max_iter else np.ones(len(active), dtype=bool)
            which = active[finish]
            result[which] = post[finish] < 0
            iterations[which] = it
            success[which] = done[finish]
            keep = ~finish
            active = active[keep]
            post = post[keep]
            msg = msg[keep]
            if len(active) == 0:
                break
    return result.reshape(lead + (N,)), iterations.reshape(lead), success.reshape(lead)


def bsc_samples(bits, ber, rng):
    """Hard-decision samples of line bits through a binary symmetric channel.

    Bits 2:0 are random, because a decoder in hard mode must ignore them.
    """
    bits = np.asarray(bits, dtype=np.uint8)
    flips = (rng.random(bits.shape) < ber).astype(np.uint8)
    noise = rng.integers(0, 8, size=bits.shape, dtype=np.uint8)
    return ((bits ^ flips) << 3) | noise


def q_inverse(p):
    low, high = 0.0, 10.0
    for _ in range(100):
        mid = 0.5 * (low + high)
        if 0.5 * math.erfc(mid / math.sqrt(2.0)) > p:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def soft_sigma(ber):
    """Noise deviation of unit-amplitude BPSK whose hard decisions have the given BER."""
    return 1.0 / q_inverse(ber)


def soft_samples(bits, ber, rng):
    """Soft samples: BPSK (0 -> +1) plus Gaussian noise, reliability floor(|y| / 0.25) capped at 7."""
    bits = np.asarray(bits, dtype=np.uint8)
    y = 1.0 - 2.0 * bits + soft_sigma(ber) * rng.standard_normal(bits.shape)
    reliability = np.minimum(np.floor(np.abs(y) / SOFT_STEP), 7).astype(np.uint8)
    return ((y < 0).astype(np.uint8) << 3) | reliability


def random_codewords(count, k_bytes, rng):
    info = rng.integers(0, 256, size=(count, k_bytes), dtype=np.uint8)
    return encode(info, k_bytes)


def reference_run(codewords, seed, chunk=250):
    """Failures and mean iterations at hard 1e-2 and soft 2.1e-2 over full-length codewords."""
    rows = []
    for name, ber, hard in (("hard", 1e-2, True), ("soft", 2.1e-2, False)):
        rng = np.random.default_rng(seed)
        flagged = wrong = 0
        iters = []
        raw = 0
        start = time.time()
        for first in range(0, codewords, chunk):
            n = min(chunk, codewords - first)
            line = random_codewords(n, K_BYTES, rng)
            bits = bytes_to_bits(line)
            samples = bsc_samples(bits, ber, rng) if hard else soft_samples(bits, ber, rng)
            raw += int(((samples >> 3) != bits).sum())
            decoded, it, ok = decode(samples, K_BYTES, hard=hard)
            sent = line_to_bits(line, K_BYTES)
            flagged += int((~ok).sum())
            wrong += int((ok & (decoded != sent).any(axis=1)).sum())
            iters.append(it)
        iters = np.concatenate(iters)
        rows.append((name, ber, codewords, raw / (codewords * N), flagged, wrong,
                     float(iters.mean()), int(iters.max()), time.time() - start))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--codewords", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    print(f"normalized min-sum, alpha {ALPHA}, cap {MAX_ITER} iterations, seed {args.seed}")
    print("channel  input BER  codewords  measured BER  uncorrectable  undetected  mean iter  max iter")
    for name, ber, n, raw, flagged, wrong, mean, most, secs in reference_run(args.codewords, args.seed):
        print(f"{name:7s}  {ber:9.3g}  {n:9d}  {raw:12.5f}  {flagged:13d}  {wrong:10d}  {mean:9.3f}  {most:8d}"
              f"  ({secs:.1f} s)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
