#!/usr/bin/env python3
# Twist filter accuracy over generated drives

import argparse
import math
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import drive, kf, kf_float  # noqa: E402

NAMES = ("vx", "vy", "vz", "yaw rate", "pitch rate")
UNITS = ("m/s", "m/s", "m/s", "deg/s", "deg/s")
TARGETS = (0.002, 0.002, 0.002, 0.01, 0.01)
TRUTH_STATES = (0, 1, 3)


def read_records(path):
    """Records from a file of 32-bit hex words, 16 a record, in write order."""
    words = [int(line, 16) for line in Path(path).read_text().split()]
    if len(words) % 16:
        raise ValueError(f"{path}: {len(words)} words is not a whole number of records")
    return [(None, words[i:i + 16]) for i in range(0, len(words), 16)]


def state_words(words):
    """Twist of a record in m/s and deg/s, or None without state words."""
    flags = words[1]
    if flags & (kf.LATE_FLAG | kf.UNINIT):
        return None
    return np.array([kf.signed(word, 32) for word in words[2:7]]) / 1024.0


def float_figures(options, rtl=None):
    """Worst and 99th-percentile record error against the float64 filter."""
    scene = drive.Drive(options)
    events = scene.events(kf.default_settings())
    began = time.time()
    result = kf.run(events)
    records = read_records(rtl) if rtl else result.records
    print(f"  model run {time.time() - began:.0f} s, {len(records)} records, counters "
          + " ".join(f"{name}={value}" for name, value in zip(kf.COUNTER_NAMES, result.counters) if value),
          flush=True)
    reference = kf_float.run(events)
    if len(records) != len(reference):
        print(f"FAIL record count {len(records)} against {len(reference)} of the float64 filter")
        return False
    errors = []
    mismatched = 0
    for (_, words), expected in zip(records, reference):
        flags = words[1] & 0x47
        wanted = ((1 if expected["applied"] else 0) | (2 if expected["rejected"] else 0)
                  | (4 if expected["init"] else 0) | (0x40 if expected["late"] else 0))
        if flags != wanted:
            mismatched += 1
            continue
        twist = state_words(words)
        if twist is not None and expected["twist"] is not None:
            errors.append(np.abs(twist - expected["twist"]))
    errors = np.array(errors)

    # Internal velocity sums against float64, for information
    internal = [0.0, 0.0, 0.0]
    if not rtl:
        by_time = {entry["frame_time"]: entry for entry in reference if entry["twist"] is not None}
        for frame_time, anchor in result.anchors:
            if frame_time in by_time:
                for k in range(3):
                    internal[k] = max(internal[k], abs(anchor.V[k] / 2.0 ** 32 - by_time[frame_time]["twist"][k]))

    passed = mismatched == 0 and len(errors) > 0
    print(f"  {len(errors)} records compared, {mismatched} with other flags than the float64 filter")
    for k in range(5):
        worst = errors[:, k].max() if len(errors) else math.inf
        p99 = np.percentile(errors[:, k], 99) if len(errors) else math.inf
        verdict = "PASS" if worst <= TARGETS[k] else "FAIL"
        passed &= worst <= TARGETS[k]
        print(f"{verdict} record {NAMES[k]} against float64: worst {worst * 1000:.3f} m{UNITS[k]}, "
              f"99th percentile {p99 * 1000:.3f} m{UNITS[k]} (target {TARGETS[k] * 1000:g} m{UNITS[k]})")
    if not rtl:
        print("  velocity sums against float64 before rounding to the record: worst "
              + ", ".join(f"{NAMES[k]} {internal[k] * 1e6:.2f} um/s" for k in range(3)))
    return passed


def twist_errors(scene, records):
    """(state, error) pairs of the filter records and of the radar twist against truth.

    A frame counts when its record has state words, it is not a repeated or
    late frame of the drive, and the radar measured the state (TWIST_VALID
    set, the state not at its fallback).
    """
    by_time = {frame["frame_time"]: frame for frame in scene.frames}
    filtered = []
    radar = []
    for _, words in records:
        frame = by_time.get(words[0])
        twist = state_words(words)
        if frame is None or twist is None or frame["kind"] != "normal":
            continue
        fallback = (frame["meas"]["status"] >> 16) & 0x1F
        for k in TRUTH_STATES:
            if not fallback >> k & 1 and frame["meas"]["status"] & 1:
                filtered.append((k, twist[k] - frame["truth"][k]))
                radar.append((k, frame["radar"][k] - frame["truth"][k]))
    return filtered, radar


def rms_table(filtered, radar, prefix=""):
    """Print the RMS errors and return whether the filter beats the radar twist in every state."""
    passed = True
    for k in TRUTH_STATES:
        mine = np.array([value for state, value in filtered if state == k])
        theirs = np.array([value for state, value in radar if state == k])
        if not len(mine):
            print(f"FAIL {prefix}{NAMES[k]}: no frame to compare")
            passed = False
            continue
        rms_filter = math.sqrt(np.mean(mine ** 2))
        rms_radar = math.sqrt(np.mean(theirs ** 2))
        verdict = "PASS" if rms_filter < rms_radar else "FAIL"
        passed &= rms_filter < rms_radar
        print(f"{verdict} {prefix}{NAMES[k]} RMS error against truth: filter {rms_filter * 1000:.2f} m{UNITS[k]}, "
              f"radar twist {rms_radar * 1000:.2f} m{UNITS[k]} over {len(mine)} frames", flush=True)
    return passed


def drive_errors(args):
    """Filter and radar errors against truth over one drive."""
    options, rtl = args
    scene = drive.Drive(options)
    result = kf.run(scene.events(kf.default_settings()))
    records = read_records(rtl) if rtl else result.records
    filtered, radar = twist_errors(scene, records)
    return filtered, radar, result.counters


def truth_figures(base_options, count, jobs, rtl_dirs=None):
    work = []
    for index in range(count):
        options = drive.DriveOptions(**dict(base_options, seed=base_options["seed"] + index))
        work.append((options, rtl_dirs[index] if rtl_dirs else None))
    if jobs > 1:
        with Pool(jobs) as pool:
            outcomes = pool.map(drive_errors, work)
    else:
        outcomes = [drive_errors(item) for item in work]
    filtered = [pair for outcome in outcomes for pair in outcome[0]]
    radar = [pair for outcome in outcomes for pair in outcome[1]]
    rejections = sum(outcome[2][kf.REJECT] for outcome in outcomes)
    updates = sum(outcome[2][kf.UPDATES] for outcome in outcomes)
    print(f"  {count} drives, {updates} updates, {rejections} gate rejections")
    return rms_table(filtered, radar)


def main():
    parser = argparse.ArgumentParser(description="Twist filter figures against float64 and against truth")
    parser.add_argument("--short", action="store_true", help="a few seconds of drive, for CI")
    parser.add_argument("--drives", type=int, default=6, help="drives for the RMS figures")
    parser.add_argument("--duration", type=float, default=30.0, help="length of each RMS drive, s")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--geometry", default="corner4", choices=sorted(drive.GEOMETRIES))
    parser.add_argument("--rtl", help="run folder with records.hex of the float64 drive and "
                                      "records_<n>.hex of each RMS drive, as written by kf.write_hex")
    args = parser.parse_args()

    began = time.time()
    if args.short:
        float_options = drive.DriveOptions(seed=101, duration=6.0, outages=[(2.0, 2.0, "none")])
        truth_options = {"seed": 201, "duration": 6.0, "geometry": args.geometry}
        count = 1
    else:
        float_options = drive.DriveOptions(seed=101, duration=60.0, outages=[(15.0, 30.0, "none")])
        truth_options = {"seed": 201, "duration": args.duration, "geometry": args.geometry}
        count = args.drives
    rtl = Path(args.rtl) if args.rtl else None
    rtl_dirs = [rtl / f"records_{index}.hex" for index in range(count)] if rtl else None

    outage = float_options.outages[0]
    print(f"Records against the float64 filter: {float_options.duration:g} s drive, seed {float_options.seed}, "
          f"radar outage of {outage[1]:g} s from {outage[0]:g} s", flush=True)
    passed = float_figures(float_options, rtl / "records.hex" if rtl else None)

    print(f"Filter and radar twist against truth: {count} drives of {truth_options['duration']:g} s, "
          f"{truth_options['geometry']}, seeds from {truth_options['seed']}", flush=True)
    passed &= truth_figures(truth_options, count, args.jobs, rtl_dirs)

    print(f"kf_accuracy: {'PASS' if passed else 'FAIL'} in {time.time() - began:.0f} s")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
