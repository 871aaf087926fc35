#!/usr/bin/env python3
"""Juterbog-BF parameters of a layout block's instances."""

import argparse
import hashlib
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

LITERAL = re.compile(r"^(?:\d+)?'s?([bodh])([0-9a-fA-F_xXzZ?]+)$")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def config_list(config, name):
    """Read a list variable of config.mk, for example JBF_LANE_UNITS."""
    match = re.search(rf"^{name}\s*[:?]?=\s*(.*)$", config.read_text(), re.M)
    if not match:
        raise SystemExit(f"error: {name} is not set in {config}")
    return match.group(1).split()


def number(value, where):
    """Turn a SystemVerilog constant of the AST into a decimal string."""
    literal = LITERAL.match(value.replace(" ", ""))
    if value.lstrip("-").isdigit():
        return value
    if literal and re.fullmatch(r"[0-9a-fA-F_]+", literal.group(2)):
        return str(int(literal.group(2).replace("_", ""), BASES[literal.group(1)]))
    raise SystemExit(f"error: parameter {where} = {value} is not a plain number")


def instances(node, path, found):
    """Collect every instance below a node as (path, module, parameters)."""
    if isinstance(node, list):
        for item in node:
            instances(item, path, found)
        return
    if not isinstance(node, dict):
        return
    if node.get("kind") == "Instance" and isinstance(node.get("body"), dict):
        body = node["body"]
        here = f"{path}.{node['name']}" if path else node["name"]
        module = body["name"]
        parameters = [(member["name"], member.get("value", ""))
                      for member in body.get("members", [])
                      if member.get("kind") == "Parameter" and not member.get("isLocal")]
        found.append((here, module, parameters))
        instances(body.get("members", []), here, found)
        return
    for key, value in node.items():
        if key in ("members", "body") or isinstance(value, (dict, list)):
            instances(value, path, found)


def elaborate(sources, unit, parameters, work):
    """Elaborate one unit as the layout flow does and list its instances."""
    ast = work / f"{unit}.json"
    command = ["slang", "-q", "--ignore-unknown-modules", "-D", "SYNTHESIS", "-D", "JBF_ASAP7", "--top", unit, "--ast-json", str(ast)]
    for name, value in parameters:
        command += ["-G", f"{name}={value}"]
    result = subprocess.run(command + sources, capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"error: slang failed on {unit}\n{result.stdout}{result.stderr}")
    found = []
    instances(json.loads(ast.read_text())["design"], "", found)
    return found


def table(arguments):
    """Instances of every layout unit, cached by the sources, list and configuration."""
    sources = [line.split("//")[0].strip() for line in arguments.list.read_text().splitlines()]
    sources = [str(arguments.root / source) for source in sources if source and not source.endswith("_checker.sv")]
    digest = hashlib.sha1()
    for path in sources + [str(arguments.config)]:
        digest.update(Path(path).read_bytes())
    digest.update(" ".join(arguments.units + ["/"] + arguments.slices).encode())
    cache = arguments.cache
    if cache.exists():
        stored = json.loads(cache.read_text())
        if stored.get("key") == digest.hexdigest():
            return stored["units"]

    # Give each unit the parameters that config.mk gives it
    lane_units = config_list(arguments.config, "JBF_LANE_UNITS")
    beam_units = config_list(arguments.config, "JBF_BEAM_UNITS")
    units = {}
    with tempfile.TemporaryDirectory() as work:
        for unit in arguments.units:
            module = f"jbf_{unit}"
            parameters = []
            if module in lane_units:
                parameters += [("Lanes", 1 if unit in arguments.slices else 2), ("Channels", 16)]
            if module in beam_units:
                parameters += [("Beams", 4)]
            print(f"== elaborate {module} {parameters}", file=sys.stderr)
            units[unit] = elaborate(sources, module, parameters, Path(work))
    # Replace the cache in one step, because parallel jobs of make pnr read it
    cache.parent.mkdir(parents=True, exist_ok=True)
    with tempfile.NamedTemporaryFile("w", dir=cache.parent, delete=False) as partial:
        partial.write(json.dumps({"key": digest.hexdigest(), "units": units}))
    Path(partial.name).replace(cache)
    return units


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("block", help="submodule without jbf_, or parent.submodule, for example recip or apod.recip")
    parser.add_argument("--parent", help="print the block name of this child of a parent block instead")
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parents[1])
    parser.add_argument("--list", type=Path, required=True, help="file list of the layout build")
    parser.add_argument("--config", type=Path, required=True, help="syn/config.mk")
    parser.add_argument("--units", nargs="+", required=True, help="layout units, shared and slices")
    parser.add_argument("--slices", nargs="+", required=True, help="units laid out as one-lane slices")
    parser.add_argument("--cache", type=Path, required=True, help="cache of the elaborated instances")
    arguments = parser.parse_args()
    units = table(arguments)

    # Find the parameter sets of the module's instances, over the whole build or
    # under one parent block
    parent, _, name = arguments.block.rpartition(".")
    if arguments.parent:
        parent, name = arguments.parent.rpartition(".")[2], arguments.block
    module = f"jbf_{name}"
    sets = {}
    for unit, found in units.items():
        scope = [(path, parameters) for path, instance, parameters in found if instance == module]
        if parent:
            parent_paths = [path for path, instance, _ in found if instance == f"jbf_{parent}"]
            scope = [(path, parameters) for path, parameters in scope
                     if any(path.startswith(prefix + ".") for prefix in parent_paths)]
        for path, parameters in scope:
            key = " ".join(f"{key} {number(value, f'{path}.{key}')}" for key, value in parameters)
            sets.setdefault(key, []).append(path)
    if not sets:
        raise SystemExit(f"error: no instance of {module}{f' under jbf_{parent}' if parent else ''}")

    # Name a child by its module alone unless its instances differ across the build
    if arguments.parent:
        whole = set()
        for found in units.values():
            whole |= {" ".join(f"{key} {number(value, key)}" for key, value in parameters)
                      for _, instance, parameters in found if instance == module}
        print(name if len(whole) == 1 else f"{parent}.{name}")
        return 0
    if len(sets) > 1:
        listing = "\n".join(f"  {key or 'no parameters'}: {', '.join(paths)}" for key, paths in sets.items())
        raise SystemExit(f"error: the instances of {module} differ, name the parent as in apod.recip\n{listing}")
    print(next(iter(sets)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
