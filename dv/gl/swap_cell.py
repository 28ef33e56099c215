#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys


def main():
    parser = argparse.ArgumentParser(
        description="Copy a netlist with the cell type of one instance swapped, to show that the case test fails.")
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("instance", help="regular expression for the name of exactly one instance")
    parser.add_argument("old", help="cell type of the instance, for example XOR2xp5_ASAP7_75t_R")
    parser.add_argument("new", help="cell type with the same pins, for example XNOR2xp5_ASAP7_75t_R")
    parser.add_argument("--module", help="regular expression for the module that holds the instance")
    args = parser.parse_args()

    text = pathlib.Path(args.netlist).read_text()
    instance = re.compile(rf"^(\s*){re.escape(args.old)}(\s+)(\S+)(\s*\()", re.M)
    pattern = re.compile(args.instance)
    hits = [m for m in instance.finditer(text) if pattern.search(m.group(3))]

    # A module of a hierarchical netlist is placed wherever its instances are, so every
    # instance of the chosen module carries the fault.
    if args.module:
        inside = re.compile(args.module)
        spans = [(m.start(), m.end()) for m in re.finditer(r"^module\s+(\S+).*?^endmodule", text, re.M | re.S)
                 if inside.search(m.group(1))]
        hits = [m for m in hits if any(start <= m.start() < end for start, end in spans)]
    if len(hits) != 1:
        names = ", ".join(m.group(3) for m in hits[:5])
        sys.exit(f"{args.instance} names {len(hits)} {args.old} instances, not one: {names}")

    hit = hits[0]
    cell = f"{hit.group(1)}{args.new}{hit.group(2)}{hit.group(3)}{hit.group(4)}"
    pathlib.Path(args.out).write_text(text[:hit.start()] + cell + text[hit.end():])
    print(f"{hit.group(3)}: {args.old} replaced by {args.new} in {args.out}")


if __name__ == "__main__":
    main()
