#!/usr/bin/env python3
"""Write stimulus and expected entries for the direction-cosine unit test."""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
import dcu_ref  # noqa: E402
from model import cal as cal_model  # noqa: E402

SENSORS = 6
REF_SCALE = 1 << 27  # float reference in 1/1024 of a Q1.17 LSB


def parse_plusargs(items):
    values = {}
    for item in items:
        if not item.startswith("+"):
            raise SystemExit(f"dcu_prep: '{item}' is not a plusarg")
        key, _, value = item[1:].partition("=")
        values[key] = value
    return values


def pack_entry(u, doppler, weight, accepted, distance):
    word = 0
    for k, value in enumerate(u):
        word |= (value & 0x3FFFF) << (18 * k)
    word |= (doppler & 0xFFFF) << 54
    word |= (weight & 0xFF) << 70
    word |= (accepted & 1) << 78
    word |= (distance & 0xFFFF) << 79
    return word


def float_direction(angles, azimuth, elevation):
    yaw, pitch, roll = (a * 2.0 * math.pi / 65536.0 for a in angles)
    az = azimuth * 2.0 * math.pi / 65536.0
    el = dcu_ref.signed16(elevation) * 2.0 * math.pi / 65536.0
    us = (math.cos(el) * math.cos(az), math.cos(el) * math.sin(az), math.sin(el))
    cy, sy, cp, sp, cr, sr = (math.cos(yaw), math.sin(yaw), math.cos(pitch), math.sin(pitch),
                              math.cos(roll), math.sin(roll))
    rows = [
        (cy * cp, cy * sp * sr - sy * cr, cy * sp * cr + sy * sr),
        (sy * cp, sy * sp * sr + cy * cr, sy * sp * cr - cy * sr),
        (-sp, cp * sr, cp * cr),
    ]
    return [sum(row[j] * us[j] for j in range(3)) for row in rows]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    options, rest = parser.parse_known_args()
    plusargs = parse_plusargs(rest)
    seed = int(plusargs.get("seed", "1"))
    az_step = int(plusargs.get("az_step", "1"))
    random_count = int(plusargs.get("random", "20000"))
    apply = int(plusargs.get("corr", "0"))
    rng = random.Random(seed)

    # Corrections come from a stream of their own, so a seed gives the same detections with or without them
    # Without +corr=1 they are offered with the apply bit clear and must have no effect.
    corr_rng = random.Random(seed + 7919)
    corrections = [tuple(corr_rng.randrange(65536) for _ in range(3)) for _ in range(SENSORS)]
    range_rng = random.Random(seed + 104729)

    # Fixed mounts on sensors 0 and 1 reach the folds and the clamps
    mounts = [(0, 0, 0), (0x8000, 0x4000, 0xC000)]
    while len(mounts) < SENSORS:
        mounts.append(tuple(rng.randrange(65536) for _ in range(3)))
    in_use = [tuple((a + apply * c) & 0xFFFF for a, c in zip(m, k)) for m, k in zip(mounts, corrections)]
    matrices = [dcu_ref.mount_matrix(*m) for m in in_use]

    elevations = [0x0000, 0x0C00, 0xF400, 0x2000, 0x4000, 0xC000, 0x8000]
    detections = []
    for elevation in elevations:
        for azimuth in range(rng.randrange(az_step), 65536, az_step):
            detections.append((rng.randrange(SENSORS), azimuth, elevation))
    for _ in range(random_count):
        detections.append((rng.randrange(SENSORS), rng.randrange(65536), rng.randrange(65536)))

    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "mount.txt", "w") as handle:
        for (yaw, pitch, roll), (c_yaw, c_pitch, c_roll) in zip(mounts, corrections):
            handle.write(f"{yaw} {pitch} {roll} {c_yaw} {c_pitch} {c_roll}\n")
        handle.write(f"{apply}\n")

    # Calibration geometry of the angles in use from the model: sy, cy, r00, r10 and r20.
    # The unit's own reference must give the same values.
    with open(out / "geom.txt", "w") as handle:
        for angles, matrix in zip(in_use, matrices):
            geom = cal_model.geometry(*angles)
            cy, sy = dcu_ref.trig(angles[0])
            if tuple(geom) != (sy, cy, matrix[0][0], matrix[1][0], matrix[2][0]):
                raise SystemExit(f"dcu_prep: model geometry {geom} differs from the DCU reference")
            handle.write(" ".join(str(value) for value in geom) + "\n")

    # Lists of up to 4096 records, each closed by an end marker
    lines = 0
    with open(out / "vectors.txt", "w") as handle:
        index = 0
        list_size = rng.randrange(1, 4097)
        for sensor, azimuth, elevation in detections:
            doppler = rng.randrange(-32768, 32768)
            accepted = rng.randrange(2)
            weight = rng.randrange(1, 256) if accepted else 0
            u = dcu_ref.vehicle_direction(matrices[sensor], azimuth, elevation)
            ref = float_direction(in_use[sensor], azimuth, elevation)
            ref_fixed = [int(round(value * REF_SCALE)) for value in ref]
            distance = range_rng.choice([0, 0xFFFF, range_rng.randrange(65536)])
            entry = pack_entry(u, doppler, weight, accepted, distance)
            handle.write(f"0 {sensor} {index} {azimuth} {elevation} {doppler & 0xFFFF} {weight} {accepted} {distance} "
                         f"{entry:024x} {ref_fixed[0]} {ref_fixed[1]} {ref_fixed[2]}\n")
            lines += 1
            index += 1
            if index == list_size:
                handle.write("1 0 0 0 0 0 0 0 0 0 0 0 0\n")
                lines += 1
                index = 0
                list_size = rng.randrange(1, 4097)
        handle.write("1 0 0 0 0 0 0 0 0 0 0 0 0\n")
        lines += 1
    print(f"dcu_prep: seed {seed}, corrections {'applied' if apply else 'offered unapplied'}, "
          f"{len(detections)} detections, {lines} lines in {out / 'vectors.txt'}")


if __name__ == "__main__":
    main()
