#!/usr/bin/env python3
"""Cover points of the verification plan against merged Verilator coverage data."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PLAN_FILE = ROOT / "dv" / "coverage" / "cover_points.txt"

# A data line is C '<key>' <count>, the key a run of \x01 name \x02 value fields
DATA_LINE = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")


def read_plan(path):
    points = []
    seen = set()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split(None, 2)
        if len(words) < 3:
            raise ValueError(f"{path.name}:{number}: expected MODULE POINT DESCRIPTION, got '{text}'")
        module, point, description = words
        if (module, point) in seen:
            raise ValueError(f"{path.name}:{number}: {module}.{point} is listed twice")
        seen.add((module, point))
        points.append((module, point, description))
    if not points:
        raise ValueError(f"{path.name} lists no cover point")
    return points


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if not part:
            continue
        name, sep, value = part.partition("\x02")
        if not sep:
            raise ValueError(f"key field without a value: {part!r}")
        fields[name] = value
    return fields


def read_points(path):
    """Sum user cover points by module and label, and count line and branch points by source file."""
    hits = defaultdict(int)
    instances = defaultdict(int)
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    header_seen = False
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip():
            continue
        if line.startswith("#"):
            header_seen = header_seen or line.startswith("# SystemC::Coverage")
            continue
        match = DATA_LINE.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line {line[:80]!r}")
        fields = parse_key(match.group("key"))
        kind = fields.get("t")
        if kind in ("line", "branch"):
            counts = per_file[fields.get("f", "")]
            base = 0 if kind == "line" else 2
            counts[base] += int(match.group("count")) > 0
            counts[base + 1] += 1
            continue
        if kind != "user":
            continue
        page = fields.get("page", "")
        if not page.startswith("v_user/"):
            raise ValueError(f"{path}:{number}: user point with page {page!r}")
        module = page[len("v_user/"):]
        label = fields.get("o", "")
        hits[(module, label)] += int(match.group("count"))
        instances[(module, label)] += 1
    if not header_seen:
        raise ValueError(f"{path} has no coverage header")
    return hits, instances, per_file


def read_sources(path):
    """RTL files named in a file list, relative to the repository."""
    sources = []
    for line in path.read_text().splitlines():
        for word in line.split("//", 1)[0].split():
            if word.endswith(".v") and not word.startswith(("+", "-")):
                sources.append(word)
    return sources


def file_table(per_file, sources):
    """Line and branch figures of each product file, and the files the data does not count."""
    lines = []
    by_name = {}
    for name, counts in per_file.items():
        relative = Path(name).resolve()
        relative = str(relative.relative_to(ROOT)) if relative.is_relative_to(ROOT) else name
        by_name[relative] = counts
    for name in sorted(by_name):
        line_hit, line_total, branch_hit, branch_total = by_name[name]
        line_pct = 100.0 * line_hit / line_total if line_total else 100.0
        branch_pct = 100.0 * branch_hit / branch_total if branch_total else 100.0
        lines.append(f"{name:40} lines {line_hit:5}/{line_total:<5} {line_pct:5.1f}%   "
                     f"branches {branch_hit:5}/{branch_total:<5} {branch_pct:5.1f}%")
    uncounted = [name for name in sources if name not in by_name]
    return lines, uncounted


def tests_by_point(paths):
    """Names of the tests whose own data hit each user point."""
    reached = defaultdict(list)
    for path in paths:
        if not path.is_file():
            raise ValueError(f"{path} is missing")
        hits, _, _ = read_points(path)
        for key, count in hits.items():
            if count > 0:
                reached[key].append(path.parent.name)
    return reached


def main():
    parser = argparse.ArgumentParser(description="List the plan's cover points with their hit counts.")
    parser.add_argument("data", type=Path, help="merged coverage.dat")
    parser.add_argument("--plan", type=Path, default=PLAN_FILE)
    parser.add_argument("--out", type=Path, help="also write the table to this file")
    parser.add_argument("--sources", type=Path, help="file list of the product RTL, to report files without data")
    parser.add_argument("--files-out", type=Path, help="write line and branch figures of each file here")
    parser.add_argument("--module", action="append", default=[], metavar="NAME",
                        help="report only the plan points of this cover module (repeatable)")
    parser.add_argument("--by-test", type=Path, nargs="+", metavar="DATA",
                        help="name the tests that hit each point, from each test's own data (TEST/coverage.dat)")
    options = parser.parse_args()

    try:
        plan = read_plan(options.plan)
        if options.module:
            unknown = sorted(set(options.module) - {module for module, _, _ in plan})
            if unknown:
                raise ValueError(f"no plan point in {', '.join(unknown)}")
            plan = [point for point in plan if point[0] in options.module]
        if not options.data.is_file():
            raise ValueError(f"{options.data} is missing")
        hits, instances, per_file = read_points(options.data)
        sources = read_sources(options.sources) if options.sources else []
        reached = tests_by_point(options.by_test) if options.by_test else None
    except (ValueError, OSError) as error:
        print(f"cover_report: {error}")
        return 1

    # Figures of each source file
    table, uncounted = file_table(per_file, sources)
    if options.files_out:
        options.files_out.write_text("\n".join(table) + "\n")
        print(f"cover_report: line and branch figures of {len(table)} files in {options.files_out}")
    for name in uncounted:
        print(f"cover_report: {name} has no line or branch point in the data "
              "(instances and continuous assignments only, or not compiled)")

    lines = []
    missing = 0
    unhit = 0
    print(f"cover_report: {len(plan)} plan cover points in {options.data}", flush=True)
    for module, point, description in plan:
        key = (module, point)
        if key not in hits:
            state = "MISSING"
            missing += 1
            count = "-"
        else:
            count = str(hits[key])
            state = "hit" if hits[key] > 0 else "NOT HIT"
            unhit += hits[key] == 0
        lines.append(f"{state:8} {count:>9}  {module}.{point}  ({description})")
        if reached is not None and key in hits:
            names = reached.get(key, [])
            shown = ", ".join(names[:3]) + (f" and {len(names) - 3} more" if len(names) > 3 else "")
            lines[-1] += f"  hit by {shown}" if names else ""
        print(f"cover_report: {lines[-1]}", flush=True)

    # Cover properties in the data that the plan does not list
    listed = {(module, point) for module, point, _ in read_plan(options.plan)}
    extra = sorted(key for key in hits if key not in listed and (not options.module or key[0] in options.module))
    for module, point in extra:
        lines.append(f"{'extra':8} {hits[(module, point)]:>9}  {module}.{point}  (not in the plan)")
        print(f"cover_report: {lines[-1]}", flush=True)

    summary = (f"{len(plan) - missing - unhit} of {len(plan)} cover points hit, "
               f"{unhit} not hit, {missing} missing from the data")
    lines.append(summary)
    print(f"cover_report: {summary}")
    if options.out:
        options.out.write_text("\n".join(lines) + "\n")
    return 1 if missing or unhit else 0


if __name__ == "__main__":
    sys.exit(main())
