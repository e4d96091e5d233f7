#!/usr/bin/env python3
"""Write the fits, sets and expected hypotheses of the solver unit test."""

import argparse
import math
import random
import sys
from fractions import Fraction
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[2]))
import solver_ref  # noqa: E402

try:
    from dv.model import hem_model
except ImportError:
    hem_model = None


# ALIAS_STEP is a 16-bit register
STEP_MAX = 0xFFFF
VEL_LIMIT = 1 << 19
DOPPLER_MIN = -32768
DOPPLER_MAX = 32767

# Fit word fields: name, lowest bit, width, signed
FIT_FIELDS = (
    ("dims3", 0, 1, False), ("sensor", 1, 3, False), ("prior_valid", 4, 1, False),
    ("unfold", 5, 1, False), ("alias_k", 6, 2, False), ("speed", 8, 20, True),
    ("yaw", 28, 20, True), ("mount_x", 48, 16, True), ("mount_y", 64, 16, True),
    ("envelope", 80, 20, False), ("alias_step", 100, 16, False), ("vunamb", 116, 16, False),
    ("cond_thr", 132, 16, False), ("sets", 148, 12, False), ("transfers", 160, 16, False),
)


def pack_fit(values):
    """Fit word for the testbench, refusing any value its register field cannot hold."""
    word = 0
    for name, low, width, signed in FIT_FIELDS:
        value = values[name]
        lowest, highest = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if signed else (0, (1 << width) - 1)
        if not lowest <= value <= highest:
            raise ValueError(f"fit field {name} = {value} does not fit {width} bits")
        word |= (value & ((1 << width) - 1)) << low
    return word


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


def exact_quotient(numerator, denominator):
    """Rounded quotient before the 20-bit saturation."""
    return math.floor(Fraction(numerator * (1 << 17), denominator) + Fraction(1, 2))


def padded_matrix(rows, dims):
    if dims == 2:
        return [[rows[0][0], rows[0][1], 0], [rows[1][0], rows[1][1], 0], [0, 0, 1]]
    return [list(row) for row in rows]


def cramer_numerators(matrix, vector):
    return [solver_ref.det([row[:column] + [vector[j]] + row[column + 1:] for j, row in enumerate(matrix)])
            for column in range(3)]


def make_far_set(rng, dims):
    """Nearly parallel first rows and extreme Dopplers, so the quotients fall far outside 20 bits."""
    gen = direction(rng, dims)
    rows = [next(gen) for _ in range(3)]
    spread = rng.choice((2, 16, 128, 1024))
    rows[1] = tuple(max(-131072, min(131071, c + rng.randint(-spread, spread))) for c in rows[0])
    dopplers = [rng.choice((DOPPLER_MIN, DOPPLER_MAX, rng.randint(DOPPLER_MIN, DOPPLER_MAX)))
                for _ in range(3)]
    if dims == 2:
        rows[2] = (0, 0, 0)
        dopplers[2] = 0
    return list(zip(rows, dopplers))


def make_edge_set(rng, dims, cfg, band):
    """Set without unfolding whose quotient of one component lands in a band around the limit.

    The "edge" band is within two of either saturation point, the "over" band is 2^19 to 2^23,
    where the estimate rather than the early test must saturate. One Doppler is solved for.
    """
    limit = cfg["cond_thr"] * (1 << (18 if dims == 2 else 35))
    gen = direction(rng, dims)
    for _ in range(200000):
        rows = [next(gen) for _ in range(3)]
        mix = rng.choice((0.5, 0.8, 0.9, 0.97))
        rows[1] = tuple(round(a * mix + b * (1 - mix)) for a, b in zip(rows[0], rows[1]))
        if dims == 2:
            rows[2] = (0, 0, 0)
        matrix = padded_matrix(rows, dims)
        determinant = solver_ref.det(matrix)
        if determinant == 0 or abs(determinant) < limit:
            continue
        column = rng.randrange(dims)
        sign = rng.choice((-1, 1))
        if band == "edge":
            target = VEL_LIMIT + rng.randint(-2, 1) if sign > 0 else -VEL_LIMIT + rng.randint(-2, 1)
        else:
            target = sign * rng.randint(VEL_LIMIT + 2, 1 << 23)
        cofactors = cramer_numerators(matrix, [1, 0, 0]), cramer_numerators(matrix, [0, 1, 0]), \
            cramer_numerators(matrix, [0, 0, 1])
        weights = [cofactors[j][column] for j in range(dims)]
        free = min((j for j in range(dims) if weights[j]), key=lambda j: abs(weights[j]), default=None)
        if free is None:
            continue
        dopplers = [rng.randint(DOPPLER_MIN, DOPPLER_MAX) for _ in range(3)]
        if dims == 2:
            dopplers[2] = 0
        rest = sum(-4 * dopplers[j] * weights[j] for j in range(dims) if j != free)
        wanted = Fraction(target * determinant, 1 << 17)
        dopplers[free] = round(-(wanted - rest) / (4 * weights[free]))
        if not DOPPLER_MIN <= dopplers[free] <= DOPPLER_MAX:
            continue
        numerator = cramer_numerators(matrix, [-4 * d for d in dopplers])[column]
        quotient = exact_quotient(numerator, determinant)
        if band == "edge" and not (-VEL_LIMIT - 2 <= quotient <= -VEL_LIMIT + 1
                                   or VEL_LIMIT - 2 <= quotient <= VEL_LIMIT + 1):
            continue
        if band == "over" and abs(quotient) <= VEL_LIMIT + 1:
            continue
        return list(zip(rows, dopplers))
    raise RuntimeError(f"no set reaches the {band} band")


def tally_quotients(tally, samples, ordinal, dims, cfg, vp):
    """Count components by dimension, sign and distance of the exact quotient from the limit."""
    for reference in set_references(ordinal, cfg, vp):
        rhs = []
        for u, d in samples[:dims]:
            rhs.append(-(4 * d if reference is None else solver_ref.unfold(u, d, reference, 8 * cfg["vunamb"])))
        matrix = padded_matrix([u for u, _ in samples], dims)
        determinant = solver_ref.det(matrix)
        if determinant == 0 or abs(determinant) < cfg["cond_thr"] * (1 << (18 if dims == 2 else 35)):
            return
        numerators = cramer_numerators(matrix, rhs + [0] * (3 - dims))
        for column in range(dims):
            quotient = exact_quotient(numerators[column], determinant)
            sign = "+" if quotient > 0 else "-"
            if VEL_LIMIT - 2 <= quotient <= VEL_LIMIT + 1 or -VEL_LIMIT - 2 <= quotient <= -VEL_LIMIT + 1:
                tally[(dims, sign, "edge")] += 1
            elif quotient > VEL_LIMIT + 1 or quotient < -VEL_LIMIT - 2:
                band = "far" if abs(quotient) >= (1 << 23) else "over"
                tally[(dims, sign, band)] += 1


def random_config(rng, dims, unfold, prior_valid, alias_k):
    vunamb = rng.randint(2000, 40000)
    return dict(
        dims=dims, sensor=rng.randrange(6), prior_valid=prior_valid,
        speed=rng.randint(-60000, 60000), yaw=rng.randint(-80000, 80000),
        mount_x=rng.randint(-6000, 6000), mount_y=rng.randint(-2000, 2000),
        envelope=rng.randint(100, 20000), unfold=unfold, alias_k=alias_k,
        alias_step=rng.randint(1, min(2 * vunamb - 1, STEP_MAX)), vunamb=vunamb,
        cond_thr=rng.choice((0, 1, 64, 0x800)),
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args, plusargs = parser.parse_known_args()
    seed = 1
    wrap_fits = False
    saturate_fits = False
    for arg in plusargs:
        if arg.startswith("+seed="):
            seed = int(arg.split("=", 1)[1])
        elif arg == "+wrap_sets":
            wrap_fits = True
        elif arg == "+saturate":
            saturate_fits = True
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
                cfg["alias_step"] = rng.randint(1, min(2 * cfg["vunamb"] - 1, STEP_MAX))
                cfg["cond_thr"] = 1
                cfg["wrap"] = True
                fits.append(cfg)
        print("solver_prep: 4 fits with samples on a wrap boundary")
    # Directed fits with quotients at and far beyond the saturation point
    if saturate_fits:
        for dims in (2, 3):
            for unfold in (0, 1):
                for prior_valid in (0, 1):
                    cfg = random_config(rng, dims, unfold, prior_valid, rng.randint(1, 3) if unfold else 0)
                    cfg["vunamb"] = rng.randint(30000, STEP_MAX)
                    cfg["alias_step"] = rng.randint(STEP_MAX - 8000, STEP_MAX)
                    cfg["cond_thr"] = rng.choice((0, 1))
                    cfg["saturate"] = True
                    fits.append(cfg)
        print("solver_prep: 8 fits with quotients at and beyond the saturation point")

    fit_lines = []
    set_lines = []
    expect_lines = []
    cross_checked = 0
    tally = {(dims, sign, band): 0 for dims in (2, 3) for sign in "+-" for band in ("edge", "over", "far")}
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
        if cfg.get("saturate"):
            kinds = ["far"] * 40
            if not cfg["unfold"]:
                kinds = ["edge"] * 20 + ["over"] * 10 + ["far"] * 10
            rng.shuffle(kinds)
        for ordinal, kind in enumerate(kinds):
            if kind == "wrap":
                samples = make_wrap_set(rng, dims, cfg, rng.choice(set_references(ordinal, cfg, vp)))
            elif kind == "far":
                samples = make_far_set(rng, dims)
            elif kind in ("edge", "over"):
                samples = make_edge_set(rng, dims, cfg, kind)
            else:
                samples = make_set(rng, dims, cfg, kind)
            sets.append(samples)
            if cfg.get("saturate"):
                tally_quotients(tally, samples, ordinal, dims, cfg, vp)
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
        fields = dict(cfg, dims3=int(dims == 3), sets=len(sets), transfers=len(expected))
        word = pack_fit(fields)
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
    if saturate_fits:
        # Fail when any saturation bin was not reached
        print("solver_prep: saturating components " +
              ", ".join(f"{d}-D {sign}{band} {count}" for (d, sign, band), count in tally.items()))
        empty = [key for key, count in tally.items() if count == 0]
        if empty:
            print(f"solver_prep: saturation bins not reached: {empty}")
            sys.exit(1)
    if hem_model is None:
        print("solver_prep: reference model not importable, cross-check skipped")
    else:
        print(f"solver_prep: cross-check with the reference model, {cross_checked} sets, "
              f"{cross_failed} differ")
        if cross_failed:
            sys.exit(1)


if __name__ == "__main__":
    main()
