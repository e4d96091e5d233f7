#!/usr/bin/env python3
"""Vectors for the register file and frame controller unit test."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import registers as regmap  # noqa: E402

# Registers a legality vector sets, in file order
LEGAL_FIELDS = (
    regmap.MODE,
    regmap.BUDGET,
    regmap.DESC_ADDR_LO,
    regmap.EGO_ADDR_LO,
    regmap.INLIER_THR,
    regmap.MOVE_THR,
    regmap.MIN_INLIERS,
    regmap.ALIAS_STEP,
) + tuple(regmap.sensor_reg(regmap.VUNAMB, s) for s in range(regmap.MAX_SENSORS))


def wrap_recip(vunamb):
    """floor(2^39 / P) with P = 8 VUNAMB, zero below 512."""
    if vunamb < 512:
        return 0
    return (1 << 39) // (8 * vunamb)


def mode_word(fit3d=0, unfold=0, count=1, alias_k=0):
    return fit3d | (unfold << 1) | (count << 4) | (alias_k << 8)


def base_config():
    cfg = {offset: regmap.SHADOW[offset][0] for offset in LEGAL_FIELDS}
    for sensor in range(regmap.MAX_SENSORS):
        cfg[regmap.sensor_reg(regmap.VUNAMB, sensor)] = 0x2000
    return cfg


def targeted_configs():
    """One or more configurations on each side of every legality rule."""
    configs = []

    def add(**changes):
        cfg = base_config()
        for name, value in changes.items():
            if name.startswith("vunamb"):
                cfg[regmap.sensor_reg(regmap.VUNAMB, int(name[6:]))] = value
            else:
                cfg[getattr(regmap, name.upper())] = value
        configs.append(cfg)

    # Sensor count
    for count in range(8):
        add(mode=mode_word(count=count))
    # Budget
    for budget in (0, 1, 255, 256, 257, 511):
        add(budget=budget)
    # Address alignment
    for low in (0x80, 0x40, 0x01, 0x7F, 0x100):
        add(desc_addr_lo=low)
        add(ego_addr_lo=low)
    # Moving threshold against the inlier threshold
    for inlier, move in ((0x80, 0x7F), (0x80, 0x80), (0x3FFF, 0x3FFE), (0, 0)):
        add(inlier_thr=inlier, move_thr=move)
    # Minimum inliers per mode
    for fit3d in (0, 1):
        for minimum in (0, 2, 3, 4, 5):
            add(mode=mode_word(fit3d=fit3d, count=2), min_inliers=minimum)
    # Unambiguous velocity of configured and unconfigured sensors
    for count in (1, 3, 6):
        for sensor in (0, 2, 5):
            for vunamb in (0, 511, 512):
                add(mode=mode_word(unfold=1, count=count), **{f"vunamb{sensor}": vunamb})
    add(mode=mode_word(unfold=0, count=6), vunamb3=0)
    # Trial speed spacing
    for alias_k in (0, 1, 3):
        for step in (0, 1, 0x3FFF, 0x4000, 0x4001):
            add(mode=mode_word(unfold=1, count=4, alias_k=alias_k), alias_step=step)
    add(mode=mode_word(unfold=1, count=4, alias_k=2), alias_step=0x3FF, vunamb3=0x200)
    add(mode=mode_word(unfold=1, count=4, alias_k=2), alias_step=0x400, vunamb3=0x200)
    add(mode=mode_word(unfold=1, count=3, alias_k=2), alias_step=0x400, vunamb3=0x200)
    add(mode=mode_word(unfold=0, count=4, alias_k=2), alias_step=0)
    return configs


def random_configs(rng, count):
    configs = []
    for _ in range(count):
        cfg = base_config()
        cfg[regmap.MODE] = rng.getrandbits(10) & 0x37F
        cfg[regmap.BUDGET] = rng.choice((0, 1, 256, 257, rng.getrandbits(9)))
        cfg[regmap.DESC_ADDR_LO] = rng.choice((0, 0x80, rng.getrandbits(32)))
        cfg[regmap.EGO_ADDR_LO] = rng.choice((0, 0x1000, rng.getrandbits(32)))
        cfg[regmap.INLIER_THR] = rng.getrandbits(14)
        cfg[regmap.MOVE_THR] = rng.choice((cfg[regmap.INLIER_THR], rng.getrandbits(14)))
        cfg[regmap.MIN_INLIERS] = rng.choice((2, 3, 4, rng.getrandbits(13)))
        cfg[regmap.ALIAS_STEP] = rng.choice((0, rng.getrandbits(16), rng.getrandbits(10)))
        for sensor in range(regmap.MAX_SENSORS):
            cfg[regmap.sensor_reg(regmap.VUNAMB, sensor)] = rng.choice(
                (0, 511, 512, rng.getrandbits(16), 0x2000))
        configs.append(cfg)
    return configs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=150)
    options, _ = parser.parse_known_args()
    for word in sys.argv[1:]:
        if word.startswith("+seed="):
            options.seed = int(word.split("=", 1)[1])
    rng = random.Random(options.seed)
    options.out.mkdir(parents=True, exist_ok=True)

    # Legality vectors, expected from the reference register model
    configs = targeted_configs() + random_configs(rng, options.random)
    legal_count = 0
    with open(options.out / "legal_vectors.txt", "w") as out:
        for cfg in configs:
            legal, _ = regmap.check_config(cfg)
            legal_count += legal
            out.write(" ".join(f"{cfg[offset]:08x}" for offset in LEGAL_FIELDS))
            out.write(f" {int(legal)}\n")
    print(f"regs_vectors: {len(configs)} legality vectors, {legal_count} legal")

    # Wrap reciprocal vectors, six sensors a line
    values = [0, 1, 255, 511, 512, 513, 1000, 1024, 4095, 4096, 0x7FFF, 0x8000, 0xFFFE, 0xFFFF]
    values += [rng.randrange(512, 1 << 16) for _ in range(76)]
    values += [rng.randrange(0, 512) for _ in range(6)]
    with open(options.out / "recip_vectors.txt", "w") as out:
        for start in range(0, len(values), regmap.MAX_SENSORS):
            group = values[start:start + regmap.MAX_SENSORS]
            group += [512] * (regmap.MAX_SENSORS - len(group))
            out.write(" ".join(f"{v:04x} {wrap_recip(v):07x}" for v in group) + "\n")
    print(f"regs_vectors: {len(values)} reciprocal values in {options.out}")


if __name__ == "__main__":
    main()
