"""Fixed-point layered min-sum of the decoder unit, from its design description.

Integers in half-LLR units: channel 2 x (reliability + 1) or 8 in hard mode,
known zeros 256, fold input |Q| clamped at 41, messages (3m + 1) >> 2. The
result should match the hardware codeword for codeword, iterations included.
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import ldpc  # noqa: E402

KNOWN = 256
HARD = 8
CLAMP = 41


def initial_posteriors(samples, k_bytes, hard, received=None):
    """Channel values of (n, 8*k_bytes + 2688) line samples, known zeros included."""
    samples = np.asarray(samples, dtype=np.uint8)
    sign = np.where(samples & 8, -1, 1)
    magnitude = np.full(samples.shape, HARD) if hard else 2 * ((samples & 7).astype(np.int64) + 1)
    if received is not None:
        line_index = np.arange(samples.shape[1])[None, :]
        magnitude = np.where(line_index < np.asarray(received)[:, None], magnitude, 0)
    post = np.full((samples.shape[0], ldpc.N), KNOWN, dtype=np.int32)
    post[:, ldpc.line_positions(k_bytes)] = sign * magnitude
    return post


def layer(post, msg, r):
    """One layer of row r on every codeword, in place. Returns the hard
    decisions read and those written, both in check order."""
    slot = np.arange(ldpc.ROW_WEIGHT)[None, :, None]
    index = ldpc.ROW_INDEX[r]
    read = post[:, index]
    q = read - msg[:, r]
    negative = q < 0
    mag = np.minimum(np.abs(q), CLAMP)
    parity = np.bitwise_xor.reduce(negative, axis=1)
    first = np.argmin(mag, axis=1)
    min1 = np.take_along_axis(mag, first[:, None, :], axis=1)
    min2 = np.where(slot == first[:, None, :], 1 << 20, mag).min(axis=1, keepdims=True)
    size = np.where(slot == first[:, None, :], (3 * min2 + 1) >> 2, (3 * min1 + 1) >> 2)
    new = np.where(negative ^ parity[:, None, :], -size, size)
    msg[:, r] = new
    written = q + new
    post[:, index] = written
    return read < 0, written < 0


def decode(samples, k_bytes, hard, max_iter=12, received=None):
    """Returns (bits, iterations, ok) for line samples (n, 8*k_bytes + 2688).

    received gives, per codeword, how many line samples arrived; the rest are
    erasures with LLR 0.
    """
    post = initial_posteriors(samples, k_bytes, hard, received)
    count = post.shape[0]
    msg = np.zeros((count, ldpc.ROWS, ldpc.ROW_WEIGHT, ldpc.Z), dtype=np.int32)
    iterations = np.full(count, max_iter)
    ok = np.zeros(count, dtype=bool)
    result = np.zeros((count, ldpc.N), dtype=np.uint8)
    active = np.arange(count)
    for it in range(1, max_iter + 1):
        holds = np.ones(len(active), dtype=bool)
        steady = np.ones(len(active), dtype=bool)
        for r in range(ldpc.ROWS):
            hard_read, hard_written = layer(post, msg, r)
            holds &= ~np.bitwise_xor.reduce(hard_read, axis=1).any(axis=1)
            steady &= ~(hard_written != hard_read).any(axis=(1, 2))
        done = holds & steady
        if done.any() or it == max_iter:
            finish = done if it < max_iter else np.ones(len(active), dtype=bool)
            which = active[finish]
            result[which] = post[finish] < 0
            iterations[which] = it
            ok[which] = done[finish]
            keep = ~finish
            active, post, msg = active[keep], post[keep], msg[keep]
            if len(active) == 0:
                break
    return result, iterations, ok


# block columns of each row, in read order
ROW_COLS = ldpc.ROW_INDEX[:, :, 0] // ldpc.Z


def run_layers(samples, k_bytes, hard, layers, received=None):
    """Hard decisions (17280 bits) of one codeword halted after a number of
    layers, with no stop rule.

    Also returns whether every row syndrome flag of the earlier forced-stop
    rule would have been set: a row's flag is set by its own layer when its
    checks are satisfied, and cleared by any later flip in one of its columns.
    """
    post = initial_posteriors(np.asarray(samples)[None, :], k_bytes, hard,
                              None if received is None else [received])
    msg = np.zeros((1, ldpc.ROWS, ldpc.ROW_WEIGHT, ldpc.Z), dtype=np.int32)
    flags = np.zeros(ldpc.ROWS, dtype=bool)
    for step in range(layers):
        r = step % ldpc.ROWS
        hard_read, hard_written = layer(post, msg, r)
        flipped = set(ROW_COLS[r][(hard_written[0] != hard_read[0]).any(axis=1)])
        for row in range(ldpc.ROWS):
            if flipped & set(ROW_COLS[row]):
                flags[row] = False
        flags[r] = not np.bitwise_xor.reduce(hard_written[0], axis=0).any()
    return (post[0] < 0).astype(np.uint8), bool(flags.all())
