# Mount autocalibration step

"""Bit-accurate model of the mount autocalibration of hem_cal.

Per-frame use
-------------
A unit after reset is ``new_unit()``. Every accepted START goes through
``start(unit, settings, clear_mask)``, which clears the sensors of the mask,
takes the frame's settings and returns a Setup (the correction in use, a, and
the MOUNT_MISALIGNED bits that the frame gets). After the frame's monitor,
``step(unit, setup, inputs)`` runs the step when CAL_EN is set and returns a
StepResult. Both return a new unit and leave their argument unchanged.

Encodings follow the hand-overs of hem_cal: floats travel as 41-bit words
(emf.pack), angles as signed 16-bit binary angles, kinds are 0 none,
1 sensors and 2 prior. ``settings_from_ports`` takes the active register words
as hem_cal reads them, and ``settings_from_config`` a registers.Config.

The per-sensor inputs of ``step`` are a list of six dicts (or None for a sensor
that gave nothing) with:

  usable   0 or 1, ref_usable
  vel      (vx, vy, vz) signed, 2^-11 m/s, ref_vel
  info     six 41-bit words in the order xx, xy, xz, yy, yz, zz, ref_info
  pred     three 41-bit words (p0, p1, p2), fus_cal_pred
  kind     0, 1 or 2, fus_cal_kind
  vert     0 or 1, fus_cal_vert
  geom     (sy, cy, r00, r10, r20) signed Q2.18, dcu_cal_geom

``unpack_ports`` splits the packed port vectors into these dicts.
"""

from . import emf
from .fixed import mount_matrix, to_signed, trig

SENSORS = 6
AXES = 3
ZERO = emf.ZERO
RAD = (0, 843314857, -43)
LARGEST = (0, (1 << 30) - 1, 511)
SIXTEEN = (0, 1 << 29, -25)
SIXTEENTH = (0, 1 << 29, -33)

KIND_NONE = 0
KIND_SENSORS = 1
KIND_PRIOR = 2

# CAL_FLAGS bits
FLAG_OBS_YAW = 0x01
FLAG_OBS_PITCH = 0x02
FLAG_OBS_ROLL = 0x04
FLAG_LIMIT = 0x08
FLAG_UPDATED = 0x10
FLAG_GATED = 0x20
FLAG_PRIOR_REF = 0x40
FLAG_ALAT_REFUSED = 0x80
FLAG_GND_UPDATED = 0x100
FLAG_GND_GATED = 0x200

# Upper triangle of a 3x3 in the order 00, 01, 02, 11, 12, 22
PAIRS = ((0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2))
TRI3 = {pair: index for index, pair in enumerate(PAIRS)}

COUNTER_MAX = 0xFFFFFFFF
RECORD_UPDATES_MAX = 0xFFFF
GROUND_COUNTER_MAX = 0xFFFF
REC_BEAT_BITS = 128


def tri3(j, k):
    return TRI3[(j, k) if j <= k else (k, j)]


# ---------------------------------------------------------------------------
# Operations with the unit's edge cases


def recip_unit(a):
    """recip as hem_frecip gives it, the largest value for a zero operand."""
    if a[1] == 0:
        return LARGEST
    return emf.frecip(a)


def magnitude(a):
    return (0, a[1], a[2]) if a[1] else ZERO


def s16(word):
    """fl(M, E) of an S16 register word."""
    return emf.fl(word & 0xFFFF, to_signed(word >> 16, 8))


def fsum(terms):
    total = ZERO
    for term in terms:
        total = emf.fadd(total, term)
    return total


def binary_angle(radians):
    """tofix(mul(x, BAM), 0, 16) of an angle in radians."""
    return emf.tofix(emf.fmul(radians, emf.BAM), 0, 16)


def _sat_inc(value, limit=COUNTER_MAX):
    return min(value + 1, limit)


# ---------------------------------------------------------------------------
# State


class SensorState:
    """Calibration state of one sensor."""

    def __init__(self):
        self.lam = [ZERO] * 6
        self.eta = [ZERO] * AXES
        self.dhat = [ZERO] * AXES
        self.corr = [0] * AXES
        self.observed = 0
        self.limit = False
        self.updates = 0
        self.rejects = 0
        self.step_flags = 0
        self.ground_updates = 0
        self.ground_rejects = 0

    def copy(self):
        other = SensorState()
        other.__dict__.update({key: list(value) if isinstance(value, list) else value
                               for key, value in self.__dict__.items()})
        return other

    def flags(self):
        """CAL_FLAGS bits 9:0 (bits 9:8 only set by ground rows)."""
        return (self.observed & 7) | (FLAG_LIMIT if self.limit else 0) | self.step_flags

    def estimate(self):
        """Estimated yaw, pitch and roll errors as signed binary angles."""
        return [binary_angle(value) for value in self.dhat]

    def readout(self):
        """CAL_EST, CAL_EST_ROLL, CAL_CORR, CAL_CORR_ROLL, CAL_FLAGS, CAL_UPDATES, CAL_REJECTS."""
        est = self.estimate()
        return [
            (est[0] & 0xFFFF) | ((est[1] & 0xFFFF) << 16),
            est[2] & 0xFFFF,
            (self.corr[0] & 0xFFFF) | ((self.corr[1] & 0xFFFF) << 16),
            self.corr[2] & 0xFFFF,
            self.flags(),
            self.updates,
            self.rejects,
        ]

    def ground_word(self):
        """G_CAL: ground-row updates and rejections."""
        return self.ground_updates | (self.ground_rejects << 16)

    def record_beat(self):
        """Beat of the calibration record."""
        est = self.estimate()
        beat = 0
        for axis in range(AXES):
            beat |= (est[axis] & 0xFFFF) << (16 * axis)
            beat |= (self.corr[axis] & 0xFFFF) << (48 + 16 * axis)
        beat |= self.flags() << 96
        beat |= min(self.updates, RECORD_UPDATES_MAX) << 112
        return beat

    def __repr__(self):
        return (f"SensorState(dhat={[round(emf.to_float(v), 9) for v in self.dhat]}, corr={self.corr}, "
                f"flags=0x{self.flags():02x}, updates={self.updates}, rejects={self.rejects})")


class Unit:
    """Every sensor's state, the counters and the mount angles kept from the last START."""

    def __init__(self):
        self.sensors = [SensorState() for _ in range(SENSORS)]
        self.kept_mount = [(0, 0, 0)] * SENSORS
        self.steps = 0
        self.wr_err = 0
        self.wr_err_flag = False

    def copy(self):
        other = Unit()
        other.sensors = [state.copy() for state in self.sensors]
        other.kept_mount = list(self.kept_mount)
        other.steps = self.steps
        other.wr_err = self.wr_err
        other.wr_err_flag = self.wr_err_flag
        return other

    def readout_words(self):
        """The seven read-out words of every sensor, sensor 0 first."""
        return [state.readout() for state in self.sensors]

    def status(self):
        """CAL_STATUS between steps (BUSY and HOLD clear)."""
        return 0x4 if self.wr_err_flag else 0


def new_unit():
    """State after reset."""
    return Unit()


# ---------------------------------------------------------------------------
# Settings


def settings_from_ports(cal_ctrl, cal_step, sigma, eps, var_thr, gate, alat, mode_3d, sensor_count, prior_valid,
                        prior_speed, prior_yaw, min_speed, rec_addr=0):
    """Frame settings from the active words as hem_cal reads them.

    prior_speed and prior_yaw are the 20-bit register fields (signed or raw).
    """
    return {
        "cal_en": cal_ctrl & 1,
        "corr_en": (cal_ctrl >> 1) & 1,
        "rec_en": (cal_ctrl >> 2) & 1,
        "forget": (cal_ctrl >> 8) & 0xF,
        "rec_addr": rec_addr & ((1 << 40) - 1),
        "sigma": sigma & 0xFFFFFF,
        "eps": eps & 0xFFFFFF,
        "var_thr": var_thr & 0xFFFFFF,
        "gate": gate & 0xFFFF,
        "step": cal_step & 0xFFFF,
        "limit": (cal_step >> 16) & 0x7FFF,
        "alat": alat & 0xFFFF,
        "fit3d": int(bool(mode_3d)),
        "sensor_count": sensor_count & 7,
        "prior_valid": int(bool(prior_valid)),
        "prior_speed": to_signed(prior_speed, 20),
        "prior_yaw": to_signed(prior_yaw, 20),
        "min_speed": min_speed & 0xFFFF,
    }


def settings_from_config(cfg):
    """Frame settings from a registers.Config of the active copy."""
    return settings_from_ports(cfg.cal_ctrl, cfg.cal_step, cfg.cal_sigma, cfg.cal_eps, cfg.cal_var_thr, cfg.cal_gate,
                               cfg.cal_alat, cfg.fit3d, cfg.sensor_count, cfg.prior_valid, cfg.prior_speed,
                               cfg.prior_yaw, cfg.min_speed, cfg.cal_rec_addr)


def applies(settings):
    """a: the frame applies corrections."""
    return 1 if settings["cal_en"] and settings["corr_en"] else 0


# ---------------------------------------------------------------------------
# START


class Setup:
    """What a START's setup gives the frame: settings, a, correction in use, misaligned bits."""

    def __repr__(self):
        return f"Setup(apply={self.apply}, corr={self.corr}, misaligned=0b{self.misaligned:06b})"


def clear_mask(unit, mount_yaw, mount_pitch, mount_roll, cal_clear):
    """reg_cal_clear of a START: a changed mount angle or the CAL_CLEAR bit, per sensor."""
    mask = cal_clear & 0x3F
    for sensor in range(SENSORS):
        angles = (mount_yaw[sensor] & 0xFFFF, mount_pitch[sensor] & 0xFFFF, mount_roll[sensor] & 0xFFFF)
        if angles != unit.kept_mount[sensor]:
            mask |= 1 << sensor
    return mask


def keep_mount(unit, mount_yaw, mount_pitch, mount_roll):
    """Unit with the mount angles of this START kept for the next one."""
    unit = unit.copy()
    unit.kept_mount = [(mount_yaw[s] & 0xFFFF, mount_pitch[s] & 0xFFFF, mount_roll[s] & 0xFFFF)
                       for s in range(SENSORS)]
    return unit


def start(unit, settings, clear):
    """Setup of a START (frm_setup_start): clears, settings, correction in use.

    Returns (unit, setup). setup.corr is cal_corr as six (yaw, pitch, roll)
    tuples of signed binary angles, setup.apply is cal_corr_apply and
    setup.misaligned is cal_misaligned, one bit per sensor.
    """
    unit = unit.copy()
    for sensor in range(SENSORS):
        if (clear >> sensor) & 1:
            unit.sensors[sensor] = SensorState()
    setup = Setup()
    setup.settings = dict(settings)
    setup.apply = applies(settings)
    setup.corr = [tuple(state.corr) for state in unit.sensors]
    setup.misaligned = 0
    if setup.apply:
        for sensor, state in enumerate(unit.sensors):
            if state.limit:
                setup.misaligned |= 1 << sensor
    return unit, setup


def angles_in_use(setup, sensor, yaw, pitch, roll):
    """Mount angles of the sensor's matrix: the active angles plus c when a = 1."""
    if not setup.apply:
        return yaw & 0xFFFF, pitch & 0xFFFF, roll & 0xFFFF
    c = setup.corr[sensor]
    return (yaw + c[0]) & 0xFFFF, (pitch + c[1]) & 0xFFFF, (roll + c[2]) & 0xFFFF


def corr_port(setup):
    """cal_corr as one integer, sensor s in bits 48 s + 47 to 48 s."""
    value = 0
    for sensor, corr in enumerate(setup.corr):
        for axis in range(AXES):
            value |= (corr[axis] & 0xFFFF) << (48 * sensor + 16 * axis)
    return value


# ---------------------------------------------------------------------------
# Inputs


def unpack_ports(ref_usable, ref_vel, ref_info, pred, kind, vert, geom):
    """Per-sensor input dicts from packed port values.

    ref_usable, ref_vel and ref_info are lists of six (one per sensor, as
    captured at each ref_done); pred, kind, vert and geom are the whole
    fus_cal_pred, fus_cal_kind, fus_cal_vert and dcu_cal_geom vectors.
    """
    inputs = []
    for sensor in range(SENSORS):
        vel = ref_vel[sensor]
        info = ref_info[sensor]
        word = pred >> (123 * sensor)
        fields = geom >> (100 * sensor)
        inputs.append({
            "usable": ref_usable[sensor] & 1,
            "vel": tuple(to_signed(vel >> (20 * i), 20) for i in range(3)),
            "info": [(info >> (41 * i)) & ((1 << 41) - 1) for i in range(6)],
            "pred": [(word >> (41 * i)) & ((1 << 41) - 1) for i in range(3)],
            "kind": (kind >> (2 * sensor)) & 3,
            "vert": (vert >> sensor) & 1,
            "geom": tuple(to_signed(fields >> (20 * i), 20) for i in range(5)),
        })
    return inputs


def pack_geom(entries):
    """dcu_cal_geom from six (sy, cy, r00, r10, r20) tuples."""
    value = 0
    for sensor, fields in enumerate(entries):
        for index, field in enumerate(fields):
            value |= (field & 0xFFFFF) << (100 * sensor + 20 * index)
    return value


def pack_pred(entries):
    """fus_cal_pred from six lists of three 41-bit words."""
    value = 0
    for sensor, words in enumerate(entries):
        for index, word in enumerate(words):
            value |= (word & ((1 << 41) - 1)) << (123 * sensor + 41 * index)
    return value


def _float(value):
    return emf.unpack(value) if isinstance(value, int) else tuple(value)


def _inputs_of(entry):
    """Floats and fields of one sensor's inputs."""
    if entry is None:
        entry = {}
    geom = entry.get("geom", (0, 0, 0, 0, 0))
    return {
        "usable": int(bool(entry.get("usable", 0))),
        "m": [emf.fl(value, -11) for value in entry.get("vel", (0, 0, 0))],
        "info": [_float(value) for value in entry.get("info", [0] * 6)],
        "p": [_float(value) for value in entry.get("pred", [0] * 3)],
        "kind": int(entry.get("kind", KIND_NONE)),
        "vert": int(bool(entry.get("vert", 0))),
        "sy": emf.fl(geom[0], -18),
        "cy": emf.fl(geom[1], -18),
        "b": [emf.fl(geom[2], -18), emf.fl(geom[3], -18), emf.fl(geom[4], -18)],
    }


# ---------------------------------------------------------------------------
# Step


class Constants:
    """Values the step forms once per frame."""

    def __init__(self, settings):
        sig = s16(settings["sigma"])
        self.wmax = recip_unit(emf.fmul(sig, sig))
        g = emf.fmul(emf.fl(settings["gate"], 0), RAD)
        self.g2 = emf.fmul(g, g)
        ms = emf.fl(settings["min_speed"], -9)
        self.ms2 = emf.fmul(ms, ms)
        lateral = emf.fmul(emf.fmul(emf.fl(settings["prior_speed"], -10), emf.fl(settings["prior_yaw"], -10)),
                           emf.DEG2RAD)
        self.refused = bool(settings["prior_valid"]) and emf.ge(magnitude(lateral), emf.fl(settings["alat"], -10))
        self.eps = s16(settings["eps"])
        self.vthr = s16(settings["var_thr"])
        self.forget = settings["forget"]


def weights(info, rows, wmax):
    """W, the information of the rows capped at wmax."""
    dmax = info[tri3(0, 0)]
    for j in rows:
        if j > 0 and emf.gt(info[tri3(j, j)], dmax):
            dmax = info[tri3(j, j)]
    W = {}
    capped = emf.gt(dmax, wmax)
    q = emf.fmul(wmax, recip_unit(dmax)) if capped else None
    for j in rows:
        for k in rows:
            if j <= k:
                W[(j, k)] = emf.fmul(info[tri3(j, k)], q) if capped else info[tri3(j, k)]
    for j in rows:
        for k in rows:
            if j > k:
                W[(j, k)] = W[(k, j)]
    return W, capped


def jacobian(p, cy, sy, b):
    """H = [p]x G, columns yaw, pitch, roll."""
    H = [[ZERO] * 3 for _ in range(3)]
    H[0][0] = p[1]
    H[1][0] = emf.neg(p[0])
    H[0][1] = emf.neg(emf.fmul(p[2], cy))
    H[1][1] = emf.neg(emf.fmul(p[2], sy))
    H[2][1] = emf.fadd(emf.fmul(p[0], cy), emf.fmul(p[1], sy))
    H[0][2] = emf.fsub(emf.fmul(p[1], b[2]), emf.fmul(p[2], b[1]))
    H[1][2] = emf.fsub(emf.fmul(p[2], b[0]), emf.fmul(p[0], b[2]))
    H[2][2] = emf.fsub(emf.fmul(p[0], b[1]), emf.fmul(p[1], b[0]))
    return H


def forget(state, shift):
    """Scale Lambda and eta by 1 - 2^-k."""
    f = (0, 1 << 29, -29 - shift)
    state.lam = [emf.fsub(value, emf.fmul(value, f)) for value in state.lam]
    state.eta = [emf.fsub(value, emf.fmul(value, f)) for value in state.eta]


def correction_radians(corr):
    """mul(fl(c_j, 0), RAD) of each axis."""
    return [emf.fmul(emf.fl(value, 0), RAD) for value in corr]


def solve(state, eps):
    """Ridge solve for the change, anchored at the correction, relative pivot test off.

    Returns x, the failed set, P (the inverse as a full 3x3 list) and, for
    debugging, the matrix and right-hand side given to the solve.
    """
    matrix = [ZERO] * 15
    for j, k in PAIRS:
        value = state.lam[tri3(j, k)]
        matrix[emf.upper_index(j, k)] = emf.fadd(value, eps) if j == k else value
    anchor = correction_radians(state.corr)
    rhs = [ZERO] * 5
    for j in range(AXES):
        value = state.eta[j]
        for k in range(AXES):
            value = emf.fsub(value, emf.fmul(state.lam[tri3(j, k)], state.dhat[k]))
        rhs[j] = emf.fadd(value, emf.fmul(eps, emf.fsub(anchor[j], state.dhat[j])))
    x, failed, inverse = emf.ldl_solve(AXES, matrix, rhs, [ZERO] * 5, 0, True, relative=False)
    P = [[inverse[emf.upper_index(j, k)] for k in range(AXES)] for j in range(AXES)]
    return x[:AXES], failed, P, matrix, rhs


def observed_axes(P, failed, eps, vthr):
    """O and Q, the variance that the data give each axis, with the anchor's share test."""
    observed = 0
    data_variance = []
    for j in range(AXES):
        square = fsum(emf.fmul(P[j][k], P[j][k]) for k in range(AXES))
        variance = emf.fsub(P[j][j], emf.fmul(eps, square))
        data_variance.append(variance)
        if not (failed >> j) & 1 and emf.lt(variance, vthr) and emf.le(emf.fmul(eps, P[j][j]), SIXTEENTH):
            observed |= 1 << j
    return observed, data_variance


def correct(state, settings, data_variance):
    """Move every observed axis of c toward the clamped estimate by at most STEP, then judge LIMIT."""
    if not settings["corr_en"]:
        state.limit = False
        return
    step = settings["step"]
    limit = settings["limit"]
    for axis in range(AXES):
        if (state.observed >> axis) & 1:
            target = max(-limit, min(limit, binary_angle(state.dhat[axis])))
            state.corr[axis] += max(-step, min(step, target - state.corr[axis]))

    # Flag an estimate four standard deviations beyond the limit, or a c above it
    bound = emf.fmul(emf.fl(limit, 0), RAD)
    flagged = any(abs(value) > limit for value in state.corr)
    for axis in range(AXES):
        if not (state.observed >> axis) & 1:
            continue
        size = magnitude(state.dhat[axis])
        excess = emf.fsub(size, bound)
        if emf.gt(size, bound) and emf.gt(emf.fmul(excess, excess), emf.fmul(SIXTEEN, data_variance[axis])):
            flagged = True
    state.limit = flagged


def ground_constants(sigma_word, gate_word):
    """wgmax and gg2 of GND_SIGMA and GND_CAL_GATE."""
    sg = s16(sigma_word)
    gg = emf.fmul(emf.fl(gate_word & 0xFFFF, 0), RAD)
    return {"wgmax": recip_unit(emf.fmul(sg, sg)), "gg2": emf.fmul(gg, gg)}


def ground_rows(state, entry, u, constants, rows_in):
    """Ground rows of a ground candidate: (Rg, Hg, Wg, zg, gated), judged against the current estimate.

    rows_in holds Rg (rows 0 phi_x and 1 phi_y), zg (two floats) and wg (the
    upper triangle (0,0), (0,1), (1,1)) as the fused job leaves them.
    """
    rows = list(rows_in["rows"])
    b = entry["b"]
    Hg = [[ZERO, emf.neg(entry["sy"]), b[0]], [ZERO, entry["cy"], b[1]]]
    wg = rows_in["wg"]
    Wg = {(0, 0): wg[0], (0, 1): wg[1], (1, 0): wg[1], (1, 1): wg[2]}
    for i in (0, 1):
        for l in (0, 1):
            if i not in rows or l not in rows:
                Wg[(i, l)] = ZERO

    # Weight capped at 1 / sigma_g^2
    dmax = None
    for i in rows:
        if dmax is None or emf.gt(Wg[(i, i)], dmax):
            dmax = Wg[(i, i)]
    if dmax is not None and emf.gt(dmax, constants["wgmax"]):
        q = emf.fmul(constants["wgmax"], recip_unit(dmax))
        for i in rows:
            for l in rows:
                if i <= l:
                    Wg[(i, l)] = emf.fmul(Wg[(i, l)], q)
        if 0 in rows and 1 in rows:
            Wg[(1, 0)] = Wg[(0, 1)]

    # Rotation with the correction in use added back
    zg = {}
    for i in rows:
        value = rows_in["zg"][i]
        for j in range(AXES):
            value = emf.fadd(value, emf.fmul(Hg[i][j], u[j]))
        zg[i] = value

    # Own gate against the estimate
    qg = ZERO
    for i in rows:
        value = zg[i]
        for j in range(AXES):
            value = emf.fsub(value, emf.fmul(Hg[i][j], state.dhat[j]))
        qg = emf.fadd(qg, emf.fmul(value, value))
    gated = emf.gt(qg, constants["gg2"])
    return rows, Hg, Wg, zg, gated, qg


def sensor_step(state, entry, u, consts, settings, sensor, ground=None, ground_limits=None):
    """Step of one sensor. Updates state in place and returns the detail dict.

    ground holds the sensor's ground rows from the fused job (None when the
    sensor is no ground candidate), ground_limits the frame's wgmax and gg2.
    """
    detail = {"sensor": sensor, "outcome": "skipped"}
    kind = entry["kind"]
    p = entry["p"]
    state.step_flags = 0
    if kind == KIND_PRIOR and consts.refused:
        state.step_flags |= FLAG_ALAT_REFUSED

    # Candidate test
    speed2 = emf.fadd(emf.fmul(p[0], p[0]), emf.fmul(p[1], p[1]))
    detail["speed2"] = speed2
    velocity = not (not entry["usable"] or kind == KIND_NONE or kind == KIND_PRIOR and consts.refused
                    or not emf.gt(speed2, consts.ms2))
    if not velocity and ground is None:
        return detail
    rows = []
    if velocity:
        info = entry["info"]
        rows = [0, 1, 2] if (kind == KIND_SENSORS and settings["fit3d"] and entry["vert"]
                             and info[tri3(2, 2)][1] != 0) else [0, 1]
        detail["rows"] = rows

        # Weight, capped at 1 / sigma_c^2
        W, capped = weights(info, rows, consts.wmax)
        detail["capped"] = capped
        H = jacobian(p, entry["cy"], entry["sy"], entry["b"])
        detail["H"] = H

        # Residual with the correction in use taken back out
        z = {}
        for i in rows:
            value = emf.fsub(entry["m"][i], p[i])
            for j in range(AXES):
                value = emf.fadd(value, emf.fmul(H[i][j], u[j]))
            z[i] = value
        detail["z"] = z

        # Gate on the misfit against the estimate
        e = {}
        for i in rows:
            value = z[i]
            for j in range(AXES):
                value = emf.fsub(value, emf.fmul(H[i][j], state.dhat[j]))
            e[i] = value
        qe = fsum(emf.fmul(e[i], e[i]) for i in rows)
        qp = fsum(emf.fmul(p[i], p[i]) for i in rows)
        detail.update(qe=qe, qp=qp)
        if kind == KIND_PRIOR:
            state.step_flags |= FLAG_PRIOR_REF
        if emf.gt(qe, emf.fmul(consts.g2, qp)):
            state.rejects = _sat_inc(state.rejects)
            state.step_flags |= FLAG_GATED
            detail["outcome"] = "gated"
            rows = []

    # Ground rows with their own gate
    ground_used = []
    if ground is not None:
        ground_used, Hg, Wg, zg, gated, qg = ground_rows(state, entry, u, ground_limits, ground)
        detail.update(ground_rows=ground_used, Hg=Hg, Wg=Wg, zg=zg, qg=qg)
        if gated:
            state.ground_rejects = _sat_inc(state.ground_rejects, GROUND_COUNTER_MAX)
            state.step_flags |= FLAG_GND_GATED
            detail["ground_outcome"] = "gated"
            ground_used = []
    if not rows and not ground_used:
        return detail

    # Forgetting
    if consts.forget:
        forget(state, consts.forget)

    # Accumulate H^T W H and H^T W z
    if rows:
        T = {(i, j): fsum(emf.fmul(W[(i, l)], H[l][j]) for l in rows) for i in rows for j in range(AXES)}
        state.lam = [emf.fadd(state.lam[tri3(j, k)], fsum(emf.fmul(H[i][j], T[(i, k)]) for i in rows))
                     for j, k in PAIRS]
        w = {i: fsum(emf.fmul(W[(i, l)], z[l]) for l in rows) for i in rows}
        state.eta = [emf.fadd(state.eta[j], fsum(emf.fmul(H[i][j], w[i]) for i in rows)) for j in range(AXES)]

    # Ground rows right after the velocity rows
    if ground_used:
        Tg = {(i, j): fsum(emf.fmul(Wg[(i, l)], Hg[l][j]) for l in ground_used)
              for i in ground_used for j in range(AXES)}
        state.lam = [emf.fadd(state.lam[tri3(j, k)], fsum(emf.fmul(Hg[i][j], Tg[(i, k)]) for i in ground_used))
                     for j, k in PAIRS]
        wg = {i: fsum(emf.fmul(Wg[(i, l)], zg[l]) for l in ground_used) for i in ground_used}
        state.eta = [emf.fadd(state.eta[j], fsum(emf.fmul(Hg[i][j], wg[i]) for i in ground_used))
                     for j in range(AXES)]
        state.ground_updates = _sat_inc(state.ground_updates, GROUND_COUNTER_MAX)
        state.step_flags |= FLAG_GND_UPDATED
        detail["ground_outcome"] = "updated"

    # Ridge solve for the change, anchored at the correction
    x, failed, P, matrix, rhs = solve(state, consts.eps)
    state.dhat = [emf.fadd(state.dhat[j], x[j]) for j in range(AXES)]
    state.observed, data_variance = observed_axes(P, failed, consts.eps, consts.vthr)
    detail.update(x=x, failed=failed, P=P, variances=[P[j][j] for j in range(AXES)], data_variance=data_variance,
                  matrix=matrix, rhs=rhs)

    state.updates = _sat_inc(state.updates)
    state.step_flags |= FLAG_UPDATED
    correct(state, settings, data_variance)
    detail["outcome"] = "updated"
    return detail


class StepResult:
    """Outcome of one step.

    unit        the unit after the step (CAL_STEPS counted)
    beats       record beats of the sensors below SENSOR_COUNT, 128-bit ints
    record      the beats as cal_rec_data (beat b in bits 128 b + 127 to 128 b)
    rec_addr    the record address, rec_en whether it is written
    readouts    seven read-out words of each of the six sensors
    readout     cal_readout as one integer (sensor s in bits 224 s + 223 to 224 s)
    corr        cal_corr after the step, as six (yaw, pitch, roll) tuples
    details     per configured sensor, the step's intermediate values
    """


def step(unit, setup, inputs, ground=None):
    """One calibration step over the configured sensors.

    setup is the Setup of the frame's START (its settings and correction in
    use), inputs the six per-sensor dicts described in the module docstring.
    In a ground frame, ground holds wgmax and gg2 (ground_constants) and
    "sensors", per sensor the ground rows of a ground candidate or None.
    Returns None when the frame's CAL_EN is clear (no step runs).
    """
    settings = setup.settings
    if not settings["cal_en"]:
        return None
    unit = unit.copy()
    consts = Constants(settings)
    details = []
    for sensor in range(min(settings["sensor_count"], SENSORS)):
        entry = _inputs_of(inputs[sensor] if sensor < len(inputs) else None)
        if setup.apply:
            u = correction_radians(setup.corr[sensor])
        else:
            u = [ZERO] * AXES
        rows = ground["sensors"][sensor] if ground is not None else None
        details.append(sensor_step(unit.sensors[sensor], entry, u, consts, settings, sensor, rows, ground))
    unit.steps = _sat_inc(unit.steps)

    result = StepResult()
    result.unit = unit
    result.consts = consts
    result.details = details
    result.beats = [unit.sensors[sensor].record_beat() for sensor in range(min(settings["sensor_count"], SENSORS))]
    result.record = sum(beat << (REC_BEAT_BITS * index) for index, beat in enumerate(result.beats))
    result.rec_en = settings["rec_en"]
    result.rec_addr = settings["rec_addr"]
    result.readouts = unit.readout_words()
    result.readout = 0
    for sensor, words in enumerate(result.readouts):
        for index, word in enumerate(words):
            result.readout |= (word & 0xFFFFFFFF) << (224 * sensor + 32 * index)
    result.corr = [tuple(state.corr) for state in unit.sensors]
    return result


def counter_written(unit, offset):
    """Unit after an APB write to CAL_STEPS (0x784) or CAL_WR_ERR (0x788), which clears the counter."""
    unit = unit.copy()
    if offset == 0x784:
        unit.steps = 0
    elif offset == 0x788:
        unit.wr_err = 0
    return unit


def record_response(unit, error):
    """Unit after the write response of a calibration record."""
    unit = unit.copy()
    unit.wr_err_flag = bool(error)
    if error:
        unit.wr_err = _sat_inc(unit.wr_err)
    return unit


# ---------------------------------------------------------------------------
# Frame geometry


def geometry(yaw, pitch, roll):
    """(sy, cy, r00, r10, r20) of a sensor from its angles in use, as the DCU hands them over."""
    rotation = mount_matrix(yaw & 0xFFFF, pitch & 0xFFFF, roll & 0xFFFF)
    cy, sy = trig(yaw & 0xFFFF)
    return (sy, cy, rotation[0][0], rotation[1][0], rotation[2][0])
