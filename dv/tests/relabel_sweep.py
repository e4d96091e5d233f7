#!/usr/bin/env python3
"""Truck, turned-mount and narrow-curve sweeps of the relabel passes and the coupled yaw-rate hold."""

import argparse
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import prep_frame  # noqa: E402
from model import hem_model  # noqa: E402

KNOWN_FILE = ROOT / "dv" / "tests" / "known_failures.txt"
KNOWN_PREFIX = "relabel_sweep:"

# Expectations of the sweeps
VX_LIMIT = 0.02
VY_LIMIT = 0.1
TRUCK_SENSOR = 2

# Scene classes as (name, count, first seed)
TRUCK_CLASSES = (("truck_exact_2d", 60, 10000), ("truck_exact_3d", 60, 11000), ("truck_60_off", 60, 12000),
                 ("truck_80_off", 60, 13000))
CURVE_CLASSES = (("curve_2d", 100, 20000), ("curve_3d", 100, 21000))
TURNED_CLASSES = (("turned_2d", 120, 30000), ("turned_3d", 120, 31000))


def truck_options(name, seed):
    """Plusargs of one truck scene: a truck on radar 2 of the corner layout, fit settings at reset."""
    options = {"kind": "truck_alongside", "seed": str(seed)}
    rng = np.random.default_rng([seed, 7])
    if name.startswith("truck_exact"):
        options["mode"] = name[-2:]
        options["vehicle_fraction"] = "0.9:1.0"
    else:
        options["mode"] = "2d" if seed % 2 else "3d"
        options["vehicle_fraction"] = "0.6" if name == "truck_60_off" else "0.8"
        options["prior_error"] = f"{float(rng.uniform(-0.5, 0.5)):.3f}"
    return options


def turned_options(name, seed):
    """Plusargs of one turned-mount scene: one radar of the corner layout 2 to 8 deg off its MOUNT_YAW either way,
    20 to 40 m/s straight, prior at the true speed, fit settings at reset."""
    rng = np.random.default_rng([seed, 13])
    sensor = int(rng.integers(0, 6))
    error = float(rng.uniform(2.0, 8.0)) * (1.0 if rng.random() < 0.5 else -1.0)
    speed = float(rng.uniform(20.0, 40.0))
    return {"kind": "turned_mount", "seed": str(seed), "mode": name[-2:], "speed": f"{speed:.3f}",
            "mount_error": f"{sensor}:{error:.3f}"}


def curve_options(name, seed):
    """Plusargs of one curve scene: two narrow sectors without a prior, 15 to 25 m/s, 4 to 8 deg/s either way."""
    rng = np.random.default_rng([seed, 11])
    speed = float(rng.uniform(15.0, 25.0))
    yaw_rate = float(rng.uniform(4.0, 8.0)) * (1.0 if rng.random() < 0.5 else -1.0)
    options = {"kind": "narrow_corner", "seed": str(seed), "speed": f"{speed:.3f}", "yaw_rate": f"{yaw_rate:.3f}"}
    if name == "curve_3d":
        options.update(mode="3d", vz="0", pitch_rate="0")
    return options


def scenes_of(group):
    """Every scene of a sweep as (class name, seed, plusargs), in a fixed order."""
    items = []
    if group in ("truck", "all"):
        for name, count, first in TRUCK_CLASSES:
            items += [(name, first + index, truck_options(name, first + index)) for index in range(count)]
    if group in ("turned", "all"):
        for name, count, first in TURNED_CLASSES:
            items += [(name, first + index, turned_options(name, first + index)) for index in range(count)]
    if group in ("curve", "all"):
        for name, count, first in CURVE_CLASSES:
            items += [(name, first + index, curve_options(name, first + index)) for index in range(count)]
    return items


def relabel_expected(result, sensor):
    """Whether a sensor belongs to the relabel set by the specification's rule when its own view is not turned:
    usable and left out of the twist, or not usable with the prior kept and a twist from the keep group or
    confirmed by a usable sensor."""
    trails = result.sensors
    flags = trails[sensor]["flags"]
    usable = not flags & hem_model.FLAG_LOW_CONSENSUS
    rejected = bool(flags & hem_model.FLAG_PRIOR_REJECTED)
    members = result.fusion.members
    if usable:
        return sensor not in members
    keep_twist = not any(trails[member]["flags"] & hem_model.FLAG_PRIOR_REJECTED for member in members)
    confirmed = any(trail["prior_confirmed"] and not trail["flags"] & hem_model.FLAG_LOW_CONSENSUS
                    for trail in trails)
    return bool(members) and not rejected and trails[sensor]["H"] > 0 and (keep_twist or confirmed)


def turned_checks(scene, result):
    """The misaligned radar's relabel set bit and labels. Its view is turned by at most 8 deg with the true
    magnitude, so the vote's leaving it out does not relabel it, and it is relabeled, against its overall best,
    only when it is not usable with the prior kept. Its labels are judged when it is out of the twist."""
    status = result.ego_words[7]
    sensor = scene.meta["params"]["mount_error"][0][0]
    flags = result.sensors[sensor]["flags"]
    usable = not flags & hem_model.FLAG_LOW_CONSENSUS
    rejected = bool(flags & hem_model.FLAG_PRIOR_REJECTED)
    in_twist = sensor in result.fusion.members
    role = "twist" if in_twist else ("left_out" if usable else ("low_kept" if not rejected else "low_rejected"))
    expected = (1 << sensor) if not usable and relabel_expected(result, sensor) else 0
    out = (status >> 24) & 0x3F
    checks = [("out", out == expected, f"TWIST_STATUS bits 29:24 = 0x{out:02x}, expected 0x{expected:02x}, "
               f"sensor {sensor} flags 0x{flags:02x} ({role})")]
    if not in_twist:
        right, judged = prep_frame.label_truth(scene, result, sensor)
        share = right / judged if judged else 0.0
        checks.append((f"labels_{role}", judged > 0 and share >= prep_frame.LABEL_TRUTH_SHARE,
                       f"{right} of {judged} judged labels of sensor {sensor} right ({100 * share:.1f} %), "
                       f"sensor flags 0x{flags:02x}"))
    return checks


def checks_of(name, scene, result):
    """(check, passed, detail) of one scene against the expectations of its class."""
    ego = result.ego_words
    status = ego[7]
    checks = []
    if name.startswith("curve"):
        passed, text = prep_frame.outcome_verdict(scene, result, f"vy:{VY_LIMIT}")
        return [("vy", bool(passed), text)]
    if name.startswith("turned"):
        return turned_checks(scene, result)
    vx = prep_frame.signed32(ego[2]) / 1024.0
    error = vx - scene.truth["speed"]
    checks.append(("vx", abs(error) <= VX_LIMIT, f"VX {1000 * error:+.1f} mm/s from the truth"))
    flags = result.sensors[TRUCK_SENSOR]["flags"]
    rejected = bool(flags & hem_model.FLAG_PRIOR_REJECTED)
    out = (status >> 24) & 0x3F
    if name.startswith("truck_exact"):
        count = (status >> 12) & 7
        checks.append(("twist_count", count == 5, f"TWIST_STATUS bits 14:12 = {count}"))
        checks.append(("out", out == 1 << TRUCK_SENSOR, f"TWIST_STATUS bits 29:24 = 0x{out:02x}"))
        checks.append(("rejected", rejected, f"sensor flags 0x{flags:02x}"))
    else:
        expected = (1 << TRUCK_SENSOR) if relabel_expected(result, TRUCK_SENSOR) else 0
        checks.append(("out", out == expected, f"TWIST_STATUS bits 29:24 = 0x{out:02x}, expected 0x{expected:02x}, "
                       f"sensor flags 0x{flags:02x}"))
    right, judged = prep_frame.label_truth(scene, result, TRUCK_SENSOR)
    share = right / judged if judged else 0.0
    checks.append(("labels", judged > 0 and share >= prep_frame.LABEL_TRUTH_SHARE,
                   f"{right} of {judged} judged labels of sensor {TRUCK_SENSOR} right ({100 * share:.1f} %), "
                   f"sensor flags 0x{flags:02x}"))
    return checks


def run_job(item):
    name, seed, options = item
    scene = prep_frame.scene_of(options)
    result = hem_model.run_frame(scene.regs, scene.mem)
    return name, seed, options, checks_of(name, scene, result)


def known_failures():
    """Class figures listed as known failures, as 'CLASS:CHECK' -> reason."""
    known = {}
    if KNOWN_FILE.exists():
        for line in KNOWN_FILE.read_text().splitlines():
            words = line.split("#", 1)[0].split(None, 1)
            if words and words[0].startswith(KNOWN_PREFIX):
                known[words[0][len(KNOWN_PREFIX):]] = words[1] if len(words) > 1 else ""
    return known


def main():
    parser = argparse.ArgumentParser(description="Count the scenes of the relabel and curve sweeps that break "
                                     "their expectations, class by class, through the reference model")
    parser.add_argument("--group", choices=("truck", "turned", "curve", "all"), default="all")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    began = time.time()
    items = scenes_of(args.group)
    print(f"relabel_sweep: {len(items)} scenes, {args.jobs} at a time", flush=True)
    failures = {}
    applied = {}
    with Pool(args.jobs) as pool:
        for name, seed, options, checks in pool.imap(run_job, items, chunksize=4):
            for check, passed, detail in checks:
                failures.setdefault((name, check), [])
                applied[(name, check)] = applied.get((name, check), 0) + 1
                if not passed:
                    failures[(name, check)].append(seed)
                    extra = " ".join(f"+{key}={value}" for key, value in options.items() if key not in ("kind", "seed"))
                    print(f"  {name} seed {seed} ({options['kind']} {extra}): {check} broken, {detail}", flush=True)

    # One figure per class and check: every scene of the class that the check applies to meets it
    known = known_failures()
    passed = failed = expected = 0
    for (name, check), seeds in failures.items():
        key = f"{name}:{check}"
        text = f"{name} {check}: {len(seeds)} of {applied[(name, check)]} scenes break it"
        if seeds and key in known:
            print(f"KNOWN {text} (known failure {KNOWN_PREFIX}{key})", flush=True)
            expected += 1
        elif seeds:
            print(f"FAIL  {text}, seeds {' '.join(str(seed) for seed in seeds[:12])}", flush=True)
            failed += 1
        else:
            print(f"PASS  {text}", flush=True)
            passed += 1
    for key in sorted(set(known) - {f"{name}:{check}" for name, check in failures}):
        if args.group == "all":
            print(f"relabel_sweep: known failure {KNOWN_PREFIX}{key} names no figure", flush=True)
    print(f"relabel_sweep: {time.time() - began:.0f} s, {expected} known failures")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
