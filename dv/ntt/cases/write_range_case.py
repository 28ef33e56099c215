#!/usr/bin/env python3

import argparse
import importlib.util
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent.parent
TOP = 1 << 64

sys.dont_write_bytecode = True
spec = importlib.util.spec_from_file_location("build_ntt_case", ROOT / "dv" / "gen" / "build_ntt_case.py")
build = importlib.util.module_from_spec(spec)
spec.loader.exec_module(build)


def write_range(case):
    """Jobs whose destination crosses 2^64 while the source and the scratch stay below it, each
    followed by a clean job."""
    width = case.width
    p = build.test_prime(case) if width == 64 else build.ntt_prime(255, 32, case.rng)
    case.context(0, p)
    t = case.tile_log
    elem = build.ELEM_BYTES

    # one vector whose second 512 bytes lie past 2^64
    k = 5
    case.add_job(0, k, 1, dst=TOP - 512)
    case.add_job(0, 4, 2)

    # the last of three vectors crosses, in the second tile when two vectors share a tile
    stride = (1 << k) * elem + 64
    case.add_job(0, k, 3, stride=stride, dst=TOP - 2 * stride - 512)
    case.add_job(0, 4, 2)

    # two passes, where only the first segment of the last pass lies below 2^64
    k = t + 2
    segment = (1 << (t - (k + 1) // 2)) * elem
    case.add_job(0, k, 1, dst=TOP - segment)
    case.add_job(0, 3, 3)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cfg", choices=sorted(build.CONFIGS), default="test")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    args.contexts = None
    args.gaps = None
    args.latency = None
    args.knob = []
    case = build.Case(args)
    write_range(case)
    case.write(args.out)


if __name__ == "__main__":
    main()
