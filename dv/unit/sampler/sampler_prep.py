#!/usr/bin/env python3
"""Write the store image, cases and expected sets of the sampler unit test."""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import sampler_model  # noqa: E402

ENTRIES = 4096
HIST_BINS = 64
DEFAULT_SPREAD = 0x1F839
NO_SPREAD = 0x3FFFF


def unit_vector(rng):
    while True:
        x, y, z = (rng.uniform(-1.0, 1.0) for _ in range(3))
        norm = math.sqrt(x * x + y * y + z * z)
        if 0.1 < norm <= 1.0:
            break
    return tuple(max(-131072, min(131071, round(c / norm * 131071))) for c in (x, y, z))


def build_cases(rng):
    sizes = (2, 3, 5, 1025, 3072, 4096)
    cases = []
    # Seed 0 at every sensor index, both fit modes
    for sensor in range(6):
        for dims in (2, 3):
            cases.append(dict(seed=0, sensor=sensor, accepted=sizes[sensor], dims=dims,
                              budget=256 if sensor % 2 else 1, spread=DEFAULT_SPREAD, stop=0))
    # Other seeds over the sizes and budgets
    for seed in (1, 0xDEADBEEF, rng.getrandbits(32)):
        for accepted in sizes:
            for budget in (1, 256):
                cases.append(dict(seed=seed, sensor=rng.randrange(6), accepted=accepted,
                                  dims=rng.choice((2, 3)), budget=budget, spread=DEFAULT_SPREAD,
                                  stop=0))
    # Too few accepted entries for one set
    for accepted, dims in ((0, 2), (1, 2), (2, 3)):
        cases.append(dict(seed=7, sensor=1, accepted=accepted, dims=dims, budget=16,
                          spread=DEFAULT_SPREAD, stop=0))
    # Stop in the middle of a fit, then a fresh fit
    cases.append(dict(seed=99, sensor=3, accepted=700, dims=3, budget=200, spread=DEFAULT_SPREAD,
                      stop=5))
    cases.append(dict(seed=99, sensor=3, accepted=700, dims=3, budget=8, spread=DEFAULT_SPREAD,
                      stop=0))
    # Histogram fits at an awkward size
    for _ in range(12):
        cases.append(dict(seed=rng.getrandbits(32), sensor=rng.randrange(6), accepted=3072,
                          dims=3, budget=256, spread=NO_SPREAD, stop=0, hist=1))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args, plusargs = parser.parse_known_args()
    seed = 1
    for arg in plusargs:
        if arg.startswith("+seed="):
            seed = int(arg.split("=", 1)[1])
    rng = random.Random(seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    print(f"sampler_prep: store image and cases, seed {seed}")
    directions = [unit_vector(rng) for _ in range(ENTRIES)]
    dopplers = [rng.randrange(-32768, 32768) for _ in range(ENTRIES)]
    compaction = list(range(ENTRIES))
    rng.shuffle(compaction)
    entries = [(directions[i], dopplers[i]) for i in range(ENTRIES)]

    with open(out / "store.hex", "w") as handle:
        for (ux, uy, uz), doppler in entries:
            word = (1 << 78) | (rng.randrange(1, 256) << 70) | ((doppler & 0xFFFF) << 54)
            word |= ((uz & 0x3FFFF) << 36) | ((uy & 0x3FFFF) << 18) | (ux & 0x3FFFF)
            handle.write(f"{word:020x}\n")
    with open(out / "cmp.hex", "w") as handle:
        for word in range(ENTRIES // 2):
            handle.write(f"{(compaction[2 * word + 1] << 12) | compaction[2 * word]:010x}\n")

    cases = build_cases(rng)
    hist = [0] * HIST_BINS
    total_sets = 0
    with open(out / "cases.hex", "w") as case_file, open(out / "expect.hex", "w") as expect_file:
        for case in cases:
            sets = sampler_model.delivered_sets(case["seed"], case["sensor"], case["accepted"],
                                                case["dims"], case["budget"], case["spread"],
                                                compaction, entries)
            if case["stop"]:
                sets = sets[:case["stop"]]
            word = case["seed"] | (case["sensor"] << 32) | (case["accepted"] << 36)
            word |= (1 if case["dims"] == 3 else 0) << 52
            word |= case["budget"] << 56
            word |= case["spread"] << 68
            word |= len(sets) << 88
            word |= (1 if case["stop"] else 0) << 100
            word |= case.get("hist", 0) << 101
            case_file.write(f"{word:032x}\n")
            for _, chosen in sets:
                padded = list(chosen) + [0] * (3 - len(chosen))
                expect_file.write(f"{padded[0] | (padded[1] << 12) | (padded[2] << 24):09x}\n")
                if case.get("hist"):
                    for index in chosen:
                        hist[index * HIST_BINS // 3072] += 1
            total_sets += len(sets)
        case_file.write("f" * 32 + "\n")
    with open(out / "hist.hex", "w") as handle:
        for count in hist:
            handle.write(f"{count:08x}\n")
    draws = sum(hist)
    expected = draws / HIST_BINS
    chi2 = sum((count - expected) ** 2 / expected for count in hist)
    print(f"sampler_prep: {len(cases)} cases, {total_sets} expected sets")
    print(f"sampler_prep: model histogram {draws} draws in {HIST_BINS} bins, "
          f"chi-square {chi2:.1f} for {HIST_BINS - 1} degrees of freedom")


if __name__ == "__main__":
    main()
