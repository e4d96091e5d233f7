# Scenes for fusion and the mount-yaw monitor

import math

import numpy as np

from . import registers as reg
from . import scenes

# Two radars on the centreline, front and rear, as (x, y, z, yaw, pitch, roll, half field of view)
CENTRELINE = (
    (3.50, 0.00, 0.50, 0.0, 0.0, 0.0, 60.0),
    (-1.00, 0.00, 0.50, 180.0, 0.0, 0.0, 60.0),
)

BAM_PER_DEGREE = 65536 / 360

# Front, rear and the two side radars
FOUR_RADARS = (
    (3.70, 0.00, 0.55, 0.0, 0.0, 0.0, 60.0),
    (-0.95, 0.00, 0.65, 180.0, 0.0, 0.0, 60.0),
    (1.20, 0.92, 0.60, 90.0, 0.0, 0.0, 60.0),
    (1.20, -0.92, 0.60, -90.0, 0.0, 0.0, 60.0),
)

# Front, the four corners and rear
SIX_RADARS = (
    (3.70, 0.00, 0.55, 0.0, 0.0, 0.0, 60.0),
    (3.45, 0.80, 0.50, 45.0, 0.0, 0.0, 65.0),
    (3.45, -0.80, 0.50, -45.0, 0.0, 0.0, 65.0),
    (-0.70, 0.85, 0.60, 135.0, 0.0, 0.0, 65.0),
    (-0.70, -0.85, 0.60, -135.0, 0.0, 0.0, 65.0),
    (-0.95, 0.00, 0.65, 180.0, 0.0, 0.0, 60.0),
)

LAYOUTS = {"four": FOUR_RADARS, "six": SIX_RADARS}

# Four radars at one mount height, where the side radars alone leave pitch rate open in 3-D
FOUR_LEVEL = tuple((x, y, 0.50) + tuple(rest) for x, y, _, *rest in FOUR_RADARS)
LAYOUTS["four_level"] = FOUR_LEVEL


def with_layout(layout, kind, seed, **overrides):
    """Scene of a kind generated with the first sensors at the given mounts."""
    saved = scenes.LAYOUT
    scenes.LAYOUT = tuple(layout) + tuple(saved[len(layout):])
    try:
        return scenes.generate(kind, seed, **overrides)
    finally:
        scenes.LAYOUT = saved


def misaligned(layout, kind, seed, yaw_errors, **overrides):
    """Scene whose sensors sit turned by yaw_errors (degrees) from the MOUNT_YAW they are configured with.

    The detections follow the true mounts and the registers keep the nominal ones.
    """
    true_layout = [list(mount) for mount in layout]
    for sensor, error in enumerate(yaw_errors):
        true_layout[sensor][3] += error
    scene = with_layout([tuple(mount) for mount in true_layout], kind, seed, **overrides)
    for sensor, mount in enumerate(layout):
        scene.regs[reg.sensor_reg(reg.MOUNT_YAW, sensor)] = scenes.binary_angle(mount[3])
    scene.meta["yaw_errors"] = list(yaw_errors)
    return scene


def centreline(seed, front_error=1.0, speed=30.0, configured_front=0.0, **overrides):
    """Front and rear centreline radars in 2-D, straight at speed with a correct prior.

    The front radar sits at configured_front + front_error degrees and is
    configured with MOUNT_YAW = configured_front.
    """
    settings = dict(sensors=2, n=128, mode="2d", speed=speed, yaw_rate=0.0, prior=True, prior_error=0.0,
                    outlier_fraction=0.0, budget=64)
    settings.update(overrides)
    layout = [list(mount) for mount in CENTRELINE]
    layout[0][3] = configured_front
    return misaligned([tuple(mount) for mount in layout], "static", seed, [front_error, 0.0], **settings)


def mounted(layout, seed, yaw_errors, speed=30.0, yaw_rate=0.0, prior=True, **overrides):
    """Radars of a named layout in 2-D at speed, some turned by yaw_errors (degrees) from their MOUNT_YAW."""
    mounts = LAYOUTS[layout]
    settings = dict(sensors=len(mounts), n=96, mode="2d", speed=speed, yaw_rate=yaw_rate, prior=prior,
                    prior_error=0.0, outlier_fraction=0.0, budget=64)
    settings.update(overrides)
    return misaligned(mounts, "static", seed, list(yaw_errors), **settings)


def drop_sensor(scene, sensor):
    """Clear ENABLE in a sensor's descriptor, which puts the descriptor in error and the sensor out of the frame."""
    address = reg.Config(scene.regs).desc_addr + 16 * sensor
    scene.mem.write_beat(address, scene.mem.read_beat(address) & ~(1 << 127))


def truth_twist(scene):
    """True twist (vx, vy, vz in m/s, yaw and pitch rate in deg/s)."""
    truth = scene.truth
    return [truth["speed"], 0.0, truth["vz"], truth["yaw_rate"], truth["pitch_rate"]]


def first_flag_frame(error, shift, threshold, frames=64):
    """Frame (from 1) at which a constant monitor error first reads above the threshold."""
    average = 0
    for frame in range(1, frames + 1):
        average += ((error << 16) - average) >> shift
        readout = max(-32768, min(32767, (average + (1 << 15)) >> 16))
        if abs(readout) > threshold:
            return frame
    return None


def expected_error(degrees):
    """Monitor error of a turn in binary-angle units, by the tangent the monitor takes."""
    return int(round(math.tan(math.radians(degrees)) * 65536 / (2 * math.pi)))


def twist_tolerance(cov_words, state, floor):
    """Allowed distance of a fused state from the truth: five sigma of its covariance plus a floor."""
    index = state * 5 - state * (state - 1) // 2
    variance = max(0, cov_words[index]) / 2 ** 24
    return 5.0 * math.sqrt(variance) + floor


def check_twist(scene, fused, label, floors=(0.03, 0.03, 0.03, 0.15, 0.15)):
    """Fused twist against the scene's truth. Returns a list of problems."""
    truth = truth_twist(scene)
    problems = []
    names = ("VX", "VY", "VZ", "YAW_RATE", "PITCH_RATE")
    fallback = [0] * 5
    regs = reg.Config(scene.regs)
    if regs.prior_valid:
        fallback[0] = regs.prior_speed
        fallback[3] = regs.prior_yaw
    held = 0 if regs.fit3d else 0b10100
    for state in range(5):
        got = fused.twist[state] / 1024
        if (held >> state) & 1:
            if fused.twist[state] != 0:
                problems.append(f"{label}: {names[state]} {got:.4f} in 2-D, expected 0")
            continue
        if (fused.fallback_states >> state) & 1:
            if fused.twist[state] != fallback[state]:
                problems.append(f"{label}: {names[state]} {got:.4f} failed but not at its fallback "
                                f"{fallback[state] / 1024:.4f}")
            continue
        allowed = twist_tolerance(fused.cov, state, floors[state])
        error = abs(got - truth[state])
        if not np.isfinite(error) or error > allowed:
            problems.append(f"{label}: {names[state]} {got:.4f} against truth {truth[state]:.4f}, "
                            f"error {error:.4f} above {allowed:.4f}")
    return problems
