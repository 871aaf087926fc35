#!/usr/bin/env python3
"""Juterbog-BF netlist stitching."""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module (\S+?)\s*\(")
INSTANCE = re.compile(r"^  (\S+) ")
PARAMETERS = re.compile(r"^  (jbf_\w+) #\($")
PARAMETERS_END = re.compile(r"^  \) (\S+) \($")


def escaped(name):
    return name if name.startswith("\\") else "\\" + name


def renamed(unit, name):
    """Give a module of a unit netlist a name that no other unit uses."""
    return escaped(f"{unit}__{name.lstrip(chr(92))}")


def copy_unit(unit, path, output):
    """Copy a unit netlist, prefixing every module but the unit's own top."""
    lines = path.read_text().splitlines()
    modules = {m.group(1) for m in map(MODULE.match, lines) if m}
    if unit not in modules:
        sys.exit(f"error: {path} does not define {unit}")
    local = {name: renamed(unit, name) for name in modules if name != unit}
    ports = set()
    current = None
    for line in lines:
        header = MODULE.match(line)
        if header:
            current = header.group(1)
            if current in local:
                line = line.replace(current, local[current] + " ", 1)
        else:
            cell = INSTANCE.match(line)
            if cell and cell.group(1) in local:
                line = line.replace(cell.group(1), local[cell.group(1)], 1)
            declaration = re.match(r"^\s*(?:input|output|inout)\s+(?:\[[^]]*\]\s*)?(\S+?);", line)
            if declaration and current == unit:
                ports.add(declaration.group(1))
        output.write(line + "\n")
    return len(local), ports


def copy_glue(path, units, output):
    """Copy the top-level netlist, dropping the parameters of the unit instances."""
    connections = {}
    skipping = False
    instance = None
    for line in path.read_text().splitlines():
        other = re.match(r"^  ([A-Za-z_\\]\S*) (?:#\(|\S+\s*\()$", line)
        if other and "_ASAP7_" not in other.group(1) and other.group(1) not in units:
            connections[other.group(1)] = set()
        start = PARAMETERS.match(line)
        if start:
            skipping = True
            instance = start.group(1)
            continue
        if skipping:
            end = PARAMETERS_END.match(line)
            if end:
                skipping = False
                output.write(f"  {instance} {end.group(1)} (\n")
                connections[instance] = set()
            continue
        cell = INSTANCE.match(line)
        if cell and cell.group(1) in units and line.rstrip().endswith("("):
            instance = cell.group(1)
            connections[instance] = set()
        pin = re.match(r"^    \.(\S+?)\(", line)
        if pin and instance in connections:
            connections[instance].add(pin.group(1))
        if line == "  );":
            instance = None
        output.write(line + "\n")
    return connections


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--glue", type=Path, required=True)
    parser.add_argument("--output", type=Path, required=True)
    parser.add_argument("units", nargs="+", help="unit=netlist")
    arguments = parser.parse_args()

    units = dict(item.split("=", 1) for item in arguments.units)
    with arguments.output.open("w") as output:
        # Copy every unit under its own module names
        unit_ports = {}
        for unit, netlist in units.items():
            print(f"stitch: reading {unit} from {netlist}", flush=True)
            count, unit_ports[unit] = copy_unit(unit, Path(netlist), output)
            print(f"stitch: {unit} with {count} submodules renamed", flush=True)

        # Copy the top and check that it connects each unit by the unit's ports
        print(f"stitch: reading the top level from {arguments.glue}", flush=True)
        connections = copy_glue(arguments.glue, units, output)

    status = 0
    for unit in units:
        if unit not in connections:
            print(f"error: the top level has no instance of {unit}")
            status = 1
        elif connections[unit] != unit_ports[unit]:
            print(f"error: {unit} ports differ, top only {sorted(connections[unit] - unit_ports[unit])}, "
                  f"unit only {sorted(unit_ports[unit] - connections[unit])}")
            status = 1
    extra = set(connections) - set(units)
    if extra:
        print(f"error: no netlist for {sorted(extra)}")
        status = 1
    print(f"stitch: wrote {arguments.output}" if status == 0 else "stitch: failed")
    return status


if __name__ == "__main__":
    sys.exit(main())
