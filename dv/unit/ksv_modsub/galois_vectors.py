#!/usr/bin/env python3
"""Write (a - b) mod p reference vectors for the ksv_modsub testbench, computed with galois."""

import pathlib
import random
import sys

import galois

BLS12_381_R = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001

# Each prime comes with a known generator of its multiplicative group. Passing it skips
# galois's own search, which factors p - 1 and takes minutes at 255 bits.
WIDE_PRIMES = [(BLS12_381_R, 7), (2**64 - 2**32 + 1, 7), (2**255 - 19, 2)]

# The 64-bit build takes moduli below 2^63
NARROW_PRIMES = [(2**61 - 1, 37), (2**63 - 25, 3)]


def main():
    out = pathlib.Path(sys.argv[1]) / "modsub_vectors.txt"
    primes = NARROW_PRIMES if len(sys.argv) > 2 and sys.argv[2] == "narrow" else WIDE_PRIMES
    rng = random.Random(382)
    lines = []
    for p, generator in primes:
        field = galois.GF(p, primitive_element=generator, verify=False)
        operands = [0, 1, p - 1, p - 2, p // 2, p // 2 + 1] + [rng.randrange(p) for _ in range(4)]
        for a in operands:
            for b in operands[:6] + [a, (a + 1) % p]:
                value = int(field(a) - field(b))
                lines.append(f"{p:x} {a:x} {b:x} {value:x}")
    out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
