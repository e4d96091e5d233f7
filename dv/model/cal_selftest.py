#!/usr/bin/env python3
# Calibration model self-checks

import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import cal, emf, fusion, hem_model, scenes_fusion  # noqa: E402
from model import registers as reg  # noqa: E402
from model.selftest import RESULTS, check  # noqa: E402

DEG = math.pi / 180
ZERO_F = emf.ZERO


def flt(value):
    """Model float nearest a float64."""
    return emf.fl(int(round(value * 2.0 ** 60)), -60)


def f64(value):
    return emf.to_float(value)


def settings(**changes):
    """Frame settings at the register reset values, calibration and corrections on."""
    words = dict(cal_ctrl=0x803, cal_step=0x038E0004, sigma=0x00F60033, eps=0x000B0001, var_thr=0x00EB0001,
                 gate=0x038E, alat=0x0200, mode_3d=0, sensor_count=1, prior_valid=1, prior_speed=20 << 10,
                 prior_yaw=0, min_speed=0x0A00, rec_addr=0x1000)
    words.update(changes)
    return cal.settings_from_ports(**words)


def sensor_input(p, m, info, kind=cal.KIND_SENSORS, vert=0, angles=(0, 0, 0), usable=1):
    """Hand-over dict of one sensor from float64 values (m/s, information in (m/s)^-2)."""
    info = np.asarray(info, dtype=float)
    return {
        "usable": usable,
        "vel": tuple(int(round(value * 2048)) for value in m),
        "info": [emf.pack(flt(info[j][k])) for j, k in cal.PAIRS],
        "pred": [emf.pack(flt(value)) for value in p],
        "kind": kind,
        "vert": vert,
        "geom": cal.geometry(*angles),
    }


def run_step(unit, frame_settings, inputs):
    unit, setup = cal.start(unit, frame_settings, 0)
    return cal.step(unit, setup, inputs), setup


def rotate_z(vector, angle):
    c, s = math.cos(angle), math.sin(angle)
    return (c * vector[0] - s * vector[1], s * vector[0] + c * vector[1], vector[2])


def s16_value(word):
    exponent = (word >> 16) & 0xFF
    return (word & 0xFFFF) * 2.0 ** (exponent - 256 if exponent & 0x80 else exponent)


# ---------------------------------------------------------------------------
# float64 step, written from the equations, for the values without an exact rule


class Reference:
    """float64 state of one sensor: Lambda, eta and the estimate."""

    def __init__(self):
        self.lam = np.zeros((3, 3))
        self.eta = np.zeros(3)
        self.dhat = np.zeros(3)

    def update(self, entry, frame_settings, corr=(0, 0, 0), rows=None, anchor=None):
        p = np.array([f64(emf.unpack(word)) for word in entry["pred"]])
        m = np.array(entry["vel"], dtype=float) / 2048
        info = np.zeros((3, 3))
        for (j, k), word in zip(cal.PAIRS, entry["info"]):
            info[j][k] = info[k][j] = f64(emf.unpack(word))
        sy, cy, r00, r10, r20 = (value / 2.0 ** 18 for value in entry["geom"])
        axes = np.array([[0.0, 0.0, 1.0], [-sy, cy, 0.0], [r00, r10, r20]]).T
        H = np.cross(p[:, None].T, axes.T).T
        rows = rows or [0, 1]
        sigma = s16_value(frame_settings["sigma"])
        wmax = 1 / sigma ** 2
        W = info[np.ix_(rows, rows)]
        dmax = max(W[i][i] for i in range(len(rows)))
        if dmax > wmax:
            W = W * wmax / dmax
        u = np.array(corr, dtype=float) * 2 * math.pi / 65536
        Hr = H[rows, :]
        z = m[rows] - p[rows] + Hr @ u
        keep = 1 - 2.0 ** -frame_settings["forget"] if frame_settings["forget"] else 1.0
        self.lam = keep * self.lam + Hr.T @ W @ Hr
        self.eta = keep * self.eta + Hr.T @ W @ z
        eps = s16_value(frame_settings["eps"])
        A = self.lam + eps * np.eye(3)
        uc = np.array(corr if anchor is None else anchor, dtype=float) * 2 * math.pi / 65536
        self.dhat = self.dhat + np.linalg.solve(A, self.eta - self.lam @ self.dhat + eps * (uc - self.dhat))
        return np.linalg.inv(A)


# ---------------------------------------------------------------------------
# Cases


def test_constants():
    consts = cal.Constants(settings())
    sigma = 51 / 1024
    check("wmax", abs(f64(consts.wmax) * sigma ** 2 - 1) < 1e-8, f"{f64(consts.wmax):.4f}")
    gate = 0x38E * 2 * math.pi / 65536
    check("gate_square", abs(f64(consts.g2) / gate ** 2 - 1) < 1e-8)
    check("min_speed_square", abs(f64(consts.ms2) - (0x0A00 / 512) ** 2) < 1e-9)
    check("reset_var_thr_eps", consts.vthr == emf.fl(1, -21) and consts.eps == emf.fl(2048, 0))
    check("rad_constant", abs(f64(cal.RAD) * 65536 / (2 * math.pi) - 1) < 1e-9)
    zero_sigma = cal.Constants(settings(sigma=0))
    check("wmax_sigma_zero_largest", zero_sigma.wmax == cal.LARGEST)


def test_weight_cap():
    wmax = cal.Constants(settings()).wmax
    info = [flt(1000.0), flt(-30.0), flt(5.0), flt(800.0), flt(7.0), flt(1200.0)]
    W, capped = cal.weights(info, [0, 1], wmax)
    scale = f64(wmax) / 1000.0
    check("cap_2d_from_xx", capped and abs(f64(W[(0, 1)]) / (-30.0 * scale) - 1) < 1e-8
          and abs(f64(W[(1, 1)]) / (800.0 * scale) - 1) < 1e-8 and (2, 2) not in W)
    W, capped = cal.weights(info, [0, 1, 2], wmax)
    scale = f64(wmax) / 1200.0
    check("cap_3d_from_zz", capped and abs(f64(W[(0, 0)]) / (1000.0 * scale) - 1) < 1e-8
          and abs(f64(W[(2, 2)]) / f64(wmax) - 1) < 1e-8 and W[(2, 0)] == W[(0, 2)])
    small = [flt(100.0), flt(2.0), flt(0.0), flt(50.0), flt(0.0), flt(0.0)]
    W, capped = cal.weights(small, [0, 1], wmax)
    check("no_cap_exact", not capped and W[(0, 0)] == small[0] and W[(0, 1)] == small[1] and W[(1, 1)] == small[3])


def test_rows():
    info3 = np.diag([200.0, 200.0, 100.0])
    info2 = np.diag([200.0, 200.0, 0.0])
    p = (15.0, 0.0, 0.2)
    cases = [
        ("rows_sensors_3d_vertical", cal.KIND_SENSORS, 1, 1, info3, [0, 1, 2]),
        ("rows_sensors_3d_no_vertical", cal.KIND_SENSORS, 1, 0, info3, [0, 1]),
        ("rows_sensors_3d_zz_zero", cal.KIND_SENSORS, 1, 1, info2, [0, 1]),
        ("rows_sensors_2d", cal.KIND_SENSORS, 0, 1, info3, [0, 1]),
        ("rows_prior_3d", cal.KIND_PRIOR, 1, 1, info3, [0, 1]),
    ]
    for name, kind, fit3d, vert, info, rows in cases:
        entry = sensor_input(p, p, info, kind=kind, vert=vert)
        result, _ = run_step(cal.new_unit(), settings(mode_3d=fit3d), [entry])
        detail = result.details[0]
        check(name, detail.get("rows") == rows and detail["outcome"] == "updated", f"rows {detail.get('rows')}")
    entry = sensor_input(p, p, info3, kind=cal.KIND_NONE)
    result, _ = run_step(cal.new_unit(), settings(), [entry])
    state = result.unit.sensors[0]
    check("kind_none_skipped", result.details[0]["outcome"] == "skipped" and state.flags() == 0
          and state.updates == 0 and state.rejects == 0)
    entry = sensor_input(p, p, info3, usable=0)
    result, _ = run_step(cal.new_unit(), settings(), [entry])
    check("not_usable_skipped", result.details[0]["outcome"] == "skipped" and result.unit.sensors[0].flags() == 0)
    slow = sensor_input((4.9, 0.3, 0.0), (4.9, 0.3, 0.0), info3)
    result, _ = run_step(cal.new_unit(), settings(), [slow])
    check("below_min_speed_skipped", result.details[0]["outcome"] == "skipped", "5 m/s against MIN_SPEED 5 m/s")


def test_gate():
    p = (20.0, 0.0, 0.0)
    info = np.diag([300.0, 300.0, 0.0])
    gate = 0x38E * 2 * math.pi / 65536
    limit = 2 * math.asin(gate / 2)
    for name, angle, gated in (("gate_accept_below", limit - 0.001, False), ("gate_reject_above", limit + 0.001, True),
                               ("gate_accept_negative", -(limit - 0.001), False),
                               ("gate_reject_negative", -(limit + 0.001), True)):
        entry = sensor_input(p, rotate_z(p, angle), info)
        result, _ = run_step(cal.new_unit(), settings(), [entry])
        state = result.unit.sensors[0]
        outcome = "gated" if gated else "updated"
        flags = cal.FLAG_GATED if gated else cal.FLAG_UPDATED
        check(name, result.details[0]["outcome"] == outcome and state.step_flags == flags
              and state.rejects == int(gated) and state.updates == int(not gated),
              f"turn {angle / DEG:.3f} deg, gate chord {limit / DEG:.3f} deg")

    # Misfit against the estimate: a learned 4 degrees lets 7 degrees in
    unit = cal.new_unit()
    state = unit.sensors[0]
    state.dhat = [flt(4 * DEG), cal.ZERO, cal.ZERO]
    state.updates = 3
    entry = sensor_input(p, rotate_z(p, -7 * DEG), info)
    result, _ = run_step(unit, settings(), [entry])
    check("gate_against_estimate", result.details[0]["outcome"] == "updated" and result.unit.sensors[0].updates == 4)
    entry = sensor_input(p, rotate_z(p, 7 * DEG), info)
    result, _ = run_step(unit, settings(), [entry])
    gated = result.unit.sensors[0]
    check("gated_keeps_state", result.details[0]["outcome"] == "gated" and gated.dhat == state.dhat
          and gated.lam == state.lam and gated.updates == 3 and gated.rejects == 1)


def test_update_float():
    """Several updates against the float64 step, with and without forgetting."""
    p0 = (18.0, 4.0, 0.0)
    info = np.array([[900.0, 40.0, 0.0], [40.0, 500.0, 0.0], [0.0, 0.0, 0.0]])
    turns = (1.2, 0.9, 1.5, 1.1)
    for forget in (0, 2):
        frame_settings = settings(cal_ctrl=0x001 | (forget << 8))
        unit = cal.new_unit()
        ref = Reference()
        worst = 0.0
        lam_error = 0.0
        for index, turn in enumerate(turns):
            p = rotate_z(p0, 0.2 * index)
            entry = sensor_input(p, rotate_z(p, -turn * DEG), info, angles=(0x1000, 0, 0))
            result, _ = run_step(unit, frame_settings, [entry])
            unit = result.unit
            ref.update(entry, frame_settings)
            state = unit.sensors[0]
            worst = max(worst, abs(f64(state.dhat[0]) - ref.dhat[0]))
            lam = np.array([[f64(state.lam[cal.tri3(j, k)]) for k in range(3)] for j in range(3)])
            lam_error = max(lam_error, float(np.max(np.abs(lam - ref.lam)) / np.max(np.abs(ref.lam))))
        check(f"update_float64_forget{forget}", worst < 1e-7 and lam_error < 1e-7,
              f"yaw {f64(unit.sensors[0].dhat[0]) / DEG:.4f} deg, float64 {ref.dhat[0] / DEG:.4f}, "
              f"difference {worst:.1e} rad, Lambda {lam_error:.1e}")

    # Forgetting scales the information by exactly 1 - 2^-k before the sum
    unit = cal.new_unit()
    frame_settings = settings(cal_ctrl=0x001 | (1 << 8))
    entry = sensor_input(p0, p0, info)
    first, _ = run_step(unit, frame_settings, [entry])
    second, _ = run_step(first.unit, frame_settings, [entry])
    lam1 = f64(first.unit.sensors[0].lam[0])
    lam2 = f64(second.unit.sensors[0].lam[0])
    check("forget_half", abs(lam2 / lam1 - 1.5) < 1e-8, f"{lam1:.1f} then {lam2:.1f}")


def test_3d_rows():
    """Pitch and roll seen from a vertical row of a side radar in 3-D, against float64."""
    info = np.diag([400.0, 400.0, 300.0])
    angles = (0x4000, 0x0200, 0x0100)
    unit = cal.new_unit()
    ref = Reference()
    frame_settings = settings(cal_ctrl=0x801, mode_3d=1, var_thr=0x00F00001)
    for index in range(6):
        heading = 0.3 * index
        p = (12.0 * math.cos(heading), 12.0 * math.sin(heading), 0.5 * (index - 2))
        m = rotate_z(p, -0.5 * DEG)
        m = (m[0], m[1], m[2] + 0.3 * DEG * p[1] - 0.2 * DEG * p[0])
        entry = sensor_input(p, m, info, vert=1, angles=angles)
        result, _ = run_step(unit, frame_settings, [entry])
        unit = result.unit
        inverse = ref.update(entry, frame_settings, rows=[0, 1, 2])
    state = unit.sensors[0]
    error = max(abs(f64(state.dhat[axis]) - ref.dhat[axis]) for axis in range(3))
    check("update_3d_float64", error < 1e-7 and result.details[0]["rows"] == [0, 1, 2],
          f"estimate {[round(f64(v) / DEG, 4) for v in state.dhat]} deg, difference {error:.1e} rad")
    expected = sum(1 << axis for axis in range(3) if inverse[axis][axis] < 2.0 ** -16)
    check("observed_3d", state.observed == expected, f"mask 0b{state.observed:03b}, variances "
          f"{[float('%.2e' % inverse[a][a]) for a in range(3)]}")


def test_pivot():
    # Relative test off passes a small positive pivot that the relative test fails
    matrix = [emf.ZERO] * 15
    matrix[emf.upper_index(0, 0)] = emf.ONE
    matrix[emf.upper_index(0, 1)] = flt(1 - 1e-5)
    matrix[emf.upper_index(1, 1)] = emf.ONE
    rhs = [emf.ONE, emf.ONE] + [emf.ZERO] * 3
    _, failed_rel, _ = emf.ldl_solve(2, matrix, rhs, [emf.ZERO] * 5, 0, False)
    _, failed_abs, _ = emf.ldl_solve(2, matrix, rhs, [emf.ZERO] * 5, 0, False, relative=False)
    check("ldl_relative_off", failed_rel == 0b10 and failed_abs == 0)

    # A zero ridge in 2-D leaves pitch and roll without information: both pivots fail
    p = (20.0, 2.0, 0.0)
    entry = sensor_input(p, rotate_z(p, -1 * DEG), np.diag([300.0, 300.0, 0.0]))
    frame_settings = settings(eps=0, var_thr=0x00000001)
    result, _ = run_step(cal.new_unit(), frame_settings, [entry])
    state = result.unit.sensors[0]
    detail = result.details[0]
    check("pivot_failed_zero_ridge", detail["failed"] == 0b110 and state.dhat[1] == cal.ZERO
          and state.dhat[2] == cal.ZERO and state.observed == 0b001,
          f"failed 0b{detail['failed']:03b}, yaw {f64(state.dhat[0]) / DEG:.4f} deg")
    result, _ = run_step(cal.new_unit(), settings(var_thr=0x00000001), [entry])
    check("pivot_ridge_passes", result.details[0]["failed"] == 0 and result.unit.sensors[0].observed == 0b001)


def test_observed():
    p = (20.0, 0.0, 0.0)
    entry = sensor_input(p, p, np.diag([300.0, 300.0, 0.0]))
    result, _ = run_step(cal.new_unit(), settings(), [entry])
    variance = f64(result.details[0]["data_variance"][0])
    check("observed_not_yet", result.unit.sensors[0].observed == 0, f"yaw variance {variance:.2e} against 2^-21")
    result, _ = run_step(cal.new_unit(), settings(var_thr=0x00F00001), [entry])
    check("observed_yaw_only", result.unit.sensors[0].observed == 0b001 and variance < 2.0 ** -16,
          "against 2^-16, pitch and roll held by the anchor")

    # Q against float64 and the anchor's share
    eps = emf.fl(128, 0)
    vthr = emf.fl(1, -19)
    values = np.array([[1e-6, 2e-8, 0.0], [2e-8, 1e-3, 1e-4], [0.0, 1e-4, 0.02]])
    P = [[flt(values[j][k]) for k in range(3)] for j in range(3)]
    observed, data_variance = cal.observed_axes(P, 0, eps, vthr)
    expected = [values[j][j] - 128 * float(values[j] @ values[j]) for j in range(3)]
    error = max(abs(f64(data_variance[j]) - expected[j]) / abs(expected[j]) for j in range(3))
    check("observed_data_variance", observed == 0b001 and error < 1e-8,
          f"Q {[float('%.3e' % f64(v)) for v in data_variance]}")
    observed, _ = cal.observed_axes(P, 0b001, eps, vthr)
    check("observed_failed_pivot", observed == 0)
    share = [[flt(1.0 / 2048), ZERO_F, ZERO_F], [ZERO_F] * 3, [ZERO_F] * 3]
    check("observed_share_bound", cal.observed_axes(share, 0, eps, emf.ONE)[0] & 1 == 1)
    share[0][0] = emf.fl((1 << 29) + 1, -29 - 11)
    check("observed_share_above", cal.observed_axes(share, 0, eps, emf.ONE)[0] & 1 == 0)

    # Yaw of a pitched radar is observed although its roll axis is held by the anchor
    unit = cal.new_unit()
    frame_settings = settings(mode_3d=1)
    for index in range(30):
        p = (20.0, 0.02 * math.sin(index), 0.0)
        entry = sensor_input(p, p, np.diag([2000.0, 2000.0, 2000.0]), vert=1, angles=(0, (-546) & 0xFFFF, 0))
        result, _ = run_step(unit, frame_settings, [entry])
        unit = result.unit
    detail = result.details[0]
    check("observed_pitched_yaw", unit.sensors[0].observed & 1 == 1 and not unit.sensors[0].observed & 4,
          f"pitch -3 degrees, 30 updates at 20 m/s: mask 0b{unit.sensors[0].observed:03b}, yaw P {f64(detail['P'][0][0]):.2e} Q "
          f"{f64(detail['data_variance'][0]):.2e}")


def correction_state(corr, target, observed=0b001, limit_flag=False):
    state = cal.SensorState()
    state.corr = list(corr)
    state.dhat = [flt(value * 2 * math.pi / 65536) for value in target]
    state.observed = observed
    state.limit = limit_flag
    return state


def test_correction():
    quiet = flt(1e-12)

    def run(corr, target, step, limit, observed=0b111, corr_en=1, limit_flag=False, variance=quiet):
        state = correction_state(corr, target, observed, limit_flag)
        cal.correct(state, settings(cal_ctrl=0x001 | (corr_en << 1), cal_step=(limit << 16) | step), [variance] * 3)
        return state.corr, state.limit

    check("corr_step_toward", run((0, 0, 0), (100, -100, 3), 4, 900) == ([4, -4, 3], False))
    check("corr_reaches_target", run((98, 0, 0), (100, 0, 0), 4, 900) == ([100, 0, 0], False))
    check("corr_clamped_target", run((8, 0, 0), (100, 0, 0), 4, 10) == ([10, 0, 0], True))
    check("corr_clamped_negative", run((-8, 0, 0), (-100, 0, 0), 4, 10) == ([-10, 0, 0], True))
    check("corr_limit_cleared", run((10, 0, 0), (5, 0, 0), 4, 10, limit_flag=True) == ([6, 0, 0], False))
    check("corr_limit_zero", run((0, 0, 0), (50, 0, 0), 4, 0) == ([0, 0, 0], True))
    check("corr_limit_zero_no_cut", run((0, 0, 0), (0, 0, 0), 4, 0) == ([0, 0, 0], False))

    # Four standard deviations: 10 units beyond the limit against a deviation of 2 and of 3 units
    unit_rad = 2 * math.pi / 65536
    check("limit_flag_four_sigma", run((0, 0, 0), (10, 0, 0), 4, 0, variance=flt((2 * unit_rad) ** 2))
          == ([0, 0, 0], True))
    check("limit_flag_noise", run((0, 0, 0), (10, 0, 0), 4, 0, variance=flt((3 * unit_rad) ** 2))
          == ([0, 0, 0], False))
    check("limit_flag_unobserved_estimate", run((0, 0, 0), (500, 0, 0), 4, 10, observed=0b110)
          == ([0, 0, 0], False))

    # A lowered LIMIT: c returns by STEP on an observed axis, and the flag stays while c is above it
    check("corr_lowered_limit_observed", run((900, 0, 0), (900, 0, 0), 4, 400) == ([896, 0, 0], True))
    check("corr_lowered_limit_unobserved", run((900, 0, 0), (900, 0, 0), 4, 400, observed=0b110)
          == ([900, 0, 0], True))
    check("corr_lowered_limit_reached", run((401, 0, 0), (0, 0, 0), 4, 400) == ([397, 0, 0], False))
    check("corr_unobserved_axes_keep", run((5, 6, 7), (100, 100, 100), 4, 900, observed=0b010) == ([5, 10, 7], False))
    check("corr_disabled_holds", run((5, 0, 0), (100, 0, 0), 4, 900, corr_en=0, limit_flag=True) == ([5, 0, 0], False))
    check("corr_step_largest", run((-32767, 0, 0), (32767, 0, 0), 0xFFFF, 0x7FFF) == ([32767, 0, 0], False))


def lane_keeping(frames, truth_deg, angles, seed, lateral=0.03, noise=0.02, speed=20.0):
    """Steps of one radar in 3-D on a straight lane with a slow lateral sway.

    The fused prediction is the true sensor velocity, and the fit sees it turned
    by the mount error less the correction in use (linearized, in float64).
    Returns the estimates and corrections of every step in degrees and binary
    angles, and the observed masks.
    """
    rng = np.random.default_rng(seed)
    truth = np.array(truth_deg) * DEG
    frame_settings = settings(mode_3d=1)
    unit = cal.new_unit()
    trace = []
    for index in range(frames):
        unit, setup = cal.start(unit, frame_settings, 0)
        used = np.array(setup.corr[0]) * 2 * math.pi / 65536
        angles_used = cal.angles_in_use(setup, 0, *angles)
        sy, cy, r00, r10, r20 = (value / 2.0 ** 18 for value in cal.geometry(*angles_used))
        axes = np.array([[0.0, 0.0, 1.0], [-sy, cy, 0.0], [r00, r10, r20]])
        p = np.array([speed, lateral * math.sin(2 * math.pi * index / 200), 0.0])
        H = np.cross(p, axes).T
        m = p + H @ (truth - used) + rng.normal(0.0, noise, 3)
        entry = sensor_input(p, m, np.diag([1 / noise ** 2] * 3), vert=1, angles=angles_used)
        unit = cal.step(unit, setup, [entry]).unit
        state = unit.sensors[0]
        trace.append(([f64(value) / DEG for value in state.dhat], list(state.corr), state.observed))
    return trace


def test_weak_combination():
    """Front radar at a mount pitch of -3 degrees: the unexcited roll stays at its anchor."""
    began = time.time()
    pitched = (0, (-546) & 0xFFFF, 0)
    bound = 1 / math.sqrt(2048) / DEG
    for seed in (1, 2):
        trace = lane_keeping(4000, (0.0, 0.0, 0.0), pitched, seed)
        roll = max(abs(estimate[2] - corr[2] * 360 / 65536) for estimate, corr, _ in trace)
        yaw = max(abs(estimate[0]) for estimate, _, _ in trace)
        check(f"cal_weak_combination_hold_seed{seed}", roll < bound and yaw < bound * math.sin(3 * DEG),
              f"4,000 steps: roll within {roll:.2f} deg of c (anchor spread {bound:.2f}), yaw within {yaw:.3f} deg "
              f"({time.time() - began:.1f} s)")

    # Yaw correction of the pitched radar
    trace = lane_keeping(2000, (1.0, 0.0, 0.0), pitched, 1, lateral=0.0)
    corr = trace[-1][1][0] * 360 / 65536
    lost = sum(1 for _, _, observed in trace[-500:] if not observed & 1)
    check("cal_pitched_yaw_corrected", abs(corr - 1.0) < 0.05 and lost == 0,
          f"1 deg yaw error, pitch -3 deg, straight at 20 m/s: c is {corr:.3f} deg after 2,000 steps, yaw "
          f"unobserved in {lost} of the last 500")
    pitch_zero = lane_keeping(2000, (1.0, 0.0, 0.0), (0, 0, 0), 1, lateral=0.0)
    corr = pitch_zero[-1][1][0] * 360 / 65536
    check("cal_level_yaw_corrected", abs(corr - 1.0) < 0.05, f"level front radar: c is {corr:.3f} deg after 2,000 "
          f"steps for 1 deg")


def test_prior_refusal():
    p = (20.0, 0.0, 0.0)
    entry = sensor_input(p, p, np.diag([300.0, 300.0, 0.0]), kind=cal.KIND_PRIOR)
    turning = settings(prior_speed=20 << 10, prior_yaw=3 << 10)
    result, _ = run_step(cal.new_unit(), turning, [entry])
    state = result.unit.sensors[0]
    check("prior_refused", result.details[0]["outcome"] == "skipped" and state.step_flags == cal.FLAG_ALAT_REFUSED
          and state.updates == 0, "1.05 m/s^2 against 0.5 m/s^2")
    gentle = settings(prior_speed=20 << 10, prior_yaw=1 << 10)
    result, _ = run_step(cal.new_unit(), gentle, [entry])
    state = result.unit.sensors[0]
    check("prior_accepted", state.step_flags == cal.FLAG_UPDATED | cal.FLAG_PRIOR_REF, "0.35 m/s^2")
    negative = settings(prior_speed=(-20 << 10) & 0xFFFFF, prior_yaw=3 << 10)
    result, _ = run_step(cal.new_unit(), negative, [entry])
    check("prior_refused_reversing", result.unit.sensors[0].step_flags == cal.FLAG_ALAT_REFUSED)
    unset = settings(prior_valid=0, prior_speed=20 << 10, prior_yaw=3 << 10)
    check("prior_not_valid_not_refused", not cal.Constants(unset).refused)
    others = sensor_input(p, p, np.diag([300.0, 300.0, 0.0]), kind=cal.KIND_SENSORS)
    result, _ = run_step(cal.new_unit(), turning, [others])
    check("sensor_reference_in_turn", result.unit.sensors[0].step_flags == cal.FLAG_UPDATED)
    entry = sensor_input(p, rotate_z(p, 10 * DEG), np.diag([300.0, 300.0, 0.0]), kind=cal.KIND_PRIOR)
    result, _ = run_step(cal.new_unit(), gentle, [entry])
    check("prior_gated_flags", result.unit.sensors[0].step_flags == cal.FLAG_GATED | cal.FLAG_PRIOR_REF)


def test_correction_in_use():
    """The correction in use is taken back out of the residual."""
    p = (20.0, 3.0, 0.0)
    info = np.diag([300.0, 300.0, 0.0])
    corr = 91
    unit = cal.new_unit()
    unit.sensors[0].corr = [corr, 0, 0]
    entry = sensor_input(p, rotate_z(p, -0.5 * DEG), info)
    frame_settings = settings()
    result, setup = run_step(unit, frame_settings, [entry])
    ref = Reference()
    ref.update(entry, frame_settings, corr=(corr, 0, 0))
    yaw = f64(result.unit.sensors[0].dhat[0])
    check("correction_in_use", setup.apply == 1 and abs(yaw - ref.dhat[0]) < 1e-8,
          f"estimate {yaw / DEG:.4f} deg with 0.5 deg seen and {corr} BAM applied")
    result, setup = run_step(unit, settings(cal_ctrl=0x001), [entry])
    check("correction_not_applied", setup.apply == 0 and abs(f64(result.unit.sensors[0].dhat[0]) - 0.5 * DEG)
          < 0.02 * DEG)


def test_record_and_readouts():
    unit = cal.new_unit()
    state = unit.sensors[1]
    state.dhat = [flt(-5 * 2 * math.pi / 65536), flt(7 * 2 * math.pi / 65536), flt(300 * 2 * math.pi / 65536)]
    state.corr = [-3, 4, -300]
    state.observed = 0b101
    state.limit = True
    state.step_flags = cal.FLAG_GATED
    state.updates = 70000
    state.rejects = 9
    beat = state.record_beat()
    expected = (0xFFFB | (7 << 16) | (300 << 32) | (0xFFFD << 48) | (4 << 64) | (0xFED4 << 80)
                | (0x2D << 96) | (0xFFFF << 112))
    check("record_beat", beat == expected, f"0x{beat:032x}")
    words = state.readout()
    check("readout_words", words == [0x0007FFFB, 300, 0x0004FFFD, 0xFED4, 0x2D, 70000, 9], str([hex(w) for w in words]))
    readouts = reg.cal_readouts(unit.readout_words(), 5, 2, 0x4)
    check("readout_map", readouts[0x820] == 0x0007FFFB and readouts[0x838] == 9 and readouts[0x784] == 5
          and readouts[0x788] == 2 and readouts[0x780] == 4 and reg.register_name(0x834) == "CAL_UPDATES.s1")


def test_clears():
    unit = cal.new_unit()
    yaw, pitch, roll = [0] * 6, [0] * 6, [0] * 6
    check("clear_none", cal.clear_mask(unit, yaw, pitch, roll, 0) == 0)
    check("clear_bits", cal.clear_mask(unit, yaw, pitch, roll, 0b100001) == 0b100001)
    pitch[2] = 5
    roll[4] = 0xFFFF
    yaw[1] = 0x8000
    check("clear_mount_change", cal.clear_mask(unit, yaw, pitch, roll, 0b000100) == 0b010110)
    kept = cal.keep_mount(unit, yaw, pitch, roll)
    check("clear_after_keep", cal.clear_mask(kept, yaw, pitch, roll, 0) == 0)
    for sensor in range(6):
        kept.sensors[sensor].corr = [1, 2, 3]
        kept.sensors[sensor].limit = True
        kept.sensors[sensor].updates = 4
    kept, setup = cal.start(kept, settings(), 0b000011)
    check("start_clears", kept.sensors[0].corr == [0, 0, 0] and kept.sensors[0].updates == 0
          and kept.sensors[2].corr == [1, 2, 3] and setup.misaligned == 0b111100 and setup.corr[1] == (0, 0, 0))
    _, setup = cal.start(kept, settings(cal_ctrl=0x001), 0)
    check("misaligned_needs_corr_en", setup.misaligned == 0 and setup.apply == 0)
    check("angles_in_use", cal.angles_in_use(cal.start(kept, settings(), 0)[1], 3, 0xFFFF, 0, 0x7FFF)
          == (0, 2, 0x8002))

    # Monitor average
    monitor = fusion.MonitorState(averages=[100] * 6, kept_yaw=[0] * 6)
    fields = {"sensor_count": 6, "mount_yaw": [0] * 6}
    check("monitor_clear_mask", fusion.commit_monitor(monitor, fields, 0b000100).averages == [100, 100, 0, 100, 100, 100])
    check("monitor_clear_none", fusion.commit_monitor(monitor, fields, 0).averages == [100] * 6)


def test_step_scope():
    p = (20.0, 0.0, 0.0)
    entry = sensor_input(p, p, np.diag([300.0, 300.0, 0.0]))
    unit = cal.new_unit()
    unit.sensors[3].step_flags = cal.FLAG_GATED
    unit.sensors[3].rejects = 2
    result, _ = run_step(unit, settings(sensor_count=2), [entry, None, entry])
    check("step_configured_only", result.unit.sensors[0].updates == 1 and result.unit.sensors[1].flags() == 0
          and result.unit.sensors[2].updates == 0 and result.unit.sensors[3].flags() == cal.FLAG_GATED
          and len(result.beats) == 2 and result.unit.steps == 1)
    result, _ = run_step(unit, settings(cal_ctrl=0x000), [entry])
    check("no_step_without_cal_en", result is None)
    answered = cal.record_response(cal.new_unit(), True)
    answered = cal.record_response(answered, True)
    check("record_write_error", answered.wr_err == 2 and answered.status() == 0x4
          and cal.record_response(answered, False).status() == 0)
    answered.steps = 3
    written = cal.counter_written(answered, reg.CAL_STEPS)
    check("counter_write_clears", written.steps == 0 and written.wr_err == 2 and answered.steps == 3
          and cal.counter_written(written, reg.CAL_WR_ERR).wr_err == 0)


# ---------------------------------------------------------------------------
# Frames


def frame_scene(frame, errors, **overrides):
    scene = scenes_fusion.mounted("four", 100 + frame, errors, speed=18.0, yaw_rate=4.0 * math.sin(frame / 3),
                                  prior=True, n=64, **overrides)
    return scene


def test_frame_disabled():
    """CAL_EN clear: no step, no record, the outputs of the frame unchanged by the calibration state."""
    scene = frame_scene(1, [1.0, 0, 0, 0])
    plain = hem_model.run_frame(scene.regs, scene.mem)
    unit = cal.new_unit()
    for state in unit.sensors:
        state.corr = [200, 10, -10]
        state.limit = True
    regs = dict(scene.regs)
    regs[reg.CAL_CTRL] = 0x802
    other = hem_model.run_frame(regs, scene.mem, cal_state=unit)
    check("frame_cal_disabled_identical", plain.writes == other.writes and plain.readouts == other.readouts
          and other.cal_step is None and not other.cal_done and other.cal_record is None
          and other.cal_state.sensors[0].corr == [200, 10, -10])


def test_frame_integration():
    """A short drive with one misaligned radar: record, read-outs, clears and the correction in use."""
    began = time.time()
    error_deg = 1.5
    truth = error_deg * 65536 / 360
    rec_addr = 0x40_0000
    monitor = None
    unit = None
    history = []
    record_ok = True
    applied_ok = True
    frames = 24
    for frame in range(1, frames + 1):
        scene = frame_scene(frame, [error_deg, 0, 0, 0])
        regs = dict(scene.regs)
        regs[reg.CAL_CTRL] = 0x807
        regs[reg.CAL_REC_ADDR_LO] = rec_addr
        regs[reg.CAL_VAR_THR] = 0x00F00001
        regs[reg.CAL_STEP] = (0x38E << 16) | 32
        before = unit.sensors[0].corr[0] if unit else 0
        result = hem_model.run_frame(regs, scene.mem, frame_number=frame, monitor_state=monitor, cal_state=unit,
                                     write_error_bursts=[("cal", None, 0)] if frame == 5 else ())
        monitor, unit = result.monitor_state, result.cal_state
        state = unit.sensors[0]
        history.append((f64(state.dhat[0]) / DEG, state.corr[0]))

        # Record in memory and read-outs
        addr, beats = result.cal_record
        image = [result.memory.read_beat(addr + 16 * index) for index in range(len(beats))]
        record_ok &= addr == rec_addr and image == [s.record_beat() for s in unit.sensors[:4]] and len(beats) == 4
        record_ok &= result.cal_readouts[reg.CAL_STEPS] == frame and result.cal_readouts[reg.CAL_WR_ERR] == 1 * (frame >= 5)
        record_ok &= result.cal_readouts[reg.CAL_STATUS] == (0x4 if frame == 5 else 0)
        record_ok &= result.cal_readouts[0x808] == (state.corr[0] & 0xFFFF) | ((state.corr[1] & 0xFFFF) << 16)

        # The frame's mount matrix used the correction in use
        geom = result.cal_inputs[0]["geom"]
        applied_ok &= geom == cal.geometry(before, 0, 0) and result.cal_setup.corr[0][0] == before
        print(f"  frame {frame}: yaw estimate {history[-1][0]:.3f} deg, correction {history[-1][1]} BAM, "
              f"R_YAW_ERR {result.fusion.yaw_err[0]}, flags 0x{state.flags():02x}", flush=True)
    check("drive_record_and_readouts", record_ok)
    check("drive_correction_in_use", applied_ok)
    estimate = history[-1][0]
    check("drive_estimate_toward_truth", abs(estimate - error_deg) < 0.05,
          f"yaw estimate {estimate:.3f} deg for {error_deg} deg")
    corrections = [corr for _, corr in history]
    rising = corrections[:corrections.index(max(corrections)) + 1]
    monotone = all(b >= a for a, b in zip(rising, rising[1:]))
    check("drive_correction_toward_truth", monotone and abs(corrections[-1] - truth) < 0.1 * truth,
          f"correction {corrections[-1]} BAM for {truth:.0f} BAM, rising without a step back {monotone}")
    others = [abs(f64(unit.sensors[sensor].dhat[0])) / DEG for sensor in (1, 2, 3)]
    check("drive_correct_radars_stay", max(others) < 0.1, f"{[round(v, 3) for v in others]} deg")

    # A pitch change of sensor 2 clears its state and, with CAL_EN, its monitor average
    scene = frame_scene(frames + 1, [error_deg, 0, 0, 0])
    regs = dict(scene.regs)
    regs[reg.CAL_CTRL] = 0x807
    regs[reg.CAL_REC_ADDR_LO] = rec_addr
    regs[reg.sensor_reg(reg.MOUNT_PITCH, 2)] = 3
    monitor.averages[2] = 1 << 16
    cleared = hem_model.run_frame(regs, scene.mem, frame_number=frames + 1, monitor_state=monitor, cal_state=unit)
    check("drive_clear_pitch_cal_en", cleared.cal_clear == 0b0100 and cleared.cal_state.sensors[2].updates == 1
          and cleared.cal_state.sensors[0].updates == unit.sensors[0].updates + 1
          and abs(cleared.monitor_state.averages[2]) < 1 << 16, f"average {cleared.monitor_state.averages[2]}")
    regs[reg.CAL_CTRL] = 0x806
    held = hem_model.run_frame(regs, scene.mem, frame_number=frames + 1, monitor_state=monitor, cal_state=unit)
    check("drive_clear_pitch_cal_off", held.cal_clear == 0b0100 and held.cal_state.sensors[2].updates == 0
          and held.monitor_state.averages[2] != 0 and held.cal_step is None and held.cal_record is None)
    print(f"drive: {frames + 2} frames in {time.time() - began:.1f} s", flush=True)


def test_frame_flags():
    """MOUNT_MISALIGNED from the LIMIT flag, the CAL_CLEAR bit and the angles in use of the DCU."""
    scene = frame_scene(2, [0, 0, 0, 0])
    regs = {**scene.regs, reg.CAL_CTRL: 0x803}
    cfg = reg.Config(regs)
    unit = cal.keep_mount(cal.new_unit(), cfg.mount_yaw, cfg.mount_pitch, cfg.mount_roll)
    unit.sensors[1].limit = True
    unit.sensors[1].corr = [-40, 0, 0]
    result = hem_model.run_frame(regs, scene.mem, cal_state=unit)
    flags = [(result.ego_words[26] >> (8 * sensor)) & 0xFF for sensor in range(4)]
    r_sets = (result.readouts[reg.sensor_reg(reg.R_SETS, 1)] >> 16) & 0xFF
    check("limit_sets_misaligned", flags[1] & hem_model.FLAG_MOUNT_MISALIGNED and r_sets & hem_model.FLAG_MOUNT_MISALIGNED
          and not flags[0] & hem_model.FLAG_MOUNT_MISALIGNED and result.ego_words[1] & hem_model.FLAG_MOUNT_MISALIGNED,
          f"sensor flags {[hex(value) for value in flags]}")
    held = hem_model.run_frame({**regs, reg.CAL_CTRL: 0x801}, scene.mem, cal_state=unit)
    check("limit_needs_corrections", not (held.ego_words[26] >> 8) & hem_model.FLAG_MOUNT_MISALIGNED)

    # The turned mount of sensor 1 turns its refined velocity by the correction
    plain = held.sensors[1]["refiner"].vel
    turned = result.sensors[1]["refiner"].vel
    angle = math.atan2(turned[1], turned[0]) - math.atan2(plain[1], plain[0])
    check("correction_turns_fit", abs(angle * 65536 / (2 * math.pi) + 40) < 2,
          f"{angle * 65536 / (2 * math.pi):.1f} BAM for -40")

    # CAL_CLEAR clears the state, and the monitor average only with CAL_EN
    monitor = fusion.MonitorState(averages=[5 << 16] * 6, kept_yaw=list(cfg.mount_yaw))
    for ctrl, average_cleared in ((0x800, False), (0x801, True)):
        cleared = hem_model.run_frame({**regs, reg.CAL_CTRL: ctrl, reg.CAL_CLEAR: 0b000010}, scene.mem,
                                      monitor_state=monitor, cal_state=unit)
        state = cleared.cal_state.sensors[1]
        before = cleared.fusion.monitor.get(1, {}).get("before")
        check(f"cal_clear_bit_ctrl_{ctrl:03x}", cleared.cal_clear == 0b000010 and state.corr == [0, 0, 0]
              and not state.limit and (before == 0) == average_cleared
              and not (cleared.ego_words[26] >> 8) & hem_model.FLAG_MOUNT_MISALIGNED, f"average before {before}")


def test_frame_references():
    """Kinds, vertical bits and rows of the monitor's references."""
    cases = (
        # Each centreline radar alone leaves the yaw rate open, so both take the prior
        ("ref_prior_centreline", scenes_fusion.centreline(5, front_error=1.0), [(2, 0)] * 2, [[0, 1]] * 2),
        ("ref_sensors_2d", scenes_fusion.mounted("four", 8, [1.0, 0, 0, 0], prior=False), [(1, 0)] * 4, [[0, 1]] * 4),
        # The rear radar's reference comes from the two side radars at one x, which leave the pitch rate open
        ("ref_sensors_3d", scenes_fusion.mounted("four", 7, [1.0, 0, 0, 0], mode="3d", n=96),
         [(1, 1), (1, 0), (1, 1), (1, 1)], [[0, 1, 2], [0, 1], [0, 1, 2], [0, 1, 2]]),
    )
    for name, scene, kinds, rows in cases:
        result = hem_model.run_frame({**scene.regs, reg.CAL_CTRL: 0x801}, scene.mem)
        got = [(entry["kind"], entry["vert"]) for entry in result.cal_inputs]
        got_rows = [detail.get("rows") for detail in result.cal_step.details]
        check(name, got == kinds and got_rows == rows, f"kinds and vertical bits {got}, rows {got_rows}")


def test_legality():
    base = frame_scene(1, [0, 0, 0, 0]).regs
    regs = {**base, reg.CAL_CTRL: 0x805, reg.CAL_REC_ADDR_LO: 0x40}
    check("legal_rec_addr_misaligned", not reg.check_config(regs)[0])
    regs[reg.CAL_CTRL] = 0x801
    check("legal_rec_addr_without_rec_en", reg.check_config(regs)[0])
    regs[reg.CAL_CTRL] = 0x804
    check("legal_rec_addr_without_cal_en", reg.check_config(regs)[0])
    regs = {**base, reg.CAL_CTRL: 0x801, reg.CAL_EPS: 0x00050000}
    check("legal_eps_zero", not reg.check_config(regs)[0])
    regs[reg.CAL_CTRL] = 0x800
    check("legal_eps_zero_without_cal_en", reg.check_config(regs)[0])


def main():
    began = time.time()
    test_constants()
    test_weight_cap()
    test_rows()
    test_gate()
    test_update_float()
    test_3d_rows()
    test_pivot()
    test_observed()
    test_weak_combination()
    test_correction()
    test_prior_refusal()
    test_correction_in_use()
    test_record_and_readouts()
    test_clears()
    test_step_scope()
    test_legality()
    test_frame_disabled()
    test_frame_flags()
    test_frame_references()
    test_frame_integration()
    print(f"cal_selftest: {RESULTS['passed']} passed, {RESULTS['failed']} failed in {time.time() - began:.1f} s")
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
