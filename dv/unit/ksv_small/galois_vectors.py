#!/usr/bin/env python3
"""Write s * w mod p reference vectors for the ksv_small testbench, computed with galois."""

import pathlib
import random
import sys

import galois

BLS12_381_R = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001

# Each prime comes with a known generator of its multiplicative group. Passing it skips
# galois's own search, which factors p - 1 and takes minutes at 255 bits.
PRIMES = [(BLS12_381_R, 7), (2**64 - 2**32 + 1, 7), (2**255 - 19, 2)]
COEFS = [0, 1, -1, 2, 2**30 - 1, -(2**30)]


def main():
    out = pathlib.Path(sys.argv[1]) / "small_vectors.txt"
    rng = random.Random(381)
    lines = []
    for p, generator in PRIMES:
        field = galois.GF(p, primitive_element=generator, verify=False)
        elems = [0, 1, p - 1] + [rng.randrange(p) for _ in range(6)]
        coefs = COEFS + [rng.randrange(-(2**30), 2**30) for _ in range(4)]
        for s in coefs:
            for w in rng.sample(elems, 4) + [0]:
                value = int(field(s % p) * field(w))
                lines.append(f"{p:x} {s} {w:x} {value:x}")
    out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
