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
FILTER_SOURCE = ROOT / "rtl" / "hem_kf.v"
EXCLUSION_FILE = ROOT / "dv" / "coverage" / "kf_program_exclusions.txt"
COUNT_FILE = "kf_program.cnt"
MIN_EXECUTED = 90.0

TABLE_LINE = re.compile(r"^\s*\d+'d(?P<pc>\d+): hem_kf_fetch = \d+'h(?P<word>[0-9a-f]+);  // (?P<text>.*)$")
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
    """Match the listing with the committed table instruction by instruction, and sign the table.

    The signature is the one the checker computes: rotate left by one, then add
    each instruction word by exclusive or.
    """
    texts = {}
    words = {}
    for line in TABLE.read_text().splitlines():
        match = TABLE_LINE.match(line)
        if match:
            texts[int(match.group("pc"))] = match.group("text")
            words[int(match.group("pc"))] = int(match.group("word"), 16)
    if len(texts) != len(rows):
        raise ReportError(f"the table holds {len(texts)} instructions and the listing {len(rows)}")
    signature = 0
    mask = (1 << 64) - 1
    for pc, row in enumerate(rows):
        if texts.get(pc) != row["text"]:
            raise ReportError(f"instruction {pc} differs between the table and the listing")
        signature = (((signature << 1) | (signature >> 63)) & mask) ^ (words[pc] & mask)
    return f"{signature:016x}"


def read_counts(path, length, signature):
    """Per job code: executed and skipped counts by address, and the jobs started.

    Counts of another program (a test that compiles its own table) give None.
    """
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
        if words[0] == "program" and len(words) == 3:
            program = (int(words[1]), words[2])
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
    if program is None:
        raise ReportError(f"{path} does not name its program")
    if program != (length, signature):
        return None
    return executed, skipped, started


def read_exclusions(path, rows):
    """Addresses left out of the figures: PC | INSTRUCTION | REASON, the text checked against the listing."""
    excluded = {}
    if not path.is_file():
        raise ReportError(f"exclusion file {path} is missing")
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


def collect_counts(folder, tests, count_file, known, tag, reader):
    """Each test's counts by name, and status 1 when a test that is not a known failure left none.

    reader gives None for the counts of another program, which are left out.
    """
    counts = {}
    status = 0
    for name in tests:
        path = folder / name / count_file
        if path.is_file():
            count = reader(path)
            if count is None:
                print(f"{tag}: {name} ran a program other than the committed table, left out")
            else:
                counts[name] = count
        elif name in known:
            print(f"{tag}: no counts from {name}, a known failure")
        else:
            print(f"{tag}: no counts from {name}")
            status = 1
    if not counts:
        raise ReportError("no count file of the committed program")
    return counts, status


def engine_tests(names, runner):
    """The tests among names whose sources hold the filter engine, and those among them with the whole filter."""
    by_name = {test.name: test for test in runner.read_lists()}
    engine = []
    filter_tests = set()
    for name in names:
        if name not in by_name:
            raise ReportError(f"no test named {name}")
        files = runner.flatten_filelist(by_name[name].filelist, [])
        if str(ENGINE_SOURCE) in files:
            engine.append(name)
            if str(FILTER_SOURCE) in files:
                filter_tests.add(name)
    return engine, filter_tests


def share(part, whole):
    return 100.0 * part / whole if whole else 100.0


class Merged:
    """Counts of a set of tests: executed and skipped per job and address, and jobs started."""

    def __init__(self, counts):
        self.executed = defaultdict(lambda: defaultdict(int))
        self.skipped = defaultdict(lambda: defaultdict(int))
        self.started = defaultdict(int)
        for executed, skipped, started in counts:
            for job in range(8):
                self.started[job] += started[job]
                for pc, count in executed[job].items():
                    self.executed[job][pc] += count
                for pc, count in skipped[job].items():
                    self.skipped[job][pc] += count
        self.any_executed = {pc for job in self.executed for pc, count in self.executed[job].items() if count}
        self.any_skipped = {pc for job in self.skipped for pc, count in self.skipped[job].items() if count}


def job_table(merged, entries, rows, excluded, minimum):
    """Executed and skipped shares of each job over the addresses its entry reaches, and the jobs below minimum."""
    lines = [f"{'job':10} {'entry':>5} {'runs':>7} {'reach':>6} {'excl':>5} {'executed':>15} "
             f"{'skipped':>15} {'not run':>8}"]
    low = []
    for job in range(8):
        name, entry = entries[job]
        reach = [pc for pc, row in enumerate(rows) if name in row["jobs"]]
        counted = [pc for pc in reach if pc not in excluded]
        done = sum(1 for pc in counted if merged.executed[job][pc])
        passed_over = sum(1 for pc in counted if merged.skipped[job][pc])
        not_run = sum(1 for pc in counted if not merged.executed[job][pc] and not merged.skipped[job][pc])
        percent = share(done, len(counted))
        verdict = ""
        if percent < minimum:
            verdict = f"  below {minimum:g}%"
            low.append(name)
        lines.append(f"{name:10} {entry:5} {merged.started[job]:7} {len(reach):6} {len(reach) - len(counted):5} "
                     f"{done:6} {percent:6.1f}%  {passed_over:6} {share(passed_over, len(counted)):6.1f}% "
                     f"{not_run:8}{verdict}")
    counted = [pc for pc in range(len(rows)) if pc not in excluded]
    done = sum(1 for pc in counted if pc in merged.any_executed)
    passed_over = sum(1 for pc in counted if pc in merged.any_skipped)
    lines.append(f"{'program':10} {'':5} {sum(merged.started.values()):7} {len(rows):6} {len(excluded):5} "
                 f"{done:6} {share(done, len(counted)):6.1f}%  {passed_over:6} "
                 f"{share(passed_over, len(counted)):6.1f}% {len(counted) - done:8}")
    return lines, low


def step_table(merged, steps, excluded):
    lines = [f"{'section':10} {'step':30} {'instr':>6} {'executed':>15} {'skipped':>15}"]
    for (section, step), pcs in steps.items():
        kept = [pc for pc in pcs if pc not in excluded]
        done = sum(1 for pc in kept if pc in merged.any_executed)
        passed_over = sum(1 for pc in kept if pc in merged.any_skipped)
        lines.append(f"{section:10} {step:30} {len(kept):6} {done:6} {share(done, len(kept)):6.1f}%  "
                     f"{passed_over:6} {share(passed_over, len(kept)):6.1f}%")
    return lines


def missed_list(merged, steps, rows, excluded):
    """Instructions no job executed, by step, and conditional instructions that showed one outcome only."""
    lines = ["Instructions no job executed (skipped: decided with a false condition)"]
    for (section, step), pcs in steps.items():
        missed = [pc for pc in pcs if pc not in merged.any_executed and pc not in excluded]
        if missed:
            lines.append(f"{section} / {step}: {len(missed)} of {len(pcs)}")
            for pc in missed:
                state = "skipped" if pc in merged.any_skipped else "not run"
                lines.append(f"    {pc:5} {state:8} {rows[pc]['condition']:6} {rows[pc]['text']}")
    if len(lines) == 1:
        lines.append("    none")
    conditional = [pc for pc, row in enumerate(rows) if row["condition"] != "-" and pc not in excluded]
    one_way = [pc for pc in conditional if (pc in merged.any_executed) != (pc in merged.any_skipped)]
    lines.append(f"Conditional instructions with both outcomes: {len(conditional) - len(one_way)} "
                 f"of {len(conditional)}")
    for pc in one_way:
        outcome = "executed only" if pc in merged.any_executed else "skipped only"
        lines.append(f"    {pc:5} {outcome:14} {rows[pc]['section']} / {rows[pc]['step']}: {rows[pc]['text']}")
    return lines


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
        tests, filter_tests = engine_tests(names, runner)
        if not tests:
            raise ReportError("no test with the filter engine")

        # List the program from its generator and match it with the table
        options.out.mkdir(parents=True, exist_ok=True)
        listing = options.out / "kf_program.lst"
        subprocess.run([sys.executable, str(GENERATOR), "--listing-out", str(listing)], check=True,
                       stdout=subprocess.DEVNULL)
        entries, rows = read_listing(listing)
        signature = check_table(rows)
        excluded = read_exclusions(options.exclusions, rows)

        # Read every test's counts
        print(f"kf_program_report: {len(tests)} tests with the filter engine in {options.tests}", flush=True)
        counts, status = collect_counts(options.tests, tests, COUNT_FILE, known, "kf_program_report",
                                        lambda path: read_counts(path, len(rows), signature))
    except (ReportError, OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"kf_program_report: {error}")
        return 1

    steps = defaultdict(list)
    for pc, row in enumerate(rows):
        steps[(row["section"], row["step"])].append(pc)

    # Every test with the engine, which the threshold applies to
    merged = Merged(counts.values())
    table, low = job_table(merged, entries, rows, excluded, options.min)
    if low:
        status = 1
    lines = [f"Filter program coverage over {len(counts)} count files of {len(tests)} tests, "
             f"{len(rows)} instructions, {len(excluded)} excluded", ""]
    lines += table + [""] + step_table(merged, steps, excluded) + [""] + missed_list(merged, steps, rows, excluded)
    summary = len(lines)

    # The tests that run the whole filter, without the engine's own testbench
    # An excluded instruction that the filter's sequencer executed was excluded in error
    through = [name for name in counts if name in filter_tests]
    contradicted = []
    if through and len(through) < len(counts):
        merged = Merged(counts[name] for name in through)
        table, _ = job_table(merged, entries, rows, excluded, 0.0)
        lines += ["", f"Through the filter's sequencer only ({len(through)} tests, no threshold)", ""]
        lines += table + [""] + missed_list(merged, steps, rows, excluded)
    if through:
        merged = Merged(counts[name] for name in through)
        contradicted = sorted(pc for pc in excluded if pc in merged.any_executed)
    if excluded:
        lines += ["", "Excluded instructions"]
        lines += [f"    {pc:5} {rows[pc]['text']}: {reason}" for pc, reason in sorted(excluded.items())]
    for pc in contradicted:
        lines.append(f"Excluded instruction {pc} was executed through the filter's sequencer")
        status = 1

    report = options.out / "kf_program.txt"
    report.write_text("\n".join(lines) + "\n")
    for line in lines[:summary]:
        print(f"kf_program_report: {line}".rstrip(), flush=True)
    if low:
        print(f"kf_program_report: below {options.min:g}% executed: {', '.join(low)}")
    for pc in contradicted:
        print(f"kf_program_report: excluded instruction {pc} was executed through the filter's sequencer")
    print(f"kf_program_report: report in {report}")
    print("kf_program_report: " + ("passed" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
