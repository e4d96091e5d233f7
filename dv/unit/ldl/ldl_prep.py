#!/usr/bin/env python3
"""Write systems and expected solutions for the LDL engine unit test."""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))
from dv.model import emf  # noqa: E402

N = 5
TRI = 15


def parse_plusargs(items):
    values = {}
    for item in items:
        if not item.startswith("+"):
            raise SystemExit(f"ldl_prep: '{item}' is not a plusarg")
        key, _, value = item[1:].partition("=")
        values[key] = value
    return values


def tri_index(j, k):
    return emf.upper_index(j, k)


def to_value(number):
    """A Python float rounded to a value through a 40-bit integer."""
    if number == 0.0:
        return emf.ZERO
    frac, exp = math.frexp(abs(number))
    whole = int(round(frac * (1 << 40)))
    return emf.fl(-whole if number < 0 else whole, exp - 40)


def random_value(rng, low=-20, high=20):
    if rng.randrange(20) == 0:
        return emf.ZERO
    return (rng.randrange(2), rng.randrange(emf.MANT_MIN, emf.MANT_LIMIT), rng.randint(low, high) - 29)


def spd(rng, n, scales, deficient=None, negative=None):
    """Gram matrix of random vectors, scaled per state; optionally rank-deficient or indefinite."""
    dims = n + rng.randint(0, 3)
    vectors = [[rng.gauss(0.0, 1.0) for _ in range(dims)] for _ in range(n)]
    if deficient is not None and deficient > 0:
        mix = [rng.gauss(0.0, 1.0) for _ in range(deficient)]
        vectors[deficient] = [sum(mix[i] * vectors[i][d] for i in range(deficient)) for d in range(dims)]
    if deficient == 0:
        vectors[0] = [0.0] * dims
    gram = [[sum(vectors[i][d] * vectors[j][d] for d in range(dims)) for j in range(n)] for i in range(n)]
    if negative is not None:
        gram[negative][negative] = -abs(gram[negative][negative]) - 0.5
    return [[gram[i][j] * scales[i] * scales[j] for j in range(n)] for i in range(n)]


def schur(full, k):
    """float64 pivot of state k without its diagonal: a^T A^-1 a over states below k."""
    if k == 0:
        return 0.0
    block = [row[:k] for row in full[:k]]
    column = [full[i][k] for i in range(k)]
    # Solve block y = column by Gaussian elimination
    size = k
    aug = [block[i][:] + [column[i]] for i in range(size)]
    for c in range(size):
        pivot = aug[c][c]
        for r in range(c + 1, size):
            factor = aug[r][c] / pivot
            for m in range(c, size + 1):
                aug[r][m] -= factor * aug[c][m]
    y = [0.0] * size
    for r in reversed(range(size)):
        y[r] = (aug[r][size] - sum(aug[r][m] * y[m] for m in range(r + 1, size))) / aug[r][r]
    return sum(column[i] * y[i] for i in range(size))


def threshold_cases(rng, n, k, shift):
    """Systems whose pivot k sits just either side of A[k][k] 2^-shift."""
    scales = [2.0 ** rng.randint(-4, 4) for _ in range(N)]
    full = spd(rng, n, scales)
    matrix = [random_value(rng) for _ in range(TRI)]
    for j in range(n):
        for m in range(j, n):
            matrix[tri_index(j, m)] = to_value(full[j][m])
    used = [[emf.to_float(matrix[tri_index(i, j)]) for j in range(n)] for i in range(n)]
    target = to_value(schur(used, k) / (1.0 - 2.0 ** -shift))
    rhs = [random_value(rng) for _ in range(N)]
    fallback = [random_value(rng) for _ in range(N)]
    inverse = rng.randrange(2)

    def fails(mant):
        trial = list(matrix)
        trial[tri_index(k, k)] = (0, mant, target[2])
        return (emf.ldl_solve(n, trial, rhs, fallback, 0, 0)[1] >> k) & 1

    # Walk the diagonal magnitude to the first value whose pivot passes
    low = max(emf.MANT_MIN, target[1] - 4096)
    high = min(emf.MANT_LIMIT - 1, target[1] + 4096)
    if not fails(low) or fails(high):
        return []
    while high - low > 1:
        middle = (low + high) // 2
        if fails(middle):
            low = middle
        else:
            high = middle
    cases = []
    for mant in (low - 1, low, high, high + 1):
        if emf.MANT_MIN <= mant < emf.MANT_LIMIT:
            trial = list(matrix)
            trial[tri_index(k, k)] = (0, mant, target[2])
            cases.append((n, 0, inverse, trial, rhs, fallback))
    return cases


def make_case(rng, kind):
    n = rng.randint(2, N)
    held = 0
    inverse = rng.randrange(2)
    scales = [2.0 ** rng.randint(-12, 12) for _ in range(N)]
    matrix = [random_value(rng) for _ in range(TRI)]
    if kind == "spd":
        full = spd(rng, n, scales)
    elif kind == "deficient":
        full = spd(rng, n, scales, deficient=rng.randrange(n))
    elif kind == "indefinite":
        full = spd(rng, n, scales, negative=rng.randrange(n))
    elif kind == "zero":
        full = [[0.0] * n for _ in range(n)]
    elif kind == "random":
        full = None
    elif kind == "wide":
        scales = [2.0 ** rng.randint(-200, 200) for _ in range(N)]
        full = spd(rng, n, scales)
    else:
        raise ValueError(kind)
    if full is not None:
        for j in range(n):
            for k in range(j, n):
                matrix[tri_index(j, k)] = to_value(full[j][k])
    if rng.randrange(3) == 0:
        held = rng.randrange(1 << N)
    rhs = [random_value(rng) for _ in range(N)]
    fallback = [random_value(rng) for _ in range(N)]
    return n, held, inverse, matrix, rhs, fallback


def values(rng, count):
    return [random_value(rng) for _ in range(count)]


def relative_off_cases(rng, count):
    """Systems solved with the relative pivot test off, as the calibration step solves."""
    cases = []

    # Repeat the relative threshold cases, whose pivots below A[k][k] 2^-10 pass with the test off
    for n in range(2, N + 1):
        for k in range(1, n):
            cases.extend(threshold_cases(rng, n, k, 10))

    # A = [[1, v], [v, v^2]] gives d = 0 exactly, which fails; one and two units more pass
    for scale in (0, 5, -9, 60):
        for n, held, first, second in ((2, 0, 0, 1), (3, 0b001, 1, 2), (5, 0b00100, 3, 4)):
            matrix = values(rng, TRI)
            matrix[tri_index(first, first)] = emf.ONE
            side = (rng.randrange(2), rng.randrange(emf.MANT_MIN, emf.MANT_LIMIT), scale - 29)
            matrix[tri_index(first, second)] = side
            square = emf.fmul(side, side)
            for nudge in (0, 1, 2, -1):
                trial = list(matrix)
                trial[tri_index(second, second)] = (0, square[1] + nudge, square[2])
                cases.append((n, held, rng.randrange(2), trial, values(rng, N), values(rng, N)))

    # Three states with the inverse and nothing held, the calibration's solve
    for kind in ("spd", "deficient", "indefinite", "wide", "zero"):
        for _ in range(6):
            n, _, _, matrix, rhs, _ = make_case(rng, kind)
            cases.append((3, 0, 1, matrix, rhs, [emf.ZERO] * N))
    kinds = ("spd", "deficient", "deficient", "indefinite", "zero", "random", "wide")
    while len(cases) < count:
        cases.append(make_case(rng, rng.choice(kinds)))
    return [(n, held, inverse, 1, matrix, rhs, fallback) for n, held, inverse, matrix, rhs, fallback in cases]


def floor_cases(rng, count):
    """Systems with a pivot floor: at the pivot of one state exactly, a unit either side, and trace floors."""
    cases = []

    # The pivot of state 0 is A[0][0], and of state 1 with nothing held sub(A11, mul(A01, mul(A01, recip(A00))))
    for n in range(2, N + 1):
        for k in (0, 1):
            for _ in range(3):
                scales = [2.0 ** rng.randint(-8, 8) for _ in range(N)]
                full = spd(rng, n, scales)
                matrix = [random_value(rng) for _ in range(TRI)]
                for j in range(n):
                    for m in range(j, n):
                        matrix[tri_index(j, m)] = to_value(full[j][m])
                a00 = matrix[tri_index(0, 0)]
                if k == 0:
                    pivot = a00
                else:
                    a01 = matrix[tri_index(0, 1)]
                    pivot = emf.fsub(matrix[tri_index(1, 1)], emf.fmul(a01, emf.fmul(a01, emf.frecip(a00))))
                if pivot[0] == 1 or pivot[1] == 0:
                    continue
                for nudge in (0, 1, -1):
                    mant = pivot[1] + nudge
                    if emf.MANT_MIN <= mant < emf.MANT_LIMIT:
                        floor = (0, mant, pivot[2])
                        cases.append((n, 0, rng.randrange(2), rng.randrange(2), floor, matrix,
                                      values(rng, N), values(rng, N)))

    # Floors of the trace times 2^-10 and 2^-4 on well and poorly conditioned systems
    kinds = ("spd", "deficient", "wide", "indefinite")
    while len(cases) < count:
        n, held, inverse, matrix, rhs, fallback = make_case(rng, rng.choice(kinds))
        trace = emf.ZERO
        for j in range(n):
            trace = emf.fadd(trace, matrix[tri_index(j, j)])
        shift = rng.choice([-10, -10, -4, -2, 0])
        floor = (trace[0], trace[1], trace[2] + shift) if trace[1] and not trace[0] else random_value(rng)
        if floor[0] == 1:
            floor = emf.ZERO
        cases.append((n, held, inverse, rng.randrange(2), floor, matrix, rhs, fallback))
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    options, rest = parser.parse_known_args()
    plusargs = parse_plusargs(rest)
    seed = int(plusargs.get("seed", "1"))
    count = int(plusargs.get("count", "400"))
    rng = random.Random(seed)

    cases = []
    # Each size with and without the inverse, nothing held
    for n in range(2, N + 1):
        for inverse in (0, 1):
            scales = [1.0] * N
            full = spd(rng, n, scales)
            matrix = [random_value(rng) for _ in range(TRI)]
            for j in range(n):
                for k in range(j, n):
                    matrix[tri_index(j, k)] = to_value(full[j][k])
            cases.append((n, 0, inverse, matrix, [random_value(rng) for _ in range(N)],
                          [random_value(rng) for _ in range(N)]))
    # Every pivot fails in turn, by rank deficiency and by a negative diagonal
    for n in range(2, N + 1):
        for k in range(n):
            for build in ("deficient", "negative"):
                scales = [2.0 ** rng.randint(-6, 6) for _ in range(N)]
                if build == "deficient":
                    full = spd(rng, n, scales, deficient=k)
                else:
                    full = spd(rng, n, scales, negative=k)
                matrix = [random_value(rng) for _ in range(TRI)]
                for j in range(n):
                    for m in range(j, n):
                        matrix[tri_index(j, m)] = to_value(full[j][m])
                cases.append((n, 0, 1, matrix, [random_value(rng) for _ in range(N)],
                              [random_value(rng) for _ in range(N)]))
    # Zero matrices, everything held, nothing held
    for n in range(2, N + 1):
        zero = [emf.ZERO] * TRI
        cases.append((n, 0, 1, zero, [random_value(rng) for _ in range(N)], [random_value(rng) for _ in range(N)]))
        cases.append((n, (1 << N) - 1, 1, [random_value(rng) for _ in range(TRI)],
                      [random_value(rng) for _ in range(N)], [random_value(rng) for _ in range(N)]))
    # Pivots within a few units of A[k][k] 2^-10 and 2^-9, on both sides
    before = len(cases)
    for n in range(2, N + 1):
        for k in range(1, n):
            for shift in (10, 9, 10):
                cases.extend(threshold_cases(rng, n, k, shift))
    # Pivots exactly at A[k][k] 2^-10 pass: A = [[1, 1023 v], [1023 v, 1047552 v^2]] gives d = 1023 v^2
    for scale in (0, 3, -7, 40):
        for n, held, first, second in ((2, 0, 0, 1), (3, 0b001, 1, 2), (5, 0b10101, 1, 3)):
            matrix = [random_value(rng) for _ in range(TRI)]
            matrix[tri_index(first, first)] = emf.ONE
            matrix[tri_index(first, second)] = emf.fl(1023, scale)
            matrix[tri_index(second, second)] = emf.fl(1047552, 2 * scale)
            for nudge in (0, 1, -1):
                trial = list(matrix)
                value = trial[tri_index(second, second)]
                trial[tri_index(second, second)] = (0, value[1] + nudge, value[2])
                cases.append((n, held, rng.randrange(2), trial, [random_value(rng) for _ in range(N)],
                              [random_value(rng) for _ in range(N)]))
    print(f"ldl_prep: {len(cases) - before} systems at the pivot threshold")
    kinds = ("spd", "spd", "spd", "deficient", "indefinite", "zero", "random", "wide")
    while len(cases) < count:
        cases.append(make_case(rng, rng.choice(kinds)))
    cases = [(n, held, inverse, 0, emf.ZERO, matrix, rhs, fallback)
             for n, held, inverse, matrix, rhs, fallback in cases]

    # Systems with the relative test off, drawn from a stream of their own
    relative_off = relative_off_cases(random.Random(seed + 7919), count // 4)
    print(f"ldl_prep: {len(relative_off)} systems with the relative pivot test off")
    cases += [(n, held, inverse, rel_off, emf.ZERO, matrix, rhs, fallback)
              for n, held, inverse, rel_off, matrix, rhs, fallback in relative_off]

    # Systems with a floor, from a stream of their own
    floored = floor_cases(random.Random(seed + 104729), count // 4)
    print(f"ldl_prep: {len(floored)} systems with a pivot floor")
    cases += floored

    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    failures = [0] * N
    lines = []
    for n, held, inverse, rel_off, floor, matrix, rhs, fallback in cases:
        x5, failed, inverse15 = emf.ldl_solve(n, matrix, rhs, fallback, held, inverse, relative=not rel_off,
                                              floor=floor)
        for k in range(N):
            failures[k] += (failed >> k) & 1
        words = [n, held, inverse, rel_off, emf.pack(floor)] + [emf.pack(v) for v in matrix + rhs + fallback]
        words += [emf.pack(v) for v in x5] + [failed] + [emf.pack(v) for v in inverse15]
        lines.append(" ".join("%x" % w for w in words) + "\n")
    (out / "systems.txt").write_text("".join(lines))
    print(f"ldl_prep: seed {seed}, {len(cases)} systems written to {out / 'systems.txt'}")
    print("ldl_prep: failed pivots by state " + " ".join(str(f) for f in failures))


if __name__ == "__main__":
    main()
