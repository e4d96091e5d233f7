# Mount calibration step in float64

import math
from dataclasses import dataclass

import numpy as np

BAM = 65536.0 / (2.0 * math.pi)
DEG = math.pi / 180.0
SENSORS = 6


@dataclass
class Settings:
    """Calibration settings in SI units (angles in radians, speeds in m/s)."""
    sigma_c: float = 0.05
    gate: float = 8.0 * DEG
    ridge: float = 1.0 / (5.0 * DEG) ** 2
    variance: float = (0.03 * DEG) ** 2
    forget_shift: int = 9
    step: int = 2
    limit: int = 910
    lateral_limit: float = 0.5
    min_speed: float = 5.0
    correct: bool = True


class SensorState:
    """Information form of one radar's mount error, angles in radians and c in binary angles."""

    def __init__(self):
        self.info = np.zeros((3, 3))
        self.vector = np.zeros(3)
        self.estimate = np.zeros(3)
        self.correction = np.zeros(3, dtype=np.int64)
        self.observed = np.zeros(3, dtype=bool)
        self.limited = False
        self.gated = False
        self.updates = 0
        self.rejections = 0

    def copy(self):
        other = SensorState()
        other.info = self.info.copy()
        other.vector = self.vector.copy()
        other.estimate = self.estimate.copy()
        other.correction = self.correction.copy()
        other.observed = self.observed.copy()
        other.limited = self.limited
        other.gated = self.gated
        other.updates = self.updates
        other.rejections = self.rejections
        return other


def new_state(count=SENSORS):
    return [SensorState() for _ in range(count)]


def cross_matrix(vector):
    x, y, z = vector
    return np.array([[0.0, -z, y], [z, 0.0, -x], [-y, x, 0.0]])


def axes(yaw, pitch, roll):
    """G of a mount in use: yaw axis, pitch axis after yaw, boresight (radians in)."""
    cy, sy = math.cos(yaw), math.sin(yaw)
    cp, sp = math.cos(pitch), math.sin(pitch)
    return np.array([[0.0, -sy, cy * cp],
                     [0.0, cy, sy * cp],
                     [1.0, 0.0, -sp]])


def weight(info, sigma_c):
    """I scaled down so that no diagonal entry exceeds 1 / sigma_c^2."""
    cap = 1.0 / sigma_c ** 2
    largest = max(float(np.max(np.diag(info))), 0.0)
    if largest <= cap:
        return info.copy()
    return info * (cap / largest)


def rows_used(item):
    """Rows of the residual that the step takes: all three, or the horizontal two."""
    if item["source"] == "prior" or not item["fit3d"] or not item["sensor3d"]:
        return [0, 1]
    return [0, 1, 2]


def step_sensor(state, item, settings):
    """One step of one radar. item holds measured (m), info (3 x 3), predicted (p), source, fit3d,
    sensor3d, angles (mount yaw, pitch, roll in use, radians) and applied (c was in force)."""
    state = state.copy()
    state.gated = False
    rows = rows_used(item)
    predicted = np.asarray(item["predicted"], dtype=float)
    measured = np.asarray(item["measured"], dtype=float)
    jacobian = cross_matrix(predicted) @ axes(*item["angles"])
    w = weight(np.asarray(item["info"], dtype=float), settings.sigma_c)
    used = np.ix_(rows, rows)
    h = jacobian[rows]
    w = w[used]

    # Residual referred to the configured mount
    applied = state.correction / BAM if item["applied"] else np.zeros(3)
    z = (measured - predicted)[rows] + h @ applied

    # Gate in angle
    misfit = np.linalg.norm(z - h @ state.estimate)
    if misfit > settings.gate * np.linalg.norm(predicted[rows]):
        state.gated = True
        state.rejections += 1
        return state, {"updated": False, "gated": True}

    # Forgetting and new information
    keep = 1.0 - 2.0 ** -settings.forget_shift
    state.info = keep * state.info + h.T @ w @ h
    state.vector = keep * state.vector + h.T @ w @ z

    # Ridge solve for the change
    ridged = state.info + settings.ridge * np.eye(3)
    inverse = np.linalg.inv(ridged)
    change = inverse @ (state.vector - state.info @ state.estimate)
    state.estimate = state.estimate + change
    state.observed = np.diag(inverse) < settings.variance
    state.updates += 1

    # Correction toward the estimate
    state.limited = False
    if settings.correct:
        target = np.round(state.estimate * BAM).astype(np.int64)
        move = np.clip(target - state.correction, -settings.step, settings.step)
        moved = np.where(state.observed, state.correction + move, state.correction)
        clamped = np.clip(moved, -settings.limit, settings.limit)
        state.limited = bool(np.any(clamped != moved))
        state.correction = clamped
    return state, {"updated": True, "gated": False, "variance": np.diag(inverse)}


def eligible(item, settings):
    """Whether a usable radar steps in this frame."""
    if item["source"] not in ("others", "prior"):
        return False
    if item["source"] == "prior" and item["prior_lateral"] >= settings.lateral_limit:
        return False
    return float(np.hypot(*item["predicted"][:2])) > settings.min_speed


def step(states, items, settings):
    """Step of one frame: items maps each usable radar to its hand-over. Returns new states and events."""
    states = [state.copy() for state in states]
    events = {}
    for sensor, item in items.items():
        if not eligible(item, settings):
            continue
        states[sensor], events[sensor] = step_sensor(states[sensor], item, settings)
    return states, events
