#!/usr/bin/env python3
"""Juterbog-BF mutation flow."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "table.rst"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"
CATCHERS = ROOT / "dv" / "mutants" / "catchers.txt"
CATCHERS_HEADER = """# The test that caught each row in the last full run, which make mutants tries first.
# It only sets the order: a row still counts as caught only if one of its tests fails.
"""
MAX_WAIVERS = 2
EQY_TIMEOUT = 1800
WORK = ROOT / "build" / "mutants"
SEED = "juterbog-bf mutants"
DRAW_SIZE = 30
PREFERRED_TESTS = ("random", "bmode")

EXCLUDED = {"jbf_pkg", "jbf_top", "jbf_ram_sp", "jbf_sync", "jbf_rst_sync", "jbf_afifo"}
CONTROL_NAMES = re.compile(
    r"state|_en\b|_en_|enable|valid|ready|busy|pending|count|_ptr|done|open|active|"
    r"run|req|ack|flag|sel|first|last|abort|fire|kind|swap|freeze")
SKIP_LINE = re.compile(
    r"^\s*(logic|input|output|inout|localparam|parameter|typedef|wire|reg|genvar|import|"
    r"module|endmodule|function|endfunction|task|endtask|package|endpackage|`|\)|\(|"
    r"begin|end\b|else\s*$|else\s+begin|default\s*:\s*;|case|unique|priority|for\b|"
    r"assert|assume|cover|initial|final|bind|generate|endgenerate)")

HEADER = """Mutants
=======

These are deliberate test bugs: each row is a one-line fault that is applied
to a copy of the RTL, never to ``rtl/`` itself. The tests of the named
directory then run on the copy, and at least one of them must fail. A build
error or a wall-clock time-out does not count as a failure. Rows are only ever
added, and a row leaves the table only if it no longer builds or its line is
gone. ``make mutants`` runs them and names the test that caught each one.

.. list-table::
   :header-rows: 1

   * - Id
     - File
     - Line
     - Kind
     - Old text
     - New text
     - Test
"""

COLUMNS = ["id", "file", "line", "kind", "old", "new", "test"]


# Fault operators, tried in a fixed order

def split_expression(text):
    """Return (head, expression) where faults may be placed in the expression."""
    condition = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)$", text)
    if condition:
        return condition.group(1), condition.group(2)
    assignment = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\- ]+?\s*(?:<=|=)(?!=))(.*)$", text)
    if assignment:
        return assignment.group(1), assignment.group(2)
    return None, None


def replace_first(pattern, replacement, text):
    head, expression = split_expression(text)
    if expression is None:
        return None
    match = re.search(pattern, expression)
    if not match:
        return None
    new = expression[:match.start()] + replacement(match) + expression[match.end():]
    return head + new


def swap_and_or(text):
    return replace_first(r"(?<![&|])[&|](?![&|=])",
                         lambda m: "|" if m.group(0) == "&" else "&", text)


def swap_logical(text):
    return replace_first(r"&&|\|\|", lambda m: "||" if m.group(0) == "&&" else "&&", text)


def swap_equality(text):
    return replace_first(r"==|!=", lambda m: "!=" if m.group(0) == "==" else "==", text)


def swap_add_sub(text):
    return replace_first(r"(?<=[\w)\]] )[+-](?=[ ])",
                         lambda m: "-" if m.group(0) == "+" else "+", text)


def change_comparison(text):
    swaps = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}
    return replace_first(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", lambda m: swaps[m.group(0)], text)


def change_constant(text):
    def bump(match):
        if match.group("fill"):
            return "'1" if match.group("fill") == "'0" else "'0"
        if match.group("decimal"):
            return str(int(match.group("decimal")) + 1)
        width, base, digits = match.group("width"), match.group("base").lower(), match.group("digits")
        radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base]
        value = int(digits.replace("_", ""), radix) + 1
        if width:
            value %= 1 << int(width)
        return f"{width or ''}'{base}{value:{ {2: 'b', 10: 'd', 16: 'x', 8: 'o'}[radix] }}"
    pattern = (r"(?P<fill>'[01])(?![\w'])"
               r"|(?<![\w'$])(?P<width>\d+)?'(?P<base>[bdhoBDHO])(?P<digits>[0-9a-fA-F_]+)(?![\w'])"
               r"|(?<![\w'$.\[:])(?P<decimal>\d+)(?![\w'.:\]])")
    return replace_first(pattern, bump, text)


def invert_condition(text):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?\s*)$", text)
    if not match:
        return None
    return f"{match.group(1)}!({match.group(2)}){match.group(3)}"


def drop_enable(text):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?\s*)$", text)
    if not match or "rst" in match.group(2):
        return None
    return f"{match.group(1)}1'b1{match.group(3)}"


def stuck_at_zero(text):
    head, expression = split_expression(text)
    if expression is None or head.lstrip().startswith(("if", "else", "end")):
        return None
    value = expression.strip().rstrip(";").strip()
    if not value or re.fullmatch(r"(\d*'[bdhoBDHO])?[0-9a-fA-F_]+|'[01]", value):
        return None
    return f"{head} '0;"


OPERATORS = [
    invert_condition, swap_and_or, change_constant, swap_add_sub,
    drop_enable, change_comparison, swap_logical, swap_equality,
]


# Candidate lines

def unit_files():
    files = []
    for path in sorted((ROOT / "rtl").glob("jbf_*.sv")):
        name = path.stem
        if name in EXCLUDED or name.endswith("_pkg") or name.endswith("_checker"):
            continue
        files.append(path)
    return files


def classify(path):
    """Yield (line number, text, kind) for every line a fault may be placed on."""
    depth = 0
    in_always = False
    reset_depth = None
    case_stack = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.split("//")[0].rstrip()
        stripped = text.strip()
        if re.match(r"^\s*always(_ff|_comb|_latch)?\b", text):
            in_always = True
            depth = 0
        opened = len(re.findall(r"\bbegin\b", text)) + len(re.findall(r"\bcase[zx]?\b|\bunique\s+case\b", text))
        closed = len(re.findall(r"\bend\b", text)) + len(re.findall(r"\bendcase\b", text))
        case_match = re.search(r"\bcase[zx]?\s*\((.*)\)", text)
        if case_match:
            case_stack.append("state" in case_match.group(1))
        if "endcase" in text and case_stack:
            case_stack.pop()
        entering_reset = re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", text) is not None
        if reset_depth is not None and not entering_reset and depth - closed <= reset_depth:
            reset_depth = None
        if entering_reset:
            reset_depth = depth
        depth += opened - closed
        in_reset = reset_depth is not None and depth > reset_depth
        if in_always and depth <= 0 and re.search(r"\bend\b|;", text) and not text.lstrip().startswith("always"):
            in_always = False

        if in_reset or not stripped or "`" in stripped or "rst_n" in stripped or "$" in stripped:
            continue
        if SKIP_LINE.match(text) and not re.match(r"^\s*(end\s+)?else\s+if\b", text):
            continue
        head, expression = split_expression(text)
        fsm_item = bool(case_stack and case_stack[-1] and re.match(r"^\s*[\w']+\s*:", text))
        if expression is None and not fsm_item:
            continue
        if not in_always and not text.lstrip().startswith("assign"):
            continue
        control = False
        if in_always:
            target = head or ""
            if re.match(r"^\s*(end\s+)?(else\s+)?if\b", text) or fsm_item or CONTROL_NAMES.search(target):
                control = True
        yield number, stripped, "control" if control else "datapath"


def mutate(text, start):
    """Apply the first operator that fits, starting the search at index start.

    A line that has none of the operators gets its value stuck at zero.
    """
    for offset in range(len(OPERATORS)):
        operator = OPERATORS[(start + offset) % len(OPERATORS)]
        new = operator(text)
        if new is not None and new != text:
            return new
    return stuck_at_zero(text)


# Table

def read_table():
    if not TABLE.exists():
        return []
    rows = []
    current = None
    for line in TABLE.read_text().splitlines():
        if line.startswith("   * - "):
            current = [line[len("   * - "):]]
            rows.append(current)
        elif line.startswith("     - ") and current is not None:
            current.append(line[len("     - "):])
    result = []
    for fields in rows[1:]:
        row = dict(zip(COLUMNS, fields))
        for key in ("file", "old", "new"):
            row[key] = row[key].removeprefix("``").removesuffix("``")
        row["line"] = int(row["line"])
        result.append(row)
    return result


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    lines = [HEADER.rstrip("\n")]
    for row in rows:
        lines.append(f"   * - {row['id']}")
        lines.append(f"     - ``{row['file']}``")
        lines.append(f"     - {row['line']}")
        lines.append(f"     - {row['kind']}")
        lines.append(f"     - ``{row['old']}``")
        lines.append(f"     - ``{row['new']}``")
        lines.append(f"     - {row['test']}")
    TABLE.write_text("\n".join(lines) + "\n")


def test_for(path, dirs):
    """Name the test directory whose tests should catch a fault in this file."""
    units = sorted((d for d in dirs if d.name.startswith("unit/")),
                   key=lambda d: -len(d.name))
    for test_dir in units:
        unit = test_dir.name.split("/", 1)[1]
        if path.stem == f"jbf_{unit}" or path.stem.startswith(f"jbf_{unit}_"):
            return test_dir.name
    return "tb"


def shuffled(lines, draw):
    """Shuffle with shuf from a fixed byte stream, so that a draw can be repeated."""
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / f"random_{draw}.bin"
    with open(source, "wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"{SEED} {draw} {block}".encode()).digest())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def draw(count):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    dirs = run_tests.find_dirs()
    candidates = {"control": [], "datapath": []}
    texts = {}
    for path in unit_files():
        relative = path.relative_to(ROOT).as_posix()
        for number, text, kind in classify(path):
            if (relative, number) not in taken:
                key = f"{relative}:{number}"
                candidates[kind].append(key)
                texts[key] = (path, text)
    print(f"{len(candidates['control'])} control and {len(candidates['datapath'])} datapath "
          f"lines in {len(unit_files())} files")

    added = []
    quota = {"control": count // 2, "datapath": count - count // 2}
    for kind in ("control", "datapath"):
        for key in shuffled(candidates[kind], f"{len(rows)} {kind}"):
            if quota[kind] == 0:
                break
            path, text = texts[key]
            new = mutate(text, len(rows) + len(added))
            if new is None:
                continue
            relative, number = key.rsplit(":", 1)
            added.append({
                "id": f"M{len(rows) + len(added) + 1:02d}",
                "file": relative,
                "line": int(number),
                "kind": kind,
                "old": text,
                "new": new.strip(),
                "test": test_for(path, dirs),
            })
            quota[kind] -= 1
    for row in added:
        print(f"{row['id']} {row['kind']:8} {row['file']}:{row['line']} -> {row['test']}")
    if any(quota.values()):
        print(f"warning: only {len(added)} of {count} lines could be drawn")
    write_table(rows + added)
    print(f"{len(added)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


# Running the rows

def find_tests(label, dirs):
    """Return the test directory and the tests a row runs: a whole directory or one test."""
    directory, _, name = label.partition("/") if label.startswith("tb") else label.rpartition("/")
    if label in (d.name for d in dirs):
        directory, name = label, ""
    for test_dir in dirs:
        if test_dir.name != directory:
            continue
        tests = [(test_name, plusargs) for test_name, plusargs in test_dir.tests
                 if not name or test_name == name]
        tests = [t for t in tests if not re.search(r"model|selftest|budget", t[0])]
        return test_dir, tests
    return None, []


def apply(row, rtl_copy):
    """Write the fault into the copy. Return False if its line is gone."""
    path = rtl_copy / Path(row["file"]).name
    lines = path.read_text().splitlines(keepends=True)
    index = row["line"] - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        matches = [i for i, line in enumerate(lines) if line.split("//")[0].strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def read_catchers():
    """Return {id: test} from the list of the tests that caught each row last time."""
    catchers = {}
    if not CATCHERS.exists():
        return catchers
    for line in CATCHERS.read_text().splitlines():
        fields = line.split("#")[0].split()
        if len(fields) == 2:
            catchers[fields[0]] = fields[1]
    return catchers


def write_catchers(rows, catchers):
    """Record the test that caught each row, so that the next run tries it first."""
    lines = [CATCHERS_HEADER.rstrip("\n")]
    lines += [f"{row['id']} {catchers[row['id']]}" for row in rows if catchers.get(row["id"])]
    CATCHERS.write_text("\n".join(lines) + "\n")


def test_order(row, test_dir, tests, seconds, catchers):
    """Order a row's tests so that it is likely caught early.

    The test that caught the row last time goes first, then the rest from the
    quickest, by their times in the baseline. Every test still runs if none fails.
    """
    first = catchers.get(row["id"], "")
    known = run_tests.read_known_failures()
    tests = [t for t in tests if f"{test_dir.name}/{t[0]}" not in known and t[0] not in known]
    return sorted(tests, key=lambda t: (f"{test_dir.name}/{t[0]}" != first,
                                        seconds.get(f"{test_dir.name}/{t[0]}", 0.0)))


def run_row(row, dirs, baseline, seconds, catchers, build_jobs):
    """Apply one row to a copy and run its tests until one fails. Return (outcome, test)."""
    test_dir, tests = find_tests(row["test"], dirs)
    if test_dir is None or not tests:
        return "no test", ""
    if not baseline.get(row["test"], False):
        return "baseline fails", ""
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    if not apply(row, work / "rtl"):
        return "line gone", ""
    built, _ = run_tests.build(test_dir, work / "build", work / "rtl", jobs=build_jobs)
    if not built:
        return "not built", ""
    timed_out = ""
    for name, plusargs in test_order(row, test_dir, tests, seconds, catchers):
        status, _, _ = run_tests.run_test(test_dir, work / "build", name, plusargs)
        if status == "fail":
            return "killed", f"{test_dir.name}/{name}"
        if status == "timeout":
            timed_out = f"{test_dir.name}/{name}"
    return ("timed out", timed_out) if timed_out else ("survived", "")


def run_baseline(labels, dirs, jobs):
    """Build each directory a row names from the unmutated RTL and run the tests the rows run.

    Return ({label: passed}, {test: seconds}). A directory is built once for all
    of its labels. The builds also fill the compiler cache that the mutant
    builds then draw on.
    """
    known = run_tests.read_known_failures()
    build_jobs, build_workers = run_tests.build_plan(jobs)
    queue = run_tests.WorkQueue(jobs, build_workers)
    lock = threading.Lock()
    passed = {}
    seconds = {}
    remaining = {}

    def finish(test_dir, ok):
        with lock:
            passed[test_dir.name] = passed.get(test_dir.name, True) and ok
            remaining[test_dir.name] -= 1
            if remaining[test_dir.name] == 0:
                print(f"baseline {test_dir.name}: {'pass' if passed[test_dir.name] else 'fails'}")
                sys.stdout.flush()

    def run_one(test_dir, name, plusargs):
        status, duration, _ = run_tests.run_test(test_dir, WORK / "baseline", name, plusargs)
        with lock:
            seconds[f"{test_dir.name}/{name}"] = duration
            if status != "pass":
                print(f"baseline {test_dir.name}/{name}: {status}")
        finish(test_dir, status == "pass")

    def build_one(test_dir, tests):
        ok = run_tests.build(test_dir, WORK / "baseline", ROOT / "rtl", jobs=build_jobs)[0]
        with lock:
            remaining[test_dir.name] = len(tests) if ok and tests else 1
            if not ok:
                print(f"baseline {test_dir.name}: build failed")
        if not ok or not tests:
            finish(test_dir, ok)
            return
        for name, plusargs in tests:
            queue.add_test(run_one, test_dir, name, plusargs)

    # Gather the tests of every label by directory
    wanted = {}
    directory_of = {}
    for label in labels:
        test_dir, tests = find_tests(label, dirs)
        if test_dir is None:
            continue
        directory_of[label] = test_dir.name
        entry = wanted.setdefault(test_dir.name, (test_dir, {}))
        for name, plusargs in tests:
            if f"{test_dir.name}/{name}" not in known and name not in known:
                entry[1][name] = plusargs
    for test_dir, tests in wanted.values():
        queue.add_build(build_one, test_dir, list(tests.items()))
    queue.run()
    return {label: passed.get(name, False) for label, name in directory_of.items()}, seconds


def run(ids, jobs, record):
    rows = [row for row in read_table() if not ids or row["id"] in ids]
    if not rows:
        print("no rows to run")
        return 1
    dirs = run_tests.find_dirs()
    print(f"{len(rows)} rows on {jobs} cores")
    sys.stdout.flush()

    # Check that the unmutated design passes every test a row runs, known failures aside
    labels = sorted({row["test"] for row in rows})
    baseline, seconds = run_baseline(labels, dirs, jobs)

    # Start the rows that need an equivalence proof, then those of the slowest
    # directories, so that no long row runs alone at the end
    claimed = read_list(EQUIVALENT)

    def directory_seconds(row):
        return sum(t for name, t in seconds.items() if name.startswith(row["test"] + "/"))
    ordered = sorted(rows, key=lambda row: (row["id"] not in claimed, -directory_seconds(row)))

    # Run the rows one per core, each build on one core since most of it comes from the cache.
    # A survivor listed as equivalent passes only if eqy proves it again here.
    listed = read_catchers()

    def run_and_prove(row):
        outcome, test = run_row(row, dirs, baseline, seconds, listed, 1)
        if outcome == "survived" and row["id"] in claimed:
            outcome = "equivalent" if prove_equivalent(row, jobs) else "survived"
            print(f"{row['id']} {outcome} by eqy: {claimed[row['id']]}")
        return outcome, test

    results = {}
    catchers = {}
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = {pool.submit(run_and_prove, row): row for row in ordered}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]], catchers[row["id"]] = future.result()
            caught_by = f" by {catchers[row['id']]}" if catchers[row["id"]] else ""
            print(f"{row['id']} {results[row['id']]:14} {row['file']}:{row['line']} ({row['test']}){caught_by}")
            sys.stdout.flush()

    # A survivor passes only with a written waiver, and only two may have one
    waivers = read_waivers()
    if len(waivers) > MAX_WAIVERS:
        print(f"error: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    for ident, outcome in results.items():
        if outcome == "survived" and ident in waivers:
            results[ident] = "waived"
            print(f"{ident} waived: {waivers[ident]}")

    report = WORK / "results.txt"
    report.write_text("".join(f"{row['id']} {results[row['id']]} {catchers[row['id']]}\n" for row in rows))
    moved = [ident for ident, test in catchers.items()
             if results[ident] == "killed" and listed.get(ident, test) != test]
    if moved:
        print(f"caught by another test than listed in {CATCHERS.relative_to(ROOT)}: {' '.join(sorted(moved))}")
    if record:
        write_catchers(read_table(), {**listed, **{i: t for i, t in catchers.items() if results[i] == "killed"}})
        print(f"{CATCHERS.relative_to(ROOT)} updated")
    counts = {}
    for outcome in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    caught = counts.get("killed", 0) + counts.get("waived", 0) + counts.get("equivalent", 0)
    print(f"{caught} passed, {len(rows) - caught} failed")
    return 0 if caught == len(rows) else 1


def prove_equivalent(row, jobs=1):
    """Prove with eqy that a row's module equals the unmutated one."""
    work = WORK / f"{row['id']}_eqy"
    shutil.rmtree(work, ignore_errors=True)
    (work / "gate").mkdir(parents=True)
    sources = [path for path in run_tests.read_file_list(ROOT / "rtl")
               if not path.endswith("_checker.sv") and "/rtl/" in path]
    shutil.copytree(ROOT / "rtl", work / "gate", dirs_exist_ok=True)
    if not apply(row, work / "gate"):
        return False
    top = Path(row["file"]).stem
    gold = " ".join(sources)
    gate = " ".join(str(work / "gate" / Path(path).name) for path in sources)
    (work / "check.eqy").write_text(
        f"[gold]\nread_slang --top {top} {gold}\nprep -top {top}\n\n"
        f"[gate]\nread_slang --top {top} {gate}\nprep -top {top}\n\n"
        "[strategy simple]\nuse sat\n")
    # Give up on a proof that runs past the limit, which leaves the row a survivor
    try:
        result = subprocess.run(["eqy", "-j", str(jobs), "-f", "check.eqy"], cwd=work,
                                capture_output=True, text=True,
                                env={**os.environ, "TMPDIR": "/tmp"}, timeout=EQY_TIMEOUT)
    except (OSError, subprocess.TimeoutExpired) as error:
        (work / "eqy.log").write_text(f"eqy did not finish: {error}\n")
        return False
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def read_waivers():
    """Return {id: reason} from the waiver list; a waiver without a reason is an error."""
    return read_list(WAIVERS)


def read_list(path):
    """Return {id: reason} from a list of rows; a row without a reason is an error."""
    waivers = {}
    if not path.exists():
        return waivers
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        ident, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"error: waiver {ident} gives no reason")
        waivers[ident] = reason.strip()
    return waivers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="mode", required=True)
    draw_parser = sub.add_parser("draw", help="draw lines and add rows to the table")
    draw_parser.add_argument("--add", type=int,
                             help="rows to add to an existing table")
    run_parser = sub.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("ids", nargs="*", help="rows to run (all by default)")
    run_parser.add_argument("--jobs", type=int, default=run_tests.available_cores(),
                            help="cores to use (the cores this process may run on)")
    run_parser.add_argument("--record", action="store_true",
                            help=f"write the test that caught each row to {CATCHERS.relative_to(ROOT)}")
    args = parser.parse_args()

    if args.mode == "draw":
        if read_table() and not args.add:
            print(f"{TABLE.relative_to(ROOT)} already has rows; use --add N to draw more")
            return 1
        return draw(args.add or DRAW_SIZE)
    return run(args.ids, max(1, args.jobs), args.record)


if __name__ == "__main__":
    sys.exit(main())
