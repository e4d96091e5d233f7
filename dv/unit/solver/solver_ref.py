"""Minimal solve written from the microarchitecture specification, exact rational arithmetic."""

import math
from fractions import Fraction

VEL_MIN = -(1 << 19)
VEL_MAX = (1 << 19) - 1
DEG2RAD = 73204


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def prior_velocity(speed, yaw, mount_x, mount_y):
    vpx = sat(2 * speed - rnd(yaw * mount_y * DEG2RAD, 31), 20)
    vpy = sat(rnd(yaw * mount_x * DEG2RAD, 31), 20)
    return (vpx, vpy, 0)


def unfold(u, d, reference, period):
    """d' = 4 d - n P with n from the wrap of r = 4 d + rnd(u . v, 17)."""
    r = 4 * d + rnd(sum(a * b for a, b in zip(u, reference)), 17)
    n = math.floor(Fraction(r + period // 2, period))
    return 4 * d - n * period


def det(rows):
    (a, b, c), (d, e, f), (g, h, i) = rows
    return a * (e * i - f * h) - b * (d * i - f * g) + c * (d * h - e * g)


def quotient(numerator, denominator):
    """sat(floor(N 2^17 / D + 1/2), 20) as an exact rational floor."""
    return sat(math.floor(Fraction(numerator * (1 << 17), denominator) + Fraction(1, 2)), 20)


def solve(rows, rhs, dims, cond_thr):
    """Velocity of one minimal set, or None when it is dropped."""
    if dims == 2:
        matrix = [[rows[0][0], rows[0][1], 0], [rows[1][0], rows[1][1], 0], [0, 0, 1]]
        vector = [rhs[0], rhs[1], 0]
        limit = cond_thr * (1 << 18)
    else:
        matrix = [list(row) for row in rows]
        vector = list(rhs)
        limit = cond_thr * (1 << 35)
    determinant = det(matrix)
    if abs(determinant) < limit or determinant == 0:
        return None
    velocity = []
    for column in range(3):
        replaced = [row[:column] + [vector[j]] + row[column + 1:] for j, row in enumerate(matrix)]
        velocity.append(quotient(det(replaced), determinant))
    if dims == 2:
        velocity[2] = 0
    return tuple(velocity)


def set_hypotheses(samples, ordinal, dims, cfg, vp):
    """Hypotheses of one delivered set in order, as (velocity, set_first)."""
    period = 8 * cfg["vunamb"]
    if not cfg["unfold"]:
        references = [None]
    elif cfg["prior_valid"] and ordinal % 2 == 0:
        references = [vp]
    else:
        k = cfg["alias_k"]
        references = [(sat(4 * t * cfg["alias_step"], 20), 0, 0) for t in range(-k, k + 1)]
    result = []
    for position, reference in enumerate(references):
        rows = []
        rhs = []
        for u, d in samples[:dims]:
            unfolded = 4 * d if reference is None else unfold(u, d, reference, period)
            rows.append(list(u))
            rhs.append(-unfolded)
        velocity = solve(rows, rhs, dims, cfg["cond_thr"])
        if velocity is None:
            return []
        result.append((velocity, position == 0))
    return result


def envelope_out(velocity, vp, envelope, dims):
    components = 3 if dims == 3 else 2
    return any(abs(velocity[c] - vp[c]) > 2 * envelope for c in range(components))
