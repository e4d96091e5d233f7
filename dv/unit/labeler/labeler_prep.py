#!/usr/bin/env python3
"""Labeler test vectors with expected labels from the reference model."""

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


def clamp_vel(value):
    return max(-VEL_LIMIT - 1, min(VEL_LIMIT, value))


def random_entry(rng, index, truth, vunamb, unfold):
    azimuth = rng.uniform(-math.pi, math.pi)
    elevation = rng.uniform(-0.3, 0.3)
    u = tuple(max(-COS_MAX - 1, min(COS_MAX, round(c * (1 << 17)))) for c in (
        math.cos(elevation) * math.cos(azimuth),
        math.cos(elevation) * math.sin(azimuth),
        math.sin(elevation)))
    if rng.random() < 0.02:
        u = tuple(rng.choice((-COS_MAX - 1, COS_MAX)) for _ in range(3))
    p = u[0] * truth[0] + u[1] * truth[1] + u[2] * truth[2]
    doppler = round(-p / (1 << 19)) + round(rng.gauss(0, 40))
    if rng.random() < 0.3:
        doppler += rng.randint(-4000, 4000)
    if unfold:
        doppler = (doppler + vunamb) % (2 * vunamb) - vunamb
    doppler = max(-32768, min(32767, doppler))
    if rng.random() < 0.01:
        doppler = rng.choice((-32768, 32767))
    weight = 0 if rng.random() < 0.15 else rng.randint(1, 255)
    return {"u": u, "doppler": doppler, "weight": weight, "index": index}


def entry_word(entry):
    ux, uy, uz = entry["u"]
    word = signed_bits(ux, 18) | signed_bits(uy, 18) << 18 | signed_bits(uz, 18) << 36
    word |= signed_bits(entry["doppler"], 16) << 54
    word |= entry["weight"] << 70
    word |= (1 if entry["weight"] > 0 else 0) << 78
    return word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    options = dict(arg[1:].split("=", 1) for arg in args.plusargs if "=" in arg)
    seed = int(options.get("seed", "1"))
    rng = random.Random(seed)

    threshold = rng.choice((16, 128, 400, 2000))
    move = threshold + rng.choice((0, 1, 128, 1000))
    move = min(move, (1 << 14) - 1)
    unfold = rng.random() < 0.6
    lines = [f"C {threshold:x} {move:x} {int(unfold)}"]
    jobs = [(0, False), (5, True), (1, False), (3, False), (4, False), (5, False), (16, False),
            (17, False), (4096, False)] + [(rng.randint(1, 900), False) for _ in range(8)]
    rng.shuffle(jobs)
    labels_total = 0
    for count, skip in jobs:
        sensor = rng.randint(0, 5)
        vunamb = rng.choice((512, rng.randint(512, 4000), rng.randint(4000, 32767)))
        period, _, recip = hem_model.wrap_constants(vunamb)
        speed = rng.uniform(0, 60) * 2048
        heading = rng.uniform(-math.pi, math.pi)
        truth = (clamp_vel(round(speed * math.cos(heading))),
                 clamp_vel(round(speed * math.sin(heading))),
                 clamp_vel(round(rng.gauss(0, 200))))
        vel_valid = rng.random() < 0.85
        labeling = tuple(clamp_vel(c + round(rng.gauss(0, 100))) for c in truth) if vel_valid else None
        velocity = labeling if vel_valid else tuple(rng.randint(-VEL_LIMIT, VEL_LIMIT) for _ in range(3))
        address = rng.randrange(0, 1 << 36) << 4
        entries = [random_entry(rng, index, truth, vunamb, unfold) for index in range(count)]
        vel_text = " ".join(f"{signed_bits(c, 20):x}" for c in velocity)
        lines.append(f"J {sensor} {count:x} {vunamb:x} {recip:x} {int(skip)} {int(vel_valid)} {vel_text} {address:x}")
        for entry in entries:
            label = hem_model.label_entry(entry, labeling, threshold, move, unfold, period)
            lines.append(f"{entry_word(entry):020x} {label:08x}")
        labels_total += 0 if skip else count
    lines.append("E")
    Path(args.out, "labeler_vectors.txt").write_text("\n".join(lines) + "\n")
    print(f"labeler_prep: seed {seed}, {len(jobs)} sensors, {labels_total} labels, T {threshold}, "
          f"T_MOVE {move}, unfold {int(unfold)}")


if __name__ == "__main__":
    main()
