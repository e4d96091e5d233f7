#!/usr/bin/env python3
"""Mutant runs in copies of the tree."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import COLUMNS, TABLE, read_table  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
UNITS = ROOT / "dv" / "mutants" / "units.txt"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
PROVED = ROOT / "dv" / "mutants" / "proved.txt"
WORK = ROOT / "build" / "mutants"
COPY_ITEMS = ["rtl", "dv", "tools", "syn", "Makefile"]
MAX_WAIVERS = 2
RESULT_LINE = re.compile(r"^\[\d+/\d+\] (PASS|FAIL|KNOWN)\s+[^\s:]+(: (.*))?")
ERROR_LINE = re.compile(r"^\s*error\b", re.IGNORECASE)
ELAB_LIST = "rtl/hem_top.f"
ELAB_WALL = 600
NO_BUILD = "no-build"


def read_words(path):
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            text = line.split("#", 1)[0].strip()
            if text:
                parts = text.split(None, 1)
                entries[parts[0]] = parts[1] if len(parts) > 1 else ""
    return entries


def make_copy(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.is_file():
            shutil.copy2(source, copy / item)

    # Plant the fault
    target = copy / row["file"]
    if not target.is_file():
        return None, f"{row['file']} no longer exists"
    lines = target.read_text().splitlines(keepends=True)
    # Find the drawn line, following it when later edits have moved it
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return None, f"{row['file']} no longer holds '{row['old']}'"
        index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return copy, None


def copy_environment():
    """Environment of a copy's runs, without the caller's test folder or make state."""
    environment = dict(os.environ)
    for name in ("HEM_TEST_DIR", "MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        environment.pop(name, None)
    return environment


def run_runner(copy, test, sim, extra):
    command = [sys.executable, "dv/run_tests.py", "--only", test, "--sim", sim, "-j", "1"] + extra
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True, env=copy_environment())
    (copy / f"runner{'-build' if extra else ''}.log").write_text(result.stdout + result.stderr)
    for line in result.stdout.splitlines():
        match = RESULT_LINE.match(line)
        if match:
            return match.group(1), match.group(3) or ""
    return "ERROR", ((result.stdout + result.stderr).strip().splitlines() or ["no output"])[-1]


def elaborate(copy, row):
    """Synthesis lint of the whole design in the copy, as make elab runs it."""
    listed = (copy / ELAB_LIST).read_text().split()
    if row["file"] not in listed:
        return "error", f"{row['file']} is not in {ELAB_LIST}, so synthesis does not read it"
    try:
        result = subprocess.run(["make", "--no-print-directory", "elab"], cwd=copy, capture_output=True,
                                text=True, env=copy_environment(), timeout=ELAB_WALL)
    except subprocess.TimeoutExpired:
        return "timeout", f"synthesis lint reached its wall-clock limit of {ELAB_WALL} s"
    (copy / "elab.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0:
        return None, ""
    lines = [line.strip() for line in (result.stdout + result.stderr).splitlines() if line.strip()]
    errors = [line for line in lines if ERROR_LINE.match(line)] or [line for line in lines if "refused" in line]
    first = errors[0] if errors else f"exit {result.returncode}"
    return "build-error", f"synthesis lint: {first} (see {copy.name}/elab.log)"


def run_row(row, sim):
    copy, problem = make_copy(row)
    if problem:
        return "stale", problem

    # Elaborate first, so that a mutant that is no design never reaches the simulator
    status, reason = elaborate(copy, row)
    if row["status"] == NO_BUILD:
        if status == "build-error":
            return NO_BUILD, row["note"]
        return "error", f"marked {NO_BUILD} in the table, but {reason or 'the copy elaborates'}"
    if status:
        return status, reason

    outcome, reason = run_runner(copy, row["test"], sim, ["--compile-only"])
    if outcome != "PASS":
        return "build-error", f"simulator: {reason}"
    outcome, reason = run_runner(copy, row["test"], sim, [])
    if outcome == "PASS":
        return "survived", ""
    if "wall-clock" in str(reason):
        return "timeout", reason
    if outcome == "FAIL":
        return "killed", reason
    return "error", reason


def main():
    parser = argparse.ArgumentParser(description="Run mutants from the mutant table against their tests.")
    parser.add_argument("ids", nargs="*", help="row ids, such as M001")
    parser.add_argument("--all", action="store_true", help="every row of the units in units.txt")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--sim", default="primary", choices=("primary", "verilator"))
    parser.add_argument("-j", "--jobs", type=int, default=2)
    options = parser.parse_args()

    rows = read_table(options.table)
    units = read_words(UNITS)
    waivers = read_words(WAIVERS)
    problems = []
    if len(waivers) > MAX_WAIVERS:
        problems.append(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    problems += [f"waiver {key} has no reason" for key, reason in waivers.items() if not reason]

    # A row proved equivalent names its proof job, which make mutant-proofs runs
    proved = read_words(PROVED)
    for key, jobs in proved.items():
        if not jobs or not all((ROOT / job).is_file() for job in jobs.split()):
            problems.append(f"proved row {key} names a proof job that does not exist")

    if options.all:
        selected = [row for row in rows if row["unit"] in units]
    else:
        by_id = {row["id"]: row for row in rows}
        unknown = [key for key in options.ids if key not in by_id]
        if unknown:
            print(f"mutants: no row {' '.join(unknown)} in {options.table}")
            return 1
        selected = [by_id[key] for key in options.ids]
    if not selected:
        print(f"mutants: no rows to run (units enabled: {' '.join(units) or 'none'})")
        return 1

    # Run every row in its own copy
    WORK.mkdir(parents=True, exist_ok=True)
    print(f"mutants: {len(selected)} rows, simulator {options.sim}", flush=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {pool.submit(run_row, row, options.sim): row for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, reason = future.result()
            results[row["id"]] = (status, str(reason))
            note = f" ({reason})" if reason else ""
            if status == "survived" and row["id"] in waivers:
                note = f" (waived: {waivers[row['id']]})"
            if status == "survived" and row["id"] in proved:
                note = f" (proved equivalent: {proved[row['id']]})"
            if status == NO_BUILD:
                note = f" (marked in the table: {reason})"
            print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']} {status}{note}", flush=True)

    with open(WORK / "results.tsv", "w") as table:
        table.write("\t".join(COLUMNS) + "\n")
        for row in selected:
            status, reason = results[row["id"]]
            table.write("\t".join({**row, "status": status, "note": reason}[column] for column in COLUMNS) + "\n")

    # Sort the outcomes, counting a row that does not build as neither kill nor survivor
    outcome = {key: status for key, (status, _) in results.items()}
    killed = [key for key, status in outcome.items() if status == "killed"]
    equivalent = [key for key, status in outcome.items() if status == "survived" and key in proved]
    waived = [key for key, status in outcome.items() if status == "survived" and key in waivers and key not in proved]
    no_build = [key for key, status in outcome.items() if status == NO_BUILD]
    failed = sorted(set(outcome) - set(killed) - set(equivalent) - set(waived) - set(no_build))
    for problem in problems:
        print(f"mutants: {problem}")
    print(f"mutants: {len(killed)} killed, {len(equivalent)} proved equivalent, {len(waived)} waived, "
          f"{len(no_build)} marked no-build, {len(failed)} failed{(' (' + ' '.join(failed) + ')') if failed else ''}, "
          f"results in {WORK / 'results.tsv'}")
    print(f"{len(killed) + len(equivalent) + len(waived)} passed, {len(failed)} failed, {len(no_build)} no-build")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
