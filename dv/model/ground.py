# Ground plane model

"""Bit-accurate model of the ground unit, hem_ground, and its engine jobs.

The model takes the frame model's per-sensor results and leaves the frame
model untouched: ``run_frame`` runs ``hem_model.run_frame`` and, in a ground
frame, adds the passes, the plane and fused jobs, the ``GROUND`` label bits,
the ground rows of the calibration step and the ground record. Outside a
ground frame it returns the frame model's result as it is, with only the
ground clears and read-out clears of the START applied to the ground state.

The ground registers are kept here (offsets and reset values) and are read
from the register dict of the frame, so the frame model's register map is
unchanged.
"""

import numpy as np

from . import cal
from . import emf
from . import hem_model
from .fixed import rnd, sat, to_signed
from .refiner import HW
from .registers import ERR_BRESP, MAX_SENSORS, MOUNT_PITCH, MOUNT_ROLL, MOUNT_X, MOUNT_Y, MOUNT_YAW, MOUNT_Z, \
    STATUS, Config, cal_readouts, sensor_reg

ZERO = emf.ZERO
TINY = (0, 1 << 29, -39)
SLOPE_SCALE = 51472
ANGLE_MASK = 0xFFF

# Configuration registers and reset values
GND_CTRL = 0x6C0
GND_REC_ADDR_LO = 0x6C4
GND_REC_ADDR_HI = 0x6C8
GROUND_Z = 0x6CC
GND_WINDOW = 0x6D0
GND_GATE1 = 0x6D4
GND_GATE2 = 0x6D8
GND_BAND = 0x6DC
GND_FIT = 0x6E0
GND_NOISE = 0x6E4
GND_STRAY = 0x6E8
GND_SUSPECT = 0x6EC
GND_SIGMA = 0x6F0
GND_FRAME_GATE = 0x6F4
GND_CAL_GATE = 0x6F8
RESETS = {
    GND_CTRL: 0x00044600, GND_REC_ADDR_LO: 0, GND_REC_ADDR_HI: 0, GROUND_Z: 0, GND_WINDOW: 0x14000280,
    GND_GATE1: 0x002600B6, GND_GATE2: 0x0013005B, GND_BAND: 0x0013005B, GND_FIT: 0x0014000D,
    GND_NOISE: 0x00000004, GND_STRAY: 0x00260222, GND_SUSPECT: 0x00000024, GND_SIGMA: 0x00F60001,
    GND_FRAME_GATE: 0x0000005B, GND_CAL_GATE: 0x0000038E,
}

# Status and read-outs
GND_STATUS = 0x790
GND_FRAMES = 0x794
GND_GATED = 0x798
GND_WR_ERR = 0x79C
G_BASE = 0x900
G_STRIDE = 0x20
G_HEIGHT = 0x00
G_SLOPE_X = 0x04
G_SLOPE_Y = 0x08
G_STAT = 0x0C
G_FLAGS = 0x10
G_VAR = 0x14
G_HEIGHT_ERR = 0x18
G_CAL = 0x1C
ROAD_BASE = 0x9C0
ROAD_WORDS = ("ROAD_HEIGHT", "ROAD_SLOPE_X", "ROAD_SLOPE_Y", "ROAD_STAT", "ROAD_VAR_H", "ROAD_VAR_X",
              "ROAD_COV_XY", "ROAD_VAR_Y", "ROAD_MEAN_X", "ROAD_MEAN_Y")

# G_FLAGS bits
FLAG_RUN = 0x01
FLAG_VALID = 0x02
FLAG_HELD_X = 0x04
FLAG_HELD_Y = 0x08
FLAG_SEED_NOMINAL = 0x10
FLAG_SUSPECT = 0x20
FLAG_REF = 0x40
FLAG_ROWS = 0x80

# ROAD_STAT bits
ROAD_VALID = 0x1
ROAD_HELD_X = 0x2
ROAD_HELD_Y = 0x4
ROAD_GATE_PASS = 0x8

# Label bit
LABEL_GROUND = 0x4

# Held slopes as ldl state bits
HELD_A = 1 << 1
HELD_B = 1 << 2

FRAME_FLAG_WRITE_ERROR = 0x40
STATUS_AXI_ERR = 0x8
COUNTER_MAX = 0xFFFFFFFF
WORD = 0xFFFFFFFF


def register(regs, offset):
    return regs.get(offset, RESETS[offset]) & WORD


def slope(angle):
    """Q1.17 slope of a 12-bit angle field, its angle in radians."""
    return rnd(angle * SLOPE_SCALE, 12)


class Settings:
    """Ground fields of a frame's active copy."""

    def __init__(self, regs):
        ctrl = register(regs, GND_CTRL)
        self.enable = ctrl & 1
        self.record = (ctrl >> 1) & 1
        self.height_shift = (ctrl >> 8) & 0xF
        self.road_shift = (ctrl >> 12) & 0xF
        self.seed_hold = max(1, (ctrl >> 16) & 0xF)
        self.rec_addr = register(regs, GND_REC_ADDR_LO) | ((register(regs, GND_REC_ADDR_HI) & 0xFF) << 32)
        self.ground_z = to_signed(register(regs, GROUND_Z), 16)
        window = register(regs, GND_WINDOW)
        self.low = window & 0xFFFF
        self.high = window >> 16
        self.gate1 = self._gate(register(regs, GND_GATE1))
        self.gate2 = self._gate(register(regs, GND_GATE2))
        self.band = self._gate(register(regs, GND_BAND))
        fit = register(regs, GND_FIT)
        self.huber = fit & 0x3FFF
        self.min_count = (fit >> 16) & 0x1FFF
        self.noise = register(regs, GND_NOISE) & 0xFFFF
        stray = register(regs, GND_STRAY)
        self.stray_angle = stray & ANGLE_MASK
        self.stray_height = stray >> 16
        self.suspect = register(regs, GND_SUSPECT) & ANGLE_MASK
        self.sigma = register(regs, GND_SIGMA) & 0xFFFFFF
        self.frame_gate = register(regs, GND_FRAME_GATE) & ANGLE_MASK
        self.cal_gate = register(regs, GND_CAL_GATE) & 0xFFFF

    @staticmethod
    def _gate(word):
        return word & ANGLE_MASK, word >> 16


def legal(regs):
    """(legal, reason) of the ground settings of a START."""
    settings = Settings(regs)
    if not settings.enable:
        return True, ""
    if settings.record and settings.rec_addr & 0x7F:
        return False, "ground record address not aligned"
    if settings.high > 8192:
        return False, "GND_RANGE_MAX above 8192"
    if settings.min_count < 4:
        return False, "GND_MIN_COUNT below 4"
    return True, ""


# ---------------------------------------------------------------------------
# State


class SensorGround:
    def __init__(self):
        self.seed = None
        self.misses = 0
        self.average = 0


class Unit:
    """Ground state: seeds, height averages, running means, counters and read-outs."""

    def __init__(self):
        self.sensors = [SensorGround() for _ in range(MAX_SENSORS)]
        self.mean_x = 0
        self.mean_y = 0
        self.kept_mount = [(0,) * 6] * MAX_SENSORS
        self.kept_ground_z = 0
        self.kept_apply = 0
        self.frames = 0
        self.gated = 0
        self.wr_err = 0
        self.wr_err_flag = False
        self.gated_flag = False
        self.planes = [None] * MAX_SENSORS
        self.flags = [0] * MAX_SENSORS
        self.road = [0] * 8

    def copy(self):
        other = Unit()
        for name, value in self.__dict__.items():
            setattr(other, name, list(value) if isinstance(value, list) else value)
        other.sensors = []
        for state in self.sensors:
            copy = SensorGround()
            copy.seed, copy.misses, copy.average = state.seed, state.misses, state.average
            other.sensors.append(copy)
        return other

    def status(self):
        return (0x2 if self.wr_err_flag else 0) | (0x4 if self.gated_flag else 0)

    def readouts(self, cal_unit=None):
        """Register offset -> value of every ground read-out."""
        words = {GND_STATUS: self.status(), GND_FRAMES: self.frames, GND_GATED: self.gated,
                 GND_WR_ERR: self.wr_err}
        for sensor in range(MAX_SENSORS):
            base = G_BASE + G_STRIDE * sensor
            plane = self.planes[sensor]
            values = plane["words"] if plane is not None else [0] * 5
            words[base + G_HEIGHT] = values[0]
            words[base + G_SLOPE_X] = values[1]
            words[base + G_SLOPE_Y] = values[2]
            words[base + G_STAT] = values[3]
            words[base + G_VAR] = values[4]
            words[base + G_FLAGS] = self.flags[sensor]
            words[base + G_HEIGHT_ERR] = height_error_word(self.sensors[sensor].average) & WORD
            words[base + G_CAL] = cal_unit.sensors[sensor].ground_word() if cal_unit is not None else 0
        for index, value in enumerate(self.road):
            words[ROAD_BASE + 4 * index] = value & WORD
        words[ROAD_BASE + 32] = self.mean_x & WORD
        words[ROAD_BASE + 36] = self.mean_y & WORD
        return words


def new_unit():
    return Unit()


def height_error_word(average):
    return sat(rnd(average, 16), 16)


def mount_words(regs, sensor):
    cfg = regs if isinstance(regs, Config) else Config(regs)
    return tuple(cfg.regs[sensor_reg(base, sensor)] & 0xFFFF
                 for base in (MOUNT_X, MOUNT_Y, MOUNT_Z, MOUNT_YAW, MOUNT_PITCH, MOUNT_ROLL))


def start(unit, regs, setup=None):
    """Clears and read-out clears of an accepted START; returns (unit, clear mask, GROUND_Z changed).

    setup is the calibration's Setup of the same START (cal_corr_apply and
    cal_corr after its clears), None for a frame model without calibration.
    """
    unit = unit.copy()
    cfg = Config(regs)
    settings = Settings(regs)
    clear = cfg.cal_clear & 0x3F
    for sensor in range(MAX_SENSORS):
        words = mount_words(cfg, sensor)
        if words != unit.kept_mount[sensor]:
            clear |= 1 << sensor
        unit.kept_mount[sensor] = words
    ground_z = settings.ground_z & 0xFFFF
    z_changed = ground_z != unit.kept_ground_z
    unit.kept_ground_z = ground_z
    for sensor in range(MAX_SENSORS):
        if (clear >> sensor) & 1:
            unit.sensors[sensor] = SensorGround()
        if z_changed:
            unit.sensors[sensor].average = 0

    # Seeds measured with the other mount angles
    apply = setup.apply if setup is not None else 0
    if setup is not None and apply != unit.kept_apply:
        for sensor in range(MAX_SENSORS):
            if any(setup.corr[sensor]):
                unit.sensors[sensor].seed = None
                unit.sensors[sensor].misses = 0
    unit.kept_apply = apply
    unit.planes = [None] * MAX_SENSORS
    unit.flags = [0] * MAX_SENSORS
    unit.road = [0] * 8
    unit.wr_err_flag = False
    unit.gated_flag = False
    return unit, clear, z_changed


# ---------------------------------------------------------------------------
# Lanes


class Lanes:
    """Store entries of a half below COUNT as int64 arrays."""

    def __init__(self, entries):
        self.u = np.array([entry["u"] for entry in entries], dtype=np.int64).reshape(-1, 3)
        self.d = np.array([entry["doppler"] for entry in entries], dtype=np.int64)
        self.w = np.array([entry["weight"] for entry in entries], dtype=np.int64)
        self.rho = np.array([entry["range"] for entry in entries], dtype=np.int64)
        self.accepted = self.w > 0
        self.dx = rnd(self.rho * self.u[:, 0], 17)
        self.dy = rnd(self.rho * self.u[:, 1], 17)
        self.dz = rnd(self.rho * self.u[:, 2], 17)

    def stationary(self, velocity, t, period):
        """Stationary by the labeler's rule against a velocity in 2^-11 m/s."""
        p = self.u[:, 0] * velocity[0] + self.u[:, 1] * velocity[1] + self.u[:, 2] * velocity[2]
        r = 4 * self.d + rnd(p, 17)
        k = np.zeros_like(r)
        if period:
            n = (r + period // 2) // period
            r = r - n * period
            k = -n
        return (k >= -7) & (k <= 7) & (np.abs(r) <= 4 * t)

    def window(self, settings):
        return (self.rho >= settings.low) & (self.rho <= settings.high)

    def residual(self, plane):
        h, a, b = plane
        return self.dz - h - rnd(a * self.dx + b * self.dy, 17)

    def tolerance(self, gate):
        angle, floor = gate
        return np.maximum(floor, rnd(slope(angle) * self.rho, 17))


def pass_sums(lanes, base, plane, gate, huber):
    """Candidates and the eleven sums of one pass."""
    e = lanes.residual(plane)
    candidate = base & (np.abs(e) <= lanes.tolerance(gate))
    kg = (1 << 24) // max(1, huber)
    j = np.minimum(63, (np.abs(e) * kg) >> 20)
    q = np.where(candidate, (lanes.w * HW[j] + 255) >> 8, 0)
    dx, dy, dz = lanes.dx, lanes.dy, lanes.dz
    sums = [int(np.sum(value)) for value in (q, q * dx, q * dy, q * dz, q * dx * dx, q * dx * dy, q * dy * dy,
                                             q * dx * dz, q * dy * dz, q * dz * dz)]
    return {"n": int(np.count_nonzero(candidate)), "sums": sums, "candidate": candidate, "q": q, "e": e}


# ---------------------------------------------------------------------------
# Plane jobs


def plane_job(sums, n, min_count, held_in, final, mount_z=0, ground_z=0, noise=1):
    """Pass job on the engine: solve, fixed-point plane and, for pass 2, the final plane's outputs."""
    job = {"valid": False, "held": held_in, "n": n}
    if n < min_count:
        return job
    s0, sx, sy, sz, sxx, sxy, syy, sxz, syz, szz = sums
    A = {(0, 0): emf.fl(s0, 0), (0, 1): emf.fl(sx, -7), (0, 2): emf.fl(sy, -7),
         (1, 1): emf.fl(sxx, -14), (1, 2): emf.fl(sxy, -14), (2, 2): emf.fl(syy, -14)}
    c = [emf.fl(sz, -7), emf.fl(sxz, -14), emf.fl(syz, -14)]
    zz = emf.fl(szz, -14)
    matrix = [ZERO] * 15
    for (j, k), value in A.items():
        matrix[emf.upper_index(j, k)] = value
    x, failed, inverse = emf.ldl_solve(3, matrix, c + [ZERO, ZERO], [ZERO] * 5, held_in, final, relative=True)
    held = held_in | failed
    theta = x[:3]
    job.update(valid=True, held=held, theta=theta, A=A, c=c,
               fixed=(emf.tofix(theta[0], -7, 18), emf.tofix(theta[1], -17, 18), emf.tofix(theta[2], -17, 18)))
    if not final:
        return job
    active = [0] + [j for j in (1, 2) if not (held >> j) & 1]

    # Residual variance per unit weight, floored
    R = zz
    for j in active:
        R = emf.fsub(R, emf.fmul(theta[j], c[j]))
    nv = emf.fl(max(1, noise), -14)
    V = emf.fmul(R, cal.recip_unit(emf.fl(n - 3, 0)))
    if not emf.gt(V, nv):
        V = nv

    # Information, zero in held rows and columns
    iv = cal.recip_unit(V)
    info = {}
    for j in range(3):
        for k in range(j, 3):
            info[(j, k)] = emf.fmul(A[(j, k)], iv) if j in active and k in active else ZERO

    # Slope information with h eliminated
    r0 = cal.recip_unit(info[(0, 0)])
    ta = emf.fmul(info[(0, 1)], r0)
    tb = emf.fmul(info[(0, 2)], r0)
    maa = emf.fsub(info[(1, 1)], emf.fmul(ta, info[(0, 1)]))
    mab = emf.fsub(info[(1, 2)], emf.fmul(ta, info[(0, 2)]))
    mbb = emf.fsub(info[(2, 2)], emf.fmul(tb, info[(0, 2)]))

    # Information of the height, and the height error
    p00 = inverse[emf.upper_index(0, 0)]
    om = cal.recip_unit(emf.fmul(p00, V))
    eh = emf.tofix(emf.neg(emf.fadd(theta[0], emf.fl(mount_z - ground_z, -10))), -10, 16)
    variance = min((1 << 32) - 1, emf.tofix(V, -14, 40))
    job.update(R=R, V=V, info=info, M=(maa, mab, mbb), om=om, eh=eh, P00=p00,
               words=[emf.tofix(theta[0], -16, 24) & WORD, emf.tofix(theta[1], -24, 32) & WORD,
                      emf.tofix(theta[2], -24, 32) & WORD, 0, variance])
    return job


def nominal_height(cfg, settings, sensor):
    return rnd(settings.ground_z - cfg.mount_z[sensor], 3)


def sensor_fit(lanes, labeling, t, period, settings, seed, hn, mount_z):
    """Both passes and jobs of a sensor with a ground fit."""
    base = lanes.accepted & lanes.stationary(labeling, t, period) & lanes.window(settings)
    limit = slope(settings.stray_angle)
    nominal = seed is None or abs(seed[1]) > limit or abs(seed[2]) > limit or \
        abs(seed[0] - hn) > settings.stray_height
    reference = (hn, 0, 0) if nominal else seed
    first = pass_sums(lanes, base, reference, settings.gate1, settings.huber)
    job1 = plane_job(first["sums"], first["n"], settings.min_count, 0, False)
    fit = {"reference": reference, "nominal": nominal, "pass1": first, "job1": job1, "pass2": None,
           "job2": {"valid": False, "held": 0, "n": 0}}
    if job1["valid"]:
        second = pass_sums(lanes, base, job1["fixed"], settings.gate2, settings.huber)
        fit["pass2"] = second
        fit["job2"] = plane_job(second["sums"], second["n"], settings.min_count, job1["held"], True, mount_z,
                                settings.ground_z, settings.noise)
    final = fit["job2"]
    flags = FLAG_RUN | (FLAG_SEED_NOMINAL if nominal else 0)
    words = [0] * 5
    if final["valid"]:
        flags |= FLAG_VALID
        flags |= FLAG_HELD_X if final["held"] & HELD_A else 0
        flags |= FLAG_HELD_Y if final["held"] & HELD_B else 0
        words = list(final["words"])
    n2 = fit["pass2"]["n"] if fit["pass2"] is not None else 0
    words[3] = (n2 & 0x1FFF) | ((first["n"] & 0x1FFF) << 16)
    fit.update(flags=flags, words=words, valid=final["valid"])
    return fit


def next_seed(state, fit, hold):
    """Seed and miss count from a sensor's final plane, at the start of the fused job."""
    if fit is None:
        return
    final = fit["job2"]
    if not final["valid"]:
        state.misses += 1
        if state.misses >= hold:
            state.seed = None
            state.misses = 0
        return
    state.misses = 0
    if not final["held"]:
        state.seed = final["fixed"]


# ---------------------------------------------------------------------------
# Fused job


def fsum(values):
    total = ZERO
    for value in values:
        total = emf.fadd(total, value)
    return total


def solve2(p, r, t, ma, mb):
    """2 x 2 solve for (a, b): (x, determined axes as a set of 'a' and 'b', covariance (p, r, t))."""
    if emf.gt(p, ZERO) and emf.gt(t, ZERO):
        pt = emf.fmul(p, t)
        det = emf.fsub(pt, emf.fmul(r, r))
        if emf.gt(det, ZERO) and not emf.lt(det, emf.fmul(pt, TINY)):
            inverse = cal.recip_unit(det)
            xa = emf.fmul(emf.fsub(emf.fmul(t, ma), emf.fmul(r, mb)), inverse)
            xb = emf.fmul(emf.fsub(emf.fmul(p, mb), emf.fmul(r, ma)), inverse)
            covariance = (emf.fmul(t, inverse), emf.neg(emf.fmul(r, inverse)), emf.fmul(p, inverse))
            return (xa, xb), {"a", "b"}, covariance
    if emf.gt(p, ZERO):
        ip = cal.recip_unit(p)
        return (emf.fmul(ma, ip), ZERO), {"a"}, (ip, ZERO, ZERO)
    if emf.gt(t, ZERO):
        it = cal.recip_unit(t)
        return (ZERO, emf.fmul(mb, it)), {"b"}, (ZERO, ZERO, it)
    return (ZERO, ZERO), set(), (ZERO, ZERO, ZERO)


def solve_set(planes, members):
    """solve2 of the sums of M and m over a set of sensors, in ascending order."""
    members = sorted(members)
    sums = [fsum(planes[t]["M"][i] for t in members) for i in range(3)]
    moments = [fsum(planes[t]["m"][i] for t in members) for i in range(2)]
    return solve2(sums[0], sums[1], sums[2], moments[0], moments[1])


def magnitude(value):
    return (0, value[1], value[2]) if value[1] else ZERO


def fused_job(fits, cfg, settings):
    """Suspects, references, road plane and the rows for the calibration, on the engine."""
    planes = {}
    for sensor, fit in enumerate(fits):
        if fit is None or not fit["valid"]:
            continue
        job = fit["job2"]
        maa, mab, mbb = job["M"]
        a, b = job["theta"][1], job["theta"][2]
        planes[sensor] = {"theta": job["theta"], "M": job["M"], "om": job["om"], "held": job["held"],
                          "m": (emf.fadd(emf.fmul(maa, a), emf.fmul(mab, b)),
                                emf.fadd(emf.fmul(mab, a), emf.fmul(mbb, b)))}
    valid = sorted(planes)
    sus_limit = emf.fmul(emf.fl(settings.suspect, 0), cal.RAD)

    # Suspects by successive removal
    remaining = list(valid)
    suspects = []
    most = (len(valid) - 1) // 2
    while len(remaining) >= 3 and len(suspects) < most:
        worst = None
        worst_dev = None
        for t in remaining:
            mean, determined, _ = solve_set(planes, [other for other in remaining if other != t])
            dev = ZERO
            for index, axis in enumerate(("a", "b")):
                diagonal = planes[t]["M"][0 if axis == "a" else 2]
                if axis in determined and emf.gt(diagonal, ZERO):
                    d = magnitude(emf.fsub(planes[t]["theta"][1 + index], mean[index]))
                    if emf.gt(d, dev):
                        dev = d
            if worst is None or emf.gt(dev, worst_dev):
                worst, worst_dev = t, dev
        if emf.gt(worst_dev, sus_limit):
            suspects.append(worst)
            remaining.remove(worst)
        else:
            break
    trusted = [s for s in valid if s not in suspects]

    # References, suspects included
    references = {}
    for sensor in valid:
        others = [t for t in trusted if t != sensor]
        if len(others) >= 2:
            references[sensor] = solve_set(planes, others)

    # Road plane
    road = {"valid": bool(trusted)}
    if trusted:
        (ar, br), determined, covariance = solve_set(planes, trusted)
        z0 = {}
        for t in trusted:
            x = emf.fl(cfg.mount_x[t], -10)
            y = emf.fl(cfg.mount_y[t], -10)
            z = emf.fl(cfg.mount_z[t], -10)
            z0[t] = emf.fsub(emf.fadd(z, planes[t]["theta"][0]), emf.fadd(emf.fmul(ar, x), emf.fmul(br, y)))
        weight = fsum(planes[t]["om"] for t in trusted)
        inverse = cal.recip_unit(weight)
        z0r = emf.fmul(fsum(emf.fmul(planes[t]["om"], z0[t]) for t in trusted), inverse)
        road.update(a=ar, b=br, determined=determined, covariance=covariance, height=z0r, variance=inverse, z0=z0)

    # Rows for the calibration step
    rows = {}
    for sensor, (reference, determined, _) in references.items():
        held = planes[sensor]["held"]
        chosen = []
        if not held & HELD_B and "b" in determined:
            chosen.append(0)
        if not held & HELD_A and "a" in determined:
            chosen.append(1)
        theta = planes[sensor]["theta"]
        maa, mab, mbb = planes[sensor]["M"]
        rows[sensor] = {"rows": chosen, "zg": [emf.fsub(reference[1], theta[2]), emf.fsub(theta[1], reference[0])],
                        "wg": [mbb, emf.neg(mab), maa], "determined": determined}
    return {"planes": planes, "valid": valid, "suspects": suspects, "trusted": trusted, "references": references,
            "road": road, "rows": rows}


def road_words(fused):
    """ROAD_HEIGHT to ROAD_VAR_Y before the frame gate bit."""
    valid_mask = sum(1 << s for s in fused["valid"])
    trusted_mask = sum(1 << s for s in fused["trusted"])
    suspect_mask = sum(1 << s for s in fused["suspects"])
    stat = (valid_mask << 8) | (trusted_mask << 16) | (suspect_mask << 24)
    road = fused["road"]
    if not road["valid"]:
        return [0, 0, 0, stat, 0, 0, 0, 0]
    stat |= ROAD_VALID
    stat |= 0 if "a" in road["determined"] else ROAD_HELD_X
    stat |= 0 if "b" in road["determined"] else ROAD_HELD_Y
    cov = road["covariance"]
    return [emf.tofix(road["height"], -16, 24) & WORD, emf.tofix(road["a"], -24, 32) & WORD,
            emf.tofix(road["b"], -24, 32) & WORD, stat, emf.tofix(road["variance"], -32, 32) & WORD,
            emf.tofix(cov[0], -40, 32) & WORD, emf.tofix(cov[1], -40, 32) & WORD, emf.tofix(cov[2], -40, 32) & WORD]


def finish_fused(unit, fits, fused, settings, sensor_count):
    """Integer end of the fused job: frame gate, running means, height averages, flags, calibration rows."""
    words = road_words(fused)
    stat = words[3]
    level = (stat & ROAD_VALID) and not (stat & (ROAD_HELD_X | ROAD_HELD_Y))
    sx = to_signed(words[1], 32)
    sy = to_signed(words[2], 32)
    gate = slope(settings.frame_gate) << 7
    passed = bool(level and abs(sx - unit.mean_x) <= gate and abs(sy - unit.mean_y) <= gate)
    if level:
        unit.mean_x = unit.mean_x + ((sx - unit.mean_x) >> settings.road_shift)
        unit.mean_y = unit.mean_y + ((sy - unit.mean_y) >> settings.road_shift)
    if passed:
        stat |= ROAD_GATE_PASS
    else:
        unit.gated = min(COUNTER_MAX, unit.gated + 1)
    unit.gated_flag = not passed
    words[3] = stat
    unit.road = words

    # Height averages
    for sensor in fused["valid"]:
        state = unit.sensors[sensor]
        eh = fits[sensor]["job2"]["eh"]
        state.average = state.average + (((eh << 16) - state.average) >> settings.height_shift)

    # Flags and rows
    cal_rows = [None] * MAX_SENSORS
    for sensor in range(sensor_count):
        flags = fits[sensor]["flags"] if fits[sensor] is not None else 0
        if sensor in fused["suspects"]:
            flags |= FLAG_SUSPECT
        if sensor in fused["references"] and fused["references"][sensor][1]:
            flags |= FLAG_REF
        row = fused["rows"].get(sensor)
        if passed and row is not None and row["rows"]:
            flags |= FLAG_ROWS
            cal_rows[sensor] = row
        unit.flags[sensor] = flags
    unit.frames = min(COUNTER_MAX, unit.frames + 1)
    return passed, cal_rows


# ---------------------------------------------------------------------------
# Labels and record


def ground_bits(lanes, labels, plane, settings):
    """Label words with GROUND set where the final plane's band holds a stationary label."""
    if plane is None:
        return list(labels)
    e = lanes.residual(plane)
    inside = lanes.window(settings) & (np.abs(e) <= lanes.tolerance(settings.band))
    out = []
    for index, word in enumerate(labels):
        if word & 3 == hem_model.CLASS_STATIONARY and inside[index]:
            word |= LABEL_GROUND
        out.append(word)
    return out


def record_beats(unit, sensor_count):
    """Beats of the ground record after the fused job."""
    road = unit.road
    beats = [road[0] | (road[1] << 32) | (road[2] << 64) | (road[3] << 96),
             road[4] | (road[5] << 32) | (road[6] << 64) | (road[7] << 96)]
    for sensor in range(sensor_count):
        plane = unit.planes[sensor]
        beat = (unit.flags[sensor] & 0xFF) << 24
        if plane is not None and plane["valid"]:
            words = plane["words"]
            beat |= (words[0] & 0xFFFFFF) | (words[1] << 32) | (words[2] << 64) | ((words[3] & 0x1FFF) << 96)
        beat |= (height_error_word(unit.sensors[sensor].average) & 0xFFFF) << 112
        beats.append(beat)
    return beats


# ---------------------------------------------------------------------------
# Frame


def frame_entries(cfg, mem, result, dcu_cfg):
    """Store entries of every sensor that is not missing, as ingest gives them."""
    entries = {}
    for sensor in range(cfg.sensor_count):
        if result.sensors[sensor]["fail"] != hem_model.FAIL_NONE:
            continue
        descriptor = hem_model.parse_descriptor(mem.read_beat(cfg.desc_addr + hem_model.BEAT_BYTES * sensor))
        records = [mem.read_beat(descriptor["list_addr"] + hem_model.BEAT_BYTES * index)
                   for index in range(descriptor["count"])]
        entries[sensor] = hem_model.ingest_list(records, dcu_cfg, sensor)[0]
    return entries


def ground_frame(regs, mem, result, unit, cal_state=None):
    """Passes, jobs and labels of a ground frame on a frame result; returns (unit, detail)."""
    cfg = Config(regs)
    settings = Settings(regs)
    dcu_cfg = hem_model.calibration_start(cfg, cal_state)[3]
    entries = frame_entries(cfg, mem, result, dcu_cfg)
    fits = [None] * cfg.sensor_count
    lanes_of = {}
    for sensor in range(cfg.sensor_count):
        trail = result.sensors[sensor]
        if sensor not in entries or trail["mode"] != 3 or trail["labeling"] is None:
            continue
        lanes = Lanes(entries[sensor])
        lanes_of[sensor] = lanes
        fits[sensor] = sensor_fit(lanes, trail["labeling"], cfg.t, wrap_period(cfg, sensor), settings,
                                  unit.sensors[sensor].seed, nominal_height(cfg, settings, sensor),
                                  cfg.mount_z[sensor])
        unit.planes[sensor] = {"valid": fits[sensor]["valid"], "words": fits[sensor]["words"]}
        unit.flags[sensor] = fits[sensor]["flags"]
    first_fits = list(fits)

    # Passes again in each relabel pass, against the relabel velocity and the seed of the frame's start
    relabel_fits = {}
    for sensor, relabel in result.relabel.items():
        if relabel["labels"] is None or sensor not in entries or result.sensors[sensor]["mode"] != 3:
            continue
        if sensor not in lanes_of:
            lanes_of[sensor] = Lanes(entries[sensor])
        fit = sensor_fit(lanes_of[sensor], relabel["velocity"], cfg.t, wrap_period(cfg, sensor), settings,
                         unit.sensors[sensor].seed, nominal_height(cfg, settings, sensor), cfg.mount_z[sensor])
        fits[sensor] = fit
        relabel_fits[sensor] = fit
        unit.planes[sensor] = {"valid": fit["valid"], "words": fit["words"]}
        unit.flags[sensor] = fit["flags"]

    # Seeds from the final planes at the start of the fused job
    for sensor, fit in enumerate(fits):
        next_seed(unit.sensors[sensor], fit, settings.seed_hold)
    fused = fused_job(fits, cfg, settings)
    passed, cal_rows = finish_fused(unit, fits, fused, settings, cfg.sensor_count)

    # GROUND bits against the final plane of each pass
    labels = {sensor: label_ground(lanes_of, fits, sensor, words, settings) for sensor, words in result.labels.items()}
    first_labels = {sensor: label_ground(lanes_of, first_fits, sensor, words, settings)
                    for sensor, words in result.first_labels.items()}
    return unit, {"fits": fits, "first_fits": first_fits, "relabel_fits": relabel_fits, "fused": fused,
                  "passed": passed, "cal_rows": cal_rows, "labels": labels, "first_labels": first_labels,
                  "settings": settings}


def wrap_period(cfg, sensor):
    return hem_model.wrap_constants(cfg.vunamb[sensor])[0] if cfg.unfold else 0


def label_ground(lanes_of, fits, sensor, words, settings):
    """Label words with GROUND against the sensor's final plane in the given fits."""
    fit = fits[sensor] if sensor < len(fits) else None
    if fit is None or not fit["valid"]:
        return list(words)
    return ground_bits(lanes_of[sensor], words, fit["job2"]["fixed"], settings)


def run_frame(regs, mem, frame_number=1, read_error_bursts=(), write_error_bursts=(), monitor_state=None,
              cal_state=None, ground_state=None):
    """hem_model.run_frame with the ground unit.

    A 'ground' item in write_error_bursts answers the ground record with an
    error. Adds result.ground (the frame's ground detail, None outside a
    ground frame), result.ground_state, result.ground_record ((address,
    beats) or None) and result.ground_readouts.
    """
    result = hem_model.run_frame(regs, mem, frame_number, read_error_bursts, write_error_bursts, monitor_state,
                                 cal_state)
    cfg = Config(regs)
    settings = Settings(regs)
    unit, clear, _ = start(ground_state if ground_state is not None else new_unit(), regs, result.cal_setup)
    result.ground_clear = clear
    result.ground = None
    result.ground_record = None
    if not (settings.enable and cfg.fit3d):
        result.ground_state = unit
        result.ground_readouts = unit.readouts(result.cal_state)
        return result
    unit, detail = ground_frame(regs, mem, result, unit, cal_state)
    result.ground = detail

    # Labels with GROUND
    for sensor, words in detail["first_labels"].items():
        result.first_labels[sensor] = words
        result.sensors[sensor]["first_labels"] = words
    for sensor, words in detail["labels"].items():
        result.labels[sensor] = words
        result.sensors[sensor]["labels"] = words
        if sensor in result.relabel and result.relabel[sensor]["labels"] is not None:
            result.relabel[sensor]["labels"] = words
        address = result.label_addr[sensor]
        for index, word in enumerate(words):
            result.writes[address + 4 * index] = word & 0xFF

    # Calibration step with the ground rows
    if result.cal_step is not None:
        cal_unit, setup, _, _ = hem_model.calibration_start(cfg, cal_state)
        limits = cal.ground_constants(settings.sigma, settings.cal_gate)
        rows = [None] * cal.SENSORS
        for sensor, row in enumerate(detail["cal_rows"][:cal.SENSORS]):
            rows[sensor] = row
        step = cal.step(cal_unit, setup, result.cal_inputs, dict(limits, sensors=rows))
        result.cal_step = step
        cal_unit = step.unit
        result.cal_record = None
        if step.rec_en:
            result.cal_record = (step.rec_addr, list(step.beats))
            cal_unit = cal.record_response(cal_unit, any(item[0] == "cal" for item in write_error_bursts))
        result.cal_state = cal_unit
        result.cal_readouts = cal_readouts(cal_unit.readout_words(), cal_unit.steps, cal_unit.wr_err,
                                           cal_unit.status())

    # Ground record before the ego record
    if settings.record:
        beats = record_beats(unit, cfg.sensor_count)
        result.ground_record = (settings.rec_addr, beats)
        if any(item[0] == "ground" for item in write_error_bursts):
            unit.wr_err = min(COUNTER_MAX, unit.wr_err + 1)
            unit.wr_err_flag = True
            result.readouts[ERR_BRESP] += 1
            result.readouts[STATUS] |= STATUS_AXI_ERR
            result.ego_words[1] |= FRAME_FLAG_WRITE_ERROR
            for byte in range(4):
                result.writes[cfg.ego_addr + 4 + byte] = (result.ego_words[1] >> (8 * byte)) & 0xFF

    result.memory = hem_model.memory_after(mem, result.writes, [result.ground_record, result.cal_record])
    result.ground_state = unit
    result.ground_readouts = unit.readouts(result.cal_state)
    return result
