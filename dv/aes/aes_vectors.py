#!/usr/bin/env python3
"""AES unit testbench vectors: keys, downstream TC words and upstream events,
with expected outputs computed by the cryptography package."""

import argparse
import os
import random

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

DESC_DEPTH = 128
EVENT_W = 64


def keystream(key, counter):
    """One 16-byte keystream block: AES-CTR of zeros from this counter block."""
    encryptor = Cipher(algorithms.AES(key), modes.CTR(counter.to_bytes(16, "big"))).encryptor()
    return encryptor.update(bytes(16)) + encryptor.finalize()


def ds_counter(frame, block):
    return (frame << 76) | block


def us_counter(frame, start, block):
    return (1 << 127) | (frame << 76) | (start << 59) | block


def xor_bytes(data, stream):
    return bytes(a ^ b for a, b in zip(data, stream))


def bus_hex(data):
    """Bus bytes as hex, byte 0 in the least significant bits."""
    return data[::-1].hex()


def make_keys(rng, onus):
    return {(onu, slot): rng.randbytes(16) for onu in onus for slot in (0, 1)}


def downstream(rng, keys, onus, words, frame_base):
    """TC words of a few short frames with random marked blocks."""
    lines = []
    frame = frame_base
    index = 0
    for number in range(words):
        first = index == 0
        last = index == 30 or number == words - 1
        data = rng.randbytes(32)
        crypt = 0
        onu = [0, 0]
        slot = [0, 0]
        for block in range(2):
            if rng.random() < 0.7:
                onu[block] = rng.choice(onus)
                slot[block] = rng.randrange(2)
                lanes = rng.choice([1, 2, 3, 3, 3])
                crypt |= lanes << (2 * block)
        out = bytearray(data)
        for block in range(2):
            if not crypt >> (2 * block) & 3:
                continue
            stream = keystream(keys[(onu[block], slot[block])], ds_counter(frame, 2 * index + block))
            for lane in range(2):
                if crypt >> (2 * block + lane) & 1:
                    base = 16 * block + 8 * lane
                    out[base:base + 8] = xor_bytes(data[base:base + 8], stream[8 * lane:8 * lane + 8])
        lines.append(f"{int(first)} {int(last)} {frame:013x} {crypt:x} {onu[0]:02x} {onu[1]:02x} "
                     f"{slot[0]} {slot[1]} {bus_hex(data)} {bus_hex(bytes(out))}")
        index += 1
        if last:
            index = 0
            frame += 1
    return lines


def upstream(rng, keys, onus, bursts, sync_frame):
    """Descriptors ahead of the events of their bursts. Two bursts of one ONU
    often share a frame, and near the end the descriptors run more than the
    table depth ahead, so some bursts find their entry overwritten."""
    lines = [f"S {sync_frame:013x}"]
    table = {}
    pending = []
    seq = rng.randrange(1 << 16)
    low = sync_frame & 0xFFFF
    plan = []
    last_data = None
    for number in range(bursts):
        frame = (sync_frame + rng.randrange(-2, 3)) & ((1 << 51) - 1)
        onu = rng.choice(onus)
        if last_data and rng.random() < 0.5:
            frame, onu = last_data
        last_data = (frame, onu)
        plan.append((seq, frame, onu, rng.randrange(78125), rng.choice([0, 0, 0, 2])))
        if rng.random() < 0.15:
            seq = (seq + 1) & 0xFFFF
            plan.append((seq, frame, 0xFF, rng.randrange(78125), 1))
        seq = (seq + 1) & 0xFFFF
    assert low == sync_frame & 0xFFFF

    # bursts that never come, which take the aligner far ahead at the end
    ghosts = [((seq + number) & 0xFFFF, sync_frame, onus[0], rng.randrange(78125), 0)
              for number in range(DESC_DEPTH + 8)]
    overrun = len(plan) - 6
    plan += ghosts

    issued = 0
    unmatched = 0
    multiburst = 0
    seen = set()
    for position, burst in enumerate(plan[:overrun + 6]):
        lead = rng.randrange(2, 40) if position < overrun else len(plan)
        while issued < len(plan) and issued <= position + lead:
            seq_d, frame_d, onu_d, start_d, kind_d = plan[issued]
            lines.append(f"D {seq_d:04x} {frame_d & 0xFFFF:04x} {start_d:05x} {kind_d}")
            if kind_d != 1:
                table[seq_d % DESC_DEPTH] = (seq_d, frame_d, start_d)
            issued += 1
        seq_b, frame_b, onu_b, start_b, kind_b = burst
        if kind_b == 1:
            continue
        entry = table.get(seq_b % DESC_DEPTH)
        hit = entry is not None and entry[0] == seq_b
        if hit and (onu_b, frame_b) in seen:
            multiburst += 1
        seen.add((onu_b, frame_b))
        lanes = rng.randrange(3, 40)
        for lane in range(lanes):
            payload = lane >= 2 and rng.random() < 0.8
            key = rng.choice([0, 1, 2, 3, 2, 3]) if payload else rng.randrange(4)
            data = rng.randbytes(8)
            bad = int(rng.random() < 0.05)
            event = rng.getrandbits(EVENT_W)
            out = data
            out_bad = bad
            if payload and key >= 2:
                if hit:
                    stream = keystream(keys[(onu_b, key & 1)], us_counter(frame_b, start_b, lane >> 1))
                    half = lane & 1
                    out = xor_bytes(data, stream[8 * half:8 * half + 8])
                else:
                    out_bad = 1
                    unmatched += 1
            lines.append(f"E {int(payload)} {key} {onu_b:02x} {lane:05x} {seq_b:04x} "
                         f"{bus_hex(data)} {bad} {event:016x} {bus_hex(out)} {out_bad}")
    lines.append(f"U {unmatched}")
    lines.append(f"M {multiburst}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--onus", type=int, default=128)
    parser.add_argument("--words", type=int, default=400)
    parser.add_argument("--bursts", type=int, default=120)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    onus = sorted(rng.sample(range(args.onus), min(args.onus, 6)))
    keys = make_keys(rng, onus)
    frame_base = rng.getrandbits(51)
    # the upstream frame counter sits near a 2^16 wrap to test the extension
    sync_frame = (rng.getrandbits(35) << 16) | 0xFFFE

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "keys.txt"), "w") as handle:
        for (onu, slot), key in sorted(keys.items()):
            handle.write(f"{onu:02x} {slot} {key.hex()}\n")
    with open(os.path.join(args.out, "ds.txt"), "w") as handle:
        handle.write("\n".join(downstream(rng, keys, onus, args.words, frame_base)) + "\n")
    zero_keys = {(onu, slot): bytes(16) for onu in onus for slot in (0, 1)}
    with open(os.path.join(args.out, "ds_zero.txt"), "w") as handle:
        handle.write("\n".join(downstream(rng, zero_keys, onus, 80, frame_base + 7)) + "\n")
    with open(os.path.join(args.out, "us.txt"), "w") as handle:
        handle.write("\n".join(upstream(rng, keys, onus, args.bursts, sync_frame)) + "\n")


if __name__ == "__main__":
    main()
