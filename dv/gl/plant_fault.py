#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

# ASAP7 flop with asynchronous reset and set, and the plain flop with the same D, CLK and QN
RESET_FLOP = "DFFASRHQNx1_ASAP7_75t_R"
PLAIN_FLOP = "DFFHQNx1_ASAP7_75t_R"


def main():
    parser = argparse.ArgumentParser(
        description="Copy a netlist with the reset of one flop removed, to show that the X test fails.")
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("flop", help="regular expression for the instance name of exactly one flop")
    parser.add_argument("--module", help="regular expression for the module that holds the flop")
    args = parser.parse_args()

    text = pathlib.Path(args.netlist).read_text()
    instance = re.compile(rf"^(\s*){RESET_FLOP}(\s+)(\S+)(\s*\()(.*?)\);", re.M | re.S)
    pattern = re.compile(args.flop)
    hits = [m for m in instance.finditer(text) if pattern.search(m.group(3))]

    # A module of a hierarchical netlist is placed wherever its instances are, so every
    # instance of the chosen module loses the reset.
    if args.module:
        inside = re.compile(args.module)
        spans = [(m.start(), m.end()) for m in re.finditer(r"^module\s+(\S+).*?^endmodule", text, re.M | re.S)
                 if inside.search(m.group(1))]
        hits = [m for m in hits if any(start <= m.start() < end for start, end in spans)]
    if len(hits) != 1:
        names = ", ".join(m.group(3) for m in hits[:5])
        sys.exit(f"{args.flop} names {len(hits)} {RESET_FLOP} instances, not one: {names}")

    # Keep CLK, D and QN, and drop RESETN and SETN
    hit = hits[0]
    pins = [p for p in re.findall(r"\.\w+\([^()]*\)", hit.group(5)) if not p.startswith((".RESETN", ".SETN"))]
    if len(pins) != 3:
        sys.exit(f"{hit.group(3)}: expected the pins CLK, D and QN, found {pins}")
    cell = f"{hit.group(1)}{PLAIN_FLOP}{hit.group(2)}{hit.group(3)}{hit.group(4)}{', '.join(pins)});"
    pathlib.Path(args.out).write_text(text[:hit.start()] + cell + text[hit.end():])
    print(f"{hit.group(3)}: {RESET_FLOP} replaced by {PLAIN_FLOP} in {args.out}")


if __name__ == "__main__":
    main()
