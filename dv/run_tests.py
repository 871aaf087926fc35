#!/usr/bin/env python3
"""Juterbog-BF test runner."""

import argparse
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FILE_LIST = ROOT / "rtl" / "jbf.f"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
CHECKERS = ROOT / "dv" / "checkers"
CHECKED_DIRS = ("tb", "unit/checkers")
COVERAGE = ROOT / "dv" / "coverage"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

BUILD_JOBS = 2
BUILD_TIMEOUT = 1800
UNIT_TIMEOUT = 180
TOP_TIMEOUT = 600
LONG_TIMEOUT = 4 * 3600
# A test is limited in processor time, which a shared or busy machine does not
# stretch, and in wall-clock time at this multiple, for a test that waits
WALL_FACTOR = 4
LOG_TAIL = 20
# A failed check of the top-level testbench, with the tag that a listing can name
FAILED_CHECK = re.compile(r"\s*check failed(?: \[(?P<tag>[\w-]+)\])? at cycle \d+: (?P<message>.*)$")

VERILATOR = [
    "verilator", "--cc", "--exe", "--build", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "-O2", "--output-groups", "0", "--output-split", "2000",
]


class TestDir:
    """One directory of tests, built once into one binary."""

    def __init__(self, path, top, timeout):
        self.path = path
        self.name = path.relative_to(ROOT / "dv").as_posix()
        self.top = top
        self.timeout = timeout
        self.tests = []

    def build_dir(self, build_root):
        return build_root / self.name

    def binary(self, build_root):
        return self.build_dir(build_root) / ("V" + self.top)


def read_file_list(rtl_dir, relative=False):
    """Return the sources of jbf.f, with rtl/ mapped to rtl_dir.

    With relative, the RTL is named from the folder above rtl_dir, where the
    build then runs.
    """
    sources = []
    for line in FILE_LIST.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        path = Path(line)
        if path.parts[0] == "rtl":
            path = Path(Path(rtl_dir).name if relative else rtl_dir, *path.parts[1:])
        else:
            path = ROOT / path
        sources.append(str(path))
    return sources


def find_dirs(long_runs=False):
    """Find every test directory that has a tests.txt, the slow top-level build first."""
    dirs = []
    if (ROOT / "dv" / "tb" / "tests.txt").exists():
        dirs.append(TestDir(ROOT / "dv" / "tb", "jbf_top", LONG_TIMEOUT if long_runs else TOP_TIMEOUT))
    for tests_file in sorted((ROOT / "dv" / "unit").glob("*/tests.txt")):
        unit = tests_file.parent.name
        wrapper = tests_file.parent / f"tb_{unit}.sv"
        top = f"tb_{unit}" if wrapper.exists() else f"jbf_{unit}"
        dirs.append(TestDir(tests_file.parent, top, LONG_TIMEOUT if long_runs else UNIT_TIMEOUT))
    for test_dir in dirs:
        lines = []
        lists = sorted(test_dir.path.glob("tests*.txt"))
        if long_runs:
            lists = sorted(test_dir.path.glob("long*.txt"))
        for tests_file in lists:
            lines += tests_file.read_text().splitlines()
        for line in lines:
            fields = line.split("#")[0].split()
            if fields:
                test_dir.tests.append((fields[0], fields[1:]))
    return dirs


def read_known_failures():
    """Return {test: (tags of the checks it is listed for, reason)}."""
    known = {}
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, tags, reason = (line.split(None, 2) + ["", ""])[:3]
                known[name] = (set(tags.split(",")), reason)
    return known


def test_seed(name):
    """Fixed nonzero seed per test name."""
    return zlib.crc32(name.encode()) % 0x7FFFFFFF + 1


def available_cores():
    """Count the cores this process may run on, so that taskset is honoured."""
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except AttributeError:
        return max(1, os.cpu_count() or 1)


def build_environment():
    """Return the environment of a build, with ccache in front of the compiler when installed."""
    environment = dict(os.environ)
    if "OBJCACHE" not in environment and shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    return environment


def run_limited(command, log_path, timeout, cwd=None, env=None, cpu_limit=None):
    """Run a command into a log file. Return its exit code, or None on time-out.

    With cpu_limit, a run that uses that much processor time is a time-out too.
    A command that cannot be started returns 127, so a missing tool is a failure.
    """
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        # Set the limit in a shell that then becomes the command, because a
        # preexec_fn is not safe with the runner's threads
        if cpu_limit:
            limits = f"ulimit -S -t {cpu_limit} && ulimit -H -t {cpu_limit + 10}"
            command = ["bash", "-c", limits + ' && exec "$@"', "bash"] + command
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       cwd=cwd, env=env, start_new_session=True)
        except OSError as error:
            log.write(f"cannot run {command[0]}: {error}\n")
            return 127
        try:
            code = process.wait(timeout=timeout)
            if cpu_limit and code in (-signal.SIGXCPU, -signal.SIGKILL):
                log.write(f"\nprocessor time limit of {cpu_limit} s reached\n")
                return None
            return code
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nwall-clock limit of {timeout} s reached\n")
            return None


def build(test_dir, build_root, rtl_dir, jobs=BUILD_JOBS, coverage=False):
    """Build one test directory. Return (ok, log path)."""
    out = test_dir.build_dir(build_root)
    out.mkdir(parents=True, exist_ok=True)
    log_path = out / "build.log"
    extra = sorted(test_dir.path.glob("*.sv")) + sorted(test_dir.path.glob("*.cpp"))
    if test_dir.name in CHECKED_DIRS:
        extra += sorted(CHECKERS.glob("*.sv")) + sorted(CHECKERS.glob("*.cpp"))
    flags = []
    if coverage:
        # Bind the dump module into whatever the top of this directory is
        bind = out / "jbf_coverage_bind.sv"
        bind.write_text(f"bind {test_dir.top} jbf_coverage_save u_coverage_save ();\n")
        extra += [COVERAGE / "jbf_coverage_save.sv", COVERAGE / "jbf_coverage_save.cpp", bind]
        flags = COVERAGE_FLAGS
    # Name the RTL relative to its copy, so that the generated code of a mutant
    # matches the baseline's wherever the fault is not, and ccache can reuse it
    command = VERILATOR + flags + [
        "-j", str(jobs),
        "--top-module", test_dir.top,
        "--Mdir", str(out),
        "-o", "V" + test_dir.top,
        "-CFLAGS", f"-I{test_dir.path}",
    ] + read_file_list(rtl_dir, relative=True) + [str(path) for path in extra]
    binary = test_dir.binary(build_root)
    if binary.exists():
        binary.unlink()
    code = run_limited(command, log_path, BUILD_TIMEOUT, cwd=Path(rtl_dir).parent,
                       env=build_environment())
    return code == 0 and binary.exists(), log_path


def run_test(test_dir, build_root, name, plusargs, timeout=None, coverage=False):
    """Run one test. Return ('pass' | 'fail' | 'timeout', seconds, log path)."""
    out = test_dir.build_dir(build_root)
    log_path = out / f"{name}.log"
    command = [
        str(test_dir.binary(build_root)),
        "+verilator+rand+reset+2",
        f"+verilator+seed+{test_seed(name)}",
    ] + plusargs
    if coverage:
        command.append(f"+verilator+coverage+file+{out / (name + '.dat')}")
    start = time.monotonic()
    limit = timeout or test_dir.timeout
    code = run_limited(command, log_path, WALL_FACTOR * limit, cwd=out, cpu_limit=limit)
    seconds = time.monotonic() - start
    if code is None:
        return "timeout", seconds, log_path
    return ("pass" if code == 0 else "fail"), seconds, log_path


class WorkQueue:
    """Run builds and tests on a fixed number of cores, one job per core.

    Builds go first, because each one releases a directory of tests, but at
    most max_builds of them run at once because each compiles on several cores.
    """

    def __init__(self, cores, max_builds):
        self.cores = max(1, cores)
        self.max_builds = max(1, max_builds)
        self.condition = threading.Condition()
        self.builds = []
        self.tests = []
        self.running = 0
        self.running_builds = 0
        self.errors = []

    def add_build(self, function, *args):
        with self.condition:
            self.builds.append((function, args))
            self.condition.notify()

    def add_test(self, function, *args):
        with self.condition:
            self.tests.append((function, args))
            self.condition.notify()

    def next_job(self):
        """Wait for a job to start. Return (is build, function, args), or None when all is done."""
        while True:
            if self.builds and self.running_builds < self.max_builds:
                return (True,) + self.builds.pop(0)
            if self.tests:
                return (False,) + self.tests.pop(0)
            if self.running == 0 and not self.builds:
                return None
            self.condition.wait()

    def worker(self):
        while True:
            with self.condition:
                job = self.next_job()
                if job is None:
                    self.condition.notify_all()
                    return
                is_build, function, args = job
                self.running += 1
                self.running_builds += is_build
            try:
                function(*args)
            except BaseException as error:
                with self.condition:
                    self.errors.append(error)
            finally:
                with self.condition:
                    self.running -= 1
                    self.running_builds -= is_build
                    self.condition.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(self.cores)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        if self.errors:
            raise self.errors[0]


def build_plan(cores):
    """Return (compile jobs per build, builds at a time) for this many cores.

    Two builds share the cores at most, so that the top-level build, which is
    the longest, compiles on half of them.
    """
    jobs = max(1, min(cores, max(BUILD_JOBS, cores // 2)))
    return jobs, max(1, cores // jobs)


def unlisted_failure(log_path, tags):
    """Tell why a listed test's failure is not the one it is listed for, or return None when it is.

    The test must have run to its count of failed checks, and every failed check
    must carry one of the listed tags.
    """
    if log_path is None or not Path(log_path).exists():
        return "it left no log"
    lines = Path(log_path).read_text(errors="replace").splitlines()
    verdicts = [re.match(r"FAIL \S+: (\d+) checks? failed$", line) for line in lines[-LOG_TAIL:]]
    counts = [int(match.group(1)) for match in verdicts if match]
    if not counts:
        return "it did not run to its count of failed checks"
    failed = [match for match in map(FAILED_CHECK.match, lines) if match]
    others = [match.group("message") for match in failed if match.group("tag") not in tags]
    if others:
        more = f" and {len(others) - 1} more" if len(others) > 1 else ""
        return f"'{others[0]}'{more} also failed"
    if not failed or len(failed) != counts[-1]:
        return f"its verdict counts {counts[-1]} failed checks and its log prints {len(failed)}"
    return None


def listed_for(tags):
    names = sorted(tags)
    return " and ".join(names) + (" checks" if len(names) > 1 else " check")


def log_tail(log_path):
    lines = Path(log_path).read_text(errors="replace").splitlines()
    return "\n".join("    " + line for line in lines[-LOG_TAIL:])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", help="run one directory (a unit name, or tb)")
    parser.add_argument("--test", help="run the tests whose name matches this glob")
    parser.add_argument("--jobs", type=int, default=available_cores(),
                        help="cores to use for builds and tests (the cores this process may run on)")
    parser.add_argument("--long", action="store_true",
                        help="run the long runs listed in long*.txt instead of the CI tests")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point coverage and keep a .dat per test")
    parser.add_argument("--build", default=os.environ.get("JBF_TEST_BUILD", str(ROOT / "build" / "test")),
                        help="build folder for the test binaries and logs")
    args = parser.parse_args()

    build_root = Path(args.build).resolve()
    dirs = find_dirs(args.long)
    if args.unit:
        wanted = "tb" if args.unit == "tb" else f"unit/{args.unit}"
        dirs = [d for d in dirs if d.name == wanted]
    if args.test:
        for test_dir in dirs:
            test_dir.tests = [t for t in test_dir.tests if fnmatch.fnmatch(t[0], args.test)]
    dirs = [d for d in dirs if d.tests]

    known = read_known_failures()
    names = [name for d in dirs for name, _ in d.tests]
    for name in sorted({n for n in names if names.count(n) > 1}):
        print(f"warning: test name {name} is used more than once")

    counts = {"passed": 0, "failed": 0, "known": 0, "known_passed": 0, "executed": 0}
    failures = []
    lock = threading.Lock()

    def report(test_dir, name, status, detail, log_path=None):
        with lock:
            label = f"{test_dir.name}/{name}"
            listing = known.get(label, known.get(name))
            reason = listing[1] if listing else None
            if listing and status != "pass":
                # A listed test fails on any check but its own, and when it crashed, timed out or never started
                unlisted = unlisted_failure(log_path, listing[0])
                if unlisted:
                    detail += f": listed for the {listed_for(listing[0])}, but {unlisted}"
                    reason = None
            if reason is not None:
                if status == "pass":
                    counts["known_passed"] += 1
                    print(f"PASS   {label} {detail} (listed as a known failure)")
                else:
                    counts["known"] += 1
                    print(f"KNOWN  {label} {detail}: {reason}")
            elif status == "pass":
                counts["passed"] += 1
                print(f"PASS   {label} {detail}")
            else:
                counts["failed"] += 1
                failures.append(label)
                print(f"FAIL   {label} {detail}")
                if log_path:
                    print(log_tail(log_path))
            sys.stdout.flush()

    test_jobs = max(1, args.jobs)
    build_jobs, build_workers = build_plan(test_jobs)
    build_workers = min(len(dirs), build_workers) if dirs else 1
    cache = "with ccache" if "OBJCACHE" in build_environment() else "without ccache"
    print(f"{len(names)} tests in {len(dirs)} directories on {test_jobs} cores, "
          f"{build_workers} builds of {build_jobs} jobs at a time, {cache}")
    sys.stdout.flush()

    queue = WorkQueue(test_jobs, build_workers)

    def run_one(test_dir, name, plusargs):
        status, seconds, log_path = run_test(test_dir, build_root, name, plusargs,
                                             coverage=args.coverage)
        with lock:
            counts["executed"] += 1
        detail = f"({seconds:.1f} s)" if status != "timeout" else "(time limit)"
        report(test_dir, name, status, detail, log_path)

    def build_one(test_dir):
        start = time.monotonic()
        ok, log_path = build(test_dir, build_root, ROOT / "rtl", jobs=build_jobs,
                             coverage=args.coverage)
        seconds = time.monotonic() - start
        with lock:
            print(f"{'built' if ok else 'BUILD FAILED'} {test_dir.name} "
                  f"(top {test_dir.top}, {seconds:.0f} s)")
            if not ok:
                print(log_tail(log_path))
            sys.stdout.flush()
        for name, plusargs in test_dir.tests:
            if ok:
                queue.add_test(run_one, test_dir, name, plusargs)
            else:
                report(test_dir, name, "fail", "(build failed)")

    for test_dir in dirs:
        queue.add_build(build_one, test_dir)
    queue.run()

    if failures:
        print("unexpected failures: " + " ".join(failures))
    print(f"known failures: {counts['known']} failed as expected, "
          f"{counts['known_passed']} passed")
    if counts["executed"] == 0:
        print("no test ran")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] or counts["executed"] == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
