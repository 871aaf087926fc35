#!/usr/bin/env python3
"""Juterbog-BF synthesis summary."""

import json
import re
import sys
from pathlib import Path

MEMORY_LIMIT_BITS = 1_153_434
FLOP_ARRAY_LIMIT_BITS = 4096
MACRO_SHAPE = re.compile(r"^fakeram\w*?_(\d+)x(\d+)$")
FLOP_CELL = re.compile(r"^(DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")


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


def cell_kind(cell):
    return re.sub(r"_ASAP7_75t_\w+$", "", cell)


def main():
    work = Path(sys.argv[1])
    missing = []

    reports = sorted(work.glob("reports/asap7/*/base/synth_stat.txt"))
    modules = read_stat(reports[0]) if reports else {}
    if not modules:
        missing.append("synthesis statistics")
    top = reports[0].parent.parent.name.rsplit("_", 1)[0] if reports else ""

    # Tally macros, flops and area per unit
    units = {}
    macros = {}
    for module, data in modules.items():
        unit = units.setdefault(owner(module, top), {"area": 0.0, "cells": 0, "flops": 0,
                                                     "latches": 0, "macro_bits": 0})
        unit["area"] += data["area"]
        for cell, count in data["cells"].items():
            kind = cell_kind(cell)
            unit["cells"] += count
            shape = MACRO_SHAPE.match(cell)
            if shape:
                bits = int(shape.group(1)) * int(shape.group(2))
                macros[cell] = macros.get(cell, 0) + count
                unit["macro_bits"] += bits * count
            elif FLOP_CELL.match(kind):
                unit["flops"] += count
            elif LATCH_CELL.match(kind):
                unit["latches"] += count

    status = 0
    print(f"Synthesis summary of {top or 'nothing'} in {work}")

    print("\nMacro memory")
    if modules:
        total = 0
        for cell, count in sorted(macros.items()):
            shape = MACRO_SHAPE.match(cell)
            bits = int(shape.group(1)) * int(shape.group(2)) * count
            total += bits
            print(f"  {cell:24} {count:5} macros {bits:12,} bits")
        verdict = "within" if total <= MEMORY_LIMIT_BITS else "OVER"
        print(f"  {'total':24} {sum(macros.values()):5} macros {total:12,} bits, "
              f"{verdict} the limit of {MEMORY_LIMIT_BITS:,} bits")
        if total > MEMORY_LIMIT_BITS:
            status = 1

    print("\nStorage held in flops")
    if modules:
        flops = sum(unit["flops"] for unit in units.values())
        latches = sum(unit["latches"] for unit in units.values())
        print(f"  {flops:,} flop bits, {latches:,} latch bits")
        if latches:
            print("  error: the design contains latches")
            status = 1

    print("\nArrays in flops and constant tables")
    memory_files = sorted(work.glob("results/asap7/*/base/mem.json"))
    if not memory_files:
        missing.append("inferred arrays")
    else:
        memories = read_memories(memory_files[0])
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
    if modules:
        print(f"  {'unit':16} {'area':>12} {'cells':>10} {'flop bits':>10} {'macro bits':>12}")
        for name, unit in sorted(units.items(), key=lambda item: -item[1]["area"]):
            print(f"  {name:16} {unit['area']:12,.1f} {unit['cells']:10,} {unit['flops']:10,} "
                  f"{unit['macro_bits']:12,}")
        print(f"  {'total':16} {sum(u['area'] for u in units.values()):12,.1f} "
              f"{sum(u['cells'] for u in units.values()):10,}")

    print("\nWorst setup paths after synthesis (ps)")
    sta_log = work / "sta.log"
    setups = []
    if sta_log.exists():
        for line in sta_log.read_text().splitlines():
            fields = line.split()
            if fields[:1] == ["jbf_setup"]:
                setups.append(fields[1:])
    if not any(fields[1] == "clk" for fields in setups):
        missing.append("setup timing of clk")
    for fields in setups:
        corner, clock, slack = fields[0], fields[1], fields[2]
        if slack == "none":
            print(f"  {corner} {clock:12} no constrained path")
            continue
        verdict = "met" if float(slack) >= 0 else "VIOLATED"
        print(f"  {corner} {clock:12} {float(slack):9.1f} {verdict:8} "
              f"{fields[3]} -> {fields[4]}")

    if missing:
        print("\nerror: missing report sections: " + ", ".join(missing))
        return 1
    return status


if __name__ == "__main__":
    sys.exit(main())
