#!/usr/bin/env python3
"""Write operands and expected results for the floating-point unit test."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))
from dv.model import emf  # noqa: E402

OP_MUL = 0
OP_ADD = 1
OP_SUB = 2
OP_RECIP = 3
OP_FL48 = 4
OP_TOFIX32 = 5
OP_FL20 = 6
OP_TOFIX16 = 7
OP_NAMES = ("mul", "add", "sub", "recip", "fl48", "tofix32", "fl20", "tofix16")

MANT_MIN = emf.MANT_MIN
MANT_TOP = emf.MANT_LIMIT - 1


def parse_plusargs(items):
    values = {}
    for item in items:
        if not item.startswith("+"):
            raise SystemExit(f"float_prep: '{item}' is not a plusarg")
        key, _, value = item[1:].partition("=")
        values[key] = value
    return values


def value(rng, exp_low=-512, exp_high=511, zero_pct=3):
    if rng.randrange(100) < zero_pct:
        return emf.ZERO
    mant = rng.choice([
        rng.randrange(MANT_MIN, emf.MANT_LIMIT),
        MANT_MIN,
        MANT_TOP,
        MANT_MIN + rng.randrange(4),
        MANT_TOP - rng.randrange(4),
    ])
    return (rng.randrange(2), mant, rng.randint(exp_low, exp_high))


def wide_value(rng):
    """A value over the whole exponent range or near zero exponent."""
    if rng.randrange(2):
        return value(rng)
    return value(rng, -40, 40)


def mul_cases(rng, count):
    cases = []
    # Products just under 2^59 round up to 2^30 and carry into the exponent
    for _ in range(40):
        ma = rng.randrange(MANT_MIN, emf.MANT_LIMIT)
        mb = -(-((1 << 59) - (1 << 28)) // ma)
        if MANT_MIN <= mb < emf.MANT_LIMIT and ma * mb < (1 << 59):
            cases.append(((rng.randrange(2), ma, rng.randint(-60, 60)), (rng.randrange(2), mb, rng.randint(-60, 60))))
    # Exponent saturation both ways and the edges around it
    for ea, eb in ((511, 511), (511, -30), (300, 200), (256, 225), (256, 226), (-512, -512),
                   (-300, -270), (-256, -286), (-256, -285), (-256, -287), (-483, -59), (-482, -59)):
        for _ in range(4):
            cases.append(((rng.randrange(2), rng.choice([MANT_MIN, MANT_TOP, rng.randrange(MANT_MIN, MANT_TOP)]), ea),
                          (rng.randrange(2), rng.choice([MANT_MIN, MANT_TOP, rng.randrange(MANT_MIN, MANT_TOP)]), eb)))
    cases.append((emf.ONE, emf.ONE))
    cases.append((emf.ZERO, emf.ONE))
    cases.append((emf.ONE, emf.ZERO))
    cases.append((emf.ZERO, emf.ZERO))
    while len(cases) < count:
        cases.append((wide_value(rng), wide_value(rng)))
    return [(OP_MUL, a, b, emf.fmul(a, b)) for a, b in cases]


def add_cases(rng, count, subtract):
    cases = []
    # Exponent gaps around the magnitude width
    for gap in (0, 1, 2, 28, 29, 30, 31, 32, 100, 1023):
        for _ in range(12):
            ep = rng.randint(-512, 511)
            eq = ep - gap
            if eq < -512:
                ep, eq = -512 + gap, -512
                if ep > 511:
                    ep, eq = 511, -512
            a = value(rng, ep, ep, 0)
            b = value(rng, eq, eq, 0)
            cases.append((a, b) if rng.randrange(2) else (b, a))
    # Cancellation to zero and near cancellation, down to the bottom exponent
    for _ in range(40):
        a = value(rng, -512, 511, 0)
        b = (a[0] ^ (0 if subtract else 1), a[1], a[2])
        cases.append((a, b))
        near = (b[0], min(MANT_TOP, max(MANT_MIN, a[1] + rng.choice([-2, -1, 1, 2]))), a[2])
        cases.append((a, near))
    for _ in range(20):
        a = value(rng, -512, -480, 0)
        b = (a[0] ^ (0 if subtract else 1), rng.randrange(MANT_MIN, emf.MANT_LIMIT), a[2])
        cases.append((a, b))
    # Sums that carry past 2^30 and saturate at the top exponent
    for _ in range(20):
        a = value(rng, 505, 511, 0)
        b = (a[0] ^ (1 if subtract else 0), rng.randrange(MANT_MIN, emf.MANT_LIMIT), a[2] - rng.randrange(3))
        cases.append((a, b))
    for _ in range(10):
        a = (0, MANT_TOP, 511)
        cases.append((a, (1 if subtract else 0, MANT_TOP, 511)))
    cases.append((emf.ZERO, emf.ZERO))
    cases.append((emf.ZERO, value(rng, zero_pct=0)))
    cases.append((value(rng, zero_pct=0), emf.ZERO))
    while len(cases) < count:
        if rng.randrange(3):
            exp = rng.randint(-512, 511)
            a = value(rng, max(-512, exp - 35), min(511, exp + 35))
            b = value(rng, max(-512, exp - 35), min(511, exp + 35))
        else:
            a, b = wide_value(rng), wide_value(rng)
        cases.append((a, b))
    if subtract:
        return [(OP_SUB, a, b, emf.fsub(a, b)) for a, b in cases]
    return [(OP_ADD, a, b, emf.fadd(a, b)) for a, b in cases]


def recip_cases(rng, count):
    cases = []
    for mant in (MANT_MIN, MANT_MIN + 1, MANT_TOP, MANT_TOP - 1):
        for exp in (-512, -511, -100, -59, -1, 0, 1, 100, 452, 453, 454, 455, 511):
            cases.append((rng.randrange(2), mant, exp))
    while len(cases) < count:
        cases.append(value(rng, zero_pct=0))
    return [(OP_RECIP, a, emf.ZERO, emf.frecip(a)) for a in cases]


def fl_cases(rng, count, width, op):
    top = 1 << (width - 1)
    cases = []
    for x in (0, 1, -1, 2, -2, top - 1, -top, -top + 1, (1 << 30) - 1, 1 << 30, (1 << 31) - 1,
              -((1 << 31) - 1), (1 << 29) + 1, 3 << 29, (1 << 32) - 1):
        if -top <= x < top:
            for exp in (-512, -511, -500, -30, 0, 20, 480, 481, 482, 493, 494, 511):
                cases.append((x, exp))
    # Values whose rounding carries to 2^30
    for length in range(31, width):
        x = (1 << length) - rng.randrange(1, 1 << (length - 31) + 1) if length > 31 else (1 << 31) - 1
        cases.append((x if rng.randrange(2) else -x, rng.randint(-100, 100)))
    while len(cases) < count:
        length = rng.randint(0, width - 1)
        x = rng.randrange(1 << length) if length else 0
        x = -x - rng.randrange(2) if rng.randrange(2) else x
        x = max(-top, min(top - 1, x))
        exp = rng.randint(-512, 511) if rng.randrange(4) == 0 else rng.randint(-60, 60)
        cases.append((x, exp))
    return [(op, x, exp, emf.fl(x, exp)) for x, exp in cases]


def tofix_cases(rng, count, width, op):
    cases = []
    for mant in (MANT_MIN, MANT_MIN + 1, MANT_TOP, (1 << 29) + (1 << 28), (1 << 29) + (1 << 28) - 1):
        for sign in (0, 1):
            gaps = list(range(-33, -27)) + [-1, 0, 1, 60, 600] + [width - 32 + step for step in range(5)]
            for h in gaps:
                frac = rng.randint(-512, 511)
                exp = frac + h
                if -512 <= exp <= 511:
                    cases.append(((sign, mant, exp), frac))
    # Extreme exponent gaps both ways
    for exp, frac in ((511, -512), (-512, 511), (511, 511), (-512, -512), (0, 0)):
        cases.append(((rng.randrange(2), rng.randrange(MANT_MIN, emf.MANT_LIMIT), exp), frac))
    cases.append((emf.ZERO, 0))
    cases.append((emf.ZERO, -512))
    while len(cases) < count:
        frac = rng.randint(-512, 511) if rng.randrange(4) == 0 else rng.randint(-40, 40)
        h = rng.randint(-40, width - 25)
        exp = max(-512, min(511, frac + h))
        a = value(rng, exp, exp)
        cases.append((a, frac))
    return [(op, a, frac, emf.tofix(a, frac, width)) for a, frac in cases]


def encode(op, first, second, result):
    if op in (OP_FL48, OP_FL20):
        width = 48 if op == OP_FL48 else 20
        return first & ((1 << width) - 1), second & 0x3FF, emf.pack(result)
    if op in (OP_TOFIX32, OP_TOFIX16):
        width = 32 if op == OP_TOFIX32 else 16
        return emf.pack(first), second & 0x3FF, result & ((1 << width) - 1)
    return emf.pack(first), emf.pack(second), emf.pack(result)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    options, rest = parser.parse_known_args()
    plusargs = parse_plusargs(rest)
    seed = int(plusargs.get("seed", "1"))
    count = int(plusargs.get("count", "4000"))
    rng = random.Random(seed)

    groups = [
        mul_cases(rng, count),
        add_cases(rng, count, False),
        add_cases(rng, count, True),
        recip_cases(rng, max(100, count // 10)),
        fl_cases(rng, count, 48, OP_FL48),
        tofix_cases(rng, count, 32, OP_TOFIX32),
        fl_cases(rng, count // 2, 20, OP_FL20),
        tofix_cases(rng, count // 2, 16, OP_TOFIX16),
    ]
    for group in groups:
        for op, first, second, result in group:
            if op not in (OP_FL48, OP_FL20, OP_TOFIX32, OP_TOFIX16):
                for item in (first, second, result):
                    if not emf.is_valid(item):
                        raise SystemExit(f"float_prep: invalid value {item} in {OP_NAMES[op]}")
        rng.shuffle(group)

    # Interleave bursts of each operation so every unit also runs back to back
    lines = []
    while any(groups):
        group = rng.choice([g for g in groups if g])
        burst = rng.randint(1, 24)
        for _ in range(min(burst, len(group))):
            op, first, second, result = group.pop()
            lines.append("%d %x %x %x\n" % ((op,) + encode(op, first, second, result)))

    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "vectors.txt").write_text("".join(lines))
    print(f"float_prep: seed {seed}, {len(lines)} vectors written to {out / 'vectors.txt'}")


if __name__ == "__main__":
    main()
