# Generated drives for the twist filter

import math
from dataclasses import dataclass, field

import numpy as np

from . import emf
from . import fusion

GRAVITY = 9.80665
DEG = math.pi / 180.0
WRAP = 1 << 32

# Radar mounts (x, y, z in metres)
CORNER_RADARS = (
    (3.45, 0.80, 0.50),
    (3.45, -0.80, 0.50),
    (-0.70, 0.85, 0.60),
    (-0.70, -0.85, 0.60),
)
FRONT_RADAR = ((3.70, 0.00, 0.55),)
GEOMETRIES = {"corner4": CORNER_RADARS, "front1": FRONT_RADAR}

# Body response to the manoeuvres
ROLL_PER_LATERAL = 5.0 * DEG / GRAVITY       # rad per m/s^2, 1.5 deg at 0.3 g
PITCH_PER_LONGITUDINAL = 2.0 * DEG / GRAVITY  # rad per m/s^2, nose down when braking
SLIP_PER_LATERAL = -0.1 * DEG                 # rad per m/s^2 of sideslip at the vehicle origin

MAX_CORNER = 0.3 * GRAVITY
BRAKE = 0.5 * GRAVITY
GRADE = math.atan(0.06)


@dataclass
class DriveOptions:
    """Settings of one generated drive (times in seconds)."""
    seed: int = 1
    duration: float = 10.0
    imu_rate: float = 1000.0
    frame_rate: float = 20.0
    delay: tuple = (0.030, 0.100)
    geometry: str = "corner4"
    fit3d: bool = False
    tick: float = 1e-6
    first_tick: int = 1000
    start_speed: float = 15.0
    # sensor noise, m/s along x, y and z of the vehicle frame, per radar
    radar_sigma: tuple = (0.04, 0.06, 0.10)
    sensor_loss: float = 0.05
    # IMU white noise per sample and bias ranges
    accel_sigma: float = 0.03
    gyro_sigma: float = 0.10
    accel_bias: float = 0.08
    gyro_bias: tuple = (0.02, 0.20, 0.30)
    # radar outage: (start, length, kind) with kind "none" (no frames) or "failed" (frames without a usable sensor)
    outages: list = field(default_factory=list)
    # IMU faults
    imu_gaps: list = field(default_factory=list)       # (start, length): no samples
    restarts: list = field(default_factory=list)       # (time, new first tick)
    backward: list = field(default_factory=list)       # (time, ticks back) extra sample after the one at time
    repeated: list = field(default_factory=list)       # time: the sample at time is sent twice
    # frame faults, by frame number
    repeated_frames: list = field(default_factory=list)  # frame re-run with the previous frame's time and data
    late_frames: list = field(default_factory=list)      # frame time 5 ms before the previous frame's
    failed_frames: list = field(default_factory=list)    # frames without a usable sensor
    record_base: int = 0x10_0000_0000
    # arrival latencies
    imu_latency: float = 0.0003
    fusion_latency: float = 0.0004
    ego_latency: float = 0.00002
    # manoeuvres that every drive contains
    require: tuple = ("brake", "corner", "grade")


# ---------------------------------------------------------------------------
# Smooth profiles


def _ramp(u):
    u = np.clip(u, 0.0, 1.0)
    return 0.5 - 0.5 * np.cos(np.pi * u)


def _ramp_rate(u):
    inside = (u > 0.0) & (u < 1.0)
    return np.where(inside, 0.5 * np.pi * np.sin(np.pi * np.clip(u, 0.0, 1.0)), 0.0)


def _ramp_integral(u):
    inner = np.clip(u, 0.0, 1.0)
    part = inner / 2.0 - np.sin(np.pi * inner) / (2.0 * np.pi)
    return part + np.maximum(u - 1.0, 0.0)


class Profile:
    """Sum of raised-cosine steps, with closed-form rate and integral."""

    def __init__(self, start=0.0):
        self.start = start
        self.steps = []

    def step(self, begin, length, change):
        self.steps.append((begin, length, change))

    def value(self, t):
        t = np.asarray(t, dtype=float)
        out = np.full(t.shape, self.start)
        for begin, length, change in self.steps:
            out = out + change * _ramp((t - begin) / length)
        return out

    def rate(self, t):
        t = np.asarray(t, dtype=float)
        out = np.zeros(t.shape)
        for begin, length, change in self.steps:
            out = out + change / length * _ramp_rate((t - begin) / length)
        return out

    def integral(self, t):
        t = np.asarray(t, dtype=float)
        out = self.start * t
        for begin, length, change in self.steps:
            out = out + change * length * _ramp_integral((t - begin) / length)
        return out


# ---------------------------------------------------------------------------
# Manoeuvres


def _schedule(options, rng):
    """Longitudinal acceleration, lateral acceleration and grade angle profiles."""
    duration = options.duration
    along = Profile()
    lateral = Profile()
    grade = Profile()

    # Longitudinal: pulses of acceleration or braking with the speed kept in range
    required = list(options.require)
    speed = options.start_speed
    t = rng.uniform(0.5, 1.5)
    while t < duration:
        if "brake" in required and speed >= 12.0:
            kind = "brake"
            required.remove("brake")
        elif speed > 26.0:
            kind = "brake" if rng.random() < 0.5 else "coast"
        elif speed < 9.0:
            kind = "accelerate"
        else:
            kind = rng.choice(["accelerate", "brake", "coast", "cruise"])
        ramp = rng.uniform(0.4, 0.8)
        if kind == "brake":
            level = -BRAKE if rng.random() < 0.6 or "brake" in options.require else -rng.uniform(1.0, BRAKE)
            change = -min(speed - 6.0, rng.uniform(5.0, 12.0))
        elif kind == "accelerate":
            level = rng.uniform(1.0, 2.5)
            change = min(30.0 - speed, rng.uniform(4.0, 10.0))
        elif kind == "coast":
            level = -rng.uniform(0.3, 0.8)
            change = -min(speed - 6.0, rng.uniform(1.0, 3.0))
        else:
            t += rng.uniform(1.0, 4.0)
            continue
        level = math.copysign(abs(level), change)
        hold = max(0.0, change / level - ramp)
        along.step(t, ramp, level)
        along.step(t + ramp + hold, ramp, -level)
        speed += level * (ramp + hold)
        t += 2.0 * ramp + hold + rng.uniform(1.0, 3.0)

    # Lateral: turns with a ramp in and out
    required = list(options.require)
    t = rng.uniform(1.0, 2.0)
    while t < duration:
        if "corner" in required:
            level = MAX_CORNER * rng.choice([-1.0, 1.0])
            required.remove("corner")
        else:
            level = rng.uniform(0.5, MAX_CORNER) * rng.choice([-1.0, 1.0])
        ramp = rng.uniform(0.8, 1.5)
        hold = rng.uniform(1.0, 4.0)
        lateral.step(t, ramp, level)
        lateral.step(t + ramp + hold, ramp, -level)
        t += 2.0 * ramp + hold + rng.uniform(1.0, 5.0)

    # Grade: climbs and descents up to 6 %
    level = 0.0
    t = rng.uniform(0.5, 3.0)
    first = True
    while t < duration:
        if first and "grade" in options.require:
            target = GRADE * rng.choice([-1.0, 1.0])
        else:
            target = rng.choice([0.0, GRADE, -GRADE, rng.uniform(-GRADE, GRADE)])
        first = False
        ramp = rng.uniform(3.0, 6.0)
        grade.step(t, ramp, target - level)
        level = target
        t += ramp + rng.uniform(3.0, 8.0)

    along.start = 0.0
    return along, lateral, grade


class Truth:
    """Vehicle-frame truth of a drive at any time."""

    def __init__(self, options, along, lateral, grade):
        self.v0 = options.start_speed
        self.along = along
        self.lateral = lateral
        self.grade = grade

    def evaluate(self, t):
        """Dict of arrays: velocity (vx, vy, vz), rates (roll, pitch, yaw; rad/s), specific force, roll, pitch."""
        t = np.atleast_1d(np.asarray(t, dtype=float))
        speed = self.v0 + self.along.integral(t)
        accel = self.along.value(t)
        jerk = self.along.rate(t)
        lat = self.lateral.value(t)
        lat_rate = self.lateral.rate(t)
        gamma = self.grade.value(t)
        gamma_rate = self.grade.rate(t)

        # Body attitude: roll from cornering, pitch from the grade and braking
        roll = ROLL_PER_LATERAL * lat
        roll_rate = ROLL_PER_LATERAL * lat_rate
        pitch = -gamma - PITCH_PER_LONGITUDINAL * accel
        pitch_rate = -gamma_rate - PITCH_PER_LONGITUDINAL * jerk
        slip = SLIP_PER_LATERAL * lat
        slip_rate = SLIP_PER_LATERAL * lat_rate
        path_rate = lat / (np.maximum(speed, 1.0) * np.cos(gamma))
        heading_rate = path_rate - slip_rate

        # Velocity and acceleration in the heading frame
        cg, sg = np.cos(gamma), np.sin(gamma)
        cb, sb = np.cos(slip), np.sin(slip)
        u = np.stack([cg * cb, cg * sb, sg])
        du = np.stack([-sg * gamma_rate * cb - cg * sb * slip_rate,
                       -sg * gamma_rate * sb + cg * cb * slip_rate,
                       cg * gamma_rate])
        vel = speed * u
        acc = accel * u + speed * du + heading_rate * np.stack([-vel[1], vel[0], np.zeros_like(speed)])
        acc[2] = acc[2] + GRAVITY

        # Into the body frame, R = Rz Ry(pitch) Rx(roll)
        def to_body(w):
            cp, sp = np.cos(pitch), np.sin(pitch)
            cr, sr = np.cos(roll), np.sin(roll)
            x1 = cp * w[0] - sp * w[2]
            z1 = sp * w[0] + cp * w[2]
            y1 = w[1]
            return np.stack([x1, cr * y1 + sr * z1, -sr * y1 + cr * z1])

        velocity = to_body(vel)
        force = to_body(acc)
        cp, sp = np.cos(pitch), np.sin(pitch)
        cr, sr = np.cos(roll), np.sin(roll)
        rates = np.stack([roll_rate - heading_rate * sp,
                          pitch_rate * cr + heading_rate * cp * sr,
                          -pitch_rate * sr + heading_rate * cp * cr])
        return {"velocity": velocity, "rates": rates, "force": force, "roll": roll, "pitch": pitch,
                "speed": speed, "lateral": lat, "along": accel, "grade": gamma}

    def twist(self, t):
        """Twist (vx, vy, vz m/s, yaw rate, pitch rate deg/s) at one time."""
        values = self.evaluate([t])
        v = values["velocity"][:, 0]
        w = values["rates"][:, 0] / DEG
        return np.array([v[0], v[1], v[2], w[2], w[1]])


# ---------------------------------------------------------------------------
# Conversions


def to_emf(value):
    """Nearest 41-bit float of a float64 value."""
    value = float(value)
    if value == 0.0:
        return emf.ZERO
    numerator, denominator = abs(value).as_integer_ratio()
    return emf.norm(value < 0, numerator, -(denominator.bit_length() - 1))


def quantize(value, scale, bits=16):
    """Signed field of a value in units of 1/scale, rounded half up and saturated."""
    raw = math.floor(value * scale + 0.5)
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, raw))


def pack_imu(timestamp, force, rates):
    """128-bit IMU beat from the timestamp and the quantized fields (force m/s^2, rates deg/s)."""
    fields = [quantize(force[0], 1024), quantize(force[1], 1024), quantize(force[2], 1024),
              quantize(rates[0], 256), quantize(rates[1], 256), quantize(rates[2], 256)]
    beat = timestamp & 0xFFFFFFFF
    for position, value in enumerate(fields):
        beat |= (value & 0xFFFF) << (32 + 16 * position)
    return beat


def unpack_imu(beat):
    """(timestamp, [fx, fy, fz, gx, gy, gz]) as signed integers."""
    values = []
    for position in range(6):
        raw = (beat >> (32 + 16 * position)) & 0xFFFF
        values.append(raw - 0x10000 if raw & 0x8000 else raw)
    return beat & 0xFFFFFFFF, values


def tick_register(tick):
    """KF_TICK value (M 2^E, M of 24 bits) nearest to a tick period in seconds."""
    exponent = math.floor(math.log2(tick)) - 23
    mantissa = round(tick / 2.0 ** exponent)
    if mantissa >= 1 << 24:
        mantissa >>= 1
        exponent += 1
    return ((exponent & 0xFF) << 24) | mantissa


# ---------------------------------------------------------------------------
# Radar measurement


def mount_fields(geometry, fit3d):
    """Fusion register fields of a radar geometry."""
    count = len(geometry)
    pad = [0] * (fusion.MAX_SENSORS - count)
    return {
        "fit3d": int(bool(fit3d)),
        "sensor_count": count,
        "prior_valid": 0, "prior_speed": 0, "prior_yaw": 0,
        "alpha_shift": 4, "min_speed": 0, "monitor_thr": 0,
        "mount_x": [round(m[0] * 1024) for m in geometry] + pad,
        "mount_y": [round(m[1] * 1024) for m in geometry] + pad,
        "mount_z": [round(m[2] * 1024) for m in geometry] + pad,
        "mount_yaw": [0] * fusion.MAX_SENSORS,
    }


def sensor_jacobian(fields, sensor):
    """Float64 J_s of the mounts as fusion quantizes them (rates in deg/s)."""
    x = fields["mount_x"][sensor] / 1024.0
    y = fields["mount_y"][sensor] / 1024.0
    z = fields["mount_z"][sensor] / 1024.0
    return np.array([[1.0, 0.0, 0.0, -y * DEG, z * DEG],
                     [0.0, 1.0, 0.0, x * DEG, 0.0],
                     [0.0, 0.0, 1.0, 0.0, -x * DEG]])


def measure(fields, twist, usable, sigma, rng, scale=None):
    """Fusion hand-over of one frame from the true twist.

    Each usable radar sees J_s twist plus white noise of standard deviation
    sigma (x, y, z; z unseen in 2-D) times a per-frame factor, and hands its
    information I_s and vector I_s v_s to fusion, quantized to the 41-bit
    format. A, b, the twist solve and the words follow fusion's arithmetic.
    """
    fit3d = fields["fit3d"]
    dims = 3 if fit3d else 2
    sensors = []
    for sensor in range(fields["sensor_count"]):
        if sensor not in usable:
            sensors.append({"usable": False})
            continue
        factor = scale[sensor] if scale is not None else rng.uniform(0.7, 1.4)
        deviation = np.array(sigma[:dims]) * factor
        info = np.zeros((3, 3))
        info[:dims, :dims] = np.diag(1.0 / deviation ** 2)
        seen = sensor_jacobian(fields, sensor) @ twist
        seen[:dims] = seen[:dims] + rng.normal(0.0, 1.0, dims) * deviation
        vector = info @ seen
        entries = [info[0, 0], info[0, 1], info[0, 2], info[1, 1], info[1, 2], info[2, 2]]
        sensors.append({"usable": True, "info": [to_emf(value) for value in entries],
                        "infovec": [to_emf(value) for value in vector]})
    return fuse(fields, sensors)


def fuse(fields, sensors):
    """Twist solve of fusion and its hand-over to the filter."""
    members = [s for s, entry in enumerate(sensors) if entry.get("usable")]
    contributions = {}
    vertical = {}
    for sensor in members:
        jacobian = fusion.lever_matrix(fields, sensor)
        contributions[sensor] = fusion.contribution(jacobian, sensors[sensor]["info"], sensors[sensor]["infovec"])
        vertical[sensor] = sensors[sensor]["info"][fusion.INFO_INDEX[(2, 2)]][1] != 0
    held = fusion.input_mask(fields, vertical, members)
    matrix, rhs = fusion.accumulate(contributions, members)
    fallback = fusion.fallback_twist(fields)
    solve = fusion.twist_solve(fields, matrix, rhs, held, fallback)
    failed = solve["failed"]
    twist = [emf.tofix(value, -10, 32) for value in solve["x"]]
    cov = [emf.tofix(value, -24, 32) for value in solve["inverse"]]
    status = fusion.status_word(fields, members, solve)
    return {
        "info": matrix, "infovec": rhs, "held": held, "failed": failed,
        "twist_words": [value & 0xFFFFFFFF for value in twist],
        "cov_words": [value & 0xFFFFFFFF for value in cov],
        "status": status, "twist": twist, "usable": members, "sensors": sensors,
    }


def measurement_words(meas):
    """Hand-over as packed words: info 15 x 41, infovec 5 x 41, held, failed, twist 5, cov 15, status."""
    return {
        "info": [emf.pack(value) for value in meas["info"]],
        "infovec": [emf.pack(value) for value in meas["infovec"]],
        "held": meas["held"], "failed": meas["failed"],
        "twist": list(meas["twist_words"]), "cov": list(meas["cov_words"]), "status": meas["status"],
    }


# ---------------------------------------------------------------------------
# Drive


class Drive:
    """A generated drive: truth, IMU beats, radar frames and the event list.

    imu     list of dicts: time (s), timestamp (ticks), beat (128-bit int),
            truth (vx, vy, vz, yaw rate, pitch rate), roll, pitch (rad),
            arrival (s), extra (True for an injected backward or repeated beat)
    frames  list of dicts: number, frame_time (ticks), time (s of validity),
            start (s), truth (twist), meas (fusion hand-over, see fuse),
            radar (fused twist, float64 m/s and deg/s), rec_addr, kind
            ("normal", "failed", "repeated", "late")
    """

    def __init__(self, options):
        self.options = options
        rng = np.random.default_rng(options.seed)
        self.rng = rng
        along, lateral, grade = _schedule(options, _PyRandom(rng))
        self.truth = Truth(options, along, lateral, grade)
        self.fields = mount_fields(GEOMETRIES[options.geometry], options.fit3d)
        self.accel_bias = rng.uniform(0.3, 1.0, 3) * options.accel_bias * rng.choice([-1.0, 1.0], 3)
        self.gyro_bias = rng.uniform(0.3, 1.0, 3) * np.array(options.gyro_bias) * rng.choice([-1.0, 1.0], 3)
        self.tick_word = tick_register(options.tick)
        self._make_imu()
        self._make_frames()

    # time base: tick count of a time in the base in force at another time
    def ticks(self, t, base_at=None):
        base_at = t if base_at is None else base_at
        base_time, base_tick = 0.0, self.options.first_tick
        for when, first in sorted(self.options.restarts):
            if base_at >= when:
                base_time, base_tick = when, first
        return (base_tick + round((t - base_time) / self.options.tick)) % WRAP

    def _make_imu(self):
        opt = self.options
        count = int(round(opt.duration * opt.imu_rate))
        times = np.arange(count) / opt.imu_rate
        keep = np.ones(count, dtype=bool)
        for start, length in opt.imu_gaps:
            keep &= ~((times >= start) & (times < start + length))
        times = times[keep]
        values = self.truth.evaluate(times)
        rng = self.rng
        force = values["force"] + self.accel_bias[:, None] + rng.normal(0.0, opt.accel_sigma, values["force"].shape)
        rates = (values["rates"] / DEG + self.gyro_bias[:, None]
                 + rng.normal(0.0, opt.gyro_sigma, values["rates"].shape))
        samples = []
        for index, t in enumerate(times):
            stamp = self.ticks(t)
            beat = pack_imu(stamp, force[:, index], rates[:, index])
            v = values["velocity"][:, index]
            w = values["rates"][:, index] / DEG
            samples.append({"time": float(t), "timestamp": stamp, "beat": beat,
                            "truth": np.array([v[0], v[1], v[2], w[2], w[1]]),
                            "roll": float(values["roll"][index]), "pitch": float(values["pitch"][index]),
                            "arrival": float(t) + opt.imu_latency, "extra": False})

        # Inject backward and repeated samples
        def after(when):
            return min(range(len(samples)), key=lambda i: abs(samples[i]["time"] - when))

        for when, back in opt.backward:
            i = after(when)
            stamp = (samples[i]["timestamp"] - back) % WRAP
            beat = (samples[i]["beat"] & ~0xFFFFFFFF) | stamp
            samples.insert(i + 1, dict(samples[i], timestamp=stamp, beat=beat, extra=True,
                                       arrival=samples[i]["arrival"] + 1e-5))
        for when in opt.repeated:
            i = after(when)
            samples.insert(i + 1, dict(samples[i], extra=True, arrival=samples[i]["arrival"] + 1e-5))
        self.imu = samples

    def _make_frames(self):
        opt = self.options
        rng = self.rng
        geometry = GEOMETRIES[opt.geometry]
        period = 1.0 / opt.frame_rate
        low, high = opt.delay
        frames = []
        delay = rng.uniform(low, high)
        t = opt.delay[1] + 0.02
        number = 0
        last_start = -1.0
        while True:
            start_guess = t + low
            if start_guess > opt.duration - 0.005:
                break
            outage = None
            for begin, length, kind in opt.outages:
                if begin <= t < begin + length:
                    outage = kind
            if outage == "none":
                t += period
                continue

            # Delay of this frame, with STARTs in order and apart
            delay = rng.uniform(max(low, last_start + 0.005 - t), high)
            start = t + delay
            if start > opt.duration - 0.002:
                break
            last_start = start
            kind = "normal"
            frame_time = self.ticks(t, start)
            truth_time = t
            if number in opt.failed_frames or outage == "failed":
                kind = "failed"
                usable = []
            else:
                usable = [s for s in range(len(geometry)) if rng.random() >= opt.sensor_loss]
            if number in opt.repeated_frames and frames:
                previous = frames[-1]
                kind = "repeated"
                frame_time = previous["frame_time"]
                truth_time = previous["time"]
                meas = previous["meas"]
            else:
                if number in opt.late_frames and frames:
                    kind = "late"
                    truth_time = frames[-1]["time"] - 0.005
                    frame_time = self.ticks(truth_time, start)
                twist = self.truth.twist(truth_time)
                meas = measure(self.fields, twist, usable, opt.radar_sigma, rng)
            frames.append({
                "number": number, "frame_time": frame_time, "time": truth_time, "start": start,
                "truth": self.truth.twist(truth_time), "meas": meas,
                "radar": np.array(meas["twist"], dtype=float) / 1024.0, "kind": kind,
                "rec_addr": opt.record_base + 64 * (number % 1024),
            })
            number += 1
            t += period
        self.frames = frames

    def events(self, regs=None, frame_regs=None):
        """Event list in arrival order.

        regs is the dict of filter settings committed at every START (see
        kf.default_settings); frame_regs maps a frame number to a dict of
        changes for that frame's START. The frame's KF_FRAME_TIME and
        KF_REC_ADDR come from the drive unless frame_regs sets them.
        """
        opt = self.options
        items = []
        for order, sample in enumerate(self.imu):
            items.append((sample["arrival"], 1, order, {"kind": "imu", "beat": sample["beat"]}))
        for frame in self.frames:
            settings = dict(regs or {})
            settings.update(frame_time=frame["frame_time"], rec_addr=frame["rec_addr"])
            if frame_regs and frame["number"] in frame_regs:
                settings.update(frame_regs[frame["number"]])
            start = frame["start"]
            number = frame["number"]
            items.append((start, 0, number, {"kind": "start", "regs": settings, "frame": number}))
            done = start + opt.fusion_latency
            items.append((done, 0, number, {"kind": "fus_done", "meas": frame["meas"], "frame": number}))
            items.append((done + opt.ego_latency, 0, number, {"kind": "ego_done", "frame": number}))
        items.sort(key=lambda item: (item[0], item[1], item[2]))
        out = []
        for when, _, _, event in items:
            event = dict(event)
            event["time"] = when
            out.append(event)
        return out


class _PyRandom:
    """random.Random-like draws from a NumPy generator."""

    def __init__(self, rng):
        self.rng = rng

    def uniform(self, low, high):
        return float(self.rng.uniform(low, high))

    def random(self):
        return float(self.rng.random())

    def choice(self, items):
        return items[int(self.rng.integers(len(items)))]


def generate(**settings):
    """Drive of DriveOptions(**settings)."""
    return Drive(DriveOptions(**settings))
