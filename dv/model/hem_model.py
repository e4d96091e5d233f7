# Hronov-EME transaction model

import copy
import math

import numpy as np

from .fixed import (
    COS_BITS,
    VEL_BITS,
    cordic,
    mount_matrix,
    rnd,
    sat,
    sensor_direction,
    to_signed,
    vehicle_direction,
)
from . import cal as cal_model
from . import emf
from . import refiner as refiner_model
from .registers import (
    DROP_ELEV,
    DROP_INVALID,
    DROP_RANGE,
    DROP_SNR,
    ERR_BRESP,
    ERR_BUSY,
    ERR_CONFIG,
    ERR_DESC,
    ERR_RRESP,
    FRAME_COUNT,
    MAX_SENSORS,
    MONITOR,
    MONITOR_THR,
    R_FIT,
    R_SETS,
    R_SPAN,
    R_VX,
    R_VY,
    R_VZ,
    R_YAW_ERR,
    STATUS,
    Config,
    cal_readouts,
    check_config,
    sensor_reg,
)

try:
    from . import fusion
except ImportError:  # pragma: no cover
    fusion = None

__all__ = [
    "Memory", "FrameResult", "Config", "check_config", "run_frame",
    "cordic", "sensor_direction", "mount_matrix", "vehicle_direction",
    "decode_record", "ingest_list", "lfsr_step", "lfsr_leap16", "reseed",
    "draw_sets", "prior_velocity", "solve_set", "hypotheses_for_set",
    "envelope_tag", "residual", "wrap", "score_batch", "nreq", "fit_sensor",
    "label_entry", "wrap_constants", "burst_split",
]

# Sensor flags
FLAG_DEGENERATE = 0x01
FLAG_PRIOR_REJECTED = 0x02
FLAG_LOW_CONSENSUS = 0x04
FLAG_SENSOR_MISSING = 0x08
FLAG_MOUNT_MISALIGNED = 0x10
FLAG_READ_ERROR = 0x20
FLAG_WRITE_ERROR = 0x40
FLAG_FALLBACK_2D = 0x80

# Label classes
CLASS_STATIONARY = 0
CLASS_MOVING = 1
CLASS_AMBIGUOUS = 2
CLASS_GATED = 3
UNFOLD_OUT_OF_RANGE = -8

# Failure codes of a half
FAIL_NONE = 0
FAIL_DESCRIPTOR = 1
FAIL_READ = 2

# Limits
MAX_COUNT = 4096
BEAT_BYTES = 16
BURST_BEATS = 16
PAGE_BYTES = 4096
NREQ_MAX = 65535
DEG2RAD = 73204

# Refined read-outs of sensor s at RF_BASE + RF_STRIDE s
RF_BASE = 0x400
RF_STRIDE = 0x40
RF_VX = 0x00
RF_VY = 0x04
RF_VZ = 0x08
RF_VAR = 0x0C
RF_STAT = 0x10
RF_COV = 0x14


# ---------------------------------------------------------------------------
# Memory


class Memory:
    """Sparse byte-addressed memory, unwritten bytes read 0."""

    def __init__(self):
        self.data = {}

    def write_bytes(self, addr, data):
        for offset, byte in enumerate(bytes(data)):
            self.data[addr + offset] = byte

    def read_bytes(self, addr, n):
        return bytes(self.data.get(addr + offset, 0) for offset in range(n))

    def write_beat(self, addr, value):
        self.write_bytes(addr, int(value).to_bytes(BEAT_BYTES, "little"))

    def read_beat(self, addr):
        return int.from_bytes(self.read_bytes(addr, BEAT_BYTES), "little")

    def beats(self):
        starts = sorted({addr & ~(BEAT_BYTES - 1) for addr in self.data})
        return [(addr, self.read_beat(addr)) for addr in starts]

    def copy(self):
        other = Memory()
        other.data = dict(self.data)
        return other


def burst_split(addr, beats):
    """Bursts of up to 16 beats that never cross 4 KB, as (addr, beats)."""
    bursts = []
    while beats > 0:
        room = (PAGE_BYTES - (addr % PAGE_BYTES)) // BEAT_BYTES
        length = min(BURST_BEATS, room, beats)
        bursts.append((addr, length))
        addr += length * BEAT_BYTES
        beats -= length
    return bursts


# ---------------------------------------------------------------------------
# Per-sensor constants


def wrap_constants(vunamb):
    """P, VU and the wrap reciprocal of one sensor."""
    period = 8 * vunamb
    half = period // 2
    recip = (1 << 39) // period if vunamb >= 512 else 0
    return period, half, recip


def prior_velocity(regs, sensor):
    """Prior-predicted sensor velocity vp in 2^-11 m/s."""
    cfg = regs if isinstance(regs, Config) else Config(regs)
    speed = cfg.prior_speed
    yaw = cfg.prior_yaw
    vpx = sat(2 * speed - rnd(yaw * cfg.mount_y[sensor] * DEG2RAD, 31), VEL_BITS)
    vpy = sat(rnd(yaw * cfg.mount_x[sensor] * DEG2RAD, 31), VEL_BITS)
    return (vpx, vpy, 0)


# ---------------------------------------------------------------------------
# Ingest


def decode_record(record):
    """Fields of one 16-byte detection record (bytes or 128-bit int)."""
    if isinstance(record, (bytes, bytearray)):
        record = int.from_bytes(bytes(record), "little")
    return {
        "range": record & 0xFFFF,
        "azimuth": (record >> 16) & 0xFFFF,
        "elevation": (record >> 32) & 0xFFFF,
        "doppler": to_signed(record >> 48, 16),
        "snr": (record >> 64) & 0xFFFF,
        "flags": (record >> 80) & 0xFFFF,
    }


def gate_record(fields, cfg):
    """First failing gate of a record, or None when accepted."""
    if fields["flags"] & 1:
        return "invalid"
    if fields["range"] < cfg.range_min or fields["range"] > cfg.range_max:
        return "range"
    if fields["snr"] < cfg.snr_min:
        return "snr"
    elevation = to_signed(fields["elevation"], 16)
    if abs(elevation) > cfg.elev_max:
        return "elev"
    return None


def span_of(bins, accepted):
    """Trimmed-histogram span of a list of 6-bit bins."""
    if accepted == 0:
        return 0
    histogram = [0] * 64
    for value in bins:
        histogram[value] += 1
    trim = accepted // 32

    # Lowest bin past the trim
    total = 0
    low = 64
    for index in range(64):
        total += histogram[index]
        if total > trim:
            low = index
            break

    # Highest bin past the trim
    total = 0
    high = -1
    for index in range(63, -1, -1):
        total += histogram[index]
        if total > trim:
            high = index
            break
    return high - low if high >= low else 0


def angle_bin(angle, grid=0):
    """Bin of an angle on grid 0, or on grid 1 shifted by half a bin."""
    return ((angle + 0x8000 + 0x200 * grid) & 0xFFFF) >> 10


def angle_span(angles, accepted):
    """Span of an angle, the smaller of its trimmed spans on the two grids."""
    return min(span_of([angle_bin(angle, grid) for angle in angles], accepted) for grid in (0, 1))


def ingest_list(records, regs, sensor=0):
    """Gates, weights, ordinals, spans and drop counts of one list.

    Returns (entries, ordinals, spans, drops). Every entry carries its
    vehicle-frame direction, computed with the mount of the given sensor.
    """
    cfg = regs if isinstance(regs, Config) else Config(regs)
    rotation = mount_matrix(cfg.mount_yaw[sensor], cfg.mount_pitch[sensor], cfg.mount_roll[sensor])
    entries = []
    ordinals = []
    drops = {"invalid": 0, "range": 0, "snr": 0, "elev": 0}
    azimuths = []
    elevations = []
    for index, record in enumerate(records):
        fields = record if isinstance(record, dict) else decode_record(record)
        gate = gate_record(fields, cfg)
        direction = vehicle_direction(rotation, sensor_direction(fields["azimuth"], fields["elevation"]))
        if gate is None:
            weight = min(255, 1 + ((fields["snr"] - cfg.snr_min) >> 8))
            ordinals.append(index)
            azimuths.append(fields["azimuth"])
            elevations.append(fields["elevation"])
        else:
            weight = 0
            drops[gate] += 1
        entry = dict(fields)
        entry.update(index=index, gate=gate, weight=weight, u=direction)
        entries.append(entry)
    accepted = len(ordinals)
    spans = {
        "az": angle_span(azimuths, accepted),
        "el": angle_span(elevations, accepted),
    }
    return entries, ordinals, spans, drops


# ---------------------------------------------------------------------------
# Sampler

LFSR_MASK = (0x00400007, 0x46000001, 0x000000AF)
LFSR_SALT = (0x6A09E667, 0xBB67AE85, 0x3C6EF372)
LFSR_ZERO = (0x510E527F, 0x9B05688C, 0x1F83D9AB)
SENSOR_SALT = 0x9E3779B9
CANDIDATE_TRIES = 16


def lfsr_step(state, slot):
    """One Galois step of the LFSR of a slot."""
    feedback = LFSR_MASK[slot] if state & 0x80000000 else 0
    return ((state << 1) & 0xFFFFFFFF) ^ feedback


def lfsr_leap16(state, slot):
    """Sixteen steps, the leap taken before every candidate."""
    for _ in range(16):
        state = lfsr_step(state, slot)
    return state


def reseed(seed, sensor):
    """Slot states loaded when the fit of a sensor starts."""
    mix = (sensor * SENSOR_SALT) & 0xFFFFFFFF
    states = []
    for slot in range(3):
        value = (seed ^ LFSR_SALT[slot] ^ mix) & 0xFFFFFFFF
        states.append(value if value else LFSR_ZERO[slot])
    return states


def candidate_mask(accepted):
    power = 1
    while power < accepted:
        power <<= 1
    return power - 1


def spread_ok(directions, m, spread_cos):
    limit = spread_cos << 17
    for first in range(m):
        for second in range(first + 1, m):
            a = directions[first]
            b = directions[second]
            dot = a[0] * b[0] + a[1] * b[1]
            if m == 3:
                dot += a[2] * b[2]
            if abs(dot) > limit:
                return False
    return True


def draw_sets(seed, sensor, accepted, m, budget, cosines_by_ordinal, spread_cos):
    """Every set attempt of one fit.

    Returns a list of dicts, one per attempt, with 'ordinals' (the accepted
    ordinals drawn, None when the attempt was dropped), 'outcome' ('dropped',
    'spread' or 'delivered') and 'set' (delivered ordinal o or None).
    """
    attempts = []
    if accepted < m:
        return attempts
    states = reseed(seed, sensor)
    mask = candidate_mask(accepted)
    delivered = 0
    for attempt in range(4 * budget):
        chosen = []
        for slot in range(m):
            found = None
            for _ in range(CANDIDATE_TRIES):
                states[slot] = lfsr_leap16(states[slot], slot)
                candidate = states[slot] & mask
                if candidate < accepted and candidate not in chosen:
                    found = candidate
                    break
            if found is None:
                break
            chosen.append(found)
        if len(chosen) < m:
            attempts.append({"attempt": attempt, "ordinals": None, "outcome": "dropped", "set": None})
            continue
        directions = [cosines_by_ordinal[ordinal] for ordinal in chosen]
        if not spread_ok(directions, m, spread_cos):
            attempts.append({"attempt": attempt, "ordinals": tuple(chosen), "outcome": "spread", "set": None})
            continue
        attempts.append({"attempt": attempt, "ordinals": tuple(chosen), "outcome": "delivered", "set": delivered})
        delivered += 1
    return attempts


# ---------------------------------------------------------------------------
# Residual and wrap


def residual(u, d, v):
    """r = 4 d + rnd(u . v, 17) in 2^-11 m/s."""
    return 4 * d + rnd(u[0] * v[0] + u[1] * v[1] + u[2] * v[2], 17)


def wrap(r, period):
    """Wrapped residual and unfolding index k for a period P (0 means no wrap)."""
    if not period:
        return r, 0
    half = period // 2
    n = (r + half) // period
    return r - n * period, -n


# ---------------------------------------------------------------------------
# Solver


def det3(rows):
    (a, b, c), (d, e, f), (g, h, i) = rows
    return a * (e * i - f * h) - b * (d * i - f * g) + c * (d * h - e * g)


def rounded_quotient(numerator, denominator):
    if denominator < 0:
        numerator = -numerator
        denominator = -denominator
    return (numerator * (1 << 18) + denominator) // (2 * denominator)


def solve_set(samples, m, cond_thr):
    """Exact Cramer solve of one minimal set.

    samples holds (ux, uy, uz, dprime) with dprime the unfolded Doppler in
    2^-11 m/s. Returns (vx, vy, vz) or None when the set is ill-conditioned.
    """
    b = [-sample[3] for sample in samples[:m]]
    if m == 2:
        (ux0, uy0), (ux1, uy1) = [(sample[0], sample[1]) for sample in samples[:2]]
        det = ux0 * uy1 - uy0 * ux1
        if det == 0 or abs(det) < cond_thr << 18:
            return None
        nx = b[0] * uy1 - b[1] * uy0
        ny = ux0 * b[1] - ux1 * b[0]
        return (
            sat(rounded_quotient(nx, det), VEL_BITS),
            sat(rounded_quotient(ny, det), VEL_BITS),
            0,
        )
    rows = [list(sample[:3]) for sample in samples[:3]]
    det = det3(rows)
    if det == 0 or abs(det) < cond_thr << 35:
        return None
    result = []
    for column in range(3):
        replaced = [row[:column] + [b[j]] + row[column + 1:] for j, row in enumerate(rows)]
        result.append(sat(rounded_quotient(det3(replaced), det), VEL_BITS))
    return tuple(result)


def unfold_sample(sample, reference, period):
    """Unfolded Doppler d' = 4 d - n P against a reference velocity."""
    u = sample[:3]
    d = sample[3]
    if not period:
        return 4 * d
    r = residual(u, d, reference)
    n = (r + period // 2) // period
    return 4 * d - n * period


def trial_velocity(t, alias_step):
    return (sat(4 * t * alias_step, VEL_BITS), 0, 0)


def hypotheses_for_set(samples, ordinal, m, cond_thr, unfold=False, prior_valid=False,
                       alias_k=0, alias_step=0, vp=(0, 0, 0), period=0):
    """Hypotheses of one delivered set.

    samples holds (ux, uy, uz, d) with d the record Doppler in 2^-9 m/s.
    Returns the list of (vx, vy, vz), empty when the set is dropped.
    """
    if not unfold:
        references = [None]
    elif prior_valid and ordinal % 2 == 0:
        references = [vp]
    else:
        references = [trial_velocity(t, alias_step) for t in range(-alias_k, alias_k + 1)]
    hypotheses = []
    for reference in references:
        unfolded = []
        for sample in samples[:m]:
            dprime = 4 * sample[3] if reference is None else unfold_sample(sample, reference, period)
            unfolded.append((sample[0], sample[1], sample[2], dprime))
        velocity = solve_set(unfolded, m, cond_thr)
        if velocity is None:
            return []
        hypotheses.append(velocity)
    return hypotheses


def envelope_tag(velocity, vp, envelope, m):
    """True when a hypothesis lies out of the prior envelope."""
    limit = 2 * envelope
    components = 3 if m == 3 else 2
    return any(abs(velocity[c] - vp[c]) > limit for c in range(components))


# ---------------------------------------------------------------------------
# Scorer


class EntryArrays:
    """Accepted entries of a half as int64 arrays, in input order."""

    def __init__(self, entries):
        accepted = [entry for entry in entries if entry["weight"] > 0]
        self.ux = np.array([entry["u"][0] for entry in accepted], dtype=np.int64)
        self.uy = np.array([entry["u"][1] for entry in accepted], dtype=np.int64)
        self.uz = np.array([entry["u"][2] for entry in accepted], dtype=np.int64)
        self.d = np.array([entry["doppler"] for entry in accepted], dtype=np.int64)
        self.w = np.array([entry["weight"] for entry in accepted], dtype=np.int64)
        self.index = [entry["index"] for entry in accepted]

    def wrapped(self, velocity, period):
        p = self.ux * velocity[0] + self.uy * velocity[1] + self.uz * velocity[2]
        r = 4 * self.d + ((p + (1 << 16)) >> 17)
        if not period:
            return r, np.zeros_like(r)
        n = (r + period // 2) // period
        return r - n * period, -n


def _as_arrays(entries):
    if isinstance(entries, EntryArrays):
        return entries
    normalized = []
    for entry in entries:
        if isinstance(entry, dict):
            normalized.append(entry)
        else:
            ux, uy, uz, d, w = entry
            normalized.append({"u": (ux, uy, uz), "doppler": d, "weight": w, "index": len(normalized)})
    return EntryArrays(normalized)


def score_batch(entries, hypotheses, t, unfold, period):
    """MSAC cost and inlier count of each hypothesis.

    entries are entry dicts, (ux, uy, uz, d, w) tuples or EntryArrays; gated
    entries (weight 0) contribute nothing.
    """
    arrays = _as_arrays(entries)
    t4 = 4 * t
    results = []
    for velocity in hypotheses:
        r_w, k = arrays.wrapped(velocity, period if unfold else 0)
        in_range = (k >= -7) & (k <= 7)
        magnitude = np.abs(r_w)
        a = np.where(in_range, np.minimum(magnitude, t4), t4)
        cost = int(np.sum(arrays.w * ((a * a) >> 8)))
        inliers = int(np.count_nonzero((magnitude <= t4) & in_range))
        results.append((cost, inliers))
    return results


# ---------------------------------------------------------------------------
# Hypothesis controller


def nreq(m, ratio):
    """Early-stop table NREQ[m][R] computed in float64."""
    if ratio <= 0:
        return NREQ_MAX
    p = (ratio / 64.0) ** m
    if p >= 1.0:
        return 1
    value = math.ceil(math.log(0.01) / math.log(1.0 - p))
    return max(1, min(NREQ_MAX, value))


def beats(a, b):
    """Hypothesis a = (cost, inliers, index) beats b."""
    if a[0] != b[0]:
        return a[0] < b[0]
    if a[1] != b[1]:
        return a[1] > b[1]
    return a[2] < b[2]


def effective_mode(cfg, spans):
    fit3d = bool(cfg.fit3d) and spans["el"] >= cfg.el_span_min
    return 3 if fit3d else 2


def geometry_flags(cfg, spans):
    flags = 0
    if spans["az"] < cfg.az_span_min:
        flags |= FLAG_DEGENERATE
    if cfg.fit3d and spans["el"] < cfg.el_span_min:
        flags |= FLAG_DEGENERATE | FLAG_FALLBACK_2D
    return flags


def hypothesis_stream(cfg, sensor, entries, ordinals, m, vp):
    """Hypotheses in order as (vx, vy, vz, tag, set_first, set_number)."""
    period = wrap_constants(cfg.vunamb[sensor])[0]
    stream = []
    set_number = 0
    if cfg.prior_valid:
        stream.append((vp[0], vp[1], vp[2], False, True, set_number))
        set_number += 1
    cosines = [entries[index]["u"] for index in ordinals]
    attempts = draw_sets(cfg.seed, sensor, len(ordinals), m, cfg.budget, cosines, cfg.spread_cos)
    for attempt in attempts:
        if attempt["outcome"] != "delivered":
            continue
        samples = []
        for ordinal in attempt["ordinals"]:
            entry = entries[ordinals[ordinal]]
            samples.append((entry["u"][0], entry["u"][1], entry["u"][2], entry["doppler"]))
        hypotheses = hypotheses_for_set(
            samples, attempt["set"], m, cfg.cond_thr, cfg.unfold, cfg.prior_valid,
            cfg.alias_k, cfg.alias_step, vp, period)
        for position, velocity in enumerate(hypotheses):
            tag = cfg.prior_valid and envelope_tag(velocity, vp, cfg.envelope, m)
            stream.append((velocity[0], velocity[1], velocity[2], bool(tag), position == 0, set_number))
        if hypotheses:
            set_number += 1
    return stream, attempts


def list_geometry(entries):
    """Ordinals and trimmed spans of ingested entries."""
    ordinals = [entry["index"] for entry in entries if entry["weight"] > 0]
    accepted = len(ordinals)
    spans = {
        "az": angle_span([entries[i]["azimuth"] for i in ordinals], accepted),
        "el": angle_span([entries[i]["elevation"] for i in ordinals], accepted),
    }
    return ordinals, spans


def fit_sensor(entries, regs, sensor):
    """Fit of one sensor that is not missing, from its ingested entries.

    Returns the debug trail as a dict.
    """
    cfg = regs if isinstance(regs, Config) else Config(regs)
    ordinals, spans = list_geometry(entries)
    accepted = len(ordinals)
    m = effective_mode(cfg, spans)
    flags = geometry_flags(cfg, spans)
    vp = prior_velocity(cfg, sensor)
    period = wrap_constants(cfg.vunamb[sensor])[0]
    stream, attempts = hypothesis_stream(cfg, sensor, entries, ordinals, m, vp)
    arrays = EntryArrays(entries)

    # Batches
    scored = 0
    sets_scored = 0
    best_all = None
    best_env = None
    batches = []
    early_stop_batch = None
    stop_after = None
    batch_index = 0
    while True:
        size = min(4, cfg.budget - scored)
        members = stream[scored:scored + size]
        if not members:
            break
        results = score_batch(arrays, [h[:3] for h in members], cfg.t, cfg.unfold, period)
        batches.append(results)
        for offset, (cost, inliers) in enumerate(results):
            index = scored + offset
            candidate = (cost, inliers, index)
            if best_all is None or beats(candidate, best_all):
                best_all = candidate
            if not members[offset][3] and (best_env is None or beats(candidate, best_env)):
                best_env = candidate
        scored += len(members)
        sets_scored = len({h[5] for h in stream[:scored]})
        if stop_after is not None:
            break
        if scored >= cfg.budget or scored >= len(stream):
            break

        # Early stop
        if cfg.early_stop and accepted > 0:
            tracker = best_env if cfg.prior_valid else best_all
            count = tracker[1] if tracker else 0
            ratio = (64 * count) // accepted
            if sets_scored >= nreq(m, ratio):
                early_stop_batch = batch_index
                stop_after = batch_index
        batch_index += 1

    # Winner
    prior_rejected = bool(cfg.prior_valid) and best_env is not None and \
        256 * best_env[1] < cfg.prior_reject * accepted
    if cfg.prior_valid and not prior_rejected:
        winner = best_env
    else:
        winner = best_all
    if prior_rejected:
        flags |= FLAG_PRIOR_REJECTED
    low = winner is None or winner[1] < cfg.min_inliers or 256 * winner[1] < cfg.low_cons * accepted
    if low:
        flags |= FLAG_LOW_CONSENSUS

    # Confirm the prior when the overall best lies in the envelope
    confirmed = bool(cfg.prior_valid) and not prior_rejected and best_all is not None and \
        not stream[best_all[2]][3]

    # Labeling velocity until the refiner replaces it
    labeling = vp if cfg.prior_valid and not prior_rejected else None

    return {
        "N": len(entries),
        "A": accepted,
        "spans": dict(spans),
        "fail": FAIL_NONE,
        "mode": m,
        "vp": vp,
        "hypotheses": [h[:5] for h in stream[:scored]],
        "attempts": attempts,
        "batches": batches,
        "H": scored,
        "I": sets_scored,
        "early_stop_batch": early_stop_batch,
        "winner_index": None if winner is None else winner[2],
        "winner": (0, 0, 0) if winner is None else tuple(stream[winner[2]][:3]),
        "winner_cost": None if winner is None else winner[0],
        "inliers": 0 if winner is None else winner[1],
        "best_all": best_all,
        "best_all_vel": (0, 0, 0) if best_all is None else tuple(stream[best_all[2]][:3]),
        "best_env": best_env,
        "flags": flags,
        "prior_confirmed": confirmed,
        "labeling": labeling,
        "prior_labeling": labeling,
    }


def refine_fitted(entries, cfg, sensor, trail):
    """Refiner result of a fitted sensor, with its flags and labeling velocity applied to the trail."""
    run = not trail["flags"] & FLAG_LOW_CONSENSUS
    # Without the prior, hold at the winner's vx and vy and at vz 0
    winner = trail["winner"]
    fallback = trail["vp"] if cfg.prior_valid else (winner[0], winner[1], 0)
    store = [(e["u"][0], e["u"][1], e["u"][2], e["doppler"], e["weight"], e["weight"] > 0) for e in entries]
    refined = refiner_model.refine_sensor(store, len(entries), cfg, sensor, run, trail["mode"] == 3,
                                          trail["winner"], fallback)
    trail["flags"] |= refined.flags_added
    if refined.refined and refined.usable:
        trail["labeling"] = tuple(refined.vel)
    trail["refiner"] = refined
    return refined


def unrefined(sensor, cfg):
    return refiner_model.refine_sensor([], 0, cfg, sensor, False, False, (0, 0, 0), (0, 0, 0))


def fusion_fields(cfg):
    """Active registers that fusion reads."""
    return {
        "fit3d": cfg.fit3d,
        "sensor_count": cfg.sensor_count,
        "prior_valid": cfg.prior_valid,
        "prior_speed": cfg.prior_speed,
        "prior_yaw": cfg.prior_yaw,
        "inlier_thr": cfg.t,
        "alpha_shift": cfg.regs[MONITOR] & 0xF,
        "min_speed": cfg.regs[MONITOR] >> 16,
        "monitor_thr": cfg.regs[MONITOR_THR],
        "mount_x": list(cfg.mount_x),
        "mount_y": list(cfg.mount_y),
        "mount_z": list(cfg.mount_z),
        "mount_yaw": list(cfg.mount_yaw),
    }


def new_monitor_state():
    return fusion.new_monitor_state() if fusion else None


# ---------------------------------------------------------------------------
# Labeler


def label_entry(entry, labeling, t, t_move, unfold, period):
    """Label word of one record.

    entry is an entry dict (weight 0 means gated) or (ux, uy, uz, d, w).
    """
    if isinstance(entry, dict):
        u = entry["u"]
        d = entry["doppler"]
        weight = entry["weight"]
    else:
        u = entry[:3]
        d = entry[3]
        weight = entry[4]
    if weight == 0:
        return pack_label(CLASS_GATED, 0, 0)
    if labeling is None:
        return pack_label(CLASS_AMBIGUOUS, 0, 0)
    r_w, k = wrap(residual(u, d, labeling), period if unfold else 0)
    ground = sat(rnd(r_w, 2), 16)
    if k < -7 or k > 7:
        return pack_label(CLASS_AMBIGUOUS, UNFOLD_OUT_OF_RANGE, ground)
    if abs(r_w) <= 4 * t:
        return pack_label(CLASS_STATIONARY, k, ground)
    if abs(r_w) > 4 * t_move:
        return pack_label(CLASS_MOVING, k, ground)
    return pack_label(CLASS_AMBIGUOUS, k, ground)


def pack_label(klass, unfold, ground):
    return (klass & 3) | ((unfold & 0xF) << 4) | ((ground & 0xFFFF) << 16)


def unpack_label(word):
    return {
        "class": word & 3,
        "unfold": to_signed(word >> 4, 4),
        "ground": to_signed(word >> 16, 16),
    }


# ---------------------------------------------------------------------------
# Frame


class FrameResult:
    def __init__(self):
        self.writes = {}
        self.ego_words = [0] * 32
        self.labels = {}
        self.readouts = {}
        self.sensors = []
        self.memory = None
        self.label_addr = {}
        self.first_labels = {}
        self.relabel = {}


def parse_descriptor(value):
    list_addr = value & ((1 << 40) - 1)
    count = (value >> 48) & 0xFFFF
    label_addr = (value >> 64) & ((1 << 40) - 1)
    enable = (value >> 127) & 1
    error = (not enable) or count > MAX_COUNT or (list_addr & 0xF) or (label_addr & 0xF)
    return {
        "list_addr": list_addr,
        "count": count,
        "label_addr": label_addr,
        "enable": enable,
        "error": bool(error),
    }


def _error_positions(bursts, kind, sensor):
    """Burst index -> first error beat within the burst."""
    positions = {}
    for item in bursts:
        if item[0] != kind:
            continue
        if kind in ("desc", "ego"):
            positions.setdefault(item[2] if len(item) > 2 else 0, 0)
            continue
        if item[1] != sensor:
            continue
        beat = item[3] if len(item) > 3 else 0
        positions[item[2]] = min(beat, positions.get(item[2], beat))
    return positions


def _missing_trail(count, fail, flags):
    return {
        "N": count, "A": 0, "spans": {"az": 0, "el": 0}, "fail": fail, "mode": None,
        "vp": None, "hypotheses": [], "attempts": [], "batches": [], "H": 0, "I": 0,
        "early_stop_batch": None, "winner_index": None, "winner": (0, 0, 0),
        "winner_cost": None, "inliers": 0, "best_all": None, "best_all_vel": (0, 0, 0), "best_env": None,
        "flags": flags, "prior_confirmed": False, "labeling": None,
    }


def _saturate_unsigned(value, bits):
    return min(value, (1 << bits) - 1)


def calibration_start(cfg, cal_state):
    """Clears, settings and correction in use of an accepted START.

    Returns (unit, setup, clear, dcu_cfg) with dcu_cfg the configuration whose
    mount angles are the angles in use.
    """
    unit = cal_state if cal_state is not None else cal_model.new_unit()
    clear = cal_model.clear_mask(unit, cfg.mount_yaw, cfg.mount_pitch, cfg.mount_roll, cfg.cal_clear)
    unit = cal_model.keep_mount(unit, cfg.mount_yaw, cfg.mount_pitch, cfg.mount_roll)
    unit, setup = cal_model.start(unit, cal_model.settings_from_config(cfg), clear)
    dcu_cfg = cfg
    if setup.apply:
        dcu_cfg = copy.copy(cfg)
        angles = [cal_model.angles_in_use(setup, sensor, cfg.mount_yaw[sensor], cfg.mount_pitch[sensor],
                                          cfg.mount_roll[sensor]) for sensor in range(MAX_SENSORS)]
        dcu_cfg.mount_yaw = [angle[0] for angle in angles]
        dcu_cfg.mount_pitch = [angle[1] for angle in angles]
        dcu_cfg.mount_roll = [angle[2] for angle in angles]
    return unit, setup, clear, dcu_cfg


def calibration_inputs(cfg, dcu_cfg, result, fused):
    """Per-sensor inputs of the calibration step in the hand-over encodings."""
    fields = fusion_fields(cfg)
    references = fusion.calibration_references(fields, fused)
    inputs = []
    for sensor in range(cfg.sensor_count):
        refined = result.sensors[sensor]["refiner"]
        pred, kind, vert = references[sensor]
        inputs.append({
            "usable": int(bool(refined.refined and refined.usable)),
            "vel": tuple(refined.vel),
            "info": [emf.pack(value) for value in refined.info],
            "pred": [emf.pack(value) for value in pred],
            "kind": kind,
            "vert": vert,
            "geom": cal_model.geometry(dcu_cfg.mount_yaw[sensor], dcu_cfg.mount_pitch[sensor],
                                       dcu_cfg.mount_roll[sensor]),
        })
    return inputs


def run_frame(regs, mem, frame_number=1, read_error_bursts=(), write_error_bursts=(), monitor_state=None,
              cal_state=None):
    """One frame as seen at the ports, registers and memory.

    Error bursts are (kind, sensor, burst_index) with kind 'desc', 'list',
    'relist' (the second read of the list of a sensor of the relabel set),
    'label', 'relabel' (the label bursts of that second pass), 'ego' or 'cal'
    (the calibration record). A 'list' or 'relist' item may carry a fourth
    element, the first error beat within the burst (0 when left out). A
    'relist' or 'relabel' item of a sensor without a relabel pass does nothing.
    monitor_state is the mount-yaw monitor state left by the previous frame
    since reset (None after reset); the state after this frame is
    result.monitor_state. cal_state is the calibration unit (cal.Unit) left by
    the previous frame in the same way, and result.cal_state the one after
    this frame with its record written and answered.

    The calibration results are result.cal_setup (the START's cal.Setup),
    result.cal_clear (the clear mask), result.cal_inputs and result.cal_step
    (the step's inputs and cal.StepResult, None without a step),
    result.cal_record ((address, beats) of a written record, else None),
    result.cal_done (CAL_DONE set by the frame) and result.cal_readouts
    (CAL_STATUS, CAL_STEPS, CAL_WR_ERR and every sensor's read-outs after the
    frame, as offset -> value). The record can land after FRAME_DONE, so it is
    kept out of result.writes (the frame's labels and ego record) and is in
    result.memory, the memory after the frame.

    result.labels holds the labels in memory at FRAME_DONE, those of the
    relabel pass for a sensor that had one, and result.first_labels those of
    the first pass. result.relabel maps each sensor of the relabel set S, in
    pass order, to its relabel velocity, read error and labels (None after a
    read error).
    """
    legal, reason = check_config(regs)
    if not legal:
        raise ValueError(f"illegal configuration: {reason}")
    cfg = Config(regs)
    result = FrameResult()
    counters = {"desc": 0, "rresp": 0, "bresp": 0}
    drops = {"invalid": 0, "range": 0, "snr": 0, "elev": 0}
    axi_error = False
    sensor_count = cfg.sensor_count
    cal_unit, cal_setup, cal_clear, dcu_cfg = calibration_start(cfg, cal_state)
    if fusion and monitor_state is None:
        monitor_state = fusion.new_monitor_state()
    if fusion:
        monitor_state = fusion.commit_monitor(monitor_state, fusion_fields(cfg), cal_clear if cfg.cal_en else 0)

    # Descriptor table
    descriptors = []
    desc_failed = bool(_error_positions(read_error_bursts, "desc", None))
    if desc_failed:
        counters["rresp"] += 1
        axi_error = True
    for sensor in range(sensor_count):
        descriptors.append(parse_descriptor(mem.read_beat(cfg.desc_addr + BEAT_BYTES * sensor)))

    # Sensors in order
    label_writes = []
    fitted = {}
    for sensor in range(sensor_count):
        descriptor = descriptors[sensor]
        if desc_failed:
            flags = FLAG_SENSOR_MISSING | FLAG_READ_ERROR | FLAG_LOW_CONSENSUS
            result.sensors.append(_missing_trail(0, FAIL_READ, flags))
            continue
        if descriptor["error"]:
            counters["desc"] += 1
            flags = FLAG_SENSOR_MISSING | FLAG_LOW_CONSENSUS
            result.sensors.append(_missing_trail(descriptor["count"], FAIL_DESCRIPTOR, flags))
            continue

        # List read
        count = descriptor["count"]
        bursts = burst_split(descriptor["list_addr"], count)
        errors = _error_positions(read_error_bursts, "list", sensor)
        errors = {index: beat for index, beat in errors.items() if index < len(bursts)}
        kept = count
        if errors:
            counters["rresp"] += len(errors)
            axi_error = True
            first = min(errors)
            kept = sum(length for _, length in bursts[:first]) + min(errors[first], bursts[first][1])
        records = [mem.read_beat(descriptor["list_addr"] + BEAT_BYTES * i) for i in range(kept)]
        entries, _, _, list_drops = ingest_list(records, dcu_cfg, sensor)
        for key in drops:
            drops[key] += list_drops[key]
        if errors:
            flags = FLAG_SENSOR_MISSING | FLAG_READ_ERROR | FLAG_LOW_CONSENSUS
            result.sensors.append(_missing_trail(count, FAIL_READ, flags))
            continue

        # Fit, refine and label
        trail = fit_sensor(entries, cfg, sensor)
        refine_fitted(entries, cfg, sensor, trail)
        period = wrap_constants(cfg.vunamb[sensor])[0]
        words = [label_entry(entry, trail["labeling"], cfg.t, cfg.t_move, cfg.unfold, period)
                 for entry in entries]
        trail["labels"] = words
        trail["first_labels"] = words
        result.labels[sensor] = words
        result.first_labels[sensor] = words
        result.label_addr[sensor] = descriptor["label_addr"]
        result.sensors.append(trail)
        fitted[sensor] = entries
        if count:
            label_writes.append((sensor, descriptor["label_addr"], words))

    # Refiner results of sensors not fitted
    for sensor, trail in enumerate(result.sensors):
        if "refiner" not in trail:
            trail["refiner"] = unrefined(sensor, cfg)

    # Fusion
    fused = None
    if fusion:
        members = []
        for sensor, trail in enumerate(result.sensors):
            refined = trail["refiner"]
            refined.mount_x = cfg.mount_x[sensor]
            refined.mount_y = cfg.mount_y[sensor]
            refined.mount_z = cfg.mount_z[sensor]
            refined.mount_yaw = cfg.mount_yaw[sensor]
            refined.prior_rejected = bool(trail["flags"] & FLAG_PRIOR_REJECTED)
            refined.prior_confirmed = bool(trail.get("prior_confirmed", False))
            refined.missing = bool(trail["flags"] & FLAG_SENSOR_MISSING)
            refined.best_valid = trail["best_all"] is not None
            refined.best_vel = tuple(trail["best_all_vel"])
            members.append(refined)
        fused, monitor_state = fusion.fuse_frame(fusion_fields(cfg), members, monitor_state)
        for sensor, trail in enumerate(result.sensors):
            if fused.misaligned[sensor] or (cal_setup.misaligned >> sensor) & 1:
                trail["flags"] |= FLAG_MOUNT_MISALIGNED
    result.fusion = fused
    result.monitor_state = monitor_state

    # Relabel passes of the relabel set, in ascending order
    relabel_writes = []
    for sensor in (fused.vote_out if fused else []):
        descriptor = descriptors[sensor]
        trail = result.sensors[sensor]
        velocity = fused.relabel_vel[sensor]
        bursts = burst_split(descriptor["list_addr"], descriptor["count"])
        errors = _error_positions(read_error_bursts, "relist", sensor)
        errors = {index: beat for index, beat in errors.items() if index < len(bursts)}
        relabel = {"velocity": velocity, "read_error": bool(errors), "labels": None}
        if errors:
            # Keep the labels of the first pass
            counters["rresp"] += len(errors)
            axi_error = True
            trail["flags"] |= FLAG_READ_ERROR
        else:
            period = wrap_constants(cfg.vunamb[sensor])[0]
            words = [label_entry(entry, velocity, cfg.t, cfg.t_move, cfg.unfold, period)
                     for entry in fitted[sensor]]
            relabel["labels"] = words
            trail["labels"] = words
            result.labels[sensor] = words
            relabel_writes.append((sensor, descriptor["label_addr"], words))
        trail["relabel"] = relabel
        result.relabel[sensor] = relabel

    # Calibration step
    result.cal_setup = cal_setup
    result.cal_clear = cal_clear
    result.cal_inputs = None
    result.cal_step = None
    result.cal_record = None
    result.cal_done = False
    if fused and cfg.cal_en:
        result.cal_inputs = calibration_inputs(cfg, dcu_cfg, result, fused)
        result.cal_step = cal_model.step(cal_unit, cal_setup, result.cal_inputs)
        cal_unit = result.cal_step.unit
        result.cal_done = True

    # Label writes, those of the relabel passes after every other
    passes = [("label", item) for item in label_writes] + [("relabel", item) for item in relabel_writes]
    for kind, (sensor, address, words) in passes:
        beat_count = (len(words) + 3) // 4
        failed = _error_positions(write_error_bursts, kind, sensor)
        failed = [index for index in failed if index < len(burst_split(address, beat_count))]
        if failed:
            counters["bresp"] += len(failed)
            axi_error = True
            result.sensors[sensor]["flags"] |= FLAG_WRITE_ERROR
        for index, word in enumerate(words):
            for byte in range(4):
                result.writes[address + 4 * index + byte] = (word >> (8 * byte)) & 0xFF

    # Ego record
    frame_flags = 0
    for trail in result.sensors:
        frame_flags |= trail["flags"]
    ego = [0] * 32
    ego[0] = frame_number & 0xFFFFFFFF
    ego[1] = frame_flags & 0xFF
    ego[7] = (cfg.fit3d << 1) | (sensor_count << 8)
    if fused:
        ego[1] |= FLAG_DEGENERATE if fused.degenerate else 0
        ego[2:7] = fused.twist_words
        ego[7] = fused.status_word
        ego[8:23] = fused.cov_words
    for sensor, trail in enumerate(result.sensors):
        word, shift = divmod(sensor, 2)
        ego[23 + word] |= (trail["inliers"] & 0x1FFF) << (16 * shift)
        ego[28 + word] |= (trail["H"] & 0x1FF) << (16 * shift)
        word, shift = divmod(sensor, 4)
        ego[26 + word] |= (trail["flags"] & 0xFF) << (8 * shift)
    result.ego_words = ego
    for word_index, word in enumerate(ego):
        for byte in range(4):
            result.writes[cfg.ego_addr + 4 * word_index + byte] = (word >> (8 * byte)) & 0xFF
    if _error_positions(write_error_bursts, "ego", None):
        counters["bresp"] += 1
        axi_error = True

    # Calibration record after the ego record
    step = result.cal_step
    if step is not None and step.rec_en:
        result.cal_record = (step.rec_addr, list(step.beats))
        cal_unit = cal_model.record_response(cal_unit, any(item[0] == "cal" for item in write_error_bursts))
    result.cal_state = cal_unit
    result.cal_readouts = cal_readouts(cal_unit.readout_words(), cal_unit.steps, cal_unit.wr_err, cal_unit.status())

    # Read-outs
    readouts = {
        STATUS: 0x8 if axi_error else 0,
        FRAME_COUNT: frame_number & 0xFFFFFFFF,
        ERR_BUSY: 0,
        ERR_CONFIG: 0,
        ERR_DESC: counters["desc"],
        ERR_RRESP: counters["rresp"],
        ERR_BRESP: counters["bresp"],
        DROP_INVALID: _saturate_unsigned(drops["invalid"], 16),
        DROP_RANGE: _saturate_unsigned(drops["range"], 16),
        DROP_SNR: _saturate_unsigned(drops["snr"], 16),
        DROP_ELEV: _saturate_unsigned(drops["elev"], 16),
    }
    for sensor in range(MAX_SENSORS):
        values = {R_VX: 0, R_VY: 0, R_VZ: 0, R_FIT: 0, R_SETS: 0, R_SPAN: 0, R_YAW_ERR: 0}
        if sensor < len(result.sensors):
            trail = result.sensors[sensor]
            velocity = trail["winner"]
            values[R_VX] = velocity[0] & 0xFFFFFFFF
            values[R_VY] = velocity[1] & 0xFFFFFFFF
            values[R_VZ] = velocity[2] & 0xFFFFFFFF
            values[R_FIT] = (trail["inliers"] & 0x1FFF) | ((trail["H"] & 0x1FF) << 16)
            values[R_SETS] = (trail["I"] & 0x7FF) | ((trail["flags"] & 0xFF) << 16)
            values[R_SPAN] = (trail["spans"]["az"] & 0x3F) | ((trail["spans"]["el"] & 0x3F) << 8) | \
                ((trail["A"] & 0x1FFF) << 16)
        if fused:
            values[R_YAW_ERR] = fused.yaw_err[sensor] & 0xFFFFFFFF
        for base, value in values.items():
            readouts[sensor_reg(base, sensor)] = value

        # Refined read-outs
        refined = result.sensors[sensor]["refiner"] if sensor < len(result.sensors) else None
        base = RF_BASE + RF_STRIDE * sensor
        words = [0] * 11
        if refined is not None and refined.refined:
            words[0:3] = [component & 0xFFFFFFFF for component in refined.vel]
            words[3] = refined.var
            words[4] = (refined.inliers & 0x1FFF) | ((refined.fixed & 7) << 16) | (1 << 24) | \
                ((1 if refined.usable else 0) << 25)
            words[5:11] = refined.cov_words
        for index, value in enumerate(words):
            readouts[base + 4 * index] = value
    result.readouts = readouts

    result.memory = memory_after(mem, result.writes, [result.cal_record])
    return result


def memory_after(mem, writes, records):
    """Memory with a frame's byte writes and then its records ((address, beats) or None) applied."""
    after = mem.copy()
    for address, value in writes.items():
        after.data[address] = value
    for record in records:
        if record is not None:
            address, beats = record
            for index, beat in enumerate(beats):
                after.write_beat(address + BEAT_BYTES * index, beat)
    return after
