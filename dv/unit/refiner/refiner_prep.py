#!/usr/bin/env python3
"""Refiner test vectors with expected results from the reference model."""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import emf, hem_model, refiner  # noqa: E402
from model.registers import (HUBER, INLIER_THR, MIN_INLIERS, MODE, NOISE_VAR,  # noqa: E402
                             VUNAMB, sensor_reg)

COS_MAX = (1 << 17) - 1
VEL_LIMIT = (1 << 19) - 1
MAX_DET = 4096


def signed_bits(value, bits):
    return value & ((1 << bits) - 1)


def clamp(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def direction(rng, spread, elevation=0.25, azimuth=None):
    """Unit direction in Q1.17 around azimuth, within spread radians."""
    centre = rng.uniform(-math.pi, math.pi) if azimuth is None else azimuth
    angle = centre + rng.uniform(-spread, spread)
    tilt = rng.uniform(-elevation, elevation)
    u = (math.cos(tilt) * math.cos(angle), math.cos(tilt) * math.sin(angle), math.sin(tilt))
    return tuple(clamp(round(c * (1 << 17)), 18) for c in u)


def doppler_for(u, velocity, target):
    """Doppler whose residual against velocity is target, or None when not reachable."""
    p = u[0] * velocity[0] + u[1] * velocity[1] + u[2] * velocity[2]
    rest = target - ((p + (1 << 16)) >> 17)
    if rest % 4:
        return None
    doppler = rest // 4
    if not -32768 <= doppler <= 32767:
        return None
    return doppler


def wrap_doppler(doppler, vunamb):
    return (doppler + vunamb) % (2 * vunamb) - vunamb


class Case:
    """One refinement: configuration, hand-over inputs and store entries."""

    def __init__(self, name, rng):
        self.name = name
        self.sensor = rng.randint(0, 5)
        self.run = True
        self.three_d = False
        self.t = rng.choice((16, 64, 128, 400, 2047))
        self.huber = rng.choice((0, 1, 16, 64, 256, 1000, 16383))
        self.noise_var = rng.choice((0, 1, 16, 300, 65535))
        self.min_inliers = rng.randint(3, 40)
        self.unfold = False
        self.vunamb = rng.randint(512, 32767)
        self.winner = (0, 0, 0)
        self.fallback = (0, 0, 0)
        self.prior_valid = False
        self.entries = []

    def regs(self):
        return {
            MODE: (int(self.three_d) | (int(self.unfold) << 1)),
            INLIER_THR: self.t,
            HUBER: self.huber,
            NOISE_VAR: self.noise_var,
            MIN_INLIERS: self.min_inliers,
            sensor_reg(VUNAMB, self.sensor): self.vunamb,
        }


def entry(u, doppler, weight):
    return {"u": u, "doppler": doppler, "weight": weight}


def scene(rng, case, count, truth, outliers=0.2, gated=0.1, noise=None, spread=math.pi, elevation=0.25):
    """Detections of static reflectors seen from velocity truth, with movers and gated records."""
    noise = case.t * 0.7 if noise is None else noise
    entries = []
    for _ in range(count):
        u = direction(rng, spread, elevation, azimuth=0.0 if spread < math.pi else None)
        target = round(rng.gauss(0, noise))
        if rng.random() < outliers:
            target += rng.choice((-1, 1)) * rng.randint(4 * case.t, 4 * case.t + 20000)
        doppler = None
        while doppler is None:
            doppler = doppler_for(u, truth, target)
            target += 1
        doppler = clamp(doppler, 16)
        if case.unfold:
            doppler = wrap_doppler(doppler, case.vunamb)
        weight = 0 if rng.random() < gated else rng.choice((rng.randint(1, 255), 255, 1))
        entries.append(entry(u, doppler, weight))
    return entries


def random_velocity(rng, three_d, speed=40.0):
    heading = rng.uniform(-math.pi, math.pi)
    magnitude = rng.uniform(0, speed) * 2048
    return (clamp(round(magnitude * math.cos(heading)), 20),
            clamp(round(magnitude * math.sin(heading)), 20),
            clamp(round(rng.gauss(0, 1500)), 20) if three_d else 0)


def near(rng, velocity, spread):
    return tuple(clamp(c + round(rng.gauss(0, spread)), 20) for c in velocity)


def make_random(rng, name, three_d, unfold, count=None):
    case = Case(name, rng)
    case.three_d = three_d
    case.unfold = unfold
    if unfold:
        case.vunamb = rng.randint(512, 20000)
    truth = random_velocity(rng, three_d)
    case.winner = near(rng, truth, 100)
    if not three_d:
        case.winner = (case.winner[0], case.winner[1], rng.randint(-5000, 5000))
    case.prior_valid = rng.random() < 0.7
    case.fallback = near(rng, truth, 2000)[:2] + (0,) if case.prior_valid else (0, 0, 0)
    count = rng.randint(1, 700) if count is None else count
    case.entries = scene(rng, case, count, truth, elevation=0.4 if three_d else 0.25)
    return case


def make_degenerate(rng, name, three_d):
    """Every direction nearly the same, so a pivot falls below its threshold."""
    case = Case(name, rng)
    case.three_d = three_d
    truth = random_velocity(rng, three_d)
    case.winner = near(rng, truth, 50)
    case.prior_valid = rng.random() < 0.5
    case.fallback = near(rng, truth, 500)[:2] + (0,) if case.prior_valid else (0, 0, 0)
    count = rng.randint(40, 300)
    if three_d:
        case.entries = scene(rng, case, count, truth, outliers=0.05, elevation=0.0)
    else:
        case.entries = scene(rng, case, count, truth, outliers=0.05, spread=0.0, elevation=0.0)
    return case


def make_sector(rng, name, three_d, azimuth, spread, elevation, prior, tilt=0.0):
    """A narrow sector whose weak directions fall below the trace floor or the relative test."""
    case = Case(name, rng)
    case.three_d = three_d
    case.t = rng.choice((64, 128, 400))
    truth = random_velocity(rng, three_d, speed=30.0)
    case.winner = near(rng, truth, 50)
    if not three_d:
        case.winner = (case.winner[0], case.winner[1], 0)
    case.prior_valid = prior
    case.fallback = near(rng, truth, 500)[:2] + (0,) if prior else (0, 0, 0)
    for _ in range(rng.randint(60, 250)):
        angle = azimuth + rng.uniform(-spread, spread)
        lift = tilt + rng.uniform(-elevation, elevation)
        u = tuple(clamp(round(c * (1 << 17)), 18) for c in (math.cos(lift) * math.cos(angle),
                                                               math.cos(lift) * math.sin(angle), math.sin(lift)))
        target = round(rng.gauss(0, case.t * 0.5))
        if rng.random() < 0.05:
            target += rng.choice((-1, 1)) * rng.randint(4 * case.t, 4 * case.t + 20000)
        doppler = None
        while doppler is None:
            doppler = doppler_for(u, truth, target)
            target += 1
        case.entries.append(entry(u, clamp(doppler, 16), rng.choice((rng.randint(1, 255), 255))))
    return case


def make_threshold(rng, name, three_d, unfold):
    """Residuals of exactly +-4T and +-(4T + 1) against the winner."""
    case = Case(name, rng)
    case.three_d = three_d
    case.unfold = unfold
    case.t = rng.choice((100, 1000, 16383))
    if unfold:
        case.vunamb = rng.randint(8 * case.t + 64, 32767) if 8 * case.t + 64 <= 32767 else 32767
    case.winner = random_velocity(rng, three_d, speed=20.0)
    case.fallback = (0, 0, 0)
    t4 = 4 * case.t
    for index in range(rng.randint(20, 90)):
        target = rng.choice((t4, -t4, t4 + 1, -t4 - 1, t4 - 1, 0, rng.randint(-t4, t4)))
        while True:
            u = direction(rng, math.pi, 0.4 if three_d else 0.2)
            doppler = doppler_for(u, case.winner, target)
            if doppler is not None:
                break
        if unfold:
            doppler = wrap_doppler(doppler, case.vunamb)
        case.entries.append(entry(u, doppler, rng.randint(1, 255)))
    return case


def make_huber(rng, name, huber, three_d):
    case = make_random(rng, name, three_d, False, count=rng.randint(100, 400))
    case.huber = huber
    case.t = rng.choice((400, 2047, 16383))
    return case


def make_weights(rng, name, three_d):
    """Gated entries and entries of weight 255 and 1."""
    case = make_random(rng, name, three_d, False, count=rng.randint(50, 300))
    for item in case.entries:
        item["weight"] = rng.choice((0, 255, 255, 1))
    return case


def make_exact(rng, name, three_d, extra, spare=None):
    """Exactly m (or m + 1) inliers among far outliers."""
    case = Case(name, rng)
    case.three_d = three_d
    case.noise_var = rng.choice((0, 0, 16))
    case.t = rng.choice((64, 128, 400))
    case.min_inliers = rng.choice((3, 4, 5))
    m = 3 if three_d else 2
    truth = random_velocity(rng, three_d)
    case.winner = truth if three_d else truth[:2] + (0,)
    case.fallback = (0, 0, 0)
    inliers = m + extra
    count = inliers + (rng.randint(0, 30) if spare is None else spare)
    entries = []
    for index in range(count):
        u = direction(rng, math.pi, 0.6 if three_d else 0.2)
        far = rng.choice((-1, 1)) * (8 * case.t + rng.randint(3000, 20000))
        target = round(rng.gauss(0, case.t / 4)) if index < inliers else far
        target = max(-4 * case.t, min(4 * case.t, target)) if index < inliers else target
        doppler = None
        while doppler is None:
            doppler = doppler_for(u, truth, target)
            target += 1 if index >= inliers else 0
            if doppler is not None and index >= inliers and abs(doppler) > 30000:
                doppler = None
                target = far = -far // 2
            if doppler is None and index < inliers:
                u = direction(rng, math.pi, 0.6 if three_d else 0.2)
        entries.append(entry(u, clamp(doppler, 16), rng.randint(1, 255)))
    rng.shuffle(entries)
    case.entries = entries
    return case


def make_stress(rng, name, three_d):
    """Largest terms: full weight, extreme cosines and residuals at the window edge."""
    case = Case(name, rng)
    case.three_d = three_d
    case.t = 16383
    case.huber = rng.choice((0, 16383))
    case.winner = (0, 0, 0)
    extremes = (-COS_MAX - 1, COS_MAX)
    for _ in range(MAX_DET):
        u = tuple(rng.choice(extremes) for _ in range(3))
        doppler = rng.choice((-1, 1)) * case.t
        case.entries.append(entry(u, doppler, 255))
    return case


def make_not_run(rng, name):
    case = make_random(rng, name, rng.random() < 0.5, False, count=rng.randint(0, 100))
    case.run = False
    return case


def make_cases(rng, profile):
    cases = []
    if profile in ("corners", "all"):
        cases += [
            make_degenerate(rng, "degenerate_2d", False),
            make_degenerate(rng, "degenerate_3d", True),
            make_threshold(rng, "threshold_2d", False, False),
            make_threshold(rng, "threshold_3d_unfold", True, True),
            make_threshold(rng, "threshold_2d_unfold", False, True),
            make_huber(rng, "huber_0", 0, False),
            make_huber(rng, "huber_1", 1, True),
            make_huber(rng, "huber_16383", 16383, False),
            make_weights(rng, "weights_2d", False),
            make_weights(rng, "weights_3d", True),
            make_exact(rng, "exact_m_2d", False, 0),
            make_exact(rng, "exact_m_3d", True, 0),
            make_exact(rng, "exact_m1_2d", False, 1),
            make_exact(rng, "exact_m1_3d", True, 1),
            make_exact(rng, "only_m1_2d", False, 1, spare=0),
            make_exact(rng, "only_m_3d", True, 0, spare=0),
            make_not_run(rng, "not_run"),
            make_random(rng, "count_0", False, False, count=0),
            make_random(rng, "count_16", True, False, count=16),
            make_random(rng, "count_17", False, True, count=17),
            make_sector(rng, "tunnel_2d_prior", False, 0.0, 0.03, 0.005, True),
            make_sector(rng, "tunnel_2d", False, 0.0, 0.03, 0.005, False),
            make_sector(rng, "tunnel_3d_prior", True, 0.0, 0.03, 0.3, True),
            make_sector(rng, "tunnel_3d", True, 0.0, 0.02, 0.3, False),
            make_sector(rng, "sector_45_2d", False, math.pi / 4, 0.03, 0.005, True),
            make_sector(rng, "sector_45_3d", True, math.pi / 4, 0.03, 0.3, False),
            make_sector(rng, "sector_y_2d", False, math.pi / 2, 0.03, 0.005, False),
            make_sector(rng, "overhead_3d", True, 0.0, math.pi, 0.01, True, tilt=math.pi / 2 - 0.012),
            make_sector(rng, "overhead_3d_no_prior", True, 0.0, math.pi, 0.01, False, tilt=math.pi / 2 - 0.012),
        ]
    if profile in ("random", "all"):
        for index in range(10):
            three_d = rng.random() < 0.5
            unfold = rng.random() < 0.4
            cases.append(make_random(rng, f"random_{index}", three_d, unfold))
    if profile == "full":
        cases.append(make_random(rng, "full_2d", False, False, count=MAX_DET))
        cases.append(make_random(rng, "full_3d_unfold", True, True, count=MAX_DET))
        cases.append(make_stress(rng, "stress_3d", True))
        cases.append(make_stress(rng, "stress_2d", False))
    return cases


def entry_word(item):
    ux, uy, uz = item["u"]
    word = signed_bits(ux, 18)
    word |= signed_bits(uy, 18) << 18
    word |= signed_bits(uz, 18) << 36
    word |= signed_bits(item["doppler"], 16) << 54
    word |= item["weight"] << 70
    word |= (1 if item["weight"] > 0 else 0) << 78
    return word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    options = dict(arg[1:].split("=", 1) for arg in args.plusargs if "=" in arg)
    seed = int(options.get("seed", "1"))
    profile = options.get("profile", "all")
    rng = random.Random(seed)

    lines = []
    cases = make_cases(rng, profile)
    for number, case in enumerate(cases):
        count = len(case.entries)
        _, _, recip = hem_model.wrap_constants(case.vunamb)
        fallback = case.fallback if case.prior_valid else (case.winner[0], case.winner[1], 0)
        result = refiner.refine_sensor(case.entries, count, case.regs(), case.sensor, case.run,
                                       case.three_d, case.winner, fallback)
        vel_in = " ".join(f"{signed_bits(c, 20):x}" for c in case.winner)
        fb_in = " ".join(f"{signed_bits(c, 20):x}" for c in case.fallback)
        lines.append(f"S {number} {case.sensor} {int(case.run)} {int(case.three_d)} {count:x} "
                     f"{case.t:x} {case.huber:x} {case.noise_var:x} {case.min_inliers:x} "
                     f"{int(case.unfold)} {case.vunamb:x} {recip:x} {int(case.prior_valid)} {vel_in} {fb_in}")
        for item in case.entries:
            lines.append(f"{entry_word(item):020x}")
        for trail in result.passes:
            normal = " ".join(f"{signed_bits(trail.N[pair], 48):x}" if pair in trail.N else "x"
                              for pair in refiner.INFO_ORDER)
            gradient = " ".join(f"{signed_bits(trail.g[state], 50):x}" if state < len(trail.g) else "x"
                                for state in range(3))
            lines.append(f"P {trail.n:x} {trail.S:x} {normal} {gradient}")
        flags = result.flags_added
        vel_out = " ".join(f"{signed_bits(c, 20):x}" for c in result.vel)
        cov = " ".join(f"{word:x}" for word in result.cov_words)
        info = " ".join(f"{word:x}" for word in result.info_words)
        infovec = " ".join(f"{word:x}" for word in result.infovec_words)
        lines.append(f"R {int(result.refined)} {int(result.usable)} {flags:x} {vel_out} "
                     f"{result.inliers:x} {result.var:x} {result.fixed:x} {cov} {info} {infovec}")
        print(f"refiner_prep: case {number} {case.name}: sensor {case.sensor} count {count} "
              f"3d {int(case.three_d)} unfold {int(case.unfold)} -> {result}")
    lines.append("E")
    Path(args.out, "refiner_vectors.txt").write_text("\n".join(lines) + "\n")
    print(f"refiner_prep: seed {seed}, profile {profile}, {len(cases)} cases")


if __name__ == "__main__":
    main()
