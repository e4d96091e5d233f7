#!/usr/bin/env python3
"""Frames and expected results of the calibration model for the calibration engine test."""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "rtl" / "include"))
sys.path.insert(0, str(ROOT))

import gen_cal_program as gen  # noqa: E402
from dv.model import cal, emf  # noqa: E402


def packed(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def beyond(state, detail, settings):
    """Axes of an update whose estimate lies beyond LIMIT by more than four standard deviations."""
    bound = emf.fmul(emf.fl(settings["limit"], 0), cal.RAD)
    axes = 0
    for j in range(gen.AXES):
        if not (state.observed >> j) & 1:
            continue
        size = cal.magnitude(state.dhat[j])
        excess = emf.fsub(size, bound)
        if emf.gt(size, bound) and emf.gt(emf.fmul(excess, excess),
                                          emf.fmul(cal.SIXTEEN, detail["data_variance"][j])):
            axes |= 1 << j
    return axes


def frame_lines(clear, frame, result, settings):
    """Text of one frame: inputs, expected results and the state after the step."""
    lines = [" ".join(f"{value:x}" for value in (
        clear, frame["sensor_count"], frame["fit3d"], frame["apply"], frame["forget"], frame["sigma"],
        frame["gate"], frame["eps"], frame["var_thr"], frame["alat"], frame["min_speed"], frame["limit"],
        frame["prior_valid"], frame["prior_speed"], frame["prior_yaw"]))]
    for s in range(gen.SENSORS):
        lines.append(" ".join(f"{value:x}" for value in (
            frame["usable"][s], packed(frame["vel"][s], 20), packed(frame["info"][s], 41),
            packed(frame["pred"][s], 41), frame["kind"][s], frame["vert"][s], packed(frame["geom"][s], 20),
            packed(frame["corr"][s], 16))))
    details = {detail["sensor"]: detail for detail in result.details}
    expected = gen.expected_results(result, frame)
    lines.append(f"{len(expected):x}")
    for want in expected:
        s = want["sensor"]
        state = result.unit.sensors[s]
        axes = beyond(state, details[s], settings) if want["updated"] else 0
        lines.append(" ".join(f"{value:x}" for value in (
            s, want["updated"], want["gated"], want["prior_ref"], want["alat_refused"], want["observed"], axes,
            packed(want["target"], 16))))
    for s in range(gen.SENSORS):
        state = result.unit.sensors[s]
        lines.append(" ".join(f"{emf.pack(value):x}" for value in state.lam + state.eta + state.dhat))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    values = dict(arg[1:].split("=", 1) for arg in args.plusargs if arg.startswith("+") and "=" in arg)
    seed = int(values.get("seed", "1"))
    drives = int(values.get("drives", "10"))
    frames = int(values.get("frames", "12"))
    full = "+budget" in args.plusargs
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    print(f"cal_engine_vectors: seed {seed}, {drives} drives of {frames} frames"
          f"{', every sensor updated in 3-D' if full else ''}", flush=True)

    # Drives with the unit reset between them
    rng = random.Random(seed)
    lines = []
    outcomes = {}
    for _ in range(drives):
        sequence = gen.Sequence(rng, emf, cal, full)
        lines.append("D")
        for _ in range(frames):
            clear, frame, result = sequence.next()
            lines.append("F")
            lines += frame_lines(clear, frame, result, sequence.settings)
            for detail in result.details:
                outcomes[detail["outcome"]] = outcomes.get(detail["outcome"], 0) + 1
    lines.append("E")
    (out / "frames.txt").write_text("\n".join(lines) + "\n")
    print("cal_engine_vectors: sensor steps " + ", ".join(f"{name} {count}" for name, count in sorted(outcomes.items())))


if __name__ == "__main__":
    main()
