#!/usr/bin/env python3
"""Frame sequences and expected results for the fusion unit test."""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import emf  # noqa: E402
from model import fusion  # noqa: E402

SENSORS = 6
DEG = math.pi / 180

# Corner and side radars, 1/1024 m
MOUNTS = (
    (3584, 820, 512, 0x1555),
    (3584, -820, 512, -0x1555),
    (-1024, 900, 600, 0x6000),
    (-1024, -900, 600, -0x6000),
    (1230, 950, 700, 0x4000),
    (1230, -950, 700, -0x4000),
)


class Frame:
    """Active registers of one frame and the refiner results of its sensors."""

    def __init__(self, name, fit3d=1, count=6, prior_valid=0, prior_speed=0, prior_yaw=0,
                 alpha_shift=4, min_speed=0x0A00, monitor_thr=0xB6, inlier_thr=0x80):
        self.name = name
        self.fit3d = fit3d
        self.sensor_count = count
        self.prior_valid = prior_valid
        self.prior_speed = prior_speed
        self.prior_yaw = prior_yaw
        self.alpha_shift = alpha_shift
        self.min_speed = min_speed
        self.monitor_thr = monitor_thr
        self.inlier_thr = inlier_thr
        self.mount_x = [m[0] for m in MOUNTS]
        self.mount_y = [m[1] for m in MOUNTS]
        self.mount_z = [m[2] for m in MOUNTS]
        self.mount_yaw = [m[3] & 0xFFFF for m in MOUNTS]
        self.cal_en = 0
        self.cal_clear = 0
        self.sensors = []


def sensor_velocity(frame, sensor, twist, yaw_error_deg, rng, noise):
    """Velocity of a sensor in 2^-11 m/s from a twist (m/s, deg/s), turned by a yaw error."""
    vx, vy, vz, yaw, pitch = twist
    x = frame.mount_x[sensor] / 1024
    y = frame.mount_y[sensor] / 1024
    z = frame.mount_z[sensor] / 1024
    sx = vx - y * yaw * DEG + z * pitch * DEG
    sy = vy + x * yaw * DEG
    sz = vz - x * pitch * DEG
    angle = yaw_error_deg * DEG
    tx = sx * math.cos(angle) - sy * math.sin(angle)
    ty = sx * math.sin(angle) + sy * math.cos(angle)
    result = []
    for value in (tx, ty, sz):
        raw = int(round(value * 2048 + rng.gauss(0, noise)))
        result.append(max(-(1 << 19), min((1 << 19) - 1, raw)))
    return result


def information(rng, three_d, scale, azimuth=None, span=None):
    """Information matrix of a sensor (xx, xy, xz, yy, yz, zz) as float tuples."""
    if azimuth is None:
        azimuth = rng.uniform(-math.pi, math.pi)
    if span is None:
        span = rng.uniform(0.3, 1.6)
    matrix = [[0.0] * 3 for _ in range(3)]
    for _ in range(64):
        az = azimuth + rng.uniform(-span / 2, span / 2)
        el = rng.uniform(-0.25, 0.25) if three_d else 0.0
        u = (math.cos(el) * math.cos(az), math.cos(el) * math.sin(az), math.sin(el))
        weight = rng.uniform(0.5, 2.0)
        for j in range(3):
            for k in range(3):
                matrix[j][k] += weight * u[j] * u[k]
    info = []
    for j, k in ((0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2)):
        if not three_d and (j == 2 or k == 2):
            info.append(emf.ZERO)
        else:
            info.append(emf.fl(int(round(matrix[j][k] * scale * 65536)), -16))
    return info


def information_vector(info, velocity, three_d):
    """iv_j = sum over l of mul(I_jl, fl(v_l, -11)), as the refiner forms it."""
    vel = [emf.fl(v, -11) for v in velocity]
    index = {(0, 0): 0, (0, 1): 1, (0, 2): 2, (1, 1): 3, (1, 2): 4, (2, 2): 5}
    vector = []
    for j in range(3):
        total = emf.ZERO
        for l in range(3):
            total = emf.fadd(total, emf.fmul(info[index[(min(j, l), max(j, l))]], vel[l]))
        vector.append(total)
    return vector


def fill_sensors(frame, rng, twist, usable=None, yaw_errors=None, two_d=None, noise=2.0, sectors=None):
    """Refiner results of every sensor of a frame, sectors[s] an (azimuth, span) in radians."""
    frame.sensors = []
    for sensor in range(SENSORS):
        use = sensor < frame.sensor_count and (usable is None or usable[sensor])
        three_d = bool(frame.fit3d) and not (two_d and two_d[sensor])
        error = yaw_errors[sensor] if yaw_errors else 0.0
        velocity = sensor_velocity(frame, sensor, twist, error, rng, noise)
        if not three_d:
            velocity[2] = 0
        if use:
            azimuth, span = sectors[sensor] if sectors and sectors[sensor] else (None, None)
            info = information(rng, three_d, rng.choice((2.0e4, 4.0e5, 3.0e6)), azimuth, span)
            vector = information_vector(info, velocity, three_d)
        else:
            info = [emf.ZERO] * 6
            vector = [emf.ZERO] * 3
            if rng.random() < 0.5:
                velocity = [0, 0, 0]
        fitted = use or (sensor < frame.sensor_count and rng.random() < 0.6)
        best = [clamp(component + rng.randrange(-64, 65)) for component in velocity] if use else list(velocity)
        if not three_d:
            best[2] = 0
        frame.sensors.append({"usable": use, "vel": velocity, "info": info, "infovec": vector,
                              "best_valid": fitted, "best_vel": best if fitted else [0, 0, 0]})


def clamp(value):
    return max(-(1 << 19), min((1 << 19) - 1, value))


def random_twist(rng, three_d):
    return (
        rng.uniform(-5, 35),
        rng.uniform(-2, 2),
        rng.uniform(-0.5, 0.5) if three_d else 0.0,
        rng.uniform(-20, 20),
        rng.uniform(-3, 3) if three_d else 0.0,
    )


def build_frames(rng):
    frames = []

    # Plain frames in both modes
    for index in range(4):
        for fit3d in (0, 1):
            frame = Frame(f"plain {index} {'3d' if fit3d else '2d'}", fit3d=fit3d,
                          prior_valid=index % 2, prior_speed=rng.randrange(-20000, 40000),
                          prior_yaw=rng.randrange(-9000, 9000))
            fill_sensors(frame, rng, random_twist(rng, fit3d))
            frames.append(frame)

    # One sensor, then fewer sensors
    for count in (1, 2, 3, 5):
        for fit3d in (0, 1):
            frame = Frame(f"count {count} {'3d' if fit3d else '2d'}", fit3d=fit3d, count=count,
                          prior_valid=count % 2, prior_speed=25000, prior_yaw=-300)
            fill_sensors(frame, rng, random_twist(rng, fit3d))
            frames.append(frame)

    # Sensors missing in turn
    for missing in range(SENSORS):
        fit3d = missing % 2
        frame = Frame(f"sensor {missing} missing", fit3d=fit3d, prior_valid=1,
                      prior_speed=20480, prior_yaw=512)
        usable = [sensor != missing for sensor in range(SENSORS)]
        fill_sensors(frame, rng, random_twist(rng, fit3d), usable=usable)
        frames.append(frame)

    # No usable sensor, with and without prior
    for fit3d in (0, 1):
        for prior in (0, 1):
            frame = Frame(f"none usable prior {prior}", fit3d=fit3d, prior_valid=prior,
                          prior_speed=30720, prior_yaw=-2048)
            fill_sensors(frame, rng, random_twist(rng, fit3d), usable=[False] * SENSORS)
            frames.append(frame)

    # Tunnel: 3-D mode with every sensor fitted in 2-D
    for prior in (0, 1):
        frame = Frame(f"tunnel prior {prior}", fit3d=1, prior_valid=prior, prior_speed=15000)
        fill_sensors(frame, rng, random_twist(rng, 0), two_d=[True] * SENSORS)
        frames.append(frame)

    # Mixed 2-D and 3-D sensors in 3-D mode
    frame = Frame("mixed fits", fit3d=1)
    fill_sensors(frame, rng, random_twist(rng, 1), two_d=[s % 2 == 0 for s in range(SENSORS)])
    frames.append(frame)

    # Monitor over several frames, front sensor 2 degrees off, with and without prior
    for prior in (1, 0):
        for step in range(6):
            frame = Frame(f"monitor prior {prior} frame {step}", fit3d=0, prior_valid=prior,
                          prior_speed=30720, alpha_shift=2, monitor_thr=0x100)
            fill_sensors(frame, rng, (30.0, 0.0, 0.0, 1.0, 0.0),
                         yaw_errors=[2.0, 0, 0, 0, -1.0, 0], noise=0.5)
            frames.append(frame)

    # Averaging weights at both ends
    for shift in (0, 15, 15, 0):
        frame = Frame(f"alpha shift {shift}", fit3d=0, alpha_shift=shift, prior_valid=1,
                      prior_speed=20000)
        fill_sensors(frame, rng, (20.0, 0.5, 0.0, -4.0, 0.0), yaw_errors=[0, 1.5, 0, -3.0, 0, 0.5])
        frames.append(frame)

    # A START that changes the mount yaw of sensors 1 and 4
    frame = Frame("new mount yaw", fit3d=0, prior_valid=1, prior_speed=20000)
    frame.mount_yaw[1] = (frame.mount_yaw[1] + 7) & 0xFFFF
    frame.mount_yaw[4] = (frame.mount_yaw[4] - 300) & 0xFFFF
    fill_sensors(frame, rng, (20.0, 0.0, 0.0, 2.0, 0.0), yaw_errors=[0, 2.0, 0, 0, -2.0, 0])
    frames.append(frame)
    frame = Frame("new mount yaw back", fit3d=0, prior_valid=1, prior_speed=20000)
    fill_sensors(frame, rng, (20.0, 0.0, 0.0, 2.0, 0.0), yaw_errors=[0, 2.0, 0, 0, -2.0, 0])
    frames.append(frame)

    # A sensor turned almost a right angle, so its error saturates
    for sensor, angle in ((2, 89.8), (3, -89.8)):
        frame = Frame(f"right angle {sensor}", fit3d=0, prior_valid=1, prior_speed=30720)
        errors = [0.0] * SENSORS
        errors[sensor] = angle
        fill_sensors(frame, rng, (30.0, 0.0, 0.0, 0.5, 0.0), yaw_errors=errors, noise=0.2)
        frames.append(frame)

    # Slow frames, the speed floor decides
    for speed in (0, 0xFFFF):
        frame = Frame(f"min speed {speed:#x}", fit3d=1, min_speed=speed, prior_valid=1,
                      prior_speed=2048)
        fill_sensors(frame, rng, (2.0, 0.1, 0.0, 3.0, 0.0), yaw_errors=[0.7] * SENSORS)
        frames.append(frame)

    # Reset in the middle of a frame, then a frame from the reset state
    frame = Frame("after reset", fit3d=1, prior_valid=1, prior_speed=10000)
    frame.reset_before = True
    fill_sensors(frame, rng, random_twist(rng, 1), yaw_errors=[1.0] * SENSORS)
    frames.append(frame)

    # Random frames
    for index in range(12):
        fit3d = rng.randrange(2)
        frame = Frame(f"random {index}", fit3d=fit3d, count=rng.randrange(1, 7),
                      prior_valid=rng.randrange(2), prior_speed=rng.randrange(-1 << 19, 1 << 19),
                      prior_yaw=rng.randrange(-1 << 19, 1 << 19), alpha_shift=rng.randrange(16),
                      min_speed=rng.choice((0, 0x200, 0xA00, rng.randrange(1 << 16))),
                      monitor_thr=rng.randrange(1 << 9), inlier_thr=rng.randrange(1 << 14))
        for sensor in range(SENSORS):
            frame.mount_x[sensor] = rng.randrange(-1 << 15, 1 << 15)
            frame.mount_y[sensor] = rng.randrange(-1 << 15, 1 << 15)
            frame.mount_z[sensor] = rng.randrange(-1 << 15, 1 << 15)
        usable = [rng.random() < 0.8 for _ in range(SENSORS)]
        fill_sensors(frame, rng, random_twist(rng, fit3d), usable=usable,
                     yaw_errors=[rng.uniform(-3, 3) for _ in range(SENSORS)],
                     two_d=[rng.random() < 0.2 for _ in range(SENSORS)])
        frames.append(frame)
    return frames


def boundary_frames(rng, state):
    """Frames with MIN_SPEED just below and just above a sensor's predicted speed."""
    frames = []
    frame = Frame("speed floor probe", fit3d=0, prior_valid=1, prior_speed=8192, count=3)
    fill_sensors(frame, rng, (4.0, 0.0, 0.0, 0.0, 0.0), yaw_errors=[0.5, 0.5, 0.5, 0, 0, 0])
    result, _ = fusion.fuse_frame(frame, frame.sensors, state)
    step = result.monitor.get(0, {})
    if "speed2" not in step:
        return frames
    speed = math.sqrt(emf.to_float(step["speed2"])) * 512
    candidates = []
    for value in range(max(0, int(speed) - 2), min(1 << 16, int(speed) + 3)):
        ms = emf.fl(value, -9)
        candidates.append((value, emf.gt(step["speed2"], emf.fmul(ms, ms))))
    for value, _ in candidates:
        probe = Frame(f"speed floor {value}", fit3d=0, prior_valid=1, prior_speed=8192, count=3,
                      min_speed=value)
        probe.sensors = frame.sensors
        frames.append(probe)
    return frames


def vertical_frames(rng):
    """3-D frames in which some sums lack vertical information."""
    frames = []

    # Tunnel at unequal mount heights, the monitor running without prior
    heights = (150, 1400, 420, 980, 60, 1900)
    for prior, steps in ((1, 1), (0, 3)):
        for step in range(steps):
            frame = Frame(f"tunnel heights prior {prior} frame {step}", fit3d=1,
                          prior_valid=prior, prior_speed=25600, alpha_shift=1)
            frame.mount_z = list(heights)
            fill_sensors(frame, rng, (25.0, 0.3, 0.0, 2.0, 0.0), two_d=[True] * SENSORS,
                         yaw_errors=[1.5, 0, 0, -1.0, 0, 0], noise=0.5)
            frames.append(frame)

    # One sensor fitted in 3-D, level mounts, so pitch rate fails in the sums that hold it
    for height in (0, 700):
        frame = Frame(f"one vertical sensor height {height}", fit3d=1, prior_valid=0,
                      alpha_shift=1)
        frame.mount_z = [height] * SENSORS
        fill_sensors(frame, rng, (20.0, -0.4, 0.2, 3.0, 1.0),
                     two_d=[sensor != 2 for sensor in range(SENSORS)],
                     yaw_errors=[1.0, 0, 0, 0, -1.0, 0], noise=0.5)
        frames.append(frame)

    # The only usable sensor is fitted in 3-D
    for prior in (0, 1):
        frame = Frame(f"lone vertical sensor prior {prior}", fit3d=1, prior_valid=prior,
                      prior_speed=20480)
        fill_sensors(frame, rng, (20.0, 0.0, 0.1, 1.0, 0.5),
                     usable=[sensor == 3 for sensor in range(SENSORS)])
        frames.append(frame)
    return frames


def centreline_frames(rng):
    """Front and rear centreline sensors, the front one mis-mounted by 2 degrees.

    Each sensor alone leaves yaw rate open, so with a prior both predictions come from
    the prior and only the front sensor drifts; without one both averages hold.
    """
    frames = []
    mounts = ((3584, 0, 512, 0x0000), (-1024, 0, 600, 0x8000))
    for fit3d, prior, steps in ((0, 1, 6), (1, 1, 2), (0, 0, 2)):
        for step in range(steps):
            frame = Frame(f"centreline {'3d' if fit3d else '2d'} prior {prior} frame {step}",
                          fit3d=fit3d, count=2, prior_valid=prior, prior_speed=25600,
                          prior_yaw=1536, alpha_shift=2, monitor_thr=0x100)
            for sensor, (x, y, z, yaw) in enumerate(mounts):
                frame.mount_x[sensor] = x
                frame.mount_y[sensor] = y
                frame.mount_z[sensor] = z
                frame.mount_yaw[sensor] = yaw
            fill_sensors(frame, rng, (25.0, 0.0, 0.0, 1.5, 0.0), yaw_errors=[2.0, 0, 0, 0, 0, 0],
                         noise=0.5)
            frames.append(frame)
    return frames


def calibration_frames(rng):
    """Monitor clears by CAL_CLEAR with and without CAL_EN, and references in 3-D."""
    frames = []

    # Build up averages, then clear some of them at STARTs with and without CAL_EN
    steps = ((1, 0), (1, 0), (1, 0), (1, 0b100101), (0, 0b111111), (1, 0), (1, 0b001010), (0, 0), (1, 0b010000))
    for index, (cal_en, cal_clear) in enumerate(steps):
        frame = Frame(f"cal clear {index} en {cal_en} mask {cal_clear:02x}", fit3d=0, prior_valid=1,
                      prior_speed=30720, alpha_shift=1, monitor_thr=0x7FFF)
        frame.cal_en = cal_en
        frame.cal_clear = cal_clear
        if index == 6:
            frame.mount_yaw[1] = (frame.mount_yaw[1] + 5) & 0xFFFF
            frame.mount_yaw[2] = (frame.mount_yaw[2] - 5) & 0xFFFF
        fill_sensors(frame, rng, (28.0, 0.2, 0.0, 2.0, 0.0), yaw_errors=[1.5, -1.0, 0.5, 0, 2.0, -0.5],
                     noise=0.5)
        frames.append(frame)

    # 3-D frames: vertical references, some sets without vertical information, prior and none
    for index in range(6):
        frame = Frame(f"cal references 3d {index}", fit3d=1, prior_valid=index % 2, prior_speed=25600,
                      prior_yaw=rng.randrange(-3000, 3000), count=6 if index < 4 else 3, alpha_shift=2)
        frame.mount_z = [rng.randrange(0, 2000) for _ in range(SENSORS)]
        frame.cal_en = 1
        two_d = [rng.random() < 0.3 * (index % 3) for _ in range(SENSORS)]
        fill_sensors(frame, rng, random_twist(rng, 1), two_d=two_d,
                     yaw_errors=[rng.uniform(-2, 2) for _ in range(SENSORS)], noise=0.5)
        frames.append(frame)
    return frames


def vote_frames(rng):
    """Frames of the prior vote, each sensor confirming (c), keeping (k) or rejecting (r) the prior.

    A sensor marked l is not usable. The twist takes the rejecting sensors only when
    they outnumber twice the confirming ones.
    """
    frames = []
    cases = (
        ("ccrccc", 0), ("ccrccc", 1), ("kkrkkk", 0), ("kkrkkk", 1), ("rrkkkk", 1), ("rrckkk", 0),
        ("rrrckk", 1), ("rrrcck", 0), ("rrrrrr", 1), ("r", 0), ("r", 1), ("rk", 0), ("rlc", 1),
        ("lrrlcl", 1), ("krlrkr", 0), ("rrrrrc", 1),
    )
    for index, (roles, fit3d) in enumerate(cases):
        frame = Frame(f"vote {roles} {'3d' if fit3d else '2d'} {index}", fit3d=fit3d, count=len(roles),
                      prior_valid=1, prior_speed=rng.randrange(0, 40000), prior_yaw=rng.randrange(-3000, 3000),
                      alpha_shift=2)
        usable = [sensor < len(roles) and roles[sensor] != "l" for sensor in range(SENSORS)]
        two_d = [rng.random() < 0.3 for _ in range(SENSORS)]
        fill_sensors(frame, rng, random_twist(rng, fit3d), usable=usable, two_d=two_d)
        for sensor, role in enumerate(roles):
            frame.sensors[sensor]["prior_rejected"] = role == "r"
            frame.sensors[sensor]["prior_confirmed"] = role == "c"
        frames.append(frame)

    # Vertical information only in the group left out, so vz and pitch rate are held
    for roles in ("rrkc", "rrrk"):
        frame = Frame(f"vote vertical {roles}", fit3d=1, count=4, prior_valid=1, prior_speed=25600)
        two_d = [role != "r" for role in roles] + [False, False]
        fill_sensors(frame, rng, random_twist(rng, 1), two_d=two_d)
        for sensor, role in enumerate(roles):
            frame.sensors[sensor]["prior_rejected"] = role == "r"
            frame.sensors[sensor]["prior_confirmed"] = role == "c"
        frames.append(frame)

    # Random votes
    for index in range(10):
        count = rng.randrange(1, SENSORS + 1)
        roles = "".join(rng.choice("ccckkrrrl") for _ in range(count))
        fit3d = rng.randrange(2)
        frame = Frame(f"vote random {roles} {index}", fit3d=fit3d, count=count, prior_valid=1,
                      prior_speed=rng.randrange(-20000, 40000), prior_yaw=rng.randrange(-9000, 9000),
                      alpha_shift=rng.randrange(16))
        usable = [sensor < count and roles[sensor] != "l" for sensor in range(SENSORS)]
        fill_sensors(frame, rng, random_twist(rng, fit3d), usable=usable,
                     yaw_errors=[rng.uniform(-2, 2) for _ in range(SENSORS)],
                     two_d=[rng.random() < 0.2 for _ in range(SENSORS)])
        for sensor, role in enumerate(roles):
            frame.sensors[sensor]["prior_rejected"] = role in "rl" and rng.random() < 0.9
            frame.sensors[sensor]["prior_confirmed"] = role == "c"
        frames.append(frame)
    return frames


def left_out_frames(rng):
    """Six sensors in 3-D with most of them left out of the twist, the longest relabel work."""
    frames = []
    for roles in ("rkkkkk", "kkkkkr", "rrkkkk", "ccrrrr", "rrrrcc"):
        frame = Frame(f"left out {roles}", fit3d=1, prior_valid=1, prior_speed=rng.randrange(10000, 40000),
                      prior_yaw=rng.randrange(-3000, 3000), alpha_shift=2)
        fill_sensors(frame, rng, random_twist(rng, 1), yaw_errors=[rng.uniform(-1, 1) for _ in range(SENSORS)])
        for sensor, role in enumerate(roles):
            frame.sensors[sensor]["prior_rejected"] = role == "r"
            frame.sensors[sensor]["prior_confirmed"] = role == "c"
        frames.append(frame)

    # A yaw rate of 508 deg/s from the prior and mounts 30 m out saturate the relabel velocities
    for fit3d, sign in ((0, 1), (1, -1)):
        frame = Frame(f"left out saturated {'3d' if fit3d else '2d'}", fit3d=fit3d, prior_valid=1,
                      prior_speed=sign * 150000, prior_yaw=sign * 520000)
        frame.mount_x = [0, 30720, -30720, 30720, -30720, 2048]
        frame.mount_y = [0, 30720, -30720, -30720, 30720, 0]
        frame.mount_z = [512, 30720, -30720, 0, 0, 0]
        fill_sensors(frame, rng, (sign * 20.0, 0.0, 0.0, 0.0, 0.0), usable=[True] * SENSORS)
        for sensor in range(SENSORS):
            frame.sensors[sensor]["prior_rejected"] = sensor == 0
        frames.append(frame)
    return frames


def coupled_frames(rng):
    """Frames without a prior whose narrow sectors leave the yaw rate to a combination with other states.

    A narrow sector measures one direction of its sensor's velocity, so a few of them leave
    the yaw-rate pivot to fail, and the states measured with it take a share of its information.
    """
    frames = []

    # Front radar on the centreline and a corner radar at 45 degrees in a curve
    for fit3d in (0, 1):
        frame = Frame(f"coupled curve {'3d' if fit3d else '2d'}", fit3d=fit3d, count=2, alpha_shift=2)
        for sensor, (x, y, z, yaw) in enumerate(((3789, 0, 563, 0x0000), (3482, 819, 512, 0x2000))):
            frame.mount_x[sensor] = x
            frame.mount_y[sensor] = y
            frame.mount_z[sensor] = z
            frame.mount_yaw[sensor] = yaw
        fill_sensors(frame, rng, (25.0, 0.0, 0.0, 5.0, 0.0), noise=0.5,
                     sectors=[(0.0, 0.07), (math.pi / 4, 0.07), None, None, None, None])
        frames.append(frame)

    # One radar alone, and two radars at one position
    for fit3d in (0, 1):
        frame = Frame(f"coupled lone {'3d' if fit3d else '2d'}", fit3d=fit3d, count=1)
        fill_sensors(frame, rng, random_twist(rng, fit3d))
        frames.append(frame)
        frame = Frame(f"coupled twins {'3d' if fit3d else '2d'}", fit3d=fit3d, count=2)
        frame.mount_x[1] = frame.mount_x[0]
        frame.mount_y[1] = frame.mount_y[0]
        frame.mount_z[1] = frame.mount_z[0]
        fill_sensors(frame, rng, random_twist(rng, fit3d))
        frames.append(frame)

    # A centreline radar looking ahead leaves vx free of the yaw rate
    frame = Frame("coupled centreline ahead", fit3d=0, count=1)
    frame.mount_y[0] = 0
    fill_sensors(frame, rng, (20.0, 0.0, 0.0, 2.0, 0.0), sectors=[(0.0, 0.02), None, None, None, None, None])
    frames.append(frame)

    # Random narrow sectors on two to six radars, with and without the monitor
    for index in range(16):
        fit3d = index % 2
        count = rng.randrange(2, SENSORS + 1)
        frame = Frame(f"coupled random {index}", fit3d=fit3d, count=count, alpha_shift=rng.randrange(16),
                      monitor_thr=rng.randrange(1 << 9))
        if index % 4 >= 2:
            for sensor in range(SENSORS):
                frame.mount_x[sensor] = rng.choice((3584, -1024, rng.randrange(-4096, 4096)))
                frame.mount_y[sensor] = rng.choice((0, 820, -820, rng.randrange(-1024, 1024)))
        sectors = [(rng.uniform(-math.pi, math.pi), rng.choice((0.01, 0.03, 0.1))) for _ in range(SENSORS)]
        usable = [sensor < 2 or rng.random() < 0.5 for sensor in range(SENSORS)]
        fill_sensors(frame, rng, random_twist(rng, fit3d), usable=usable, sectors=sectors,
                     yaw_errors=[rng.uniform(-1, 1) for _ in range(SENSORS)],
                     two_d=[rng.random() < 0.3 for _ in range(SENSORS)])
        frames.append(frame)

    # Rejection flags without a prior, which the hypothesis controller never sets: the twist
    # comes from the reject sums, so the test keeps its temporaries in bank 0
    for roles, fit3d in (("rkk", 0), ("rkkk", 1), ("rrkr", 1)):
        frame = Frame(f"coupled reject sums {roles}", fit3d=fit3d, count=len(roles), alpha_shift=2)
        fill_sensors(frame, rng, random_twist(rng, fit3d),
                     sectors=[(rng.uniform(-math.pi, math.pi), 0.02) for _ in range(SENSORS)])
        for sensor, role in enumerate(roles):
            frame.sensors[sensor]["prior_rejected"] = role == "r"
        frames.append(frame)
    return frames


def set_roles(frame, roles):
    """Mark each sensor as confirming (c), keeping (k) or rejecting (r) the prior."""
    for sensor, role in enumerate(roles):
        frame.sensors[sensor]["prior_rejected"] = role == "r"
        frame.sensors[sensor]["prior_confirmed"] = role == "c"


def turn_and_scale(velocity, degrees, scale):
    """A velocity (2^-11 m/s) turned counter-clockwise and scaled, vz kept."""
    angle = degrees * DEG
    vx = velocity[0] * math.cos(angle) - velocity[1] * math.sin(angle)
    vy = velocity[0] * math.sin(angle) + velocity[1] * math.cos(angle)
    return [clamp(int(round(vx * scale))), clamp(int(round(vy * scale))), velocity[2]]


def own_velocity(frame, sensor, velocity, degrees=0.0, scale=1.0, offset=(0.0, 0.0)):
    """Give a sensor a refined velocity, or a best hypothesis when it is not usable."""
    turned = turn_and_scale(velocity, degrees, scale)
    turned[0] = clamp(turned[0] + int(round(offset[0] * 2048)))
    turned[1] = clamp(turned[1] + int(round(offset[1] * 2048)))
    entry = frame.sensors[sensor]
    if entry["usable"]:
        entry["vel"] = turned
        entry["infovec"] = information_vector(entry["info"], turned, True)
    else:
        entry["best_valid"] = True
        entry["best_vel"] = turned


def relabel_frames(rng):
    """Candidates of the relabel set: sensors left out by the vote and sensors labeled against the prior.

    The twist is 15 m/s in a curve of 2 deg/s. A turned view is the prediction turned by a few
    degrees at its own magnitude, which keeps a left-out sensor's first labels and labels a
    low-consensus one against its own best hypothesis.
    """
    frames = []
    twist = (15.0, 0.0, 0.0, 2.0, 0.0)

    def frame_of(name, fit3d, roles, usable, inlier_thr=0x80, prior_speed=15360, prior_yaw=2048):
        frame = Frame(name, fit3d=fit3d, count=len(roles), prior_valid=1, prior_speed=prior_speed,
                      prior_yaw=prior_yaw, alpha_shift=2, inlier_thr=inlier_thr)
        fill_sensors(frame, rng, twist, usable=usable, noise=0.3)
        set_roles(frame, roles)
        return frame

    def truth(frame, sensor):
        return sensor_velocity(frame, sensor, twist, 0.0, rng, 0.0)

    for fit3d in (0, 1):
        mode = "3d" if fit3d else "2d"

        # Left out: sensor 2 turned by 4 degrees, sensor 5 filled by a truck, sensor 4 reversed
        frame = frame_of(f"relabel left out turned {mode}", fit3d, "ccrkrr", [True] * SENSORS)
        own_velocity(frame, 2, truth(frame, 2), degrees=4.0)
        own_velocity(frame, 4, truth(frame, 4), degrees=180.0)
        own_velocity(frame, 5, truth(frame, 5), offset=(-6.0, 1.5))
        frames.append(frame)

        # Labeled against the prior: sensor 3 turned by -5 degrees, sensor 4 a truck, sensor 5 missing
        usable = [True, True, True, False, False, False]
        frame = frame_of(f"relabel low consensus {mode}", fit3d, "cckkkk", usable)
        own_velocity(frame, 3, truth(frame, 3), degrees=-5.0)
        own_velocity(frame, 4, truth(frame, 4), offset=(4.0, -2.0))
        frame.sensors[5]["best_valid"] = False
        frame.sensors[5]["best_vel"] = [0, 0, 0]
        frames.append(frame)

        # A low-consensus sensor that rejects the prior is not labeled again
        frame = frame_of(f"relabel low rejected {mode}", fit3d, "ckkrkk", [True, True, True, False, True, True])
        own_velocity(frame, 3, truth(frame, 3), degrees=3.0)
        frames.append(frame)

        # L beside a keep-group twist that no sensor confirms, and beside a confirmed reject-group twist
        frame = frame_of(f"relabel low unconfirmed keep {mode}", fit3d, "kkkk", [True, True, False, False])
        own_velocity(frame, 2, truth(frame, 2), degrees=6.0)
        own_velocity(frame, 3, truth(frame, 3), scale=1.3)
        frames.append(frame)
        frame = frame_of(f"relabel low confirmed reject {mode}", fit3d, "rrrckk", [True] * 4 + [False] * 2,
                         prior_speed=14000)
        own_velocity(frame, 4, truth(frame, 4), degrees=-2.0)
        own_velocity(frame, 5, truth(frame, 5), degrees=45.0)
        frames.append(frame)

    # Angles around the bound of the turned test, left out (sensor 1) and low-consensus (sensor 2)
    for degrees in (8.0, 9.8, 10.1, 10.3, 12.0, -10.1, -10.3, 89.0):
        frame = frame_of(f"relabel angle {degrees}", 0, "crkk", [True, True, False, True])
        own_velocity(frame, 1, truth(frame, 1), degrees=degrees)
        own_velocity(frame, 2, truth(frame, 2), degrees=degrees)
        frames.append(frame)

    # Magnitudes around the bound, about T / sqrt(2) at a turn of 3 degrees
    for inlier_thr in (0x80, 0x200):
        speed = math.hypot(*truth(Frame("probe"), 1)[:2]) / 2048
        for share in (-1.2, -0.72, -0.69, 0.5, 0.69, 0.72, 1.2):
            scale = 1 + share * inlier_thr / 512 / speed
            frame = frame_of(f"relabel magnitude {inlier_thr:#x} {share}", 1, "crkk", [True, True, False, True],
                             inlier_thr=inlier_thr)
            own_velocity(frame, 1, truth(frame, 1), degrees=3.0, scale=scale)
            own_velocity(frame, 2, truth(frame, 2), degrees=-3.0, scale=scale)
            frames.append(frame)

    # Standstill: a zero twist and zero velocities are not turned
    frame = Frame("relabel standstill", fit3d=0, count=3, prior_valid=1, alpha_shift=2)
    fill_sensors(frame, rng, (0.0, 0.0, 0.0, 0.0, 0.0), usable=[True, True, False], noise=0.0)
    set_roles(frame, "crk")
    own_velocity(frame, 2, [0, 0, 0])
    frames.append(frame)

    # Every INLIER_THR bit, the largest threshold turns a truck too
    for inlier_thr in (0, 1, 0x3FFF):
        frame = frame_of(f"relabel threshold {inlier_thr:#x}", 1, "ccrkkk", [True] * 4 + [False, True],
                         inlier_thr=inlier_thr)
        own_velocity(frame, 2, truth(frame, 2), degrees=2.0)
        own_velocity(frame, 4, truth(frame, 4), degrees=2.0, offset=(3.0, 0.0))
        frames.append(frame)
    return frames


def unconfirmed_frames(rng):
    """Reject-group twists that no usable sensor confirms, beside sensors labeled against the prior.

    Such a twist may be a mover's, so the relabel set holds none of those sensors.
    """
    frames = []
    twist = (12.0, 0.5, 0.0, -3.0, 0.0)
    for roles, usable, fit3d in (("rrk", [True, True, False], 0), ("rk", [True, False], 1),
                                 ("rrkrkk", [True, True, False, True, False, True], 1),
                                 ("rkkkkk", [True, False, False, True, True, False], 0)):
        frame = Frame(f"unconfirmed {roles} {'3d' if fit3d else '2d'}", fit3d=fit3d, count=len(roles),
                      prior_valid=1, prior_speed=20480, prior_yaw=0, alpha_shift=2)
        fill_sensors(frame, rng, twist, usable=usable, noise=0.3)
        set_roles(frame, roles)
        for sensor in range(len(roles)):
            if not usable[sensor]:
                own_velocity(frame, sensor, sensor_velocity(frame, sensor, twist, 0.0, rng, 0.0),
                             degrees=4.0 if sensor % 2 else 0.0)
        frames.append(frame)
    return frames


def unconfirmed_reject(result):
    """The twist comes from the reject group and no usable sensor confirms the prior."""
    return bool(result.reject_group) and list(result.members) == list(result.reject_group) and result.confirms == 0


def value_hex(value):
    return f"{emf.pack(value):011x}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    options, _ = parser.parse_known_args()
    only_unconfirmed = False
    for word in sys.argv[1:]:
        if word.startswith("+seed="):
            options.seed = int(word.split("=", 1)[1])
        if word == "+frames=unconfirmed":
            only_unconfirmed = True
    rng = random.Random(options.seed)
    options.out.mkdir(parents=True, exist_ok=True)

    frames = unconfirmed_frames(rng) if only_unconfirmed else build_frames(rng)
    state = fusion.new_monitor_state()
    lines = []
    updates = 0
    reference_counts = [0] * 4
    vote_counts = [0, 0]
    left_out_counts = [0] * (SENSORS + 1)
    coupled_counts = [0, 0, 0]
    relabel_counts = {"left out turned": 0, "left out again": 0, "low own": 0, "low predicted": 0,
                      "unconfirmed": 0}
    boundary_added = only_unconfirmed
    index = 0
    while index < len(frames):
        frame = frames[index]
        if getattr(frame, "reset_before", False):
            state = fusion.new_monitor_state()
            lines.append("R")
        state = fusion.commit_monitor(state, frame, frame.cal_clear if frame.cal_en else 0)
        after_commit = [state.readout(sensor) for sensor in range(SENSORS)]

        # Leave the sensors beside an unconfirmed reject-group twist unfitted, outside their own test
        # The reference model does not yet leave L empty for such a twist (fusion_relabel_unconfirmed).
        trial, _ = fusion.fuse_frame(frame, frame.sensors, state)
        if unconfirmed_reject(trial) and frame.prior_valid:
            relabel_counts["unconfirmed"] += 1
            if not only_unconfirmed:
                for entry in frame.sensors:
                    if not entry["usable"]:
                        entry["best_valid"] = False
                        entry["best_vel"] = [0, 0, 0]
        result, state = fusion.fuse_frame(frame, frame.sensors, state)
        for sensor in result.left_out:
            relabel_counts["left out again" if sensor in result.vote_out else "left out turned"] += 1
        for sensor in result.prior_labeled:
            if sensor in result.vote_out:
                relabel_counts["low own" if result.relabel_against[sensor] == "w" else "low predicted"] += 1
        references = fusion.calibration_references(frame, result)
        for _, kind, vertical in references:
            reference_counts[kind] += 1
            reference_counts[3] += vertical
        updates += sum(1 for step in result.monitor.values() if step["updated"])
        if result.members != result.usable:
            vote_counts[any(frame.sensors[s].get("prior_rejected", False) for s in result.members)] += 1
        vote_mask = result.vote_mask
        left_out_counts[bin(result.left_out_mask).count("1")] += 1
        if not frame.prior_valid and result.failed & 0x18:
            coupled_counts[0] += 1
            coupled_counts[1] += int(bool(result.coupled))
            coupled_counts[2] += int(bool(result.kept))
        lines.append("N " + frame.name.replace(" ", "_"))
        lines.append("F {} {} {} {:05x} {:05x} {} {} {} {}".format(
            frame.fit3d, frame.sensor_count, frame.prior_valid, frame.prior_speed & 0xFFFFF,
            frame.prior_yaw & 0xFFFFF, frame.alpha_shift, frame.min_speed, frame.monitor_thr,
            " ".join(f"{frame.mount_x[s] & 0xFFFF:04x} {frame.mount_y[s] & 0xFFFF:04x} "
                     f"{frame.mount_z[s] & 0xFFFF:04x} {frame.mount_yaw[s]:04x}" for s in range(SENSORS))))
        lines.append(f"L {frame.cal_en} {frame.cal_clear:02x} {frame.inlier_thr:04x}")
        for sensor in range(SENSORS):
            entry = frame.sensors[sensor]
            lines.append("S {} {} {} {:015x} {} {} {} {:015x}".format(
                int(entry["usable"]), int(entry.get("prior_rejected", False)),
                int(entry.get("prior_confirmed", False)), fusion.velocity_bundle(entry["vel"]),
                " ".join(value_hex(v) for v in entry["info"]), " ".join(value_hex(v) for v in entry["infovec"]),
                int(entry["best_valid"]), fusion.velocity_bundle(entry["best_vel"])))
        lines.append("C " + " ".join(f"{v & 0xFFFF:04x}" for v in after_commit))
        lines.append("E {} {} {:08x} {} {:02x} {}".format(
            " ".join(f"{w:08x}" for w in result.twist_words),
            " ".join(f"{w:08x}" for w in result.cov_words),
            result.status_word, int(result.degenerate),
            sum(1 << s for s in range(SENSORS) if result.misaligned[s]),
            " ".join(f"{v & 0xFFFF:04x}" for v in result.yaw_err)))
        lines.append("K {} {} {:02x} {:02x}".format(
            " ".join(f"{w:011x}" for w in result.kf_info), " ".join(f"{w:011x}" for w in result.kf_infovec),
            result.kf_held, result.kf_failed))
        lines.append("V {:02x} {:090x} {:02x}".format(vote_mask, result.relabel_vel_word, result.left_out_mask))
        lines.append("P " + " ".join(f"{kind} {vertical} " + " ".join(value_hex(v) for v in p)
                                     for p, kind, vertical in references))
        index += 1
        if index == len(frames) and not boundary_added:
            frames += boundary_frames(rng, state)
            frames += vertical_frames(random.Random(options.seed + 1000))
            frames += centreline_frames(random.Random(options.seed + 2000))
            frames += calibration_frames(random.Random(options.seed + 3000))
            frames += vote_frames(random.Random(options.seed + 4000))
            frames += left_out_frames(random.Random(options.seed + 5000))
            frames += coupled_frames(random.Random(options.seed + 6000))
            frames += relabel_frames(random.Random(options.seed + 7000))
            boundary_added = True
    lines.append(f"Z {len(frames)}")
    (options.out / "fusion_frames.txt").write_text("\n".join(lines) + "\n")
    print(f"fusion_vectors: {len(frames)} frames, {updates} monitor updates, in {options.out}")
    print(f"fusion_vectors: twist from the keep group in {vote_counts[0]} frames with rejecters, "
          f"from the reject group in {vote_counts[1]}")
    print("fusion_vectors: frames by sensors left out by the vote, 0 to 6: {}".format(
        " ".join(str(count) for count in left_out_counts)))
    print(f"fusion_vectors: yaw or pitch rate failed without a prior in {coupled_counts[0]} frames, "
          f"states held for it in {coupled_counts[1]}, vx or yaw rate kept in {coupled_counts[2]}")
    print("fusion_vectors: relabel candidates: {} left out and turned, {} left out and labeled again, "
          "{} low-consensus against their own velocity, {} against the prediction; "
          "{} frames with an unconfirmed reject-group twist".format(
              relabel_counts["left out turned"], relabel_counts["left out again"], relabel_counts["low own"],
              relabel_counts["low predicted"], relabel_counts["unconfirmed"]))
    print("fusion_vectors: references {} none, {} from sensors ({} vertical), {} from the prior".format(
        reference_counts[fusion.KIND_NONE], reference_counts[fusion.KIND_SENSORS], reference_counts[3],
        reference_counts[fusion.KIND_PRIOR]))


if __name__ == "__main__":
    main()
