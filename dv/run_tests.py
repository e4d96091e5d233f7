#!/usr/bin/env python3
"""Test runner for the Hronov-EME testbenches."""

import argparse
import concurrent.futures
import hashlib
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
LIST_DIR = ROOT / "dv" / "tests" / "lists"
KNOWN_FILE = ROOT / "dv" / "tests" / "known_failures.txt"
DURATIONS_FILE = ROOT / "dv" / "tests" / "durations.txt"
BUILD_DIR = Path(os.environ["HEM_TEST_DIR"]).resolve() if os.environ.get("HEM_TEST_DIR") else ROOT / "build" / "tests"
SIM_WRAPPER = ROOT / "tools" / "sim"
COVERAGE_CONFIG = ROOT / "dv" / "coverage" / "exclusions.vlt"

GROUPS = ("ci", "long", "unit")
DEFAULT_WALL = 600
DEFAULT_SEED = 1
BUILD_WALL = 1800
BUILD_STAMP = "build.key"
CPU_USED = threading.local()
BUILD_WAIT = threading.local()
WORKER = threading.local()
SIM_COLUMNS = ("primary", "verilator")

# Build the coverage model's per-cycle code at -O1 and its one-time code at -O0. Against -O0
# throughout, the top's build takes about 150 CPU seconds more, and the filter tests run six to
# eight times faster, the frame tests about three times. Verilator's default -Os takes about half
# an hour for the top. The flags leave every coverage point and hit count as they are.
COVERAGE_MAKEFLAGS = os.environ.get("HEM_COVERAGE_MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")

PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$")
FAIL_LINE = re.compile(r"^\s*(TEST FAILED|%?error\b|%?fatal\b)", re.IGNORECASE)
ASSERT_LINE = re.compile(r"assertion failed", re.IGNORECASE)
RUNTIME_COMPILE = re.compile(r"-c -o (verilated\w*\.o) (\S+\.cpp)\s*$")


class ListError(Exception):
    pass


class Test:
    def __init__(self, group, name, top, filelist, prep, plusargs, origin):
        self.group = group
        self.name = name
        self.top = top
        self.filelist = filelist
        self.prep = prep
        self.origin = origin
        self.seed = DEFAULT_SEED
        self.wall = DEFAULT_WALL
        self.random_init = None
        self.coverage = True
        self.plusargs = []
        has_seed = False
        for arg in plusargs:
            if not arg.startswith("+"):
                raise ListError(f"{origin}: '{arg}' is not a plusarg")
            if arg.startswith("+wall="):
                self.wall = int(arg.split("=", 1)[1])
            elif arg == "+no_coverage":
                self.coverage = False
            elif arg == "+random_init":
                self.random_init = "u_dut"
            elif arg.startswith("+random_init="):
                self.random_init = arg.split("=", 1)[1]
            else:
                if arg.startswith("+seed="):
                    self.seed = int(arg.split("=", 1)[1])
                    has_seed = True
                self.plusargs.append(arg)
        if not has_seed:
            self.plusargs.append(f"+seed={self.seed}")


def read_lists():
    files = sorted(LIST_DIR.glob("*.list"))
    if not files:
        raise ListError(f"no test list in {LIST_DIR.relative_to(ROOT)}")
    tests = []
    names = set()
    for path in files:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            text = line.split("#", 1)[0].split()
            if not text:
                continue
            origin = f"{path.relative_to(ROOT)}:{number}"
            if len(text) < 5:
                raise ListError(f"{origin}: expected GROUP NAME TOP FILELIST PREP [PLUSARGS], got '{line.strip()}'")
            group, name, top, filelist, prep = text[:5]
            if group not in GROUPS:
                raise ListError(f"{origin}: unknown group '{group}'")
            if name in names:
                raise ListError(f"{origin}: test name '{name}' is used twice")
            names.add(name)
            try:
                tests.append(Test(group, name, top, filelist, prep, text[5:], origin))
            except ValueError as error:
                raise ListError(f"{origin}: {error}") from error
    return tests


def read_known():
    known = {}
    if not KNOWN_FILE.exists():
        return known
    for number, line in enumerate(KNOWN_FILE.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            raise ListError(f"{KNOWN_FILE.relative_to(ROOT)}:{number}: a known failure needs a reason")
        known[parts[0]] = parts[1]
    return known


def read_durations(path):
    """Seconds each test took in each simulator, as NAME PRIMARY VERILATOR with '-' for none."""
    durations = {}
    if not path.is_file():
        return durations
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].split()
        if not text:
            continue
        if len(text) != 1 + len(SIM_COLUMNS):
            raise ListError(f"{path.relative_to(ROOT) if path.is_relative_to(ROOT) else path}:{number}: "
                            f"expected NAME {' '.join(column.upper() for column in SIM_COLUMNS)}")
        try:
            durations[text[0]] = {column: float(value) for column, value in zip(SIM_COLUMNS, text[1:]) if value != "-"}
        except ValueError as error:
            raise ListError(f"{path.name}:{number}: {error}") from error
    return durations


def write_durations(path, durations):
    lines = ["# Seconds of each test in the simulator and in Verilator, without the build. The runner starts the",
             "# longest tests first. It writes this file to its test folder after every run, and a copy of that",
             "# file in dv/tests/ serves runs in an empty folder. A figure only orders the tests.",
             "# NAME PRIMARY VERILATOR"]
    for name in sorted(durations):
        values = [f"{durations[name][column]:.1f}" if column in durations[name] else "-" for column in SIM_COLUMNS]
        lines.append(f"{name} {' '.join(values)}")
    path.write_text("\n".join(lines) + "\n")


def longest_first(tests, durations, column):
    """Order tests by their expected time, longest first, and tests with no figure before all others.

    A figure of the other simulator stands in for a missing one, scaled by the ratio of the two
    simulators over the tests that have both.
    """
    other = [name for name in SIM_COLUMNS if name != column][0]
    both = [entry for entry in durations.values() if column in entry and other in entry]
    scale = sum(entry[column] for entry in both) / max(1e-9, sum(entry[other] for entry in both)) if both else 1.0

    def expected(test):
        entry = durations.get(test.name, {})
        if column in entry:
            return entry[column]
        if other in entry:
            return entry[other] * scale
        return float("inf")

    known = sum(1 for test in tests if expected(test) != float("inf"))
    return sorted(tests, key=expected, reverse=True), known


def flatten_filelist(path, out, seen=None):
    """Resolve a file list against the repository root, following nested lists."""
    seen = seen if seen is not None else set()
    path = (ROOT / path).resolve() if not Path(path).is_absolute() else Path(path)
    if not path.is_file():
        raise FileNotFoundError(f"file list {path} is missing")
    if path in seen:
        raise ListError(f"file list {path} includes itself")
    seen = seen | {path}
    words = []
    for line in path.read_text().splitlines():
        words.extend(line.split("//", 1)[0].split("#", 1)[0].split())
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            flatten_filelist(words[index + 1], out, seen)
            index += 2
            continue
        if word in ("-v", "-y", "-I"):
            target = ROOT / words[index + 1]
            if not target.exists():
                raise FileNotFoundError(f"{path.relative_to(ROOT)}: {words[index + 1]} is missing")
            out.extend([word, str(target)])
            index += 2
            continue
        if word.startswith("+incdir+"):
            folders = [part for part in word[len("+incdir+"):].split("+") if part]
            for folder in folders:
                if not (ROOT / folder).is_dir():
                    raise FileNotFoundError(f"{path.relative_to(ROOT)}: include folder {folder} is missing")
            out.append("+incdir+" + "+".join(str(ROOT / folder) for folder in folders))
        elif word.startswith(("+", "-")):
            out.append(word)
        else:
            source = ROOT / word
            if not source.is_file():
                raise FileNotFoundError(f"{path.relative_to(ROOT)}: {word} is missing")
            out.append(str(source))
        index += 1
    return out


def usable_cores():
    return len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 1


def run_logged(command, log_path, cwd, wall, env=None, append=False):
    """Run a command into a log, killing its process group past the wall-clock limit."""
    with open(log_path, "a" if append else "w") as log:
        log.write("$ " + " ".join(str(part) for part in command) + "\n")
        log.flush()
        process = subprocess.Popen(
            [str(part) for part in command],
            cwd=cwd,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
            env=env,
        )
        status = reap(process, wall)
        if status is None:
            os.killpg(process.pid, signal.SIGKILL)
            reap(process, None)
            log.write(f"\nRUNNER: wall-clock limit of {wall} s reached\n")
        return status


def reap(process, wall):
    """Wait for a child at most wall seconds and add its CPU time to the calling thread's count.

    The child is reaped with wait4 rather than Popen.wait, because only wait4 gives the CPU time
    of this one child and its descendants while other threads run tests of their own.
    """
    deadline = None if wall is None else time.time() + wall
    pause = 0.01
    while True:
        pid, status, usage = os.wait4(process.pid, 0 if deadline is None else os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            CPU_USED.seconds = getattr(CPU_USED, "seconds", 0.0) + usage.ru_utime + usage.ru_stime
            return process.returncode
        if time.time() >= deadline:
            return None
        time.sleep(pause)
        pause = min(0.2, pause * 2)


def hash_inputs(files, extra):
    """Hash every file a build reads, include folders and library folders included."""
    digest = hashlib.sha1()
    for text in extra:
        digest.update(text.encode() + b"\0")
    index = 0
    while index < len(files):
        word = files[index]
        digest.update(word.encode() + b"\0")
        paths = []
        if word in ("-v", "-y", "-I") and index + 1 < len(files):
            index += 1
            target = Path(files[index])
            digest.update(files[index].encode() + b"\0")
            paths = sorted(target.iterdir()) if target.is_dir() else [target]
        elif word.startswith("+incdir+"):
            for folder in word[len("+incdir+"):].split("+"):
                if folder and Path(folder).is_dir():
                    paths += sorted(Path(folder).iterdir())
        elif Path(word).is_file():
            paths = [Path(word)]
        for path in paths:
            if path.is_file():
                digest.update(str(path).encode() + b"\0" + path.read_bytes())
        index += 1
    return digest.hexdigest()


class Runner:
    def __init__(self, options):
        self.options = options
        self.build_locks = {}
        self.build_results = {}
        self.build_keys = {}
        self.claimed = set()
        self.test_keys = {}
        self.lock = threading.Lock()
        # Give each build at least two compilers, because the tests of a top all wait for its build
        cores = usable_cores()
        self.build_jobs = min(cores, 4, max(2, cores // max(1, options.jobs)))
        self.tool_version = ""

    def verilator_version(self):
        with self.lock:
            if not self.tool_version:
                result = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
                self.tool_version = result.stdout.strip() or f"verilator exited {result.returncode}"
            return self.tool_version

    def build_key(self, options, files):
        """Name a build by its options, its tool and the contents of every input."""
        text = tuple(options + files)
        with self.lock:
            key = self.build_keys.get(text)
        if key is None:
            extra = list(options) + [self.verilator_version()]
            if self.options.coverage:
                extra.append(COVERAGE_CONFIG.read_text())
            key = hash_inputs(files, extra)[:16]
            with self.lock:
                self.build_keys[text] = key
        return key

    def build_options(self, test):
        options = [
            "--main", "--exe", "--timing", "--assert", "--timescale", "1ns/1ps",
            "-Wno-fatal", "-Wno-lint", "-Wno-style",
            "--x-assign", "unique", "--x-initial", "unique",
            "--top-module", test.top,
        ]
        if self.options.coverage:
            if not COVERAGE_CONFIG.is_file():
                raise FileNotFoundError(f"{COVERAGE_CONFIG.relative_to(ROOT)} is missing")
            options += ["--coverage-line", "--coverage-user", str(COVERAGE_CONFIG)]
        makeflags = COVERAGE_MAKEFLAGS.split() if self.options.coverage else []
        return options, makeflags

    def test_key(self, test):
        """Key of the Verilator build a test needs, or None where its sources can't be resolved."""
        pair = (test.top, test.filelist)
        if pair not in self.test_keys:
            try:
                options, makeflags = self.build_options(test)
                key = self.build_key(options + makeflags, flatten_filelist(test.filelist, []))
            except (OSError, ListError):
                key = None
            with self.lock:
                self.test_keys[pair] = key
        return self.test_keys[pair]

    def take(self, pending):
        """Take the next test whose build is done or not yet started by another worker.

        A test whose build another worker is making waits only when every pending test does,
        so that the other worker runs the tests of other builds in the meantime.
        """
        with self.lock:
            if not pending:
                return None
            if self.options.sim != "verilator":
                return pending.pop(0)
        for index, test in enumerate(list(pending)):
            key = self.test_key(test)
            with self.lock:
                if test not in pending:
                    continue
                if key is None or key in self.build_results or key not in self.claimed:
                    if key is not None:
                        self.claimed.add(key)
                    pending.remove(test)
                    return test
        with self.lock:
            return pending.pop(0) if pending else None

    def verilator_build(self, test, files, test_dir):
        """Build a Verilator binary once for each top, source set and option set.

        A build finished by an earlier run with the same key is reused. A build has
        its own wall-clock limit, which the tests waiting for it do not share.
        """
        options, makeflags = self.build_options(test)
        key = self.build_key(options + makeflags, files)
        obj_dir = BUILD_DIR / "_verilator" / key
        stamp = obj_dir / BUILD_STAMP
        with self.lock:
            key_lock = self.build_locks.setdefault(key, threading.Lock())
        with key_lock:
            if key not in self.build_results:
                # Reuse a finished build of the same inputs
                if stamp.is_file() and stamp.read_text().strip() == key and os.access(obj_dir / "sim", os.X_OK):
                    print(f"run_tests: reusing the {test.top} build {key}", flush=True)
                    self.build_results[key] = 0
                else:
                    if obj_dir.exists():
                        shutil.rmtree(obj_dir)
                    obj_dir.mkdir(parents=True)
                    print(f"run_tests: building {test.top} ({key}), limit {self.options.build_wall} s", flush=True)
                    start = time.time()
                    cpu_before = CPU_USED.seconds
                    status = self.compile_model(test.top, options, makeflags, test_dir, obj_dir)
                    took = f"{time.time() - start:.0f} s, CPU {CPU_USED.seconds - cpu_before:.0f} s"
                    if status == 0:
                        stamp.write_text(key + "\n")
                        print(f"run_tests: built {test.top} ({key}) in {took}", flush=True)
                    elif status is None:
                        print(f"run_tests: build of {test.top} ({key}) timed out after {took}", flush=True)
                    else:
                        print(f"run_tests: build of {test.top} ({key}) failed after {took}", flush=True)
                    self.build_results[key] = status
            status = self.build_results[key]
        shutil.copy(obj_dir / "build.log", test_dir / "build.log")
        if status is None:
            return None, f"build time-out at {self.options.build_wall} s"
        if status != 0:
            return None, "build failed"
        return obj_dir / "sim", None

    def compile_model(self, top, options, makeflags, test_dir, obj_dir):
        """Verilate, then compile the model, taking the Verilator runtime objects from the cache.

        Every build compiles the same runtime sources with the same commands, which costs about
        15 CPU seconds a build. An object compiled by one build is kept under the hash of its
        compile command, and a later build with that command gets a copy before make runs, newer
        than its sources, so make leaves it as it is.
        """
        log = obj_dir / "build.log"
        deadline = time.time() + self.options.build_wall
        command = ["verilator"] + options + [
            "-f", str(test_dir / "files.f"), "--Mdir", str(obj_dir), "-j", str(self.build_jobs), "-o", "sim",
        ]
        status = run_logged(command, log, test_dir, self.options.build_wall)
        if status != 0:
            return status

        # Reuse the runtime objects of earlier builds
        make = ["make", "-C", str(obj_dir), "-f", f"V{top}.mk", "-j", str(self.build_jobs)] + makeflags
        runtime = self.runtime_objects(make)
        for name, cached in runtime.items():
            if cached.is_file():
                shutil.copy(cached, obj_dir / name)
        remaining = deadline - time.time()
        if remaining <= 0:
            return None
        status = run_logged(make, log, obj_dir, remaining, append=True)

        # Keep the runtime objects this build compiled
        if status == 0:
            for name, cached in runtime.items():
                if not cached.is_file():
                    cached.parent.mkdir(parents=True, exist_ok=True)
                    partial = cached.with_name(f"{cached.name}.{os.getpid()}.{threading.get_ident()}")
                    shutil.copy(obj_dir / name, partial)
                    os.replace(partial, cached)
        return status

    def runtime_objects(self, make):
        """Map each runtime object of a build to its cache file, from make's dry run."""
        result = subprocess.run(make + ["-n"], capture_output=True, text=True)
        if result.returncode != 0:
            return {}
        objects = {}
        for line in result.stdout.splitlines():
            match = RUNTIME_COMPILE.search(line)
            if match and Path(match.group(2)).is_absolute():
                digest = hashlib.sha1((self.verilator_version() + "\0" + line).encode()).hexdigest()[:16]
                objects[match.group(1)] = BUILD_DIR / "_verilator" / "runtime" / f"{digest}.o"
        return objects

    def run_test(self, test):
        test_dir = BUILD_DIR / test.name
        if test_dir.exists():
            shutil.rmtree(test_dir)
        test_dir.mkdir(parents=True)
        start = time.time()
        deadline = start + test.wall

        # Prepare inputs
        if test.prep != "-":
            prep = ROOT / test.prep
            if not prep.is_file():
                return False, f"prep script {test.prep} is missing"
            command = [sys.executable, str(prep), "--out", str(test_dir)] + test.plusargs
            status = run_logged(command, test_dir / "prep.log", ROOT, test.wall)
            if status is None:
                return False, "wall-clock limit in prep"
            if status != 0:
                return False, f"prep exited {status}"

        # Resolve sources
        try:
            files = flatten_filelist(test.filelist, [])
        except (FileNotFoundError, ListError) as error:
            return False, str(error)
        (test_dir / "files.f").write_text("\n".join(files) + "\n")

        # Simulate
        log_path = test_dir / "sim.log"
        if self.options.sim == "primary":
            if not os.access(SIM_WRAPPER, os.X_OK):
                return False, f"{SIM_WRAPPER.relative_to(ROOT)} is missing"
            command = [SIM_WRAPPER, "--top", test.top, "--files", test_dir / "files.f", "--seed", str(test.seed)]
            if test.random_init:
                command += ["--random-init", f"{test.top}.{test.random_init}"]
            if self.options.compile_only:
                command.append("--compile-only")
            elif self.options.keep_compiled:
                # Give each worker a folder of its own, so that no two simulators write one at once
                command += ["--cache", BUILD_DIR / "_sim" / f"worker{WORKER.index}"]
            command += test.plusargs
        else:
            # Start the test's own limit once its shared build is ready
            build_start = time.time()
            try:
                binary, problem = self.verilator_build(test, files, test_dir)
            except FileNotFoundError as error:
                return False, str(error)
            BUILD_WAIT.seconds = time.time() - build_start
            deadline += BUILD_WAIT.seconds
            if problem:
                return False, problem
            if self.options.compile_only:
                return True, ""
            command = [binary, f"+verilator+seed+{test.seed}"]
            if test.random_init:
                command.append("+verilator+rand+reset+2")
            if self.options.coverage:
                command.append(f"+verilator+coverage+file+{test_dir / 'coverage.dat'}")
            command += test.plusargs
        remaining = deadline - time.time()
        if remaining <= 0:
            return False, "wall-clock limit before simulation"
        status = run_logged(command, log_path, test_dir, remaining)
        if status is None:
            return False, f"wall-clock limit of {test.wall} s"
        if self.options.compile_only:
            return (True, "") if status == 0 else (False, "build failed")
        return judge_log(log_path, status)


def timed_run(runner, test):
    start = time.time()
    CPU_USED.seconds = 0.0
    BUILD_WAIT.seconds = 0.0
    try:
        ok, reason = runner.run_test(test)
    except Exception as error:  # a crash of the runner is a failure of the test
        ok, reason = False, f"runner error: {error!r}"
    return ok, reason, time.time() - start, CPU_USED.seconds, BUILD_WAIT.seconds


def worker(runner, pending, results, index):
    WORKER.index = index
    while True:
        test = runner.take(pending)
        if test is None:
            return
        results.put((test, timed_run(runner, test)))


def judge_log(log_path, status):
    passed_line = False
    for line in log_path.read_text(errors="replace").splitlines():
        if FAIL_LINE.match(line) or ASSERT_LINE.search(line):
            return False, f"log: {line.strip()[:120]}"
        if PASS_LINE.match(line):
            passed_line = True
    if status != 0:
        return False, f"simulator exited {status}"
    if not passed_line:
        return False, "no TEST PASSED line"
    return True, ""


def main():
    parser = argparse.ArgumentParser(description="Run the testbenches named in dv/tests/lists.")
    parser.add_argument("--group", choices=GROUPS + ("all",), default="ci",
                        help="ci (with unit), long, unit or all")
    parser.add_argument("--only", action="append", default=[], metavar="NAME", help="run this test (repeatable)")
    parser.add_argument("-j", "--jobs", type=int, default=usable_cores())
    parser.add_argument("--sim", choices=("primary", "verilator"), default=os.environ.get("SIM", "primary"))
    parser.add_argument("--coverage", action="store_true", help="Verilator line and branch coverage")
    parser.add_argument("--list", action="store_true", help="print the selected tests and stop")
    parser.add_argument("--compile-only", action="store_true", help="build the tests without running them")
    parser.add_argument("--build-wall", type=int, default=BUILD_WALL, metavar="SECONDS",
                        help=f"wall-clock limit of each Verilator build (default {BUILD_WALL})")
    options = parser.parse_args()
    options.keep_compiled = False
    if options.coverage and options.sim != "verilator":
        parser.error("--coverage needs --sim verilator")

    try:
        tests = read_lists()
        known = read_known()
        durations = read_durations(DURATIONS_FILE)
        measured = read_durations(BUILD_DIR / DURATIONS_FILE.name)
    except (ListError, ValueError) as error:
        print(f"run_tests: {error}")
        print("0 passed, 1 failed")
        return 1

    # Select tests
    if options.only:
        by_name = {test.name: test for test in tests}
        missing = [name for name in options.only if name not in by_name]
        if missing:
            print(f"run_tests: no test named {', '.join(missing)}")
            print("0 passed, 1 failed")
            return 1
        selected = [by_name[name] for name in options.only]
    elif options.group == "all":
        selected = tests
    elif options.group == "ci":
        selected = [test for test in tests if test.group in ("ci", "unit")]
    else:
        selected = [test for test in tests if test.group == options.group]
    # Leave out of a coverage run the tests that repeat a scene under other timings
    if options.coverage:
        selected = [test for test in selected if test.coverage]
    # Entries with a colon name a figure of a make target, such as cal_accuracy:DRIVE:SEED:CHECK
    for name in sorted(set(known) - {test.name for test in tests}):
        if ":" not in name:
            print(f"run_tests: known failure {name} names no test")

    if options.list:
        for test in selected:
            print(f"{test.group:5} {test.name:32} {test.top:24} {' '.join(test.plusargs)}")
        return 0

    # Start the longest tests first, from the figures of the last run in this folder where there are any
    column = options.sim
    for name, entry in measured.items():
        durations.setdefault(name, {}).update(entry)
    pending, timed = longest_first(selected, durations, column)
    print(f"run_tests: {len(selected)} tests, simulator {options.sim}, {options.jobs} jobs, longest first "
          f"({timed} with a time from {DURATIONS_FILE.relative_to(ROOT)} or the last run)", flush=True)
    # Keep the simulator's compiled designs for the later tests of a run. A run of a single test, such
    # as a planted fault's, compiles its own copy of the design and keeps nothing.
    options.keep_compiled = len(selected) > 1
    runner = Runner(options)
    counts = {"passed": 0, "failed": 0, "known": 0}
    failures = []
    done = 0
    total_cpu = 0.0
    start = time.time()
    results = queue.Queue()
    workers = max(1, min(options.jobs, len(pending)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(worker, runner, pending, results, index) for index in range(workers)]
        while done < len(selected):
            try:
                test, (ok, reason, elapsed, cpu, waited) = results.get(timeout=1)
            except queue.Empty:
                # Stop on a worker that died outside a test, which would otherwise leave its tests unreported
                for future in futures:
                    if future.done() and future.exception():
                        raise future.exception()
                continue
            total_cpu += cpu
            if ok and not options.compile_only:
                measured.setdefault(test.name, {})[column] = elapsed - waited
            done += 1
            took = f"{elapsed:.1f} s, CPU {cpu:.1f} s"
            tag = f"[{done}/{len(selected)}]"
            log = BUILD_DIR / test.name / "sim.log"
            if not log.exists() and (BUILD_DIR / test.name / "build.log").exists():
                log = BUILD_DIR / test.name / "build.log"
            log = log.relative_to(ROOT) if log.is_relative_to(ROOT) else log
            if test.name in known:
                if ok:
                    counts["passed"] += 1
                    print(f"{tag} PASS  {test.name} ({took}), listed as a known failure", flush=True)
                else:
                    counts["known"] += 1
                    print(f"{tag} KNOWN {test.name}: {reason} ({known[test.name]})", flush=True)
            elif ok:
                counts["passed"] += 1
                print(f"{tag} PASS  {test.name} ({took})", flush=True)
            else:
                counts["failed"] += 1
                failures.append(test.name)
                print(f"{tag} FAIL  {test.name}: {reason} (see {log})", flush=True)
        for future in futures:
            future.result()

    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    write_durations(BUILD_DIR / DURATIONS_FILE.name, measured)

    print(f"run_tests: {time.time() - start:.0f} s wall, {total_cpu:.0f} s CPU in the tests and their builds")
    if failures:
        print("failed: " + " ".join(sorted(failures)))
    if counts["known"]:
        print(f"{counts['known']} known failures, listed in {KNOWN_FILE.relative_to(ROOT)}")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    if not selected:
        print("run_tests: no test ran")
        return 1
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
