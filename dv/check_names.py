#!/usr/bin/env python3
"""Juterbog-BF test names in the documents."""

import argparse
import bisect
import difflib
import fnmatch
import re
import shlex
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "scripts"))
import run_tests  # noqa: E402
import mutants  # noqa: E402

DESIGN_REVIEW = "doc/design_review.rst"
TEST_PLAN = "doc/test_plan.rst"
README = "README.md"
KNOWN_FAILURES = "dv/known_failures.txt"
MUTANT_TABLE = "dv/mutants/table.rst"
CATCHERS = "dv/mutants/catchers.txt"
FORMAL = ROOT / "dv" / "formal"

NAME = r"[a-z][a-z0-9]*(?:_(?:[a-z0-9]+\*?|\*))+"
SUFFIX = r"_[a-z0-9]+"
FULL_NAME = re.compile(NAME + r"$")
LONE_WORD = re.compile(r"[a-z][a-z0-9]*$")
NUMBER = re.compile(r"\d+$")
MUTANT_ID = re.compile(r"M\d+$")
DIRECTORY = re.compile(r"(tb|unit/\w+)$")
LABEL = re.compile(r"(tb|unit/\w+)/([\w*]+)$")
FORMAL_PREFIXES = ("formal", "make formal-ci", "make formal")
TOKEN = re.compile(r"""
    ``(?P<literal>[^`]+)``
  | (?P<open>\()
  | (?P<close>\))
  | (?P<semicolon>;)
  | (?P<comma>,)
  | (?P<colon>:)
  | (?<![\w./+-])(?P<name>(?:""" + NAME + "|" + SUFFIX + r""")(?:/[a-z0-9]+)?)(?![\w/*])
  | (?P<word>[\w.+*-]+|\S)
""", re.VERBOSE)


class Reference:
    """One name that a document gives, and where it must be found."""

    def __init__(self, source, line, written, name, scope, kinds=("ci", "long")):
        self.source = source
        self.line = line
        self.written = written
        self.name = name
        # ("dir", d), ("any",), ("directory",), ("formal", file or None), ("mutant",)
        self.scope = scope
        self.kinds = kinds


class Catalogue:
    """Every name that exists.

    These are the CI tests and long runs of every directory that the runner
    finds, the proofs (sby file and task) and simulation tests of dv/formal,
    and the row ids of the mutant table.
    """

    def __init__(self):
        self.tests = {}
        for long_runs, kind in ((False, "ci"), (True, "long")):
            for test_dir in run_tests.find_dirs(long_runs):
                entry = self.tests.setdefault(test_dir.name, {"ci": set(), "long": set()})
                entry[kind].update(name for name, _ in test_dir.tests)
        self.formal_tasks = {}
        for sby in sorted(FORMAL.glob("*.sby")):
            tasks = set()
            section = None
            for line in sby.read_text().splitlines():
                header = re.match(r"\[(\w+)\]", line.strip())
                if header:
                    section = header.group(1)
                elif section == "tasks" and line.split():
                    tasks.add(line.split()[0])
            self.formal_tasks[sby.stem] = tasks
        self.formal_tests = set()
        tests_file = FORMAL / "tests.txt"
        if tests_file.exists():
            for line in tests_file.read_text().splitlines():
                fields = line.split("#")[0].split()
                if fields:
                    self.formal_tests.add(fields[0])
        self.mutant_ids = {row["id"] for row in mutants.read_table()}

    def names_in(self, directory, kinds):
        entry = self.tests.get(directory, {})
        return sorted(set().union(*(entry.get(kind, set()) for kind in kinds)))

    def candidates(self, reference):
        """Return the names a reference may match, or None if its directory is missing."""
        kind = reference.scope[0]
        if kind == "dir":
            if reference.scope[1] not in self.tests:
                return None
            return self.names_in(reference.scope[1], reference.kinds)
        if kind == "any":
            return sorted({name for directory in self.tests
                           for name in self.names_in(directory, reference.kinds)})
        if kind == "directory":
            return sorted(self.tests)
        if kind == "formal":
            if reference.scope[1]:
                return sorted(self.formal_tasks.get(reference.scope[1], set()))
            return sorted(self.formal_tests.union(*self.formal_tasks.values()))
        return sorted(self.mutant_ids)

    def check(self, reference):
        """Return None when the reference exists, else the error text."""
        names = self.candidates(reference)
        if names is None:
            return f"{reference.name} not checked, because there is no test directory {reference.scope[1]}"
        if any(fnmatch.fnmatchcase(name, reference.name) for name in names):
            return None
        kind = reference.scope[0]
        if kind == "dir":
            where = f"in {reference.scope[1]}"
        elif kind == "formal" and reference.scope[1]:
            where = f"among the tasks of dv/formal/{reference.scope[1]}.sby"
        else:
            where = {"any": "in any directory", "directory": "as a test directory",
                     "formal": "among the formal proofs and simulations", "mutant": "in the mutant table"}[kind]
        if reference.kinds != ("ci", "long"):
            where += f" ({'long runs' if reference.kinds == ('long',) else 'CI tests'})"
        text = f"{reference.name} not found {where}"
        hint = [name for name in names if name.startswith(reference.name.rstrip("*") + "_")]
        hint = hint or difflib.get_close_matches(reference.name, names, n=3, cutoff=0.8)
        if hint:
            text += f" (there are {', '.join(hint[:6])}{' ...' if len(hint) > 6 else ''})"
        return text


def label_reference(source, line, label):
    """Refer to a label of a list: a directory, a directory and a test, or a bare test."""
    match = LABEL.match(label)
    if match:
        return Reference(source, line, label, match.group(2), ("dir", match.group(1)))
    if DIRECTORY.match(label):
        return Reference(source, line, label, label, ("directory",))
    return Reference(source, line, label, label, ("any",))


# Cells of the documents

class Cell:
    """Text of one table cell, with the line of each character."""

    def __init__(self, lines):
        self.starts = []
        parts = []
        offset = 0
        for number, text in lines:
            self.starts.append((offset, number))
            parts.append(text)
            offset += len(text) + 1
        self.text = "\n".join(parts)

    def line(self, offset):
        index = bisect.bisect_right([start for start, _ in self.starts], offset) - 1
        return self.starts[max(index, 0)][1]


def rst_tables(lines):
    """Return every list-table as a list of rows, each a list of cells of (line, text)."""
    tables = []
    table = None
    for number, line in enumerate(lines, 1):
        if line.strip().startswith(".. list-table::"):
            table = []
            tables.append(table)
            continue
        if table is None:
            continue
        if line.strip() and not line.startswith(" "):
            table = None
            continue
        row = re.match(r"\s*\* - (.*)$", line)
        cell = re.match(r"\s*- (.*)$", line)
        if row:
            table.append([[(number, row.group(1))]])
        elif cell and table:
            table[-1].append([(number, cell.group(1))])
        elif line.strip() and table and not line.strip().startswith(":"):
            table[-1][-1].append((number, line.strip()))
    return tables


def column(tables, title):
    """Return the cells of every table column with this header title."""
    cells = []
    for table in tables:
        if not table:
            continue
        header = [" ".join(text for _, text in cell).strip() for cell in table[0]]
        if title in header:
            index = header.index(title)
            cells += [row[index] for row in table[1:] if index < len(row)]
    return cells


class CellScanner:
    """Pick the test references of one cell of the design review or the test plan.

    The rule that tells a test reference from other words:
    - ``tb`` and ``unit/X`` are directory prefixes, and the directory must
      exist. ``tb/name`` and ``unit/X/name`` name one test.
    - A bare lowercase word with an underscore is a test name, or a glob when
      it holds *. It is a test of the directory of the prefix before it in the
      cell. A prefix with no name before the next top-level semicolon or the
      next prefix names its whole directory and governs nothing after it, and
      a name that no prefix governs must be a test of some directory.
    - Under a directory prefix, a lone lowercase word between list separators
      (the prefix, a comma, "and", a semicolon or a parenthesis) is a test
      name too, as tb/calibrate is. A word right after the prefix and before a
      parenthesis is prose ("``unit/delay`` sweeps (...)").
    - Text in parentheses describes the name before it and is skipped, except
      a parenthesis right after a prefix, which holds that prefix's list.
    - Shorthand: in "x_300, _1500 and _2500" and "x_1/2" the suffix replaces
      the last part of the full name before it, "x_0 to x_3" and "_20 to _23"
      take every number between, and "family seeds 5, 11 and 20 to 23" under
      ``unit/X`` names X_family_5 and so on.
    - After ``formal`` or ``make formal-ci``, an sby file name followed by
      words joined by commas and "and" names tasks of that file, and any other
      name must be a simulation test or a proof task.
    - M and digits is a mutant id.
    Other literals in double backquotes (signals, registers, make targets,
    files) are not names and do not change the directory.
    """

    def __init__(self, source, cell, catalogue):
        self.source = source
        self.cell = cell
        self.catalogue = catalogue
        self.references = []
        self.tokens = [(match.lastgroup, match.group(match.lastgroup), match.start())
                       for match in TOKEN.finditer(cell.text)]

    def emit(self, written, name, scope, offset):
        self.references.append(Reference(self.source, self.cell.line(offset), written, name, scope))

    def emit_range(self, low, high, stem, scope, offset):
        for number in range(low + 1, high):
            self.emit(f"{stem}_{number}", f"{stem}_{number}", scope, offset)

    def scan(self):
        scope = ("any",)
        named = False
        after_prefix = False
        parens = []
        previous = None
        range_from = None
        seeds = None
        seed_last = None
        seed_from = None
        formal = None
        sby = None
        tokens = self.tokens

        for index, (kind, text, offset) in enumerate(tokens):
            # Skip descriptions
            if False in parens:
                if kind == "open":
                    parens.append(False)
                elif kind == "close":
                    parens.pop()
                continue
            next_kind, next_text = tokens[index + 1][:2] if index + 1 < len(tokens) else ("end", "")
            before = tokens[index - 1] if index else ("start", "", 0)

            # Prefixes and full labels
            if kind == "literal":
                literal = text.strip()
                previous = seeds = formal = None
                if DIRECTORY.match(literal):
                    scope, named, after_prefix = ("dir", literal), False, True
                    self.emit(literal, literal, ("directory",), offset)
                elif LABEL.match(literal):
                    directory, name = LABEL.match(literal).groups()
                    self.emit(literal, name, ("dir", directory), offset)
                    after_prefix = False
                elif literal in FORMAL_PREFIXES:
                    scope, named, after_prefix = ("formal", None), False, True
                    formal = "start"
                elif literal.startswith("make "):
                    scope, named, after_prefix = ("any",), False, True
                else:
                    after_prefix = False
                continue

            # Punctuation
            if kind == "open":
                parens.append(after_prefix)
                after_prefix = False
                seeds = formal = None
                continue
            if kind == "close":
                if parens:
                    parens.pop()
                continue
            if kind == "semicolon":
                if not parens and not named:
                    scope = ("any",)
                after_prefix = False
                seeds = formal = None
                continue
            if kind == "colon":
                continue
            if kind == "comma":
                if formal == "separator":
                    formal = "task"
                continue

            # Tasks of an sby file
            if formal == "start":
                formal = None
                if text in self.catalogue.formal_tasks:
                    formal, sby = "task", text
                    after_prefix = False
                    continue
            if formal == "separator" and text == "and":
                formal = "task"
                continue
            if formal == "task" and re.match(r"[a-z]\w*$", text):
                self.emit(text, text, ("formal", sby), offset)
                formal = "separator"
                named = True
                continue
            formal = None

            # Seed lists
            if seeds is not None:
                if text == "seeds" and seed_last is None:
                    continue
                if NUMBER.match(text):
                    number = int(text)
                    if seed_from is not None:
                        self.emit_range(seed_from, number, seeds, scope, offset)
                        seed_from = None
                    self.emit(text, f"{seeds}_{number}", scope, offset)
                    seed_last = number
                    continue
                if text == "and":
                    continue
                if text == "to" and seed_last is not None:
                    seed_from = seed_last
                    continue
                seeds = None

            # Names and their shorthand
            if kind == "name":
                after_prefix = False
                named = True
                if scope[0] == "dir" and next_text == "seeds" and FULL_NAME.match(text):
                    unit = scope[1].split("/")[-1]
                    seeds = text if scope[1] == "tb" or text.startswith(unit + "_") else f"{unit}_{text}"
                    seed_last = seed_from = None
                    continue
                base, _, alternative = text.partition("/")
                if base.startswith("_"):
                    if previous is None:
                        self.emit(text, base, scope, offset)
                        continue
                    count = base.count("_")
                    name = "_".join(previous.split("_")[:-count] + base.split("_")[1:])
                else:
                    name = base
                stem, _, last = name.rpartition("_")
                if range_from is not None and range_from[0] == stem and NUMBER.match(last):
                    self.emit_range(range_from[1], int(last), stem, scope, offset)
                range_from = None
                self.emit(text, name, scope, offset)
                if alternative:
                    self.emit(text, f"{stem}_{alternative}", scope, offset)
                previous = name
                continue
            if text == "to" and previous is not None and before[0] == "name":
                stem, _, last = previous.rpartition("_")
                if NUMBER.match(last):
                    range_from = (stem, int(last))
                continue

            if MUTANT_ID.match(text):
                self.emit(text, text, ("mutant",), offset)
                after_prefix = False
                continue

            # A lone word between list separators under a directory prefix. A
            # word right after the prefix and before a parenthesis is prose.
            continues_list = before[0] == "comma" or before[1] == "and"
            opens_list = (continues_list or before[0] in ("semicolon", "open")
                          or (before[0] in ("literal", "colon") and after_prefix))
            closes_list = (next_kind in ("comma", "semicolon", "close", "end") or next_text == "and"
                           or (next_kind == "open" and continues_list))
            if scope[0] == "dir" and LONE_WORD.match(text) and text != "and" and opens_list and closes_list:
                self.emit(text, text, scope, offset)
                previous = text
                named = True
            after_prefix = False
        return self.references


def outside_cells(source, lines, cells):
    """Pick ``dir/name`` and ``dir`` literals on lines that no scanned cell holds."""
    taken = {number for cell in cells for number, _ in cell}
    references = []
    for number, line in enumerate(lines, 1):
        if number in taken:
            continue
        for literal in re.findall(r"``([^`]+)``", line):
            match = LABEL.match(literal)
            if match:
                references.append(Reference(source, number, literal, match.group(2), ("dir", match.group(1))))
            elif DIRECTORY.match(literal):
                references.append(Reference(source, number, literal, literal, ("directory",)))
    return references


def rst_document(source, path, title, catalogue):
    """Return the references of a document, and its problems."""
    lines = path.read_text().splitlines()
    cells = column(rst_tables(lines), title)
    if not cells:
        return [], [f"{source} has no table with a \"{title}\" column"]
    references = []
    for cell in cells:
        references += CellScanner(source, Cell(cell), catalogue).scan()
    return references + outside_cells(source, lines, cells), []


# README

def make_command(code):
    """Return (directory, test glob, kinds) of a make test command, or None."""
    try:
        words = shlex.split(code)
    except ValueError:
        return None
    if len(words) < 2 or words[0] != "make" or words[1] not in ("test", "test-long"):
        if len(words) == 1 and words[0].startswith("UNIT="):
            words = ["make", "test"] + words
        else:
            return None
    settings = dict(word.split("=", 1) for word in words[2:] if "=" in word)
    unit = settings.get("UNIT")
    directory = None if unit is None else ("tb" if unit == "tb" else f"unit/{unit}")
    kinds = ("long",) if words[1] == "test-long" else ("ci",)
    return directory, settings.get("TEST"), kinds


def readme_document(source, path):
    """Return the references of the README, and its problems.

    The README names tests in the UNIT and TEST of its `make test` and
    `make test-long` commands, TEST matching a CI test or a long run
    respectively. In a "Measured by" cell, a lone name in backquotes, or a
    name in parentheses, after such a command is a test of its directory.
    """
    text = path.read_text()
    # Blank the fenced blocks, keeping their lines
    text = re.sub(r"```.*?```", lambda match: re.sub(r"[^\n]", " ", match.group(0)), text, flags=re.S)
    references = []

    def line_of(offset):
        return text.count("\n", 0, offset) + 1

    def command_references(code, line):
        command = make_command(code)
        if command is None:
            return
        directory, glob, kinds = command
        if directory:
            references.append(Reference(source, line, code, directory, ("directory",)))
        if glob:
            scope = ("dir", directory) if directory else ("any",)
            references.append(Reference(source, line, code, glob, scope, kinds))

    # Commands anywhere
    for span in re.finditer(r"`([^`]+)`", text):
        command_references(span.group(1), line_of(span.start()))

    # Names after a command in a Measured by cell
    lines = text.split("\n")
    index = None
    measured = 0
    for number, line in enumerate(lines, 1):
        if not line.startswith("|"):
            index = None
            continue
        cells = [cell.strip() for cell in line.strip().strip("|").split(" | ")]
        if "Measured by" in cells:
            index = cells.index("Measured by")
            continue
        if index is None or index >= len(cells) or set(cells[0]) <= set("-: "):
            continue
        measured += 1
        current = None
        after_command = False
        for match in re.finditer(r"`(?P<code>[^`]+)`|\((?P<group>[^()]*)\)|(?P<other>[^\s`(]+)", cells[index]):
            if match.group("code") is not None:
                code = match.group("code")
                command = make_command(code)
                if command is not None:
                    current = command
                    after_command = True
                elif current and FULL_NAME.match(code):
                    directory, _, kinds = current
                    scope = ("dir", directory) if directory else ("any",)
                    references.append(Reference(source, number, code, code, scope, kinds))
                else:
                    current = None
                    after_command = False
            elif match.group("group") is not None:
                if after_command and current:
                    directory, _, kinds = current
                    scope = ("dir", directory) if directory else ("any",)
                    for name in re.findall(r"(?<![\w./+-])" + NAME, match.group("group")):
                        references.append(Reference(source, number, name, name, scope, kinds))
                after_command = False
            else:
                after_command = False
    return references, [] if measured else [f"{source} has no table with a \"Measured by\" column"]


# Lists under dv

def known_failure_references(source, path):
    """Take the first field of each line as the runner does, and the underscore names of its reason.

    The second field must name check tags that the top-level testbench prints.
    """
    run_tests.KNOWN_FAILURES = path
    known = run_tests.read_known_failures()
    printed = set()
    for code in sorted((ROOT / "dv" / "tb").glob("*.cpp")):
        printed.update(re.findall(r'expect_tagged\(\s*"([\w-]+)"', code.read_text()))
    references = []
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split(None, 2)
        if not fields or fields[0] not in known:
            continue
        label, tags, reason = (fields + ["", ""])[:3]
        references.append(label_reference(source, number, label))
        for tag in tags.split(","):
            if tag not in printed:
                problems.append(f"{source}:{number}: {label} is listed for check tag '{tag}', "
                                "which no top-level check prints")
        for name in re.findall(r"(?<![\w./+-])" + NAME + r"(?![\w/])", reason):
            references.append(Reference(source, number, name, name, ("any",)))
    return references, problems


def mutant_references(table, catchers):
    """Take the test column of the mutant table and the tests of its catchers, each a directory or a test."""
    mutants.TABLE = table
    mutants.CATCHERS = catchers
    lines = table.read_text().splitlines()
    row_lines = {line[len("   * - "):].strip(): number for number, line in enumerate(lines, 1)
                 if line.startswith("   * - ")}
    references = []
    for row in mutants.read_table():
        # The test is the seventh line of a row
        line = row_lines.get(row["id"], 0) + 6
        references.append(label_reference(MUTANT_TABLE, line, row["test"]))
    catcher_lines = catchers.read_text().splitlines() if catchers.exists() else []
    for ident, label in mutants.read_catchers().items():
        number = next((n for n, line in enumerate(catcher_lines, 1) if line.split()[:1] == [ident]), 0)
        references.append(label_reference(CATCHERS, number, label))
    return references, []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--use", action="append", default=[], metavar="FILE=COPY",
                        help="read COPY in place of the repository's FILE (for example "
                             "doc/test_plan.rst=/tmp/test_plan.rst)")
    parser.add_argument("--list", action="store_true", help="print every name picked, with its line")
    args = parser.parse_args()

    replaced = {}
    for item in args.use:
        name, _, copy = item.partition("=")
        if name not in (DESIGN_REVIEW, TEST_PLAN, README, KNOWN_FAILURES, MUTANT_TABLE, CATCHERS) or not copy:
            parser.error(f"--use takes one of the checked files and a copy, not {item}")
        replaced[name] = Path(copy).resolve()

    def path(name):
        return replaced.get(name, ROOT / name)

    for name in (DESIGN_REVIEW, TEST_PLAN, README, KNOWN_FAILURES, MUTANT_TABLE):
        if not path(name).exists():
            print(f"error: {path(name)} is missing")
            return 1

    # Read what exists
    mutants.TABLE = path(MUTANT_TABLE)
    catalogue = Catalogue()
    test_count = sum(len(catalogue.names_in(d, ("ci", "long"))) for d in catalogue.tests)
    print(f"{test_count} tests in {len(catalogue.tests)} directories, "
          f"{sum(len(t) for t in catalogue.formal_tasks.values())} proofs and "
          f"{len(catalogue.formal_tests)} simulations in dv/formal, {len(catalogue.mutant_ids)} mutant rows")
    if test_count == 0:
        print("error: dv/run_tests.py finds no test")
        return 1

    # Pick the names of each document
    documents = [
        (DESIGN_REVIEW, lambda: rst_document(DESIGN_REVIEW, path(DESIGN_REVIEW), "Covered by", catalogue)),
        (TEST_PLAN, lambda: rst_document(TEST_PLAN, path(TEST_PLAN), "Tests", catalogue)),
        (README, lambda: readme_document(README, path(README))),
        (KNOWN_FAILURES, lambda: known_failure_references(KNOWN_FAILURES, path(KNOWN_FAILURES))),
        ("dv/mutants", lambda: mutant_references(path(MUTANT_TABLE), path(CATCHERS))),
    ]

    # Check them
    missing_count = 0
    problem_count = 0
    empty = []
    for name, pick in documents:
        references, problems = pick()
        if args.list:
            for reference in references:
                where = "/".join(str(part) for part in reference.scope if part)
                print(f"  {reference.source}:{reference.line}: {reference.name} [{where}]"
                      + ("" if reference.written == reference.name else f" from {reference.written}"))
        missing = [(reference, catalogue.check(reference)) for reference in references]
        missing = [(reference, text) for reference, text in missing if text]
        tally = {}
        for reference in references:
            label = {"directory": "directories", "mutant": "mutant ids",
                     "formal": "formal names"}.get(reference.scope[0], "test names")
            tally[label] = tally.get(label, 0) + 1
        counts = ", ".join(f"{count} {label}" for label, count in sorted(tally.items()))
        print(f"{name}: {len(references)} names checked ({counts or 'none'}), {len(missing)} missing")
        for reference, text in missing:
            written = "" if reference.written == reference.name else f" (written {reference.written})"
            print(f"  error: {reference.source}:{reference.line}: {text}{written}")
        for problem in problems:
            print(f"  error: {problem}")
        missing_count += len(missing)
        problem_count += len(problems)
        # An empty list of known failures is a valid state, every other document must name tests
        if not references and name != KNOWN_FAILURES:
            empty.append(name)
        sys.stdout.flush()

    for name in empty:
        print(f"error: {name} yields no names, so nothing of it was checked")
    print(f"{missing_count} missing names, {problem_count} unreadable documents, "
          f"{len(empty)} documents with no names")
    return 1 if missing_count or problem_count or empty else 0


if __name__ == "__main__":
    sys.exit(main())
