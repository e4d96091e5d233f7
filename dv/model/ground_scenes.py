# Generated road scenes for the ground plane

import math
from dataclasses import dataclass, field

import numpy as np

from . import cal_drive
from . import drive
from .cal_drive import DESC_ADDR, LABEL_BASE, LABEL_STRIDE, LAYOUTS, LIST_BASE, LIST_STRIDE, rotation
from .hem_model import Memory
from .scenes import DOPPLER_LSB, RANGE_LSB, SNR_LSB, TURN, pack_descriptor, pack_record

DEG = math.pi / 180.0
BAM = TURN / 360.0
FRAME_RATE = cal_drive.FRAME_RATE

# Detection kinds of the truth
ROAD = 0
CURB = 1
RAIL = 2
CLUTTER = 3
MOVER = 4
VEHICLE = 5
KIND_NAMES = ("road", "curb", "rail", "clutter", "mover", "vehicle")


@dataclass
class GroundOptions:
    """Settings of a drive over a road (times in s, lengths in m, angles in degrees)."""
    seed: int = 1
    duration: float = 1.0
    layout: str = "six"
    motion: str = "cruise"
    start_speed: float = 15.0
    # mount errors: None draws pitch and roll errors on fewer than half of the radars,
    # else (sensor, yaw, pitch, roll) tuples
    mount_errors: list = None
    max_error: tuple = (0.0, 2.0, 2.0)
    # road returns per radar and their range
    road_count: tuple = (150, 400)
    road_range: tuple = (5.0, 40.0)
    # measurement noise (the targets' drives have elevation and Doppler noise only)
    el_noise: float = 0.2
    az_noise: float = 0.0
    range_noise: float = 0.0
    noise: float = 0.05
    mover_fraction: float = 0.4
    gate_fraction: float = 0.02
    # road furniture: curbs on both sides, a rail on the left
    curb_offset: float = 2.5
    curb_height: float = 0.15
    curbs: bool = True
    rail_offset: float = 3.5
    rail_height: float = 0.6
    rail: bool = True
    # stationary returns above the road (signs, poles, buildings) per road return
    clutter_ratio: float = 0.3
    # body attitude against the road, positive pitch nose down as drive.Truth
    body_pitch: float = 0.0
    body_roll: float = 0.0
    # road height at the vehicle origin in the vehicle frame, the register GROUND_Z
    ground_z: float = 0.0
    # grade change of the road ahead: (distance from the vehicle origin, change of grade in degrees)
    ramp: tuple = None
    # half width of the azimuth sector of the road returns, None for the whole field of view
    narrow: float = None
    # vehicle alongside: (radars, share of each of their lists, speed as a share of the car's), None for none
    vehicle: tuple = None
    vehicle_range: tuple = (1.5, 6.0)
    vehicle_height: tuple = (0.3, 2.0)
    # longest list of a radar beside the vehicle, its other returns thinned to keep the share
    vehicle_list: int = 4096
    budget: int = 32
    early_stop: bool = True
    regs: dict = field(default_factory=dict)

    # base_registers reads these
    fit3d: bool = True


def draw_mount_errors(options, rng):
    """Pitch and roll errors up to max_error on fewer than half of the radars."""
    count = len(LAYOUTS[options.layout])
    errors = [(0.0, 0.0, 0.0)] * count
    if options.mount_errors is not None:
        for sensor, yaw, pitch, roll in options.mount_errors:
            errors[sensor] = (float(yaw), float(pitch), float(roll))
        return errors
    misaligned = max(1, (count - 1) // 2)
    yaw_max, pitch_max, roll_max = options.max_error
    for sensor in rng.permutation(count)[:misaligned]:
        errors[int(sensor)] = (float(rng.uniform(-yaw_max, yaw_max)), float(rng.uniform(-pitch_max, pitch_max)),
                               float(rng.uniform(-roll_max, roll_max)))
    return errors


def attitude(pitch, roll):
    """Ry(pitch) Rx(roll), body to road frame."""
    return rotation(0.0, pitch, roll)


def plane_in_block(normal, offset, mount, error_rotation):
    """(h, a, b) of the plane normal . p = offset as the block sees it from a radar.

    The block places a point at d_block = E^T d_true with E the rotation of
    the actual mount from the configured one, so the plane's normal in block
    coordinates is E^T normal.
    """
    seen = error_rotation.T @ normal
    return ((offset - normal @ mount) / seen[2], -seen[0] / seen[2], -seen[1] / seen[2])


class GroundDrive:
    """Radar frames over a road with furniture, body attitude and mount errors.

    truth of a frame (frame_truth): body pitch and roll against the road
    (rad), the road plane in the vehicle frame (normal, offset, and z = h0 +
    A x + B y), and per radar the plane in the block's coordinates, the
    radar's height above the road, the true rotation error phi (vehicle
    frame, rad) and the detections' kinds and heights above the road.
    """

    def __init__(self, options):
        self.options = options
        self.layout = LAYOUTS[options.layout]
        rng = np.random.default_rng(options.seed)
        along, lateral, grade = cal_drive.motion_profiles(options, rng)
        self.along = along
        self.lateral = lateral
        self.truth = drive.Truth(options, along, lateral, grade)
        self.errors = draw_mount_errors(options, rng)
        self.configured = [rotation(*(angle * DEG for angle in mount[3:6])) for mount in self.layout]
        self.actual = [rotation(*((angle + error) * DEG for angle, error in zip(mount[3:6], self.errors[sensor])))
                       for sensor, mount in enumerate(self.layout)]
        self.error_rotations = [actual @ configured.T for actual, configured in zip(self.actual, self.configured)]
        self.positions = [np.array([round(m[0] * 1024), round(m[1] * 1024), round(m[2] * 1024)]) / 1024.0
                          for m in self.layout]
        self.regs = cal_drive.base_registers(options, self.layout)
        self.frame_seed = int(rng.integers(0, 1 << 62))
        self.count = max(1, int(math.floor(options.duration * FRAME_RATE + 1e-9)))

    # Motion and attitude of a frame
    def state(self, number):
        t = number / FRAME_RATE
        values = self.truth.evaluate([t])
        velocity = values["velocity"][:, 0]
        rates = values["rates"][:, 0]
        accel = float(values["along"][0])
        lat = float(values["lateral"][0])
        pitch = self.options.body_pitch * DEG - drive.PITCH_PER_LONGITUDINAL * accel
        roll = self.options.body_roll * DEG + drive.ROLL_PER_LATERAL * lat
        return {"time": t, "velocity": velocity, "rates": rates, "pitch": pitch, "roll": roll,
                "speed": float(values["speed"][0]), "along": accel, "lateral": lat}

    def road(self, state):
        """Road plane under the vehicle: unit normal and offset in the vehicle frame."""
        normal = attitude(state["pitch"], state["roll"])[2]
        return normal, self.options.ground_z * normal[2]

    def road_height(self, points, normal, offset):
        """Road z below vehicle-frame points (x, y), with the grade change ahead."""
        z = (offset - normal[0] * points[0] - normal[1] * points[1]) / normal[2]
        if self.options.ramp is not None:
            start, change = self.options.ramp
            z = z + np.maximum(points[0] - start, 0.0) * math.tan(change * DEG)
        return z

    def sensor_velocity(self, state, sensor):
        return state["velocity"] + np.cross(state["rates"], self.positions[sensor])

    def frame_truth(self, number):
        state = self.state(number)
        normal, offset = self.road(state)
        radars = []
        for sensor, mount in enumerate(self.positions):
            plane = plane_in_block(normal, offset, mount, self.error_rotations[sensor])
            height = mount[2] - float(self.road_height(mount[:2, None], normal, offset)[0])
            configured = self.layout[sensor]
            phi = error_axis(self.error_rotations[sensor])
            radars.append({"plane": plane, "height": height, "phi": phi, "error": self.errors[sensor],
                           "mount": (configured[0], configured[1], configured[2])})
        return {"state": state, "normal": normal, "offset": offset,
                "road": (offset / normal[2], -normal[0] / normal[2], -normal[1] / normal[2]),
                "planar": self.options.ramp is None, "radars": radars}

    def _points(self, rng, sensor, state, normal, offset):
        """Vehicle-frame points, kinds, heights above the road and target velocities of one radar."""
        options = self.options
        mount = self.positions[sensor]
        yaw = self.layout[sensor][3] * DEG
        fov = self.layout[sensor][6]
        parts = []

        # Road surface between the range limits
        low, high = options.road_count
        count = 0 if high <= 0 else int(rng.integers(low, high + 1))
        if count:
            sector = options.narrow if options.narrow is not None else fov
            bearing = yaw + rng.uniform(-sector, sector, count) * DEG
            wanted = rng.uniform(options.road_range[0], options.road_range[1], count)
            reach = wanted.copy()
            for _ in range(3):
                xy = mount[:2, None] + reach * np.stack([np.cos(bearing), np.sin(bearing)])
                drop = self.road_height(xy, normal, offset) - mount[2]
                reach = np.sqrt(np.maximum(wanted ** 2 - drop ** 2, 1.0))
            xy = mount[:2, None] + reach * np.stack([np.cos(bearing), np.sin(bearing)])
            parts.append((ROAD, xy, np.zeros(count)))

        # Curbs on both sides of the lane
        furniture = max(20, count // 5)
        if options.curbs:
            x = rng.uniform(-25.0, 45.0, furniture)
            side = np.where(rng.random(furniture) < 0.5, 1.0, -1.0)
            xy = np.stack([x, side * options.curb_offset])
            parts.append((CURB, xy, rng.uniform(0.0, options.curb_height, furniture)))

        # Guardrail on the left
        if options.rail:
            x = rng.uniform(-25.0, 45.0, furniture)
            xy = np.stack([x, np.full(furniture, options.rail_offset)])
            parts.append((RAIL, xy, options.rail_height + rng.normal(0.0, 0.03, furniture)))

        # Signs, poles and buildings above the road
        clutter = max(30, int(options.clutter_ratio * max(count, 100)))
        bearing = yaw + rng.uniform(-fov, fov, clutter) * DEG
        reach = rng.uniform(8.0, 120.0, clutter)
        xy = mount[:2, None] + reach * np.stack([np.cos(bearing), np.sin(bearing)])
        lift = np.tan(rng.uniform(1.0, 12.0, clutter) * DEG) * reach + mount[2]
        parts.append((CLUTTER, xy, lift))

        # Moving targets, more than the list keeps, and none beside a vehicle
        stationary = sum(part[1].shape[1] for part in parts)
        movers = int(round(stationary * options.mover_fraction / (1.0 - options.mover_fraction)))
        beside = self.vehicle_share(sensor)
        if beside:
            movers = 0
        bearing = yaw + rng.uniform(-fov, fov, movers) * DEG
        reach = rng.uniform(5.0, 80.0, movers)
        xy = mount[:2, None] + reach * np.stack([np.cos(bearing), np.sin(bearing)])
        parts.append((MOVER, xy, rng.uniform(0.3, 1.2, movers)))

        kinds = np.concatenate([np.full(part[1].shape[1], part[0]) for part in parts])
        xy = np.concatenate([part[1] for part in parts], axis=1)
        above = np.concatenate([part[2] for part in parts])
        z = self.road_height(xy, normal, offset) + above
        points = np.vstack([xy, z])

        # Mover velocities, slow at standstill
        targets = np.zeros((3, kinds.size))
        moving = kinds == MOVER
        slow = abs(state["speed"]) < 0.5
        speed = rng.uniform(0.8, 1.8, kinds.size) if slow else rng.uniform(2.0, 15.0, kinds.size)
        heading = rng.uniform(0.0, 2.0 * math.pi, kinds.size)
        targets[0] = np.where(moving, speed * np.cos(heading), 0.0)
        targets[1] = np.where(moving, speed * np.sin(heading), 0.0)

        # Vehicle alongside, in view and close, at a share of the car's velocity
        if beside:
            share, ratio = beside
            count = 2 * int(round(stationary * share / (1.0 - share))) + 20
            bearing = yaw + rng.uniform(-0.95 * fov, 0.95 * fov, count) * DEG
            reach = rng.uniform(options.vehicle_range[0] + 0.1, options.vehicle_range[1], count)
            height = rng.uniform(*options.vehicle_height, count)
            lift = height + self.road_height(mount[:2, None], normal, offset) - mount[2]
            flat = np.sqrt(np.maximum(reach ** 2 - lift ** 2, 0.01))
            body = mount[:, None] + np.stack([flat * np.cos(bearing), flat * np.sin(bearing), lift])
            height = body[2] - self.road_height(body[:2], normal, offset)
            kinds = np.concatenate([kinds, np.full(count, VEHICLE)])
            points = np.hstack([points, body])
            above = np.concatenate([above, height])
            targets = np.hstack([targets, np.repeat(ratio * state["velocity"][:, None], count, axis=1)])
        return points, kinds, above, targets

    def vehicle_share(self, sensor):
        """(share of the list, speed ratio) of a radar beside the vehicle, else None."""
        if self.options.vehicle is None:
            return None
        radars, share, ratio = self.options.vehicle
        return (share, ratio) if sensor in radars else None

    def frame_detections(self, number):
        """Per radar: record fields as int arrays and the truth of every record, in list order."""
        options = self.options
        rng = np.random.default_rng([self.frame_seed, number])
        state = self.state(number)
        normal, offset = self.road(state)
        radars = []
        for sensor in range(len(self.layout)):
            points, kinds, above, targets = self._points(rng, sensor, state, normal, offset)
            mount = self.positions[sensor]
            offsets = points - mount[:, None]
            distance = np.linalg.norm(offsets, axis=0)
            direction = offsets / distance
            local = self.actual[sensor].T @ direction
            azimuth = np.arctan2(local[1], local[0]) / DEG
            elevation = np.arcsin(np.clip(local[2], -1.0, 1.0)) / DEG
            fov = self.layout[sensor][6]
            seen = (np.abs(azimuth) <= fov) & (np.abs(elevation) < 24.0) & (distance > 1.5) & (distance < 190.0)

            # Keep the share of movers among the returns in view
            stationary = int(np.count_nonzero(seen & (kinds != MOVER) & (kinds != VEHICLE)))
            movers = np.flatnonzero(seen & (kinds == MOVER))
            wanted = int(round(stationary * options.mover_fraction / (1.0 - options.mover_fraction)))
            seen[movers[wanted:]] = False
            beside = self.vehicle_share(sensor)
            if beside:
                share = beside[0]
                others = np.flatnonzero(seen & (kinds != VEHICLE))
                keep = min(others.size, int(options.vehicle_list * (1.0 - share)))
                seen[rng.permutation(others)[keep:]] = False
                vehicle = np.flatnonzero(seen & (kinds == VEHICLE))
                seen[vehicle[int(round(keep * share / (1.0 - share))):]] = False
            order = rng.permutation(np.flatnonzero(seen))
            count = order.size
            azimuth = azimuth[order] + rng.normal(0.0, options.az_noise, count)
            elevation = elevation[order] + rng.normal(0.0, options.el_noise, count)
            distance = distance[order] + rng.normal(0.0, options.range_noise, count)
            v_sensor = self.sensor_velocity(state, sensor)
            doppler = np.einsum("ij,ij->j", direction[:, order], targets[:, order] - v_sensor[:, None])
            doppler = doppler + rng.normal(0.0, options.noise, count)
            fields = {
                "range": np.clip(np.round(distance / RANGE_LSB), 0, 0xFFFF).astype(np.int64),
                "azimuth": np.round(azimuth * BAM).astype(np.int64) & 0xFFFF,
                "elevation": np.round(elevation * BAM).astype(np.int64) & 0xFFFF,
                "doppler": np.clip(np.round(doppler / DOPPLER_LSB), -32768, 32767).astype(np.int64),
                "snr": np.round(rng.uniform(10.0, 40.0, count) / SNR_LSB).astype(np.int64),
                "flags": (rng.random(count) < options.gate_fraction).astype(np.int64),
            }
            radars.append({"fields": fields, "kind": kinds[order], "above": above[order],
                           "points": points[:, order], "velocity": v_sensor})
        return radars

    def frame_memory(self, number, radars=None):
        """Memory image of a frame: descriptors and one detection list per radar."""
        radars = radars if radars is not None else self.frame_detections(number)
        mem = Memory()
        for sensor, radar in enumerate(radars):
            fields = radar["fields"]
            list_addr = LIST_BASE + LIST_STRIDE * sensor
            label_addr = LABEL_BASE + LABEL_STRIDE * sensor
            count = fields["range"].size
            for index in range(count):
                mem.write_beat(list_addr + 16 * index, pack_record(
                    int(fields["range"][index]), int(fields["azimuth"][index]), int(fields["elevation"][index]),
                    int(fields["doppler"][index]), int(fields["snr"][index]), int(fields["flags"][index])))
            mem.write_beat(DESC_ADDR + 16 * sensor, pack_descriptor(list_addr, count, label_addr, True))
        return mem

    def frame_input(self, number):
        """(registers, memory, truth) of a frame; truth holds the detections' kinds as well."""
        radars = self.frame_detections(number)
        truth = self.frame_truth(number)
        for radar, detections in zip(truth["radars"], radars):
            radar["kind"] = detections["kind"]
            radar["above"] = detections["above"]
        return dict(self.regs), self.frame_memory(number, radars), truth


def error_axis(error_rotation):
    """Rotation vector phi of a small rotation, vehicle frame, rad."""
    skew = (error_rotation - error_rotation.T) / 2.0
    return np.array([skew[2, 1], skew[0, 2], skew[1, 0]])


def generate(**settings):
    return GroundDrive(GroundOptions(**settings))


def kinds():
    """Named scenes as functions of a seed, each giving GroundOptions settings."""
    return {
        "level": lambda seed: dict(seed=seed, mount_errors=[]),
        "pitched": lambda seed: dict(seed=seed),
        "front_pitch_rail": lambda seed: dict(seed=seed, layout="front1", mount_errors=[(0, 0.0, 2.0, 0.0)],
                                              rail_offset=2.0),
        "loaded": lambda seed: dict(seed=seed, layout="four", mount_errors=[], body_pitch=-0.3),
        "loaded_pitched": lambda seed: dict(seed=seed, layout="four", mount_errors=[(1, 0.0, 2.0, 0.0)],
                                            body_pitch=-0.3),
        "braking": lambda seed: dict(seed=seed, duration=6.0, motion="mixed", start_speed=20.0),
        "ramp": lambda seed: dict(seed=seed, mount_errors=[], ramp=(15.0, math.degrees(math.atan(0.06)))),
        "standstill": lambda seed: dict(seed=seed, start_speed=0.0),
        "narrow": lambda seed: dict(seed=seed, mount_errors=[], narrow=2.0),
        "no_road": lambda seed: dict(seed=seed, road_count=(0, 0)),
        "roll_errors": lambda seed: dict(seed=seed, layout="four", mount_errors=[(2, 0.0, 0.0, -2.0)]),
    }


def scene(kind, seed, **overrides):
    """GroundDrive of a named scene kind."""
    settings = kinds()[kind](seed)
    settings.update(overrides)
    return generate(**settings)
