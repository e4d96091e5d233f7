# Generated drives with radar frames and mount errors

import math
from dataclasses import dataclass, field

import numpy as np

from . import drive
from . import registers as reg
from .hem_model import Memory
from .scenes import (
    DOPPLER_LSB,
    LAYOUT,
    RANGE_LSB,
    SNR_LSB,
    TURN,
    binary_angle,
    pack_descriptor,
    pack_record,
)

DEG = math.pi / 180.0
FRAME_RATE = 20.0
BAM = TURN / 360.0

# Radar layouts as (x, y, z in m, yaw, pitch, roll in degrees, half field of view)
LAYOUTS = {
    "six": LAYOUT,
    "four": (
        (3.45, 0.80, 0.50, 45.0, 0.0, 0.0, 65.0),
        (3.45, -0.80, 0.50, -45.0, 0.0, 0.0, 65.0),
        (-0.70, 0.85, 0.60, 135.0, 0.0, 0.0, 65.0),
        (-0.70, -0.85, 0.60, -135.0, 0.0, 0.0, 65.0),
    ),
    "front1": (
        (3.70, 0.00, 0.55, 0.0, 0.0, 0.0, 60.0),
    ),
}

# Software settings of the calibration drives. With four radars or more, a monitor threshold of
# 0.15 degree keeps a radar whose yaw is still being corrected out of the others' references. A
# single radar against the prior keeps 1 degree, because sideslip in turns would flag it.
MONITOR_THRESHOLD = 27
MONITOR_THRESHOLD_ONE = 0xB6

# Ridge and observed variance of the specification, written in every frame
RIDGE = 0x000B0001
VARIANCE_THRESHOLD = 0x00EB0001

# Memory map of every frame
DESC_ADDR = 0x10_0000_0000
EGO_ADDR = 0x10_0000_2000
LIST_BASE = 0x10_0010_0000
LIST_STRIDE = 0x2_0000
LABEL_BASE = 0x10_0030_0000
LABEL_STRIDE = 0x8000

@dataclass
class CalDriveOptions:
    """Settings of one drive with radar frames (times in seconds, angles in degrees)."""
    seed: int = 1
    duration: float = 60.0
    layout: str = "six"
    fit3d: bool = True
    motion: str = "mixed"
    start_speed: float = 15.0
    # straight part of a straight_turn drive, and the lane-keeping lateral speed of a weak drive
    straight_time: float = 20.0
    lane_speed: float = 0.03
    prior: bool = False
    # odometry scale error and noise of the prior (m/s, deg/s)
    prior_scale: float = 0.002
    prior_noise: tuple = (0.02, 0.05)
    # mount errors: None draws one or two misaligned radars from the seed, else (sensor, yaw, pitch, roll) tuples
    mount_errors: list = None
    max_error: tuple = (3.0, 1.5, 1.5)
    detections: tuple = (48, 96)
    outlier_fraction: float = 0.4
    noise: float = 0.05
    el_spread: float = 12.0
    el_spread_2d: float = 3.0
    budget: int = 32
    early_stop: bool = True
    roll_rate: bool = True
    gate_fraction: float = 0.02
    regs: dict = field(default_factory=dict)


# ---------------------------------------------------------------------------
# Motion


def lane_keeping(duration, speed, lane_speed, rng):
    """Lateral acceleration of gentle weaving whose peak sensor sway is near lane_speed."""
    lateral = drive.Profile()
    t = rng.uniform(0.5, 2.0)
    sign = 1.0 if rng.random() < 0.5 else -1.0
    while t < duration:
        half = rng.uniform(2.0, 4.0)
        level = sign * lane_speed * math.pi / half * rng.uniform(0.7, 1.3)
        lateral.step(t, half / 2.0, level)
        lateral.step(t + half / 2.0, half / 2.0, -level)
        sign = -sign
        t += half
    return lateral


def motion_profiles(options, rng):
    """Longitudinal, lateral and grade profiles of a drive."""
    duration = options.duration
    if options.motion == "mixed":
        settings = drive.DriveOptions(seed=options.seed, duration=duration, start_speed=options.start_speed)
        return drive._schedule(settings, drive._PyRandom(rng))
    along = drive.Profile()
    lateral = drive.Profile()
    grade = drive.Profile()
    if options.motion == "straight":
        t = rng.uniform(2.0, 5.0)
        while t < duration - 4.0:
            change = rng.uniform(-3.0, 3.0)
            speed = options.start_speed + along.integral(np.array([t]))[0]
            if speed + change < 11.0:
                change = abs(change)
            along.step(t, 1.0, change / 2.0)
            along.step(t + 1.0, 1.0, -change / 2.0)
            t += rng.uniform(5.0, 9.0)
    elif options.motion == "weak":
        lateral = lane_keeping(duration, options.start_speed, options.lane_speed, rng)
    elif options.motion == "straight_turn":
        t = options.straight_time
        while t < duration - 4.0:
            level = rng.uniform(2.0, 0.3 * drive.GRAVITY) * (1.0 if rng.random() < 0.5 else -1.0)
            ramp = rng.uniform(0.8, 1.5)
            hold = rng.uniform(1.5, 3.0)
            lateral.step(t, ramp, level)
            lateral.step(t + ramp + hold, ramp, -level)
            t += 2.0 * ramp + hold + rng.uniform(1.0, 3.0)
    elif options.motion != "cruise":
        raise ValueError(f"unknown motion {options.motion}")
    return along, lateral, grade


def count_turns(lateral, threshold=1.0):
    """Turns of a lateral profile, as steps into a turn of at least threshold m/s^2."""
    level = 0.0
    turns = 0
    for _, _, change in sorted(lateral.steps):
        before = level
        level += change
        if abs(level) >= threshold and abs(before) < threshold:
            turns += 1
    return turns


# ---------------------------------------------------------------------------
# Geometry


def rotation(yaw, pitch, roll):
    """float64 Rz Ry Rx of three angles in radians."""
    cy, sy = math.cos(yaw), math.sin(yaw)
    cp, sp = math.cos(pitch), math.sin(pitch)
    cr, sr = math.cos(roll), math.sin(roll)
    rz = np.array([[cy, -sy, 0.0], [sy, cy, 0.0], [0.0, 0.0, 1.0]])
    ry = np.array([[cp, 0.0, sp], [0.0, 1.0, 0.0], [-sp, 0.0, cp]])
    rx = np.array([[1.0, 0.0, 0.0], [0.0, cr, -sr], [0.0, sr, cr]])
    return rz @ ry @ rx


def draw_mount_errors(options, rng):
    """One or two misaligned radars with errors up to max_error (degrees)."""
    count = len(LAYOUTS[options.layout])
    errors = [(0.0, 0.0, 0.0)] * count
    if options.mount_errors is not None:
        for sensor, yaw, pitch, roll in options.mount_errors:
            errors[sensor] = (float(yaw), float(pitch), float(roll))
        return errors
    misaligned = 1 if count < 4 or rng.random() < 0.5 else 2
    yaw_max, pitch_max, roll_max = options.max_error
    for sensor in rng.permutation(count)[:misaligned]:
        yaw = rng.uniform(0.3, 1.0) * yaw_max * (1.0 if rng.random() < 0.5 else -1.0)
        pitch = rng.uniform(-pitch_max, pitch_max) if options.fit3d else 0.0
        roll = rng.uniform(-roll_max, roll_max) if options.fit3d else 0.0
        errors[int(sensor)] = (yaw, pitch, roll)
    return errors


# ---------------------------------------------------------------------------
# Registers


def base_registers(options, layout):
    """Shadow registers of every frame, before the prior."""
    regs = {}
    fit3d = options.fit3d
    mode = (1 if fit3d else 0) | (4 if options.early_stop else 0) | (len(layout) << 4)
    regs[reg.MODE] = mode
    regs[reg.BUDGET] = options.budget
    regs[reg.SEED] = (0x5EED0000 + options.seed) & 0xFFFFFFFF
    regs[reg.DESC_ADDR_LO] = DESC_ADDR & 0xFFFFFFFF
    regs[reg.DESC_ADDR_HI] = DESC_ADDR >> 32
    regs[reg.EGO_ADDR_LO] = EGO_ADDR & 0xFFFFFFFF
    regs[reg.EGO_ADDR_HI] = EGO_ADDR >> 32
    regs[reg.GATE_RANGE] = 128 | ((200 * 128) << 16)
    regs[reg.GATE_SNR] = 8 * 256
    regs[reg.GATE_ELEV] = binary_angle(25.0)
    threshold = int(round(3.0 * options.noise / DOPPLER_LSB))
    regs[reg.INLIER_THR] = threshold
    regs[reg.MOVE_THR] = int(round(3.5 * options.noise / DOPPLER_LSB))
    regs[reg.SPREAD_COS] = int(round(math.cos(math.radians(10.0)) * (1 << 17)))
    regs[reg.COND_THR] = 0x200 if fit3d else 0x800
    regs[reg.SPAN_MIN] = 4 | ((2 if fit3d else 1) << 8)
    regs[reg.ENVELOPE] = 1024
    regs[reg.CONSENSUS] = 0x20 | (0x4D << 8)
    regs[reg.MIN_INLIERS] = 8
    regs[reg.MONITOR] = 4 | (0x0A00 << 16)
    regs[reg.MONITOR_THR] = MONITOR_THRESHOLD if len(layout) >= 4 else MONITOR_THRESHOLD_ONE
    regs[reg.CAL_EPS] = RIDGE
    regs[reg.CAL_VAR_THR] = VARIANCE_THRESHOLD
    for sensor, mount in enumerate(layout):
        for base, value in zip((reg.MOUNT_X, reg.MOUNT_Y, reg.MOUNT_Z), mount[:3]):
            regs[reg.sensor_reg(base, sensor)] = int(round(value * 1024)) & 0xFFFF
        for base, value in zip((reg.MOUNT_YAW, reg.MOUNT_PITCH, reg.MOUNT_ROLL), mount[3:6]):
            regs[reg.sensor_reg(base, sensor)] = binary_angle(value)
    regs.update(options.regs)
    return regs


# ---------------------------------------------------------------------------
# Drive


class CalDrive:
    """A drive of radar frames at 20 Hz with mount errors.

    truth     drive.Truth of the vehicle motion
    errors    true mount error of each radar, (yaw, pitch, roll) in degrees
    actual    actual mount angles of each radar in radians
    frames    per frame: number, time, twist (vx, vy, vz m/s, yaw rate,
              pitch rate deg/s), prior (speed, yaw rate as sent, or None)
    Registers and memory of a frame come from frame_input(number).
    """

    def __init__(self, options):
        self.options = options
        self.layout = LAYOUTS[options.layout]
        rng = np.random.default_rng(options.seed)
        along, lateral, grade = motion_profiles(options, rng)
        self.lateral = lateral
        self.turns = count_turns(lateral)
        self.truth = drive.Truth(options, along, lateral, grade)
        self.errors = draw_mount_errors(options, rng)
        self.actual = [tuple((angle + error) * DEG for angle, error in zip(mount[3:6], self.errors[sensor]))
                       for sensor, mount in enumerate(self.layout)]
        self.rotations = [rotation(*angles) for angles in self.actual]
        self.positions = [np.array([round(m[0] * 1024), round(m[1] * 1024), round(m[2] * 1024)]) / 1024.0
                          for m in self.layout]
        self.regs = base_registers(options, self.layout)
        self.frame_seed = int(rng.integers(0, 1 << 62))
        count = int(math.floor(options.duration * FRAME_RATE + 1e-9))
        times = np.arange(count) / FRAME_RATE
        values = self.truth.evaluate(times)
        prior_rng = np.random.default_rng(self.frame_seed ^ 0x5A5A)
        self.frames = []
        for number, t in enumerate(times):
            velocity = values["velocity"][:, number]
            rates = values["rates"][:, number]
            twist = np.array([velocity[0], velocity[1], velocity[2], rates[2] / DEG, rates[1] / DEG])
            prior = None
            if options.prior:
                speed = velocity[0] * (1.0 + options.prior_scale) + prior_rng.normal(0.0, options.prior_noise[0])
                yaw_rate = rates[2] / DEG + prior_rng.normal(0.0, options.prior_noise[1])
                prior = (speed, yaw_rate)
            self.frames.append({"number": number, "time": float(t), "twist": twist, "velocity": velocity,
                                 "rates": rates if options.roll_rate else np.array([0.0, rates[1], rates[2]]),
                                 "prior": prior, "lateral": float(values["lateral"][number]),
                                 "speed": float(values["speed"][number])})

    def frame_registers(self, number):
        """Shadow registers of a frame, with the prior of the frame when the drive has one."""
        frame = self.frames[number]
        regs = dict(self.regs)
        if frame["prior"] is not None:
            speed, yaw_rate = frame["prior"]
            regs[reg.MODE] |= 8
            regs[reg.PRIOR_SPEED] = int(round(speed * 1024)) & 0xFFFFF
            regs[reg.PRIOR_YAW] = int(round(yaw_rate * 1024)) & 0xFFFFF
        return regs

    def sensor_velocity(self, number, sensor):
        """True velocity of a radar in the vehicle frame, m/s."""
        frame = self.frames[number]
        return frame["velocity"] + np.cross(frame["rates"], self.positions[sensor])

    def frame_memory(self, number):
        """Memory image of a frame: descriptors and one detection list per radar."""
        options = self.options
        rng = np.random.default_rng([self.frame_seed, number])
        mem = Memory()
        low, high = options.detections
        spread = options.el_spread if options.fit3d else options.el_spread_2d
        for sensor, mount in enumerate(self.layout):
            fov = mount[6]
            count = int(rng.integers(low, high + 1))
            azimuth = np.round(rng.uniform(-fov, fov, count) * BAM).astype(np.int64)
            elevation = np.round(rng.uniform(-spread, spread, count) * BAM).astype(np.int64)
            az = azimuth * (2.0 * math.pi / TURN)
            el = elevation * (2.0 * math.pi / TURN)
            local = np.stack([np.cos(el) * np.cos(az), np.cos(el) * np.sin(az), np.sin(el)])
            direction = self.rotations[sensor] @ local
            v_sensor = self.sensor_velocity(number, sensor)

            # Stationary reflectors and moving targets
            target = np.zeros((3, count))
            moving = rng.random(count) < options.outlier_fraction
            heading = rng.uniform(0.0, 2.0 * math.pi, count)
            speed = rng.uniform(2.0, 15.0, count)
            target[0] = np.where(moving, speed * np.cos(heading), 0.0)
            target[1] = np.where(moving, speed * np.sin(heading), 0.0)
            doppler = np.einsum("ij,ij->j", direction, target - v_sensor[:, None])
            doppler = doppler + rng.normal(0.0, options.noise, count)
            doppler_raw = np.clip(np.round(doppler / DOPPLER_LSB), -32768, 32767).astype(np.int64)
            range_raw = np.round(rng.uniform(2.0, 150.0, count) / RANGE_LSB).astype(np.int64)
            snr_raw = np.round(rng.uniform(10.0, 40.0, count) / SNR_LSB).astype(np.int64)
            flags = (rng.random(count) < options.gate_fraction).astype(np.int64)

            list_addr = LIST_BASE + LIST_STRIDE * sensor
            label_addr = LABEL_BASE + LABEL_STRIDE * sensor
            for index in range(count):
                mem.write_beat(list_addr + 16 * index, pack_record(
                    int(range_raw[index]), int(azimuth[index]) & 0xFFFF, int(elevation[index]) & 0xFFFF,
                    int(doppler_raw[index]), int(snr_raw[index]), int(flags[index])))
            mem.write_beat(DESC_ADDR + 16 * sensor, pack_descriptor(list_addr, count, label_addr, True))
        return mem

    def frame_input(self, number):
        """(registers, memory) of a frame."""
        return self.frame_registers(number), self.frame_memory(number)


def generate(**settings):
    """Drive of CalDriveOptions(**settings)."""
    return CalDrive(CalDriveOptions(**settings))


# ---------------------------------------------------------------------------
# Drive kinds of the calibration targets and reviews


def kinds():
    """Named drive kinds as functions of a seed, each giving CalDriveOptions settings."""
    return {
        # 60 s with turns, braking and a grade, one or two radars off
        "turns": lambda seed: dict(seed=seed, duration=60.0, motion="mixed"),
        "turns_prior": lambda seed: dict(seed=seed, duration=60.0, motion="mixed", prior=True),
        "turns_four": lambda seed: dict(seed=seed, duration=60.0, motion="mixed", layout="four"),
        "turns_2d": lambda seed: dict(seed=seed, duration=60.0, motion="mixed", fit3d=False),
        # 20 s straight above 10 m/s
        "straight": lambda seed: dict(seed=seed, duration=20.0, motion="straight", start_speed=18.0),
        # one front radar with the prior through turns, correctly mounted
        "front_prior": lambda seed: dict(seed=seed, duration=60.0, motion="mixed", layout="front1", prior=True,
                                         mount_errors=[]),
        # corner radar at 45 degrees, 1 degree roll error, straight then turning
        "corner_roll": lambda seed: dict(seed=seed, duration=60.0, motion="straight_turn", straight_time=20.0,
                                         start_speed=15.0, mount_errors=[(1, 0.0, 0.0, 1.0)]),
        # long straight drive with weak lateral excitation
        "weak": lambda seed: dict(seed=seed, duration=60.0, motion="weak", start_speed=25.0,
                                  mount_errors=[]),
        # start-up with 3 degrees of yaw error at constant speed
        "startup10": lambda seed: dict(seed=seed, duration=20.0, motion="cruise", start_speed=10.0,
                                       mount_errors=[(0, 3.0, 0.0, 0.0)]),
        "startup25": lambda seed: dict(seed=seed, duration=20.0, motion="cruise", start_speed=25.0,
                                       mount_errors=[(0, 3.0, 0.0, 0.0)]),
        "startup40": lambda seed: dict(seed=seed, duration=20.0, motion="cruise", start_speed=40.0,
                                       mount_errors=[(0, 3.0, 0.0, 0.0)]),
    }
