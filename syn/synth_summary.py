#!/usr/bin/env python3
"""Print worst slack, critical path and cell count of one synthesis run; fail on a missing section."""

import pathlib
import re
import sys


def section(text, title):
    """Body of one report section, up to the next ==== rule."""
    match = re.search(rf"^Post synthesis {re.escape(title)}\n-+\n(.*?)(?=^=+$|\Z)", text, re.M | re.S)
    if not match:
        sys.exit(f"missing report section: {title}")
    return match.group(1)


def field(body, pattern, what):
    match = re.search(pattern, body, re.M)
    if not match:
        sys.exit(f"missing in report: {what}")
    return match.group(1)


def main():
    work, unit = pathlib.Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "asap7" / unit / "base"
    timing_file = reports / "1_Post_synthesis.rpt"
    stat_file = reports / "synth_stat.txt"
    for path in (timing_file, stat_file):
        if not path.is_file():
            sys.exit(f"missing report: {path}")
    timing = timing_file.read_text()
    stat = stat_file.read_text()

    worst = field(section(timing, "report_worst_slack"), r"^worst slack max (\S+)", "worst slack")
    tns = field(section(timing, "report_tns"), r"^tns max (\S+)", "total negative slack")
    setup = section(timing, "report_checks -path_delay max")
    hold = section(timing, "report_checks -path_delay min")
    start = field(setup, r"^Startpoint: (\S+)", "setup startpoint")
    end = field(setup, r"^Endpoint: (\S+)", "setup endpoint")
    corner = field(setup, r"^Corner: (\S+)", "setup corner")
    hold_slack = field(hold, r"^\s*(-?[\d.]+)\s+slack", "hold slack")
    hold_corner = field(hold, r"^Corner: (\S+)", "hold corner")
    cells = field(stat, r"^\s*(\d+)\s+\S+\s+cells$", "cell count")
    area = field(stat, r"Chip area for module '\\?\S+': (\S+)", "chip area")

    lines = [
        f"unit           {unit}",
        f"cells          {cells}",
        f"area_um2       {area}",
        f"setup_wns_ps   {worst} ({corner})",
        f"setup_tns_ps   {tns}",
        f"setup_path     {start} -> {end}",
        f"hold_slack_ps  {hold_slack} ({hold_corner})",
    ]
    text = "\n".join(lines) + "\n"
    (work / "summary.txt").write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
