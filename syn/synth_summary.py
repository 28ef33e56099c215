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


def cell_counts(stat):
    """Cell count and macro count of the top module's section of synth_stat.txt."""
    cells = int(field(stat, r"^\s*(\d+)\s+\S+\s+cells$", "cell count"))
    macros = 0
    for match in re.finditer(r"^\s*(\d+)\s+\S+\s+(fake\w+)\s*$", stat, re.M):
        macros += int(match.group(1))
    return cells, macros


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
    cells, macros = cell_counts(stat)
    values = {
        "unit": name,
        "build": build,
        "cells": str(cells),
        "area_um2": field(stat, r"Chip area for (?:top )?module '\\?\S+': (\S+)", "chip area"),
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
    lines = [f"{key:14s} {values[key]}" for key in KEYS]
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
        elif key in KEYS and rest:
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
