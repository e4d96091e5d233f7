# Refiner model

"""Three-pass weighted least-squares refinement of one sensor.

refine_sensor(entries, count, cfg, sensor, run, three_d, winner, fallback)
returns a RefinerResult.

Arguments:

* entries: the store entries of the list in input order, each a tuple
  (ux, uy, uz, doppler, weight, accepted) with Q1.17 cosines, the record
  Doppler in 2^-9 m/s, the SNR weight and the accepted bit. A dict with keys
  'u', 'doppler' and 'weight' (accepted when the weight is not 0) is taken too.
* count: COUNT of the list. Entries at or above it are ignored.
* cfg: a registers.Config (or a register dict). The refiner reads T, HUBER,
  NOISE_VAR, MIN_INLIERS, UNFOLD and VUNAMB of the sensor.
* sensor: the sensor index, for the wrap constants.
* run: hyp_ref_run. When false every output is zero.
* three_d: the effective mode (hyp_ref_3d), m = 3 when true, else 2.
* winner, fallback: three ints in 2^-11 m/s (hyp_ref_vel, and the fallback of
  the states: hyp_ref_fallback when PRIOR_VALID is set, else the winner's vx
  and vy with vz 0).

RefinerResult fields, all zero for a sensor that is not run:

* vel: v of pass 3, three ints in 2^-11 m/s (vz 0 in 2-D).
* flags_added: DEGENERATE (0x01) when a pivot failed in any pass,
  LOW_CONSENSUS (0x04) when pass 3 found fewer than MIN_INLIERS inliers.
* inliers: n of pass 3. var: V. fixed: held states after pass 3 (bit 0 vx,
  bit 1 vy, bit 2 vz, never bit 2 in 2-D).
* cov_words: six 32-bit words xx, xy, xz, yy, yz, zz (tofix(C, -24, 32) as
  unsigned). cov: the same as signed ints.
* info: six float tuples, infovec: three float tuples (see emf.py), and
  info_words, infovec_words: the same packed to 41 bits. unrounded_vel: the
  three float tuples y that infovec multiplies, the unrounded pass-3 result of an
  active state and fl(v, -11) of a held one.
* refined, usable: booleans.
* passes: one PassTrail per pass with the accumulators N (dict (j, l) ->
  int), g (list), S, n, the solve inputs (matrix, rhs, fallback as float
  tuples, held mask) and outputs (x, failed mask, inverse) and the estimates
  before and after. N, g, S, n, x and failed of pass p are also reachable as
  result.N[p - 1] and so on.
"""

import numpy as np

from . import emf
from .fixed import sat
from .registers import HUBER, NOISE_VAR, Config

FLAG_DEGENERATE = 0x01
FLAG_LOW_CONSENSUS = 0x04
VEL_BITS = 20
STEP_BITS = 21
COV_FRACTION = -24
VAR_MAX = (1 << 32) - 1
PASSES = 3
FINE_BITS = 2
GRADIENT_BITS = 2
INFO_ORDER = ((0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2))


def huber_table():
    """HW[j] for j = 0 to 63, in 1/256."""
    return [256 if j <= 16 else (8192 + j) // (2 * j) for j in range(64)]


HW = np.array(huber_table(), dtype=np.int64)


def huber_scale(huber):
    """KH = floor(2^24 / max(1, HUBER))."""
    return (1 << 24) // max(1, huber)


def huber_index(a, kh):
    """j = min(63, floor(a KH / 2^22)), the residual in sixteenths of the knee."""
    return np.minimum(63, (a * kh) >> 22)


class PassTrail:
    def __init__(self, number):
        self.number = number
        self.start = None
        self.held_in = 0
        self.N = {}
        self.g = []
        self.S = 0
        self.n = 0
        self.inlier_index = []
        self.q = []
        self.matrix = []
        self.rhs = []
        self.fallback = []
        self.floor = emf.ZERO
        self.x = []
        self.failed = 0
        self.inverse = []
        self.end = None

    def __repr__(self):
        return (f"PassTrail({self.number}: start={self.start} n={self.n} S={self.S} "
                f"failed={self.failed} end={self.end})")


class RefinerResult:
    def __init__(self, sensor, m):
        self.sensor = sensor
        self.m = m
        self.refined = False
        self.usable = False
        self.vel = (0, 0, 0)
        self.flags_added = 0
        self.inliers = 0
        self.var = 0
        self.fixed = 0
        self.cov = [0] * 6
        self.cov_words = [0] * 6
        self.info = [emf.ZERO] * 6
        self.infovec = [emf.ZERO] * 3
        self.unrounded_vel = [emf.ZERO] * 3
        self.sv = emf.ZERO
        self.projected = {}
        self.passes = []

    @property
    def info_words(self):
        return [emf.pack(value) for value in self.info]

    @property
    def infovec_words(self):
        return [emf.pack(value) for value in self.infovec]

    def _per_pass(self, name):
        return [getattr(trail, name) for trail in self.passes]

    N = property(lambda self: self._per_pass("N"))
    g = property(lambda self: self._per_pass("g"))
    S = property(lambda self: self._per_pass("S"))
    n = property(lambda self: self._per_pass("n"))
    x = property(lambda self: self._per_pass("x"))
    failed = property(lambda self: self._per_pass("failed"))

    def __repr__(self):
        return (f"RefinerResult(sensor={self.sensor} refined={self.refined} usable={self.usable} "
                f"vel={self.vel} n={self.inliers} var={self.var} fixed={self.fixed} "
                f"flags=0x{self.flags_added:02x})")


def _columns(entries, count):
    """Accepted entries below count as int64 arrays and their indices."""
    rows = []
    for index, entry in enumerate(entries[:count]):
        if isinstance(entry, dict):
            ux, uy, uz = entry["u"]
            doppler = entry["doppler"]
            weight = entry["weight"]
            accepted = entry.get("accepted", weight > 0)
        else:
            ux, uy, uz, doppler, weight, accepted = entry
        if accepted:
            rows.append((ux, uy, uz, doppler, weight, index))
    table = np.array(rows, dtype=np.int64).reshape(-1, 6)
    return table[:, 0:3], table[:, 3], table[:, 4], table[:, 5]


def _rnd(values, shift):
    return (values + (1 << (shift - 1))) >> shift


def _mul17(a, b):
    return np.clip(_rnd(a * b, 17), -(1 << 17), (1 << 17) - 1)


def _accumulate(trail, u, d, w, index, estimate, m, cfg_fields, period):
    """Scan of one pass against the estimate of the pass before."""
    t4 = 4 * cfg_fields["t"]
    p = u[:, 0] * estimate[0] + u[:, 1] * estimate[1] + u[:, 2] * estimate[2]
    r = 4 * d + _rnd(p, 17)
    r_fine = (4 * d << FINE_BITS) + _rnd(p, 17 - FINE_BITS)
    if cfg_fields["unfold"]:
        wraps = (r + period // 2) // period
        r_w = r - wraps * period
        r_fine = r_fine - (wraps * period << FINE_BITS)
        k = -wraps
        inlier = (np.abs(r_w) <= t4) & (k >= -7) & (k <= 7)
    else:
        r_w = r
        inlier = np.abs(r_w) <= t4

    u = u[inlier]
    r_w = r_w[inlier]
    r_fine = r_fine[inlier]
    a = np.abs(r_w)
    if trail.number == 1:
        h = np.full(a.shape, 256, dtype=np.int64)
    else:
        h = HW[huber_index(a, huber_scale(cfg_fields["huber"]))]
    q = w[inlier] * h

    for row in range(m):
        for col in range(row, m):
            trail.N[(row, col)] = int(np.sum(q * _mul17(u[:, row], u[:, col])))
    trail.g = [int(np.sum(q * _rnd(u[:, row] * r_fine, 14 + FINE_BITS - GRADIENT_BITS))) for row in range(m)]
    trail.S = int(np.sum(_rnd(q * a * a, 12)))
    trail.n = int(np.count_nonzero(inlier))
    trail.inlier_index = [int(i) for i in index[inlier]]
    trail.q = [int(value) for value in q]


def config_fields(cfg, sensor):
    """Registers the refiner reads, as plain ints."""
    cfg = cfg if isinstance(cfg, Config) else Config(cfg)
    return {
        "t": cfg.t,
        "huber": cfg.regs[HUBER],
        "noise_var": cfg.regs[NOISE_VAR],
        "min_inliers": cfg.min_inliers,
        "unfold": cfg.unfold,
        "period": 8 * cfg.vunamb[sensor],
    }


def refine_sensor(entries, count, cfg, sensor, run, three_d, winner, fallback):
    """Refinement of one sensor, see the module docstring."""
    fields = config_fields(cfg, sensor)
    m = 3 if three_d else 2
    result = RefinerResult(sensor, m)
    if not run:
        return result
    result.refined = True

    u, d, w, index = _columns(entries, count)
    period = fields["period"]
    estimate = [int(winner[0]), int(winner[1]), int(winner[2]) if m == 3 else 0]
    fb = [int(fallback[0]), int(fallback[1]), int(fallback[2]) if m == 3 else 0]
    held = 0
    degenerate = False

    for number in range(1, PASSES + 1):
        trail = PassTrail(number)
        trail.start = tuple(estimate)
        trail.held_in = held
        _accumulate(trail, u, d, w, index, estimate, m, fields, period)

        # Solve for the correction
        matrix = [emf.ZERO] * 15
        for (row, col), value in trail.N.items():
            matrix[emf.upper_index(row, col)] = emf.fl(value, -17)
        rhs = [emf.fl(-(value >> GRADIENT_BITS), -14) for value in trail.g] + [emf.ZERO] * (5 - m)
        correction_fallback = [emf.fl(fb[j] - estimate[j], -11) for j in range(m)] + [emf.ZERO] * (5 - m)
        trace = trail.N[(0, 0)] + trail.N[(1, 1)] + (trail.N[(2, 2)] if m == 3 else 0)
        floor = emf.fl(trace, -27)
        x, failed, inverse = emf.ldl_solve(m, matrix, rhs, correction_fallback, held, number == PASSES,
                                           floor=floor)
        trail.matrix, trail.rhs, trail.fallback, trail.floor = matrix, rhs, correction_fallback, floor
        trail.x, trail.failed, trail.inverse = x, failed, inverse

        # Next estimate
        held |= failed
        degenerate |= failed != 0
        following = list(estimate)
        for j in range(m):
            if (held >> j) & 1:
                following[j] = fb[j]
            else:
                following[j] = sat(estimate[j] + emf.tofix(x[j], -11, STEP_BITS), VEL_BITS)
        estimate = following
        trail.end = tuple(estimate)
        result.passes.append(trail)

    last = result.passes[-1]
    n = last.n
    low = n < fields["min_inliers"]
    result.vel = tuple(estimate)
    result.inliers = n
    result.fixed = held
    result.flags_added = (FLAG_DEGENERATE if degenerate else 0) | (FLAG_LOW_CONSENSUS if low else 0)
    result.usable = not low

    # Variance
    quotient = last.S // (n - m) if n > m else 0
    result.var = min(VAR_MAX, max(1, fields["noise_var"], quotient))
    sv = emf.fl(result.var, -10)
    result.sv = sv
    weight = recip_or_saturate(sv)

    # Information
    def active(state):
        return state < m and not (held >> state) & 1

    def normal(row, col):
        return last.matrix[emf.upper_index(min(row, col), max(row, col))]

    def inverse(row, col):
        return last.inverse[emf.upper_index(min(row, col), max(row, col))]

    def ordered_sum(terms):
        total = emf.ZERO
        for position, term in enumerate(terms):
            total = term if position == 0 else emf.fadd(total, term)
        return total

    # Information of the held horizontal states projected onto the active ones
    active_states = [state for state in range(3) if active(state)]
    held_horizontal = [state for state in range(min(m, 2)) if (held >> state) & 1]
    through = {(j, k): ordered_sum([emf.fmul(inverse(j, l), normal(l, k)) for l in active_states])
               for j in active_states for k in held_horizontal}
    projected = {(h, k): ordered_sum([emf.fmul(normal(h, j), through[(j, k)]) for j in active_states])
                 for h in held_horizontal for k in held_horizontal}
    result.projected = projected

    info = {}
    for position, (row, col) in enumerate(INFO_ORDER):
        value = emf.ZERO
        if (row in active_states or row in held_horizontal) and (col in active_states or col in held_horizontal):
            if row in active_states or col in active_states:
                value = emf.fmul(normal(row, col), weight)
            else:
                value = emf.fmul(projected[(row, col)], weight)
        info[(row, col)] = value
        result.info[position] = value

    # Information vector over the unrounded pass-3 velocity
    velocity = []
    for state in range(3):
        if active(state):
            velocity.append(emf.fadd(emf.fl(last.start[state], -11), last.x[state]))
        else:
            velocity.append(emf.fl(estimate[state], -11))
    result.unrounded_vel = velocity

    for row in range(3):
        total = emf.ZERO
        for col in range(3):
            term = info[(row, col) if row <= col else (col, row)]
            total = emf.fadd(total, emf.fmul(term, velocity[col]))
        result.infovec[row] = total

    # Covariance
    for position, (row, col) in enumerate(INFO_ORDER):
        value = 0
        if active(row) and active(col):
            value = emf.tofix(emf.fmul(last.inverse[emf.upper_index(row, col)], sv), COV_FRACTION, 32)
        result.cov[position] = value
        result.cov_words[position] = value & 0xFFFFFFFF
    return result


def recip_or_saturate(value):
    """recip(sv), taken as the largest value when sv is zero."""
    if value[1] == 0:
        return (0, (1 << 30) - 1, emf.EXP_MAX)
    return emf.frecip(value)
