#!/usr/bin/env python3
"""Juterbog-BF coverage summary."""

import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")

# Test directories whose runs simulate no RTL, each with its reason. Their runs
# write no counts and are named as such, and every other run must write its own.
NO_RTL = {
    "unit/lag": "the read-lag sweep compares the model's bound with exact geometry and never "
                "constructs its top, which instantiates no design module",
}


def read_points(build):
    """Sum the counts of every coverage point over all runs under build."""
    counts = defaultdict(int)
    files = [path for path in sorted(build.rglob("*.dat")) if not path.name.endswith("__verFiles.dat")]
    for path in files:
        for line in path.read_text(errors="replace").splitlines():
            match = POINT.match(line)
            if not match:
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
            # Instances of one module share their points, so leave the hierarchy out
            key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("page", ""),
                   fields.get("o", ""), fields.get("n", ""))
            counts[key] += int(match.group(2))
    return counts, len(files)


def account_runs(build):
    """Sort the test runs under build by whether they left counts behind.

    Return ({directory: runs without counts}, {directory: runs of a NO_RTL
    directory}, {directory: runs of a NO_RTL directory that wrote counts}).
    """
    missing = defaultdict(int)
    model_only = defaultdict(int)
    contradicted = defaultdict(int)
    for log in sorted(build.rglob("*.log")):
        if log.name == "build.log":
            continue

        # Skip a log older than its directory's build, because it is from an earlier pass
        build_log = log.parent / "build.log"
        if build_log.exists() and log.stat().st_mtime < build_log.stat().st_mtime:
            continue

        directory = log.parent.relative_to(build).as_posix()
        wrote = log.with_suffix(".dat").exists()
        if directory in NO_RTL:
            (contradicted if wrote else model_only)[directory] += 1
        elif not wrote:
            missing[directory] += 1
    return missing, model_only, contradicted


def report_runs(build):
    """Name the runs that wrote no counts. Return True if one of them should have."""
    missing, model_only, contradicted = account_runs(build)
    for directory, runs in sorted(model_only.items()):
        print(f"note: {runs} runs of {directory} simulate no RTL and write no counts, "
              f"because {NO_RTL[directory]}")
    for directory, runs in sorted(contradicted.items()):
        print(f"error: {runs} runs of {directory} wrote counts, but NO_RTL says it simulates no RTL")
    # Name the directories whose runs wrote no counts, because their lines are then missing
    for directory, runs in sorted(missing.items()):
        print(f"error: {runs} runs of {directory} wrote no coverage counts and are not counted")
    return bool(missing or contradicted)


def read_exclusions():
    """Return {(file, line or None): reason}; every exclusion must give a reason."""
    excluded = {}
    if not EXCLUSIONS.exists():
        return excluded
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"error: exclusion on line {number} of {EXCLUSIONS.name} gives no reason")
        file, _, at = where.partition(":")
        excluded[(file, int(at) if at else None)] = reason.strip()
    return excluded


def design_file(path):
    relative = Path(path)
    if not relative.is_absolute():
        relative = ROOT / relative
    relative = relative.resolve()
    try:
        relative = relative.relative_to(ROOT)
    except ValueError:
        return None
    name = relative.as_posix()
    if not name.startswith("rtl/") or name.endswith("_checker.sv"):
        return None
    return name


def main():
    build = Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "build" / "coverage"
    counts, runs = read_points(build)
    print(f"coverage from {runs} runs")
    incomplete = report_runs(build)
    if not counts:
        print(f"error: no coverage data under {build}")
        return 1
    excluded = read_exclusions()

    # Tally lines and branches of the design, and cover points everywhere
    totals = {"line": [0, 0], "branch": [0, 0], "cover": [0, 0]}
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for (file, line, page, comment, _), count in sorted(counts.items()):
        kind = {"v_line": "line", "v_branch": "branch"}.get(page.split("/")[0])
        if page.startswith("v_user"):
            totals["cover"][0] += 1
            totals["cover"][1] += count > 0
            if count == 0:
                missed.append(f"cover point {Path(file).name}:{line} ({comment})")
            continue
        name = design_file(file)
        if kind is None or name is None:
            continue
        if (name, None) in excluded or (name, line) in excluded:
            continue
        per_file[name][kind][0] += 1
        per_file[name][kind][1] += count > 0
        totals[kind][0] += 1
        totals[kind][1] += count > 0
        if count == 0:
            missed.append(f"{kind} {name}:{line} ({comment})")

    print(f"{'file':32} {'lines':>16} {'branches':>16}")
    for name, data in sorted(per_file.items()):
        cells = [f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-" for total, hit in
                 (data["line"], data["branch"])]
        print(f"{name:32} {cells[0]:>16} {cells[1]:>16}")
    for (file, line), reason in sorted(excluded.items(), key=lambda item: (item[0][0], item[0][1] or 0)):
        print(f"excluded {file}{':' + str(line) if line else ''}: {reason}")

    report = build / "missed.txt"
    report.write_text("\n".join(missed) + "\n")
    print(f"points never reached: {len(missed)}, listed in {report}")

    known = KNOWN_FAILURES.read_text() if KNOWN_FAILURES.exists() else ""
    failed = incomplete
    if incomplete:
        print("FAIL   coverage/runs: a run that simulates RTL wrote no counts, or a NO_RTL entry is wrong")
    for kind, label in (("line", "lines"), ("branch", "branches"), ("cover", "cover points")):
        total, hit = totals[kind]
        if total == 0:
            print(f"FAIL   coverage/{kind}: no {label} found")
            failed = True
            continue
        percent = 100.0 * hit / total
        status = "PASS" if percent >= TARGET else "FAIL"
        if status == "FAIL" and re.search(rf"^coverage/{kind}\s", known, re.M):
            status = "KNOWN"
        print(f"{status:6} coverage/{kind}: {hit} of {total} {label}, {percent:.1f}% (target {TARGET:.0f}%)")
        failed |= status == "FAIL"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
