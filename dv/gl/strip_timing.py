#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

# The Liberate models of the sequential cells build the conditions of their timing checks
# from extra gates under this label. Icarus ignores specify blocks unless -gspecify is given,
# but it still places and evaluates those gates in every instance.
LABEL = "// Additional timing gates"
GATE = re.compile(r"^\s*(and|or|not|buf|nand|nor|xor|xnor)\s*\(\s*(\w+)\s*,")
SPECIFY = re.compile(r"^\s*specify\b.*?^\s*endspecify\b", re.M | re.S)


def strip(text, name):
    """Return the text without the timing-only gates, and the count of gates removed."""
    out = []
    removed = 0
    for match in re.finditer(r"^module\s+(\w+).*?^endmodule\b[^\n]*\n?|.+?(?=^module\s|\Z)", text, re.M | re.S):
        part = match.group(0)
        if not match.group(1) or LABEL not in part:
            out.append(part)
            continue
        lines = part.splitlines(keepends=True)
        start = next(i for i, line in enumerate(lines) if LABEL in line) + 1
        end = start
        while end < len(lines) and GATE.match(lines[end]):
            end += 1
        outputs = {GATE.match(line).group(2) for line in lines[start:end]}
        if not outputs:
            raise SystemExit(f"{name}: {match.group(1)} has no gate after its '{LABEL}' line")

        # Each removed output may appear only in its declaration, the removed gates and the
        # specify block, so no net of the cell's function changes.
        rest = SPECIFY.sub("", "".join(lines[:start] + lines[end:]))
        rest = re.sub(r"^\s*wire\s[^;]*;", "", rest, flags=re.M)
        used = sorted(net for net in outputs if re.search(rf"\b{net}\b", rest))
        if used:
            raise SystemExit(f"{name}: {match.group(1)} uses timing nets outside its specify block: {', '.join(used)}")
        out.append("".join(lines[:start] + lines[end:]))
        removed += end - start
    return "".join(out), removed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="folder for the copies")
    parser.add_argument("models", nargs="+", help="platform cell model files")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for model in map(pathlib.Path, args.models):
        text, removed = strip(model.read_text(), model.name)
        (out / model.name).write_text(text)
        print(f"{model.name}: {removed} timing-only gates removed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
