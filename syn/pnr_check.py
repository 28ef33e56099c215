#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PERIOD_PS = 2500.0
PORT_DELAY_PS = {"max": 500.0, "min": 0.0}
CHECKS = ("setup", "hold")
RESET_CHECKS = ("recovery", "removal")
FINISH_SECTIONS = ("report_tns", "report_wns", "report_worst_slack",
                   "report_check_types -max_slew -max_cap -max_fanout -violators")

CORNER_LINE = re.compile(r"corner (\w+) (setup|hold) worst_slack (-?[\d.]+) tns (-?[\d.]+)$")
RESET_LINE = re.compile(r"corner (\w+) (recovery|removal) worst_slack (-?[\d.]+|none) checks (\d+)$")
ENDPOINT_LINE = re.compile(r"corner (\w+) (setup|hold) endpoints (\d+)$")
EXCEPTION_LINE = re.compile(r"exceptions (\d+)$")
ASYNC_LINE = re.compile(r"async_pins (\d+) synchronizer (\d+) tied (\d+)$")
UNROUTED_COUNT = re.compile(r"unrouted_nets (\d+)$")
UNROUTED_NAME = re.compile(r"unrouted_net (\S+)$")
DRC_START = re.compile(r"violation type: (.+)$")
DRC_DETAIL = re.compile(r"\s+(srcs|bbox|layer|comment):? .*$|\s+\S.*$")
RESET_PREFIX = "pre_cts.tcl: reset pins timed, "
RESET_TIMED = re.compile(r"pre_cts\.tcl: reset pins timed, (\d+) asynchronous pins, (\d+) synchronizer pins untimed$")
SYNC_RESET_PIN = re.compile(r"u_rst_sync.*/RESETN$")

# SDC AS WRITTEN BY write_sdc
SDC_DESIGN = re.compile(r"current_design (\S+)$")
SDC_CLOCK = re.compile(r"create_clock -name (\S+) -period ([\d.]+) \[get_ports \{([^{}]+)\}\]$")
SDC_PROPAGATED = re.compile(r"set_propagated_clock \[get_clocks \{([^{}]+)\}\]$")
SDC_DELAY = re.compile(r"set_(input|output)_delay (-?[\d.]+) -clock \[get_clocks \{([^{}]+)\}\] "
                       r"-(min|max) -add_delay \[get_ports \{([^{}]+)\}\]$")
SDC_EXCEPTION = re.compile(r"set_(false_path|multicycle_path|max_delay|min_delay|disable_timing|"
                           r"case_analysis)\b")
SDC_FALSE_PATH_TO = re.compile(r"set_false_path -to (\[list (?:\[get_pins \{[^{}]+\}\] ?)+\]|"
                               r"\[get_pins \{[^{}]+\}\])$")
SDC_PIN = re.compile(r"\[get_pins \{([^{}]+)\}\]")

# DEF PINS
DEF_PIN_COUNT = re.compile(r"PINS (\d+) ;$")
DEF_PIN = re.compile(r"\s*- (\S+) \+ NET \S+ (?:\+ SPECIAL )?\+ DIRECTION (INPUT|OUTPUT|INOUT) "
                     r"\+ USE (SIGNAL|CLOCK|POWER|GROUND)\b")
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
    endpoints = {}
    exceptions = None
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
        elif match := ENDPOINT_LINE.match(line):
            corner, check, count = match.groups()
            endpoints[(corner, check)] = int(count)
        elif match := EXCEPTION_LINE.match(line):
            exceptions = int(match.group(1))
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
            if (corner, check) not in endpoints:
                raise CheckError(f"{path.name} has no {check} endpoint count at {corner}")
        for check in RESET_CHECKS:
            if (corner, check) not in reset:
                raise CheckError(f"{path.name} has no {check} slack at {corner}")
    if async_pins is None:
        raise CheckError(f"{path.name} has no asynchronous pin count")
    if exceptions is None:
        raise CheckError(f"{path.name} has no timing exception count")
    total, synchronizer, tied = async_pins
    if synchronizer + tied > total:
        raise CheckError(f"{path.name} counts more untimed than asynchronous pins")
    if unrouted is None:
        raise CheckError(f"{path.name} has no unrouted net count")
    return slack, reset, endpoints, exceptions, async_pins, unrouted, names


def read_sdc(path):
    """Clock, port delays and exceptions of an SDC that write_sdc wrote.

    Comments and blank lines are skipped. Any other line that is not in the form that
    write_sdc gives for these constraints is an error, because it could change timing.
    """
    sdc = {"design": None, "clocks": [], "propagated": [], "delays": {},
           "false_paths": [], "other_exceptions": []}
    statement = ""
    for line in read_text(path):
        if line.endswith("\\"):
            statement += line[:-1].strip() + " "
            continue
        line = (statement + line.strip()).strip()
        statement = ""
        if not line or line.startswith("#"):
            continue
        if match := SDC_DESIGN.match(line):
            sdc["design"] = match.group(1)
        elif match := SDC_CLOCK.match(line):
            name, period, port = match.groups()
            sdc["clocks"].append((name, float(period), port))
        elif match := SDC_PROPAGATED.match(line):
            sdc["propagated"].append(match.group(1))
        elif match := SDC_DELAY.match(line):
            kind, value, clock, limit, port = match.groups()
            delays = sdc["delays"].setdefault((kind, port), {"max": [], "min": []})
            delays[limit].append((clock, float(value)))
        elif match := SDC_FALSE_PATH_TO.match(line):
            sdc["false_paths"].append(SDC_PIN.findall(match.group(1)))
        elif SDC_EXCEPTION.match(line):
            sdc["other_exceptions"].append(line)
        else:
            raise CheckError(f"unparsed line in {path.name}: {line[:100]!r}")
    if statement:
        raise CheckError(f"{path.name} ends in a continued line")
    return sdc


def read_def_ports(path):
    """Design name and signal ports from the PINS section of a DEF."""
    if not path.is_file():
        raise CheckError(f"missing result {path}")
    design = None
    declared = None
    pins = 0
    ports = {"INPUT": set(), "OUTPUT": set(), "INOUT": set()}
    with path.open() as lines:
        for line in lines:
            if line.startswith("DESIGN "):
                design = line.split()[1]
            elif match := DEF_PIN_COUNT.match(line):
                declared = int(match.group(1))
            elif line.startswith("END PINS"):
                break
            elif declared is not None and line.lstrip().startswith("- "):
                if not (match := DEF_PIN.match(line)):
                    raise CheckError(f"unparsed pin in {path.name}: {line.strip()[:100]!r}")
                pins += 1
                name, direction, use = match.groups()
                if use in ("SIGNAL", "CLOCK"):
                    ports[direction].add(name)
        else:
            raise CheckError(f"{path.name} has no complete PINS section")
    if pins != declared:
        raise CheckError(f"{path.name} declares {declared} pins and lists {pins}")
    return design, ports


def sdc_faults(name, sdc, design, ports, synchronizer):
    """Faults of an SDC against the one clock, the port delays and the synchronizer's false path."""
    faults = []
    if sdc["design"] != design:
        faults.append(f"{name} is for design {sdc['design']} instead of {design}")

    clock = clock_port = None
    if len(sdc["clocks"]) != 1:
        faults.append(f"{name} defines {len(sdc['clocks'])} clocks instead of one")
    else:
        clock, period, clock_port = sdc["clocks"][0]
        if abs(period - PERIOD_PS) > 1e-3:
            faults.append(f"{name} clock {clock} has a period of {period:g} ps instead of {PERIOD_PS:g}")
        if clock_port not in ports["INPUT"]:
            faults.append(f"{name} puts clock {clock} on {clock_port} which is not an input")
        for other in sdc["propagated"]:
            if other != clock:
                faults.append(f"{name} propagates clock {other} which it does not define")

    # PORT DELAYS
    expected_ports = {"input": ports["INPUT"] - {clock_port}, "output": ports["OUTPUT"]}
    for kind, names in expected_ports.items():
        for limit, value in PORT_DELAY_PS.items():
            wrong = []
            for port in sorted(names):
                delays = sdc["delays"].get((kind, port), {"max": [], "min": []})[limit]
                if len(delays) != 1 or delays[0][0] != clock or abs(delays[0][1] - value) > 1e-3:
                    wrong.append(port)
            if wrong:
                faults.append(f"{name} has {len(wrong)} {kind}s without exactly one "
                              f"-{limit} {value:g} on {clock or 'a clock'} ({' '.join(wrong[:3])})")
    stray = sorted(port for kind, port in sdc["delays"] if port not in expected_ports[kind])
    if stray:
        faults.append(f"{name} sets {len(stray)} port delays on no data port ({' '.join(stray[:3])})")

    # EXCEPTIONS
    expected = 1 if synchronizer else 0
    count = len(sdc["false_paths"]) + len(sdc["other_exceptions"])
    if count != expected:
        faults.append(f"{name} holds {count} timing exceptions instead of {expected}")
    for line in sdc["other_exceptions"]:
        faults.append(f"{name} holds an exception other than the synchronizer's false path "
                      f"({line[:60]})")
    for pins in sdc["false_paths"]:
        others = [pin for pin in pins if not SYNC_RESET_PIN.match(pin)]
        if others:
            faults.append(f"{name} has a false path to {len(others)} pins outside the "
                          f"synchronizer ({' '.join(others[:3])})")
        elif len(pins) != synchronizer:
            faults.append(f"{name} has a false path to {len(pins)} synchronizer pins "
                          f"instead of {synchronizer}")
    return faults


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
    """Run time and peak memory over the step logs, and the step logs that give neither.

    The corner check runs outside the flow's steps and prints no time line.
    """
    seconds = 0.0
    peak_kb = 0
    steps = 0
    untimed = []
    for path in sorted(logs.glob("*.log")):
        timed = False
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
            timed = True
        if not timed and path.name != "6_corners.log":
            untimed.append(path.name)
    if not steps:
        raise CheckError(f"no step times in {logs}")
    return seconds, peak_kb, untimed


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
    slack, reset, endpoints, exceptions, async_pins, unrouted, names = \
        read_corners(reports / "6_corners.rpt")
    def_design, ports = read_def_ports(run / "results" / "asap7" / design / "base" / "6_final.def")
    final_sdc = read_sdc(run / "results" / "asap7" / design / "base" / "6_final.sdc")
    corner_sdc = read_sdc(reports / "6_corners.sdc")
    seconds, peak_kb, untimed = read_steps(logs)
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
        "untimed": untimed,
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
        elif worst >= PERIOD_PS:
            row["faults"].append(f"{check} slack {worst:.6g} ps at {corner} is not below the period")
    for (corner, check), count in sorted(endpoints.items()):
        if not count:
            row["faults"].append(f"no {check} endpoints timed at {corner}")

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
        elif worst is not None and worst >= PERIOD_PS:
            row["faults"].append(f"{check} slack {worst:.6g} ps at {corner} is not below the period")
    row["reset_pins"] = min(checks for _, checks in reset.values())

    # CONSTRAINTS
    # The corner check must time exactly the synchronizer's false path, or none in a unit
    # without the synchronizer, and both its SDC and the final stage's must constrain every
    # port on the one clock.
    if exceptions != (1 if synchronizer else 0):
        row["faults"].append(f"{exceptions} timing exceptions at the corner check "
                             f"instead of {1 if synchronizer else 0}")
    found = len(corner_sdc["false_paths"]) + len(corner_sdc["other_exceptions"])
    if found != exceptions:
        row["faults"].append(f"6_corners.rpt counts {exceptions} exceptions and 6_corners.sdc holds {found}")
    if ports["INOUT"]:
        inouts = sorted(ports["INOUT"])
        row["faults"].append(f"{len(inouts)} inout signal ports ({' '.join(inouts[:3])})")
    row["faults"] += sdc_faults("6_corners.sdc", corner_sdc, def_design, ports, synchronizer)
    row["faults"] += sdc_faults("6_final.sdc", final_sdc, def_design, ports, synchronizer)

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
        if row["untimed"]:
            print(f"{'':25} no time line in {', '.join(row['untimed'])}, so minutes and peak GB "
                  "leave out those steps")
    print("slack in ps at 2500 ps, reset pins timed, from reports/.../6_corners.rpt")
    print("resets: reset pins timed for recovery and removal, the fewest over both corners")
    print("minutes: sum of the flow's step times, peak GB: largest step, from logs/.../*.log")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_check.py RUN_DIR...")
    sys.exit(main(sys.argv[1:]))
