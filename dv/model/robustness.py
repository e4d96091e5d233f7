#!/usr/bin/env python3
# Reference model robustness run

import argparse
import math
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import float_ref, hem_model, scenes  # noqa: E402
from model.registers import Config  # noqa: E402

SPEED_LIMIT = 0.05
SPEED_TARGET = 0.99
LABEL_TARGET = 0.98
VELOCITY_SCALE = 1.0 / 2048


def run_scene(job):
    """Statistics of one scene as a plain dict."""
    kind, seed, noise, outliers = job
    prior = bool(seed % 2)
    scene = scenes.generate(kind, seed, noise=noise, outlier_fraction=outliers, prior=prior,
                            prior_error=0.2 if prior else 0.0, gate_fraction=0.03)
    cfg = Config(scene.regs)
    result = hem_model.run_frame(scene.regs, scene.mem)
    sigma = scene.truth["sigma"]
    stats = {"seed": seed, "sensor_errors": [], "vector_errors": [], "float_errors": [],
             "labels_checked": 0, "labels_correct": 0, "first_wrong": None, "fits": 0, "low": 0}

    for sensor, trail in enumerate(result.sensors):
        truth = scene.truth["sensors"][sensor]
        if trail["fail"]:
            continue
        stats["fits"] += 1
        if trail["flags"] & hem_model.FLAG_LOW_CONSENSUS:
            stats["low"] += 1

        # Winner against ground truth
        winner = np.array(trail["winner"], dtype=np.float64) * VELOCITY_SCALE
        true_velocity = np.array(truth["velocity"])
        if trail["mode"] == 2:
            true_velocity = true_velocity.copy()
            true_velocity[2] = 0.0
        stats["sensor_errors"].append(abs(float(np.linalg.norm(winner)) - float(np.linalg.norm(true_velocity))))
        stats["vector_errors"].append(float(np.linalg.norm(winner - true_velocity)))

        # Winner against the float64 solve over its inliers
        records = [scene.mem.read_beat(scene.meta["list_addr"][sensor] + 16 * i) for i in range(truth["count"])]
        entries, _, _, _ = hem_model.ingest_list(records, cfg, sensor)
        period = hem_model.wrap_constants(cfg.vunamb[sensor])[0]
        reference = float_ref.winner_reference(trail, entries, cfg, sensor, cfg.unfold, period)
        if reference is not None:
            stats["float_errors"].append(float(np.max(np.abs(winner - reference))))

        # Labels near or far from the stationary curve
        for index, detection in enumerate(truth["detections"]):
            if detection["gate"] is not None:
                continue
            distance = abs(detection["measured_doppler"] - detection["stationary_doppler"]) / sigma
            if 1.0 < distance <= 4.0:
                continue
            expected = hem_model.CLASS_STATIONARY if distance <= 1.0 else hem_model.CLASS_MOVING
            got = result.labels[sensor][index] & 3
            stats["labels_checked"] += 1
            if got == expected:
                stats["labels_correct"] += 1
            elif stats["first_wrong"] is None:
                stats["first_wrong"] = f"sensor {sensor} label {index} CLASS expected {expected} got {got}"
    stats["scene_error"] = max(stats["sensor_errors"]) if stats["sensor_errors"] else math.inf
    return stats


def percentile(values, fraction):
    if not values:
        return float("nan")
    return float(np.quantile(np.array(values), fraction))


def main():
    parser = argparse.ArgumentParser(description="Accuracy and label statistics of the reference model")
    parser.add_argument("--count", type=int, default=500)
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--kind", default="movers")
    parser.add_argument("--noise", type=float, default=0.05)
    parser.add_argument("--outliers", type=float, default=0.4)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    jobs = [(args.kind, args.seed + i, args.noise, args.outliers) for i in range(args.count)]
    print(f"robustness: {args.count} '{args.kind}' scenes, noise {args.noise} m/s, "
          f"outliers {args.outliers:.0%}", flush=True)
    results = []
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for done, stats in enumerate(pool.map(run_scene, jobs, chunksize=4), start=1):
            results.append(stats)
            if done % 50 == 0 or done == len(jobs):
                print(f"  {done}/{len(jobs)} scenes", flush=True)

    # Speed of every sensor winner
    scene_errors = [s["scene_error"] for s in results]
    sensor_errors = [e for s in results for e in s["sensor_errors"]]
    vector_errors = [e for s in results for e in s["vector_errors"]]
    float_errors = [e for s in results for e in s["float_errors"]]
    scene_fraction = sum(e <= SPEED_LIMIT for e in scene_errors) / max(1, len(scene_errors))
    sensor_fraction = sum(e <= SPEED_LIMIT for e in sensor_errors) / max(1, len(sensor_errors))
    checked = sum(s["labels_checked"] for s in results)
    correct = sum(s["labels_correct"] for s in results)
    label_fraction = correct / checked if checked else 0.0
    low = sum(s["low"] for s in results)
    fits = sum(s["fits"] for s in results)

    print()
    print(f"{'measure':48s} {'value':>12s} {'target':>10s}  result")
    rows = [
        ("scenes with every winner speed within 0.05 m/s", f"{scene_fraction:.2%}", f"{SPEED_TARGET:.0%}",
         scene_fraction >= SPEED_TARGET),
        ("labels correct (within 1 sigma or beyond 4 sigma)", f"{label_fraction:.2%}", f"{LABEL_TARGET:.0%}",
         label_fraction >= LABEL_TARGET),
    ]
    for name, value, target, ok in rows:
        print(f"{name:48s} {value:>12s} {target:>10s}  {'met' if ok else 'MISSED'}")
    info = [
        ("sensor winners with speed within 0.05 m/s", f"{sensor_fraction:.2%}"),
        ("winner speed error p50 / p99 (m/s)",
         f"{percentile(sensor_errors, 0.5):.4f} / {percentile(sensor_errors, 0.99):.4f}"),
        ("winner vector error p50 / p99 (m/s)",
         f"{percentile(vector_errors, 0.5):.4f} / {percentile(vector_errors, 0.99):.4f}"),
        ("winner vs float64 inlier solve p50 / p99 (m/s)",
         f"{percentile(float_errors, 0.5):.4f} / {percentile(float_errors, 0.99):.4f}"),
        ("low-consensus sensor fits", f"{low} of {fits}"),
        ("labels checked", f"{checked}"),
    ]
    for name, value in info:
        print(f"{name:48s} {value:>12s} {'info':>10s}")

    worst = sorted(results, key=lambda s: -s["scene_error"])[:5]
    print()
    print("largest scene errors:")
    for stats in worst:
        print(f"  kind {args.kind} seed {stats['seed']}: {stats['scene_error']:.4f} m/s"
              + (f", {stats['first_wrong']}" if stats["first_wrong"] else ""))
    missed = [name for name, _, _, ok in rows if not ok]
    print(f"{len(rows) - len(missed)} passed, {len(missed)} failed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
