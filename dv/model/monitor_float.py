#!/usr/bin/env python3
# Mount-yaw monitor in float64 against the bit-accurate model

import argparse
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import prep_sequence  # noqa: E402
from model import emf, fusion, hem_model  # noqa: E402
from model import registers as reg  # noqa: E402

BAM = 65536 / (2 * math.pi)
UNIT = 1 << 16
LIST = ROOT / "dv" / "tests" / "lists" / "fusion.list"


def jacobian(fields, sensor):
    x, y, z = (fields[name][sensor] / 1024 for name in ("mount_x", "mount_y", "mount_z"))
    d = math.pi / 180
    return np.array([[1, 0, 0, -y * d, z * d], [0, 1, 0, x * d, 0], [0, 0, 1, 0, -x * d]])


def information(refined):
    info = [emf.to_float(value) for value in refined.info]
    matrix = np.array([[info[0], info[1], info[2]], [info[1], info[3], info[4]], [info[2], info[4], info[5]]])
    return matrix, np.array([emf.to_float(value) for value in refined.infovec])


def solve(fields, sensors, members, fallback):
    """Twist of a set of sensors with the pivots that fail, by Schur complements in state order."""
    matrix = np.zeros((5, 5))
    vector = np.zeros(5)
    vertical = False
    for sensor in members:
        jac = jacobian(fields, sensor)
        info, infovec = information(sensors[sensor])
        matrix += jac.T @ info @ jac
        vector += jac.T @ infovec
        vertical |= info[2, 2] != 0
    held = {2, 4} if not fields["fit3d"] or not vertical else set()
    active = []
    failed = set()
    for k in range(5):
        if k in held:
            continue
        pivot = matrix[k, k]
        if active:
            pivot -= matrix[k, active] @ np.linalg.solve(matrix[np.ix_(active, active)], matrix[active, k])
        if pivot <= 0 or pivot < matrix[k, k] / 1024:
            failed.add(k)
        else:
            active.append(k)
    twist = np.array(fallback, dtype=float)
    fixed = sorted(held | failed)
    if active:
        rhs = vector[active] - matrix[np.ix_(active, fixed)] @ twist[fixed]
        twist[active] = np.linalg.solve(matrix[np.ix_(active, active)], rhs)
    return twist, failed


def yaw_error(fields, sensors, sensor, twist):
    """Error in binary-angle units, or None where the speed or the direction rules it out."""
    predicted = jacobian(fields, sensor)[:2] @ twist
    measured = np.array(sensors[sensor].vel[:2]) / 2048
    floor = fields["min_speed"] / 512
    dot = predicted @ measured
    if predicted @ predicted <= floor * floor or dot <= 0:
        return None
    return (predicted[0] * measured[1] - predicted[1] * measured[0]) / dot * BAM


def prediction(fields, sensors, members, fallback):
    """Twist of the sensors in members when vx, vy and yaw rate pass their pivots, else the prior, else None."""
    if members:
        twist, failed = solve(fields, sensors, members, fallback)
        if not failed & {0, 1, 3}:
            return twist, "others"
    if fields["prior_valid"]:
        return np.array(fallback, dtype=float), "prior"
    return None, "none"


def readout(average):
    return max(-32768, min(32767, math.floor(average / UNIT + 0.5)))


def monitor(fields, sensors, averages):
    """The monitor in float64 from the start averages.

    Returns the candidate averages A(c, s), the source of each chosen
    prediction, the scores, the suspect and the new averages. The suspect is
    None when every average is held.
    """
    usable = [sensor for sensor in range(fields["sensor_count"]) if sensors[sensor].usable]
    prior = fields["prior_valid"]
    if not usable or not prior and len(usable) < 4:
        return {}, {}, {}, None, list(averages)
    flagged = {sensor for sensor in usable if abs(readout(averages[sensor])) > fields["monitor_thr"]}
    fallback = [fields["prior_speed"] / 1024, 0, 0, fields["prior_yaw"] / 1024, 0] if prior else [0] * 5
    weight = 2.0 ** -fields["alpha_shift"]

    def candidate(left_out, sensor):
        members = [other for other in usable if other not in (sensor, left_out) and other not in flagged]
        twist, source = prediction(fields, sensors, members, fallback)
        error = None if twist is None else yaw_error(fields, sensors, sensor, twist)
        if error is None:
            return averages[sensor], source
        return averages[sensor] + (error * UNIT - averages[sensor]) * weight, source

    candidates = {(left_out, sensor): candidate(left_out, sensor)
                  for left_out in usable for sensor in usable if sensor != left_out}
    scores = {left_out: max((abs(value) for (c, _), (value, _) in candidates.items() if c == left_out), default=0)
              for left_out in usable}
    suspect = min(usable, key=lambda left_out: (scores[left_out], left_out))
    candidates[(suspect, suspect)] = candidate(suspect, suspect)
    after = list(averages)
    sources = {}
    for sensor in usable:
        after[sensor], sources[sensor] = candidates[(suspect, sensor)]
    return candidates, sources, scores, suspect, after


def compare_test(name, options):
    """Run the frames of one mount test through the model and the float64 rule. Returns the problems."""
    problems = []
    state = fusion.new_monitor_state()
    chained = None
    worst = 0.0
    for frame, scene, _, _ in prep_sequence.mount_scenes(options):
        cfg = reg.Config(scene.regs)
        fields = hem_model.fusion_fields(cfg)
        start = fusion.commit_monitor(state, fields).averages
        result = hem_model.run_frame(scene.regs, scene.mem, frame_number=frame, monitor_state=state)
        state = result.monitor_state
        fused = result.fusion
        sensors = [trail["refiner"] for trail in result.sensors]
        candidates, sources, scores, suspect, after = monitor(fields, sensors, start)
        chained = monitor(fields, sensors, chained or start)[-1]
        label = f"{name} frame {frame}"

        # Compare every candidate average and the chosen sources
        for sensor, step in fused.monitor.items():
            for left_out, value in step["candidates"].items():
                deviation = abs(value - candidates[(left_out, sensor)][0]) / UNIT
                worst = max(worst, deviation)
                if deviation > 1.01:
                    problems.append(f"{label}: A({left_out}, {sensor}) {value / UNIT:.2f}, float "
                                    f"{candidates[(left_out, sensor)][0] / UNIT:.2f}")
            if step["source"] != sources.get(sensor):
                problems.append(f"{label}: sensor {sensor} predicted from {step['source']}, float "
                                f"{sources.get(sensor)}")
        ranked = sorted(scores.values())
        near_tie = len(ranked) > 1 and ranked[1] - ranked[0] < 2 * UNIT
        if suspect != fused.suspect and not near_tie:
            problems.append(f"{label}: suspect {fused.suspect}, float {suspect}")
        for sensor in fused.usable:
            deviation = abs(state.averages[sensor] - after[sensor]) / UNIT
            worst = max(worst, deviation)
            if deviation > 1.01:
                problems.append(f"{label}: sensor {sensor} average {state.averages[sensor] / UNIT:.2f}, float "
                                f"{after[sensor] / UNIT:.2f}")
            if abs(fused.yaw_err[sensor] - chained[sensor] / UNIT) > 2.5:
                problems.append(f"{label}: sensor {sensor} R_YAW_ERR {fused.yaw_err[sensor]}, float chain "
                                f"{chained[sensor] / UNIT:.2f}")
    print(f"{name}: {frame} frames, averages within {worst:.3f} of float64, "
          f"{'agrees' if not problems else f'{len(problems)} differences'}", flush=True)
    return problems


def mount_tests(path):
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) > 5 and not line.startswith("#") and "+flow=mount" in words:
            plusargs = [word for word in words[5:] if not word.startswith(("+wall=", "+trace_handover"))]
            yield words[1], prep_sequence.parse_plusargs(plusargs)


def main():
    parser = argparse.ArgumentParser(description="Check the model's mount-yaw monitor against a float64 "
                                     "derivation over the frames of the mount tests.")
    parser.add_argument("--list", type=Path, default=LIST, help="test list with flow=mount tests")
    parser.add_argument("--only", action="append", help="test name (repeatable)")
    arguments = parser.parse_args()
    tests = [(name, options) for name, options in mount_tests(arguments.list)
             if not arguments.only or name in arguments.only]
    if not tests:
        print(f"monitor_float: no mount test in {arguments.list}")
        return 1
    problems = []
    for name, options in tests:
        problems += compare_test(name, options)
    for problem in problems:
        print(f"  {problem}")
    print(f"monitor_float: {'PASSED' if not problems else 'FAILED'}, {len(tests)} tests, {len(problems)} differences",
          flush=True)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
