# float64 reference solve

import math

import numpy as np
from scipy import linalg

from .hem_model import residual, wrap
from .scenes import angle_radians, rotation_float

DOPPLER_SCALE = 1.0 / 512
VELOCITY_SCALE = 1.0 / 2048


def mount_rotation(regs_config, sensor):
    """float64 mount rotation from the quantized mount angles of a sensor."""
    return rotation_float(
        regs_config.mount_yaw[sensor],
        regs_config.mount_pitch[sensor],
        regs_config.mount_roll[sensor],
    )


def directions(azimuths, elevations, rotation):
    """float64 vehicle-frame directions of quantized record angles, shape (n, 3)."""
    az = np.array([angle_radians(a) for a in azimuths], dtype=np.float64)
    el = np.array([angle_radians(e) for e in elevations], dtype=np.float64)
    sensor = np.stack([np.cos(el) * np.cos(az), np.cos(el) * np.sin(az), np.sin(el)], axis=1)
    return sensor @ rotation.T


def lsq_fit(directions_float64, dopplers, weights, mode):
    """Weighted least-squares sensor velocity in m/s.

    Solves u . v = -d over the given detections with weight w on each squared
    residual. dopplers are in m/s (already unfolded), mode is '2d' or '3d'.
    Returns a length-3 array (vz is 0 in 2-D), or None when the set is too
    small or singular.
    """
    u = np.asarray(directions_float64, dtype=np.float64)
    d = np.asarray(dopplers, dtype=np.float64)
    w = np.asarray(weights, dtype=np.float64)
    columns = 3 if mode == "3d" else 2
    if len(d) < columns:
        return None
    root = np.sqrt(w)
    design = u[:, :columns] * root[:, None]
    target = -d * root
    solution, _, rank, _ = linalg.lstsq(design, target)
    if rank < columns:
        return None
    velocity = np.zeros(3)
    velocity[:columns] = solution
    return velocity


def winner_reference(trail, entries, regs_config, sensor, unfold, period):
    """float64 solve over the winner's inlier set, in m/s.

    The inliers and unfolding indices are those the scorer used for the winner,
    the weights are the SNR weights, and the cosines come from float64
    trigonometry of the same quantized angles.
    """
    if trail.get("winner_index") is None:
        return None
    velocity = trail["winner"]
    t4 = 4 * regs_config.t
    rotation = mount_rotation(regs_config, sensor)
    chosen = []
    for entry in entries:
        if entry["weight"] == 0:
            continue
        r_w, k = wrap(residual(entry["u"], entry["doppler"], velocity), period if unfold else 0)
        if abs(r_w) <= t4 and -7 <= k <= 7:
            chosen.append((entry, k))
    if not chosen:
        return None
    u = directions([e["azimuth"] for e, _ in chosen], [e["elevation"] for e, _ in chosen], rotation)
    dopplers = [(4 * e["doppler"] + k * period) * VELOCITY_SCALE for e, k in chosen]
    weights = [e["weight"] for e, _ in chosen]
    return lsq_fit(u, dopplers, weights, "3d" if trail["mode"] == 3 else "2d")


def speed_error(velocity_raw, reference):
    """Euclidean error in m/s between a 2^-11 m/s velocity and a float64 one."""
    diff = np.array(velocity_raw, dtype=np.float64) * VELOCITY_SCALE - np.asarray(reference)
    return float(math.sqrt(float(diff @ diff)))
