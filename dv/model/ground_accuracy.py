#!/usr/bin/env python3
# Ground plane accuracy over generated road drives

import argparse
import math
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import cal_accuracy, emf, ground  # noqa: E402
from model import ground_scenes as gs  # noqa: E402
from model import ground_selftest as selftest  # noqa: E402
from model import registers as reg  # noqa: E402

DEG = math.pi / 180.0

# Targets, degrees and metres
ROAD_SLOPE_TARGET = 0.1
ROAD_HEIGHT_TARGET = 0.03
ROAD_SHARE = 0.95
ROAD_FRAMES = 500
PLANE_SLOPE_TARGET = 0.005
PLANE_HEIGHT_TARGET = 0.002
LABEL_SHARE = 0.98
ON_ROAD_SIGMA = 1.0
OFF_ROAD_SIGMA = 4.0
CAL_ERROR_TARGET = 0.1
CORRECT_MOUNT_TARGET = 0.05
HEIGHT_AVERAGE_TARGET = 0.02
CAL_SECONDS = 30.0

# Height noise of a return is its range times the scenes' elevation noise
ELEVATION_NOISE = gs.GroundOptions().el_noise * DEG

# Road drives of each layout: (kind, seed); every drive gives its share of the frames
ROAD_DRIVES = {
    "four": (("loaded", 1), ("loaded_pitched", 2), ("roll_errors", 3), ("level", 4), ("pitched", 5),
             ("braking", 6), ("standstill", 7)),
    "six": (("level", 11), ("pitched", 12), ("braking", 13), ("standstill", 14), ("pitched", 15),
            ("loaded", 16), ("roll_errors", 17)),
}
SHORT_FRAMES = 60
# Calibration drives as (kind, layout, seed): pitch and roll errors up to 2 degrees drawn on fewer than half
# of the radars (kind None), a loaded body with one radar off by 2 degrees in pitch, and a standstill
CAL_DRIVES = ((None, "four", 21), (None, "six", 22), ("loaded_pitched", "four", 23), ("standstill", "six", 24))

KNOWN_PREFIX = "ground_accuracy:"


def ground_settings(calibrate):
    """Registers of every frame: the ground unit and its record at reset settings, the step on when asked."""
    regs = {ground.GND_CTRL: ground.RESETS[ground.GND_CTRL] | 0x1}
    if calibrate:
        regs[reg.CAL_CTRL] = (reg.SHADOW[reg.CAL_CTRL][0] & ~0x7) | 0x3
    return regs


def drive_of(kind, seed, layout, frames):
    return gs.scene(kind, seed, layout=layout, duration=(frames + 1) / gs.FRAME_RATE)


# ---------------------------------------------------------------------------
# Figures of one frame


def road_errors(result, truth):
    """(pitch, roll, height) error of the road plane against the truth, degrees and metres, or None."""
    road = result.ground["fused"]["road"]
    if not road["valid"] or road["determined"] != {"a", "b"}:
        return None
    return (math.degrees(math.atan(emf.to_float(road["a"])) - math.atan(truth["road"][1])),
            math.degrees(math.atan(emf.to_float(road["b"])) - math.atan(truth["road"][2])),
            emf.to_float(road["height"]) - truth["road"][0])


def plane_errors(regs, detections, result):
    """Per valid final plane: (height m, slope a deg, slope b deg) against float64 of the same candidates."""
    errors = []
    for sensor, fit in enumerate(result.ground["fits"]):
        if fit is None or not fit["valid"]:
            continue
        reference = selftest.same_fit(regs, detections, sensor, fit)
        theta = selftest.floats(fit["job2"]["theta"])
        errors.append((abs(theta[0] - reference["h"]), abs(theta[1] - reference["a"]) / DEG,
                       abs(theta[2] - reference["b"]) / DEG))
    return errors


def label_counts(regs, detections, result):
    """(right, scored) GROUND bits of the stationary returns in the window, near the road or far from it."""
    settings = ground.Settings(regs)
    right = scored = 0
    for sensor, radar in enumerate(detections):
        fields = radar["fields"]
        labels = np.array(result.labels.get(sensor, [0] * fields["range"].size), dtype=np.int64)
        bits = (labels >> 2) & 1
        sigma = ELEVATION_NOISE * fields["range"] / 128.0
        window = (fields["range"] >= settings.low) & (fields["range"] <= settings.high)
        stationary = (radar["kind"] != gs.MOVER) & (fields["flags"] == 0) & window
        above = np.abs(radar["above"])
        for group, value in ((above <= ON_ROAD_SIGMA * sigma, 1), (above > OFF_ROAD_SIGMA * sigma, 0)):
            members = group & stationary
            scored += int(np.count_nonzero(members))
            right += int(np.count_nonzero(members & (bits == value)))
    return right, scored


# ---------------------------------------------------------------------------
# Jobs


def run_road(job):
    """Frames of one drive with the ground unit on and the calibration off; the figures of every frame."""
    kind, seed, layout, frames = job
    began = time.time()
    drive = drive_of(kind, seed, layout, frames)
    state = monitor = None
    roads, planes, labels = [], [], [0, 0]
    for number in range(frames):
        regs, mem, truth = drive.frame_input(number)
        detections = drive.frame_detections(number)
        regs.update(ground_settings(False))
        result = ground.run_frame(regs, mem, number + 1, monitor_state=monitor, ground_state=state)
        monitor, state = result.monitor_state, result.ground_state
        roads.append(road_errors(result, truth))
        planes += plane_errors(regs, detections, result)
        right, scored = label_counts(regs, detections, result)
        labels[0] += right
        labels[1] += scored
    return {"job": job, "roads": roads, "planes": planes, "labels": labels, "seconds": time.time() - began,
            "errors": drive.errors}


def run_calibration(job):
    """A drive of CAL_SECONDS with the step and the correction on; corrections and height averages at its end."""
    kind, layout, seed, frames = job
    began = time.time()
    duration = (frames + 1) / gs.FRAME_RATE
    drive = gs.scene(kind, seed, layout=layout, duration=duration) if kind else \
        gs.generate(seed=seed, layout=layout, duration=duration)
    state = monitor = cal_state = None
    result = truth = None
    for number in range(frames):
        regs, mem, truth = drive.frame_input(number)
        regs.update(ground_settings(True))
        result = ground.run_frame(regs, mem, number + 1, monitor_state=monitor, cal_state=cal_state,
                                  ground_state=state)
        monitor, cal_state, state = result.monitor_state, result.cal_state, result.ground_state
    corrections = [[float(value) * 360.0 / 65536.0 for value in sensor.corr] for sensor in
                   cal_state.sensors[:len(drive.layout)]]
    heights = []
    for sensor, radar in enumerate(truth["radars"]):
        average = ground.height_error_word(state.sensors[sensor].average)
        configured = (regs[reg.sensor_reg(reg.MOUNT_Z, sensor)] - regs.get(ground.GROUND_Z, 0)) / 1024.0
        expected = radar["height"] - configured
        heights.append(average / 1024.0 - expected)
    return {"job": job, "errors": drive.errors, "corrections": corrections, "heights": heights,
            "ground_updates": [sensor.ground_updates for sensor in cal_state.sensors[:len(drive.layout)]],
            "seconds": time.time() - began}


# ---------------------------------------------------------------------------
# Checks


def road_checks(layout, outcomes, frames):
    checks = []
    roads = [value for outcome in outcomes for value in outcome["roads"]]
    valid = np.array([value for value in roads if value is not None])
    within = 0
    if valid.size:
        within = int(np.count_nonzero((np.abs(valid[:, 0]) <= ROAD_SLOPE_TARGET)
                                      & (np.abs(valid[:, 1]) <= ROAD_SLOPE_TARGET)
                                      & (np.abs(valid[:, 2]) <= ROAD_HEIGHT_TARGET)))
    share = within / max(1, len(roads))
    worst = np.abs(valid).max(axis=0) if valid.size else (0.0, 0.0, 0.0)
    checks.append((f"{layout}:road_plane", len(roads) >= frames and share >= ROAD_SHARE,
                   f"{within} of {len(roads)} frames ({100 * share:.1f} %) within {ROAD_SLOPE_TARGET} deg and "
                   f"{100 * ROAD_HEIGHT_TARGET:.0f} cm, {len(roads) - len(valid)} without a road plane with both "
                   f"slopes, worst pitch {worst[0]:.3f} roll {worst[1]:.3f} deg height {100 * worst[2]:.1f} cm"))

    planes = np.array([value for outcome in outcomes for value in outcome["planes"]])
    good = int(np.count_nonzero((planes[:, 0] <= PLANE_HEIGHT_TARGET) & (planes[:, 1] <= PLANE_SLOPE_TARGET)
                                & (planes[:, 2] <= PLANE_SLOPE_TARGET))) if planes.size else 0
    checks.append((f"{layout}:planes_float64", planes.size > 0 and good == len(planes),
                   f"{good} of {len(planes)} planes within {PLANE_SLOPE_TARGET} deg and "
                   f"{1000 * PLANE_HEIGHT_TARGET:.0f} mm, worst h {1000 * planes[:, 0].max():.2f} mm, "
                   f"a {planes[:, 1].max():.5f}, b {planes[:, 2].max():.5f} deg" if planes.size else "no plane"))

    right = sum(outcome["labels"][0] for outcome in outcomes)
    scored = sum(outcome["labels"][1] for outcome in outcomes)
    checks.append((f"{layout}:ground_bits", scored > 0 and right >= LABEL_SHARE * scored,
                   f"{right} of {scored} stationary returns in the window ({100 * right / max(1, scored):.2f} %) "
                   f"within {ON_ROAD_SIGMA:.0f} sigma of the road with GROUND or beyond {OFF_ROAD_SIGMA:.0f} sigma "
                   f"without"))
    return checks


def calibration_checks(outcome):
    kind, layout, seed, _ = outcome["job"]
    layout = f"{kind}:{layout}" if kind else layout
    checks = []
    for sensor, (error, correction) in enumerate(zip(outcome["errors"], outcome["corrections"])):
        misaligned = any(error[1:])
        deviation = [correction[axis] - error[axis] for axis in (1, 2)]
        target = CAL_ERROR_TARGET if misaligned else CORRECT_MOUNT_TARGET
        checks.append((f"{layout}:{seed}:{'misaligned' if misaligned else 'correct'}_s{sensor}",
                       max(abs(value) for value in deviation) <= target,
                       f"pitch error {error[1]:+.3f} roll {error[2]:+.3f} deg, correction pitch {correction[1]:+.3f} "
                       f"roll {correction[2]:+.3f} deg, within {target} deg asked, ground updates "
                       f"{outcome['ground_updates'][sensor]}"))
    worst = max(abs(value) for value in outcome["heights"])
    checks.append((f"{layout}:{seed}:height_averages", worst <= HEIGHT_AVERAGE_TARGET,
                   "height averages against the true heights " + " ".join(f"{100 * value:+.1f}" for value in
                                                                           outcome["heights"]) + " cm"))
    return checks


def report(checks, known, counts, short):
    for name, ok, detail in checks:
        key = f"short:{name}" if short else name
        if not ok and key in known:
            print(f"  KNOWN {name}: {detail} (known failure {KNOWN_PREFIX}{key})", flush=True)
            counts["known"] += 1
            continue
        print(f"  {'PASS' if ok else 'FAIL'} {name}: {detail}", flush=True)
        counts["passed" if ok else "failed"] += 1


def main():
    parser = argparse.ArgumentParser(description="Ground plane accuracy over generated road drives")
    parser.add_argument("--short", action="store_true", help=f"{SHORT_FRAMES} frames a layout, no calibration drive")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    began = time.time()
    frames = SHORT_FRAMES if args.short else ROAD_FRAMES
    jobs = []
    for layout, drives in ROAD_DRIVES.items():
        chosen = drives[:2] if args.short else drives
        share = -(-frames // len(chosen))
        jobs += [(kind, seed, layout, share) for kind, seed in chosen]
    print(f"ground_accuracy: {len(jobs)} road drives, {frames} frames a layout, {args.jobs} at a time", flush=True)
    known = cal_accuracy.known_failures(KNOWN_PREFIX)
    counts = {"passed": 0, "failed": 0, "known": 0}
    with Pool(args.jobs) as pool:
        outcomes = []
        for outcome in pool.imap_unordered(run_road, jobs):
            kind, seed, layout, count = outcome["job"]
            print(f"{layout} {kind}:{seed}, {count} frames in {outcome['seconds']:.0f} s, mount errors "
                  f"{[tuple(round(value, 2) for value in error) for error in outcome['errors'] if any(error)]}",
                  flush=True)
            outcomes.append(outcome)
        for layout in ROAD_DRIVES:
            print(f"road, planes and labels, {layout} radars", flush=True)
            report(road_checks(layout, [item for item in outcomes if item["job"][2] == layout], frames), known,
                   counts, args.short)

        if not args.short:
            count = int(round(CAL_SECONDS * gs.FRAME_RATE))
            jobs = [(kind, layout, seed, count) for kind, layout, seed in CAL_DRIVES]
            for outcome in pool.imap_unordered(run_calibration, jobs):
                kind, layout, seed, _ = outcome["job"]
                print(f"calibration, {kind or 'drawn errors'}, {layout} radars, seed {seed}, {count} frames in "
                      f"{outcome['seconds']:.0f} s", flush=True)
                report(calibration_checks(outcome), known, counts, args.short)
    print(f"ground_accuracy: {time.time() - began:.0f} s, {counts['known']} known failures")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 0 if counts["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
