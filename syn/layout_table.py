#!/usr/bin/env python3
"""Layout and synthesis figures of every unit as one Markdown table."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
RESET_CHECKS = ("recovery", "removal")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace")


def synthesis_figures(synth_dir, unit):
    log = synth_dir / unit / f"{unit}.log"
    text = read_text(log)
    if "== results" not in text:
        raise ReportError(f"{log} has no results section")
    results = text.split("== results", 1)[1]
    cells = re.search(r"^cells (\d+)$", results, re.M)
    area = re.search(r"^area ([\d.]+)$", results, re.M)
    if not cells or not area:
        raise ReportError(f"{log}: cells or area not found in the results section")
    return int(cells.group(1)), float(area.group(1))


def cell_usage(log):
    text = read_text(log)
    block = re.search(r"Cell type report:.*?\n(.*?)\n\s*Total\s+(\d+)\s+([\d.]+)", text, re.S)
    if not block:
        raise ReportError(f"{log}: no cell type report")
    fill = re.search(r"^\s*Fill cell\s+(\d+)", block.group(1), re.M)
    fill_count = int(fill.group(1)) if fill else 0
    areas = re.findall(r"^Design area ([\d.]+) um\^2", text, re.M)
    if not areas:
        raise ReportError(f"{log}: no design area")
    return int(block.group(2)) - fill_count, float(areas[-1])


def corner_slacks(report):
    text = read_text(report)
    slacks = {}
    for corner in CORNERS:
        for check in CHECKS:
            section = re.search(rf"^corner {corner} {check}\n(.*?)(?=^corner |^constraint check|\Z)",
                                text, re.M | re.S)
            if not section:
                raise ReportError(f"{report}: no {check} section for corner {corner}")
            values = re.findall(r"^\S+\s+(-?[\d.]+)\s*$", section.group(1), re.M)
            if not values:
                raise ReportError(f"{report}: no slack in the {check} section of corner {corner}")
            slacks[(corner, check)] = min(float(value) for value in values)
    return slacks


def constraint_gaps(report):
    text = read_text(report)
    block = re.search(r"^constraint check\n(.*?)^constraint check end$", text, re.M | re.S)
    if not block:
        raise ReportError(f"{report}: no constraint check section")
    gaps = []
    for line in block.group(1).splitlines():
        line = line.strip()
        # The clock has no input delay
        if not line or line == "clk":
            continue
        gaps.append(line)
    return gaps


def reset_checks(report):
    text = read_text(report)
    block = re.search(r"^reset check\n(.*?)^reset check end$", text, re.M | re.S)
    if not block:
        raise ReportError(f"{report}: no reset check section")
    pins = re.search(r"^reset pins (\d+)$", block.group(1), re.M)
    if not pins:
        raise ReportError(f"{report}: no reset pin count")
    checks = {}
    for corner in CORNERS:
        for check in RESET_CHECKS:
            match = re.search(rf"^corner {corner} {check} checked (\d+) worst (-?[\d.]+|none)$",
                              block.group(1), re.M)
            if not match:
                raise ReportError(f"{report}: no {check} line for corner {corner}")
            worst = None if match.group(2) == "none" else float(match.group(2))
            checks[(corner, check)] = (int(match.group(1)), worst)
    return int(pins.group(1)), checks


def count_line(report, label):
    text = read_text(report)
    match = re.search(rf"^{label} (\d+)$", text, re.M)
    if not match:
        raise ReportError(f"{report}: no '{label}' line")
    return int(match.group(1))


def drc_count(metrics):
    text = read_text(metrics)
    try:
        data = json.loads(text)
    except json.JSONDecodeError as error:
        raise ReportError(f"{metrics}: not JSON ({error})")
    key = "detailedroute__route__drc_errors"
    if key not in data:
        raise ReportError(f"{metrics}: no {key}")
    return int(data[key])


def layout_figures(work, unit):
    base = Path("asap7") / unit / "base"
    reports = work / "reports" / base
    logs = work / "logs" / base
    layout_report = reports / "6_layout.rpt"
    cells, area = cell_usage(logs / "6_report.log")
    figures = {
        "cells": cells,
        "area": area,
        "slacks": corner_slacks(layout_report),
        "gaps": constraint_gaps(layout_report),
        "reset": reset_checks(layout_report),
        "unrouted": count_line(layout_report, "unrouted nets"),
        "wiring": count_line(layout_report, "wiring faults"),
        "drc": drc_count(logs / "5_2_route.json"),
    }
    commit_file = work / f"{unit}.commit"
    figures["commit"] = read_text(commit_file).strip() if commit_file.is_file() else "unknown"
    misses = [f"{corner} {check} slack {value:.1f} ps"
              for (corner, check), value in figures["slacks"].items() if value < 0]
    reset_pins, reset = figures["reset"]
    for (corner, check), (checked, worst) in reset.items():
        if checked < reset_pins:
            misses.append(f"{corner} {check} checked at {checked} of {reset_pins} reset pins")
        if worst is not None and worst < 0:
            misses.append(f"{corner} {check} slack {worst:.1f} ps")
    if figures["drc"]:
        misses.append(f"{figures['drc']} router DRC violations")
    if figures["unrouted"]:
        misses.append(f"{figures['unrouted']} unrouted nets")
    if figures["wiring"]:
        misses.append(f"{figures['wiring']} wiring faults")
    if figures["gaps"]:
        misses.append("untimed ports or pins: " + "; ".join(figures["gaps"][:3]))
    figures["misses"] = misses
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path, help="WORK_HOME of the layout flow")
    parser.add_argument("--synth", required=True, type=Path, help="folder of the unit syntheses")
    parser.add_argument("--units", required=True, nargs="+", help="units synthesized on their own")
    parser.add_argument("--layouts", required=True, nargs="+", help="modules laid out")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    lines = ["| unit | cells | area (µm²) |", "|---|---:|---:|"]
    try:
        for unit in args.units:
            cells, area = synthesis_figures(args.synth, unit)
            print(f"layout table: synthesis of {unit}: {cells} cells, {area:.0f} µm²")
            lines.append(f"| {unit} | {cells:,} | {area:,.0f} |")

        lines += ["", "| module | cells | area (µm²) | WC setup | WC hold | BC setup | BC hold "
                      "| reset pins | WC recovery | WC removal | BC recovery | BC removal "
                      "| DRC | unrouted | met | commit |",
                  "|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---|"]
        missed = []
        for unit in args.layouts:
            figures = layout_figures(args.work, unit)
            slacks = figures["slacks"]
            reset_pins, reset = figures["reset"]
            met = "yes" if not figures["misses"] else "no"
            print(f"layout table: {unit}: {met}" +
                  ("" if not figures["misses"] else ", " + ", ".join(figures["misses"])))
            if figures["misses"]:
                missed.append(unit)
            lines.append(
                f"| {unit} | {figures['cells']:,} | {figures['area']:,.0f} | "
                + " | ".join(f"{slacks[(corner, check)]:.1f}" for corner in CORNERS for check in CHECKS)
                + f" | {reset_pins:,} | "
                + " | ".join("none" if reset[(corner, check)][1] is None else f"{reset[(corner, check)][1]:.1f}"
                             for corner in CORNERS for check in RESET_CHECKS)
                + f" | {figures['drc']} | {figures['unrouted']} | {met} | {figures['commit']} |")
    except ReportError as error:
        print(f"layout table: FAILED, {error}")
        return 2

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    print(f"layout table: written to {args.out}")
    if missed:
        print(f"layout table: {len(missed)} layouts miss a criterion: {' '.join(missed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
