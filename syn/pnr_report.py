#!/usr/bin/env python3
"""Juterbog-BF layout summary, one row per block."""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

STAGES = {"1_2_yosys.v": "synth", "2_floorplan.odb": "floorplan", "3_3_place_gp.odb": "global place",
          "3_place.odb": "place", "4_cts.odb": "cts", "5_1_grt.odb": "global route",
          "5_route.odb": "route", "6_final.odb": "finish"}
SLACK = re.compile(r"^-?\d+(\.\d+)?([eE][+-]?\d+)?$")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+)")


def seconds(log):
    """Sum the elapsed times that the flow writes at the end of every step log."""
    total = 0
    for match in ELAPSED.finditer(log.read_text(errors="replace")):
        total += int(match.group(1) or 0) * 3600 + int(match.group(2)) * 60 + int(match.group(3))
    return total


def created(path):
    """Return the creation time of a file, or None where the file system keeps none."""
    result = subprocess.run(["stat", "--format=%W", str(path)], capture_output=True, text=True)
    stamp = result.stdout.strip()
    return int(stamp) if result.returncode == 0 and stamp.isdigit() and int(stamp) > 0 else None


def read_block(home, unit):
    """Return the figures of one block and the report sections that are missing."""
    work = home / unit
    logs = next(iter(sorted(work.glob("logs/asap7/*/base"))), None)
    reports = next(iter(sorted(work.glob("reports/asap7/*/base"))), None)
    row = {"unit": unit, "stage": "none", "wall": 0}
    missing = []
    if logs is None:
        return row, ["logs"]

    # Find the last stage whose result was written, and the time taken so far
    results = Path(str(logs).replace("/logs/", "/results/"))
    for result, stage in STAGES.items():
        if (results / result).exists():
            row["stage"] = stage
    finished = [log for log in logs.glob("*.log") if not log.name.endswith(".tmp.log")]
    row["wall"] = sum(seconds(log) for log in finished)

    # Count a running step from the creation of its .tmp.log, which the flow
    # writes as the step starts. A step that was killed outright leaves its
    # .tmp.log, and the rerun truncates it rather than creating it anew, so the
    # count never starts before the previous step ended. That end is also the
    # start where the file system keeps no creation time.
    running = sorted(logs.glob("*.tmp.log"))
    if running:
        previous = max((log.stat().st_mtime for log in finished), default=None)
        starts = [stamp for stamp in (created(running[-1]), previous) if stamp is not None]
        since = max(starts, default=running[-1].stat().st_mtime)
        row["running"] = (f"{running[-1].name.removesuffix('.tmp.log')} "
                          f"since {time.strftime('%H:%M:%S', time.localtime(since))}")
        row["wall"] += int(time.time() - since)

    # Follow detailed routing that has not finished
    route = next((log for log in (logs / "5_2_route.tmp.log", logs / "5_2_route.log") if log.exists()), None)
    if route is not None and not (results / "5_2_route.odb").exists():
        text = route.read_text(errors="replace")
        memory = [float(value) for value in re.findall(r"memory = ([\d.]+) \(MB\)", text)]
        passes = list(re.finditer(r"Start (\d+)\w* optimization iteration", text))

        # Number the passes from 1, because the router calls its first pass the 0th
        if passes:
            done = re.findall(r"Completing (\d+)% with (\d+) violations", text[passes[-1].end():])
            progress = f"at {done[-1][0]}% with {done[-1][1]} violations" if done else "starting"
            row["route"] = (f"detailed route pass {int(passes[-1].group(1)) + 1} {progress}"
                            f"{f', {max(memory) / 1024:.1f} GB' if memory else ''}")

    # Name the first error that the flow wrote, once no step is running, because
    # a rerun leaves the logs of later steps from the attempt before
    for log in [] if running else sorted(logs.glob("*.log")) + [work / "flow.log", work / "sta.log"]:
        text = log.read_text(errors="replace") if log.exists() else ""
        if log.name == "flow.log":
            text = text[text.rfind("\n== ") + 1:]
        error = next((line.strip() for line in text.splitlines()
                      if line.startswith(("[ERROR", "Error", "Command terminated by signal"))), None)
        if error:
            row["error"] = f"{log.name}: {error}"
            break

    # Pins from the synthesized netlist, die from the floorplan
    size = work / "size.txt"
    if size.exists():
        pins = re.search(r"JBF_PINS=(\d+)", size.read_text())
        row["pins"] = int(pins.group(1)) if pins else None
    floorplan = logs / "2_1_floorplan.log"
    die = re.search(r"Die BBox:\s*\(\s*[\d.]+\s+[\d.]+\s*\)\s*\(\s*([\d.]+)\s+([\d.]+)\s*\)",
                    floorplan.read_text()) if floorplan.exists() else None
    if die:
        row["die"] = f"{float(die.group(1)):.0f}x{float(die.group(2)):.0f}"

    # Area and utilization from the final report
    final = logs / "6_report.log"
    area = None
    if final.exists():
        area = re.findall(r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization", final.read_text())
    if area:
        row["area"], row["utilization"] = float(area[-1][0]), float(area[-1][1])
    else:
        missing.append("design area")

    # Peak memory of detailed routing, from the step's own resource line
    route_log = logs / "5_2_route.log"
    peak = re.findall(r"Peak memory: (\d+)KB", route_log.read_text(errors="replace")) if route_log.exists() else []
    if peak:
        row["route_memory"] = int(peak[-1]) / 1024 ** 2

    # Router violations
    drc = reports / "5_route_drc.rpt" if reports else None
    route = logs / "5_2_route.log"
    if drc is not None and drc.exists() and route.exists():
        row["drc"] = len(re.findall(r"violation type", drc.read_text()))
    else:
        missing.append("router violations")

    # Slack at both corners and unrouted nets from the timing run
    sta = work / "sta.log"
    lines = [line.split() for line in sta.read_text().splitlines()] if sta.exists() else []
    paths = []
    for fields in lines:
        if not fields or fields[0] not in ("jbf_setup", "jbf_hold"):
            continue
        if len(fields) == 6 and SLACK.match(fields[3]):
            paths.append(fields)
        elif len(fields) != 4 or fields[3] != "none":
            missing.append("unparsed line: " + " ".join(fields))
    for tag, corner, key in (("jbf_setup", "WC", "setup"), ("jbf_hold", "BC", "hold")):
        worst = min((f for f in paths if f[:2] == [tag, corner]), key=lambda f: float(f[3]), default=None)
        if worst:
            row[key] = float(worst[3])
            row[key + "_path"] = f"{worst[2]}: {worst[4]} -> {worst[5]}"
        else:
            missing.append(f"{key} slack at {corner}")
    for tag, key in (("jbf_fail_setup", "failing_setup"), ("jbf_fail_hold", "failing_hold")):
        count = [int(f[2]) for f in lines if len(f) == 3 and f[:2] == ["jbf_count", tag] and f[2].isdigit()]
        if count:
            row[key] = count[-1]
    unrouted = [int(f[1]) for f in lines if len(f) == 2 and f[0] == "jbf_unrouted" and f[1].isdigit()]
    if unrouted:
        row["unrouted"] = unrouted[-1]
    else:
        missing.append("unrouted nets")
    return row, missing


def check_abstract(home, unit, missing):
    """Note the abstract views of a child that are missing."""
    results = next(iter(sorted((home / unit).glob("results/asap7/*/base"))), None)
    module = "jbf_" + unit.rpartition(".")[2]
    for view in (".lef", "_WC.lib", "_BC.lib"):
        if results is None or not (results / f"{module}{view}").exists():
            missing.append(f"abstract {module}{view}")


def blocks(home, units, depth=0):
    """List each block with its depth, followed by the macros that its last
    layout placed (macros.txt holds the path of each abstract)."""
    for unit in units:
        yield unit, depth
        macros = home / unit / "macros.txt"
        children = [Path(stem).resolve().relative_to(home).parts[0]
                    for stem in (macros.read_text().split() if macros.exists() else [])]
        yield from blocks(home, children, depth + 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("home", type=Path, help="layout work folder")
    parser.add_argument("units", nargs="+", help="blocks, for example seq out regs")
    arguments = parser.parse_args()

    status = 0
    print(f"{'block':14} {'pins':>6} {'die um':>8} {'stage':14} {'setup WC':>9} {'hold BC':>8} "
          f"{'area um2':>10} {'util %':>7} {'DRC':>5} {'unrouted':>8} {'route GB':>8} {'wall':>8}  verdict")
    notes = []
    for unit, depth in blocks(arguments.home.resolve(), arguments.units):
        row, missing = read_block(arguments.home, unit)
        if depth:
            check_abstract(arguments.home, unit, missing)
        failed = list(missing)
        if row.get("setup", 0) < 0:
            failed.append("setup")
        if row.get("hold", 0) < 0:
            failed.append("hold")
        if row.get("drc", 0) > 0:
            failed.append("router violations")
        if row.get("unrouted", 0) > 0:
            failed.append("unrouted nets")
        status |= bool(failed)

        def cell(key, form):
            width = int(re.match(r"\d+", form).group())
            return format(row[key], form) if key in row else "-".rjust(width)
        wall = f"{row['wall'] // 3600}:{row['wall'] // 60 % 60:02}:{row['wall'] % 60:02}"
        pins = str(row.get("pins") or "-")
        name = "  " * depth + unit
        print(f"{name:14} {pins:>6} {row.get('die', '-'):>8} {row['stage']:14} "
              f"{cell('setup', '9.1f')} {cell('hold', '8.1f')} "
              f"{cell('area', '10.1f')} {cell('utilization', '7.1f')} {cell('drc', '5d')} "
              f"{cell('unrouted', '8d')} {cell('route_memory', '8.1f')} {wall:>8}  "
              f"{'FAILED' if failed else 'met'}")
        for key in ("setup_path", "hold_path"):
            if key in row:
                notes.append(f"  {unit} worst {key.split('_')[0]}, {row[key]}")
        for key in ("failing_setup", "failing_hold"):
            if row.get(key):
                notes.append(f"  {unit} {row[key]} endpoints fail {key.split('_')[1]}")
        if "route" in row:
            notes.append(f"  {unit} {row['route']}")
        if "running" in row:
            notes.append(f"  {unit} running {row['running']}")
        if "error" in row:
            notes.append(f"  {unit} stopped, {row['error']}")
        if missing:
            notes.append(f"  {unit} missing: {', '.join(missing)}")
    print("\n".join(notes))
    return status


if __name__ == "__main__":
    sys.exit(main())
