#!/usr/bin/env python3
"""Juterbog-BF synthesis summary."""

import argparse
import json
import re
import sys
from pathlib import Path

MEMORY_LIMIT_BITS = 1_153_434
FLOP_ARRAY_LIMIT_BITS = 4096
MACRO_SHAPE = re.compile(r"^fakeram\w*?_(\d+)x(\d+)$")
FLOP_CELL = re.compile(r"^(DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")
FRAME_CLOCK = re.compile(r"^frame_clk_\d+$")


def read_stat(path):
    """Return {module: {"area": float, "cells": {type: count}}} from a Yosys stat report."""
    modules = {}
    current = None
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line.strip())
        if header:
            name = header.group(1).lstrip("\\")
            current = None if name == "design hierarchy" else modules.setdefault(
                name, {"area": 0.0, "cells": {}})
            continue
        if current is None:
            continue
        area = re.match(r"^\s*Chip area for module '\\?(.+)': ([\d.]+(?:[eE][+-]?\d+)?)", line)
        if area:
            current["area"] = float(area.group(2))
            continue
        cell = re.match(r"^\s+(\d+)\s+(?:[\d.]+(?:[eE][+-]?\d+)?|-)?\s+(\S+)$", line)
        if cell and ("_ASAP7_" in cell.group(2) or cell.group(2).startswith("fakeram")):
            current["cells"][cell.group(2)] = current["cells"].get(cell.group(2), 0) + int(cell.group(1))
    return modules


def read_memories(path):
    """Return (bits, writable, module) for every memory Yosys inferred before mapping."""
    memories = []
    design = json.loads(path.read_text())
    for module, data in design["modules"].items():
        for cell in data.get("cells", {}).values():
            if not cell["type"].startswith("$mem"):
                continue
            parameters = {key: int(value, 2) if isinstance(value, str) else value
                          for key, value in cell["parameters"].items()
                          if key in ("WIDTH", "SIZE", "WR_PORTS")}
            bits = parameters["WIDTH"] * parameters["SIZE"]
            memories.append((bits, parameters.get("WR_PORTS", 0) > 0, module))
    return memories


def owner(module, top):
    """Name the unit that a uniquified module belongs to, from its instance path."""
    if "$" not in module:
        return "top level" if module == top else module
    path = module.split("$", 1)[1].split(".")
    return path[1].removeprefix("u_") if len(path) > 1 else path[0]


def unit_of(pin):
    """Name the unit of a timing start or end point of the stitched netlist."""
    if "/" not in pin:
        return "port"
    if pin.count("/") == 1:
        return "top level"
    return pin.split("/", 1)[0].removeprefix("u_")


def cell_kind(cell):
    return re.sub(r"_ASAP7_75t_\w+$", "", cell)


def read_work(work, whole, missing):
    """Return the modules, memories and design name of one synthesis run."""
    reports = sorted(work.glob("reports/asap7/*/base/synth_stat.txt"))
    memory_files = sorted(work.glob("results/asap7/*/base/mem.json"))
    if not reports:
        missing.append(f"synthesis statistics of {work.name}")
        return None
    if not memory_files:
        missing.append(f"inferred arrays of {work.name}")
    design = reports[0].parent.parent.name.rsplit("_", 1)[0]
    modules = read_stat(reports[0])
    if not modules:
        missing.append(f"synthesis statistics of {work.name}")
    memories = read_memories(memory_files[0]) if memory_files else []

    # Charge everything to the unit when the run is one unit of the whole
    if whole:
        name = "top level" if design == "jbf_top" else design.removeprefix("jbf_")
        return design, {module: name for module in modules}, modules, memories
    return design, {module: owner(module, design) for module in modules}, modules, memories


def read_timing(path):
    """Return the timing lines of the STA log, by tag."""
    timing = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if fields and fields[0].startswith("jbf_"):
                timing.setdefault(fields[0], []).append(fields[1:])
    return timing


def print_worst(timing, tag, title, missing, frame_clocks):
    """Print the worst path per clock and check that every clock has one."""
    print(f"\n{title}")
    lines = timing.get(tag, [])
    clocks = [fields[1] for fields in lines]
    if "clk" not in clocks:
        missing.append(f"{title.lower()} of clk")
    if frame_clocks and not any(FRAME_CLOCK.match(clock) for clock in clocks):
        missing.append(f"{title.lower()} of the frame clocks")
    status = 0
    for fields in lines:
        corner, clock, slack = fields[0], fields[1], fields[2]
        if slack == "none":
            print(f"  {corner} {clock:12} no constrained path")
            continue
        verdict = "met" if float(slack) >= 0 else "VIOLATED"
        status |= float(slack) < 0
        print(f"  {corner} {clock:12} {float(slack):9.1f} {verdict:8} {fields[3]} -> {fields[4]}")
    return status


def print_failures(timing, tag, title, missing):
    """Group failing endpoints by the units they start and end in."""
    counts = [int(fields[1]) for fields in timing.get("jbf_count", []) if fields[0] == tag]
    print(f"\n{title}")
    if counts != [len(timing.get(tag, []))]:
        missing.append(title.lower())
        print("  missing")
        return
    groups = {}
    for corner, clock, slack, start, end in timing.get(tag, []):
        key = (clock, unit_of(start), unit_of(end))
        group = groups.setdefault(key, {"count": 0, "worst": None})
        group["count"] += 1
        if group["worst"] is None or float(slack) < float(group["worst"][0]):
            group["worst"] = (slack, start, end)
    if not groups:
        print("  none")
    for (clock, start_unit, end_unit), group in sorted(groups.items(),
                                                       key=lambda item: float(item[1]["worst"][0])):
        slack, start, end = group["worst"]
        print(f"  {clock:12} {start_unit:>9} -> {end_unit:9} {group['count']:6} endpoints, "
              f"worst {float(slack):8.1f}: {start} -> {end}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sta", type=Path, required=True, help="timing log")
    parser.add_argument("work", type=Path, nargs="+", help="synthesis work folders")
    arguments = parser.parse_args()

    missing = []
    whole = len(arguments.work) > 1
    runs = [run for run in (read_work(work, whole, missing) for work in arguments.work) if run]
    top = runs[0][0] if runs else "nothing"

    # Tally macros, flops and area per unit
    units = {}
    macros = {}
    for _, owners, modules, _ in runs:
        for module, data in modules.items():
            unit = units.setdefault(owners[module], {"area": 0.0, "cells": 0, "flops": 0,
                                                     "latches": 0, "macro_bits": 0})
            unit["area"] += data["area"]
            for cell, count in data["cells"].items():
                kind = cell_kind(cell)
                unit["cells"] += count
                shape = MACRO_SHAPE.match(cell)
                if shape:
                    macros[cell] = macros.get(cell, 0) + count
                    unit["macro_bits"] += int(shape.group(1)) * int(shape.group(2)) * count
                elif FLOP_CELL.match(kind):
                    unit["flops"] += count
                elif LATCH_CELL.match(kind):
                    unit["latches"] += count

    status = 0
    print(f"Synthesis summary of {top}" + (f" from {len(runs)} netlists" if whole else ""))

    print("\nMacro memory")
    total = 0
    for cell, count in sorted(macros.items()):
        shape = MACRO_SHAPE.match(cell)
        bits = int(shape.group(1)) * int(shape.group(2)) * count
        total += bits
        print(f"  {cell:24} {count:5} macros {bits:12,} bits")
    verdict = "within" if total <= MEMORY_LIMIT_BITS else "OVER"
    print(f"  {'total':24} {sum(macros.values()):5} macros {total:12,} bits, "
          f"{verdict} the limit of {MEMORY_LIMIT_BITS:,} bits")
    status |= total > MEMORY_LIMIT_BITS

    print("\nStorage held in flops")
    flops = sum(unit["flops"] for unit in units.values())
    latches = sum(unit["latches"] for unit in units.values())
    print(f"  {flops:,} flop bits, {latches:,} latch bits")
    if latches:
        print("  error: the design contains latches")
        status = 1

    print("\nArrays in flops and constant tables")
    memories = [memory for run in runs for memory in run[3]]
    writable = [m for m in memories if m[1]]
    tables = [m for m in memories if not m[1]]
    print(f"  {len(writable)} writable arrays, {sum(m[0] for m in writable):,} bits, "
          f"largest {max((m[0] for m in writable), default=0):,} bits")
    print(f"  {len(tables)} constant tables, {sum(m[0] for m in tables):,} bits, "
          f"largest {max((m[0] for m in tables), default=0):,} bits")
    for bits, _, module in sorted(writable, reverse=True):
        if bits > FLOP_ARRAY_LIMIT_BITS:
            print(f"  error: writable array of {bits:,} bits in {module}, "
                  f"over the limit of {FLOP_ARRAY_LIMIT_BITS:,}")
            status = 1

    print("\nCell area per unit (um^2, macros included)")
    print(f"  {'unit':16} {'area':>12} {'cells':>10} {'flop bits':>10} {'macro bits':>12}")
    for name, unit in sorted(units.items(), key=lambda item: -item[1]["area"]):
        print(f"  {name:16} {unit['area']:12,.1f} {unit['cells']:10,} {unit['flops']:10,} "
              f"{unit['macro_bits']:12,}")
    print(f"  {'total':16} {sum(u['area'] for u in units.values()):12,.1f} "
          f"{sum(u['cells'] for u in units.values()):10,} {flops:10,} {total:12,}")

    # Report timing of the whole netlist, or of the unit alone
    timing = read_timing(arguments.sta)
    status |= print_worst(timing, "jbf_setup", "Worst setup paths after synthesis (ps)",
                          missing, whole)
    status |= print_worst(timing, "jbf_hold", "Worst hold paths after synthesis (ps)",
                          missing, whole)
    print_failures(timing, "jbf_fail_setup", "Failing setup endpoints by unit (WC)", missing)
    print_failures(timing, "jbf_fail_hold", "Failing hold endpoints by unit (BC)", missing)

    if missing:
        print("\nerror: missing report sections: " + ", ".join(missing))
        return 1
    return status


if __name__ == "__main__":
    sys.exit(main())
