#!/usr/bin/env python3
"""Decoder testbench glue: write noisy codeword streams, then score the decoded output."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import ldpc  # noqa: E402

import dec_fixed  # noqa: E402

MIN_INFO = 8
TAIL_MIN_INFO = 8


def word_hex(samples):
    """One 640-bit receiver word, sample 0 in the least significant nibble."""
    padded = np.zeros(160, dtype=np.uint8)
    padded[:len(samples)] = samples
    return "".join("%x" % v for v in padded[::-1])


def pick_length(rng, lengths, index):
    if lengths == "captail":
        return ldpc.K_BYTES if index % 2 == 0 else TAIL_MIN_INFO
    if lengths == "burst3":
        return ldpc.K_BYTES if index % 3 != 2 else int(rng.integers(MIN_INFO, ldpc.K_BYTES + 1))
    if lengths == "full":
        return ldpc.K_BYTES
    if lengths == "tail":
        return TAIL_MIN_INFO
    choice = rng.random()
    if choice < 0.5:
        return ldpc.K_BYTES
    if choice < 0.65:
        return MIN_INFO
    return int(rng.integers(MIN_INFO, ldpc.K_BYTES + 1))


def noisy_codeword(rng, args, k_bytes, seq, first, last, status=0):
    """Stimulus lines and record of one codeword through the channel."""
    info = rng.integers(0, 256, size=(1, k_bytes), dtype=np.uint8)
    line = ldpc.encode(info, k_bytes)[0]
    bits = ldpc.bytes_to_bits(line)
    if args.channel == "hard":
        samples = ldpc.bsc_samples(bits, args.ber, rng)
    else:
        samples = ldpc.soft_samples(bits, args.ber, rng)
    words = [samples[i:i + 160] for i in range(0, len(samples), 160)]
    counts = [len(w) for w in words]
    received = len(samples)
    if args.short and rng.random() < args.short:
        # cut as the aligner does: a closing word of zero samples replaces
        # word c, with count 0 or the count that word would have had. In
        # the last word only count 0 tells the decoder that it is short.
        cut = int(rng.integers(1, len(words)))
        received = 160 * cut
        close_count = 0 if rng.random() < 0.5 or cut == len(words) - 1 else counts[cut]
        words = words[:cut] + [np.zeros(0, dtype=np.uint8)]
        counts = counts[:cut] + [close_count]
    lines = [f"C {seq & 0xffff} {k_bytes} {len(words)} {int(first)} {int(last)} {status}"]
    for w, c in zip(words, counts):
        lines.append(f"{c} {word_hex(w)}")
    return lines, ("C", seq, k_bytes, info[0], samples, received)


def generate_random(args, rng):
    """Bursts of one to three codewords sharing a sequence number, some led by
    a burst token of their own, some ended by a rest token."""
    records = []
    lines = []
    seq = 0
    burst_left = 0
    rest_counts = [int(v) for v in args.rest_counts.split(":")] if args.rest else []
    rest_index = 0
    has_rest = False
    burst_seq = 0
    first = True
    last_len = 0
    for index in range(args.codewords):
        if burst_left == 0:
            burst_left = int(rng.integers(1, 4))
            if args.gap:
                lines.append(f"G {int(rng.integers(0, args.gap + 1))}")
            if rng.random() < args.empty:
                lines.append(f"E {seq & 0xffff}")
                records.append(("E", seq))
                seq += 1
            has_rest = bool(args.rest) and rng.random() < args.rest
            burst_seq = seq
            seq += 1
            first = True
        burst_left -= 1
        k_bytes = pick_length(rng, args.lengths, index)
        last = burst_left == 0 and not has_rest
        more, record = noisy_codeword(rng, args, k_bytes, burst_seq, first, last)
        lines += more
        records.append(record)
        first = False
        last_len = k_bytes
        if burst_left == 0 and has_rest:
            r = rest_counts[rest_index % len(rest_counts)]
            rest_index += 1
            lines.append(f"R {burst_seq & 0xffff} {r} {last_len}")
            records.append(("R", burst_seq, r))
    return records, lines


def generate_runs(args, rng):
    """Output held so that the order queue fills, then released one item at a
    time. Each X line is the dropped item that the stream rules give for the
    run before it: newest sequence number, oldest, codewords of the newest
    burst and burst tokens in the run."""
    records = []
    lines = ["H"]
    full = ldpc.K_BYTES

    def codeword(seq, first, last, k_bytes=full, status=0):
        more, record = noisy_codeword(rng, args, k_bytes, seq, first, last, status)
        lines.extend(more)
        records.append(record)

    def token(seq):
        lines.append(f"E {seq}")
        records.append(("E", seq))

    def rest(seq, r, k_bytes):
        lines.append(f"R {seq} {r} {k_bytes}")
        records.append(("R", seq, r))

    # four codewords in the output entries and four in the input slots
    for n in range(8):
        codeword(0, n == 0, n == 7, full if n < 7 else 400)
    # then one finds the input buffer full
    lines.append("G 300")
    codeword(1, True, True, 600)
    lines.append("X 1 1 1 0")
    # burst tokens up to the 32 entries of the order queue
    for seq in range(2, 25):
        token(seq)
    lines.append("G 20")
    # across bursts, ending on a rest token: 2 codewords and 5
    token(25)
    codeword(26, True, False)
    codeword(26, False, False)
    rest(26, 5, 900)
    lines += ["X 26 25 7 1", "W 1", "G 10"]
    # within one burst
    codeword(27, True, False)
    codeword(27, False, False)
    codeword(27, False, False)
    lines += ["X 27 27 3 0", "W 1", "G 10"]
    # the same burst, ending on its last codeword
    codeword(27, False, False)
    codeword(27, False, True, 100)
    lines += ["X 27 27 2 0", "W 1", "G 10"]
    # a burst token, then a whole burst
    token(28)
    codeword(29, True, False)
    codeword(29, False, True, 8)
    lines += ["X 29 28 2 1", "W 1", "G 10"]
    # a codeword and a long rest token of one burst
    codeword(30, True, False)
    rest(30, 180, 1200)
    lines += ["X 30 30 181 0", "W 1", "G 10"]
    # the last codeword of a burst, then a discovery response, which counts 0
    codeword(31, False, True, 300)
    codeword(32, True, True, 32, status=3)
    lines += ["X 32 31 0 0", "W 1", "G 10"]
    # three burst tokens, then a whole burst
    for seq in (33, 34, 35):
        token(seq)
    codeword(36, True, False)
    codeword(36, False, True, 200)
    lines += ["X 36 33 2 3", "W 1", "G 10"]
    # a run that ends on the second of two discovery responses of one quiet
    # window; then three burst tokens that the queue takes, and a run that
    # ends on the first of two, the second starting a run of its own
    codeword(37, True, True, 100)
    codeword(38, True, True, 32, status=3)
    codeword(38, True, True, 32, status=3)
    lines += ["X 38 37 0 0", "W 1", "G 10"]
    for seq in (39, 40, 41):
        token(seq)
    codeword(42, True, True, 100)
    codeword(43, True, True, 32, status=3)
    lines += ["X 43 42 0 0", "W 1", "G 10"]
    codeword(43, True, True, 32, status=3)
    lines += ["X 43 43 0 0", "W 1", "G 10"]
    lines += ["U", "G 600"]
    # traffic goes on normally after the runs
    codeword(44, True, False)
    rest(44, 3, 500)
    codeword(45, True, True, 200)
    return records, lines


def generate(args):
    rng = np.random.default_rng(args.seed)
    if args.scenario == "runs":
        records, lines = generate_runs(args, rng)
    else:
        records, lines = generate_random(args, rng)
    with open(os.path.join(args.out, args.name + ".stim"), "w") as f:
        f.write("\n".join(lines) + "\n")
    np.save(os.path.join(args.out, args.name + ".npy"),
            np.array([(r[0], r[1], r[2] if r[0] in ("C", "R") else 0,
                       r[3] if r[0] == "C" else None, r[4] if r[0] == "C" else None,
                       r[5] if r[0] == "C" else 0)
                      for r in records], dtype=object), allow_pickle=True)
    codewords = sum(1 for r in records if r[0] == "C")
    tokens = sum(1 for r in records if r[0] == "E")
    rests = sum(1 for r in records if r[0] == "R")
    print(f"{args.name}: {codewords} codewords, {tokens} burst tokens, {rests} rest tokens, "
          f"{args.channel} channel at BER {args.ber}")
    return 0


def read_output(path):
    """Output items by arrival index, the arrivals lost to a reset, and the
    layers that each forced codeword finished."""
    items = {}
    lost = set()
    layers = {}
    for line in open(path):
        parts = line.split()
        if parts and parts[0] == "L":
            lost.add(int(parts[1]))
        if parts and parts[0] == "F":
            layers[int(parts[1])] = int(parts[2])
        # M: an older arrival of the run that a dropped item stands for
        if not parts or parts[0] not in ("O", "M"):
            continue
        index, seq, empty, dropped, iters, corrected, ok, forced, nbytes = (int(v) for v in parts[1:10])
        data = bytes.fromhex(parts[10]) if nbytes else b""
        items[index] = dict(seq=seq, empty=empty, dropped=dropped, merged=parts[0] == "M",
                            iters=iters, corrected=corrected, ok=ok, forced=forced,
                            data=np.frombuffer(data, dtype=np.uint8))
    return items, lost, layers


def score(args):
    hard = args.channel == "hard"
    loaded = np.load(os.path.join(args.out, args.name + ".npy"), allow_pickle=True)
    outputs, lost_in_reset, forced_layers = read_output(os.path.join(args.out, args.name + ".out"))
    if lost_in_reset:
        # arrivals in the unit at a reset are gone and leave the comparison
        print(f"{args.name}: {len(lost_in_reset)} items lost to the reset")
    # records by arrival index: kind, seq, length, information, samples, received
    records = [(i, r) for i, r in enumerate(loaded) if i not in lost_in_reset]
    passed = failed = 0

    def check(condition, text):
        nonlocal passed, failed
        if condition:
            passed += 1
        else:
            failed += 1
            print("FAIL", text)

    check(len(outputs) == len(records), f"{len(outputs)} output items for {len(records)} inputs")
    check(list(outputs) == [i for i, _ in records], "output items differ from the arrivals or their order")
    for i, r in records:
        out = outputs.get(i)
        if out is not None:
            check(out["seq"] == int(r[1]) & 0xffff, f"arrival {i}: sequence number {out['seq']}")

    # short codewords are compared with the fixed-point model only, because
    # the reference decoder has no erasures
    short = [(i, r) for i, r in records if r[0] == "C" and int(r[5]) < len(r[4])]
    short_index = {i for i, _ in short}
    short_good = short_clean = short_compared = 0
    for i, r in short:
        k_bytes = int(r[2])
        out = outputs.get(i)
        if out is None or out["dropped"]:
            continue
        bits, f_iters, f_ok = dec_fixed.decode(r[4][None, :], k_bytes, hard=hard, received=[int(r[5])])
        data = ldpc.bits_to_bytes(bits[0][:8 * k_bytes])
        same = len(out["data"]) == k_bytes and (out["data"] == data).all()
        if not out["forced"]:
            short_compared += 1
            check(out["iters"] == int(f_iters[0]) and same,
                  f"short codeword {i} ({int(r[5])} samples): {out['iters']} iterations, ok {out['ok']}; "
                  f"fixed-point model {int(f_iters[0])}, ok {int(f_ok[0])}, bytes {'equal' if same else 'differ'}")
        check(not out["ok"], f"short codeword {i} left with ok set")
        short_good += 1 if len(out["data"]) == k_bytes and (out["data"] == r[3]).all() else 0
        short_clean += 1 if f_ok[0] else 0
    if short:
        print(f"{args.name}: {len(short)} short codewords, {short_compared} compared with the model, "
              f"{short_good} with the bytes sent, {short_clean} ending with a zero syndrome in the model")

    # reference decoder on the same samples, grouped by length
    codewords = [(i, r) for i, r in records if r[0] == "C" and i not in short_index]
    ref_ok = {}
    ref_iters = {}
    by_length = {}
    for i, r in codewords:
        by_length.setdefault(int(r[2]), []).append((i, r))
    fixed = {}
    for k_bytes, group in by_length.items():
        samples = np.stack([g[4] for _, g in group])
        bits, iters, _ = ldpc.decode(samples, k_bytes, hard=hard)
        for (i, g), b, it in zip(group, bits, iters):
            sent = ldpc.bytes_to_bits(g[3])
            ref_ok[i] = bool((b[:8 * k_bytes] == sent).all())
            ref_iters[i] = int(it)
        if args.fixed:
            for first in range(0, len(group), 200):
                part = group[first:first + 200]
                bits, iters, ok = dec_fixed.decode(samples[first:first + 200], k_bytes, hard=hard)
                for (i, g), b, it, good in zip(part, bits, iters, ok):
                    fixed[i] = (ldpc.bits_to_bytes(b[:8 * k_bytes]), int(it), bool(good))

    dec_fail = ref_fail = undetected = dropped = forced = lost = 0
    iters = []
    for i, r in codewords:
        k_bytes = int(r[2])
        out = outputs.get(i)
        ref_fail += 0 if ref_ok[i] else 1
        if out is None:
            dec_fail += 1
            continue
        if out["dropped"]:
            dropped += 1
            dec_fail += 1
            continue
        if args.fixed and not out["forced"]:
            data, f_iters, f_ok = fixed[i]
            check(out["iters"] == f_iters and bool(out["ok"]) == f_ok
                  and len(out["data"]) == k_bytes and (out["data"] == data).all(),
                  f"codeword {i}: {out['iters']} iterations, ok {out['ok']}; "
                  f"fixed-point model {f_iters}, ok {int(f_ok)}, bytes "
                  f"{'equal' if len(out['data']) == k_bytes and (out['data'] == data).all() else 'differ'}")
        forced += out["forced"]
        lost += 1 if (out["forced"] and not out["ok"]) else 0
        iters.append(out["iters"])
        good = len(out["data"]) == k_bytes and (out["data"] == r[3]).all()
        if not good:
            dec_fail += 1
            if out["ok"]:
                undetected += 1
        else:
            # corrected information bits from the transmitted word and the channel
            sent = ldpc.bytes_to_bits(r[3])
            channel = (r[4][:8 * k_bytes] >> 3) & 1
            check(out["corrected"] == int((sent != channel).sum()),
                  f"codeword {i}: corrected {out['corrected']}, channel flipped {(sent != channel).sum()}")
        check(1 <= out["iters"] <= 12 or out["forced"], f"codeword {i}: {out['iters']} iterations")
    for i, out in outputs.items():
        if out["empty"]:
            check(len(out["data"]) == 0, f"empty token {i} carries data")

    # A forced codeword is compared with the fixed-point model halted after
    # the same layers: its bytes must be the model's, and ok must be set
    # exactly when the model's hard decisions satisfy every parity check (a
    # short codeword never has ok).
    zero_syndrome = nonzero_syndrome = stale_flags = 0
    for i, r in records:
        out = outputs.get(i)
        if r[0] != "C" or out is None or out["dropped"] or not out["forced"]:
            continue
        k_bytes = int(r[2])
        if i not in forced_layers:
            check(False, f"forced codeword {i} without its layer count")
            continue
        layers = forced_layers[i]
        is_short = i in short_index
        bits, flags_ok = dec_fixed.run_layers(r[4], k_bytes, hard, layers,
                                              received=int(r[5]) if is_short else None)
        clean = bool(ldpc.check(bits))
        data = ldpc.bits_to_bytes(bits[:8 * k_bytes])
        same = len(out["data"]) == k_bytes and (out["data"] == data).all()
        check(same and out["iters"] == (layers + 6) // 7 and bool(out["ok"]) == (clean and not is_short),
              f"forced codeword {i} after {layers} layers: {out['iters']} iterations, ok {out['ok']}; "
              f"fixed-point model {(layers + 6) // 7}, zero syndrome {int(clean)}, bytes "
              f"{'equal' if same else 'differ'}")
        if not is_short:
            zero_syndrome += clean
            nonzero_syndrome += not clean
            stale_flags += clean and not flags_ok
    if forced_layers:
        print(f"{args.name}: forced codewords with a zero syndrome {zero_syndrome} ({stale_flags} of them with "
              f"a row flag cleared or never set), with a nonzero syndrome {nonzero_syndrome}")
    if args.forced_cases:
        check(stale_flags > 0, "no forced codeword with a zero syndrome and a stale row flag")
        check(nonzero_syndrome > 0, "no forced codeword with a nonzero syndrome")

    limit = 1.5 * ref_fail + 2
    mean_dec = float(np.mean(iters)) if iters else 0.0
    mean_ref = float(np.mean([ref_iters[i] for i, _ in codewords]))
    print(f"{args.name}: {len(codewords)} codewords, decoder failures {dec_fail}, NumPy failures {ref_fail}, "
          f"limit {limit:.1f}, undetected {undetected}, dropped {dropped}, forced {forced}, lost {lost}")
    print(f"{args.name}: mean iterations decoder {mean_dec:.3f}, NumPy {mean_ref:.3f}")
    if args.expect == "ber":
        check(dec_fail <= limit, f"decoder failures {dec_fail} over the limit {limit:.1f}")
        check(dropped == 0, f"{dropped} codewords dropped")
    if args.no_lost:
        check(lost == 0 and dropped == 0, f"{lost} codewords lost to overflow, {dropped} dropped")
    if args.expect == "overflow":
        merged = sum(1 for it in outputs.values() if it["merged"])
        print(f"{args.name}: {merged} arrivals merged into overflow placeholders")
        check(merged > 0, "no arrival met a full order queue")
    if args.expect == "nodrop":
        check(dropped == 0, f"{dropped} codewords dropped")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["gen", "score"])
    parser.add_argument("--out", required=True)
    parser.add_argument("--name", required=True)
    parser.add_argument("--codewords", type=int, default=20)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channel", choices=["hard", "soft"], default="hard")
    parser.add_argument("--ber", type=float, default=1e-2)
    parser.add_argument("--lengths", choices=["full", "mixed", "tail", "captail", "burst3"], default="mixed")
    parser.add_argument("--empty", type=float, default=0.0)
    parser.add_argument("--gap", type=int, default=0)
    parser.add_argument("--short", type=float, default=0.0, help="fraction of codewords cut short")
    parser.add_argument("--rest", type=float, default=0.0, help="fraction of bursts ended by a rest token")
    parser.add_argument("--rest-counts", default="1:4:180", help="rest token counts, used in turn, colon-separated")
    parser.add_argument("--scenario", choices=["random", "runs"], default="random")
    parser.add_argument("--no-lost", action="store_true")
    parser.add_argument("--forced-cases", action="store_true",
                        help="require forced codewords with zero and nonzero syndromes")
    parser.add_argument("--fixed", action="store_true", help="also compare with the fixed-point model")
    parser.add_argument("--expect", choices=["ber", "nodrop", "none", "overflow"], default="ber")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    return generate(args) if args.mode == "gen" else score(args)


if __name__ == "__main__":
    sys.exit(main())
