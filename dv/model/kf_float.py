# Twist filter in float64

"""The twist filter's equations in float64, for the fixed-point error bound.

Same state, prediction, measurement rows, gate, initialization and time rules
as the specification, with exact trigonometry, dense matrices and no
rounding beyond float64. It covers drives without faults: the filter is
enabled by the first START and stays enabled, no time-base reset, no ring
advance, no timeout, no full queue.
"""

import math

import numpy as np

DEG = math.pi / 180.0
GRAVITY = 9.80665
WRAP = 1 << 32


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def _scaled(word, mantissa_bits):
    mantissa = word & ((1 << mantissa_bits) - 1)
    exponent = _signed(word >> mantissa_bits, 8)
    return math.ldexp(mantissa, exponent)


def _float41(value):
    """A 41-bit float word or (s, m, e) tuple as float64."""
    if not isinstance(value, tuple):
        s = (value >> 40) & 1
        e = _signed(value >> 30, 10)
        m = value & ((1 << 30) - 1)
        value = (s, m, e)
    s, m, e = value
    return -math.ldexp(m, e) if s else math.ldexp(m, e)


class Settings:
    def __init__(self, regs):
        self.tick = _scaled(regs["tick"], 24)
        s16 = {name: _scaled(regs[name] & 0xFFFFFF, 16) for name in
               ("gate", "q_acc", "q_att", "q_abias", "q_gbias", "r_gyro", "r_vz", "p0_vel", "p0_att", "p0_abias",
                "p0_gbias")}
        self.__dict__.update(s16)
        self.roll0 = _signed(regs["att_init"], 16) * 2.0 * math.pi / 65536.0
        self.pitch0 = _signed(regs["att_init"] >> 16, 16) * 2.0 * math.pi / 65536.0
        self.reject_max = max(1, regs["reject_max"])


def sample_values(beat):
    out = []
    for position in range(6):
        out.append(_signed(beat >> (32 + 16 * position), 16))
    force = np.array(out[:3], dtype=float) / 1024.0
    rates = np.array(out[3:], dtype=float) / 256.0
    return force, rates


class FloatFilter:
    """State x (vx, vy, vz, roll, pitch, bax, bay, baz, bgp, bgy) and P, 10 x 10."""

    def __init__(self):
        self.x = np.zeros(10)
        self.P = np.zeros((10, 10))

    def derivatives(self, force, rates):
        x = self.x
        v = x[:3]
        roll, pitch = x[3], x[4]
        p = rates[0] * DEG
        q = (rates[1] - x[8]) * DEG
        r = (rates[2] - x[9]) * DEG
        w = np.array([p, q, r])
        gravity = GRAVITY * np.array([math.sin(pitch), -math.sin(roll) * math.cos(pitch),
                                      -math.cos(roll) * math.cos(pitch)])
        accel = force - x[5:8] + gravity - np.cross(w, v)
        roll_rate = p + math.tan(pitch) * (q * math.sin(roll) + r * math.cos(roll))
        pitch_rate = q * math.cos(roll) - r * math.sin(roll)
        return accel, roll_rate, pitch_rate

    def jacobian(self, rates):
        x = self.x
        vx, vy, vz = x[:3]
        roll, pitch = x[3], x[4]
        p = rates[0] * DEG
        q = (rates[1] - x[8]) * DEG
        r = (rates[2] - x[9]) * DEG
        sr, cr = math.sin(roll), math.cos(roll)
        sp, cp, tp = math.sin(pitch), math.cos(pitch), math.tan(pitch)
        g = GRAVITY
        J = np.zeros((10, 10))
        # d(accel)/d(state): -w x v, gravity, biases
        J[0, 1], J[0, 2] = r, -q
        J[1, 0], J[1, 2] = -r, p
        J[2, 0], J[2, 1] = q, -p
        J[0, 4] = g * cp
        J[1, 3] = -g * cp * cr
        J[1, 4] = g * sp * sr
        J[2, 3] = g * cp * sr
        J[2, 4] = g * sp * cr
        J[0, 5] = J[1, 6] = J[2, 7] = -1.0
        # q and r depend on the biases in deg/s
        J[0, 8] = DEG * vz
        J[0, 9] = -DEG * vy
        J[1, 9] = DEG * vx
        J[2, 8] = -DEG * vx
        # attitude
        u = q * sr + r * cr
        J[3, 3] = tp * (q * cr - r * sr)
        J[3, 4] = (1.0 + tp * tp) * u
        J[3, 8] = -DEG * tp * sr
        J[3, 9] = -DEG * tp * cr
        J[4, 3] = -u
        J[4, 8] = -DEG * cr
        J[4, 9] = DEG * sr
        return J

    def step(self, dt, force, rates, settings=None):
        """Euler step of x, and of P when settings are given."""
        if dt == 0.0:
            return
        accel, roll_rate, pitch_rate = self.derivatives(force, rates)
        if settings is not None:
            F = np.eye(10) + self.jacobian(rates) * dt
            Q = np.diag([settings.q_acc] * 3 + [settings.q_att] * 2 + [settings.q_abias] * 3
                        + [settings.q_gbias] * 2) * dt
            self.P = F @ self.P @ F.T + Q
        self.x[:3] += accel * dt
        self.x[3] += roll_rate * dt
        self.x[4] += pitch_rate * dt

    def twist(self, rates):
        x = self.x
        return np.array([x[0], x[1], x[2], rates[2] - x[9], rates[1] - x[8]])


def measurement_rows(meas, settings):
    """(H over the twist, y, r) of the radar rows and the pseudo row."""
    A = np.zeros((5, 5))
    entries = [_float41(value) for value in meas["info"]]
    index = 0
    for j in range(5):
        for k in range(j, 5):
            A[j, k] = A[k, j] = entries[index]
            index += 1
    b = np.array([_float41(value) for value in meas["infovec"]])
    held, failed = meas["held"], meas["failed"]

    # LDL of the states not held, with the failed ones dropped after their row of L
    order = [k for k in range(5) if not held >> k & 1]
    active = []
    L = np.zeros((5, 5))
    D = {}
    for k in order:
        for j in active:
            L[k, j] = (A[j, k] - sum(L[k, i] * L[j, i] * D[i] for i in active if i < j)) / D[j]
        if failed >> k & 1:
            continue
        D[k] = A[k, k] - sum(L[k, j] ** 2 * D[j] for j in active)
        active.append(k)
    z = {}
    for k in active:
        z[k] = b[k] - sum(L[k, j] * z[j] for j in active if j < k)
    rows = []
    for j in range(5):
        if j in active:
            h = np.zeros(5)
            h[j] = 1.0
            for c in range(j + 1, 5):
                if not held >> c & 1:
                    h[c] = L[c, j]
            rows.append((h, z[j] / D[j], 1.0 / D[j]))
        elif j == 2:
            rows.append((np.array([0.0, 0.0, 1.0, 0.0, 0.0]), 0.0, settings.r_vz))
    return rows, j not in active


def update(flt, meas, settings, rates, gate=True):
    """Gate and update at the anchor. Returns (accepted, NIS)."""
    rows, _ = measurement_rows(meas, settings)
    m = len(rows)
    H = np.zeros((m, 10))
    Hw = np.zeros((m, 5))
    y = np.zeros(m)
    noise = np.zeros((m, m))
    for i, (h, value, variance) in enumerate(rows):
        Hw[i] = h
        H[i, 0:3] = h[0:3]
        H[i, 8] = -h[4]
        H[i, 9] = -h[3]
        y[i] = value
        noise[i, i] = variance
    gyro = Hw[:, 3:5] @ Hw[:, 3:5].T * settings.r_gyro
    R = noise + gyro
    innovation = y - Hw @ flt.twist(rates)
    S = H @ flt.P @ H.T + R
    Si = np.linalg.inv(S)
    nis = float(innovation @ Si @ innovation)
    if gate and nis > settings.gate:
        return False, nis
    K = flt.P @ H.T @ Si
    flt.x = flt.x + K @ innovation
    flt.P = flt.P - K @ H @ flt.P
    return True, nis


def initialize(meas, settings, rates):
    """Prior at the twist words updated with the measurement's rows, without a gate."""
    flt = FloatFilter()
    flt.x[:3] = [_signed(word, 32) / 1024.0 for word in meas["twist_words"][:3]]
    flt.x[3], flt.x[4] = settings.roll0, settings.pitch0
    flt.P = np.diag([settings.p0_vel] * 3 + [settings.p0_att] * 2 + [settings.p0_abias] * 3
                    + [settings.p0_gbias] * 2)
    update(flt, meas, settings, rates, gate=False)
    return flt


def run(events):
    """Filter results of an event list without faults, one dict per START.

    Each dict holds frame_time, late, applied, rejected, init, initialized,
    twist (float64 vx, vy, vz m/s, yaw and pitch rate deg/s at the frame
    time, None when uninitialized or late) and nis.
    """
    samples = []
    measurements = []
    enabled = False
    origin = None
    previous = None
    current = None
    for event in events:
        kind = event["kind"]
        if kind == "start":
            regs = event["regs"]
            if regs["en"] and not enabled:
                origin = None
            enabled = bool(regs["en"])
            current = {"frame_time": regs["frame_time"] & 0xFFFFFFFF, "settings": Settings(regs),
                       "origin": origin is not None, "unwrapped": None, "meas": None, "after": len(samples)}
            measurements.append(current)
        elif kind == "fus_done" and current is not None:
            current["meas"] = event["meas"]
        elif kind == "imu" and enabled:
            stamp = event["beat"] & 0xFFFFFFFF
            if origin is None:
                origin = previous = stamp
                base = stamp
                continue
            step = ((stamp - previous + (1 << 31)) % WRAP) - (1 << 31)
            if step <= 0:
                continue
            previous = stamp
            samples.append((base_time(stamp, base), event["beat"]))

    # Times relative to the origin, without wrap
    results = []
    flt = None
    anchor = 0
    last_frame = 0
    rejections = 0
    reinit = False
    settings = None
    position = 0
    for entry in measurements:
        out = {"frame_time": entry["frame_time"], "late": False, "applied": False, "rejected": False,
               "init": False, "reinit": False, "twist": None, "nis": None}
        results.append(out)
        if not entry["origin"]:
            out["initialized"] = False
            continue
        ft = base_time(entry["frame_time"], base)
        if ft <= last_frame:
            out["late"] = True
            out["initialized"] = flt is not None
            continue
        last_frame = ft

        # Step the anchor up to the frame time
        rates = np.zeros(3)
        while position < len(samples) and samples[position][0] <= ft:
            t, beat = samples[position]
            force, rates = sample_values(beat)
            if flt is not None:
                flt.step((t - anchor) * settings.tick, force, rates, settings)
            anchor = t
            position += 1
        if anchor < ft:
            t, beat = samples[position]
            force, rates = sample_values(beat)
            if flt is not None:
                flt.step((ft - anchor) * settings.tick, force, rates, settings)
            anchor = ft

        meas = entry["meas"]
        measured = ~(meas["held"] | meas["failed"]) & 0x1F
        settings = entry["settings"]
        if flt is None:
            if meas["status"] & 1 and measured & 3 == 3:
                flt = initialize(meas, settings, rates)
                out.update(applied=True, init=True, reinit=reinit)
                reinit = False
                rejections = 0
        else:
            accepted, nis = update(flt, meas, settings, rates)
            out["nis"] = nis
            if accepted:
                out["applied"] = True
                rejections = 0
            else:
                out["rejected"] = True
                rejections += 1
                if rejections >= settings.reject_max:
                    flt = None
                    rejections = 0
                    reinit = True
        out["initialized"] = flt is not None
        if flt is not None:
            out["twist"] = flt.twist(rates)
            out["roll"], out["pitch"] = flt.x[3], flt.x[4]
            out["bias"] = flt.x[5:].copy()
            out["variance"] = np.diag(flt.P).copy()
    return results


def base_time(stamp, base):
    """Ticks since the time origin, signed."""
    return ((stamp - base + (1 << 31)) % WRAP) - (1 << 31)
