#!/usr/bin/env python3
"""Calibration program coverage: merge the engine's instruction counts of a set of test folders."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from kf_program_report import ReportError, collect_counts, load_runner, share  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
GENERATOR = ROOT / "rtl" / "include" / "gen_cal_program.py"
TABLE = ROOT / "rtl" / "include" / "hem_cal_program.vh"
ENGINE_SOURCE = ROOT / "rtl" / "hem_cal_engine.v"
UNIT_SOURCE = ROOT / "rtl" / "hem_cal.v"
CHECKER_SOURCE = ROOT / "dv" / "checkers" / "hem_cover_cal_program.sv"
EXCLUSION_FILE = ROOT / "dv" / "coverage" / "cal_program_exclusions.txt"
COUNT_FILE = "cal_program.cnt"
MIN_EXECUTED = 90.0

TABLE_LINE = re.compile(r"^\s*\d+'d(?P<pc>\d+): hem_cal_fetch = \d+'h(?P<word>[0-9a-f]+);  // (?P<text>.*)$")
COUNT_LINE = re.compile(r"^(?P<pc>\d+) (?P<executed>\d+) (?P<skipped>\d+)$")


def read_listing(path):
    """One row per instruction: block, step, condition and text."""
    rows = []
    length = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        if line.startswith("program "):
            length = int(line.split()[1])
            continue
        fields = line.split("\t")
        if len(fields) != 5 or int(fields[0]) != len(rows):
            raise ReportError(f"{path}:{number}: unparsed listing line {line[:80]!r}")
        rows.append({"block": fields[1], "step": fields[2], "condition": fields[3], "text": fields[4]})
    if length != len(rows):
        raise ReportError(f"{path}: the listing names {length} instructions and holds {len(rows)}")
    return rows


def table_signature(rows):
    """Match the committed table with the listing and sign it as the checker does."""
    words = {}
    for line in TABLE.read_text().splitlines():
        match = TABLE_LINE.match(line)
        if match:
            pc = int(match.group("pc"))
            if pc >= len(rows) or match.group("text") != rows[pc]["text"]:
                raise ReportError(f"instruction {pc} differs between the table and the listing")
            words[pc] = int(match.group("word"), 16)
    if len(words) != len(rows):
        raise ReportError(f"the table holds {len(words)} instructions and the listing {len(rows)}")
    signature = 0
    mask = (1 << 64) - 1
    for pc in range(len(rows)):
        signature = (((signature << 1) | (signature >> 63)) & mask) ^ (words[pc] & mask)
    return f"{signature:016x}"


def read_counts(path, length, signature):
    """Executed and skipped counts by address and the steps started, None for another program."""
    executed = defaultdict(int)
    skipped = defaultdict(int)
    steps = 0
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
        elif words[0] == "steps" and len(words) == 2:
            steps += int(words[1])
        elif words == ["end"]:
            ended = True
        elif match and int(match.group("pc")) < length:
            executed[int(match.group("pc"))] += int(match.group("executed"))
            skipped[int(match.group("pc"))] += int(match.group("skipped"))
        else:
            raise ReportError(f"{path}:{number}: unparsed line {line[:80]!r}")
    if not ended:
        raise ReportError(f"{path} has no end line, so the simulation did not close it")
    if program is None:
        raise ReportError(f"{path} does not name its program")
    return (executed, skipped, steps) if program == (length, signature) else None


def read_exclusions(path, rows):
    """PC | INSTRUCTION | REASON lines, each instruction checked against the listing."""
    if not path.is_file():
        raise ReportError(f"exclusion file {path} is missing")
    excluded = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = "" if line.lstrip().startswith("#") else line.strip()
        if not text:
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 3 or not fields[0].isdigit() or not fields[2]:
            raise ReportError(f"{path.name}:{number}: expected PC | INSTRUCTION | REASON")
        if int(fields[0]) >= len(rows) or rows[int(fields[0])]["text"] != fields[1]:
            raise ReportError(f"{path.name}:{number}: instruction {fields[0]} is not '{fields[1]}' in the program")
        excluded[int(fields[0])] = fields[2]
    return excluded


def report(counts, rows, excluded, title):
    """Shares executed and skipped by block and step, the instructions never executed and one-way conditions."""
    executed = {pc for count in counts for pc, value in count[0].items() if value}
    skipped = {pc for count in counts for pc, value in count[1].items() if value}
    kept = [pc for pc in range(len(rows)) if pc not in excluded]
    done = sum(1 for pc in kept if pc in executed)
    lines = [f"{title}: {sum(count[2] for count in counts)} steps, {len(rows)} instructions, "
             f"{len(excluded)} excluded, {done} executed ({share(done, len(kept)):.1f}%), "
             f"{sum(1 for pc in kept if pc in skipped)} skipped at least once", ""]
    groups = defaultdict(list)
    for pc in kept:
        groups[(rows[pc]["block"], rows[pc]["step"])].append(pc)
    lines.append(f"{'block':10} {'step':28} {'instr':>6} {'executed':>15} {'skipped':>15}")
    for (block, step), pcs in groups.items():
        ran = sum(1 for pc in pcs if pc in executed)
        over = sum(1 for pc in pcs if pc in skipped)
        lines.append(f"{block:10} {step:28} {len(pcs):6} {ran:6} {share(ran, len(pcs)):6.1f}%  "
                     f"{over:6} {share(over, len(pcs)):6.1f}%")
    lines += ["", "Instructions never executed"]
    lines += [f"    {pc:5} {'skipped' if pc in skipped else 'not run':8} {rows[pc]['condition']:6} "
              f"{rows[pc]['block']} / {rows[pc]['step']}: {rows[pc]['text']}" for pc in kept if pc not in executed]
    conditional = [pc for pc in kept if rows[pc]["condition"] != "-"]
    one_way = [pc for pc in conditional if (pc in executed) != (pc in skipped)]
    lines.append(f"Conditional instructions with both outcomes: {len(conditional) - len(one_way)} "
                 f"of {len(conditional)}")
    lines += [f"    {pc:5} {'executed only' if pc in executed else 'skipped only':14} {rows[pc]['block']} / "
              f"{rows[pc]['step']}: {rows[pc]['text']}" for pc in one_way]
    return lines, share(done, len(kept)), executed


def main():
    parser = argparse.ArgumentParser(description="Merge the calibration program counts of test folders.")
    parser.add_argument("tests", type=Path, help="folder holding one folder per test")
    parser.add_argument("--names", nargs="*", metavar="NAME",
                        help="tests to read (default: every listed test with a folder there)")
    parser.add_argument("--out", type=Path, required=True, help="folder for the listing and the report")
    parser.add_argument("--exclusions", type=Path, default=EXCLUSION_FILE)
    parser.add_argument("--min", type=float, default=MIN_EXECUTED, help="executed share the program must reach")
    options = parser.parse_args()

    try:
        runner = load_runner()
        known = runner.read_known()
        by_name = {test.name: test for test in runner.read_lists()}
        names = options.names
        if names is None:
            names = sorted(name for name in by_name if (options.tests / name).is_dir())
        tests = []
        through = set()
        for name in names:
            if name not in by_name:
                raise ReportError(f"no test named {name}")
            files = runner.flatten_filelist(by_name[name].filelist, [])
            if str(ENGINE_SOURCE) in files and str(CHECKER_SOURCE) not in files:
                print(f"cal_program_report: {name} builds the engine without the program checker, not counted")
            elif str(ENGINE_SOURCE) in files:
                tests.append(name)
                if str(UNIT_SOURCE) in files:
                    through.add(name)
        if not tests:
            raise ReportError("no test with the calibration engine")

        # List the program and match it with the table
        options.out.mkdir(parents=True, exist_ok=True)
        listing = options.out / "cal_program.lst"
        subprocess.run([sys.executable, str(GENERATOR), "--listing-out", str(listing)], check=True,
                       stdout=subprocess.DEVNULL)
        rows = read_listing(listing)
        signature = table_signature(rows)
        excluded = read_exclusions(options.exclusions, rows)

        # Read every test's counts
        print(f"cal_program_report: {len(tests)} tests with the calibration engine in {options.tests}", flush=True)
        counts, status = collect_counts(options.tests, tests, COUNT_FILE, known, "cal_program_report",
                                        lambda path: read_counts(path, len(rows), signature))
    except (ReportError, OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"cal_program_report: {error}")
        return 1

    lines, percent, _ = report(list(counts.values()), rows, excluded, f"All {len(counts)} tests")
    summary = lines[0]
    if percent < options.min:
        status = 1
    unit = [name for name in counts if name in through]
    if unit:
        more, _, executed = report([counts[name] for name in unit], rows, excluded,
                                   f"Through hem_cal ({len(unit)} tests, no threshold)")
        lines += [""] + more
        for pc in sorted(pc for pc in excluded if pc in executed):
            lines.append(f"Excluded instruction {pc} was executed through hem_cal")
            status = 1
    if excluded:
        lines += ["", "Excluded instructions"]
        lines += [f"    {pc:5} {rows[pc]['text']}: {reason}" for pc, reason in sorted(excluded.items())]

    path = options.out / "cal_program.txt"
    path.write_text("\n".join(lines) + "\n")
    print(f"cal_program_report: {summary}")
    if percent < options.min:
        print(f"cal_program_report: below {options.min:g}% of the instructions executed")
    print(f"cal_program_report: report in {path}")
    print("cal_program_report: " + ("passed" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
