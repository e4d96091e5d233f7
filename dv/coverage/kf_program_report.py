#!/usr/bin/env python3
"""Filter program coverage: merge the engine's instruction counts of a set of test folders."""

import argparse
import importlib.util
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
GENERATOR = ROOT / "rtl" / "include" / "gen_kf_program.py"
TABLE = ROOT / "rtl" / "include" / "hem_kf_program.vh"
ENGINE_SOURCE = ROOT / "rtl" / "hem_kf_engine.v"
EXCLUSION_FILE = ROOT / "dv" / "coverage" / "kf_program_exclusions.txt"
COUNT_FILE = "kf_program.cnt"
MIN_EXECUTED = 90.0

TABLE_LINE = re.compile(r"^\s*\d+'d(?P<pc>\d+): hem_kf_fetch = [^;]+;  // (?P<text>.*)$")
COUNT_LINE = re.compile(r"^(?P<job>\d+) (?P<pc>\d+) (?P<executed>\d+) (?P<skipped>\d+)$")


class ReportError(Exception):
    pass


def load_runner():
    """The test runner as a module, for its test lists and file lists."""
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def read_listing(path):
    """Entries and one row per instruction: section, step, jobs that reach it, condition, text."""
    program = None
    entries = {}
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        words = line.split()
        if words[0] == "program":
            program = int(words[1])
        elif words[0] == "entry":
            entries[int(words[1])] = (words[2], int(words[3]))
        else:
            fields = line.split("\t")
            if len(fields) != 6 or int(fields[0]) != len(rows):
                raise ReportError(f"{path}:{number}: unparsed listing line {line[:80]!r}")
            rows.append({"section": fields[1], "step": fields[2], "jobs": fields[3].split(","),
                         "condition": fields[4], "text": fields[5]})
    if program is None or program != len(rows) or len(entries) != 8:
        raise ReportError(f"{path}: listing without its program length or its eight entries")
    return entries, rows


def check_table(rows):
    """The listing must describe the committed table instruction by instruction."""
    texts = {}
    for line in TABLE.read_text().splitlines():
        match = TABLE_LINE.match(line)
        if match:
            texts[int(match.group("pc"))] = match.group("text")
    if len(texts) != len(rows):
        raise ReportError(f"the table holds {len(texts)} instructions and the listing {len(rows)}")
    for pc, row in enumerate(rows):
        if texts.get(pc) != row["text"]:
            raise ReportError(f"instruction {pc} differs between the table and the listing")


def read_counts(path, length):
    """Per job code: executed and skipped counts by address, and the jobs started."""
    executed = defaultdict(lambda: defaultdict(int))
    skipped = defaultdict(lambda: defaultdict(int))
    started = defaultdict(int)
    program = None
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        if ended:
            raise ReportError(f"{path}:{number}: text after the end line")
        words = line.split()
        match = COUNT_LINE.match(line)
        if words[0] == "program" and len(words) == 2:
            program = int(words[1])
        elif words[0] == "jobs" and len(words) == 3:
            started[int(words[1])] += int(words[2])
        elif words == ["end"]:
            ended = True
        elif match:
            job, pc = int(match.group("job")), int(match.group("pc"))
            if pc >= length or job > 7:
                raise ReportError(f"{path}:{number}: job {job} address {pc} outside the program")
            executed[job][pc] += int(match.group("executed"))
            skipped[job][pc] += int(match.group("skipped"))
        else:
            raise ReportError(f"{path}:{number}: unparsed line {line[:80]!r}")
    if not ended:
        raise ReportError(f"{path} has no end line, so the simulation did not close it")
    if program != length:
        raise ReportError(f"{path} counts a program of {program} instructions, the table holds {length}")
    return executed, skipped, started


def read_exclusions(path, rows):
    """Addresses left out of the figures: PC | INSTRUCTION | REASON, the text checked against the listing."""
    excluded = {}
    if not path.is_file():
        return excluded
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip() if not line.lstrip().startswith("#") else ""
        if not text:
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 3 or not fields[0].isdigit() or not fields[2]:
            raise ReportError(f"{path.name}:{number}: expected PC | INSTRUCTION | REASON")
        pc = int(fields[0])
        if pc >= len(rows) or rows[pc]["text"] != fields[1]:
            raise ReportError(f"{path.name}:{number}: instruction {pc} is not '{fields[1]}' in the program")
        excluded[pc] = fields[2]
    return excluded


def engine_tests(names, runner):
    """The tests among names whose sources hold the filter engine."""
    by_name = {test.name: test for test in runner.read_lists()}
    wanted = []
    for name in names:
        if name not in by_name:
            raise ReportError(f"no test named {name}")
        files = runner.flatten_filelist(by_name[name].filelist, [])
        if str(ENGINE_SOURCE) in files:
            wanted.append(name)
    return wanted


def share(part, whole):
    return 100.0 * part / whole if whole else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge the filter program counts of test folders into a report.")
    parser.add_argument("tests", type=Path, help="folder holding one folder per test")
    parser.add_argument("--names", nargs="*", metavar="NAME",
                        help="tests to read (default: every listed test with a folder there)")
    parser.add_argument("--out", type=Path, required=True, help="folder for the listing and the report")
    parser.add_argument("--exclusions", type=Path, default=EXCLUSION_FILE)
    parser.add_argument("--min", type=float, default=MIN_EXECUTED, help="executed share each job must reach")
    options = parser.parse_args()

    status = 0
    try:
        runner = load_runner()
        known = runner.read_known()
        names = options.names
        if names is None:
            names = sorted(test.name for test in runner.read_lists() if (options.tests / test.name).is_dir())
        tests = engine_tests(names, runner)
        if not tests:
            raise ReportError("no test with the filter engine")

        # List the program from its generator and match it with the table
        options.out.mkdir(parents=True, exist_ok=True)
        listing = options.out / "kf_program.lst"
        subprocess.run([sys.executable, str(GENERATOR), "--listing-out", str(listing)], check=True,
                       stdout=subprocess.DEVNULL)
        entries, rows = read_listing(listing)
        check_table(rows)
        excluded = read_exclusions(options.exclusions, rows)
        length = len(rows)

        # Merge the counts
        executed = defaultdict(lambda: defaultdict(int))
        skipped = defaultdict(lambda: defaultdict(int))
        started = defaultdict(int)
        read = 0
        print(f"kf_program_report: {len(tests)} tests with the filter engine in {options.tests}", flush=True)
        for name in tests:
            path = options.tests / name / COUNT_FILE
            if not path.is_file():
                if name in known:
                    print(f"kf_program_report: no counts from {name}, a known failure")
                else:
                    print(f"kf_program_report: no counts from {name}")
                    status = 1
                continue
            test_executed, test_skipped, test_started = read_counts(path, length)
            for job in range(8):
                started[job] += test_started[job]
                for pc, count in test_executed[job].items():
                    executed[job][pc] += count
                for pc, count in test_skipped[job].items():
                    skipped[job][pc] += count
            read += 1
    except (ReportError, OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"kf_program_report: {error}")
        return 1

    lines = [f"Filter program coverage over {read} count files of {len(tests)} tests, "
             f"{length} instructions, {len(excluded)} excluded",
             "",
             f"{'job':10} {'entry':>5} {'runs':>7} {'reach':>6} {'excl':>5} {'executed':>15} "
             f"{'skipped':>15} {'not run':>8}"]

    # Per job, over the addresses its entry reaches
    any_executed = set()
    any_skipped = set()
    for job in range(8):
        name, entry = entries[job]
        reach = [pc for pc in range(length) if name in rows[pc]["jobs"]]
        counted = [pc for pc in reach if pc not in excluded]
        done = sum(1 for pc in counted if executed[job][pc])
        passed_over = sum(1 for pc in counted if skipped[job][pc])
        not_run = sum(1 for pc in counted if not executed[job][pc] and not skipped[job][pc])
        any_executed |= {pc for pc in reach if executed[job][pc]}
        any_skipped |= {pc for pc in reach if skipped[job][pc]}
        percent = share(done, len(counted))
        verdict = "" if percent >= options.min else f"  below {options.min:g}%"
        if verdict:
            status = 1
        lines.append(f"{name:10} {entry:5} {started[job]:7} {len(reach):6} {len(reach) - len(counted):5} "
                     f"{done:6} {percent:6.1f}%  {passed_over:6} {share(passed_over, len(counted)):6.1f}% "
                     f"{not_run:8}{verdict}")
    counted = [pc for pc in range(length) if pc not in excluded]
    done = sum(1 for pc in counted if pc in any_executed)
    passed_over = sum(1 for pc in counted if pc in any_skipped)
    lines.append(f"{'program':10} {'':5} {sum(started.values()):7} {length:6} {len(excluded):5} "
                 f"{done:6} {share(done, len(counted)):6.1f}%  {passed_over:6} "
                 f"{share(passed_over, len(counted)):6.1f}% {len(counted) - len(any_executed & set(counted)):8}")

    # Per program step, over every job
    lines += ["", f"{'section':10} {'step':30} {'instr':>6} {'executed':>15} {'skipped':>15}"]
    steps = defaultdict(list)
    for pc, row in enumerate(rows):
        steps[(row["section"], row["step"])].append(pc)
    for (section, step), pcs in steps.items():
        kept = [pc for pc in pcs if pc not in excluded]
        done = sum(1 for pc in kept if pc in any_executed)
        passed_over = sum(1 for pc in kept if pc in any_skipped)
        lines.append(f"{section:10} {step:30} {len(kept):6} {done:6} {share(done, len(kept)):6.1f}%  "
                     f"{passed_over:6} {share(passed_over, len(kept)):6.1f}%")

    # Instructions no job executed, by step
    lines += ["", "Instructions no job executed (skipped: decided with a false condition)"]
    for (section, step), pcs in steps.items():
        missed = [pc for pc in pcs if pc not in any_executed and pc not in excluded]
        if not missed:
            continue
        lines.append(f"{section} / {step}: {len(missed)} of {len(pcs)}")
        for pc in missed:
            state = "skipped" if pc in any_skipped else "not run"
            lines.append(f"    {pc:5} {state:8} {rows[pc]['condition']:6} {rows[pc]['text']}")
    if excluded:
        lines += ["", "Excluded instructions"]
        for pc, reason in sorted(excluded.items()):
            lines.append(f"    {pc:5} {rows[pc]['text']}: {reason}")

    report = options.out / "kf_program.txt"
    report.write_text("\n".join(lines) + "\n")
    for line in lines[:16 + len(steps)]:
        print(f"kf_program_report: {line}" if line else "kf_program_report:")
    print(f"kf_program_report: report in {report}")
    print("kf_program_report: " + ("passed" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
