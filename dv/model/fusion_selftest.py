#!/usr/bin/env python3
# Fusion model self test

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import emf, fusion  # noqa: E402

DEG = math.pi / 180
BAM_PER_DEGREE = 65536 / 360
failures = []


def check(ok, text):
    print(f"  {'ok  ' if ok else 'FAIL'} {text}", flush=True)
    if not ok:
        failures.append(text)


class Config:
    def __init__(self, count, fit3d=0, prior=0, speed=0, yaw=0, mounts=(), alpha=4, min_speed=0x0A00, thr=0xB6,
                 inlier_thr=0x80):
        self.sensor_count = count
        self.fit3d = fit3d
        self.prior_valid = prior
        self.prior_speed = speed
        self.prior_yaw = yaw
        self.inlier_thr = inlier_thr
        self.alpha_shift = alpha
        self.min_speed = min_speed
        self.monitor_thr = thr
        padded = list(mounts) + [(0, 0, 0, 0)] * (6 - len(mounts))
        self.mount_x = [mount[0] for mount in padded]
        self.mount_y = [mount[1] for mount in padded]
        self.mount_z = [mount[2] for mount in padded]
        self.mount_yaw = [mount[3] for mount in padded]


def jacobian_float(x, y, z):
    return np.array([[1, 0, 0, -y * DEG, z * DEG], [0, 1, 0, x * DEG, 0], [0, 0, 1, 0, -x * DEG]])


def make_sensor(rng, mount, twist, fit3d, turn=0.0, scale=1e4, noise=0.0):
    """Refiner output of a sensor that sees the twist through its lever arm."""
    x, y, z = (value / 1024 for value in mount[:3])
    velocity = jacobian_float(x, y, z) @ np.array(twist)
    if turn:
        c, s = math.cos(turn), math.sin(turn)
        velocity[:2] = [c * velocity[0] - s * velocity[1], s * velocity[0] + c * velocity[1]]
    velocity += rng.normal(0.0, noise, 3) if noise else 0.0
    if not fit3d:
        velocity[2] = 0.0
    raw = [int(round(value * 2048)) for value in velocity]
    basis = rng.normal(0.0, 1.0, (3, 3))
    info = basis @ basis.T + 3 * np.eye(3)
    info *= scale
    if not fit3d:
        info[2, :] = 0.0
        info[:, 2] = 0.0
    tri = [emf.fl(int(round(info[i, j] * 2 ** 20)), -20) for i, j in ((0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2))]

    # Information vector from the quantized velocity, as the refiner forms it
    vel = [emf.fl(value, -11) for value in raw]
    infovec = []
    for row in range(3):
        total = emf.ZERO
        for col in range(3):
            total = emf.fadd(total, emf.fmul(fusion.info_at(tri, row, col), vel[col]))
        infovec.append(total)
    return {"usable": True, "vel": raw, "info": tri, "infovec": infovec}


def float_solve(cfg, sensors, held):
    matrix = np.zeros((5, 5))
    vector = np.zeros(5)
    for index, sensor in enumerate(sensors):
        if not sensor["usable"]:
            continue
        jac = jacobian_float(cfg.mount_x[index] / 1024, cfg.mount_y[index] / 1024, cfg.mount_z[index] / 1024)
        info = np.array([[emf.to_float(fusion.info_at(sensor["info"], i, j)) for j in range(3)] for i in range(3)])
        infovec = np.array([emf.to_float(value) for value in sensor["infovec"]])
        matrix += jac.T @ info @ jac
        vector += jac.T @ infovec
    active = [k for k in range(5) if not (held >> k) & 1]
    solution = np.zeros(5)
    inverse = np.zeros((5, 5))
    sub = matrix[np.ix_(active, active)]
    solution[active] = np.linalg.solve(sub, vector[active])
    inverse[np.ix_(active, active)] = np.linalg.inv(sub)
    return solution, inverse


def good_geometry(seed, fit3d):
    rng = np.random.default_rng(seed)
    mounts = [(3700, 800, 500, 0), (3700, -800, 500, 0), (-1000, 900, 700, 0), (-1000, -900, 700, 0),
              (1500, 950, 300, 0), (1500, -950, 900, 0)]
    twist = [rng.uniform(-30, 30), rng.uniform(-3, 3), rng.uniform(-1, 1) if fit3d else 0.0,
             rng.uniform(-20, 20), rng.uniform(-5, 5) if fit3d else 0.0]
    cfg = Config(6, fit3d=fit3d, mounts=mounts)
    sensors = [make_sensor(rng, mount, twist, fit3d) for mount in mounts]
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    held = 0 if fit3d else fusion.HELD_2D
    solution, inverse = float_solve(cfg, sensors, held)
    words = np.array(result.twist) / 1024
    twist_error = float(np.max(np.abs(words - solution)))
    truth_error = float(np.max(np.abs(words - np.array(twist))))
    cov = np.array(result.cov) / 2 ** 24
    cov_float = np.array([inverse[i, j] for i in range(5) for j in range(i, 5)])
    cov_error = float(np.max(np.abs(cov - cov_float))) * 2 ** 24
    cov_allowed = 2 + 1e-5 * float(np.max(np.abs(cov_float))) * 2 ** 24
    check(twist_error <= 2 / 1024 and result.failed == 0,
          f"seed {seed} {'3-D' if fit3d else '2-D'}: twist within {twist_error * 1024:.2f} LSB of float64, "
          f"{truth_error:.4f} of the truth")
    check(cov_error <= cov_allowed, f"seed {seed}: covariance within {cov_error:.1f} LSB of float64 "
          f"(allowed {cov_allowed:.1f})")
    check(result.status_word == (1 | (fit3d << 1) | (6 << 8) | (6 << 12)),
          f"seed {seed}: TWIST_STATUS 0x{result.status_word:08x}")
    if not fit3d:
        check(result.twist[2] == 0 and result.twist[4] == 0, "2-D: VZ and PITCH_RATE zero")
        zero_rows = all(result.cov[fusion.tri(i, j)] == 0 for i in range(5) for j in range(5)
                        if i in (2, 4) or j in (2, 4))
        check(zero_rows, "2-D: covariance rows of vz and pitch rate zero")


def failing_pivots():
    rng = np.random.default_rng(5)

    # 3-D frame whose sensors were all fitted in 2-D at different heights: vz and pitch rate held
    mounts = [(3700, 800, 500, 0), (-1000, -900, 700, 0), (1500, 950, 300, 0)]
    twist = [20.0, 0.5, 0.0, 4.0, 0.0]
    cfg = Config(3, fit3d=1, prior=1, speed=20 * 1024, yaw=4 * 1024, mounts=mounts)
    sensors = [make_sensor(rng, mount, twist, 0) for mount in mounts]
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    check(result.held == 0b10100 and result.failed == 0,
          f"tunnel in 3-D: held 0b{result.held:05b}, failed 0b{result.failed:05b}, expected held 0b10100")
    check(result.degenerate and (result.status_word >> 16) & 0x1F == 0b10100, "tunnel: DEGENERATE and status bits")
    check(result.twist[2] == 0 and result.twist[4] == 0, "tunnel: vz and pitch rate at their fallback 0")
    check(abs(result.twist[0] / 1024 - 20.0) < 0.01 and abs(result.twist[3] / 1024 - 4.0) < 0.01,
          f"tunnel: 2-D twist {result.twist[0] / 1024:.4f} m/s, {result.twist[3] / 1024:.4f} deg/s")
    check(all(result.cov[fusion.tri(i, j)] == 0 for i in range(5) for j in range(i, 5) if i in (2, 4) or j in (2, 4)),
          "tunnel: failed rows of the covariance zero")

    # One centreline sensor in 2-D: the yaw rate has no information
    mounts = [(3500, 0, 500, 0)]
    cfg = Config(1, prior=1, speed=30 * 1024, yaw=-3 * 1024, mounts=mounts)
    sensors = [make_sensor(rng, mounts[0], [30.0, 0.0, 0.0, 0.0, 0.0], 0)]
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    check(result.failed == 0b01000, f"one centreline sensor: failed mask 0b{result.failed:05b}, expected 0b01000")
    check(result.twist[3] == -3 * 1024, f"one centreline sensor: yaw rate at the prior, {result.twist[3]}")


def no_usable():
    for prior in (0, 1):
        for fit3d in (0, 1):
            cfg = Config(3, fit3d=fit3d, prior=prior, speed=-12345, yaw=2345)
            sensors = [{"usable": False, "vel": [0, 0, 0]} for _ in range(3)]
            result, state = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
            expect = [-12345, 0, 0, 2345, 0] if prior else [0] * 5
            all_failed = 0b11111 if fit3d else 0b01011
            status = (fit3d << 1) | (3 << 8) | (all_failed << 16)
            check(result.twist == expect and result.fallback_states == all_failed and result.status_word == status
                  and all(value == 0 for value in result.cov) and result.degenerate,
                  f"no usable sensor, prior {prior}, {'3-D' if fit3d else '2-D'}: twist {result.twist}, "
                  f"status 0x{result.status_word:08x}")
            check(state.averages == [0] * 6, "no usable sensor: averages untouched")


def monitor():
    rng = np.random.default_rng(9)
    mounts = [(3500, 0, 500, 0), (-1000, 0, 500, 0), (1500, 900, 500, 0), (1500, -900, 500, 0)]
    twist = [30.0, 0.0, 0.0, 0.0, 0.0]
    cfg = Config(4, prior=1, speed=30 * 1024, mounts=mounts, alpha=2, thr=120)
    state = fusion.new_monitor_state()
    first = None
    suspects = []
    for frame in range(1, 9):
        sensors = [make_sensor(rng, mount, twist, 0, turn=(DEG if index == 0 else 0.0))
                   for index, mount in enumerate(mounts)]
        state = fusion.commit_monitor(state, cfg)
        result, state = fusion.fuse_frame(cfg, sensors, state)
        if first is None and result.misaligned[0]:
            first = frame
        suspects.append(result.suspect)
        step = result.monitor[0]
        print(f"    frame {frame}: error {step['error']}, R_YAW_ERR {result.yaw_err[:4]}, "
              f"misaligned {result.misaligned[:4]}, scores {[result.scores[c] >> 16 for c in range(4)]}")
    check(abs(result.monitor[0]["error"] - BAM_PER_DEGREE) < 2,
          f"front sensor error {result.monitor[0]['error']} binary-angle units against 1 degree")
    check(first == 4, f"front sensor flagged at frame {first}, expected 4 (ALPHA_SHIFT 2, MONITOR_THR 120)")
    check(suspects == [0] * 8 and result.flagged == [0] and all(abs(value) <= 2 for value in result.yaw_err[1:4]),
          f"four sensors: suspects {suspects}, F {result.flagged}, R_YAW_ERR {result.yaw_err[1:4]}")

    # Check two centreline sensors against the prior alone
    cfg = Config(2, prior=1, speed=30 * 1024, mounts=mounts[:2], alpha=2, thr=120)
    state = fusion.new_monitor_state()
    first = None
    rear_flagged = False
    for frame in range(1, 9):
        sensors = [make_sensor(rng, mount, twist, 0, turn=(DEG if index == 0 else 0.0))
                   for index, mount in enumerate(mounts[:2])]
        state = fusion.commit_monitor(state, cfg)
        result, state = fusion.fuse_frame(cfg, sensors, state)
        if first is None and result.misaligned[0]:
            first = frame
        rear_flagged |= result.misaligned[1]
    check(all(result.monitor[sensor]["t"] == result.fallback for sensor in (0, 1)),
          "two centreline sensors: each predicts from the fallback twist")
    check(result.monitor[0]["error"] == 182 and result.monitor[1]["error"] == 0,
          f"two centreline sensors: errors {result.monitor[0]['error']} and {result.monitor[1]['error']}")
    check(first == 4 and not rear_flagged,
          f"two centreline sensors: front flagged at frame {first}, expected 4, rear flagged {rear_flagged}")

    # Average of a constant error by the averaging rule
    average = 0
    for _ in range(4):
        average = fusion.average_step(average, 182, 2)
    check(abs(average / 65536 - 182 * (1 - 0.75 ** 4)) < 0.01, f"average after four frames {average / 65536:.3f}")
    check(fusion.average_step(-5, -1, 0) == -65536, "ALPHA_SHIFT 0 takes the error")
    check(fusion.average_step(0, -1, 15) == -2, "ALPHA_SHIFT 15 rounds towards minus infinity")

    # START rule
    state = fusion.MonitorState([1 << 20] * 6, [0] * 6)
    moved = Config(6, mounts=[(0, 0, 0, 0), (0, 0, 0, 5)])
    state = fusion.commit_monitor(state, moved)
    check(state.averages == [1 << 20, 0] + [1 << 20] * 4 and state.kept_yaw[1] == 5,
          "a START that changes MOUNT_YAW of sensor 1 clears its average alone")
    state = fusion.commit_monitor(state, moved)
    check(state.averages[0] == 1 << 20, "a START with the same mounts keeps the averages")
    check(fusion.yaw_readout(-(1 << 15)) == 0 and fusion.yaw_readout((1 << 15)) == 1 and
          fusion.yaw_readout(1 << 40) == 32767, "R_YAW_ERR rounds half up and saturates")

    # No update below MIN_SPEED or without a prediction
    cfg = Config(2, prior=0, mounts=mounts[:2], min_speed=0)
    sensors = [make_sensor(rng, mount, twist, 0, turn=DEG) for mount in mounts[:2]]
    result, state = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    check(all(not step["updated"] for step in result.monitor.values()),
          "two centreline sensors without a prior: no prediction, averages held")
    cfg = Config(2, prior=1, speed=30 * 1024, mounts=mounts[:2], min_speed=30 * 512 + 512)
    result, state = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    check(all(not step["updated"] for step in result.monitor.values()), "predicted speed below MIN_SPEED: held")

    # A failed pitch-rate pivot does not stop a prediction, whatever the mount height
    for height in (0, 500):
        mounts = [(3500, 0, height, 0), (0, 900, 500, 0), (0, -900, 500, 0)]
        cfg = Config(3, fit3d=1, prior=1, speed=20 * 1024, yaw=2 * 1024, mounts=mounts, min_speed=0)
        sensors = [make_sensor(rng, mount, [20.0, 0.0, 0.1, 2.0, 0.0], 1) for mount in mounts]
        result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
        vertical = {sensor: sensors[sensor]["info"][5][1] != 0 for sensor in range(3)}
        solve = fusion.subset_solve(fusion._fields(cfg), result.contributions, vertical, [1, 2], result.fallback)
        check(solve["failed"] == 0b10000 and solve["predicts"],
              f"MOUNT_Z {height}: the side sensors fail only the pitch pivot, 0b{solve['failed']:05b}, and predict")


def expected_turn(degrees):
    return int(round(math.tan(degrees * DEG) * 65536 / (2 * math.pi)))


def suspect_cases():
    rng = np.random.default_rng(13)
    twist = [30.0, 0.0, 0.0, 0.0, 0.0]

    # Four sensors at one mount leave the yaw rate open in every set, so without a prior A(c, s) is Y_s
    same = [(3500, 0, 500, 0)] * 4
    sensors = [make_sensor(rng, mount, twist, 0) for mount in same]
    cfg = Config(4, mounts=same, alpha=1, thr=100)
    start = [10 << 16, -(50 << 16), 20 << 16, 5 << 16, 0, 0]
    result, state = fusion.fuse_frame(cfg, sensors, fusion.MonitorState(start))
    check(result.suspect == 1 and result.scores == {0: 50 << 16, 1: 20 << 16, 2: 50 << 16, 3: 50 << 16}
          and state.averages == start,
          f"no prediction: scores {[result.scores[c] >> 16 for c in range(4)]}, suspect {result.suspect}, held")
    start = [10 << 16, -(50 << 16), 50 << 16, 5 << 16, 0, 0]
    result, state = fusion.fuse_frame(cfg, sensors, fusion.MonitorState(start))
    check(result.suspect == 0 and len(set(result.scores.values())) == 1,
          f"|Y| of 50 twice: every score {result.scores[0] >> 16}, suspect {result.suspect}")
    start = [5 << 16, -(1 << 31), (1 << 31) - 1, 0, 0, 0]
    result, state = fusion.fuse_frame(cfg, sensors, fusion.MonitorState(start))
    check(result.suspect == 1 and result.scores[1] == (1 << 31) - 1 and result.scores[0] == 1 << 31,
          f"|-2^31| taken as 2^31: suspect {result.suspect}")
    check(result.flagged == [1, 2], f"F holds the read-outs above MONITOR_THR: {result.flagged}")

    # Without a prior and with three sensors every average is held
    mounts = [(3500, 0, 500, 0), (-1000, 0, 500, 0), (1500, 900, 500, 0), (1500, -900, 500, 0)]
    sensors = [make_sensor(rng, mount, twist, 0, turn=(DEG if index == 0 else 0.0))
               for index, mount in enumerate(mounts)]
    start = [7 << 16, -(3 << 16), 1 << 16, 0, 0, 0]
    cfg = Config(3, mounts=mounts[:3], alpha=1)
    result, state = fusion.fuse_frame(cfg, sensors[:3], fusion.MonitorState(start))
    check(result.suspect is None and state.averages == start and result.usable == [0, 1, 2],
          "three usable sensors without a prior: no suspect, every average held")

    # Turns of 0, 2, -1 and 0 degrees at one mount, each against the prior, ALPHA_SHIFT 0
    turns = (0.0, 2.0, -1.0, 0.0)
    sensors_same = [make_sensor(rng, mount, twist, 0, turn=turn * DEG) for mount, turn in zip(same, turns)]
    cfg = Config(4, prior=1, speed=30 * 1024, mounts=same, alpha=0, thr=1000)
    result, state = fusion.fuse_frame(cfg, sensors_same, fusion.new_monitor_state())
    readouts = [fusion.yaw_readout(value) for value in state.averages[:4]]
    expected = [expected_turn(turn) for turn in turns]
    check(result.suspect == 1 and all(abs(got - want) <= 1 for got, want in zip(readouts, expected))
          and all(step["source"] == "prior" for step in result.monitor.values()),
          f"turns of 0, 2, -1 and 0 degrees against the prior: suspect {result.suspect}, read-outs {readouts}, "
          f"expected {expected}")

    # Front turned 1 degree with a rear and a side radar and a prior: every pair leaves one sensor
    cfg = Config(3, prior=1, speed=30 * 1024, mounts=mounts[:3], alpha=1)
    start = [0, -(20 << 16), 0, 0, 0, 0]
    result, state = fusion.fuse_frame(cfg, sensors[:3], fusion.MonitorState(start))
    rear = result.monitor[1]
    own = result.monitor[0]
    check(result.suspect == 0 and rear["source"] == "prior" and rear["members"] == [2] and abs(rear["error"]) <= 2
          and state.averages[1] == fusion.average_step(start[1], rear["error"], 1),
          f"rear predicted from the prior, error {rear['error']}, stepped from its start average")
    check(own["members"] == [1, 2] and own["source"] == "others" and abs(own["error"] - expected_turn(1.0)) <= 2,
          f"A(w, w): the front against the rear and side radars, error {own['error']}")

    # A flagged sensor is left out of every set
    cfg = Config(4, prior=1, speed=30 * 1024, mounts=mounts, alpha=1, thr=120)
    start = [150 << 16, 0, 0, 0, 0, 0]
    result, state = fusion.fuse_frame(cfg, sensors, fusion.MonitorState(start))
    members = [step["members"] for step in result.monitor.values()]
    check(result.flagged == [0] and all(0 not in group for group in members),
          f"F [0]: the front sensor is in no prediction set, {members}")

    # Two sensors with a prior: S is empty for every pair
    cfg = Config(2, prior=1, speed=30 * 1024, mounts=mounts[:2], alpha=2)
    result, state = fusion.fuse_frame(cfg, sensors[:2], fusion.new_monitor_state())
    rear = result.monitor[1]
    check(result.suspect == 0 and rear["members"] == [] and rear["source"] == "prior"
          and result.monitor[0]["members"] == [1] and result.monitor[0]["source"] == "prior",
          f"two sensors: S empty for the rear, the front alone leaves the yaw rate open, suspect {result.suspect}")
    for fit3d, held in ((0, fusion.HELD_2D), (1, 0)):
        _, failed, _ = emf.ldl_solve(fusion.STATES, [emf.ZERO] * fusion.TRIANGLE, [emf.ZERO] * fusion.STATES,
                                     [emf.ZERO] * fusion.STATES, held, False)
        check(failed == 0b11111 & ~held, f"{'3-D' if fit3d else '2-D'}: every pivot of an empty sum fails, "
              f"0b{failed:05b}")

    # One sensor is its own suspect with a score of 0
    cfg = Config(1, prior=1, speed=30 * 1024, mounts=mounts[:1], alpha=0)
    result, state = fusion.fuse_frame(cfg, sensors[:1], fusion.new_monitor_state())
    check(result.suspect == 0 and result.scores == {0: 0} and result.monitor[0]["source"] == "prior"
          and abs(fusion.yaw_readout(state.averages[0]) - expected_turn(1.0)) <= 1,
          f"one sensor: suspect {result.suspect}, read-out {fusion.yaw_readout(state.averages[0])}")


TRUCK_MOUNTS = [(3789, 0, 563, 0), (3482, 819, 512, 8192), (3482, -819, 512, -8192), (-922, 870, 614, 24576),
                (-922, -870, 614, -24576), (-1024, 0, 717, -32768)]


def vote_sensors(rng, fit3d, roles, truth, mover_share=0.1):
    """Sensors of a vote case: roles holds 'c' (confirms), 'k' (keeps only), 'r' (rejects) or 'l' (low-consensus)."""
    truck = [value * mover_share for value in truth]
    sensors = []
    for mount, role in zip(TRUCK_MOUNTS, roles):
        sensor = make_sensor(rng, mount, truck if role in "rl" else truth, fit3d, noise=0.002)
        sensor.update(prior_rejected=role in "rl", prior_confirmed=role == "c", usable=role != "l")
        sensors.append(sensor)
    return sensors


def vote_case(name, roles, expected, fit3d=1, prior=1, twist=(25.0, 0.0, 0.0, 0.0, 0.0), held=None):
    rng = np.random.default_rng(len(roles) * 97 + sum(map(ord, roles)))
    cfg = Config(len(roles), fit3d=fit3d, prior=prior, speed=int(round(twist[0] * 1024)), mounts=TRUCK_MOUNTS)
    sensors = vote_sensors(rng, fit3d, roles, twist)
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    usable = [index for index, role in enumerate(roles) if role != "l"]
    matrix, rhs = fusion.accumulate(result.contributions, expected)
    expected_held = held if held is not None else (0 if fit3d else fusion.HELD_2D)
    left = sum(1 << sensor for sensor in usable if sensor not in expected)
    status = (1 if expected else 0) | (fit3d << 1) | (left << 2) | (len(roles) << 8) | (len(expected) << 12)
    truck = all(roles[index] in "rl" for index in expected)
    target = twist[0] * (0.1 if truck else 1.0)
    error = result.twist[0] / 1024 - target
    check(result.members == expected and result.status_word & 0xFFFF == status and result.held == expected_held
          and result.left_out_mask == left,
          f"{name}: twist from {result.members}, expected {expected}, TWIST_STATUS 0x{result.status_word:08x}, "
          f"O in bits 7:2 0b{left:06b}, held 0b{result.held:05b}")
    check(result.kf_info == [emf.pack(value) for value in matrix]
          and result.kf_infovec == [emf.pack(value) for value in rhs] and result.kf_held == result.held,
          f"{name}: the filter hand-over is the sum over the sensors of the twist")
    check(abs(error) < 0.05, f"{name}: vx {result.twist[0] / 1024:.3f} m/s, {error:+.4f} from the "
          f"{'truck' if truck else 'truth'}")
    check(sorted(result.monitor) == usable, f"{name}: the monitor takes every usable sensor, {sorted(result.monitor)}")
    return result


def prior_vote():
    vote_case("5 confirming vs 1 rejecter", "ccrccc", [0, 1, 3, 4, 5])
    vote_case("2 confirming vs 4 rejecters", "crrrrc", [0, 5])
    vote_case("2 confirming vs 4 rejecters in 2-D", "crrrrc", [0, 5], fit3d=0)
    vote_case("1 confirming vs 5 rejecters", "rrrrrc", [0, 1, 2, 3, 4])
    vote_case("keeper that does not confirm vs 1 rejecter", "kr", [1])
    vote_case("uncounted keeper, 1 confirming vs 3 rejecters", "krrrc", [1, 2, 3])
    vote_case("tie 1-1", "cr", [0])
    vote_case("1 confirming vs 2 rejecters", "crr", [0])
    vote_case("no prior", "kkkkkk", [0, 1, 2, 3, 4, 5], prior=0)
    vote_case("all rejecters", "rrrrrr", [0, 1, 2, 3, 4, 5])
    vote_case("low-consensus rejecter not counted", "crrl", [0])

    # Vertical information only in the sensor left out: vz and pitch rate held
    rng = np.random.default_rng(31)
    cfg = Config(3, fit3d=1, prior=1, speed=25 * 1024, mounts=TRUCK_MOUNTS)
    sensors = [make_sensor(rng, mount, [25.0, 0.0, 0.0, 0.0, 0.0], fit3d) for mount, fit3d in
               zip(TRUCK_MOUNTS[:3], (0, 0, 1))]
    for sensor, rejected in zip(sensors, (False, False, True)):
        sensor.update(prior_rejected=rejected, prior_confirmed=not rejected)
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    check(result.members == [0, 1] and result.held == 0b10100 and (result.status_word >> 16) & 0x1F == 0b10100,
          f"vertical information only in the rejecter: held 0b{result.held:05b}, status 0x{result.status_word:08x}")


def vote_set_and_velocities():
    """S, TWIST_STATUS bits 29:24 and the relabel velocities against float64, where S is O."""
    for name, roles, left, fit3d in (("one rejecter left out", "ccrccc", [2], 1),
                                     ("four rejecters left out in 2-D", "crrrrc", [1, 2, 3, 4], 0),
                                     ("keepers left out", "rrrrrc", [5], 1),
                                     ("five keepers left out by one rejecter", "kkkkkr", [0, 1, 2, 3, 4], 1),
                                     ("low-consensus sensor not in O", "crrl", [1, 2], 1)):
        twist = (25.0, 0.3, 0.1 if fit3d else 0.0, 4.0, 1.0 if fit3d else 0.0)
        rng = np.random.default_rng(len(roles) * 53 + sum(map(ord, roles)))
        cfg = Config(len(roles), fit3d=fit3d, prior=1, speed=25 * 1024, yaw=4 * 1024, mounts=TRUCK_MOUNTS)
        sensors = vote_sensors(rng, fit3d, roles, twist)
        result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
        x = np.array(result.twist) / 1024
        worst = 0.0
        bundle = 0
        for sensor in left:
            mount = TRUCK_MOUNTS[sensor]
            expect = jacobian_float(mount[0] / 1024, mount[1] / 1024, mount[2] / 1024) @ x * 2048
            if not fit3d:
                expect[2] = 0.0
            worst = max(worst, float(np.max(np.abs(np.array(result.relabel_vel[sensor]) - expect))))
            for index, value in enumerate(result.relabel_vel[sensor]):
                bundle |= (value & 0xFFFFF) << (60 * sensor + 20 * index)
        mask = sum(1 << sensor for sensor in left)
        check(result.left_out == left and result.prior_labeled == [] and result.vote_out == left
              and (result.status_word >> 24) & 0x3F == mask and result.vote_mask == mask
              and (result.status_word >> 2) & 0x3F == mask and result.left_out_mask == mask
              and sorted(result.relabel_vel) == left and result.relabel_vel_word == bundle and worst <= 2.0
              and all(result.relabel_against[sensor] == "p" and not result.turned[sensor] for sensor in left)
              and (fit3d or all(result.relabel_vel[sensor][2] == 0 for sensor in left)),
              f"{name}: O {result.left_out}, S {result.vote_out}, TWIST_STATUS 0x{result.status_word:08x}, "
              f"relabel velocities within {worst:.2f} LSB of J x in float64")

    # Without a prior nobody is left out
    rng = np.random.default_rng(77)
    cfg = Config(6, fit3d=1, mounts=TRUCK_MOUNTS)
    sensors = vote_sensors(rng, 1, "kkkkkk", (20.0, 0.0, 0.0, 0.0, 0.0))
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    check(result.left_out == [] and result.vote_out == [] and result.status_word >> 24 == 0
          and (result.status_word >> 2) & 0x3F == 0 and result.relabel_vel_word == 0,
          f"no prior: O and S empty, TWIST_STATUS 0x{result.status_word:08x}")


def float_value(value):
    """A float of the model's format nearest to a float64 value."""
    return emf.fl(int(round(value * 2 ** 24)), -24)


def float_turned(own, predicted, inlier_thr):
    """Turned test in float64, with the relative distance of the closest of its three bounds."""
    w0, w1 = own[0] / 2048, own[1] / 2048
    p0, p1 = predicted[0], predicted[1]
    t = inlier_thr / 512
    d = w0 * p0 + w1 * p1
    c = p0 * w1 - p1 * w0
    a = w0 * w0 + w1 * w1
    b = p0 * p0 + p1 * p1
    e = a - b
    angle_bound = a * b / 32
    magnitude_bound = t * t * (a + b)
    turned = d > 0 and c * c <= angle_bound and e * e <= magnitude_bound
    margins = [abs(d) / math.sqrt(a * b) if a * b > 0 else math.inf,
               abs(c * c - angle_bound) / angle_bound if angle_bound > 0 else math.inf,
               abs(e * e - magnitude_bound) / magnitude_bound if magnitude_bound > 0 else math.inf]
    return turned, min(margins)


def turn_case(speed, angle, delta=0.0, heading=20.0, inlier_thr=0x80, vz=(0.0, 0.0)):
    """Own velocity (2^-11 m/s) and prediction (floats) of a view turned by angle with a magnitude off by delta."""
    predicted = [speed * math.cos(heading * DEG), speed * math.sin(heading * DEG)]
    turn = (heading + angle) * DEG
    own = [int(round((speed + delta) * math.cos(turn) * 2048)), int(round((speed + delta) * math.sin(turn) * 2048)),
           int(round(vz[0] * 2048))]
    floats = [float_value(value) for value in predicted] + [float_value(vz[1])]
    turned, detail = fusion.turned_view(own, floats, inlier_thr)
    expect, margin = float_turned(own, predicted, inlier_thr)
    return turned, expect, margin, detail


def turned_test():
    """The turned test of the relabel set against float64 at its bounds."""
    bound = math.degrees(math.asin(2 ** -2.5))
    t = 0x80 / 512

    # Angle near the bound on each side, either way round, at equal magnitudes
    for angle in (9.8, 10.0, 10.1, 10.25, 10.4, 10.6):
        for sign in (1, -1):
            turned, expect, margin, _ = turn_case(30.0, sign * angle)
            check(turned == (angle < bound) and turned == expect and margin > 1e-6,
                  f"turned test: {sign * angle:+.2f} degrees at 30 m/s {'turned' if turned else 'not turned'}, "
                  f"bound {bound:.3f} degrees, float64 agrees")

    # Magnitudes near the bound, which is t / sqrt(2) for nearly equal magnitudes
    for factor in (0.5, 0.69, 0.72, 1.0, 1.01, 2.0):
        for sign in (1, -1):
            delta = sign * factor * t
            turned, expect, margin, _ = turn_case(20.0, 3.0, delta)
            wanted = factor < 0.7
            check(turned == wanted and turned == expect and (factor <= 1.0 or not turned),
                  f"turned test: magnitudes {delta:+.3f} m/s apart (t {t:.3f}) at 3 degrees "
                  f"{'turned' if turned else 'not turned'}, float64 agrees")
    turned, expect, _, _ = turn_case(20.0, 0.0, 0.3, inlier_thr=0x100)
    check(turned and expect, "turned test: INLIER_THR 0x100 (t 0.5 m/s) takes a magnitude 0.3 m/s off")

    # Zero vectors, the opposite direction and standstill
    zero = [emf.ZERO] * 3
    for own, predicted, name in (((0, 0, 0), [float_value(20.0), float_value(1.0), emf.ZERO], "own velocity zero"),
                                 ((40960, 2048, 0), zero, "prediction zero"),
                                 ((0, 0, 0), zero, "both zero"),
                                 ((0, 0, 2048), [emf.ZERO, emf.ZERO, float_value(1.0)], "vertical only")):
        turned, detail = fusion.turned_view(own, predicted, 0x80)
        check(not turned and detail["d"] == emf.ZERO, f"turned test: {name}, d zero and not turned")
    turned, expect, _, detail = turn_case(20.0, 180.0)
    check(not turned and not expect and emf.lt(detail["d"], emf.ZERO) and detail["angle_ok"]
          and detail["magnitude_ok"], "turned test: the reversed view passes both bounds but d < 0, not turned")
    for speed in (0.05, 0.1):
        turned, expect, margin, _ = turn_case(speed, 3.0)
        check(turned == expect, f"turned test: {speed} m/s, {'turned' if turned else 'not turned'} as float64")
    turned, _, _, _ = turn_case(0.05, 3.0, 1.0)
    check(not turned, "turned test: near standstill, a 1 m/s mover is not a turn")

    # vz of either side plays no part, so the test is the same in 2-D and 3-D
    same = all(turn_case(25.0, angle, vz=vz)[0] == turn_case(25.0, angle)[0]
               for angle in (4.0, 10.0, 10.4) for vz in ((0.8, 0.0), (0.0, -0.6), (1.5, 1.5)))
    check(same, "turned test: vz of the own velocity and of p leaves the outcome unchanged")

    # Random views against float64
    rng = np.random.default_rng(61)
    agree = judged = turned_count = 0
    for _ in range(3000):
        speed = float(rng.uniform(0.0, 45.0))
        angle = float(rng.normal(0.0, 8.0))
        delta = float(rng.normal(0.0, 0.3))
        inlier_thr = int(rng.integers(16, 512))
        turned, expect, margin, _ = turn_case(speed, angle, delta, float(rng.uniform(-180, 180)), inlier_thr)
        if margin <= 1e-6:
            continue
        judged += 1
        agree += turned == expect
        turned_count += turned
    check(agree == judged and judged > 2900 and 500 < turned_count < judged - 500,
          f"turned test: {agree} of {judged} random views as float64, {turned_count} turned")


def low_sensor(best_vel, rejected=False, best_valid=True, missing=False):
    """Fit output of a sensor that is not usable, with its overall best hypothesis."""
    return {"usable": False, "best_valid": best_valid, "best_vel": list(best_vel), "prior_rejected": rejected,
            "missing": missing}


def sensor_prediction(mount, twist, fit3d):
    """J x in float64, m/s, vz zero in 2-D."""
    velocity = jacobian_float(mount[0] / 1024, mount[1] / 1024, mount[2] / 1024) @ np.array(twist)
    if not fit3d:
        velocity[2] = 0.0
    return velocity


def relabel_error(result, sensor, fit3d):
    """Largest difference in LSB of a relabel velocity from J x of the twist words in float64."""
    expect = sensor_prediction(TRUCK_MOUNTS[sensor], np.array(result.twist) / 1024, fit3d) * 2048
    return float(np.max(np.abs(np.array(result.relabel_vel[sensor]) - expect)))


def quantized(velocity):
    return [int(round(value * 2048)) for value in velocity]


def turned_frames():
    """O sensors whose view is turned keep their labels, and trucks and movers do not."""
    for fit3d in (0, 1):
        mode = "3-D" if fit3d else "2-D"

        # A left-out radar whose mount yaw is 6 degrees off at 35 m/s
        rng = np.random.default_rng(71 + fit3d)
        twist = (35.0, 0.0, 0.0, 0.0, 0.0)
        cfg = Config(6, fit3d=fit3d, prior=1, speed=35 * 1024, mounts=TRUCK_MOUNTS)
        sensors = vote_sensors(rng, fit3d, "cccccc", twist)
        sensors[2] = make_sensor(rng, TRUCK_MOUNTS[2], twist, fit3d, turn=6 * DEG, noise=0.002)
        sensors[2].update(prior_rejected=True, prior_confirmed=False)
        result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
        check(result.left_out == [2] and result.turned[2] and result.vote_out == [] and result.vote_mask == 0
              and result.status_word >> 24 == 0 and (result.status_word >> 2) & 0x3F == 0b100
              and result.relabel_vel == {} and result.relabel_vel_word == 0,
              f"{mode}: 6 degrees off at 35 m/s, O {result.left_out}, turned, S {result.vote_out}, "
              f"TWIST_STATUS 0x{result.status_word:08x}")

        # A truck at 0.9 of the car's speed fills the left-out radar
        rng = np.random.default_rng(73 + fit3d)
        sensors = vote_sensors(rng, fit3d, "ccrccc", twist)
        result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
        error = relabel_error(result, 2, fit3d)
        check(result.left_out == [2] and not result.turned[2] and result.vote_out == [2]
              and result.relabel_against == {2: "p"} and (result.status_word >> 24) & 0x3F == 0b100
              and error <= 2.0 and (fit3d or result.relabel_vel[2][2] == 0),
              f"{mode}: truck at 0.9 of 35 m/s, S {result.vote_out} against p within {error:.2f} LSB of float64")

        # Standstill: a mover on the left-out radar is not a turn of a zero prediction
        rng = np.random.default_rng(75 + fit3d)
        still = (0.0, 0.0, 0.0, 0.0, 0.0)
        cfg = Config(6, fit3d=fit3d, prior=1, speed=0, mounts=TRUCK_MOUNTS)
        sensors = vote_sensors(rng, fit3d, "cccccc", still)
        sensors[2] = make_sensor(rng, TRUCK_MOUNTS[2], (1.2, 0.3, 0.0, 0.0, 0.0), fit3d, noise=0.002)
        sensors[2].update(prior_rejected=True, prior_confirmed=False)
        sensors[4] = low_sensor((0, 0, 0))
        result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
        errors = [relabel_error(result, sensor, fit3d) for sensor in (2, 4)]
        check(result.left_out == [2] and result.prior_labeled == [4] and result.vote_out == [2, 4]
              and result.relabel_against == {2: "p", 4: "p"} and not result.turned[2] and not result.turned[4]
              and max(errors) <= 2.0 and all(abs(value) <= 16 for value in result.relabel_vel[2]),
              f"{mode}: standstill, S {result.vote_out} against p, relabel velocities "
              f"{result.relabel_vel}, within {max(errors):.2f} LSB of float64")


def low_consensus_frames():
    """L: sensors labeled against the prior are labeled again against p or w."""
    for fit3d in (0, 1):
        mode = "3-D" if fit3d else "2-D"

        # An 80 % truck radar, low-consensus, with the prior 0.5 m/s off
        rng = np.random.default_rng(81 + fit3d)
        twist = (25.0, 0.0, 0.0, 1.5, 0.0)
        cfg = Config(6, fit3d=fit3d, prior=1, speed=int(round(25.5 * 1024)), yaw=int(1.5 * 1024),
                     mounts=TRUCK_MOUNTS)
        sensors = vote_sensors(rng, fit3d, "cccccc", twist)
        truck = sensor_prediction(TRUCK_MOUNTS[2], twist, fit3d) * 0.1
        sensors[2] = low_sensor(quantized(truck))
        result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
        error = relabel_error(result, 2, fit3d)
        truth = sensor_prediction(TRUCK_MOUNTS[2], twist, fit3d)
        prior = sensor_prediction(TRUCK_MOUNTS[2], (25.5, 0.0, 0.0, 1.5, 0.0), fit3d)
        relabel = np.array(result.relabel_vel[2]) / 2048 if 2 in result.relabel_vel else np.zeros(3)
        check(result.left_out == [] and result.prior_labeled == [2] and result.vote_out == [2]
              and result.relabel_against == {2: "p"} and not result.turned[2] and error <= 2.0
              and float(np.max(np.abs(relabel - truth))) < 0.02 and abs(relabel[0] - prior[0]) > 0.45
              and (result.status_word >> 24) & 0x3F == 0b100,
              f"{mode}: 80 % truck radar low-consensus, prior 0.5 m/s off, S {result.vote_out} against p, "
              f"within {error:.2f} LSB of float64, vx {relabel[0]:.3f} m/s against vp {prior[0]:.3f}")

        # A low-consensus radar 5 degrees misaligned at 30 m/s, whose overall best is its turned static world
        rng = np.random.default_rng(83 + fit3d)
        twist = (30.0, 0.0, 0.0, 0.0, 0.0)
        cfg = Config(6, fit3d=fit3d, prior=1, speed=30 * 1024, mounts=TRUCK_MOUNTS)
        sensors = vote_sensors(rng, fit3d, "cccccc", twist)
        view = sensor_prediction(TRUCK_MOUNTS[3], twist, fit3d)
        c, s = math.cos(5 * DEG), math.sin(5 * DEG)
        best = quantized([c * view[0] - s * view[1], s * view[0] + c * view[1], 0.2 if fit3d else 0.0])
        sensors[3] = low_sensor(best)
        result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
        bundle = sum((value & 0xFFFFF) << (180 + 20 * index) for index, value in enumerate(best))
        check(result.prior_labeled == [3] and result.turned[3] and result.vote_out == [3]
              and result.relabel_against == {3: "w"} and result.relabel_vel[3] == tuple(best)
              and result.relabel_vel_word == bundle and (result.status_word >> 24) & 0x3F == 0b1000,
              f"{mode}: low-consensus radar 5 degrees off at 30 m/s, S {result.vote_out} against w, "
              f"relabel velocity {result.relabel_vel.get(3)} the bundle received {tuple(best)}")

    # Nobody in the twist: L is empty
    rng = np.random.default_rng(85)
    twist = (20.0, 0.0, 0.0, 0.0, 0.0)
    cfg = Config(4, fit3d=1, prior=1, speed=20 * 1024, mounts=TRUCK_MOUNTS)
    sensors = [low_sensor(quantized(sensor_prediction(mount, twist, 1))) for mount in TRUCK_MOUNTS[:4]]
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    check(result.members == [] and result.prior_labeled == [] and result.vote_out == [] and result.turned == {}
          and result.status_word >> 24 == 0, f"no sensor in the twist: L {result.prior_labeled}, S {result.vote_out}")

    # PRIOR_REJECTED, missing and unconfigured sensors are not in L
    sensors = vote_sensors(rng, 1, "cccc", twist)
    truck = quantized(sensor_prediction(TRUCK_MOUNTS[1], twist, 1) * 0.1)
    sensors[1] = low_sensor(truck, rejected=True)
    sensors[2] = low_sensor((0, 0, 0), best_valid=False, missing=True)
    sensors[3] = low_sensor(truck, missing=True)
    sensors += [vote_sensors(rng, 1, "c", twist)[0], low_sensor(truck)]
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    check(result.members == [0] and result.prior_labeled == [] and result.vote_out == [],
          f"PRIOR_REJECTED, missing and sensors past SENSOR_COUNT: L {result.prior_labeled}, S {result.vote_out}")
    sensors[3] = low_sensor(truck)
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    check(result.prior_labeled == [3] and result.vote_out == [3] and result.relabel_against == {3: "p"},
          f"the same frame with sensor 3 not missing: L {result.prior_labeled}, S {result.vote_out}")

    # Without PRIOR_VALID nobody is labeled against vp, and S is empty
    cfg = Config(4, fit3d=1, prior=0, mounts=TRUCK_MOUNTS)
    sensors = vote_sensors(rng, 1, "kkkk", twist)
    sensors[2] = low_sensor(truck)
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    check(result.members == [0, 1, 3] and result.prior_labeled == [] and result.vote_out == []
          and result.status_word >> 24 == 0 and result.relabel_vel_word == 0,
          f"no prior: L {result.prior_labeled}, S {result.vote_out}")


SIDE_MOUNTS = [(1024, 922, 512, 16384), (3789, 0, 563, 0)]


def unconfirmed_reject_frames():
    """L only when the keep group gives the twist or a usable sensor confirms the prior, and O in bits 7:2."""
    for fit3d in (0, 1):
        mode = "3-D" if fit3d else "2-D"

        # A truck alongside at 8 m/s fills side radar 0, and front radar 1 is low-consensus with the prior kept
        rng = np.random.default_rng(91 + fit3d)
        cfg = Config(2, fit3d=fit3d, prior=1, speed=20 * 1024, mounts=SIDE_MOUNTS)
        truck = make_sensor(rng, SIDE_MOUNTS[0], (12.0, 0.0, 0.0, 0.0, 0.0), fit3d, noise=0.002)
        truck.update(prior_rejected=True, prior_confirmed=False)
        movers = low_sensor(quantized(sensor_prediction(SIDE_MOUNTS[1], (2.0, 0.0, 0.0, 0.0, 0.0), fit3d)))
        result, _ = fusion.fuse_frame(cfg, [truck, movers], fusion.new_monitor_state())
        status = result.status_word
        check(result.members == [0] and result.confirms == 0 and result.twist_from_reject
              and result.left_out == [] and result.prior_labeled == [] and result.vote_out == []
              and result.turned == {} and result.relabel_vel == {} and result.relabel_vel_word == 0
              and status & 1 and (status >> 12) & 7 == 1 and (status >> 2) & 0x3F == 0 and status >> 24 == 0
              and abs(result.twist[0] / 1024 - 12.0) < 0.05,
              f"{mode}: truck alongside gives the twist unconfirmed, K {result.confirms}, "
              f"R {len(result.reject_group)}, L {result.prior_labeled}, S {result.vote_out}, "
              f"TWIST_STATUS 0x{status:08x}, vx {result.twist[0] / 1024:.3f} m/s")

        # The same frame with the truck radar keeping the prior: the keep group gives the twist, so L is formed
        truck.update(prior_rejected=False)
        result, _ = fusion.fuse_frame(cfg, [truck, movers], fusion.new_monitor_state())
        check(result.members == [0] and not result.twist_from_reject and result.prior_labeled == [1]
              and result.vote_out == [1] and result.relabel_against == {1: "p"}
              and (result.status_word >> 2) & 0x3F == 0 and (result.status_word >> 24) & 0x3F == 0b10,
              f"{mode}: the same radar in the keep group, L {result.prior_labeled}, S {result.vote_out}, "
              f"TWIST_STATUS 0x{result.status_word:08x}")

    # Roles: c confirms, k keeps only, r rejects, p low-consensus with the prior kept
    truth = (25.0, 0.0, 0.0, 0.0, 0.0)
    for name, roles, members, left, low, from_reject in (
            ("one rejecter and five low-consensus radars", "rppppp", [0], [], [], True),
            ("two rejecters without a confirmer", "rrkp", [0, 1], [2], [], True),
            ("keep group without a confirmer", "kp", [0], [], [1], False),
            ("keep group at the tie R = 2 K", "crrp", [0], [1, 2], [3], False),
            ("keep group with two confirmers", "ccrp", [0, 1], [2], [3], False),
            ("reject group outvoting one confirmer", "crrrp", [1, 2, 3], [0], [4], True),
            ("reject group outvoting one confirmer in 2-D", "pcrrrk", [2, 3, 4], [1, 5], [0], True)):
        fit3d = 0 if "2-D" in name else 1
        rng = np.random.default_rng(len(roles) * 89 + sum(map(ord, roles)))
        cfg = Config(len(roles), fit3d=fit3d, prior=1, speed=25 * 1024, mounts=TRUCK_MOUNTS)
        sensors = vote_sensors(rng, fit3d, roles, truth)
        for sensor, role in enumerate(roles):
            if role == "p":
                sensors[sensor] = low_sensor(quantized(sensor_prediction(TRUCK_MOUNTS[sensor], truth, fit3d) * 0.5))
        result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
        chosen = sorted(set(left) | set(low))
        left_mask = sum(1 << sensor for sensor in left)
        chosen_mask = sum(1 << sensor for sensor in chosen)
        check(result.members == members and result.twist_from_reject == from_reject
              and result.left_out == left and result.prior_labeled == low and result.vote_out == chosen
              and all(result.relabel_against[sensor] == "p" for sensor in chosen)
              and (result.status_word >> 2) & 0x3F == left_mask and result.left_out_mask == left_mask
              and (result.status_word >> 24) & 0x3F == chosen_mask,
              f"{name}: K {result.confirms}, R {len(result.reject_group)}, twist from {result.members}, "
              f"O {result.left_out}, L {result.prior_labeled}, S {result.vote_out}, "
              f"TWIST_STATUS 0x{result.status_word:08x}")


def sector_sensor(mount, heading, twist, fit3d, weight=2e4, elevation=0.0):
    """Refiner output of a narrow sector: information along its boresight only, as a held lateral state leaves it."""
    x, y, z = (value / 1024 for value in mount[:3])
    velocity = jacobian_float(x, y, z) @ np.array(twist)
    if not fit3d:
        velocity[2] = 0.0
    raw = [int(round(value * 2048)) for value in velocity]
    level = math.cos(elevation * DEG)
    u = np.array([math.cos(heading * DEG) * level, math.sin(heading * DEG) * level, math.sin(elevation * DEG)])
    info = weight * np.outer(u, u)
    tri = [emf.fl(int(round(info[i, j] * 2 ** 20)), -20) for i, j in ((0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2))]
    vel = [emf.fl(value, -11) for value in raw]
    infovec = [fusion._sum(emf.fmul(fusion.info_at(tri, row, col), vel[col]) for col in range(3)) for row in range(3)]
    return {"usable": True, "vel": raw, "info": tri, "infovec": infovec}


def float_dependence(result):
    """C and E by the rule in float64 from the solve's A and F, with the smallest distance of a share to 2^-4."""
    matrix = np.array([[emf.to_float(result.matrix[fusion.tri(i, j)]) for j in range(5)] for i in range(5)])
    active = [k for k in range(5) if not ((result.held | result.failed) >> k) & 1]
    coupled = kept = 0
    margin = math.inf
    for rate in (3, 4):
        if not (result.failed >> rate) & 1 or matrix[rate, rate] <= 0.0 or not active:
            continue
        inverse = np.linalg.inv(matrix[np.ix_(active, active)])
        z = inverse @ matrix[active, rate]
        for position, state in enumerate(active):
            share = z[position] ** 2 * matrix[state, state] / matrix[rate, rate]
            margin = min(margin, abs(math.log2(max(share, 1e-300)) + 4.0))
            if share > 1.0 / 16:
                if state in (1, 2, 4):
                    coupled |= 1 << state
                else:
                    kept |= 1 << state
    return coupled, kept, margin


def dependence_case(name, mounts, headings, twist, fit3d=0, prior=0, expect=(0, 0, 0)):
    """Frame of narrow sectors (heading None for a full-rank sensor); expect is (F, C, E)."""
    rng = np.random.default_rng(sum(map(ord, name)))
    cfg = Config(len(mounts), fit3d=fit3d, prior=prior, speed=int(round(twist[0] * 1024)),
                 yaw=int(round(twist[3] * 1024)), mounts=mounts)
    sensors = [make_sensor(rng, mount, twist, fit3d) if heading is None else
               sector_sensor(mount, heading, twist, fit3d) for mount, heading in zip(mounts, headings)]
    result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
    fallback = fusion.fallback_twist(fusion._fields(cfg))
    x, failed, inverse = emf.ldl_solve(5, result.matrix, result.rhs, fallback, result.held, True)
    coupled = result.coupled
    kept_value = all(result.x[k] == x[k] for k in range(5) if not (coupled >> k) & 1)
    cov_rows = all(result.inverse[fusion.tri(i, j)] == (emf.ZERO if (coupled >> i) & 1 or (coupled >> j) & 1
                                                        else inverse[fusion.tri(i, j)])
                   for i in range(5) for j in range(i, 5))
    held_zero = all(result.twist[k] == 0 for k in range(5) if (coupled >> k) & 1)
    shown = result.failed | coupled | (result.held if fit3d else 0)
    status = (result.status_word >> 16) & 0x3F
    check((result.failed, coupled, result.kept) == expect and kept_value and cov_rows and held_zero
          and status == shown | ((1 if result.kept else 0) << 5) and result.degenerate == bool(shown)
          and result.kf_failed == failed and result.kf_held == result.held,
          f"{name}: F 0b{result.failed:05b}, C 0b{coupled:05b}, E 0b{result.kept:05b} (expected "
          f"{' '.join(f'0b{value:05b}' for value in expect)}), twist {[value / 1024 for value in result.twist]}, "
          f"TWIST_STATUS 0x{result.status_word:08x}")
    if not prior:
        float_coupled, float_kept, margin = float_dependence(result)
        check(margin < 0.05 or (float_coupled, float_kept) == (coupled, result.kept),
              f"{name}: C and E as the float64 rule gives them (shares {margin:.2f} octaves from 2^-4 at least)")
    return result


def dependence():
    front, corner, rear_corner = (3789, 0, 563, 0), (3482, 819, 512, 8192), (-922, 870, 614, 24576)
    curve = (20.0, 0.0, 0.0, 5.0, 0.0)
    result = dependence_case("two narrow sectors in a curve", [front, corner], [0.0, 45.0], curve,
                             expect=(0b01000, 0b00010, 0))
    check(abs(result.twist[0] / 1024 - 20.0) < 0.01 and result.twist[1] == 0 and result.twist[3] == 0,
          f"two narrow sectors: vx {result.twist[0] / 1024:.4f} from the front radar alone, vy held at 0")
    dependence_case("two narrow sectors in a curve in 3-D", [front, corner], [0.0, 45.0], curve, fit3d=1,
                    expect=(0b01000, 0b00010, 0))
    result = dependence_case("two narrow sectors with a prior", [front, corner], [0.0, 45.0], curve, prior=1,
                             expect=(0b01000, 0, 0))
    check(result.twist[3] == 5 * 1024 and abs(result.twist[1] / 1024) < 0.01,
          f"with a prior: yaw rate at PRIOR_YAW, vy {result.twist[1] / 1024:.4f} solved against it")
    result = dependence_case("two narrow left corners", [corner, rear_corner], [45.0, 135.0], curve,
                             expect=(0b01000, 0b00010, 0b00001))
    check(result.twist[0] != 0 and (result.status_word >> 21) & 1,
          f"two narrow left corners: vx keeps its solved value {result.twist[0] / 1024:.4f}, bit 21 set")
    dependence_case("one narrow front sector 1 degree off the axis", [front], [1.0], curve,
                    expect=(0b01010, 0, 0b00001))
    dependence_case("one wide front radar in a curve", [front], [None], curve, expect=(0b01000, 0b00010, 0))
    result = dependence_case("sensor at the origin, no yaw-rate information", [(0, 0, 500, 0)], [None],
                             (15.0, 0.5, 0.0, 3.0, 0.0), expect=(0b01000, 0, 0))
    check(result.matrix[fusion.tri(3, 3)] == emf.ZERO, "sensor at the origin: A[3][3] is zero, so nothing depends")
    dependence_case("one 3-D front radar, yaw and pitch rates failed", [front], [None], (20.0, 0.0, 0.2, 5.0, 1.0),
                    fit3d=1, expect=(0b11000, 0b00110, 0))
    dependence_case("six radars", [mount for mount in TRUCK_MOUNTS], [None] * 6, curve, expect=(0, 0, 0))

    # Random layouts of narrow and wide sensors against the float64 rule
    rng = np.random.default_rng(41)
    acted = 0
    agree = 0
    cases = 60
    for trial in range(cases):
        count = int(rng.integers(1, 4))
        fit3d = int(rng.integers(0, 2))
        mounts = [(int(rng.integers(-1500, 4000)), int(rng.integers(-1000, 1000)), int(rng.integers(300, 900)), 0)
                  for _ in range(count)]
        headings = [None if rng.random() < 0.3 else float(rng.uniform(-180.0, 180.0)) for _ in range(count)]
        twist = (float(rng.uniform(5, 30)), float(rng.uniform(-0.5, 0.5)), 0.2 * fit3d, float(rng.uniform(-8, 8)),
                 1.0 * fit3d)
        cfg = Config(count, fit3d=fit3d, mounts=mounts)
        sensors = [make_sensor(rng, mount, twist, fit3d) if heading is None else
                   sector_sensor(mount, heading, twist, fit3d, elevation=float(rng.uniform(-3, 3)) * fit3d)
                   for mount, heading in zip(mounts, headings)]
        result, _ = fusion.fuse_frame(cfg, sensors, fusion.new_monitor_state())
        float_coupled, float_kept, margin = float_dependence(result)
        acted += bool(result.coupled | result.kept)
        agree += margin < 0.05 or (float_coupled, float_kept) == (result.coupled, result.kept)
    check(agree == cases and acted >= 10, f"random layouts: C and E as float64 in {agree} of {cases}, "
          f"the rule acts in {acted}")


def main():
    print("fusion self test", flush=True)
    for seed in range(1, 7):
        good_geometry(seed, seed % 2)
    failing_pivots()
    no_usable()
    monitor()
    suspect_cases()
    prior_vote()
    vote_set_and_velocities()
    turned_test()
    turned_frames()
    low_consensus_frames()
    unconfirmed_reject_frames()
    dependence()
    print(f"{'PASSED' if not failures else 'FAILED'}: {len(failures)} failures", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
