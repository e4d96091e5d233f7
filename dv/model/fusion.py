# Fusion and mount-yaw monitor

from . import emf

STATES = 5
TRIANGLE = 15
MAX_SENSORS = 6
HELD_2D = (1 << 2) | (1 << 4)
PREDICTION_STATES = (1 << 0) | (1 << 1) | (1 << 3)
ZERO = (0, 0, 0)
INLIER_THR_RESET = 0x80
INLIER_THR_MASK = 0x3FFF

# Upper-triangle index of (row, column)
TRI_INDEX = {}
for _row in range(STATES):
    for _col in range(_row, STATES):
        TRI_INDEX[(_row, _col)] = len(TRI_INDEX)


def tri(row, col):
    return TRI_INDEX[(row, col)] if row <= col else TRI_INDEX[(col, row)]


# Sensor information triangle of (row, column) in the order xx, xy, xz, yy, yz, zz
INFO_INDEX = {(0, 0): 0, (0, 1): 1, (0, 2): 2, (1, 1): 3, (1, 2): 4, (2, 2): 5}


def info_at(info, row, col):
    return info[INFO_INDEX[(row, col) if row <= col else (col, row)]]


class MonitorState:
    """Averages Y_s and the MOUNT_YAW values kept from the last START."""

    def __init__(self, averages=None, kept_yaw=None):
        self.averages = list(averages) if averages is not None else [0] * MAX_SENSORS
        self.kept_yaw = list(kept_yaw) if kept_yaw is not None else [0] * MAX_SENSORS

    def copy(self):
        return MonitorState(self.averages, self.kept_yaw)

    def readout(self, sensor):
        return yaw_readout(self.averages[sensor])

    def __repr__(self):
        return f"MonitorState(averages={self.averages}, kept_yaw={self.kept_yaw})"


def new_monitor_state():
    """State after reset."""
    return MonitorState()


def commit_monitor(monitor_state, cfg, cal_clear=0):
    """Apply an accepted START: clear every average whose active MOUNT_YAW changed.

    cal_clear is the calibration clear mask of the START when CAL_EN is set in
    the new active copy (a changed mount angle or CAL_CLEAR bit), else 0.
    """
    fields = _fields(cfg)
    state = monitor_state.copy()
    for sensor in range(MAX_SENSORS):
        yaw = fields["mount_yaw"][sensor] & 0xFFFF
        if yaw != state.kept_yaw[sensor] or (cal_clear >> sensor) & 1:
            state.averages[sensor] = 0
        state.kept_yaw[sensor] = yaw
    return state


def yaw_readout(average):
    """R_YAW_ERR value, sat(rnd(Y, 16), 16)."""
    value = (average + (1 << 15)) >> 16
    return max(-(1 << 15), min((1 << 15) - 1, value))


# ---------------------------------------------------------------------------
# Inputs


def _get(source, name, default=None):
    if isinstance(source, dict):
        return source.get(name, default)
    return getattr(source, name, default)


def _inlier_thr(cfg):
    """INLIER_THR of a configuration, as inlier_thr or as the decoded field t, else its reset value."""
    value = _get(cfg, "inlier_thr", None)
    if value is None:
        value = _get(cfg, "t", None)
    return INLIER_THR_RESET if value is None else value


def _fields(cfg):
    """Fusion fields of a configuration object or dict."""
    fit3d = _get(cfg, "fit3d", None)
    if fit3d is None:
        fit3d = _get(cfg, "mode_3d", 0)
    return {
        "fit3d": int(bool(fit3d)),
        "sensor_count": int(_get(cfg, "sensor_count")),
        "prior_valid": int(bool(_get(cfg, "prior_valid", 0))),
        "prior_speed": int(_get(cfg, "prior_speed", 0)),
        "prior_yaw": int(_get(cfg, "prior_yaw", 0)),
        "inlier_thr": int(_inlier_thr(cfg)) & INLIER_THR_MASK,
        "alpha_shift": int(_get(cfg, "alpha_shift", 4)),
        "min_speed": int(_get(cfg, "min_speed", 0)),
        "monitor_thr": int(_get(cfg, "monitor_thr", 0)),
        "mount_x": list(_get(cfg, "mount_x", [0] * MAX_SENSORS)),
        "mount_y": list(_get(cfg, "mount_y", [0] * MAX_SENSORS)),
        "mount_z": list(_get(cfg, "mount_z", [0] * MAX_SENSORS)),
        "mount_yaw": list(_get(cfg, "mount_yaw", [0] * MAX_SENSORS)),
    }


# ---------------------------------------------------------------------------
# Lever arms and contributions


def lever_matrix(fields, sensor):
    """J_s as 3 rows of 5 float tuples."""
    x = emf.fl(fields["mount_x"][sensor], -10)
    y = emf.fl(fields["mount_y"][sensor], -10)
    z = emf.fl(fields["mount_z"][sensor], -10)
    d = emf.DEG2RAD
    return [
        [emf.ONE, ZERO, ZERO, emf.neg(emf.fmul(y, d)), emf.fmul(z, d)],
        [ZERO, emf.ONE, ZERO, emf.fmul(x, d), ZERO],
        [ZERO, ZERO, emf.ONE, ZERO, emf.neg(emf.fmul(x, d))],
    ]


def _sum(terms):
    total = ZERO
    for term in terms:
        total = emf.fadd(total, term)
    return total


def contribution(jacobian, info, infovec):
    """C_s (15, upper triangle) and e_s (5) of one usable sensor."""
    product = [[_sum(emf.fmul(info_at(info, i, j), jacobian[j][q]) for j in range(3))
                for q in range(STATES)] for i in range(3)]
    matrix = [ZERO] * TRIANGLE
    for p in range(STATES):
        for q in range(p, STATES):
            matrix[tri(p, q)] = _sum(emf.fmul(jacobian[i][p], product[i][q]) for i in range(3))
    vector = [_sum(emf.fmul(jacobian[i][p], infovec[i]) for i in range(3)) for p in range(STATES)]
    return matrix, vector


def accumulate(contributions, members):
    """A and b over the given sensors, ascending."""
    matrix = [ZERO] * TRIANGLE
    vector = [ZERO] * STATES
    for sensor in sorted(members):
        part_matrix, part_vector = contributions[sensor]
        matrix = [emf.fadd(a, c) for a, c in zip(matrix, part_matrix)]
        vector = [emf.fadd(a, c) for a, c in zip(vector, part_vector)]
    return matrix, vector


def input_mask(fields, vertical, members):
    """States held from the outset: vz and pitch rate in 2-D, and in 3-D without vertical information."""
    if not fields["fit3d"] or not any(vertical[sensor] for sensor in members):
        return HELD_2D
    return 0


def twist_from_reject(reject_group, confirms):
    """The reject group gives the twist (R > 2 K)."""
    return len(reject_group) > 2 * confirms


def twist_members(usable, rejected, confirming):
    """Sensors of the twist by the prior vote, with the keep and reject groups and K.

    rejected and confirming map a usable sensor to its PRIOR_REJECTED flag and
    to its confirmation of the prior.
    """
    reject_group = [sensor for sensor in usable if rejected.get(sensor, False)]
    keep_group = [sensor for sensor in usable if not rejected.get(sensor, False)]
    confirms = sum(1 for sensor in usable if confirming.get(sensor, False))
    members = reject_group if twist_from_reject(reject_group, confirms) else keep_group
    return members, keep_group, reject_group, confirms


def left_out(usable, members):
    """O, the usable sensors of the group that does not give the twist."""
    return [sensor for sensor in usable if sensor not in members]


def sensor_inputs(entry):
    """Fusion's inputs of one configured sensor, with the defaults of a sensor left unset."""
    usable = bool(_get(entry, "usable", False)) if entry is not None else False
    missing = bool(_get(entry, "missing", False)) if entry is not None else True
    best_valid = bool(_get(entry, "best_valid", False)) if entry is not None else False
    vel = _get(entry, "vel", None) if entry is not None else None
    best_vel = _get(entry, "best_vel", None) if entry is not None else None
    return {
        "usable": usable,
        "vel": tuple(vel) if vel is not None else (0, 0, 0),
        "best_valid": best_valid and not missing,
        "best_vel": tuple(best_vel) if best_vel is not None and best_valid else (0, 0, 0),
        "prior_rejected": bool(_get(entry, "prior_rejected", False)) if entry is not None else False,
    }


def fallback_twist(fields):
    if not fields["prior_valid"]:
        return [ZERO] * STATES
    return [emf.fl(fields["prior_speed"], -10), ZERO, ZERO, emf.fl(fields["prior_yaw"], -10), ZERO]


# ---------------------------------------------------------------------------
# Twist solve

YAW = 3
PITCH = 4
HELD_RATES = (YAW, PITCH)
RATE_SHARE = (0, 1 << 29, -33)
ZERO_USUAL = (1 << 1) | (1 << 2) | (1 << 4)
BUNDLE_BITS = 60
VEL_MASK = (1 << 20) - 1


def dependent_states(matrix, inverse, held, failed):
    """(C, E): active states that take more than 2^-4 of the information of a failed rate.

    C holds the states whose zero fallback is the car's usual motion (vy, vz,
    pitch rate), E the others (vx, yaw rate).
    """
    active = [state for state in range(STATES) if not ((held | failed) >> state) & 1]
    coupled = 0
    kept = 0
    for rate in HELD_RATES:
        if not (failed >> rate) & 1:
            continue
        information = matrix[tri(rate, rate)]
        limit = emf.fmul(information, RATE_SHARE)
        for i in active:
            z = ZERO
            for j in active:
                z = emf.fadd(z, emf.fmul(inverse[tri(i, j)], matrix[tri(j, rate)]))
            if emf.gt(information, ZERO) and emf.gt(emf.fmul(emf.fmul(z, z), matrix[tri(i, i)]), limit):
                if (ZERO_USUAL >> i) & 1:
                    coupled |= 1 << i
                else:
                    kept |= 1 << i
    return coupled, kept


def twist_solve(fields, matrix, rhs, held, fallback):
    """Twist solve with the hold of the states that depend on a failed rate without a prior.

    Returns a dict with x, inverse, failed (F), coupled (C, held at the
    fallback with zero covariance rows and columns), kept (E, states that
    depend on a failed rate and keep their solved value) and fallback_states
    (the mask of TWIST_STATUS bits 20:16).
    """
    x, failed, inverse = emf.ldl_solve(STATES, matrix, rhs, fallback, held, True)
    coupled = 0
    kept = 0
    if not fields["prior_valid"]:
        coupled, kept = dependent_states(matrix, inverse, held, failed)
    if coupled:
        x = [fallback[state] if (coupled >> state) & 1 else value for state, value in enumerate(x)]
        inverse = [ZERO if (coupled >> row) & 1 or (coupled >> col) & 1 else value
                   for (row, col), value in zip(TRI_INDEX, inverse)]
    fallback_states = failed | coupled | (held if fields["fit3d"] else 0)
    return {"x": x, "inverse": inverse, "failed": failed, "coupled": coupled, "kept": kept,
            "fallback_states": fallback_states}


def status_word(fields, members, solve, vote_mask=0, left_mask=0):
    """TWIST_STATUS of a twist solve, with O in bits 7:2 and S in bits 29:24."""
    return ((1 if members else 0) | (fields["fit3d"] << 1) | ((left_mask & 0x3F) << 2)
            | ((fields["sensor_count"] & 7) << 8)
            | ((len(members) & 7) << 12) | ((solve["fallback_states"] & 0x1F) << 16)
            | ((1 if solve["kept"] else 0) << 21) | ((vote_mask & 0x3F) << 24))


def predicted_velocity(fields, jacobian, twist):
    """p, the three floats of the velocity that the twist predicts for a sensor, p2 zero in 2-D mode."""
    rows = 3 if fields["fit3d"] else 2
    velocity = [_sum(emf.fmul(jacobian[row][q], twist[q]) for q in range(STATES)) for row in range(rows)]
    return velocity + [ZERO] * (3 - rows)


def relabel_velocity(fields, jacobian, twist):
    """Velocity that the twist predicts for a sensor, 2^-11 m/s, vz 0 in 2-D mode."""
    return tuple(emf.tofix(value, -11, 20) for value in predicted_velocity(fields, jacobian, twist))


def velocity_bundle(velocity):
    """vx in bits 19:0, vy in 39:20 and vz in 59:40."""
    return sum((component & VEL_MASK) << (20 * index) for index, component in enumerate(velocity))


# ---------------------------------------------------------------------------
# Relabel set

TURN_SINE2 = (0, 1 << 29, -34)


def turned_view(own, predicted, inlier_thr):
    """Turned test of a candidate: its own velocity (2^-11 m/s) against p, with t = fl(T, -9).

    Returns (turned, detail) with the floats of the test in detail.
    """
    w0 = emf.fl(own[0], -11)
    w1 = emf.fl(own[1], -11)
    p0, p1 = predicted[0], predicted[1]
    t = emf.fl(inlier_thr, -9)
    d = emf.add(emf.mul(w0, p0), emf.mul(w1, p1))
    c = emf.sub(emf.mul(p0, w1), emf.mul(p1, w0))
    a = emf.add(emf.mul(w0, w0), emf.mul(w1, w1))
    b = emf.add(emf.mul(p0, p0), emf.mul(p1, p1))
    e = emf.sub(a, b)
    angle_ok = emf.le(emf.mul(c, c), emf.mul(emf.mul(a, b), TURN_SINE2))
    magnitude_ok = emf.le(emf.mul(e, e), emf.mul(emf.mul(t, t), emf.add(a, b)))
    turned = emf.gt(d, ZERO) and angle_ok and magnitude_ok
    detail = {"w": (w0, w1), "p": tuple(predicted), "t": t, "d": d, "c": c, "a": a, "b": b, "e": e,
              "angle_ok": angle_ok, "magnitude_ok": magnitude_ok}
    return turned, detail


def prior_labeled(fields, inputs, members, from_reject, confirms):
    """L, the sensors that are not usable and were labeled against vp.

    L is formed when a sensor entered the twist and the twist comes from the
    keep group or at least one usable sensor confirms the prior.
    """
    if not members or not fields["prior_valid"]:
        return []

    # An unconfirmed reject group may be a mover's, so its twist judges nobody else
    if from_reject and not confirms:
        return []
    return [sensor for sensor, entry in sorted(inputs.items())
            if not entry["usable"] and entry["best_valid"] and not entry["prior_rejected"]]


def relabel_set(fields, inputs, left, low, twist):
    """S with the relabel velocity of each of its sensors.

    inputs maps every configured sensor to its usable, vel, best_valid,
    best_vel and prior_rejected. left is O and low is L. Returns (S, relabel
    velocities, against, turned, detail): against maps a sensor of S to "p"
    or "w", turned and detail map every candidate to the turned test.
    """
    chosen = []
    velocities = {}
    against = {}
    turned = {}
    detail = {}
    for sensor in sorted(set(left) | set(low)):
        entry = inputs[sensor]
        own = entry["vel"] if entry["usable"] else entry["best_vel"]
        predicted = predicted_velocity(fields, lever_matrix(fields, sensor), twist)
        turned[sensor], detail[sensor] = turned_view(own, predicted, fields["inlier_thr"])
        if sensor in left and turned[sensor]:
            continue
        chosen.append(sensor)
        if sensor in low and turned[sensor]:
            # Take the bundle that fusion received
            velocities[sensor] = tuple(int(value) for value in own)
            against[sensor] = "w"
        else:
            velocities[sensor] = tuple(emf.tofix(value, -11, 20) for value in predicted)
            against[sensor] = "p"
    return chosen, velocities, against, turned, detail


# ---------------------------------------------------------------------------
# Monitor


def monitor_error(jacobian, twist, velocity, min_speed):
    """Yaw error of one sensor against a predicted twist, or None without an update."""
    px = _sum(emf.fmul(jacobian[0][q], twist[q]) for q in range(STATES))
    py = _sum(emf.fmul(jacobian[1][q], twist[q]) for q in range(STATES))
    mx = emf.fl(velocity[0], -11)
    my = emf.fl(velocity[1], -11)
    ms = emf.fl(min_speed, -9)
    speed2 = emf.fadd(emf.fmul(px, px), emf.fmul(py, py))
    dot = emf.fadd(emf.fmul(px, mx), emf.fmul(py, my))
    detail = {"px": px, "py": py, "mx": mx, "my": my, "speed2": speed2, "dot": dot}
    if not emf.gt(speed2, emf.fmul(ms, ms)) or not emf.gt(dot, ZERO):
        return None, detail
    cross = emf.fsub(emf.fmul(px, my), emf.fmul(py, mx))
    error = emf.tofix(emf.fmul(emf.fmul(cross, emf.frecip(dot)), emf.BAM), 0, 16)
    detail["cross"] = cross
    return error, detail


def average_step(average, error, shift):
    """Y + floor((e 2^16 - Y) / 2^k)."""
    return average + (((error << 16) - average) >> shift)


def subset_solve(fields, contributions, vertical, members, fallback):
    """x_S of a set of usable sensors, and whether it predicts a sensor."""
    held = input_mask(fields, vertical, members)
    if not members:
        # Skip the solve of an empty sum, whose every pivot fails
        return {"members": [], "held": held, "x": list(fallback), "failed": 0x1F & ~held, "predicts": False}
    matrix, rhs = accumulate(contributions, members)
    x, failed, _ = emf.ldl_solve(STATES, matrix, rhs, fallback, held, False)
    predicts = not failed & PREDICTION_STATES
    return {"members": list(members), "held": held, "x": x, "failed": failed, "predicts": predicts}


def compare(step, jacobian, velocity, average, fields):
    """Step the average with the error against step["t"], or hold it without one."""
    step.update(error=None, updated=False, before=average, after=average)
    if step["t"] is None:
        return step
    error, detail = monitor_error(jacobian, step["t"], velocity, fields["min_speed"])
    step.update(detail)
    if error is not None:
        step.update(error=error, updated=True, after=average_step(average, error, fields["alpha_shift"]))
    return step


def magnitude(average):
    """|Y| of a 32-bit signed average as a 32-bit unsigned number."""
    return abs(average) & 0xFFFFFFFF


def monitor_step(fields, sensors, jacobians, contributions, vertical, usable, fallback, averages):
    """Candidate averages, suspect and new averages of one frame.

    Returns (monitor, suspect, flagged, scores). monitor maps each usable
    sensor to the step of A(w, s): the solve of its prediction (members, held,
    x, failed, predicts), the twist t it compared with (None without one), its
    source ("others", "prior", "none" or "held"), the error and detail of
    monitor_error, and the average before and after. candidates maps each c to
    A(c, s). flagged is F, scores maps each c to its score, and suspect is None
    when the monitor holds every average.
    """
    prior = fields["prior_valid"]
    flagged = [sensor for sensor in usable if abs(yaw_readout(averages[sensor])) > fields["monitor_thr"]]

    # Hold every average without a prior and with fewer than four sensors
    if not usable or not prior and len(usable) < 4:
        monitor = {sensor: {"members": [], "t": None, "source": "held", "error": None, "updated": False,
                            "before": averages[sensor], "after": averages[sensor], "candidates": {}}
                   for sensor in usable}
        return monitor, None, flagged, {}

    # Solve each set U - {s, c} - F once
    solves = {}

    def candidate(left_out, sensor):
        members = tuple(other for other in usable if other not in (sensor, left_out) and other not in flagged)
        if members not in solves:
            solves[members] = subset_solve(fields, contributions, vertical, list(members), fallback)
        step = dict(solves[members])
        if step["predicts"]:
            step.update(t=step["x"], source="others")
        else:
            step.update(t=fallback if prior else None, source="prior" if prior else "none")
        return compare(step, jacobians[sensor], _get(sensors[sensor], "vel"), averages[sensor], fields)

    candidates = {left_out: {sensor: candidate(left_out, sensor) for sensor in usable if sensor != left_out}
                  for left_out in usable}

    # Choose the suspect by the smallest largest remaining average
    scores = {left_out: max((magnitude(step["after"]) for step in steps.values()), default=0)
              for left_out, steps in candidates.items()}
    suspect = min(usable, key=lambda left_out: (scores[left_out], left_out))
    candidates[suspect][suspect] = candidate(suspect, suspect)
    monitor = {}
    for sensor in usable:
        step = candidates[suspect][sensor]
        monitor[sensor] = dict(step, candidates={left_out: candidates[left_out][sensor]["after"]
                                                 for left_out in usable if sensor in candidates[left_out]})
    return monitor, suspect, flagged, scores


# ---------------------------------------------------------------------------
# Calibration reference

KIND_NONE = 0
KIND_SENSORS = 1
KIND_PRIOR = 2
VERTICAL_STATES = (1 << 2) | (1 << 4)


def calibration_references(fields, result):
    """Reference of every sensor for the calibration step: (p, kind, vertical).

    p holds three floats (vx, vy and vz rows of J_s times the twist of A(w, s)),
    kind is 0 none, 1 sensors or 2 prior, and vertical the vertical bit. A
    sensor without a reference gets zero p.
    """
    fields = _fields(fields)
    references = []
    for sensor in range(MAX_SENSORS):
        step = result.monitor.get(sensor) if sensor < fields["sensor_count"] else None
        source = step.get("source") if step else None
        if source not in ("others", "prior"):
            references.append(([ZERO] * 3, KIND_NONE, 0))
            continue
        jacobian = lever_matrix(fields, sensor)
        twist = step["t"]
        p = [_sum(emf.fmul(jacobian[row][q], twist[q]) for q in range(STATES)) for row in range(3)]
        kind = KIND_SENSORS if source == "others" else KIND_PRIOR
        vertical = int(kind == KIND_SENSORS and bool(fields["fit3d"])
                       and not (step["held"] | step["failed"]) & VERTICAL_STATES)
        references.append((p, kind, vertical))
    return references


# ---------------------------------------------------------------------------
# Frame


class FusionResult:
    def __repr__(self):
        return (f"FusionResult(twist={self.twist}, status=0x{self.status_word:08x}, "
                f"degenerate={self.degenerate}, yaw_err={self.yaw_err})")


def fuse_frame(cfg, sensors, monitor_state):
    """Twist, covariance, status and monitor of one frame.

    Returns (result, monitor_state).

    cfg is a registers.Config of the active registers, or any object or dict with
    the fields fit3d (or mode_3d), sensor_count, prior_valid, prior_speed,
    prior_yaw (signed register values), inlier_thr (or t, INLIER_THR bits 13:0,
    0x80 when left out), alpha_shift, min_speed, monitor_thr and the per-sensor
    lists mount_x, mount_y, mount_z (signed) and mount_yaw.

    sensors holds one entry per configured sensor, in sensor order, as an object
    or dict with usable (bool), vel (3 ints, 2^-11 m/s, the refined velocity),
    info (6 float tuples in the order xx, xy, xz, yy, yz, zz), infovec (3 float
    tuples), prior_rejected (the sensor's PRIOR_REJECTED), prior_confirmed (the
    sensor confirms the prior), best_valid (the fit scored at least one
    hypothesis), best_vel (3 ints, 2^-11 m/s, the overall best hypothesis) and
    missing (SENSOR_MISSING, which clears best_valid). Only usable sensors need
    vel, info and infovec, the flags read as False when left out, and a sensor
    without best_valid is never in L.

    monitor_state comes from new_monitor_state() at reset and is passed through
    commit_monitor(monitor_state, cfg) at every accepted START, before the frame's
    fuse_frame. fuse_frame returns a new state and leaves its argument unchanged.

    The result holds:
      twist_words  5 words of the ego record (VX to PITCH_RATE), 32-bit unsigned
      twist        the same as signed integers, 2^-10 m/s and 2^-10 deg/s
      cov_words    15 covariance words in ego-record order, 32-bit unsigned
      cov          the same as signed integers, 2^-24
      status_word  TWIST_STATUS
      degenerate   a twist state holds its fallback (TWIST_STATUS bits 20:16)
      misaligned   6 bools, MOUNT_MISALIGNED of each sensor
      yaw_err      6 signed ints, R_YAW_ERR of each sensor
      kf_info      the twist solve's A as 15 packed 41-bit words, upper triangle
                   in the LDL order (the hand-over fus_kf_info, entry 0 first)
      kf_infovec   the twist solve's b as 5 packed 41-bit words
      kf_held      the twist solve's input mask H0
      kf_failed    the twist solve's failed pivots F
      members      the sensors of the twist
      vote_out     S, the relabel set (ascending list), vote_mask the same as
                   fus_vote_out and TWIST_STATUS bits 29:24
      relabel_vel  sensor of S -> relabel velocity (vx, vy, vz), 2^-11 m/s,
                   relabel_vel_word the same as the hand-over fus_relabel_vel,
                   relabel_against sensor of S -> "p" (the twist's prediction)
                   or "w" (its own velocity, the bundle fusion received)
      coupled      C, the states held because they depend on a failed rate
                   without a prior, and kept (E) those that depend on one and
                   keep their solved value (TWIST_STATUS bit 21)
      left_out     O, the usable sensors left out by the vote (ascending list),
                   left_out_mask the same as TWIST_STATUS bits 7:2
      and, for debugging, twist_from_reject (R > 2 K), prior_labeled (L,
      empty when an unconfirmed reject group gives the twist), turned (candidate -> the
      turned test), turn_detail (candidate -> w, p, t, d, c, a, b, e and the
      two bounds of the test), keep_group, reject_group, confirms (K), matrix (A, 15 floats), rhs (b, 5), fallback (5),
      held (input mask), x (5), failed (F, pivots that failed), fallback_states
      (the TWIST_STATUS mask), inverse (15), usable (list of
      sensor numbers), contributions (sensor -> (C 15, e 5)), monitor (sensor ->
      dict of the monitor step, see monitor_step), suspect (w, None when the
      monitor holds), flagged (F) and scores (c -> score).
    """
    fields = _fields(cfg)
    count = fields["sensor_count"]
    fallback = fallback_twist(fields)
    state = monitor_state.copy()

    # Add up the usable sensors
    jacobians = {}
    contributions = {}
    vertical = {}
    usable = []
    rejected = {}
    confirming = {}
    inputs = {}
    for sensor in range(count):
        entry = sensors[sensor] if sensor < len(sensors) else None
        inputs[sensor] = sensor_inputs(entry)
        if not inputs[sensor]["usable"]:
            continue
        rejected[sensor] = bool(_get(entry, "prior_rejected", False))
        confirming[sensor] = bool(_get(entry, "prior_confirmed", False))
        jacobians[sensor] = lever_matrix(fields, sensor)
        info = list(_get(entry, "info"))
        infovec = list(_get(entry, "infovec"))
        contributions[sensor] = contribution(jacobians[sensor], info, infovec)
        vertical[sensor] = info[INFO_INDEX[(2, 2)]][1] != 0
        usable.append(sensor)

    # Vote on the prior
    members, keep_group, reject_group, confirms = twist_members(usable, rejected, confirming)

    # Solve for the twist
    held = input_mask(fields, vertical, members)
    matrix, rhs = accumulate(contributions, members)
    solve = twist_solve(fields, matrix, rhs, held, fallback)
    x, failed, inverse = solve["x"], solve["failed"], solve["inverse"]
    fallback_states = solve["fallback_states"]
    twist = [emf.tofix(value, -10, 32) for value in x]
    cov = [emf.tofix(value, -24, 32) for value in inverse]

    # Relabel set and its velocities
    left = left_out(usable, members)
    left_mask = sum(1 << sensor for sensor in left)
    from_reject = twist_from_reject(reject_group, confirms)
    low = prior_labeled(fields, inputs, members, from_reject, confirms)
    vote_out, relabel_vel, against, turned, turn_detail = relabel_set(fields, inputs, left, low, x)
    vote_mask = sum(1 << sensor for sensor in vote_out)

    # Monitor from the averages at its start
    monitor, suspect, flagged, scores = monitor_step(fields, sensors, jacobians, contributions, vertical, usable,
                                                     fallback, state.averages)
    for sensor in usable:
        state.averages[sensor] = monitor[sensor]["after"]

    # Form the read-outs and flags
    yaw_err = [yaw_readout(state.averages[sensor]) for sensor in range(MAX_SENSORS)]
    misaligned = [sensor < count and abs(yaw_err[sensor]) > fields["monitor_thr"]
                  for sensor in range(MAX_SENSORS)]

    result = FusionResult()
    result.twist = twist
    result.twist_words = [value & 0xFFFFFFFF for value in twist]
    result.cov = cov
    result.cov_words = [value & 0xFFFFFFFF for value in cov]
    result.status_word = status_word(fields, members, solve, vote_mask, left_mask)
    result.degenerate = fallback_states != 0
    result.misaligned = misaligned
    result.yaw_err = yaw_err
    result.kf_info = [emf.pack(value) for value in matrix]
    result.kf_infovec = [emf.pack(value) for value in rhs]
    result.kf_held = held
    result.kf_failed = failed
    result.matrix = matrix
    result.rhs = rhs
    result.fallback = fallback
    result.held = held
    result.x = x
    result.failed = failed
    result.coupled = solve["coupled"]
    result.kept = solve["kept"]
    result.fallback_states = fallback_states
    result.vote_out = vote_out
    result.vote_mask = vote_mask
    result.relabel_vel = relabel_vel
    result.relabel_vel_word = sum(velocity_bundle(relabel_vel[sensor]) << (BUNDLE_BITS * sensor)
                                  for sensor in vote_out)
    result.relabel_against = against
    result.left_out = left
    result.left_out_mask = left_mask
    result.twist_from_reject = from_reject
    result.prior_labeled = low
    result.turned = turned
    result.turn_detail = turn_detail
    result.inverse = inverse
    result.usable = usable
    result.members = members
    result.keep_group = keep_group
    result.reject_group = reject_group
    result.confirms = confirms
    result.contributions = contributions
    result.monitor = monitor
    result.suspect = suspect
    result.flagged = flagged
    result.scores = scores
    return result, state
