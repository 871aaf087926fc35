#!/usr/bin/env python3
"""Juterbog-BF block pins, cell area and die."""

import argparse
import math
import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^;]+);")
AREA = re.compile(r"Chip area for (top )?module '\\?(.+)': ([\d.]+(?:[eE][+-]?\d+)?)")
SETTING = re.compile(r"^(?:export\s+)?(\w+)\s*[:?]?=\s*(.*?)\s*$")
MACRO_SIZE = re.compile(r"^\s*MACRO\s+(\S+)(.*?)^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", re.M | re.S)


def port_bits(netlist, top):
    """Count the port bits of the top module in a Yosys netlist."""
    bits = 0
    inside = False
    for line in netlist.read_text().splitlines():
        if line.startswith("module "):
            inside = re.match(r"module\s+\\?(\S+?)\s*\(", line).group(1) == top
            continue
        if inside and line.startswith("endmodule"):
            return bits
        port = PORT.match(line) if inside else None
        if port:
            width = abs(int(port.group(2)) - int(port.group(3))) + 1 if port.group(2) else 1
            bits += width * len(port.group(4).split(","))
    raise SystemExit(f"error: module {top} not found in {netlist}")


def cell_area(stat, top):
    """Read the area of the top module and everything below it from a Yosys stat report.
    A hierarchical report gives it as the top module's area, a flat one as the module's own."""
    areas = {bool(match.group(1)): float(match.group(3))
             for match in AREA.finditer(stat.read_text()) if match.group(2) == top}
    if areas:
        return areas.get(True, areas.get(False))
    raise SystemExit(f"error: no area for {top} in {stat}")


def instances(netlist, top, names):
    """Count the instances of each named module in the top module of a netlist."""
    counts = dict.fromkeys(names, 0)
    inside = False
    for line in netlist.read_text().splitlines():
        if line.startswith("module "):
            inside = re.match(r"module\s+\\?(\S+?)\s*\(", line).group(1) == top
            continue
        cell = re.match(r"^\s+\\?(\S+)\s+(?:#\(|\\?\S+\s*\()", line) if inside else None
        if cell and cell.group(1) in counts:
            counts[cell.group(1)] += 1
    return counts


def macro_size(lef):
    """Width and height of the macro in an abstract LEF."""
    match = MACRO_SIZE.search(lef.read_text())
    if not match:
        raise SystemExit(f"error: no macro size in {lef}")
    return match.group(1), float(match.group(3)), float(match.group(4))


def settings(config):
    """Read the plain numeric settings of config.mk that sizing uses."""
    values = {}
    for line in config.read_text().splitlines():
        match = SETTING.match(line)
        if match and match.group(1) not in values:
            values[match.group(1)] = match.group(2)
    return values


def shelves_fit(macros, side):
    """Pack the macros with their halos in rows along the bottom of a square
    core, tallest first, and tell whether they fit."""
    x = y = row = 0.0
    for width, height in sorted(macros, key=lambda size: size[1], reverse=True):
        if width > side or height > side:
            return False
        if x + width > side:
            x, y, row = 0.0, y + row, 0.0
        x += width
        row = max(row, height)
    return y + row <= side


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, help="synthesized netlist (1_2_yosys.v)")
    parser.add_argument("stat", type=Path, help="Yosys stat report (synth_stat.txt)")
    parser.add_argument("top", help="block module, for example jbf_seq")
    parser.add_argument("lefs", type=Path, nargs="*", help="abstract LEF of each macro of the block")
    parser.add_argument("--config", type=Path, default=Path(__file__).with_name("config.mk"),
                        help="layout configuration (syn/config.mk)")
    arguments = parser.parse_args()

    # Print make assignments for the layout flow
    pins = port_bits(arguments.netlist, arguments.top)
    area = cell_area(arguments.stat, arguments.top)
    print(f"JBF_PINS={pins} JBF_CELL_AREA={area:.1f}", end="")
    if not arguments.lefs:
        print()
        return 0

    # Read the macros and how many times the block places each
    config = settings(arguments.config)
    halo_x = halo_y = float(config["JBF_BLOCK_HALO"])
    utilization = float(config["JBF_UTILIZATION"]) / 100
    margin = int(config["JBF_RING_MARGIN"])
    pin_side = int(pins * float(config["JBF_PIN_PITCH"]) / float(config["JBF_PIN_FILL"]) / 4) + 1
    sizes = {}
    for lef in arguments.lefs:
        name, width, height = macro_size(lef)
        sizes[name] = (width, height)
    counts = instances(arguments.netlist, arguments.top, sizes)
    for name, count in counts.items():
        if count == 0:
            raise SystemExit(f"error: {arguments.top} has no instance of macro {name}")
    macros = [(width + 2 * halo_x, height + 2 * halo_y)
              for name, (width, height) in sizes.items() for _ in range(counts[name])]
    macro_area = sum(width * height for width, height in macros)

    # Size the core for the cells at their utilization beside the macros and
    # their halos, then grow it until the macros pack in rows
    core = math.ceil(math.sqrt(area / utilization + macro_area))
    while not shelves_fit(macros, core):
        core += 1
    side = max(core + 2 * margin, pin_side)
    free = (side - 2 * margin) ** 2 - macro_area
    density = min(area / free + 0.10, 0.90)
    print(f" JBF_MACRO_AREA={macro_area:.1f} JBF_DIE_SIDE={side} JBF_PLACE_DENSITY={density:.2f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
