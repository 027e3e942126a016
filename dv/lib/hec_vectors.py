#!/usr/bin/env python3
"""Write HEC test vectors: fields, expected structure, and corrupted copies."""
import random
import sys

POLY = 0x201B  # x^13 + x^4 + x^3 + x + 1


def remainder(value, bits):
    register = 0
    for index in range(bits - 1, -1, -1):
        register = (register << 1) | ((value >> index) & 1)
        if register & 0x2000:
            register ^= POLY
    return register


def main(path, count, seed):
    rng = random.Random(seed)
    with open(path, "w") as out:
        for _ in range(count):
            fields = rng.getrandbits(51)
            hec = remainder(fields << 13, 64)
            word = (fields << 13) | hec
            assert remainder(word, 64) == 0
            kind = rng.choice(["clean", "single", "double"])
            received = word
            if kind == "single":
                received ^= 1 << rng.randrange(64)
            elif kind == "double":
                first, second = rng.sample(range(64), 2)
                received ^= (1 << first) | (1 << second)
            syndrome = remainder(received, 64)
            ok = int(syndrome == 0)
            corrected = int(kind == "single")
            # a double error is never corrected to the sent word; report whether it is flagged
            out.write(f"{fields:013x} {word:016x} {received:016x} {ok} {corrected} {kind[0]}\n")


if __name__ == "__main__":
    main(sys.argv[1], int(sys.argv[2]), int(sys.argv[3]))
