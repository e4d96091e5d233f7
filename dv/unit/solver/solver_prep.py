#!/usr/bin/env python3
"""Write the fits, sets and expected hypotheses of the solver unit test."""

import argparse
import math
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[2]))
import solver_ref  # noqa: E402

try:
    from dv.model import hem_model
except ImportError:
    hem_model = None


def q17(value):
    return max(-131072, min(131071, round(value * 131071)))


def direction(rng, dims, spread=1.0):
    while True:
        az = rng.uniform(-math.pi, math.pi) * spread
        el = rng.uniform(-0.5, 0.5) if dims == 3 else rng.uniform(-0.3, 0.3)
        yield (q17(math.cos(el) * math.cos(az)), q17(math.cos(el) * math.sin(az)), q17(math.sin(el)))


def doppler_for(u, velocity, vunamb, unfold, rng):
    """Record Doppler of a stationary reflector in 2^-9 m/s, folded when unfolding is on."""
    true = -sum(a * b for a, b in zip(u, velocity)) / (131072 * 4) + rng.uniform(-2, 2)
    if unfold:
        period = 2 * vunamb
        true = (true + vunamb) % period - vunamb
    return max(-32768, min(32767, round(true)))


def make_set(rng, dims, cfg, kind):
    velocity = (rng.randint(-120000, 120000), rng.randint(-60000, 60000),
                rng.randint(-4000, 4000) if dims == 3 else 0)
    gen = direction(rng, dims)
    rows = [next(gen) for _ in range(3)]
    if kind == "near_singular":
        base = rows[0]
        rows[1] = (base[0] + rng.randint(-40, 40), base[1] + rng.randint(-40, 40), base[2] + rng.randint(-40, 40))
        rows[1] = tuple(max(-131072, min(131071, c)) for c in rows[1])
    elif kind == "singular":
        rows[1] = rows[0]
    elif kind == "saturating":
        base = rows[0]
        rows[1] = tuple(max(-131072, min(131071, c + rng.randint(-400, 400))) for c in base)
        velocity = (rng.choice((-1, 1)) * 500000, rng.randint(-200000, 200000), 0)
    dopplers = [doppler_for(u, velocity, cfg["vunamb"], cfg["unfold"], rng) for u in rows]
    if kind == "saturating":
        dopplers = [rng.randint(-32768, 32767) for _ in rows]
    if dims == 2:
        rows[2] = (0, 0, 0)
        dopplers[2] = 0
    return list(zip(rows, dopplers))


def set_references(ordinal, cfg, vp):
    """Unfolding references of one set in trial order, None when nothing is unfolded."""
    if not cfg["unfold"]:
        return [None]
    if cfg["prior_valid"] and ordinal % 2 == 0:
        return [vp]
    k = cfg["alias_k"]
    return [(solver_ref.sat(4 * t * cfg["alias_step"], 20), 0, 0) for t in range(-k, k + 1)]


def make_wrap_set(rng, dims, cfg, reference):
    """Random set with one sample whose residual against the reference sits exactly on a wrap boundary.

    The sample is placed so that moving the y component of the reference by one LSB
    moves rnd(u . v, 17) across the boundary, which needs uy nonzero.
    """
    period = 8 * cfg["vunamb"]
    half = 4 * cfg["vunamb"]
    samples = make_set(rng, dims, cfg, "random")
    slot = rng.randrange(dims)
    gen = direction(rng, dims)
    for _ in range(100000):
        u = next(gen)
        p = sum(a * b for a, b in zip(u, reference))
        q = solver_ref.rnd(p, 17)
        below = solver_ref.rnd(p - u[1], 17)
        above = solver_ref.rnd(p + u[1], 17)
        # r + VU a multiple of P with r falling by one, or r + VU + 1 with r rising by one
        if (below < q or above < q) and q % 4 == 0:
            offset = half + q
        elif (below > q or above > q) and q % 4 == 3:
            offset = half + q + 1
        else:
            continue
        step = period // 4
        base = -offset // 4
        d = base + step * round((samples[slot][1] - base) / step)
        while d > 32767:
            d -= step
        while d < -32768:
            d += step
        samples[slot] = (u, d)
        r = 4 * d + q
        assert (r + half) % period in (0, period - 1), "wrap set off the boundary"
        return samples
    raise RuntimeError("no direction reaches a wrap boundary")


def random_config(rng, dims, unfold, prior_valid, alias_k):
    vunamb = rng.randint(2000, 40000)
    return dict(
        dims=dims, sensor=rng.randrange(6), prior_valid=prior_valid,
        speed=rng.randint(-60000, 60000), yaw=rng.randint(-80000, 80000),
        mount_x=rng.randint(-6000, 6000), mount_y=rng.randint(-2000, 2000),
        envelope=rng.randint(100, 20000), unfold=unfold, alias_k=alias_k,
        alias_step=rng.randint(1, 2 * vunamb - 1), vunamb=vunamb,
        cond_thr=rng.choice((0, 1, 64, 0x800)),
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args, plusargs = parser.parse_known_args()
    seed = 1
    wrap_fits = False
    for arg in plusargs:
        if arg.startswith("+seed="):
            seed = int(arg.split("=", 1)[1])
        elif arg == "+wrap_sets":
            wrap_fits = True
    rng = random.Random(seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    print(f"solver_prep: seed {seed}")

    fits = []
    for dims in (2, 3):
        for unfold in (0, 1):
            for prior_valid in (0, 1):
                for alias_k in ((0, 1, 3) if unfold else (0,)):
                    fits.append(random_config(rng, dims, unfold, prior_valid, alias_k))
    for _ in range(4):
        fits.append(random_config(rng, rng.choice((2, 3)), rng.randint(0, 1), rng.randint(0, 1),
                                  rng.randint(0, 3)))
    # Directed corner fits with a small conditioning threshold
    for dims in (2, 3):
        cfg = random_config(rng, dims, 0, 1, 0)
        cfg["cond_thr"] = 1
        cfg["directed"] = True
        fits.append(cfg)
        cfg = random_config(rng, dims, 0, 0, 0)
        cfg["cond_thr"] = 0
        cfg["directed"] = True
        fits.append(cfg)
    # Directed fits with samples on a wrap boundary of their reference
    if wrap_fits:
        for dims in (2, 3):
            for prior_valid in (0, 1):
                cfg = random_config(rng, dims, 1, prior_valid, rng.randint(0, 3))
                cfg["vunamb"] = rng.randint(512, 30000)
                cfg["alias_step"] = rng.randint(1, 2 * cfg["vunamb"] - 1)
                cfg["cond_thr"] = 1
                cfg["wrap"] = True
                fits.append(cfg)
        print("solver_prep: 4 fits with samples on a wrap boundary")

    fit_lines = []
    set_lines = []
    expect_lines = []
    cross_checked = 0
    cross_failed = 0
    for cfg in fits:
        dims = cfg["dims"]
        vp = solver_ref.prior_velocity(cfg["speed"], cfg["yaw"], cfg["mount_x"], cfg["mount_y"])
        expected = []
        if cfg["prior_valid"]:
            expected.append((vp, False, True, False))
        sets = []
        kinds = ["random"] * 40
        if cfg.get("directed"):
            kinds = ["near_singular"] * 10 + ["saturating"] * 20 + ["singular"] * 3 + ["random"] * 10
            rng.shuffle(kinds)
        if cfg.get("wrap"):
            kinds = ["wrap"] * 40
        for ordinal, kind in enumerate(kinds):
            if kind == "wrap":
                samples = make_wrap_set(rng, dims, cfg, rng.choice(set_references(ordinal, cfg, vp)))
            else:
                samples = make_set(rng, dims, cfg, kind)
            sets.append(samples)
            hyps = solver_ref.set_hypotheses(samples, ordinal, dims, cfg, vp)
            for velocity, first in hyps:
                tag = bool(cfg["prior_valid"]) and solver_ref.envelope_out(velocity, vp, cfg["envelope"], dims)
                expected.append((velocity, tag, first, False))
            # Cross-check with the reference model where it is defined
            if hem_model is not None and not (cfg["cond_thr"] == 0 and kind == "singular"):
                model_samples = [(u[0], u[1], u[2] if dims == 3 else 0, d) for u, d in samples]
                model = hem_model.hypotheses_for_set(
                    model_samples, ordinal, dims, cfg["cond_thr"], bool(cfg["unfold"]),
                    bool(cfg["prior_valid"]), cfg["alias_k"], cfg["alias_step"], vp,
                    8 * cfg["vunamb"] if cfg["unfold"] else 0)
                cross_checked += 1
                if [tuple(v) for v in model] != [v for v, _ in hyps]:
                    cross_failed += 1
        expected.append(((0, 0, 0), False, False, True))
        word = (cfg["dims"] == 3) | (cfg["sensor"] << 1) | (cfg["prior_valid"] << 4)
        word |= (cfg["unfold"] << 5) | (cfg["alias_k"] << 6) | ((cfg["speed"] & 0xFFFFF) << 8)
        word |= (cfg["yaw"] & 0xFFFFF) << 28
        word |= (cfg["mount_x"] & 0xFFFF) << 48
        word |= (cfg["mount_y"] & 0xFFFF) << 64
        word |= cfg["envelope"] << 80
        word |= cfg["alias_step"] << 100
        word |= cfg["vunamb"] << 116
        word |= cfg["cond_thr"] << 132
        word |= len(sets) << 148
        word |= len(expected) << 160
        fit_lines.append(f"{word:048x}")
        for ordinal, samples in enumerate(sets):
            value = ordinal
            position = 11
            for u, _ in samples:
                for component in u:
                    value |= (component & 0x3FFFF) << position
                    position += 18
            for _, d in samples:
                value |= (d & 0xFFFF) << position
                position += 16
            set_lines.append(f"{value:060x}")
        for velocity, tag, first, eos in expected:
            value = 0
            for c, component in enumerate(velocity):
                value |= (component & 0xFFFFF) << (20 * c)
            value |= (int(tag) << 60) | (int(first) << 61) | (int(eos) << 62)
            expect_lines.append(f"{value:016x}")
    fit_lines.append("f" * 48)
    (out / "fits.hex").write_text("\n".join(fit_lines) + "\n")
    (out / "sets.hex").write_text("\n".join(set_lines) + "\n")
    (out / "expect.hex").write_text("\n".join(expect_lines) + "\n")
    print(f"solver_prep: {len(fits)} fits, {len(set_lines)} sets, {len(expect_lines)} expected transfers")
    if hem_model is None:
        print("solver_prep: reference model not importable, cross-check skipped")
    else:
        print(f"solver_prep: cross-check with the reference model, {cross_checked} sets, "
              f"{cross_failed} differ")
        if cross_failed:
            sys.exit(1)


if __name__ == "__main__":
    main()
