#!/usr/bin/env python3
"""Sign-off check of a layout from the flow's reports and logs."""

import argparse
import re
import sys
from pathlib import Path

CLOCK = "clk"
CLOCK_PERIOD_PS = 2500.0
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
ASYNC_CHECKS = ("recovery", "removal")

SLACK_LINE = re.compile(
    r"slack (\w+) (setup|hold|recovery|removal) worst (\S+) total (-?[\d.]+) failing (\d+)$")
ASYNC_LINE = re.compile(r"asynchronous pins (\d+) driven (\d+)$")
CLOCK_LINE = re.compile(r"clock (\S+) period (-?[\d.]+)$")
PORTS_LINE = re.compile(r"ports without delay (\d+)$")
NETS_LINE = re.compile(r"nets signal (\d+) unrouted (\d+)$")
CELLS_LINE = re.compile(
    r"cells (\d+) area ([\d.]+) macros (\d+) macro_area ([\d.]+) die ([\d.]+) ([\d.]+) "
    r"core ([\d.]+) ([\d.]+)$")

DRC_LINES = (
    re.compile(r"violation type: (.+)$"),
    re.compile(r"\s*srcs:.*$"),
    re.compile(r"\s*congestion information:.*$"),
    re.compile(r"\s*bbox = .*$"),
)

MACRO_INSTANCE = re.compile(r"^\s*(fake(?:ram|regfile)\w+)\s+\S")

LOG_TIME = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. CPU time: user [\d.]+ sys [\d.]+ "
    r"\(\d+%\)\. Peak memory: (\d+)KB\.")


class CheckError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    slacks = {}
    figures = {"clocks": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := SLACK_LINE.match(line):
            corner, check, worst, total, failing = match.groups()
            if worst == "none":
                slacks[(corner, check)] = (None, float(total), int(failing))
            else:
                slacks[(corner, check)] = (float(worst), float(total), int(failing))
        elif match := ASYNC_LINE.match(line):
            figures["async_pins"] = int(match.group(1))
            figures["async_driven"] = int(match.group(2))
        elif match := CLOCK_LINE.match(line):
            figures["clocks"][match.group(1)] = float(match.group(2))
        elif match := PORTS_LINE.match(line):
            figures["ports_without_delay"] = int(match.group(1))
        elif match := NETS_LINE.match(line):
            figures["signal_nets"] = int(match.group(1))
            figures["unrouted_nets"] = int(match.group(2))
        elif match := CELLS_LINE.match(line):
            figures["cells"] = int(match.group(1))
            figures["cell_area"] = float(match.group(2))
            figures["macros"] = int(match.group(3))
            figures["macro_area"] = float(match.group(4))
            figures["die"] = (float(match.group(5)), float(match.group(6)))
            figures["core"] = (float(match.group(7)), float(match.group(8)))
        else:
            raise CheckError(f"{path.name}:{number}: unparsed line: {line!r}")
    for key in ("async_pins", "ports_without_delay", "signal_nets", "cells"):
        if key not in figures:
            raise CheckError(f"{path.name}: section {key} missing")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise CheckError(f"{path.name}: no {check} line for corner {corner}")
            if slacks[(corner, check)][0] is not None:
                continue
            if check not in ASYNC_CHECKS:
                raise CheckError(f"{path.name}: no timed path at {corner} for {check}")
            if figures["async_driven"]:
                raise CheckError(f"{path.name}: no timed path at {corner} for {check}, though "
                                 f"{figures['async_driven']} asynchronous pins are driven")
    if CLOCK not in figures["clocks"]:
        raise CheckError(f"{path.name}: no period for clock {CLOCK}")
    return slacks, figures


def read_drc(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if DRC_LINES[0].match(line):
            count += 1
        elif not any(pattern.match(line) for pattern in DRC_LINES[1:]):
            raise CheckError(f"{path.name}:{number}: unparsed line: {line!r}")
    return count


def read_netlist_macros(path):
    if not path.is_file():
        raise CheckError(f"missing netlist {path}")
    counts = {}
    for line in path.read_text().splitlines():
        if match := MACRO_INSTANCE.match(line):
            counts[match.group(1)] = counts.get(match.group(1), 0) + 1
    return counts


def read_logs(log_dir, steps):
    for step in steps:
        if not (log_dir / f"{step}.log").is_file():
            raise CheckError(f"missing log {log_dir / step}.log")
    seconds = 0.0
    peak_kb = 0
    for path in sorted(log_dir.glob("*.log")):
        if path.name.endswith(".tmp.log"):
            raise CheckError(f"{path.name}: a step did not finish")
        times = LOG_TIME.findall(path.read_text(errors="replace"))
        if not times:
            raise CheckError(f"{path.name}: no time line")
        hours, minutes, secs, memory = times[-1]
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="the flow's work folder")
    parser.add_argument("--variant", default="asap7/ro_tm/base")
    args = parser.parse_args()

    reports = args.work / "reports" / args.variant
    results = args.work / "results" / args.variant
    logs = args.work / "logs" / args.variant
    steps = ("2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report")
    failures = []
    found = {}
    for name, reader, source in (("drc", read_drc, reports / "5_route_drc.rpt"),
                                 ("netlist", read_netlist_macros, results / "1_2_yosys.v"),
                                 ("logs", lambda path: read_logs(path, steps), logs),
                                 ("signoff", read_signoff, reports / "6_signoff.rpt")):
        try:
            found[name] = reader(source)
        except CheckError as error:
            failures.append(str(error))
    if "drc" in found:
        print(f"router DRC violations {found['drc']}")
    if "logs" in found:
        seconds, peak_kb = found["logs"]
        print(f"layout run time {seconds / 60:.1f} min, peak memory {peak_kb / 1048576:.1f} GiB")
    if failures:
        print("layout check: FAILED: " + "; ".join(failures))
        return 1
    drc = found["drc"]
    slacks, figures = found["signoff"]
    netlist_macros = found["netlist"]

    width, height = figures["die"]
    core_width, core_height = figures["core"]
    used = (figures["cell_area"] + figures["macro_area"]) / (core_width * core_height)
    print(f"cells {figures['cells']}, area {figures['cell_area']:.0f} um2 "
          f"and {figures['macros']} macros of {figures['macro_area']:.0f} um2, "
          f"die {width:.1f} x {height:.1f} um, core {core_width:.1f} x {core_height:.1f} um, "
          f"utilization {100 * used:.1f}% without taps and fill")
    print(f"asynchronous pins of registers {figures['async_pins']}, "
          f"{figures['async_driven']} of them not tied to a constant")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total, failing = slacks[(corner, check)]
            if worst is None:
                print(f"{corner} {check}: no timed path")
                continue
            print(f"{corner} {check}: worst slack {worst:.1f} ps, total negative {total:.1f} ps, "
                  f"{failing} failing endpoints")
            if worst < 0:
                failures.append(f"negative {check} slack at {corner}")
    print("macros in the netlist " + (", ".join(f"{count} {name}" for name, count
                                                 in sorted(netlist_macros.items())) or "none"))
    if figures["macros"] != sum(netlist_macros.values()):
        failures.append(f"{figures['macros']} macros placed, {sum(netlist_macros.values())} in the netlist")
    print(f"signal nets {figures['signal_nets']}, unrouted {figures['unrouted_nets']}")
    print(f"ports without a minimum or maximum delay {figures['ports_without_delay']}")
    for name, period in sorted(figures["clocks"].items()):
        print(f"clock {name} period {period:.1f} ps")
    if abs(figures["clocks"][CLOCK] - CLOCK_PERIOD_PS) > 0.01:
        failures.append(f"clock {CLOCK} timed at {figures['clocks'][CLOCK]} ps, not {CLOCK_PERIOD_PS:.0f} ps")

    if drc:
        failures.append("router DRC violations")
    if figures["unrouted_nets"]:
        failures.append("unrouted nets")
    if figures["ports_without_delay"]:
        failures.append("ports without delay")
    if failures:
        print("layout check: FAILED: " + ", ".join(failures))
        return 1
    print("layout check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
