# Seeded scene generator

import math

import numpy as np

from . import registers as reg
from .hem_model import Memory, burst_split

# Record quantization
RANGE_LSB = 1.0 / 128
DOPPLER_LSB = 1.0 / 512
SNR_LSB = 1.0 / 256
TURN = 65536

KINDS = (
    "static", "movers", "truck", "odometry_scale", "standstill", "reversing",
    "highway_alias", "tunnel", "guardrail_sign", "all_degenerate", "empty",
    "missing", "short", "all_gated", "random", "truck_alongside", "flat_tunnel", "tunnel_sector",
    "narrow_corner", "turned_mount",
)

# Six-sensor layout as (x, y, z in m, yaw, pitch, roll in degrees, half field of view)
LAYOUT = (
    (3.70, 0.00, 0.55, 0.0, 0.0, 0.0, 60.0),
    (3.45, 0.80, 0.50, 45.0, 0.0, 0.0, 65.0),
    (3.45, -0.80, 0.50, -45.0, 0.0, 0.0, 65.0),
    (1.20, 0.92, 0.60, 90.0, 0.0, 0.0, 60.0),
    (1.20, -0.92, 0.60, -90.0, 0.0, 0.0, 60.0),
    (-0.95, 0.00, 0.65, 180.0, 0.0, 0.0, 60.0),
)

# Corner layout of the truck-alongside case, and its front and rear radars alone
CORNER_LAYOUT = (
    (3.70, 0.00, 0.55, 0.0, 0.0, 0.0, 60.0),
    (3.40, 0.80, 0.50, 45.0, 0.0, 0.0, 60.0),
    (3.40, -0.80, 0.50, -45.0, 0.0, 0.0, 60.0),
    (-0.90, 0.85, 0.60, 135.0, 0.0, 0.0, 60.0),
    (-0.90, -0.85, 0.60, -135.0, 0.0, 0.0, 60.0),
    (-1.00, 0.00, 0.70, 180.0, 0.0, 0.0, 60.0),
)
# Kinds on the corner layout with every fit setting at reset: a vehicle alongside, or a radar whose true
# mount yaw differs from its MOUNT_YAW by the mount error (sensor, degrees)
CORNER_KINDS = ("truck_alongside", "turned_mount")

LAYOUTS = {
    "corner": CORNER_LAYOUT,
    "front_rear": (CORNER_LAYOUT[0], CORNER_LAYOUT[5]) + CORNER_LAYOUT[2:],
}


class Scene:
    def __init__(self, kind, seed):
        self.kind = kind
        self.seed = seed
        self.regs = {}
        self.mem = Memory()
        self.truth = {}
        self.meta = {}


def binary_angle(degrees):
    return int(round(degrees / 360.0 * TURN)) & 0xFFFF


def angle_radians(binary):
    value = binary & 0xFFFF
    if value >= 0x8000:
        value -= 0x10000
    return value * 2.0 * math.pi / TURN


def rotation_float(yaw, pitch, roll):
    """float64 Rz Ry Rx of three binary angles."""
    cy, sy = math.cos(angle_radians(yaw)), math.sin(angle_radians(yaw))
    cp, sp = math.cos(angle_radians(pitch)), math.sin(angle_radians(pitch))
    cr, sr = math.cos(angle_radians(roll)), math.sin(angle_radians(roll))
    rz = np.array([[cy, -sy, 0.0], [sy, cy, 0.0], [0.0, 0.0, 1.0]])
    ry = np.array([[cp, 0.0, sp], [0.0, 1.0, 0.0], [-sp, 0.0, cp]])
    rx = np.array([[1.0, 0.0, 0.0], [0.0, cr, -sr], [0.0, sr, cr]])
    return rz @ ry @ rx


def direction_float(azimuth, elevation, rotation):
    """float64 vehicle-frame direction of quantized record angles."""
    az = angle_radians(azimuth)
    el = angle_radians(elevation)
    sensor = np.array([math.cos(el) * math.cos(az), math.cos(el) * math.sin(az), math.sin(el)])
    return rotation @ sensor


def pack_record(range_raw, azimuth, elevation, doppler, snr, flags):
    value = range_raw & 0xFFFF
    value |= (azimuth & 0xFFFF) << 16
    value |= (elevation & 0xFFFF) << 32
    value |= (doppler & 0xFFFF) << 48
    value |= (snr & 0xFFFF) << 64
    value |= (flags & 0xFFFF) << 80
    return value


def pack_descriptor(list_addr, count, label_addr, enable):
    value = list_addr & ((1 << 40) - 1)
    value |= (count & 0xFFFF) << 48
    value |= (label_addr & ((1 << 40) - 1)) << 64
    value |= (1 if enable else 0) << 127
    return value


def clamp16(value):
    return max(-32768, min(32767, value))


# ---------------------------------------------------------------------------
# Parameters of each kind


def default_params(kind, rng):
    params = {
        "sensors": 6,
        "n": 160,
        "mode": "2d",
        "unfold": False,
        "prior": False,
        "prior_error": 0.0,
        "budget": 128,
        "early_stop": True,
        "seed_reg": int(rng.integers(0, 1 << 32)),
        "noise": 0.05,
        "outlier_fraction": 0.0,
        "gate_fraction": 0.04,
        "desc_errors": None,
        "speed": float(rng.uniform(4.0, 25.0)),
        "yaw_rate": float(rng.uniform(-8.0, 8.0)),
        "vz": 0.0,
        "pitch_rate": 0.0,
        "vunamb": 40.0,
        "az_spread": 1.0,
        "el_spread": 3.0,
        "alias_k": 0,
        "truck_sensor": None,
        "mover_speed": (2.0, 15.0),
        "sign_sensor": None,
        "el_follow": None,
        "snr_max": 40.0,
        "layout": None,
        "vehicle_sensors": (),
        "vehicle_fraction": 0.95,
        "vehicle_ratio": 0.9,
        "vehicle_range": (1.5, 6.0),
        "straight": False,
        "reset_registers": False,
        "az_half": None,
        "el_sigma": None,
        "el_band": None,
        "mount_error": (),
        "registers": {},
    }
    if kind == "movers":
        params["outlier_fraction"] = 0.4
    elif kind == "truck":
        params.update(prior=True, truck_sensor=3, speed=float(rng.uniform(15.0, 25.0)),
                      yaw_rate=float(rng.uniform(-1.0, 1.0)), outlier_fraction=0.1)
    elif kind == "odometry_scale":
        params.update(prior=True, outlier_fraction=0.2)
        params["prior_error"] = 0.01 * params["speed"]
    elif kind == "standstill":
        params.update(speed=0.0, yaw_rate=0.0, prior=True, outlier_fraction=0.1,
                      mover_speed=(0.8, 1.8))
    elif kind == "reversing":
        params.update(speed=-float(rng.uniform(1.0, 3.0)), yaw_rate=float(rng.uniform(-5.0, 5.0)),
                      outlier_fraction=0.25, mover_speed=(0.8, 1.8))
    elif kind == "highway_alias":
        params.update(speed=float(rng.uniform(30.0, 40.0)), yaw_rate=float(rng.uniform(-2.0, 2.0)),
                      unfold=True, alias_k=3, vunamb=float(rng.uniform(12.0, 16.0)),
                      prior=bool(rng.integers(0, 2)), outlier_fraction=0.15)
    elif kind == "tunnel":
        params.update(az_spread=0.06, el_spread=0.0)
    elif kind == "guardrail_sign":
        params.update(az_spread=0.08, el_spread=0.0, mode="3d", sign_sensor=0)
    elif kind == "all_degenerate":
        params.update(az_spread=0.03, el_spread=0.0)
    elif kind == "empty":
        params["n"] = [0 if rng.random() < 0.5 else 96 for _ in range(6)]
        params["n"][int(rng.integers(0, 6))] = 0
    elif kind == "missing":
        kinds = ["disabled", "count4097", "misaligned"]
        errors = [None] * 6
        for sensor, error in zip(rng.permutation(6)[:3], kinds):
            errors[int(sensor)] = error
        params["desc_errors"] = errors
    elif kind == "short":
        params["n"] = [0, 1, 2, 3, int(rng.integers(0, 4)), int(rng.integers(0, 4))]
    elif kind == "all_gated":
        params["gate_fraction"] = 1.0
    elif kind == "random":
        params.update(
            sensors=int(rng.integers(1, 7)),
            n=int(rng.integers(8, 400)),
            mode="3d" if rng.random() < 0.3 else "2d",
            prior=bool(rng.integers(0, 2)),
            budget=int(rng.integers(1, 257)),
            early_stop=bool(rng.integers(0, 2)),
            outlier_fraction=float(rng.uniform(0.0, 0.5)),
            noise=float(rng.uniform(0.02, 0.1)),
            gate_fraction=float(rng.uniform(0.0, 0.2)),
        )
        if rng.random() < 0.25:
            params.update(unfold=True, alias_k=int(rng.integers(0, 4)),
                          vunamb=float(rng.uniform(12.0, 30.0)))
    elif kind in CORNER_KINDS:
        params.update(n=200, mode="3d", prior=True, budget=256, speed=float(rng.uniform(20.0, 30.0)),
                      yaw_rate=0.0, outlier_fraction=0.1, gate_fraction=0.0, layout="corner",
                      vehicle_sensors=(2,), straight=True, reset_registers=True)
        if kind == "turned_mount":
            params.update(vehicle_sensors=(), mount_error=((1, 6.0),))
    if params["mode"] == "3d":
        if params["el_spread"] > 0.0:
            params["el_spread"] = 12.0
        params["vz"] = float(rng.uniform(-0.3, 0.3))
        params["pitch_rate"] = float(rng.uniform(-2.0, 2.0))
    if kind in CORNER_KINDS:
        params["el_spread"] = 5.0

    # Narrow sectors about the boresight, driving straight unless a curve is given
    if kind == "flat_tunnel":
        params.update(sensors=2, n=120, mode="3d", budget=32, layout="corner", az_half=2.5, el_sigma=0.25,
                      outlier_fraction=0.05, speed=float(rng.uniform(15.0, 25.0)), straight=True,
                      registers={reg.SPAN_MIN: 0x104})
    elif kind == "tunnel_sector":
        params.update(sensors=1, n=150, mode="3d", budget=64, prior=True, layout="corner",
                      az_half=float(rng.uniform(0.5, 2.0)), el_band=(0.05, 1.05), outlier_fraction=0.05,
                      speed=float(rng.uniform(10.0, 35.0)), straight=True,
                      registers={reg.INLIER_THR: 77, reg.MOVE_THR: 103, reg.SPAN_MIN: 0x104})
    elif kind == "narrow_corner":
        params.update(sensors=2, n=120, budget=64, layout="corner", az_half=2.0, el_sigma=0.25,
                      outlier_fraction=0.05, speed=20.0, yaw_rate=5.0,
                      registers={reg.SPREAD_COS: int(round(math.cos(math.radians(0.5)) * (1 << 17)))})
    return params


# ---------------------------------------------------------------------------
# Generation


def sensor_velocity(params, position):
    """Vehicle-frame velocity of a sensor at a lever arm, in m/s."""
    yaw_rate = math.radians(params["yaw_rate"])
    pitch_rate = math.radians(params["pitch_rate"])
    omega = np.array([0.0, pitch_rate, yaw_rate])
    body = np.array([params["speed"], 0.0, params["vz"]])
    return body + np.cross(omega, position)


def wrap_doppler(value, vunamb):
    period = 2.0 * vunamb
    return value - period * math.floor((value + vunamb) / period)


def make_detection(rng, params, sensor, rotation, v_sensor, fov, mover, truck_near, vehicle=False):
    """One detection as (record fields, truth)."""
    az_half = fov * params["az_spread"]
    centre = 0.0
    if params["az_half"] is not None:
        az_half = params["az_half"]
    elif params["az_spread"] < 0.5:
        centre = params["az_centre"][sensor]
    if vehicle:
        azimuth_deg = float(rng.uniform(-az_half, az_half))
        spread = params["el_spread"]
        elevation_deg = float(rng.uniform(-spread, spread)) if spread > 0.0 else 0.0
        target = params["vehicle_ratio"] * np.array([params["speed"], 0.0, params["vz"]])
        range_m = float(rng.uniform(*params["vehicle_range"]))
    elif truck_near:
        azimuth_deg = float(rng.uniform(-35.0, 35.0))
        elevation_deg = float(rng.uniform(-3.0, 3.0))
        target = np.array([params["speed"] + float(rng.uniform(-0.5, 0.5)), 0.0, 0.0])
        range_m = float(rng.uniform(1.5, 6.0))
    else:
        azimuth_deg = centre + float(rng.uniform(-az_half, az_half))
        spread = params["el_spread"]
        elevation_deg = float(rng.uniform(-spread, spread)) if spread > 0.0 else 0.0
        if params["el_sigma"] is not None:
            elevation_deg = float(rng.normal(0.0, params["el_sigma"]))
        elif params["el_band"] is not None:
            elevation_deg = float(rng.uniform(*params["el_band"]))
        range_m = float(rng.uniform(2.0, 150.0))
        target = np.zeros(3)
        if mover:
            low, high = params["mover_speed"]
            heading = float(rng.uniform(0.0, 2.0 * math.pi))
            speed = float(rng.uniform(low, high))
            target = np.array([speed * math.cos(heading), speed * math.sin(heading), 0.0])
    azimuth = binary_angle(azimuth_deg)
    elevation = binary_angle(elevation_deg)

    # Make uz a fixed multiple of uy in the sensor frame
    if params["el_follow"] is not None and not truck_near:
        elevation = binary_angle(math.degrees(math.atan(params["el_follow"] * math.sin(angle_radians(azimuth)))))
    u = direction_float(azimuth, elevation, rotation)

    # Doppler with noise and aliasing
    stationary = -float(u @ v_sensor)
    true_doppler = float(u @ (target - v_sensor))
    measured = true_doppler + float(rng.normal(0.0, params["noise"]))
    folded = wrap_doppler(measured, params["vunamb"])
    doppler = clamp16(int(round(folded / DOPPLER_LSB)))
    fields = {
        "range": min(0xFFFF, int(round(range_m / RANGE_LSB))),
        "azimuth": azimuth,
        "elevation": elevation,
        "doppler": doppler,
        "snr": int(round(float(rng.uniform(min(10.0, params["snr_max"] - 0.5), params["snr_max"])) / SNR_LSB)),
        "flags": 0,
    }
    truth = {
        "kind": "moving" if (mover or truck_near or vehicle) else "static",
        "radial": float(u @ target),
        "stationary_doppler": stationary,
        "measured_doppler": measured,
        "gate": None,
    }
    return fields, truth


def apply_gate(rng, fields, truth, regs_values):
    """Turn an accepted record into a gated one of a random kind."""
    kind = ("invalid", "range", "snr", "elev")[int(rng.integers(0, 4))]
    if kind == "invalid":
        fields["flags"] |= 1 | (int(rng.integers(0, 0x8000)) << 1)
    elif kind == "range":
        if rng.random() < 0.5 and regs_values["range_min"] > 0:
            fields["range"] = int(rng.integers(0, regs_values["range_min"]))
        else:
            fields["range"] = int(rng.integers(regs_values["range_max"] + 1, 0x10000))
    elif kind == "snr":
        fields["snr"] = int(rng.integers(0, regs_values["snr_min"]))
    else:
        magnitude = int(rng.integers(regs_values["elev_max"] + 1, 0x8001))
        fields["elevation"] = (magnitude if rng.random() < 0.5 else -magnitude) & 0xFFFF
    truth["gate"] = kind


def generate(kind, seed, **overrides):
    """Scene of a named kind, fully determined by the seed and overrides."""
    if kind not in KINDS:
        raise ValueError(f"unknown scene kind {kind}")
    rng = np.random.default_rng(seed)
    params = default_params(kind, rng)
    for key, value in overrides.items():
        if key not in params:
            raise ValueError(f"unknown scene override {key}")
        params[key] = value
    if overrides.get("mode") == "3d" and "el_spread" not in overrides and params["el_spread"] > 0.0 \
            and kind not in CORNER_KINDS:
        params["el_spread"] = 12.0
        if "vz" not in overrides:
            params["vz"] = float(rng.uniform(-0.3, 0.3))
        if "pitch_rate" not in overrides:
            params["pitch_rate"] = float(rng.uniform(-2.0, 2.0))
    if params["mode"] == "2d" or params["straight"]:
        params["vz"] = 0.0
        params["pitch_rate"] = 0.0
    if params["straight"]:
        params["yaw_rate"] = 0.0
    layout = LAYOUTS[params["layout"]] if params["layout"] else LAYOUT
    sensor_count = params["sensors"]
    if not 1 <= sensor_count <= 6:
        raise ValueError("sensors must be 1 to 6")
    counts = params["n"] if isinstance(params["n"], (list, tuple)) else [params["n"]] * 6
    params["az_centre"] = [float(rng.uniform(-30.0, 30.0)) for _ in range(6)]

    scene = Scene(kind, seed)
    regs = scene.regs
    sigma = max(params["noise"], 0.01)

    # Frame configuration
    fit3d = params["mode"] == "3d"
    mode = (1 if fit3d else 0) | (2 if params["unfold"] else 0) | (4 if params["early_stop"] else 0)
    mode |= 8 if params["prior"] else 0
    mode |= sensor_count << 4
    mode |= (params["alias_k"] & 3) << 8
    regs[reg.MODE] = mode
    regs[reg.BUDGET] = params["budget"]
    regs[reg.SEED] = params["seed_reg"] & 0xFFFFFFFF
    high = int(rng.integers(0, 256))
    base = (high << 32) | (int(rng.integers(0, 0x800)) << 20)
    desc_addr = base + 0x80 * int(rng.integers(0, 32))
    ego_addr = base + 0x2000 + 0x80 * int(rng.integers(0, 32))
    regs[reg.DESC_ADDR_LO] = desc_addr & 0xFFFFFFFF
    regs[reg.DESC_ADDR_HI] = desc_addr >> 32
    regs[reg.EGO_ADDR_LO] = ego_addr & 0xFFFFFFFF
    regs[reg.EGO_ADDR_HI] = ego_addr >> 32
    gates = {"range_min": 128, "range_max": 200 * 128, "snr_min": 8 * 256, "elev_max": binary_angle(25.0)}
    regs[reg.GATE_RANGE] = gates["range_min"] | (gates["range_max"] << 16)
    regs[reg.GATE_SNR] = gates["snr_min"]
    regs[reg.GATE_ELEV] = gates["elev_max"]
    threshold = max(1, int(round(3.0 * sigma / DOPPLER_LSB)))
    regs[reg.INLIER_THR] = threshold
    regs[reg.MOVE_THR] = max(threshold, int(round(3.5 * sigma / DOPPLER_LSB)))
    regs[reg.SPREAD_COS] = int(round(math.cos(math.radians(10.0)) * (1 << 17)))
    regs[reg.COND_THR] = 0x200 if fit3d else 0x800
    regs[reg.SPAN_MIN] = 4 | ((2 if fit3d else 1) << 8)
    prior_speed = params["speed"] + params["prior_error"]
    regs[reg.PRIOR_SPEED] = int(round(prior_speed * 1024)) & 0xFFFFF
    regs[reg.PRIOR_YAW] = int(round(params["yaw_rate"] * 1024)) & 0xFFFFF
    regs[reg.ENVELOPE] = 1024
    vunamb_raw = int(round(params["vunamb"] / DOPPLER_LSB))
    regs[reg.ALIAS_STEP] = vunamb_raw if params["alias_k"] else 0
    regs[reg.CONSENSUS] = 0x20 | (0x4D << 8)
    regs[reg.MIN_INLIERS] = 8
    for sensor in range(6):
        x, y, z, yaw, pitch, roll, _ = layout[sensor]
        regs[reg.sensor_reg(reg.MOUNT_X, sensor)] = int(round(x * 1024)) & 0xFFFF
        regs[reg.sensor_reg(reg.MOUNT_Y, sensor)] = int(round(y * 1024)) & 0xFFFF
        regs[reg.sensor_reg(reg.MOUNT_Z, sensor)] = int(round(z * 1024)) & 0xFFFF
        regs[reg.sensor_reg(reg.MOUNT_YAW, sensor)] = binary_angle(yaw)
        regs[reg.sensor_reg(reg.MOUNT_PITCH, sensor)] = binary_angle(pitch)
        regs[reg.sensor_reg(reg.MOUNT_ROLL, sensor)] = binary_angle(roll)
        regs[reg.sensor_reg(reg.VUNAMB, sensor)] = vunamb_raw
    params["vunamb"] = vunamb_raw * DOPPLER_LSB

    # Leave the fit settings at their reset values
    if params["reset_registers"]:
        for offset in (reg.GATE_RANGE, reg.GATE_SNR, reg.GATE_ELEV, reg.INLIER_THR, reg.MOVE_THR, reg.SPREAD_COS,
                       reg.COND_THR, reg.SPAN_MIN, reg.ENVELOPE, reg.ALIAS_STEP, reg.CONSENSUS, reg.MIN_INLIERS):
            del regs[offset]
        for sensor in range(6):
            del regs[reg.sensor_reg(reg.VUNAMB, sensor)]

    # Sensors
    truth_sensors = []
    list_addr = {}
    label_addr = {}
    descriptors = []
    regs.update(params["registers"])
    mount_error = dict(params["mount_error"])
    for sensor in range(sensor_count):
        x, y, z, yaw, pitch, roll, fov = layout[sensor]
        position = np.array([round(x * 1024) / 1024, round(y * 1024) / 1024, round(z * 1024) / 1024])

        # Turn the true mount, not MOUNT_YAW, by the mount error
        true_yaw = yaw + mount_error.get(sensor, 0.0)
        rotation = rotation_float(binary_angle(true_yaw), binary_angle(pitch), binary_angle(roll))
        v_sensor = sensor_velocity(params, position)
        count = int(counts[sensor])
        records = []
        detections = []
        vehicle_records = set()
        if sensor in params["vehicle_sensors"]:
            share = params["vehicle_fraction"]
            if isinstance(share, (tuple, list)):
                share = float(rng.uniform(*share))
            vehicle_records = set(int(index) for index in rng.permutation(count)[:int(round(share * count))])
        for index in range(count):
            vehicle = index in vehicle_records
            truck_near = params["truck_sensor"] == sensor and rng.random() < 0.6
            mover = (not truck_near) and not vehicle_records and rng.random() < params["outlier_fraction"]
            fields, truth = make_detection(rng, params, sensor, rotation, v_sensor, fov, mover, truck_near, vehicle)
            if params["sign_sensor"] == sensor and index < 2:
                fields["elevation"] = binary_angle(10.0)
                fields["azimuth"] = binary_angle(params["az_centre"][sensor])
                u = direction_float(fields["azimuth"], fields["elevation"], rotation)
                truth["stationary_doppler"] = -float(u @ v_sensor)
                truth["measured_doppler"] = truth["stationary_doppler"] + float(rng.normal(0.0, params["noise"]))
                folded = wrap_doppler(truth["measured_doppler"], params["vunamb"])
                fields["doppler"] = clamp16(int(round(folded / DOPPLER_LSB)))
            if rng.random() < params["gate_fraction"]:
                apply_gate(rng, fields, truth, gates)
            records.append(pack_record(**{
                "range_raw": fields["range"], "azimuth": fields["azimuth"],
                "elevation": fields["elevation"], "doppler": fields["doppler"],
                "snr": fields["snr"], "flags": fields["flags"]}))
            detections.append(truth)

        # Addresses and descriptor
        list_base = base + 0x100000 + sensor * 0x20000 + 16 * int(rng.integers(0, 256))
        label_base = base + 0x300000 + sensor * 0x8000 + 16 * int(rng.integers(0, 256))
        for index, record in enumerate(records):
            scene.mem.write_beat(list_base + 16 * index, record)
        error = (params["desc_errors"] or [None] * 6)[sensor]
        descriptor_count = count
        enable = True
        descriptor_list = list_base
        descriptor_label = label_base
        if error == "disabled":
            enable = False
        elif error == "count4097":
            descriptor_count = 4097
        elif error == "misaligned":
            if rng.random() < 0.5:
                descriptor_list |= 8
            else:
                descriptor_label |= 4
        elif error is not None:
            raise ValueError(f"unknown descriptor error {error}")
        reserved = int(rng.integers(0, 256)) << 40
        value = pack_descriptor(descriptor_list, descriptor_count, descriptor_label, enable) | reserved
        scene.mem.write_beat(desc_addr + 16 * sensor, value)
        descriptors.append(value)
        list_addr[sensor] = list_base
        label_addr[sensor] = label_base
        truth_sensors.append({
            "velocity": v_sensor,
            "velocity_raw": tuple(int(round(c * 2048)) for c in v_sensor),
            "detections": detections,
            "count": count,
            "descriptor_error": error,
            "list_bursts": len(burst_split(list_base, count)),
            "label_bursts": len(burst_split(label_base, (count + 3) // 4)),
        })

    scene.truth = {
        "speed": params["speed"],
        "yaw_rate": params["yaw_rate"],
        "vz": params["vz"],
        "pitch_rate": params["pitch_rate"],
        "sigma": params["noise"],
        "sensors": truth_sensors,
    }
    scene.meta = {
        "params": params,
        "desc_addr": desc_addr,
        "ego_addr": ego_addr,
        "list_addr": list_addr,
        "label_addr": label_addr,
        "descriptors": descriptors,
    }
    return scene
