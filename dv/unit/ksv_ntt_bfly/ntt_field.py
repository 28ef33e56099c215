#!/usr/bin/env python3
"""Write NTT-friendly moduli, roots of unity and galois check vectors for the NTT unit testbenches.

Usage: ntt_field.py <width> <out file>

Each modulus line is "field <p> <root> <log order> <mont_one> <ninv>" in hex, with the root of
order exactly 2^(log order). The check lines that follow a modulus are
  mont <a> <b> <a * b * R^-1>
  dft <log n> <w> then 2^(log n) lines <x[n]> <X[n]>
  wht <log n> then 2^(log n) lines <x[n]> <sum over i of x[i] * (-1)^popcount(i & bitrev(n))>
all computed with galois.
"""

import pathlib
import random
import sys

import galois

BLS12_381_R = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001
GOLDILOCKS = 2**64 - 2**32 + 1

# Fixed, so that every run tests the same moduli
MODULUS_SEED = 4099


def two_adic_prime(bits, log_order, rng):
    """A prime of exactly the given bit length with 2^log_order dividing p - 1."""
    while True:
        high = rng.getrandbits(bits - log_order) | (1 << (bits - log_order - 1))
        p = (high << log_order) | 1
        while p.bit_length() == bits:
            if galois.is_prime(p):
                return p
            p += 1 << log_order


def moduli(width):
    """(modulus, log order of the root to give) for an element width."""
    rng = random.Random(MODULUS_SEED)
    if width == 64:
        log_order = 16
        chosen = [two_adic_prime(63, log_order, rng), two_adic_prime(63, log_order, rng),
                  two_adic_prime(62, log_order, rng), two_adic_prime(48, log_order, rng),
                  two_adic_prime(33, log_order, rng), 65537]
    else:
        log_order = 24
        chosen = [BLS12_381_R, GOLDILOCKS] + [two_adic_prime(bits, log_order, rng)
                                              for bits in (65, 127, 128, 129, 255)]
    return [(p, log_order) for p in chosen]


def field_of(p):
    # The primitive element is never used. Searching for one would factor p - 1, and lookup
    # tables, which small fields get by default, would need a true one.
    return galois.GF(p, primitive_element=2, verify=False, compile="python-calculate")


def root_of_order(field, p, log_order):
    """An element of multiplicative order exactly 2^log_order."""
    for base in range(2, 1000):
        root = field(base) ** ((p - 1) >> log_order)
        if root ** (2 ** (log_order - 1)) == field(p - 1):
            return root
    raise SystemExit(f"no root of order 2^{log_order} mod {p:x}")


def field_lines(p, log_order, width, rng):
    field = field_of(p)
    root = root_of_order(field, p, log_order)
    radix = 2**width
    mont_one = radix % p
    ninv = (-pow(p, -1, 2**64)) % 2**64
    lines = [f"field {p:x} {int(root):x} {log_order:x} {mont_one:x} {ninv:x}"]

    r_inv = field(mont_one) ** -1
    for a, b in [(0, 1), (p - 1, p - 1), (1, mont_one)] + [(rng.randrange(p), rng.randrange(p))
                                                          for _ in range(3)]:
        lines.append(f"mont {a:x} {b:x} {int(field(a) * field(b) * r_inv):x}")

    for log_n in (1, 2, 3):
        w = root ** (2 ** (log_order - log_n))
        x = [rng.choice([0, p - 1, rng.randrange(p)]) for _ in range(2**log_n)]
        lines.append(f"dft {log_n:x} {int(w):x}")
        for j in range(2**log_n):
            value = sum((field(x[n]) * w ** (n * j) for n in range(2**log_n)), field(0))
            lines.append(f"{x[j]:x} {int(value):x}")

    log_n = 3
    x = [rng.randrange(p) for _ in range(2**log_n)]
    lines.append(f"wht {log_n:x}")
    for j in range(2**log_n):
        row = int(f"{j:0{log_n}b}"[::-1], 2)
        value = field(0)
        for n in range(2**log_n):
            value = value - field(x[n]) if bin(n & row).count("1") % 2 else value + field(x[n])
        lines.append(f"{x[j]:x} {int(value):x}")
    return lines


def main():
    width = int(sys.argv[1])
    out = pathlib.Path(sys.argv[2])
    rng = random.Random(MODULUS_SEED + width)
    lines = []
    for p, log_order in moduli(width):
        if p.bit_length() > width - 1:
            raise SystemExit(f"modulus {p:x} does not fit an element of {width} bits")
        lines += field_lines(p, log_order, width, rng)
    out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
