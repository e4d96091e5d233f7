# Ground plane in float64

"""Float64 reference of the ground plane, written from the physics.

A detection at range rho with vehicle-frame cosines u lies at d = rho u from
its radar. Road returns lie on dz = h + a dx + b dy. A radar turned from its
configured mount by phi (vehicle frame) sees every point turned by -phi, so
its plane's normal is E^T e_z with E ~ I + [phi]x. To first order

    a = phi_y,  b = -phi_x,  h = -(height above the road)

so phi_x = -b and phi_y = a. A pitch error dp of a radar at yaw y gives
phi = dp (-sin y, cos y, 0): the front radar's slope a equals its pitch error
(a downward error raises the road ahead), the rear radar's is its negative.
"""

import math

import numpy as np

from . import cal_float
from .scenes import rotation_float

RANGE_LSB = 1.0 / 128
MOUNT_LSB = 1.0 / 1024

# (phi_x, phi_y) = SLOPE_TO_PHI @ (a, b)
SLOPE_TO_PHI = np.array([[0.0, -1.0], [1.0, 0.0]])


def block_points(fields, yaw, pitch, roll):
    """float64 d = rho u of record fields through the configured mount (binary angles)."""
    rotation = rotation_float(yaw, pitch, roll)
    azimuth = np.asarray(fields["azimuth"], dtype=np.int64) & 0xFFFF
    elevation = np.asarray(fields["elevation"], dtype=np.int64) & 0xFFFF
    az = np.where(azimuth >= 0x8000, azimuth - 0x10000, azimuth) * (2.0 * math.pi / 65536.0)
    el = np.where(elevation >= 0x8000, elevation - 0x10000, elevation) * (2.0 * math.pi / 65536.0)
    local = np.stack([np.cos(el) * np.cos(az), np.cos(el) * np.sin(az), np.sin(el)])
    return rotation @ local * (np.asarray(fields["range"], dtype=float) * RANGE_LSB)


def normal_matrix(d, w):
    """Weighted normal equations of dz = h + a dx + b dy: (M, v, sum w dz^2)."""
    x = np.vstack([np.ones(d.shape[1]), d[0], d[1]])
    matrix = (x * w) @ x.T
    vector = (x * w) @ d[2]
    return matrix, vector, float(np.sum(w * d[2] ** 2))


def marginal(info):
    """Slope information with h eliminated: the Schur complement of the (h, h) entry."""
    if info[0, 0] <= 0.0:
        return np.zeros((2, 2))
    return info[1:, 1:] - np.outer(info[1:, 0], info[0, 1:]) / info[0, 0]


def fit_plane(d, w, noise=0.0, min_count=8, pivot=2.0 ** -10, held=()):
    """Weighted least-squares plane of the points d (3 x n) with weights w.

    A slope whose pivot falls below 2^-10 of its diagonal is held at zero and
    the plane is partial, as the engine's pivot test does. The information is
    the normal matrix over the residual variance sum w r^2 / (n - 3), floored
    at noise, with n the count of points of nonzero weight. held names slopes
    (1 for a, 2 for b) held at zero from the start.
    """
    w = np.asarray(w, dtype=float)
    n = int(np.count_nonzero(w > 0.0))
    result = {"count": n, "valid": False, "partial": False, "h": 0.0, "a": 0.0, "b": 0.0,
              "info": np.zeros((3, 3)), "marginal": np.zeros((2, 2)), "variance": 0.0}
    if n < max(min_count, 4):
        return result
    matrix, vector, square = normal_matrix(d, w)

    # LDL pivots in the order h, a, b
    free = [0]
    for k in (1, 2):
        if k in held:
            continue
        trial = free + [k]
        sub = matrix[np.ix_(trial, trial)]
        pivot_value = np.linalg.det(sub) / np.linalg.det(matrix[np.ix_(free, free)])
        if pivot_value > pivot * matrix[k, k]:
            free = trial
    x = np.zeros(3)
    x[free] = np.linalg.solve(matrix[np.ix_(free, free)], vector[free])
    residual_square = square - 2.0 * x @ vector + x @ matrix @ x
    variance = max(residual_square / (n - 3), noise)
    info = np.zeros((3, 3))
    info[np.ix_(free, free)] = matrix[np.ix_(free, free)] / variance
    result.update(valid=True, partial=len(free) < 3, held=[k for k in (1, 2) if k not in free], h=float(x[0]),
                  a=float(x[1]), b=float(x[2]), info=info, marginal=marginal(info), variance=variance)
    return result


def plane_residual(d, h, a, b):
    return d[2] - (h + a * d[0] + b * d[1])


def huber(residual, scale):
    """Huber weights: 1 inside the scale, scale / |r| beyond."""
    magnitude = np.abs(residual)
    return np.where(magnitude <= scale, 1.0, scale / np.maximum(magnitude, 1e-300))


def gate(distance, angle, floor):
    """Height gate of a point at range distance: an angle times range with a floor (rad, m)."""
    return np.maximum(angle * distance, floor)


def two_passes(d, candidate, reference, settings):
    """Pass 1 against the reference plane, pass 2 against pass 1's plane.

    settings: gate1, gate2 (rad), floor1, floor2 (m), huber (m), noise (m^2),
    min_count. Pass 2 keeps the slopes that pass 1 held and is not made when
    pass 1 gave no plane. Returns (pass 1, pass 2), each the plane with its
    gate mask and weights.
    """
    distance = np.linalg.norm(d, axis=0)
    passes = []
    plane = reference
    held = ()
    for angle, floor in ((settings["gate1"], settings["floor1"]), (settings["gate2"], settings["floor2"])):
        residual = plane_residual(d, *plane)
        inside = candidate & (np.abs(residual) <= gate(distance, angle, floor))
        weights = np.where(inside, huber(residual, settings["huber"]), 0.0)
        fitted = fit_plane(d, weights, settings["noise"], settings["min_count"], held=held)
        fitted["mask"] = inside
        fitted["weights"] = weights
        passes.append(fitted)
        if not fitted["valid"]:
            break
        plane = (fitted["h"], fitted["a"], fitted["b"])
        held = fitted["held"]
    if len(passes) < 2:
        passes.append(fit_plane(d, np.zeros(d.shape[1])))
    return passes[0], passes[1]


# ---------------------------------------------------------------------------
# Fused job


def slope_mean(planes, members):
    """Mean of the slopes (a, b) of the members weighted by their marginal information.

    Returns (mean, determined axes, covariance). An axis without information
    is left at zero, as is one whose 2 x 2 system is too close to singular.
    """
    total = sum((planes[s]["marginal"] for s in members), np.zeros((2, 2)))
    vector = sum((planes[s]["marginal"] @ np.array([planes[s]["a"], planes[s]["b"]]) for s in members),
                 np.zeros(2))
    p, r, t = total[0, 0], total[0, 1], total[1, 1]
    if p > 0.0 and t > 0.0 and p * t - r * r >= p * t * 2.0 ** -10:
        covariance = np.linalg.inv(total)
        return covariance @ vector, {"a", "b"}, covariance
    covariance = np.zeros((2, 2))
    mean = np.zeros(2)
    if p > 0.0:
        covariance[0, 0] = 1.0 / p
        mean[0] = vector[0] / p
        return mean, {"a"}, covariance
    if t > 0.0:
        covariance[1, 1] = 1.0 / t
        mean[1] = vector[1] / t
        return mean, {"b"}, covariance
    return mean, set(), covariance


def height_information(plane):
    """Information of h with the free slopes eliminated."""
    free = [0] + [k for k in (1, 2) if plane["info"][k, k] > 0.0]
    return 1.0 / np.linalg.inv(plane["info"][np.ix_(free, free)])[0, 0]


def fuse(planes, mounts, suspect_limit):
    """Suspects, per-sensor reference slopes and the road plane of the valid planes.

    planes holds a fit_plane result per configured sensor. Of the planes
    left, the one that differs most from the slope mean of the others is
    marked suspect while it differs by more than suspect_limit (rad) in a
    slope, at least three remain and fewer than half of the valid planes are
    marked. A reference, suspects included, is the slope mean of the other
    valid, non-suspect sensors, at least two.
    The road plane's slopes are the mean of the non-suspect sensors, and its
    height at the vehicle origin the mean of their heights carried along
    those slopes, weighted by the information of each height.
    """
    valid = [s for s, plane in enumerate(planes) if plane["valid"]]
    remaining = list(valid)
    suspects = []
    while len(remaining) >= 3 and len(suspects) < (len(valid) - 1) // 2:
        deviation = {}
        for sensor in remaining:
            mean, determined, _ = slope_mean(planes, [other for other in remaining if other != sensor])
            values = [abs(planes[sensor][axis] - mean[index]) for index, axis in enumerate("ab")
                      if axis in determined and planes[sensor]["marginal"][index, index] > 0.0]
            deviation[sensor] = max(values, default=0.0)
        worst = max(remaining, key=lambda sensor: (deviation[sensor], -sensor))
        if deviation[worst] <= suspect_limit:
            break
        suspects.append(worst)
        remaining.remove(worst)
    trusted = [s for s in valid if s not in suspects]
    references = [None] * len(planes)
    for sensor in valid:
        others = [s for s in trusted if s != sensor]
        if len(others) >= 2:
            references[sensor] = slope_mean(planes, others)
    road = None
    if trusted:
        slopes, determined, covariance = slope_mean(planes, trusted)
        weights = np.array([height_information(planes[s]) for s in trusted])
        heights = np.array([mounts[s][2] + planes[s]["h"] - slopes[0] * mounts[s][0] - slopes[1] * mounts[s][1]
                            for s in trusted])
        road = {"height": float(weights @ heights / weights.sum()), "slopes": slopes, "determined": determined,
                "covariance": covariance, "height_variance": 1.0 / weights.sum()}
    return {"valid": valid, "suspects": suspects, "trusted": trusted, "references": references, "road": road}


def height_error(plane, mount_z, ground_z):
    """-h - (MOUNT_Z - GROUND_Z) of a plane."""
    return -plane["h"] - (mount_z - ground_z)


def height_average(average, error, shift):
    return average + (error - average) * 2.0 ** -shift


# ---------------------------------------------------------------------------
# Ground rows of a calibration step


def ground_rows(plane, reference, geometry, used, sigma_g):
    """(z_g, H_g, W_g) of a sensor: phi_x, phi_y from the slopes less the reference.

    z_g = P (slopes - reference) + the first two rows of G c_used, H_g the
    first two rows of G and W_g the marginal slope information in phi
    coordinates, scaled down so that no diagonal entry exceeds 1 / sigma_g^2.
    reference is the slope mean of the other sensors (a, b).
    """
    g = cal_float.axes(geometry)[:2]
    slopes = np.array([plane["a"], plane["b"]]) - np.asarray(reference)
    z = SLOPE_TO_PHI @ slopes + g @ used
    weight = SLOPE_TO_PHI @ plane["marginal"] @ SLOPE_TO_PHI.T
    largest = float(np.max(np.diag(weight)))
    cap = 1.0 / sigma_g ** 2
    if largest > cap:
        weight = weight * (cap / largest)
    return z, g, weight


def update_with_ground(state, item, ground, used, settings, ground_gate):
    """cal_float.update with the ground rows (z_g, H_g, W_g) added, each row set behind its own gate.

    item may be None for a sensor with ground rows only. The ground rows are
    rejected when the length of their misfit against the estimate exceeds
    ground_gate (rad). Returns (state, velocity outcome, ground outcome).
    """
    state = state.copy()
    heights = []
    vectors = []
    velocity = None
    if item is not None and cal_float.candidate(item, settings):
        rows = cal_float.rows_of(item, settings)
        p = np.asarray(item["predicted"], dtype=float)
        h = (cal_float.cross_matrix(p) @ cal_float.axes(item["geometry"]))[rows]
        w = cal_float.weight(item["info"], rows, settings.sigma)
        z = (np.asarray(item["measured"], dtype=float) - p)[rows] + h @ used
        misfit = z - h @ state.estimate
        if misfit @ misfit > settings.gate ** 2 * (p[rows] @ p[rows]):
            state.rejects += 1
            velocity = "gated"
        else:
            heights.append(h.T @ w @ h)
            vectors.append(h.T @ w @ z)
            velocity = "used"
    outcome = None
    if ground is not None:
        z_g, h_g, w_g = ground
        misfit = z_g - h_g @ state.estimate
        if misfit @ misfit > ground_gate ** 2:
            outcome = "gated"
        else:
            heights.append(h_g.T @ w_g @ h_g)
            vectors.append(h_g.T @ w_g @ z_g)
            outcome = "used"
    if heights:
        cal_float.absorb(state, sum(heights), sum(vectors), settings)
    return state, velocity, outcome
