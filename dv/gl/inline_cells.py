import pathlib
import re
import sys

import lib_models

INSTANCE = re.compile(r"^(\s+)(\S+)\s+(\\\S+\s|\S+)\s*\(\s*$")
# One pin per line, connected to a net, a bit of a net, a constant or nothing
PORT = re.compile(r"^\s*\.(\w+)\(\s*((?:\\\S+\s|[A-Za-z_][\w$]*)(?:\s*\[\d+\])?|\d+'[bhd][0-9a-fA-FxXzZ_]+|)\s*\),?\s*$")
END = re.compile(r"^\s*\);\s*$")
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)


class Unparsed(Exception):
    pass


def templates(libs):
    """Output functions of every combinational cell in the Liberty files, in Verilog with
    the cell's pin names, as {cell: (inputs, [(output, expression)])}."""
    found = {}
    for lib in libs:
        for name, body in lib_models.groups(lib_models.read(pathlib.Path(lib)), "cell"):
            cell = lib_models.own_groups(body)
            if any(lib_models.groups(cell, kind) for kind in ("ff", "latch", "statetable")):
                continue
            if re.search(r"\bclock_gating_integrated_cell\b", cell):
                continue
            pins = [(p, lib_models.attribute(b, "direction"), lib_models.attribute(b, "function"))
                    for p, b in lib_models.groups(body, "pin")]
            if not pins or any(d not in ("input", "output") for _, d, _ in pins):
                continue
            outputs = [(p, f) for p, d, f in pins if d == "output"]
            if not outputs or any(f is None for _, f in outputs):
                continue
            inputs = [p for p, d, _ in pins if d == "input"]
            found[name] = (inputs, [(p, lib_models.expression(f, name)) for p, f in outputs])
    return found


def render(template, name, connections, indent="  "):
    """Verilog that stands in the parent module for one instance. A function that is a
    single input, or its inverse, becomes a buf or not gate of the instance's name, because
    a continuous assignment would pass Z where the cell's gate gives X. Every other output
    becomes one continuous assignment of the Liberty function."""
    inputs, outputs = template
    for pin in connections:
        if pin not in inputs and pin not in dict(outputs):
            raise Unparsed(f"{name}: pin {pin} is not a pin of the cell")
    value = {pin: (connections.get(pin) or "1'bz").strip() + " " for pin in inputs}
    lines = []
    for pin, function in outputs:
        target = (connections.get(pin) or "").strip()
        if not target:
            continue
        single = re.fullmatch(r"(~?)(\w+)", function)
        if single and single.group(2) in value:
            gate = "not" if single.group(1) else "buf"
            lines.append(f"{indent}{gate} {name.strip()} ({target} , {value[single.group(2)]});")
            continue
        expression = re.sub(r"\b[A-Za-z]\w*\b", lambda m: value.get(m.group(0), m.group(0)), function)
        lines.append(f"{indent}assign {target} = {expression};")
    return lines


def ports(name, lines):
    """Connections of one instance, read from the lines after its header."""
    connections = {}
    for line in lines:
        if END.match(line):
            return connections
        pin = PORT.match(line)
        if not pin:
            raise Unparsed(f"{name.strip()}: unparsed port line {line.strip()!r}")
        if pin.group(1) in connections:
            raise Unparsed(f"{name.strip()}: pin {pin.group(1)} connected twice")
        connections[pin.group(1)] = pin.group(2)
    raise Unparsed(f"{name.strip()}: the netlist ends inside the instance")


def write_check(path, cells, used, limit=20):
    """Testbench that drives every combination of 0, 1, X and Z on the inputs of each used
    cell into the platform model and into the inlined text, and compares every output."""
    out = ["`timescale 1ns/1ps", "module ksv_gl_cell_check;", "  integer errors = 0;",
           "  integer binary = 0;", "  integer unknown = 0;", "",
           "  function automatic logic level(input integer digit);",
           "    case (digit)",
           "      0: level = 1'b0;",
           "      1: level = 1'b1;",
           "      2: level = 1'bx;",
           "      default: level = 1'bz;",
           "    endcase",
           "  endfunction", ""]
    longest = 0
    for index, kind in enumerate(sorted(used)):
        inputs, outputs = cells[kind]
        width = max(len(inputs), 1)
        combinations = 4 ** len(inputs)
        longest = max(longest, combinations)
        stimulus = f"in_{index}"
        out.append(f"  // {kind}")
        out.append(f"  logic [{width - 1}:0] {stimulus} = '0;")
        for pin, _ in outputs:
            out.append(f"  wire platform_{index}_{pin}, inlined_{index}_{pin};")
        ports = [f".{pin}({stimulus}[{bit}])" for bit, pin in enumerate(inputs)]
        ports += [f".{pin}(platform_{index}_{pin})" for pin, _ in outputs]
        out.append(f"  {kind} platform_{index} ({', '.join(ports)});")
        connections = {pin: f"{stimulus}[{bit}]" for bit, pin in enumerate(inputs)}
        connections.update({pin: f"inlined_{index}_{pin}" for pin, _ in outputs})
        out += render(cells[kind], f"inlined_{index}", connections)
        out.append(f"  integer code_{index}, digit_{index};")
        out.append(f"  bit known_{index};")
        out.append(f"  initial begin : sweep_{index}")
        out.append(f"    for (code_{index} = 0; code_{index} < {combinations}; code_{index}++) begin")
        out.append(f"      known_{index} = 1'b1;")
        out.append(f"      for (digit_{index} = 0; digit_{index} < {len(inputs)}; digit_{index}++) begin")
        out.append(f"        {stimulus}[digit_{index}] = level((code_{index} / (4 ** digit_{index})) % 4);")
        out.append(f"        known_{index} &= (code_{index} / (4 ** digit_{index})) % 4 < 2;")
        out.append("      end")
        out.append("      #1;")
        out.append(f"      if (known_{index}) binary++;")
        out.append("      else unknown++;")
        for pin, _ in outputs:
            out.append(f"      if (platform_{index}_{pin} !== inlined_{index}_{pin}) begin")
            out.append("        errors++;")
            out.append(f"        if (errors <= {limit})")
            out.append(f'          $display("ERROR {kind} {pin}: inputs {" ".join(reversed(inputs))} = %b, '
                       f'platform %b, inlined %b", {stimulus}, platform_{index}_{pin}, inlined_{index}_{pin});')
            out.append("      end")
        out.append("    end")
        out.append("  end")
        out.append("")
    out.append("  initial begin")
    out.append(f"    #{longest + 1};")
    out.append(f'    $display("{len(used)} cell types compared over %0d 0/1 and %0d X or Z input combinations, '
               f'%0d differences", binary, unknown, errors);')
    out.append('    if (errors == 0) $display("TEST PASSED");')
    out.append('    else $display("TEST FAILED");')
    out.append("    $finish;")
    out.append("  end")
    out.append("endmodule")
    pathlib.Path(path).write_text("\n".join(out) + "\n")


def defined(files):
    """Modules defined in the given Verilog files."""
    return {name for path in files for name in MODULE.findall(pathlib.Path(path).read_text(errors="replace"))}
