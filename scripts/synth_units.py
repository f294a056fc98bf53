#!/usr/bin/env python3
"""Cells, registers and area per unit from the flat netlist that make synth writes.

Registers and macros keep the instance path of their unit. A logic cell is counted with the unit
of the nearest register or macro input that it drives, found by a breadth-first walk back from all
of them at once, and logic that reaches only the outputs is counted with the top.
"""

import argparse
import collections
import os
import re

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "rd_out"}
INSTANCE = re.compile(r"^\s+(\w+)\s+(\\?\S+)\s+\($")
PIN = re.compile(r"^\s+\.(\w+)\((.*)\),?$")
USAGE = re.compile(r"^\s*(\d+)\s+(\d+\.\d+)\s+(\S+)$")
NET = re.compile(r"\\\S+|[A-Za-z_][\w$]*(?:\[\d+\])?")


def cell_areas(path):
    areas = {}
    with open(path) as report:
        for line in report:
            match = USAGE.match(line)
            if match and match.group(3) != "cells":
                areas[match.group(3)] = float(match.group(2)) / int(match.group(1))
    return areas


def read_netlist(path):
    cells = []
    current = None
    with open(path) as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if match and match.group(1) != "module":
                current = {"type": match.group(1), "name": match.group(2).lstrip("\\"),
                           "inputs": [], "outputs": []}
                cells.append(current)
                continue
            if current is None:
                continue
            match = PIN.match(line)
            if match:
                nets = [net for net in NET.findall(match.group(2)) if not net[0].isdigit()]
                side = "outputs" if match.group(1) in OUTPUT_PINS else "inputs"
                current[side].extend(nets)
            elif line.strip() == ");":
                current = None
    return cells


def unit_of(name):
    return name.split(".")[0] if "." in name else "ro_tm"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("synth_dir", help="output folder of make synth")
    args = parser.parse_args()

    areas = cell_areas(os.path.join(args.synth_dir, "cells.txt"))
    cells = read_netlist(os.path.join(args.synth_dir, "ro_tm.v"))
    driver = {}
    for index, cell in enumerate(cells):
        for net in cell["outputs"]:
            driver[net] = index

    owner = [None] * len(cells)
    registers = collections.Counter()
    queue = collections.deque()
    for index, cell in enumerate(cells):
        anchored = "DFF" in cell["type"] or not cell["type"].endswith("_ASAP7_75t_R")
        if anchored:
            owner[index] = unit_of(cell["name"])
            registers[owner[index]] += int("DFF" in cell["type"])
            queue.extend((net, owner[index]) for net in cell["inputs"])

    while queue:
        net, unit = queue.popleft()
        index = driver.get(net)
        if index is not None and owner[index] is None:
            owner[index] = unit
            queue.extend((source, unit) for source in cells[index]["inputs"])

    count = collections.Counter()
    area = collections.Counter()
    for index, cell in enumerate(cells):
        unit = owner[index] or "ro_tm"
        count[unit] += 1
        area[unit] += areas.get(cell["type"], 0.0)

    print(f"{'unit':<14} {'cells':>9} {'registers':>10} {'area um2':>10}")
    for unit in sorted(count, key=lambda name: -count[name]):
        print(f"{unit:<14} {count[unit]:>9} {registers[unit]:>10} {area[unit]:>10.0f}")
    print(f"{'total':<14} {sum(count.values()):>9} {sum(registers.values()):>10} "
          f"{sum(area.values()):>10.0f}")


if __name__ == "__main__":
    main()
