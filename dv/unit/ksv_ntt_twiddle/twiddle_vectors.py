#!/usr/bin/env python3
"""Write the NTT moduli and roots, with galois checks of the powers that the twiddle testbench uses.

Usage: twiddle_vectors.py <width> <out file>

The field lines are those of the lane testbench's generator (dv/unit/ksv_ntt_bfly/ntt_field.py).
After each come
  mont <a> <b> <a * b * R^-1>
  pow <a> <b> <e> <a * b^e>
in hex, computed with galois.
"""

import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "ksv_ntt_bfly"))

import ntt_field  # noqa: E402


def main():
    width = int(sys.argv[1])
    out = pathlib.Path(sys.argv[2])
    rng = random.Random(ntt_field.MODULUS_SEED + 2 * width)
    lines = []
    for p, log_order in ntt_field.moduli(width):
        field = ntt_field.field_of(p)
        root = ntt_field.root_of_order(field, p, log_order)
        mont_one = 2**width % p
        ninv = (-pow(p, -1, 2**64)) % 2**64
        lines.append(f"field {p:x} {int(root):x} {log_order:x} {mont_one:x} {ninv:x}")
        r_inv = field(mont_one) ** -1
        for _ in range(3):
            a, b = rng.randrange(p), rng.randrange(p)
            lines.append(f"mont {a:x} {b:x} {int(field(a) * field(b) * r_inv):x}")
        # Geometric factors as the streams make them, and powers of the root up to its order
        for exponent in [0, 1, 2, 3, 2**log_order - 1, 2**log_order, rng.randrange(2**32)]:
            a = rng.randrange(1, p)
            b = rng.choice([int(root), rng.randrange(1, p), p - 1])
            lines.append(f"pow {a:x} {b:x} {exponent:x} {int(field(a) * field(b) ** exponent):x}")
    out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
