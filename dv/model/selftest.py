#!/usr/bin/env python3
# Reference model self-checks

import math
import random
import sys
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import hem_model, registers, scenes  # noqa: E402
from model.fixed import cordic, cordic_float, sat, sensor_direction, trig, vehicle_direction  # noqa: E402

RESULTS = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        RESULTS["passed"] += 1
        print(f"PASS {name} {detail}".rstrip(), flush=True)
    else:
        RESULTS["failed"] += 1
        print(f"FAIL {name} {detail}".rstrip(), flush=True)


# CORDIC and directions

def test_cordic():
    worst = 0.0
    largest = 0
    for angle in range(65536):
        largest = max(largest, *(abs(value) for value in cordic(angle)))
        c, s = trig(angle)
        fc, fs = cordic_float(angle)
        worst = max(worst, abs(c - fc * 262144), abs(s - fs * 262144))
    check("cordic_range", largest <= (1 << 26) + 4, f"largest {largest - (1 << 26):+d} from 2^26")
    check("cordic_all_angles", worst <= 2.0, f"worst {worst:.3f} Q2.18 LSB")


def test_directions():
    rng = random.Random(7)
    worst = 0.0
    largest = 0
    for _ in range(3000):
        az = rng.randrange(65536)
        el = rng.randrange(-0x2000, 0x2000) & 0xFFFF
        yaw, pitch, roll = rng.randrange(65536), rng.randrange(-0x400, 0x400) & 0xFFFF, \
            rng.randrange(-0x400, 0x400) & 0xFFFF
        rotation = hem_model.mount_matrix(yaw, pitch, roll)
        largest = max(largest, *(abs(value) for row in rotation for value in row))
        u = vehicle_direction(rotation, sensor_direction(az, el))
        reference = scenes.direction_float(az, el, scenes.rotation_float(yaw, pitch, roll)) * 131072
        worst = max(worst, max(abs(u[i] - reference[i]) for i in range(3)))
    check("vehicle_direction_vs_float64", worst <= 6.0, f"worst {worst:.3f} LSB")
    check("mount_entry_range", largest <= (1 << 18) + 1, f"largest {largest - (1 << 18):+d} from 2^18")

    rotation = hem_model.mount_matrix(0, 0, 0)
    check("mount_identity", rotation[0][0] >= 262140 and rotation[1][1] >= 262140 and rotation[2][2] >= 262140
          and all(abs(rotation[i][j]) <= 4 for i in range(3) for j in range(3) if i != j), str(rotation))


# LFSR

def poly_mulmod(a, b, poly):
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if a >> 32:
            a ^= poly
    return result


def poly_powmod(exponent, poly):
    result = 1
    base = 2
    while exponent:
        if exponent & 1:
            result = poly_mulmod(result, base, poly)
        base = poly_mulmod(base, base, poly)
        exponent >>= 1
    return result


def test_lfsr():
    taps = [(22, 2, 1, 0), (30, 26, 25, 0), (7, 5, 3, 2, 1, 0)]
    order = (1 << 32) - 1
    factors = (3, 5, 17, 257, 65537)
    for slot in range(3):
        mask = sum(1 << bit for bit in taps[slot])
        check(f"lfsr_mask_matches_polynomial_slot{slot}", mask == hem_model.LFSR_MASK[slot], hex(mask))
        poly = (1 << 32) | mask
        primitive = poly_powmod(order, poly) == 1 and all(poly_powmod(order // q, poly) != 1 for q in factors)
        check(f"lfsr_polynomial_primitive_slot{slot}", primitive)

        rng = random.Random(slot)
        leap_ok = True
        for _ in range(200):
            state = rng.randrange(1, 1 << 32)
            single = state
            for _ in range(16):
                single = hem_model.lfsr_step(single, slot)
            leap_ok &= single == hem_model.lfsr_leap16(state, slot) and single != 0
        check(f"lfsr_leap_equals_16_steps_slot{slot}", leap_ok)

        start = 1
        state = start
        repeated = False
        for _ in range(100000):
            state = hem_model.lfsr_step(state, slot)
            repeated |= state == start or state == 0
        check(f"lfsr_no_short_cycle_slot{slot}", not repeated)

    # Zero replacement
    for sensor in range(6):
        mix = (sensor * 0x9E3779B9) & 0xFFFFFFFF
        for slot in range(3):
            seed = hem_model.LFSR_SALT[slot] ^ mix
            states = hem_model.reseed(seed, sensor)
            check(f"reseed_zero_replacement_s{sensor}_slot{slot}", states[slot] == hem_model.LFSR_ZERO[slot])


def test_draw_sets():
    rng = random.Random(3)
    ok = True
    for trial in range(30):
        accepted = rng.randrange(2, 300)
        m = rng.choice((2, 3)) if accepted >= 3 else 2
        budget = rng.randrange(1, 257)
        cosines = [(rng.randrange(-131072, 131072), rng.randrange(-131072, 131072), rng.randrange(-20000, 20000))
                   for _ in range(accepted)]
        seed = rng.randrange(1 << 32)
        first = hem_model.draw_sets(seed, trial % 6, accepted, m, budget, cosines, 0x1F839)
        second = hem_model.draw_sets(seed, trial % 6, accepted, m, budget, cosines, 0x1F839)
        ok &= first == second and len(first) == 4 * budget
        delivered = 0
        for attempt in first:
            if attempt["ordinals"] is not None:
                ok &= len(set(attempt["ordinals"])) == m and all(o < accepted for o in attempt["ordinals"])
            if attempt["outcome"] == "delivered":
                ok &= attempt["set"] == delivered
                delivered += 1
    check("draw_sets_deterministic_distinct_capped", ok)
    check("draw_sets_short_list", hem_model.draw_sets(1, 0, 2, 3, 16, [(0, 0, 0)] * 2, 0x1F839) == [])


# Solver

def exact_component(numerator, determinant):
    value = Fraction(numerator * (1 << 17), determinant) + Fraction(1, 2)
    return sat(math.floor(value), 20)


def test_solve_set():
    rng = random.Random(11)
    mismatches = 0
    solved = 0
    for _ in range(4000):
        m = rng.choice((2, 3))
        samples = [(rng.randrange(-131072, 131072), rng.randrange(-131072, 131072),
                    rng.randrange(-131072, 131072), rng.randrange(-131072, 131072)) for _ in range(m)]
        result = hem_model.solve_set(samples, m, 0x40)
        b = [-s[3] for s in samples]
        if m == 2:
            det = samples[0][0] * samples[1][1] - samples[0][1] * samples[1][0]
            nums = [b[0] * samples[1][1] - b[1] * samples[0][1], samples[0][0] * b[1] - samples[1][0] * b[0]]
            limit = 0x40 << 18
        else:
            rows = [list(s[:3]) for s in samples]
            det = hem_model.det3(rows)
            nums = []
            for column in range(3):
                nums.append(hem_model.det3([row[:column] + [b[j]] + row[column + 1:] for j, row in enumerate(rows)]))
            limit = 0x40 << 35
        if abs(det) < limit:
            mismatches += result is not None
            continue
        solved += 1
        expected = [exact_component(n, det) for n in nums] + ([0] if m == 2 else [])
        mismatches += tuple(expected) != result
    check("solve_set_vs_fractions", mismatches == 0, f"{solved} solved, {mismatches} mismatches")


def test_wrap():
    rng = random.Random(5)
    ok = True
    for _ in range(20000):
        vunamb = rng.randrange(512, 65536)
        period = 8 * vunamb
        r = rng.randrange(-(1 << 23), 1 << 23)
        r_w, k = hem_model.wrap(r, period)
        ok &= -period // 2 <= r_w < period // 2 and r == r_w - k * period
    check("wrap_identities", ok)
    check("wrap_off", hem_model.wrap(12345, 0) == (12345, 0))
    check("wrap_edges", hem_model.wrap(400, 800) == (-400, -1) and hem_model.wrap(-400, 800) == (-400, 0))


def test_score_batch():
    rng = random.Random(9)
    entries = []
    for index in range(300):
        weight = 0 if rng.random() < 0.1 else rng.randrange(1, 256)
        entries.append((rng.randrange(-131072, 131072), rng.randrange(-131072, 131072),
                        rng.randrange(-30000, 30000), rng.randrange(-32768, 32768), weight))
    ok = True
    for unfold in (False, True):
        period = 8 * 6000
        hyps = [tuple(rng.randrange(-(1 << 19), 1 << 19) for _ in range(3)) for _ in range(4)]
        got = hem_model.score_batch(entries, hyps, 90, unfold, period)
        for velocity, (cost, inliers) in zip(hyps, got):
            exp_cost = 0
            exp_inliers = 0
            for ux, uy, uz, d, w in entries:
                if w == 0:
                    continue
                r_w, k = hem_model.wrap(hem_model.residual((ux, uy, uz), d, velocity), period if unfold else 0)
                in_range = -7 <= k <= 7
                a = min(abs(r_w), 360) if in_range else 360
                exp_cost += w * (a * a // 256)
                exp_inliers += abs(r_w) <= 360 and in_range
            ok &= cost == exp_cost and inliers == exp_inliers
    check("score_batch_vs_scalar", ok)


def test_nreq():
    for m in (2, 3):
        table = [hem_model.nreq(m, r) for r in range(65)]
        monotone = all(table[i] >= table[i + 1] for i in range(64))
        check(f"nreq_table_m{m}", table[0] == 65535 and table[64] == 1 and monotone,
              f"R=16 {table[16]} R=32 {table[32]}")


def test_label():
    entry = (131071, 0, 0, -1024, 10)
    word = hem_model.label_entry(entry, (4096, 0, 0), 64, 128, False, 0)
    fields = hem_model.unpack_label(word)
    check("label_stationary", fields == {"class": 0, "unfold": 0, "ground": 0}, hex(word))
    word = hem_model.label_entry(entry, (0, 0, 0), 64, 128, False, 0)
    check("label_moving", hem_model.unpack_label(word)["class"] == 1, hex(word))
    check("label_gated", hem_model.label_entry((0, 0, 0, 5, 0), (0, 0, 0), 64, 128, False, 0) == 3)
    check("label_no_velocity", hem_model.label_entry(entry, None, 64, 128, False, 0) == 2)


def test_config():
    legal, _ = registers.check_config({})
    check("config_reset_legal", legal)
    cases = {
        "sensor_count_0": {registers.MODE: 0x0},
        "sensor_count_7": {registers.MODE: 0x70},
        "budget_0": {registers.BUDGET: 0},
        "budget_257": {registers.BUDGET: 257},
        "desc_misaligned": {registers.DESC_ADDR_LO: 0x40},
        "ego_misaligned": {registers.EGO_ADDR_LO: 0x10},
        "t_move_low": {registers.MOVE_THR: 0x7F},
        "min_inliers_3d": {registers.MODE: 0x11, registers.MIN_INLIERS: 3},
        "vunamb_low": {registers.MODE: 0x12},
        "alias_step_zero": {registers.MODE: 0x112, registers.VUNAMB: 600},
        "alias_step_large": {registers.MODE: 0x112, registers.VUNAMB: 600, registers.ALIAS_STEP: 1200},
    }
    for name, regs in cases.items():
        legal, reason = registers.check_config(regs)
        check(f"config_illegal_{name}", not legal, reason)
    legal, _ = registers.check_config({registers.MODE: 0x112, registers.VUNAMB: 600, registers.ALIAS_STEP: 1199})
    check("config_alias_step_legal", legal)


def test_memory():
    memory = hem_model.Memory()
    memory.write_beat(0x100, (1 << 127) | 0x55)
    memory.write_bytes(0x205, b"\x01")
    other = memory.copy()
    other.write_bytes(0x100, b"\x00")
    check("memory_beats", memory.beats() == [(0x100, (1 << 127) | 0x55), (0x200, 1 << 40)]
          and memory.read_bytes(0x300, 2) == b"\x00\x00" and other.read_beat(0x100) == 1 << 127)
    check("burst_split_4k", hem_model.burst_split(0xF80, 20) == [(0xF80, 8), (0x1000, 12)])


def test_spans_and_batches():
    bins = [32] * 100 + [40, 41]
    check("span_trims_strays", hem_model.span_of(bins, len(bins)) == 0)
    check("span_full", hem_model.span_of(list(range(10, 30)), 20) == 19)
    check("span_empty", hem_model.span_of([], 0) == 0)

    scene = scenes.generate("static", 8, sensors=1, n=120, budget=40, early_stop=True)
    trail = hem_model.run_frame(scene.regs, scene.mem).sensors[0]
    sizes = [len(batch) for batch in trail["batches"]]
    stop = trail["early_stop_batch"]
    check("early_stop_scores_one_more_batch", stop is not None and len(sizes) == stop + 2
          and all(size == 4 for size in sizes), f"batches {sizes} stop {stop}")

    scene = scenes.generate("static", 8, sensors=1, n=120, budget=37, early_stop=False)
    trail = hem_model.run_frame(scene.regs, scene.mem).sensors[0]
    sizes = [len(batch) for batch in trail["batches"]]
    check("budget_closes_last_batch", trail["H"] == 37 and sizes[-1] == 1 and sum(sizes) == 37, str(sizes))


def test_float_ref():
    import numpy as np
    from model import float_ref
    rng = np.random.default_rng(2)
    angles = rng.uniform(-1.0, 1.0, 50)
    u = np.stack([np.cos(angles), np.sin(angles), np.zeros(50)], axis=1)
    velocity = np.array([12.5, -0.75, 0.0])
    solution = float_ref.lsq_fit(u, -(u @ velocity), rng.integers(1, 255, 50), "2d")
    check("float_ref_exact_data", float(np.max(np.abs(solution - velocity))) < 1e-9)


# Solver floating point and LDL

def test_emf_operations():
    from model import emf
    check("emf_norm_short", emf.norm(0, 1, 0) == emf.ONE)
    check("emf_norm_round_carry", emf.norm(0, (1 << 31) - 1, 0) == (0, 1 << 29, 2))
    check("emf_norm_round_half_up", emf.norm(1, (1 << 30) + 1, 0) == (1, (1 << 29) + 1, 1)
          and emf.norm(0, (1 << 30) + 2, 0) == (0, (1 << 29) + 1, 1))
    check("emf_norm_overflow", emf.norm(1, 1, 600) == (1, (1 << 30) - 1, 511))
    check("emf_norm_underflow", emf.norm(0, 1, -484) == emf.ZERO and emf.norm(0, 1, -483) == (0, 1 << 29, -512))
    check("emf_fl", emf.fl(-3, -2) == (1, 3 << 28, -30) and emf.fl(0, 9) == emf.ZERO)
    check("emf_neg", emf.neg(emf.ONE) == (1, 1 << 29, -29) and emf.neg(emf.ZERO) == emf.ZERO)
    check("emf_mul", emf.fmul(emf.fl(3, 0), emf.fl(-5, 1)) == emf.fl(-30, 0)
          and emf.fmul(emf.ZERO, emf.ONE) == emf.ZERO)
    check("emf_add_exact", emf.fadd(emf.fl(3, 0), emf.fl(-5, 0)) == emf.fl(-2, 0)
          and emf.fadd(emf.ONE, emf.neg(emf.ONE)) == emf.ZERO)
    # smaller operand truncated, not rounded
    check("emf_add_truncates", emf.fadd(emf.ONE, emf.fl(3, -30)) == (0, (1 << 29) + 1, -29)
          and emf.fadd(emf.ONE, emf.fl(3, -31)) == emf.ONE
          and emf.fsub(emf.ONE, emf.fl(3, -30)) == (0, (1 << 30) - 2, -30))
    check("emf_recip", emf.frecip(emf.ONE) == emf.ONE
          and emf.frecip(emf.fl(-3, 0)) == (1, 715827882, -31))
    check("emf_tofix", emf.tofix(emf.fl(3, -1), 0, 8) == 2 and emf.tofix(emf.fl(-3, -1), 0, 8) == -2
          and emf.tofix(emf.fl(1000, 0), 0, 8) == 127 and emf.tofix(emf.fl(-1000, 0), 0, 8) == -128
          and emf.tofix(emf.fl(5, -40), 0, 8) == 0 and emf.tofix(emf.fl(7, 3), -2, 12) == 224)
    check("emf_compare", emf.lt(emf.fl(-7, 0), emf.fl(-3, 0)) and emf.gt(emf.fl(1, -480), emf.ZERO)
          and emf.fl(1, -500) == emf.ZERO
          and emf.le(emf.ONE, emf.fl(2, -1)) and emf.cmp(emf.fl(1, 3), emf.fl(8, 0)) == 0)
    word = emf.pack(emf.fl(-1, 0))
    check("emf_pack", word == (1 << 40) | ((-29 & 0x3FF) << 30) | (1 << 29)
          and emf.unpack(word) == emf.fl(-1, 0) and emf.pack(emf.ZERO) == 0)
    check("emf_constants", abs(emf.to_float(emf.DEG2RAD) / (math.pi / 180) - 1) < 2 ** -29
          and abs(emf.to_float(emf.BAM) / (65536 / (2 * math.pi)) - 1) < 2 ** -29)

    rng = random.Random(11)
    ok = True
    for _ in range(3000):
        a = emf.fl(rng.randrange(-2 ** 40, 2 ** 40), rng.randrange(-60, 60))
        b = emf.fl(rng.randrange(-2 ** 40, 2 ** 40), rng.randrange(-60, 60))
        for value in (emf.fmul(a, b), emf.fadd(a, b), emf.fsub(a, b)):
            ok &= emf.is_valid(value) and emf.unpack(emf.pack(value)) == value
        product = emf.exact(a) * emf.exact(b)
        if product:
            ok &= abs(emf.exact(emf.fmul(a, b)) / product - 1) <= Fraction(1, 2 ** 30)
        total = emf.exact(a) + emf.exact(b)
        if total:
            ok &= abs(emf.exact(emf.fadd(a, b)) - total) <= abs(total) * Fraction(1, 2 ** 28) + \
                max(abs(emf.exact(a)), abs(emf.exact(b))) * Fraction(1, 2 ** 28)
    check("emf_random_operations", ok)


def test_ldl():
    import numpy as np
    from model import emf
    Z = emf.ZERO

    def square(values):
        matrix = [Z] * 15
        for j in range(5):
            for k in range(j, 5):
                if j < len(values) and k < len(values):
                    matrix[emf.upper_index(j, k)] = emf.fl(values[j][k], 0)
        return matrix

    def ints(values):
        return [emf.fl(v, 0) for v in values] + [Z] * (5 - len(values))

    x, failed, inverse = emf.ldl_solve(2, square([[4, 0], [0, 2]]), ints([8, 2]), ints([0, 0]), 0, True)
    check("ldl_diagonal", x == [emf.fl(2, 0), emf.ONE, Z, Z, Z] and failed == 0
          and inverse[0] == emf.fl(1, -2) and inverse[5] == emf.fl(1, -1) and inverse[1] == Z)

    x, failed, _ = emf.ldl_solve(2, square([[2, 1], [1, 2]]), ints([3, 3]), ints([0, 0]), 0, False)
    # recip(1.5) is inexact, traced by hand through the substitution
    check("ldl_coupled", failed == 0 and x[:2] == [(0, (1 << 29) + 1, -29), (0, (1 << 30) - 1, -30)], str(x[:2]))

    # singular: the second pivot is zero and holds vy at its fallback
    x, failed, inverse = emf.ldl_solve(2, square([[1, 1], [1, 1]]), ints([5, 5]), ints([0, 3]), 0, True)
    check("ldl_singular_fallback", failed == 2 and x[:2] == [emf.fl(2, 0), emf.fl(3, 0)]
          and inverse[0] == emf.ONE and inverse[1] == Z and inverse[5] == Z)

    # pivot test against the diagonal times 2^-10
    small = [[emf.ONE, emf.ONE], [emf.ONE, emf.fl(2049, -11)]]
    just = [[emf.ONE, emf.ONE], [emf.ONE, emf.fl(513, -9)]]
    for name, rows, expect in (("ldl_pivot_ratio_fails", small, 2), ("ldl_pivot_ratio_passes", just, 0)):
        matrix = [Z] * 15
        matrix[0], matrix[1], matrix[5] = rows[0][0], rows[0][1], rows[1][1]
        _, failed, _ = emf.ldl_solve(2, matrix, ints([1, 1]), ints([0, 0]), 0, False)
        check(name, failed == expect, f"failed {failed}")

    # input mask and ignored states
    matrix = square([[4, 1, 9, 9, 9], [1, 2, 9, 9, 9], [9, 9, 9, 9, 9], [9, 9, 9, 9, 9], [9, 9, 9, 9, 9]])
    x, failed, inverse = emf.ldl_solve(3, matrix, ints([9, 4, 7, 7, 7]), ints([0, 0, 1, 5, 5]), 0b100, True)
    # rows 0..1 with x2 held at 1: [4 1; 1 2] x = [9 - 9, 4 - 9]
    check("ldl_held_input", failed == 0 and x[2] == emf.ONE and x[3] == Z and x[4] == Z
          and abs(emf.to_float(x[0]) - 5 / 7) < 1e-8 and abs(emf.to_float(x[1]) + 20 / 7) < 1e-8
          and all(inverse[emf.upper_index(i, 2)] == Z for i in range(3)), str([emf.to_float(v) for v in x]))

    x, failed, _ = emf.ldl_solve(2, square([[-1, 0], [0, 1]]), ints([1, 1]), ints([7, 0]), 0, False)
    check("ldl_negative_pivot", failed == 1 and x[0] == emf.fl(7, 0) and x[1] == emf.ONE)

    x, failed, _ = emf.ldl_solve(5, [Z] * 15, ints([1] * 5), ints([1, 2, 3, 4, 5]), 0, False)
    check("ldl_zero_matrix", failed == 31 and x == ints([1, 2, 3, 4, 5]))

    # float64 agreement on well-conditioned systems
    rng = np.random.default_rng(5)
    worst_x = 0.0
    worst_p = 0.0
    for trial in range(300):
        n = int(rng.integers(1, 6))
        basis, _ = np.linalg.qr(rng.normal(size=(n, n)))
        scale = 10.0 ** rng.uniform(-6, 6)
        spd = basis @ np.diag(rng.uniform(1.0, 30.0, n)) @ basis.T * scale
        rhs = rng.normal(size=n) * scale
        scaled = [Z] * 15
        for j in range(n):
            for k in range(j, n):
                value = spd[j, k]
                scaled[emf.upper_index(j, k)] = emf.norm(value < 0, int(abs(value) * 2 ** 90), -90)
        spd = np.array([[emf.to_float(scaled[emf.upper_index(j, k)]) for k in range(n)] for j in range(n)])
        b = [emf.norm(r < 0, int(abs(r) * 2 ** 90), -90) for r in rhs]
        rhs = np.array([emf.to_float(v) for v in b])
        x, failed, inverse = emf.ldl_solve(n, scaled, b + [Z] * (5 - n), [Z] * 5, 0, True)
        reference = np.linalg.solve(spd, rhs)
        reference_inverse = np.linalg.inv(spd)
        got = np.array([emf.to_float(v) for v in x[:n]])
        worst_x = max(worst_x, float(np.max(np.abs(got - reference)) / np.max(np.abs(reference))))
        got_inverse = np.array([[emf.to_float(inverse[emf.upper_index(j, k)]) for k in range(n)] for j in range(n)])
        worst_p = max(worst_p, float(np.max(np.abs(got_inverse - reference_inverse)) / np.max(np.abs(reference_inverse))))
        if failed:
            worst_x = math.inf
    check("ldl_vs_float64", worst_x < 1e-6 and worst_p < 1e-6, f"x {worst_x:.2e} inverse {worst_p:.2e}")


# Refiner

def refiner_reference(scene, result, sensor):
    """float64 least squares over the pass-3 inliers and weights, minus the model's velocity, in m/s."""
    import numpy as np
    from model import float_ref
    from model.registers import Config
    cfg = Config(scene.regs)
    refined = result.sensors[sensor]["refiner"]
    last = refined.passes[-1]
    descriptor = hem_model.parse_descriptor(scene.mem.read_beat(cfg.desc_addr + 16 * sensor))
    records = [scene.mem.read_beat(descriptor["list_addr"] + 16 * i) for i in range(descriptor["count"])]
    entries = hem_model.ingest_list(records, cfg, sensor)[0]
    period = 8 * cfg.vunamb[sensor] if cfg.unfold else 0
    chosen = [entries[i] for i in last.inlier_index]
    unfolded = []
    for entry in chosen:
        k = hem_model.wrap(hem_model.residual(entry["u"], entry["doppler"], last.start), period)[1]
        unfolded.append((4 * entry["doppler"] + k * period) / 2048.0)
    u = float_ref.directions([e["azimuth"] for e in chosen], [e["elevation"] for e in chosen],
                             float_ref.mount_rotation(cfg, sensor))
    reference = float_ref.lsq_fit(u, unfolded, np.array(last.q, dtype=float), "3d" if refined.m == 3 else "2d")
    return np.array(refined.vel) / 2048.0 - reference


def test_refiner():
    import numpy as np
    from model import emf, refiner
    table = refiner.huber_table()
    check("huber_table", table[16] == 256 and table[17] == 241 and table[32] == 128 and table[63] == 65
          and refiner.huber_scale(0) == 1 << 24 and refiner.huber_scale(16383) == 1024)

    idle = refiner.refine_sensor([(1 << 16, 0, 0, 5, 9, True)] * 8, 8, {}, 0, False, True, (100, 0, 0), (0, 0, 0))
    check("refiner_not_run", not idle.refined and not idle.usable and idle.vel == (0, 0, 0) and idle.var == 0
          and idle.cov_words == [0] * 6 and idle.info == [emf.ZERO] * 6 and idle.flags_added == 0)

    # agreement with a float64 solve over the same inliers and weights
    worst = 0.0
    count = 0
    for kind, seeds in (("static", (1, 2)), ("movers", (3, 4)), ("random", (5, 6, 7, 8)), ("highway_alias", (9,))):
        for seed in seeds:
            scene = scenes.generate(kind, seed)
            result = hem_model.run_frame(scene.regs, scene.mem)
            for sensor, trail in enumerate(result.sensors):
                if trail["refiner"].refined and trail["refiner"].inliers >= 8:
                    worst = max(worst, float(np.max(np.abs(refiner_reference(scene, result, sensor)))))
                    count += 1
    check("refiner_vs_float64", count > 20 and worst < 0.002, f"{count} sensors, worst {1000 * worst:.3f} mm/s")

    # information, vector and covariance agree with each other
    scene = scenes.generate("static", 5, sensors=1, mode="3d")
    refined = hem_model.run_frame(scene.regs, scene.mem).sensors[0]["refiner"]
    order = refiner.INFO_ORDER
    info = np.zeros((3, 3))
    cov = np.zeros((3, 3))
    for position, (row, col) in enumerate(order):
        info[row, col] = info[col, row] = emf.to_float(refined.info[position])
        cov[row, col] = cov[col, row] = refined.cov[position] / 2.0 ** 24
    velocity = np.array(refined.vel) / 2048.0
    unrounded = np.array([emf.to_float(value) for value in refined.unrounded_vel])
    vector = np.array([emf.to_float(value) for value in refined.infovec])
    check("refiner_info_consistent", refined.m == 3 and refined.fixed == 0
          and np.allclose(vector, info @ unrounded, rtol=1e-6)
          and np.allclose(np.linalg.inv(info), cov, rtol=1e-3, atol=2.0 ** -23), f"var {refined.var}")
    check("refiner_vector_unrounded", np.all(np.abs(unrounded - velocity) <= 2.0 ** -12 * (1 + 1e-6))
          and np.any(unrounded * 2048.0 != np.round(unrounded * 2048.0)),
          f"velocity {velocity} unrounded {unrounded}")

    # variance of m + 1 detections and its floor
    scene = scenes.generate("static", 6, sensors=1, n=3, noise=0.02)
    scene.regs[0x090] = 3
    for floor in (0, 60000):
        scene.regs[0x094] = floor
        refined = hem_model.run_frame(scene.regs, scene.mem).sensors[0]["refiner"]
        last = refined.passes[-1]
        check(f"refiner_m_plus_1_floor_{floor}", refined.refined and refined.inliers == 3
              and refined.var == max(1, floor, last.S), f"var {refined.var} S {last.S}")

    # exact fit with NOISE_VAR 0: V takes the floor of 1 and the information stays finite
    exact = [(131071, 0, 0, 0, 9, True), (0, 131071, 0, 0, 9, True),
             (92682, 92682, 0, 0, 9, True), (92682, -92682, 0, 0, 9, True)]
    refined = refiner.refine_sensor(exact, 4, {0x094: 0}, 0, True, False, (0, 0, 0), (0, 0, 0))
    check("refiner_zero_noise_floor", refined.passes[-1].S == 0 and refined.var == 1
          and refined.sv == emf.fl(1, -10) and refined.info[0][1] != 0 and refined.info[0][2] < emf.EXP_MAX,
          f"var {refined.var} info {refined.info[0]}")

    # uz a multiple of uy: the vz pivot fails and vz holds its fallback
    scene = scenes.generate("static", 7, sensors=1, mode="3d", el_follow=0.3, vz=0.0, pitch_rate=0.0, prior=True)
    scene.regs[0x074] = 0
    trail = hem_model.run_frame(scene.regs, scene.mem).sensors[0]
    refined = trail["refiner"]
    check("refiner_vertical_pivot", refined.m == 3 and refined.fixed == 4 and refined.vel[2] == 0
          and refined.flags_added & 1 and trail["flags"] & 1 and refined.usable
          and refined.cov_words[2] == refined.cov_words[4] == refined.cov_words[5] == 0,
          f"fixed {refined.fixed} failed {refined.failed}")


# Narrow sectors: span grids, pivot floor, fallback and held information

def sector_entries(centre, half, count, velocity, seed, noise=0.02):
    """2-D store entries of static returns within centre +- half degrees."""
    rng = random.Random(seed)
    entries = []
    for _ in range(count):
        azimuth = math.radians(centre + rng.uniform(-half, half))
        u = (min(131071, round(math.cos(azimuth) * 131072)), min(131071, round(math.sin(azimuth) * 131072)), 0)
        radial = -(u[0] * velocity[0] + u[1] * velocity[1]) / 131072.0 + rng.gauss(0.0, noise)
        entries.append((u[0], u[1], u[2], round(radial * 512), 9, True))
    return entries


def sector_refine(centre, half, velocity, winner, prior=None, seed=1, noise_var=16):
    """Refinement of a 2-D sector, with the prior's velocity as fallback when one is given."""
    from model import refiner
    regs = {registers.INLIER_THR: 2047, registers.NOISE_VAR: noise_var}
    fallback = winner
    if prior is not None:
        regs[registers.MODE] = 0x18
        fallback = prior
    entries = sector_entries(centre, half, 150, velocity, seed)
    return refiner.refine_sensor(entries, len(entries), regs, 0, True, False, winner, fallback)


def test_narrow_sectors():
    import numpy as np
    from model import emf, refiner

    # Spans on the two grids
    rng = random.Random(3)
    flat = [round(rng.uniform(-0.25, 0.25) / 360 * 65536) & 0xFFFF for _ in range(200)]
    edge = [round((2.8125 + rng.uniform(-0.25, 0.25)) / 360 * 65536) & 0xFFFF for _ in range(200)]
    wide = [round(rng.uniform(-5.5, 5.5) / 360 * 65536) & 0xFFFF for _ in range(200)]
    single = hem_model.span_of([hem_model.angle_bin(a) for a in flat], len(flat))
    check("span_grids_flat_zero", hem_model.angle_span(flat, len(flat)) == 0 and single == 1,
          f"grid 0 alone {single}")
    single = hem_model.span_of([hem_model.angle_bin(a, 1) for a in edge], len(edge))
    check("span_grids_half_bin_edge", hem_model.angle_span(edge, len(edge)) == 0 and single == 1,
          f"grid 1 alone {single}")
    check("span_grids_11_degrees", hem_model.angle_span(wide, len(wide)) == 1,
          f"span {hem_model.angle_span(wide, len(wide))}")

    # Floor in the LDL solve
    matrix = [emf.ZERO] * 15
    matrix[0], matrix[5] = emf.fl(1024, 0), emf.fl(1, 0)
    ones = [emf.ONE, emf.ONE] + [emf.ZERO] * 3
    floors = ((emf.ZERO, 0), (emf.fl(1, 0), 0), (emf.fl(1025, -10), 2))
    outcome = [emf.ldl_solve(2, matrix, ones, [emf.ZERO] * 5, 0, False, floor=floor)[1] for floor, _ in floors]
    check("ldl_floor_exact", outcome == [expect for _, expect in floors], f"failed masks {outcome}")
    outcome = emf.ldl_solve(2, matrix, ones, [emf.ZERO] * 5, 0, False, relative=False, floor=emf.fl(2, 0))[1]
    check("ldl_floor_without_relative", outcome == 2, f"failed mask {outcome}")

    # Floor in the refiner
    truth = (20.0, 0.0)
    winner = (round(20.0 * 2048), 0, 0)
    along_x = sector_refine(0.0, 2.0, truth, winner)
    first = along_x.passes[0]
    relative_only = emf.ldl_solve(2, first.matrix, first.rhs, first.fallback, 0, False)[1]
    check("refiner_floor_holds_vy", along_x.fixed == 2 and along_x.flags_added & 1 and relative_only == 0
          and first.floor == emf.fl(first.N[(0, 0)] + first.N[(1, 1)], -27),
          f"fixed {along_x.fixed}, relative test alone fails {relative_only}")
    along_y = sector_refine(90.0, 2.0, (0.0, 20.0), (0, round(20.0 * 2048), 0))
    check("refiner_floor_holds_vx", along_y.fixed == 1, f"fixed {along_y.fixed}")
    diagonal = sector_refine(45.0, 1.0, (14.0, 14.0), (round(14.0 * 2048), round(14.0 * 2048), 0))
    first = diagonal.passes[0]
    relative_only = emf.ldl_solve(2, first.matrix, first.rhs, first.fallback, 0, False)[1]
    check("refiner_diagonal_relative", diagonal.fixed == 2 and relative_only == 2,
          f"fixed {diagonal.fixed}, relative test alone fails {relative_only}")
    wide = sector_refine(0.0, 10.0, truth, winner)
    check("refiner_floor_wide_passes", wide.fixed == 0 and not wide.flags_added & 1, f"fixed {wide.fixed}")

    # Fallback of a held state, as the frame hands it to the refiner
    side = (0.0, 20.0)
    winner = (round(0.3 * 2048), round(20.0 * 2048), 0)
    vp = (round(-0.2 * 2048), round(19.0 * 2048), 0)
    entries = [{"u": entry[:3], "doppler": entry[3], "weight": entry[4]}
               for entry in sector_entries(90.0, 2.0, 150, side, 1)]
    held_vx = []
    for mode in (0x10, 0x18):
        regs = {registers.MODE: mode, registers.INLIER_THR: 2047}
        trail = {"flags": 0, "mode": 2, "winner": winner, "vp": vp}
        refined = hem_model.refine_fitted(entries, registers.Config(regs), 0, trail)
        held_vx.append((refined.fixed, refined.vel[0]))
    check("refiner_fallback_winner", held_vx == [(1, winner[0]), (1, vp[0])],
          f"held vx without and with the prior {held_vx}, winner vx {winner[0]}, prior vx {vp[0]}")

    # Held vy about 45 degrees keeps the boresight information. NOISE_VAR lies above
    # the residual variance, so a wrong held value does not change the weight.
    truth = (14.0, 14.0)
    results = []
    for offset in (0.0, 0.3, -0.3):
        winner = (round(truth[0] * 2048), round((truth[1] + offset) * 2048), 0)
        results.append(sector_refine(45.0, 2.0, truth, winner, seed=5, noise_var=8000))
    held = results[0]
    last = held.passes[-1]
    weight = refiner.recip_or_saturate(held.sv)
    nf_xx, nf_xy, nf_yy = last.matrix[0], last.matrix[1], last.matrix[5]
    projection = emf.fmul(nf_xy, emf.fmul(last.inverse[0], nf_xy))
    info = held.info
    dense = np.array([[emf.to_float(info[0]), emf.to_float(info[1])],
                      [emf.to_float(info[1]), emf.to_float(info[3])]])
    rank = abs(np.linalg.det(dense)) / (dense[0, 0] * dense[1, 1])
    check("refiner_held_information", held.fixed == 2 and info[0] == emf.fmul(nf_xx, weight)
          and info[1] == emf.fmul(nf_xy, weight) and info[3] == emf.fmul(projection, weight)
          and info[2] == info[4] == info[5] == emf.ZERO and rank < 1e-6 and held.cov_words[3] == 0,
          f"det ratio {rank:.2e}")
    vectors = [np.array([emf.to_float(v) for v in result.infovec[:2]]) for result in results]
    moved = max(float(np.max(np.abs(vector - vectors[0]) / np.abs(vectors[0]))) for vector in vectors[1:])
    values = [result.vel[1] for result in results]
    check("refiner_held_vector_fixed", all(result.fixed == 2 and result.var == 8000 for result in results)
          and len(set(values)) == 3 and moved < 1e-6, f"held vy {values}, largest relative change of iv {moved:.2e}")


# Frame level

def test_frames():
    for kind in scenes.KINDS:
        try:
            scene = scenes.generate(kind, 21)
            legal, reason = hem_model.check_config(scene.regs)
            first = hem_model.run_frame(scene.regs, scene.mem)
            second = hem_model.run_frame(scene.regs, scenes.generate(kind, 21).mem)
            same = first.writes == second.writes and first.readouts == second.readouts
            check(f"scene_{kind}", legal and same and len(first.ego_words) == 32, reason)
        except Exception as error:  # noqa: BLE001
            check(f"scene_{kind}", False, f"{type(error).__name__}: {error}")

    scene = scenes.generate("static", 4, sensors=3, n=40)
    base = hem_model.run_frame(scene.regs, scene.mem)
    check("labels_written_with_strobes", all(
        len([a for a in base.writes if scene.meta["label_addr"][s] <= a < scene.meta["label_addr"][s] + 0x1000])
        == 4 * 40 for s in range(3)))

    result = hem_model.run_frame(scene.regs, scene.mem, read_error_bursts=[("list", 1, 1, 3)])
    flags = result.sensors[1]["flags"]
    check("read_error_list", flags == 0x2C and 1 not in result.labels
          and result.readouts[registers.ERR_RRESP] == 1 and result.readouts[registers.STATUS] == 8
          and result.sensors[0]["winner"] == base.sensors[0]["winner"], f"flags {flags:#x}")

    # no usable sensor fails every twist pivot, which sets DEGENERATE in the frame flags
    result = hem_model.run_frame(scene.regs, scene.mem, read_error_bursts=[("desc", 0, 0)])
    check("read_error_desc", all(t["flags"] == 0x2C for t in result.sensors) and not result.labels
          and result.ego_words[1] == 0x2D)

    result = hem_model.run_frame(scene.regs, scene.mem, write_error_bursts=[("label", 2, 0), ("ego", 0, 0)])
    check("write_errors", result.sensors[2]["flags"] & 0x40 and result.readouts[registers.ERR_BRESP] == 2
          and result.ego_words[1] == base.ego_words[1] | 0x40 and result.labels == base.labels)


def vote_summary(scene, result):
    fused = result.fusion
    rejected = [sensor for sensor, trail in enumerate(result.sensors) if trail["flags"] & hem_model.FLAG_PRIOR_REJECTED]
    confirmed = [sensor for sensor, trail in enumerate(result.sensors) if trail["prior_confirmed"]]
    error = fused.twist[0] / 1024 - scene.truth["speed"]
    return rejected, confirmed, error, (fused.status_word >> 12) & 7, (
        f"rejected {rejected}, confirmed {confirmed}, twist from {fused.members}, vx {error:+.4f} m/s from the truth")


def test_prior_vote():
    # Confirmation follows the overall best's envelope tag
    for kind, seed, overrides in (("truck_alongside", 1, {}), ("truck", 3, {}), ("odometry_scale", 4, {}),
                                  ("highway_alias", 5, {"prior": True})):
        scene = scenes.generate(kind, seed, **overrides)
        result = hem_model.run_frame(scene.regs, scene.mem)
        consistent = all(
            trail["prior_confirmed"] == (not trail["flags"] & hem_model.FLAG_PRIOR_REJECTED
                                         and not trail["hypotheses"][trail["best_all"][2]][3])
            for trail in result.sensors if trail["best_all"] is not None)
        check(f"prior_confirmed_{kind}", consistent, vote_summary(scene, result)[-1])

    # One truck beside the car, in 3-D and in 2-D
    for mode in ("3d", "2d"):
        scene = scenes.generate("truck_alongside", 11, mode=mode)
        result = hem_model.run_frame(scene.regs, scene.mem)
        rejected, confirmed, error, members, detail = vote_summary(scene, result)
        check(f"vote_one_truck_{mode}", rejected == [2] and confirmed == [0, 1, 3, 4, 5] and members == 5
              and abs(error) < 0.05, detail)

    # Trucks on both sides fill the four corner radars
    scene = scenes.generate("truck_alongside", 12, vehicle_sensors=(1, 2, 3, 4))
    result = hem_model.run_frame(scene.regs, scene.mem)
    rejected, confirmed, error, members, detail = vote_summary(scene, result)
    check("vote_two_trucks", rejected == [1, 2, 3, 4] and confirmed == [0, 5] and members == 2 and abs(error) < 0.05,
          detail)

    # A follower keeps a wrong prior on the rear radar without confirming it
    scene = scenes.generate("highway_alias", 13, sensors=2, n=96, layout="front_rear", speed=40.0, prior=True,
                            prior_error=-40.0, vunamb=15.0, vehicle_sensors=(1,), vehicle_fraction=0.4,
                            vehicle_ratio=1.0)
    result = hem_model.run_frame(scene.regs, scene.mem)
    rejected, confirmed, error, members, detail = vote_summary(scene, result)
    check("vote_wrong_prior_follower", rejected == [0] and confirmed == [] and result.fusion.members == [0]
          and abs(error) < 0.05, detail)

    # Without a prior no sensor confirms and every usable sensor enters the twist
    scene = scenes.generate("truck_alongside", 14, prior=False)
    result = hem_model.run_frame(scene.regs, scene.mem)
    rejected, confirmed, error, members, detail = vote_summary(scene, result)
    check("vote_no_prior", rejected == [] and confirmed == [] and result.fusion.members == result.fusion.usable,
          detail)


def label_truth(scene, labels, sensor):
    """Returns within 1 sigma of the stationary curve and of them stationary, and returns beyond MOVE_THR
    plus 4 sigma and of them moving."""
    cfg = registers.Config(scene.regs)
    sigma = scene.truth["sigma"]
    near = near_right = far = far_right = 0
    for truth, word in zip(scene.truth["sensors"][sensor]["detections"], labels):
        if truth["gate"] is not None:
            continue
        deviation = abs(truth["measured_doppler"] - truth["stationary_doppler"])
        klass = word & 3
        if deviation <= sigma:
            near += 1
            near_right += klass == hem_model.CLASS_STATIONARY
        elif deviation > cfg.t_move / 512 + 4 * sigma:
            far += 1
            far_right += klass == hem_model.CLASS_MOVING
    return near, near_right, far, far_right


def share_right(counts):
    """The smaller share of right labels of the two groups, an empty group counting as right."""
    near, near_right, far, far_right = counts
    return min(near_right / near if near else 1.0, far_right / far if far else 1.0)


def memory_labels(result, sensor):
    base = result.label_addr[sensor]
    count = len(result.labels[sensor])
    return [int.from_bytes(result.memory.read_bytes(base + 4 * index, 4), "little") for index in range(count)]


def test_relabel():
    # A vehicle alongside fills the view of the radars left out
    for name, seed, overrides, left in (("one_truck_3d", 11, {}, [2]), ("one_truck_2d", 11, {"mode": "2d"}, [2]),
                                        ("truck_first_radar", 15, {"vehicle_sensors": (0,)}, [0]),
                                        ("four_corner_trucks", 12, {"vehicle_sensors": (1, 2, 3, 4)}, [1, 2, 3, 4])):
        scene = scenes.generate("truck_alongside", seed, **overrides)
        result = hem_model.run_frame(scene.regs, scene.mem)
        fused = result.fusion
        status = fused.status_word
        rejected = [s for s, trail in enumerate(result.sensors) if trail["flags"] & hem_model.FLAG_PRIOR_REJECTED]
        error = fused.twist[0] / 1024 - scene.truth["speed"]
        second = [label_truth(scene, result.labels[s], s) for s in left]
        first = [label_truth(scene, result.first_labels[s], s) for s in left]
        kept = all(result.labels[s] == result.first_labels[s] for s in range(6) if s not in left)
        check(f"relabel_{name}", fused.vote_out == left and fused.left_out == left
              and status >> 24 == sum(1 << s for s in left) and (status >> 2) & 0x3F == sum(1 << s for s in left)
              and (status >> 12) & 7 == 6 - len(left) and rejected == left and abs(error) < 0.02
              and all(share_right(counts) >= 0.98 for counts in second)
              and all(counts[3] < 0.5 * counts[2] for counts in first) and kept
              and all(memory_labels(result, s) == result.labels[s] for s in range(6)),
              f"S {fused.vote_out}, TWIST_STATUS 0x{status:08x}, vx {error:+.4f} m/s, second pass (near, "
              f"stationary, far, moving) {second}, first pass {first}")

    # A follower keeps a wrong prior on the rear radar, which is left out with the keep group
    scene = scenes.generate("highway_alias", 13, sensors=2, n=96, layout="front_rear", speed=40.0, prior=True,
                            prior_error=-40.0, vunamb=15.0, vehicle_sensors=(1,), vehicle_fraction=0.4,
                            vehicle_ratio=1.0)
    result = hem_model.run_frame(scene.regs, scene.mem)
    second = label_truth(scene, result.labels[1], 1)
    first = label_truth(scene, result.first_labels[1], 1)
    check("relabel_wrong_prior_follower", result.fusion.vote_out == [1] and share_right(second) >= 0.98
          and first[3] < 0.5 * first[2] and result.relabel[1]["velocity"][0] > 38 * 2048,
          f"S {result.fusion.vote_out}, relabel velocity {result.relabel[1]['velocity']}, second pass {second}, "
          f"first pass {first}")

    # A radar whose mount yaw is 6 degrees off is left out but keeps the labels of its own fit
    for seed in (21, 22):
        scene = scenes.generate("truck_alongside", seed, vehicle_sensors=(), speed=35.0)
        offset = registers.sensor_reg(registers.MOUNT_YAW, 2)
        scene.regs[offset] = (scene.regs[offset] + round(6 * 65536 / 360)) & 0xFFFF
        result = hem_model.run_frame(scene.regs, scene.mem)
        fused = result.fusion
        counts = label_truth(scene, result.labels[2], 2)
        check(f"relabel_turned_mount_{seed}", fused.left_out == [2] and fused.turned[2] and fused.vote_out == []
              and result.ego_words[7] >> 24 == 0 and (result.ego_words[7] >> 2) & 0x3F == 0b100
              and result.relabel == {}
              and result.labels[2] == result.first_labels[2] and share_right(counts) >= 0.98,
              f"O {fused.left_out}, S {fused.vote_out}, labels (near, stationary, far, moving) {counts}")

    # A low-consensus radar that an 80 % truck fills is labeled again against the twist, not the prior
    for seed in (21, 22):
        scene = scenes.generate("truck_alongside", seed, vehicle_fraction=0.8, prior_error=0.4)
        result = hem_model.run_frame(scene.regs, scene.mem)
        fused = result.fusion
        flags = result.sensors[2]["flags"]
        second = label_truth(scene, result.labels[2], 2)
        first = label_truth(scene, result.first_labels[2], 2)
        check(f"relabel_low_consensus_truck_{seed}", fused.left_out == [] and fused.prior_labeled == [2]
              and fused.vote_out == [2] and fused.relabel_against == {2: "p"}
              and flags & hem_model.FLAG_LOW_CONSENSUS and not flags & hem_model.FLAG_PRIOR_REJECTED
              and result.ego_words[7] >> 24 == 0b100 and (result.ego_words[7] >> 2) & 0x3F == 0
              and result.relabel[2]["velocity"] == fused.relabel_vel[2]
              and share_right(second) >= 0.98 and share_right(first) < 0.9
              and memory_labels(result, 2) == result.labels[2],
              f"L {fused.prior_labeled}, S {fused.vote_out}, flags 0x{flags:02x}, second pass {second}, "
              f"first pass {first}")

    # Read error in the second read: READ_ERROR only, first-pass labels stay
    scene = scenes.generate("truck_alongside", 11, gate_fraction=0.05)
    base = hem_model.run_frame(scene.regs, scene.mem)
    cfg = registers.Config(scene.regs)
    gated = {"invalid": 0, "range": 0, "snr": 0, "elev": 0}
    left_out_drops = 0
    for sensor in range(6):
        descriptor = hem_model.parse_descriptor(scene.mem.read_beat(scene.meta["desc_addr"] + 16 * sensor))
        records = [scene.mem.read_beat(descriptor["list_addr"] + 16 * index) for index in range(descriptor["count"])]
        counts = hem_model.ingest_list(records, cfg, sensor)[3]
        gated = {kind: gated[kind] + counts[kind] for kind in gated}
        left_out_drops += sum(counts.values()) if sensor == 2 else 0
    drops = dict(zip(gated, (base.readouts[offset] for offset in (registers.DROP_INVALID, registers.DROP_RANGE,
                                                                   registers.DROP_SNR, registers.DROP_ELEV))))
    check("relabel_drop_counters_once", base.fusion.vote_out == [2] and drops == gated and left_out_drops > 0,
          f"{drops}, each list once {gated}, {left_out_drops} of them in the list read twice")
    result = hem_model.run_frame(scene.regs, scene.mem, read_error_bursts=[("relist", 2, 1, 3)])
    flags = result.sensors[2]["flags"]
    sets = result.readouts[registers.sensor_reg(registers.R_SETS, 2)]
    check("relabel_read_error", flags == base.sensors[2]["flags"] | hem_model.FLAG_READ_ERROR
          and result.labels[2] == base.first_labels[2] and memory_labels(result, 2) == base.first_labels[2]
          and result.relabel[2]["read_error"] and result.readouts[registers.ERR_RRESP] == 1
          and result.readouts[registers.STATUS] == 8 and (sets >> 16) & 0xFF == flags
          and result.ego_words[1] & hem_model.FLAG_READ_ERROR and result.ego_words[7] == base.ego_words[7]
          and all(result.readouts[offset] == base.readouts[offset] for offset in
                  (registers.DROP_INVALID, registers.DROP_RANGE, registers.DROP_SNR, registers.DROP_ELEV)),
          f"flags {flags:#x}, R_SETS 0x{sets:08x}")
    result = hem_model.run_frame(scene.regs, scene.mem, read_error_bursts=[("relist", 3, 0)],
                                 write_error_bursts=[("relabel", 4, 0)])
    check("relabel_errors_outside_o", result.writes == base.writes and result.readouts == base.readouts)

    # Write errors on either pass of a sensor of O
    for kind in ("relabel", "label"):
        result = hem_model.run_frame(scene.regs, scene.mem, write_error_bursts=[(kind, 2, 0)])
        check(f"relabel_write_error_{kind}", result.sensors[2]["flags"] & hem_model.FLAG_WRITE_ERROR
              and result.readouts[registers.ERR_BRESP] == 1 and result.labels[2] == base.labels[2]
              and memory_labels(result, 2) == base.labels[2])

    # Overlapping label arrays: the labels written last remain
    mem = scene.mem.copy()
    desc = scene.meta["desc_addr"]
    value = mem.read_beat(desc + 16 * 3)
    value = (value & ~(((1 << 40) - 1) << 64)) | (scene.meta["label_addr"][2] << 64)
    mem.write_beat(desc + 16 * 3, value)
    result = hem_model.run_frame(scene.regs, mem)
    check("relabel_written_last", result.fusion.vote_out == [2] and memory_labels(result, 2) == result.labels[2]
          and result.labels[2] != result.first_labels[3])


def test_dependence():
    # Two narrow sectors in a curve without a prior hold vy
    worst = 0.0
    ok = True
    for seed in range(1, 7):
        mode = "3d" if seed % 2 else "2d"
        scene = scenes.generate("narrow_corner", 30 + seed, mode=mode, speed=15.0 + 2 * seed, yaw_rate=3.0 + seed)
        fused = hem_model.run_frame(scene.regs, scene.mem).fusion
        ok &= (fused.status_word >> 17) & 1 and (fused.status_word >> 19) & 1 and fused.twist[1] == 0
        worst = max(worst, abs(fused.twist[0] / 1024 - scene.truth["speed"]))
    check("dependence_narrow_curve", ok and worst < 0.05, f"vy held in every frame, vx within {worst:.4f} m/s")

    # With a prior the yaw rate holds PRIOR_YAW and vy is solved against it
    scene = scenes.generate("narrow_corner", 41, prior=True)
    fused = hem_model.run_frame(scene.regs, scene.mem).fusion
    check("dependence_prior", not fused.coupled and not fused.kept and fused.twist[3] == scene.regs[registers.PRIOR_YAW]
          and abs(fused.twist[1]) / 1024 < 0.05, f"TWIST_STATUS 0x{fused.status_word:08x}, vy {fused.twist[1] / 1024}")

    # One wide front radar in a curve
    scene = scenes.generate("narrow_corner", 42, sensors=1, n=200, az_half=None, az_spread=1.0)
    fused = hem_model.run_frame(scene.regs, scene.mem).fusion
    check("dependence_front_radar", fused.coupled == 0b10 and (fused.status_word >> 16) & 0x3F == 0b001010
          and abs(fused.twist[0] / 1024 - scene.truth["speed"]) < 0.05,
          f"TWIST_STATUS 0x{fused.status_word:08x}, vx {fused.twist[0] / 1024:.4f}")


def test_error_injection():
    rng = random.Random(17)
    ok = True
    detail = ""
    for trial in range(12):
        scene = scenes.generate("random", 300 + trial)
        sensors = scene.regs[registers.MODE] >> 4 & 7
        reads = []
        writes = []
        for sensor in range(sensors):
            truth = scene.truth["sensors"][sensor]
            if truth["list_bursts"] and rng.random() < 0.3:
                reads.append(("list", sensor, rng.randrange(truth["list_bursts"]), rng.randrange(16)))
            if truth["label_bursts"] and rng.random() < 0.3:
                writes.append(("label", sensor, rng.randrange(truth["label_bursts"])))
        try:
            result = hem_model.run_frame(scene.regs, scene.mem, read_error_bursts=reads, write_error_bursts=writes)
        except Exception as error:  # noqa: BLE001
            ok = False
            detail = f"seed {300 + trial}: {type(error).__name__}: {error}"
            break
        for kind, sensor, *_ in reads:
            ok &= result.sensors[sensor]["flags"] & 0x2C == 0x2C and sensor not in result.labels
        for kind, sensor, _ in writes:
            failed_read = any(item[1] == sensor for item in reads)
            ok &= failed_read or bool(result.sensors[sensor]["flags"] & 0x40)
        ok &= result.readouts[registers.ERR_RRESP] == len({(r[1], r[2]) for r in reads})
    check("random_error_injection", ok, detail)


def main():
    print("model self-test", flush=True)
    for test in (test_cordic, test_directions, test_lfsr, test_draw_sets, test_solve_set, test_wrap,
                 test_score_batch, test_nreq, test_label, test_config, test_memory,
                 test_spans_and_batches, test_float_ref, test_emf_operations, test_ldl, test_refiner,
                 test_narrow_sectors, test_frames, test_prior_vote, test_relabel, test_dependence,
                 test_error_injection):
        print(f"running {test.__name__}", flush=True)
        try:
            test()
        except Exception as error:  # noqa: BLE001
            check(test.__name__, False, f"{type(error).__name__}: {error}")
    print(f"{RESULTS['passed']} passed, {RESULTS['failed']} failed", flush=True)
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
