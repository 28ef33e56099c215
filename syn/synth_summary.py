#!/usr/bin/env python3
"""Summarize synthesis runs: one unit's reports, or the table of every unit of a build.

unit <work> <unit> <build>      read one run's reports and write <work>/summary.txt
table <syn dir> <build> <units> print the table of the units' summaries

Both fail on a missing report or section or an unparsed line, and the table also fails
on negative setup slack.
"""

import pathlib
import re
import sys

KEYS = ["unit", "build", "cells", "area_um2", "macros", "setup_wns_ps", "setup_tns_ps",
        "setup_corner", "setup_start", "setup_end", "hold_slack_ps", "hold_corner"]
COST_KEYS = ["synth_wall_s", "synth_peak_mb", "timing_wall_s", "timing_peak_mb"]


def fail(why):
    sys.exit(f"synth_summary: {why}")


def section(text, title):
    match = re.search(rf"^Post synthesis {re.escape(title)}\n-+\n(.*?)(?=^=+$|\Z)", text, re.M | re.S)
    if not match:
        fail(f"missing report section: {title}")
    return match.group(1)


def field(body, pattern, what):
    match = re.search(pattern, body, re.M)
    if not match:
        fail(f"missing in report: {what}")
    return match.group(1)


def stat_block(stat):
    """The lines of synth_stat.txt that hold the whole design's figures.

    A hierarchical netlist is summed in the design hierarchy section. A flat one has a
    single module section."""
    parts = re.split(r"^=== (.+) ===$", stat, flags=re.M)
    sections = dict(zip(parts[1::2], parts[2::2]))
    if not sections:
        fail("no module section in synth_stat.txt")
    if "design hierarchy" in sections:
        return sections["design hierarchy"].splitlines()
    if len(sections) > 1:
        fail(f"synth_stat.txt has {len(sections)} module sections and no design hierarchy section")
    return next(iter(sections.values())).splitlines()


def stat_totals(stat):
    """Cell count, area and macro count of the whole design, from synth_stat.txt."""
    cells, area, top = None, None, None
    cell_types = {}
    state = "head"
    for line in stat_block(stat):
        text = line.strip()
        if not text or re.fullmatch(r"[+|].*", text):
            continue
        if re.fullmatch(r"(\d+|-)\s+-\s+[a-z ]+", text):
            continue
        if re.match(r"of which used for sequential elements: ", text):
            continue
        match = re.fullmatch(r"Chip area for (?:top )?module '\\?(\S+)': (\S+)", text)
        if match:
            top, area = match.group(1), float(match.group(2))
            state = "done"
            continue
        match = re.fullmatch(r"(\d+)\s+(\S+)\s+(\S+)", text)
        if not match or state == "done":
            fail(f"unparsed line in synth_stat.txt: {line!r}")
        count, name = int(match.group(1)), match.group(3)
        if name == "cells":
            if state != "head":
                fail(f"second cell count in synth_stat.txt: {line!r}")
            cells, state = count, "cells"
        elif name == "submodules":
            state = "submodules"
        elif state == "cells":
            cell_types[name] = cell_types.get(name, 0) + count
        # module rows before the cell count and submodule rows after it hold no cell type
    if cells is None or area is None:
        fail("synth_stat.txt lacks the cell count or the chip area")
    if sum(cell_types.values()) != cells:
        fail(f"cell types in synth_stat.txt add up to {sum(cell_types.values())}, not {cells}")
    macros = sum(count for name, count in cell_types.items() if name.startswith("fake"))
    return top, cells, area, macros


def design_size(timing):
    """Instance and macro count of the netlist database, which is flat."""
    body = section(timing, "design size")
    return (int(field(body, r"^instances (\d+)$", "instance count")),
            int(field(body, r"^macros (\d+)$", "macro count")))


def run_cost(path):
    """Wall time in seconds summed over the flow steps logged in path, and their peak memory in MB."""
    if not path.is_file():
        fail(f"missing log: {path}")
    steps = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                       r"Peak memory: (\d+)KB\.$", path.read_text(), re.M)
    if not steps:
        fail(f"no step time in {path}")
    wall = sum(int(h or 0) * 3600 + int(m) * 60 + float(sec) for h, m, sec, _ in steps)
    peak = max(int(kb) for *_, kb in steps) / 1024
    return f"{wall:.0f}", f"{peak:.0f}"


def endpoints(path):
    """The five worst setup endpoints as (start pin, end pin, slack)."""
    if not path.is_file():
        fail(f"missing report: {path}")
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("Startpoint") or set(line.strip()) <= {"-"}:
            continue
        match = re.fullmatch(r"(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?[\d.]+)", line.strip())
        if not match:
            fail(f"unparsed line in {path.name}: {line!r}")
        rows.append(match.groups())
    if not rows:
        fail(f"no endpoint in {path}")
    return rows


def unit(work, name, build):
    reports = work / "reports" / "asap7" / name / "base"
    timing_file = reports / "synth_timing.rpt"
    stat_file = reports / "synth_stat.txt"
    for path in (timing_file, stat_file):
        if not path.is_file():
            fail(f"missing report: {path}")
    timing = timing_file.read_text()
    stat = stat_file.read_text()

    setup = section(timing, "report_checks -path_delay max")
    hold = section(timing, "report_checks -path_delay min")
    top, cells, area, macros = stat_totals(stat)
    instances, odb_macros = design_size(timing)
    if (instances, odb_macros) != (cells, macros):
        fail(f"yosys counts {cells} cells and {macros} macros in {top}, the database "
             f"{instances} instances and {odb_macros} macros")
    values = {
        "unit": name,
        "build": build,
        "cells": str(cells),
        "area_um2": f"{area:.6f}",
        "macros": str(macros),
        "setup_wns_ps": field(section(timing, "report_worst_slack"), r"^worst slack max (\S+)",
                              "worst setup slack"),
        "setup_tns_ps": field(section(timing, "report_tns"), r"^tns max (\S+)", "total negative slack"),
        "setup_corner": field(setup, r"^Corner: (\S+)", "setup corner"),
        "setup_start": field(setup, r"^Startpoint: (\S+)", "setup startpoint"),
        "setup_end": field(setup, r"^Endpoint: (\S+)", "setup endpoint"),
        "hold_slack_ps": field(hold, r"^\s*(-?[\d.]+)\s+slack", "hold slack"),
        "hold_corner": field(hold, r"^Corner: (\S+)", "hold corner"),
    }
    values["synth_wall_s"], values["synth_peak_mb"] = run_cost(work / "flow.log")
    values["timing_wall_s"], values["timing_peak_mb"] = run_cost(work / "timing.log")
    lines = [f"{key:14s} {values[key]}" for key in KEYS + COST_KEYS]
    for start, end, slack in endpoints(reports / "synth_endpoints.rpt"):
        lines.append(f"{'endpoint':14s} {slack} {start} -> {end}")
    text = "\n".join(lines) + "\n"
    (work / "summary.txt").write_text(text)
    print(text, end="")


def read_summary(path):
    if not path.is_file():
        fail(f"missing summary: {path}")
    values, ends = {}, []
    for line in path.read_text().splitlines():
        key, _, rest = line.partition(" ")
        rest = rest.strip()
        if key == "endpoint":
            ends.append(rest)
        elif key in KEYS + COST_KEYS and rest:
            values[key] = rest
        else:
            fail(f"unparsed line in {path}: {line!r}")
    missing = [key for key in KEYS if key not in values]
    if missing:
        fail(f"{path} lacks {' '.join(missing)}")
    return values, ends


def table(syn_dir, build, names):
    rows, bad = [], []
    for name in names:
        values, _ = read_summary(syn_dir / f"{name}_{build}" / "summary.txt")
        rows.append(values)
        if float(values["setup_wns_ps"]) < 0:
            bad.append(name)
    head = f"{'unit':12s} {'build':5s} {'setup slack (ps)':>16s} {'cells':>9s} {'area (um2)':>11s} {'macros':>6s}"
    print(head)
    print("-" * len(head))
    for r in rows:
        print(f"{r['unit']:12s} {r['build']:5s} {float(r['setup_wns_ps']):16.1f} {int(r['cells']):9d} "
              f"{float(r['area_um2']):11.1f} {int(r['macros']):6d}")
    total_cells = sum(int(r["cells"]) for r in rows)
    total_area = sum(float(r["area_um2"]) for r in rows)
    total_macros = sum(int(r["macros"]) for r in rows)
    worst = min(float(r["setup_wns_ps"]) for r in rows)
    print("-" * len(head))
    print(f"{'total':12s} {build:5s} {worst:16.1f} {total_cells:9d} {total_area:11.1f} {total_macros:6d}")
    if bad:
        fail(f"negative setup slack in {' '.join(bad)}")


def main():
    if len(sys.argv) == 5 and sys.argv[1] == "unit":
        unit(pathlib.Path(sys.argv[2]), sys.argv[3], sys.argv[4])
    elif len(sys.argv) >= 5 and sys.argv[1] == "table":
        table(pathlib.Path(sys.argv[2]), sys.argv[3], sys.argv[4:])
    else:
        fail("usage: synth_summary.py unit <work> <unit> <build> | table <syn dir> <build> <unit>...")


if __name__ == "__main__":
    main()
