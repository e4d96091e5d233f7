# Mount calibration step in float64

import math
from dataclasses import dataclass

import numpy as np

RAD = 2.0 * math.pi / 65536.0
DEG = math.pi / 180.0
SENSORS = 6
KIND_NONE = 0
KIND_SENSORS = 1
KIND_PRIOR = 2


def s16(word):
    """Value of an S16 register word: M (bits 15:0) times 2^E (bits 23:16), both signed."""
    mantissa = word & 0xFFFF
    exponent = (word >> 16) & 0xFF
    mantissa -= 0x10000 if mantissa & 0x8000 else 0
    exponent -= 0x100 if exponent & 0x80 else 0
    return math.ldexp(mantissa, exponent)


@dataclass
class Settings:
    """Step settings of one frame in SI units (angles in radians, speeds in m/s)."""
    sigma: float = 0.05
    gate: float = 5.0 * DEG
    eps: float = 128.0
    var_thr: float = 2.0 ** -19
    forget: int = 8
    step: int = 4
    limit: int = 910
    alat: float = 0.5
    min_speed: float = 5.0
    fit3d: bool = True
    sensor_count: int = 6
    prior_valid: bool = False
    prior_speed: float = 0.0
    prior_yaw: float = 0.0
    correct: bool = True

    @classmethod
    def from_config(cls, cfg):
        """Settings of a registers.Config of the frame's active copy."""
        return cls(
            sigma=s16(cfg.cal_sigma),
            gate=(cfg.cal_gate & 0xFFFF) * RAD,
            eps=s16(cfg.cal_eps),
            var_thr=s16(cfg.cal_var_thr),
            forget=cfg.forget,
            step=cfg.cal_step & 0xFFFF,
            limit=(cfg.cal_step >> 16) & 0x7FFF,
            alat=(cfg.cal_alat & 0xFFFF) / 1024.0,
            min_speed=cfg.min_speed / 512.0,
            fit3d=bool(cfg.fit3d),
            sensor_count=cfg.sensor_count,
            prior_valid=bool(cfg.prior_valid),
            prior_speed=cfg.prior_speed / 1024.0,
            prior_yaw=cfg.prior_yaw / 1024.0,
            correct=bool(cfg.cal_en and cfg.corr_en),
        )

    def prior_refused(self):
        return self.prior_valid and abs(self.prior_speed * self.prior_yaw * DEG) >= self.alat


class SensorState:
    """Information form of one radar's mount error: angles in radians, c in binary angles."""

    def __init__(self):
        self.info = np.zeros((3, 3))
        self.vector = np.zeros(3)
        self.estimate = np.zeros(3)
        self.correction = np.zeros(3, dtype=np.int64)
        self.observed = np.zeros(3, dtype=bool)
        self.variance = np.zeros(3)
        self.limit = False
        self.updates = 0
        self.rejects = 0

    def copy(self):
        other = SensorState()
        for name, value in self.__dict__.items():
            setattr(other, name, value.copy() if isinstance(value, np.ndarray) else value)
        return other


def new_state(count=SENSORS):
    return [SensorState() for _ in range(count)]


def axes(geometry):
    """G of the mount in use: yaw axis, pitch axis after yaw, boresight."""
    cy, sy, boresight = geometry
    return np.column_stack([(0.0, 0.0, 1.0), (-sy, cy, 0.0), boresight])


def cross_matrix(vector):
    x, y, z = vector
    return np.array([[0.0, -z, y], [z, 0.0, -x], [-y, x, 0.0]])


def candidate(item, settings):
    """Whether a sensor is updated or gated in this frame."""
    if not item["usable"] or item["kind"] == KIND_NONE:
        return False
    if item["kind"] == KIND_PRIOR and settings.prior_refused():
        return False
    p = item["predicted"]
    return p[0] * p[0] + p[1] * p[1] > settings.min_speed ** 2


def rows_of(item, settings):
    if item["kind"] == KIND_SENSORS and settings.fit3d and item["vertical"] and item["info"][2, 2] != 0.0:
        return [0, 1, 2]
    return [0, 1]


def weight(info, rows, sigma):
    """I on the used rows, scaled down so that no diagonal entry exceeds 1 / sigma^2."""
    used = info[np.ix_(rows, rows)]
    largest = float(np.max(np.diag(used)))
    cap = 1.0 / sigma ** 2 if sigma > 0.0 else math.inf
    return used * (cap / largest) if largest > cap else used.copy()


def correct(state, settings):
    """c toward the estimate on observed axes, and the LIMIT flag."""
    if not settings.correct:
        state.limit = False
        return
    target = (np.sign(state.estimate) * np.floor(np.abs(state.estimate) / RAD + 0.5)).astype(np.int64)
    target = np.clip(target, -settings.limit, settings.limit)
    change = np.clip(target - state.correction, -settings.step, settings.step)
    state.correction = np.where(state.observed, state.correction + change, state.correction)
    beyond = np.abs(state.estimate) - settings.limit * RAD
    far = state.observed & (beyond > 0.0) & (beyond * beyond > 16.0 * state.variance)
    state.limit = bool(np.any(far) or np.any(np.abs(state.correction) > settings.limit))


def update(state, item, used, settings):
    """One step of one candidate sensor; returns (state, 'updated' or 'gated')."""
    state = state.copy()
    rows = rows_of(item, settings)
    p = np.asarray(item["predicted"], dtype=float)
    h = (cross_matrix(p) @ axes(item["geometry"]))[rows]
    w = weight(item["info"], rows, settings.sigma)

    # Residual against the configured mount
    z = (np.asarray(item["measured"], dtype=float) - p)[rows] + h @ used

    # Gate in angle
    misfit = z - h @ state.estimate
    if misfit @ misfit > settings.gate ** 2 * (p[rows] @ p[rows]):
        state.rejects += 1
        return state, "gated"

    absorb(state, h.T @ w @ h, h.T @ w @ z, settings)
    return state, "updated"


def absorb(state, information, vector, settings):
    """Forgetting, the new information, the ridge solve, the observed test and the correction."""
    keep = 1.0 - 2.0 ** -settings.forget if settings.forget else 1.0
    state.info = keep * state.info + information
    state.vector = keep * state.vector + vector

    # Ridge solve anchored at the correction
    anchor = state.correction * RAD
    inverse = np.linalg.inv(state.info + settings.eps * np.eye(3))
    rhs = state.vector - state.info @ state.estimate + settings.eps * (anchor - state.estimate)
    state.estimate = state.estimate + inverse @ rhs

    # Observed axes from the data variance and the anchor share
    state.variance = np.diag(inverse @ state.info @ inverse)
    share = settings.eps * np.diag(inverse)
    state.observed = (state.variance < settings.var_thr) & (share <= 1.0 / 16.0)
    state.updates += 1
    correct(state, settings)


def step(states, items, settings, applied):
    """Step of one frame.

    items holds per configured sensor a dict with usable, measured (m/s),
    info (3 x 3), predicted (m/s), kind, vertical and geometry ((cy, sy, b)),
    or None. applied holds per sensor the correction in use (binary angles),
    None when the frame applied none. Returns the new states and the outcome
    of each sensor ('updated', 'gated' or None).
    """
    states = [state.copy() for state in states]
    outcomes = [None] * len(states)
    for sensor in range(min(settings.sensor_count, len(states))):
        item = items[sensor] if sensor < len(items) else None
        if item is None or not candidate(item, settings):
            continue
        used = np.zeros(3) if applied is None else np.asarray(applied[sensor], dtype=float) * RAD
        states[sensor], outcomes[sensor] = update(states[sensor], item, used, settings)
    return states, outcomes
