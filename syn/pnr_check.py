#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
RESET_CHECKS = ("recovery", "removal")
FINISH_SECTIONS = ("report_tns", "report_wns", "report_worst_slack",
                   "report_check_types -max_slew -max_cap -max_fanout -violators")

CORNER_LINE = re.compile(r"corner (\w+) (setup|hold) worst_slack (-?[\d.]+) tns (-?[\d.]+)$")
RESET_LINE = re.compile(r"corner (\w+) (recovery|removal) worst_slack (-?[\d.]+|none) checks (\d+)$")
ASYNC_LINE = re.compile(r"async_pins (\d+) synchronizer (\d+) tied (\d+)$")
UNROUTED_COUNT = re.compile(r"unrouted_nets (\d+)$")
UNROUTED_NAME = re.compile(r"unrouted_net (\S+)$")
DRC_START = re.compile(r"violation type: (.+)$")
DRC_DETAIL = re.compile(r"\s+(srcs|bbox|layer|comment):? .*$|\s+\S.*$")
RESET_PREFIX = "pre_cts.tcl: reset pins timed, "
RESET_TIMED = re.compile(r"pre_cts\.tcl: reset pins timed, (\d+) asynchronous pins, (\d+) synchronizer pins untimed$")
STEP_TIME = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .* Peak memory: (\d+)KB\.$")


class CheckError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text().splitlines()


def read_metrics(path, keys):
    if not path.is_file():
        raise CheckError(f"missing metrics {path}")
    metrics = json.loads(path.read_text())
    values = {}
    for key in keys:
        if key not in metrics:
            raise CheckError(f"{path.name} has no {key}")
        value = metrics[key]
        if not isinstance(value, (int, float)):
            raise CheckError(f"{path.name} {key} is {value!r}, not a number")
        values[key] = value
    return values


def read_corners(path):
    slack = {}
    reset = {}
    async_pins = None
    unrouted = None
    names = []
    for line in read_text(path):
        if match := CORNER_LINE.match(line):
            corner, check, worst, _ = match.groups()
            slack[(corner, check)] = float(worst)
        elif match := RESET_LINE.match(line):
            corner, check, worst, checks = match.groups()
            if (worst == "none") != (checks == "0"):
                raise CheckError(f"{path.name} gives {check} slack {worst} over {checks} checks")
            reset[(corner, check)] = (None if worst == "none" else float(worst), int(checks))
        elif match := ASYNC_LINE.match(line):
            async_pins = tuple(map(int, match.groups()))
        elif match := UNROUTED_COUNT.match(line):
            unrouted = int(match.group(1))
        elif match := UNROUTED_NAME.match(line):
            names.append(match.group(1))
        else:
            raise CheckError(f"unparsed line in {path.name}: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise CheckError(f"{path.name} has no {check} slack at {corner}")
        for check in RESET_CHECKS:
            if (corner, check) not in reset:
                raise CheckError(f"{path.name} has no {check} slack at {corner}")
    if async_pins is None:
        raise CheckError(f"{path.name} has no asynchronous pin count")
    total, synchronizer, tied = async_pins
    if synchronizer + tied > total:
        raise CheckError(f"{path.name} counts more untimed than asynchronous pins")
    if unrouted is None:
        raise CheckError(f"{path.name} has no unrouted net count")
    return slack, reset, async_pins, unrouted, names


def count_drc(path):
    violations = 0
    for line in read_text(path):
        if DRC_START.match(line):
            violations += 1
        elif not line.strip():
            continue
        elif violations and DRC_DETAIL.match(line):
            continue
        else:
            raise CheckError(f"unparsed line in {path.name}: {line!r}")
    return violations


def read_steps(logs):
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for path in sorted(logs.glob("*.log")):
        for line in path.read_text(errors="replace").splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = STEP_TIME.match(line)
            if not match:
                raise CheckError(f"unparsed line in {path.name}: {line!r}")
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
            steps += 1
    if not steps:
        raise CheckError(f"no step times in {logs}")
    return seconds, peak_kb


def read_finish(path):
    lines = read_text(path)
    sections = set()
    worst_setup = None
    for number, line in enumerate(lines):
        if line.startswith("=" * 20) and number + 1 < len(lines):
            title = lines[number + 1]
            if title.startswith("finish "):
                sections.add(title[len("finish "):])
        if line.startswith("worst slack max"):
            fields = line.split()
            try:
                worst_setup = float(fields[3])
            except (IndexError, ValueError):
                raise CheckError(f"unparsed line in {path.name}: {line!r}")
    for section in FINISH_SECTIONS:
        if section not in sections:
            raise CheckError(f"{path.name} has no section '{section}'")
    if worst_setup is None:
        raise CheckError(f"{path.name} has no worst setup slack")
    return worst_setup


def reset_timed(path):
    """The clock tree step lifted the reset exceptions, so every later stage timed them.

    Returns the asynchronous and synchronizer pin counts of that line, or None without it.
    """
    for line in read_text(path):
        if line.startswith(RESET_PREFIX):
            if not (match := RESET_TIMED.match(line)):
                raise CheckError(f"unparsed line in {path.name}: {line!r}")
            return tuple(map(int, match.groups()))
    return None


def check_run(run):
    designs = sorted((run / "logs" / "asap7").glob("*/base"))
    if len(designs) != 1:
        raise CheckError(f"{run} holds {len(designs)} designs, not one")
    design = designs[0].parent.name
    logs = designs[0]
    reports = run / "reports" / "asap7" / design / "base"

    route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    finish = read_metrics(logs / "6_report.json", [
        "finish__timing__setup__ws", "finish__timing__hold__ws",
        "finish__design__instance__count__stdcell", "finish__design__instance__count__macros",
        "finish__design__instance__area"])
    finish_setup = read_finish(reports / "6_finish.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    slack, reset, async_pins, unrouted, names = read_corners(reports / "6_corners.rpt")
    seconds, peak_kb = read_steps(logs)
    lifted = reset_timed(logs / "4_1_cts.log")

    row = {
        "unit": design,
        "cells": int(finish["finish__design__instance__count__stdcell"]),
        "macros": int(finish["finish__design__instance__count__macros"]),
        "area": finish["finish__design__instance__area"],
        "drc": drc,
        "unrouted": unrouted,
        "slack": slack,
        "reset": reset,
        "flow": (finish["finish__timing__setup__ws"], finish["finish__timing__hold__ws"]),
        "minutes": seconds / 60,
        "peak_gb": peak_kb / 1024 / 1024,
        "faults": [],
    }
    if not lifted:
        row["faults"].append("the clock tree step did not lift the reset exceptions (pre_cts.tcl)")
    if drc or route["detailedroute__route__drc_errors"]:
        row["faults"].append(f"{max(drc, route['detailedroute__route__drc_errors'])} router DRC violations")
    if unrouted:
        row["faults"].append(f"{unrouted} unrouted nets ({' '.join(names[:3])})")
    for (corner, check), worst in sorted(slack.items()):
        if worst < 0:
            row["faults"].append(f"{check} slack {worst:.2f} ps at {corner}")

    total, synchronizer, tied = async_pins
    expected = total - synchronizer - tied
    if lifted and lifted[0] != total:
        row["faults"].append(f"{total} asynchronous pins in 6_corners.rpt, {lifted[0]} at the clock tree")
    for (corner, check), (worst, checks) in sorted(reset.items()):
        if checks == 0 and expected:
            row["faults"].append(f"no {check} checks at {corner} on {expected} reset pins")
        elif checks != expected:
            row["faults"].append(f"{check} timed on {checks} of {expected} reset pins at {corner}")
        if worst is not None and worst < 0:
            row["faults"].append(f"{check} slack {worst:.2f} ps at {corner}")
    row["reset_pins"] = min(checks for _, checks in reset.values())
    if finish_setup < 0 or min(row["flow"]) < 0:
        row["faults"].append(f"flow's final slack setup {row['flow'][0]:.2f} hold {row['flow'][1]:.2f} ps")
    return row


def main(runs):
    header = f"{'unit':25} {'cells':>7} {'macros':>6} {'area um2':>9} {'drc':>4} {'unrouted':>8}"
    header += "".join(f" {c + ' ' + k:>10}" for c in CORNERS for k in CHECKS)
    header += f" {'resets':>6}" + "".join(f" {c + ' ' + k:>12}" for c in CORNERS for k in RESET_CHECKS)
    header += f" {'minutes':>7} {'peak GB':>7}  result"
    print(header)
    failed = 0
    for run in map(Path, runs):
        try:
            row = check_run(run)
        except (CheckError, json.JSONDecodeError) as error:
            failed += 1
            print(f"{run.name:25} FAIL {error}")
            continue
        line = f"{row['unit']:25} {row['cells']:7d} {row['macros']:6d} {row['area']:9.0f} "
        line += f"{row['drc']:4d} {row['unrouted']:8d}"
        line += "".join(f" {row['slack'][(c, k)]:10.2f}" for c in CORNERS for k in CHECKS)
        line += f" {row['reset_pins']:6d}"
        for corner in CORNERS:
            for check in RESET_CHECKS:
                worst = row["reset"][(corner, check)][0]
                line += f" {'none':>12}" if worst is None else f" {worst:12.2f}"
        line += f" {row['minutes']:7.0f} {row['peak_gb']:7.1f}"
        if row["faults"]:
            failed += 1
            line += "  FAIL " + ", ".join(row["faults"])
        else:
            line += "  PASS"
        print(line)
    print("slack in ps at 2500 ps, reset pins timed, from reports/.../6_corners.rpt")
    print("resets: reset pins timed for recovery and removal, the fewest over both corners")
    print("minutes: sum of the flow's step times, peak GB: largest step, from logs/.../*.log")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_check.py RUN_DIR...")
    sys.exit(main(sys.argv[1:]))
