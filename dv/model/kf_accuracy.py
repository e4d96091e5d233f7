#!/usr/bin/env python3
# Twist filter accuracy over generated drives

import argparse
import math
import subprocess
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import drive, kf, kf_float  # noqa: E402

PLAYER_TOP = "hem_kf_drive_tb"
PLAYER_FILES = ROOT / "dv" / "unit" / "kf" / "kf_drive.f"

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
    result = None
    if rtl:
        records = read_records(rtl)
        print(f"  {len(records)} records of the RTL from {rtl}", flush=True)
    else:
        began = time.time()
        result = kf.run(events)
        records = result.records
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
    if result is not None:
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
    if result is not None:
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
    expect = Path(rtl).parent / "expect.txt" if rtl else None
    if expect and expect.is_file():
        counters = [int(value) for value in expect.read_text().split("\n")[1].split()]
    else:
        result = kf.run(scene.events(kf.default_settings()))
        counters = result.counters
    records = read_records(rtl) if rtl else result.records
    filtered, radar = twist_errors(scene, records)
    return filtered, radar, counters


def play_drive(args):
    """Model records and stimulus of one drive, then the RTL through the drive player.

    Returns (name, passed, summary lines). The player compares every record
    word and counter with the model and writes records.hex.
    """
    name, options, folder = args
    sys.path.insert(0, str(ROOT / "dv" / "unit" / "kf"))
    import kf_drive
    import run_tests

    began = time.time()
    folder.mkdir(parents=True, exist_ok=True)
    for stale in ("records.hex", "sim.log"):
        (folder / stale).unlink(missing_ok=True)
    result = kf_drive.write_drive(folder, options)
    modelled = time.time() - began
    files = run_tests.flatten_filelist(str(PLAYER_FILES.relative_to(ROOT)), [])
    (folder / "files.f").write_text("\n".join(files) + "\n")
    with open(folder / "sim.log", "w") as log:
        status = subprocess.run([str(ROOT / "tools" / "sim"), "--top", PLAYER_TOP, "--files", "files.f",
                                 "--seed", "1"], cwd=folder, stdout=log, stderr=subprocess.STDOUT).returncode
    lines = (folder / "sim.log").read_text().splitlines()
    passed = status == 0 and any(line.strip() == "TEST PASSED" for line in lines) \
        and (folder / "records.hex").is_file()
    summary = [line for line in lines if line.startswith(("kf_drive: ", "MISMATCH", "TEST"))
               and " events at cycle " not in line][:12]
    summary.append(f"model {modelled:.0f} s and {len(result.records)} records, RTL run {time.time() - began - modelled:.0f} s")
    return name, passed, summary


def rtl_runs(float_options, truth_list, jobs, out):
    """Play every drive through the RTL; returns (all passed, {name: records path})."""
    work = [("float", float_options, out / "float")]
    work += [(f"truth_{index}", options, out / f"truth_{index}") for index, options in enumerate(truth_list)]
    print(f"RTL runs: {len(work)} drives through {PLAYER_TOP} in {out}, {jobs} at a time", flush=True)
    passed = True
    paths = {}
    with Pool(jobs) as pool:
        for name, ok, summary in pool.imap(play_drive, work):
            print(f"{'PASS' if ok else 'FAIL'} RTL records of drive {name} bit-identical to the model", flush=True)
            for line in summary:
                print(f"  {line}", flush=True)
            passed &= ok
            paths[name] = out / name / "records.hex"
    return passed, paths


def truth_figures(option_list, jobs, rtl_dirs=None):
    count = len(option_list)
    work = [(options, rtl_dirs[index] if rtl_dirs else None) for index, options in enumerate(option_list)]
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


def drive_set(short, drives=6, duration=30.0, geometry="corner4"):
    """(float64 drive options, [options of each RMS drive]) of the figure run."""
    if short:
        float_options = drive.DriveOptions(seed=101, duration=6.0, outages=[(2.0, 2.0, "none")])
        truth = {"seed": 201, "duration": 6.0, "geometry": geometry}
        count = 1
    else:
        float_options = drive.DriveOptions(seed=101, duration=60.0, outages=[(15.0, 30.0, "none")])
        truth = {"seed": 201, "duration": duration, "geometry": geometry}
        count = drives
    truth_options = [drive.DriveOptions(**dict(truth, seed=truth["seed"] + index)) for index in range(count)]
    return float_options, truth_options


def main():
    parser = argparse.ArgumentParser(description="Twist filter figures against float64 and against truth")
    parser.add_argument("--short", action="store_true", help="a few seconds of drive, for CI")
    parser.add_argument("--drives", type=int, default=6, help="drives for the RMS figures")
    parser.add_argument("--duration", type=float, default=30.0, help="length of each RMS drive, s")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--geometry", default="corner4", choices=sorted(drive.GEOMETRIES))
    parser.add_argument("--model", action="store_true", help="figures of the model alone, without the RTL")
    parser.add_argument("--out", default=str(ROOT / "build" / "kf_accuracy"), help="run folder of the RTL")
    parser.add_argument("--rtl", help="folder with records.hex of the float64 drive and records_<n>.hex of "
                                      "each RMS drive, as written by kf.write_hex, instead of an RTL run")
    args = parser.parse_args()

    began = time.time()
    float_options, truth_list = drive_set(args.short, args.drives, args.duration, args.geometry)
    count = len(truth_list)
    passed = True
    if args.rtl:
        rtl = Path(args.rtl)
        float_path = rtl / "records.hex"
        truth_paths = [rtl / f"records_{index}.hex" for index in range(count)]
    elif args.model:
        float_path, truth_paths = None, None
    else:
        passed, paths = rtl_runs(float_options, truth_list, args.jobs, Path(args.out))
        float_path = paths["float"]
        truth_paths = [paths[f"truth_{index}"] for index in range(count)]
    source = "model" if float_path is None else "RTL"

    outage = float_options.outages[0]
    print(f"{source} records against the float64 filter: {float_options.duration:g} s drive, seed "
          f"{float_options.seed}, radar outage of {outage[1]:g} s from {outage[0]:g} s", flush=True)
    passed &= float_figures(float_options, float_path)

    first = truth_list[0]
    print(f"{source} filter and radar twist against truth: {count} drives of {first.duration:g} s, "
          f"{first.geometry}, seeds from {first.seed}", flush=True)
    passed &= truth_figures(truth_list, args.jobs, truth_paths)

    print(f"kf_accuracy: {'PASS' if passed else 'FAIL'} in {time.time() - began:.0f} s")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
