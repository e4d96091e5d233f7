#!/usr/bin/env python3
"""Scorer test vectors with expected results from the reference model."""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import hem_model  # noqa: E402

COS_MAX = (1 << 17) - 1
VEL_LIMIT = (1 << 19) - 1


def signed_bits(value, bits):
    return value & ((1 << bits) - 1)


def random_direction(rng):
    """Unit direction in Q1.17 with a small elevation."""
    azimuth = rng.uniform(-math.pi, math.pi)
    elevation = rng.uniform(-0.3, 0.3)
    u = (math.cos(elevation) * math.cos(azimuth),
         math.cos(elevation) * math.sin(azimuth),
         math.sin(elevation))
    return tuple(max(-COS_MAX - 1, min(COS_MAX, round(c * (1 << 17)))) for c in u)


def make_entries(rng, count, truth, vunamb, unfold):
    """Entries seen from a sensor moving with velocity truth, some movers and some gated."""
    entries = []
    for index in range(count):
        u = random_direction(rng)
        if rng.random() < 0.02:
            u = tuple(rng.choice((-COS_MAX - 1, COS_MAX)) for _ in range(3))
        p = u[0] * truth[0] + u[1] * truth[1] + u[2] * truth[2]
        doppler = round(-p / (1 << 19)) + round(rng.gauss(0, 20))
        if rng.random() < 0.2:
            doppler += rng.randint(-3000, 3000)
        if unfold:
            half = vunamb
            doppler = (doppler + half) % (2 * half) - half
        doppler = max(-32768, min(32767, doppler))
        if rng.random() < 0.01:
            doppler = rng.choice((-32768, 32767))
        gated = rng.random() < 0.15
        weight = 0 if gated else rng.randint(1, 255)
        if rng.random() < 0.02 and not gated:
            weight = 255
        entries.append({"u": u, "doppler": doppler, "weight": weight, "index": index})
    return entries


def entry_word(entry):
    ux, uy, uz = entry["u"]
    word = signed_bits(ux, 18)
    word |= signed_bits(uy, 18) << 18
    word |= signed_bits(uz, 18) << 36
    word |= signed_bits(entry["doppler"], 16) << 54
    word |= entry["weight"] << 70
    word |= (1 if entry["weight"] > 0 else 0) << 78
    return word


def clamp_vel(value):
    return max(-VEL_LIMIT - 1, min(VEL_LIMIT, value))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    options = dict(arg[1:].split("=", 1) for arg in args.plusargs if "=" in arg)
    seed = int(options.get("seed", "1"))
    groups = int(options.get("groups", "14"))
    rng = random.Random(seed)

    threshold = rng.choice((16, 128, 400, 2047, (1 << 14) - 1))
    unfold = rng.random() < 0.6
    lines = [f"C {threshold:x} {int(unfold)}"]
    counts = [0, 1, 15, 16, 17, 4096] + [rng.randint(1, 700) for _ in range(groups)]
    rng.shuffle(counts)
    total_batches = 0
    for group, count in enumerate(counts):
        sensor = rng.randint(0, 5)
        vunamb = rng.choice((512, rng.randint(512, 4000), rng.randint(4000, 32767)))
        period, _, recip = hem_model.wrap_constants(vunamb)
        speed = rng.uniform(0, 60) * 2048
        heading = rng.uniform(-math.pi, math.pi)
        truth = (clamp_vel(round(speed * math.cos(heading))),
                 clamp_vel(round(speed * math.sin(heading))),
                 clamp_vel(round(rng.gauss(0, 200))))
        entries = make_entries(rng, count, truth, vunamb, unfold)
        fast = group == 0 or count == 4096
        batches = rng.randint(1, 3) if count > 1000 else rng.randint(2, 8)
        lines.append(f"G {sensor} {count:x} {vunamb:x} {recip:x} {batches:x} {int(fast)}")
        for entry in entries:
            lines.append(f"{entry_word(entry):020x}")
        for _ in range(batches):
            mask = rng.choice((15, 15, 15, 1, 3, 7, rng.randint(1, 15)))
            velocities = []
            for slot in range(4):
                kind = rng.random()
                if kind < 0.5:
                    v = tuple(clamp_vel(c + round(rng.gauss(0, 300))) for c in truth)
                elif kind < 0.9:
                    v = tuple(clamp_vel(round(rng.uniform(-60, 60) * 2048)) for _ in range(3))
                else:
                    v = tuple(rng.choice((-VEL_LIMIT - 1, VEL_LIMIT)) for _ in range(3))
                velocities.append(v)
            active = [velocities[slot] for slot in range(4) if mask >> slot & 1]
            scored = hem_model.score_batch(entries, active, threshold, unfold, period)
            results = []
            for slot in range(4):
                results.append(scored.pop(0) if mask >> slot & 1 else (0, 0))
            vel_text = " ".join(f"{signed_bits(c, 20):x}" for v in velocities for c in v)
            res_text = " ".join(f"{cost:x} {inliers:x}" for cost, inliers in results)
            lines.append(f"B {mask:x} {vel_text} {res_text}")
            total_batches += 1
    lines.append("E")
    Path(args.out, "scorer_vectors.txt").write_text("\n".join(lines) + "\n")
    print(f"scorer_prep: seed {seed}, {len(counts)} lists, {total_batches} batches, T {threshold}, unfold {int(unfold)}")


if __name__ == "__main__":
    main()
