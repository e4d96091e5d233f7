#!/usr/bin/env python3
"""Labeler test vectors with expected labels from the reference model.

The GROUND bit is computed here from the label rule of the microarchitecture
specification (section Labeler), because the frame model does not carry the
ground plane yet.
"""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import hem_model  # noqa: E402
from model.fixed import rnd  # noqa: E402

COS_MAX = (1 << 17) - 1
VEL_LIMIT = (1 << 19) - 1
ANGLE_SLOPE = 51472
PLANE_LIMIT = (1 << 17) - 1


def signed_bits(value, bits):
    return value & ((1 << bits) - 1)


def clamp_vel(value):
    return max(-VEL_LIMIT - 1, min(VEL_LIMIT, value))


def clamp_cos(value):
    return max(-COS_MAX - 1, min(COS_MAX, round(value)))


def random_range(grng, ground):
    """RANGE of a record, mostly inside and near the window of a ground job."""
    lo, hi = ground["window"]
    pick = grng.random()
    if pick < 0.7:
        return grng.randint(min(lo, hi), max(lo, hi))
    if pick < 0.8:
        return grng.choice((lo, hi, max(0, lo - 1), min(65535, hi + 1)))
    return grng.randint(0, 65535)


def random_entry(rng, index, truth, vunamb, unfold, grng, ground):
    azimuth = rng.uniform(-math.pi, math.pi)
    elevation = rng.uniform(-0.3, 0.3)
    u = tuple(clamp_cos(c * (1 << 17)) for c in (
        math.cos(elevation) * math.cos(azimuth),
        math.cos(elevation) * math.sin(azimuth),
        math.sin(elevation)))
    rho = random_range(grng, ground)
    if rho > 0 and grng.random() < 0.6:
        # Place the return near the plane, within a few band widths
        h, a, b = ground["plane"]
        spread = max(1, ground["band"][1]) * grng.choice((0.5, 1.0, 2.0, 4.0))
        dz = h + (a * u[0] + b * u[1]) * rho / (1 << 34) + grng.uniform(-spread, spread)
        u = (u[0], u[1], clamp_cos(dz * (1 << 17) / rho))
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
    return {"u": u, "doppler": doppler, "weight": weight, "index": index, "range": rho}


def entry_word(entry):
    ux, uy, uz = entry["u"]
    word = signed_bits(ux, 18) | signed_bits(uy, 18) << 18 | signed_bits(uz, 18) << 36
    word |= signed_bits(entry["doppler"], 16) << 54
    word |= entry["weight"] << 70
    word |= (1 if entry["weight"] > 0 else 0) << 78
    word |= entry["range"] << 79
    return word


def on_road(entry, ground):
    """GROUND test of a stationary label against the final plane, band and window."""
    if not ground["valid"]:
        return False
    lo, hi = ground["window"]
    rho = entry["range"]
    if not lo <= rho <= hi:
        return False
    h, a, b = ground["plane"]
    dx, dy, dz = (rnd(rho * c, 17) for c in entry["u"])
    e = dz - h - rnd(a * dx + b * dy, 17)
    slope, floor = ground["band"]
    return abs(e) <= max(floor, rnd(slope * rho, 17))


def random_ground(grng):
    """Final plane, band and window of one sensor job."""
    angle = grng.choice((0, 1, 91, 182, grng.randint(0, 4095), 4095))
    floor = grng.choice((0, 19, 38, grng.randint(0, 400), 65535 if grng.random() < 0.05 else 19))
    lo = grng.choice((0, 640, grng.randint(0, 3000)))
    hi = grng.choice((5120, 8192, grng.randint(lo, 8192)))
    if grng.random() < 0.1:
        lo, hi = hi, lo
    slope_limit = grng.choice((0, 1000, 9000, PLANE_LIMIT))
    return {
        "valid": grng.random() < 0.75,
        "plane": (grng.randint(-400, 100) if grng.random() < 0.9 else grng.choice((-PLANE_LIMIT - 1, PLANE_LIMIT)),
                  grng.randint(-slope_limit, slope_limit), grng.randint(-slope_limit, slope_limit)),
        "band": (rnd(angle * ANGLE_SLOPE, 12), floor),
        "window": (lo, hi),
    }


def ground_text(ground):
    h, a, b = ground["plane"]
    return (f"{int(ground['valid'])} {signed_bits(h, 18):x} {signed_bits(a, 18):x} {signed_bits(b, 18):x} "
            f"{ground['band'][0]:x} {ground['band'][1]:x} {ground['window'][0]:x} {ground['window'][1]:x}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    options = dict(arg[1:].split("=", 1) for arg in args.plusargs if "=" in arg)
    seed = int(options.get("seed", "1"))
    rng = random.Random(seed)
    # The ground settings draw from their own generator, so the other fields stay as before
    grng = random.Random(seed + 7919)

    threshold = rng.choice((16, 128, 400, 2000))
    move = threshold + rng.choice((0, 1, 128, 1000))
    move = min(move, (1 << 14) - 1)
    unfold = rng.random() < 0.6
    lines = [f"C {threshold:x} {move:x} {int(unfold)}"]
    jobs = [(0, False), (5, True), (1, False), (3, False), (4, False), (5, False), (16, False),
            (17, False), (4096, False)] + [(rng.randint(1, 900), False) for _ in range(8)]
    rng.shuffle(jobs)
    labels_total = 0
    ground_total = 0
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
        ground = random_ground(grng)
        entries = [random_entry(rng, index, truth, vunamb, unfold, grng, ground) for index in range(count)]
        vel_text = " ".join(f"{signed_bits(c, 20):x}" for c in velocity)
        lines.append(f"J {sensor} {count:x} {vunamb:x} {recip:x} {int(skip)} {int(vel_valid)} {vel_text} {address:x} "
                     f"{ground_text(ground)}")
        for entry in entries:
            label = hem_model.label_entry(entry, labeling, threshold, move, unfold, period)
            if label & 3 == hem_model.CLASS_STATIONARY and on_road(entry, ground):
                label |= 1 << 2
                ground_total += 0 if skip else 1
            lines.append(f"{entry_word(entry):024x} {label:08x}")
        labels_total += 0 if skip else count
    lines.append("E")
    Path(args.out, "labeler_vectors.txt").write_text("\n".join(lines) + "\n")
    print(f"labeler_prep: seed {seed}, {len(jobs)} sensors, {labels_total} labels, {ground_total} with GROUND, "
          f"T {threshold}, "
          f"T_MOVE {move}, unfold {int(unfold)}")


if __name__ == "__main__":
    main()
