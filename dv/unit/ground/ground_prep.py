#!/usr/bin/env python3
"""Ground unit test vectors: frames, sensor lists, engine answers and expected results from the ground model."""

import argparse
import math
import random
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import ground, hem_model  # noqa: E402
from model.registers import CAL_CLEAR, INLIER_THR, MAX_SENSORS, MODE, MOUNT_PITCH, MOUNT_ROLL, MOUNT_X, \
    MOUNT_Y, MOUNT_YAW, MOUNT_Z, VUNAMB, Config, sensor_reg  # noqa: E402

COS_MAX = (1 << 17) - 1
VEL_LIMIT = (1 << 19) - 1
DEG = math.pi / 180.0
SCENES = ("random", "seeds", "fused", "clears", "reset", "noground", "backpressure", "full")

# Radar positions (m) and boresights (degrees) of a six-radar car
LAYOUT = ((3.7, 0.8, 0.0), (3.7, -0.8, 0.0), (3.5, 0.9, 70.0), (3.5, -0.9, -70.0),
          (-0.9, 0.9, 135.0), (-0.9, -0.9, -135.0))


def bits(value, width):
    return value & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= bits(value, width) << (width * index)
    return word


def clamp(value, limit):
    return max(-limit - 1, min(limit, value))


# ---------------------------------------------------------------------------
# Sensor lists


class Radar:
    """Mount and road plane of one radar over the frames of a test."""

    def __init__(self, rng, sensor):
        x, y, boresight = LAYOUT[sensor]
        self.mount = [round(x * 1024), round(y * 1024), round(rng.uniform(0.35, 0.8) * 1024),
                      round(boresight * 65536 / 360) & 0xFFFF, 0, 0]
        self.boresight = boresight
        self.pitch = rng.choice((0.0, 0.0, rng.uniform(-2.5, 2.5)))
        self.roll = rng.choice((0.0, 0.0, rng.uniform(-2.5, 2.5)))
        self.height_error = rng.uniform(-0.05, 0.05)

    def plane(self, ground_z, body):
        """True plane (h m, a, b) seen by the radar."""
        h = ground_z / 1024 - self.mount[2] / 1024 - self.height_error
        return h, math.tan((self.pitch + body[0]) * DEG), -math.tan((self.roll + body[1]) * DEG)


def direction(dx, dy, dz):
    rho = math.sqrt(dx * dx + dy * dy + dz * dz)
    return rho, tuple(clamp(round(c / rho * (1 << 17)), COS_MAX) for c in (dx, dy, dz))


def doppler_of(u, velocity, noise, rng, vunamb, unfold):
    p = u[0] * velocity[0] + u[1] * velocity[1] + u[2] * velocity[2]
    doppler = round(-p / (1 << 19)) + round(rng.gauss(0, noise))
    if unfold:
        doppler = (doppler + vunamb) % (2 * vunamb) - vunamb
    return clamp(doppler, 32767)


def road_list(rng, radar, plane, velocity, count, vunamb, unfold, shape):
    """Road returns on the plane, with clutter, movers, far returns and rejected entries."""
    h, a, b = plane
    sector = 10.0 if shape == "line" else 60.0
    entries = []
    for _ in range(count):
        kind = rng.random()
        rho = {"near": rng.uniform(1.0, 12.0), "full": rng.uniform(60.0, 63.9)}.get(shape, rng.uniform(2.0, 48.0))
        azimuth = (radar.boresight + rng.uniform(-sector, sector)) * DEG
        if shape == "line":
            azimuth = radar.boresight * DEG
        r = rho
        for _ in range(3):
            dz = h + a * r * math.cos(azimuth) + b * r * math.sin(azimuth)
            r = math.sqrt(max(rho * rho - dz * dz, 0.01))
        dx, dy = r * math.cos(azimuth), r * math.sin(azimuth)
        dz = h + a * dx + b * dy + rng.gauss(0, 0.03)
        if kind < 0.12 and shape != "full":
            dz += rng.uniform(0.2, 3.0)
        rho, u = direction(dx, dy, dz)
        moving = kind > 0.92 and shape != "full"
        doppler = doppler_of(u, velocity, 30, rng, vunamb, unfold)
        if moving:
            doppler = clamp(doppler + rng.choice((-1, 1)) * rng.randint(400, 4000), 32767)
        weight = 0 if rng.random() < 0.08 else rng.randint(1, 255)
        rho_word = min(0xFFFF, round(rho * 128))
        if shape == "full":
            weight = 255
        elif rng.random() < 0.01:
            rho_word = rng.choice((0, 0xFFFF))
        entries.append({"u": u, "doppler": doppler, "weight": weight, "range": rho_word})
    return entries


def entry_word(entry):
    ux, uy, uz = entry["u"]
    word = bits(ux, 18) | bits(uy, 18) << 18 | bits(uz, 18) << 36
    word |= bits(entry["doppler"], 16) << 54
    word |= entry["weight"] << 70
    word |= (1 if entry["weight"] > 0 else 0) << 78
    word |= entry["range"] << 79
    return word


# ---------------------------------------------------------------------------
# Frame settings


def ground_settings(rng, scene):
    """Register dict of the ground configuration, reset values or random legal ones."""
    regs = {}
    if scene == "full":
        wide = 0xFFF | 0xFFFF << 16
        return {ground.GND_WINDOW: 8192 << 16, ground.GND_GATE1: wide, ground.GND_GATE2: wide,
                ground.GND_FIT: 0x3FFF | 4 << 16}
    if scene == "seeds":
        return {ground.GND_FIT: 13 | rng.choice((20, 20, 60, 150)) << 16}
    if rng.random() < (0.6 if scene == "fused" else 0.3):
        return regs
    low = rng.choice((0, 128, 640, rng.randint(0, 2000)))
    high = rng.choice((8192, 5120, rng.randint(low + 200, 8192)))
    regs[ground.GND_WINDOW] = low | high << 16
    for offset in (ground.GND_GATE1, ground.GND_GATE2, ground.GND_BAND):
        angle = rng.choice((0, 0x5B, 0xB6, rng.randint(0, 0xFFF)))
        floor = rng.choice((0, 19, 38, rng.randint(0, 200)))
        regs[offset] = angle | floor << 16
    huber = rng.choice((0, 1, 13, rng.randint(1, 0x3FFF)))
    least = rng.choice((4, 20, rng.randint(4, 60)))
    regs[ground.GND_FIT] = huber | least << 16
    regs[ground.GND_NOISE] = rng.choice((0, 4, rng.randint(0, 0xFFFF)))
    regs[ground.GND_STRAY] = rng.choice((0x26, 0x10, rng.randint(0, 0xFFF))) | \
        rng.choice((0x22, 10, rng.randint(0, 400))) << 16
    regs[ground.GND_SUSPECT] = rng.choice((0x24, 0x8, rng.randint(0, 0xFFF)))
    regs[ground.GND_FRAME_GATE] = rng.choice((0x5B, 0x10, 0, rng.randint(0, 0xFFF)))
    return regs


def control_word(rng, enable, record):
    return int(enable) | int(record) << 1 | rng.randint(0, 15) << 8 | rng.randint(0, 15) << 12 | \
        rng.choice((0, 1, 2, 4, rng.randint(0, 15))) << 16


# ---------------------------------------------------------------------------
# Model run of a frame


def engine_answer(job, kind):
    """valid, plane, held, words of a pass job's answer, zero where the job gives no plane."""
    if not job["valid"]:
        return 0, 0, 0, 0
    plane = pack(job["fixed"], 18)
    words = 0
    if kind == 1:
        values = job["words"]
        words = values[0] | values[1] << 32 | values[2] << 64 | values[4] << 96 | bits(job["eh"], 16) << 128
    return 1, plane, (job["held"] >> 1) & 3, words


def hand_over_words(fit, previous=None):
    """G_HEIGHT, G_SLOPE_X, G_SLOPE_Y, G_STAT, G_FLAGS and G_VAR as a sensor's hand-over leaves them."""
    if fit is None:
        return previous if previous is not None else [0] * 6
    words = fit["words"]
    return [words[0], words[1], words[2], words[3], fit["flags"], words[4]]


def sensor_run(unit, cfg, settings, sensor, entries, velocity):
    """Both passes of a sensor against a labeling velocity, pass 1 against the sensor's current seed."""
    lanes = ground.Lanes(entries)
    period = hem_model.wrap_constants(cfg.vunamb[sensor])[0] if cfg.unfold else 0
    return ground.sensor_fit(lanes, velocity, cfg.t, period, settings, unit.sensors[sensor].seed,
                             ground.nominal_height(cfg, settings, sensor), cfg.mount_z[sensor])


def fit_jobs(tag, sensor, fit, settings):
    """Job lines of a sensor's two passes."""
    lines = []
    for kind, sums, job, held_in in ((0, fit["pass1"], fit["job1"], 0),
                                     (1, fit["pass2"], fit["job2"], fit["job1"]["held"])):
        if sums is None:
            break
        valid, plane, held, words = engine_answer(job, kind)
        lines.append(f"{tag} {kind} {sensor} {sums['n']:x} {int(sums['n'] >= settings.min_count)} "
                     f"{(held_in >> 1) & 3:x} {pack(sums['sums'], 48):x} 0 0 "
                     f"{valid} {plane:x} {held:x} {words:x} 0 0 0 0")
    return lines


def run_frame(unit, frame, out):
    """Model of one frame on the unit's state; writes the frame's block and returns the new state."""
    regs = frame["regs"]
    cfg = Config(regs)
    settings = ground.Settings(regs)
    setup = SimpleNamespace(apply=frame["apply"], corr=[(c,) for c in frame["corr"]])
    unit, clear, z_changed = ground.start(unit, regs, setup)
    ground_frame = bool(settings.enable and cfg.fit3d)
    band = ground.slope(settings.band[0]) | settings.band[1] << 16
    window = regs.get(ground.GND_WINDOW, ground.RESETS[ground.GND_WINDOW])
    sensors = frame["sensors"]

    # Passes and jobs of every sensor with a ground fit, each pass 1 against the seed of the frame start
    fits = [None] * cfg.sensor_count
    jobs = []
    hand_overs = {}
    for sensor in range(cfg.sensor_count):
        item = sensors[sensor]
        item["run"] = ground_frame and not item["skip"] and item["3d"] and item["vel_valid"]
        item["gvalid"] = 0
        item["plane"] = 0
        if item["run"]:
            fits[sensor] = sensor_run(unit, cfg, settings, sensor, item["entries"], item["vel"])
            jobs += fit_jobs("J", sensor, fits[sensor], settings)
            if fits[sensor]["valid"]:
                item["gvalid"] = 1
                item["plane"] = pack(fits[sensor]["job2"]["fixed"], 18)
        hand_overs[sensor] = hand_over_words(fits[sensor])
    first_words = dict(hand_overs)

    # Relabel passes: a sensor with a ground fit replaces its results
    relabels = []
    for sensor in frame["vote"]:
        item = sensors[sensor]
        again = item["relabel"]
        again["run"] = ground_frame and not again["skip"] and item["3d"]
        again["gvalid"] = 0
        again["plane"] = 0
        fit = None
        if again["run"]:
            fit = sensor_run(unit, cfg, settings, sensor, item["entries"], again["vel"])
            jobs += fit_jobs("K", sensor, fit, settings)
            fits[sensor] = fit
            if fit["valid"]:
                again["gvalid"] = 1
                again["plane"] = pack(fit["job2"]["fixed"], 18)
        hand_overs[sensor] = hand_over_words(fit, hand_overs[sensor])
        relabels.append((sensor, list(hand_overs[sensor])))

    # Seeds and miss counts from the final planes, once at the start of the fused job
    for sensor in range(cfg.sensor_count):
        fit = fits[sensor]
        ground.next_seed(unit.sensors[sensor], fit, settings.seed_hold)
        if fit is not None:
            unit.planes[sensor] = {"valid": fit["valid"], "words": fit["words"]}
            unit.flags[sensor] = fit["flags"]

    # Fused job and its integer end
    detail = ""
    if ground_frame:
        fused = ground.fused_job(fits, cfg, settings)
        road = ground.road_words(fused)
        planes_mask = sum(1 << s for s in fused["valid"])
        held_all = sum(((fits[s]["job2"]["held"] >> 1) & 3) << (2 * s) for s in fused["valid"])
        suspects = sum(1 << s for s in fused["suspects"])
        refs = sum(1 << s for s, value in fused["references"].items() if value[1])
        rows = 0
        for s, row in fused["rows"].items():
            rows |= sum(1 << (2 * s + r) for r in row["rows"])
        jobs.append(f"J 2 0 0 0 0 0 {planes_mask:x} {held_all:x} 0 0 0 0 {pack(road, 32):x} "
                    f"{suspects:x} {refs:x} {rows:x}")
        passed, cal_rows = ground.finish_fused(unit, fits, fused, settings, cfg.sensor_count)
        cal_mask = 0
        for s, row in enumerate(cal_rows):
            if row is not None:
                cal_mask |= sum(1 << (2 * s + r) for r in row["rows"])
        detail = f"{len(fused['valid'])} planes, suspects {suspects:02x}, gate {'pass' if passed else 'fail'}"
    else:
        passed, cal_mask = True, 0

    # Record and its response
    record = None
    if ground_frame and settings.record:
        beats = ground.record_beats(unit, cfg.sensor_count)
        record = (len(beats), pack(beats, 128))
        if frame["bresp_err"]:
            unit.wr_err = min(ground.COUNTER_MAX, unit.wr_err + 1)
            unit.wr_err_flag = True

    # Frame block
    mode = cfg.regs[MODE]
    lines = [f"F {frame['index']} {regs.get(ground.GND_CTRL, ground.RESETS[ground.GND_CTRL]):x} "
             f"{window:x} {ground.register(regs, ground.GND_GATE1):x} {ground.register(regs, ground.GND_GATE2):x} "
             f"{ground.register(regs, ground.GND_BAND):x} {ground.register(regs, ground.GND_FIT):x} "
             f"{ground.register(regs, ground.GND_STRAY):x} {ground.register(regs, ground.GND_FRAME_GATE):x} "
             f"{settings.rec_addr:x} {settings.ground_z & 0xFFFF:x} {mode & 1} {cfg.sensor_count} {cfg.unfold} "
             f"{cfg.t:x} {clear:x} {int(z_changed)} {frame['apply']} {frame['reset_at']} {frame['bresp_err']} "
             f"{band:x}",
             "M " + " ".join(f"{cfg.mount_z[s] & 0xFFFF:x}" for s in range(MAX_SENSORS)),
             "V " + " ".join(f"{cfg.vunamb[s]:x}" for s in range(MAX_SENSORS)),
             "W " + " ".join(f"{hem_model.wrap_constants(cfg.vunamb[s])[2]:x}" for s in range(MAX_SENSORS)),
             f"C {pack(frame['corr'], 48):x}"]
    for sensor in range(cfg.sensor_count):
        item = sensors[sensor]
        lines.append(f"S {sensor} {len(item['entries']):x} {int(item['skip'])} {int(item['vel_valid'])} "
                     f"{pack(item['vel'], 20):x} {item['address']:x} {int(item['3d'])} {int(item['run'])} "
                     f"{item['gvalid']} {item['plane']:x} {pack(first_words[sensor], 32):x}")
        lines.extend(f"{entry_word(entry):024x}" for entry in item["entries"])
    lines.append(f"O {sum(1 << s for s in frame['vote']):x}")
    for sensor, words in relabels:
        again = sensors[sensor]["relabel"]
        lines.append(f"L {sensor} {int(again['skip'])} {pack(again['vel'], 20):x} {int(again['run'])} "
                     f"{again['gvalid']} {again['plane']:x} {pack(words, 32):x}")
    lines.extend(jobs)
    readouts = unit.readouts()
    sensor_words = []
    for s in range(MAX_SENSORS):
        base = ground.G_BASE + ground.G_STRIDE * s
        sensor_words += [readouts[base + offset] for offset in (ground.G_HEIGHT, ground.G_SLOPE_X, ground.G_SLOPE_Y,
                                                                ground.G_STAT, ground.G_FLAGS, ground.G_VAR,
                                                                ground.G_HEIGHT_ERR)]
    road_out = [readouts[ground.ROAD_BASE + 4 * index] for index in range(10)]
    lines.append(f"X {unit.status():x} {cal_mask:x} {pack(sensor_words, 32):x} {pack(road_out, 32):x} "
                 f"{int(ground_frame)} {int(ground_frame and not passed)}")
    if record is not None:
        lines.append(f"R {record[0]:x} {record[1]:x}")
    lines.append("E")
    out.extend(lines)
    kinds = "ground" if ground_frame else ("2-D" if settings.enable else "off")
    runs = sum(1 for s in range(cfg.sensor_count) if sensors[s]["run"])
    seeded = sum(1 for fit in fits if fit is not None and not fit["nominal"])
    again = sum(1 for s in frame["vote"] if sensors[s]["relabel"]["run"])
    print(f"ground_prep: frame {frame['index']} {kinds}, {cfg.sensor_count} sensors, {runs} fits, "
          f"{seeded} from a seed, relabel {sum(1 << s for s in frame['vote']):02x} with {again} fits, "
          f"{len(jobs)} jobs, clear {clear:02x}{' z' if z_changed else ''} {detail}")
    return unit


# ---------------------------------------------------------------------------
# Frame sequence


def relabel_passes(rng, sensors, sensor_count, truth):
    """Sensors left out by the vote, each with its relabel velocity and read error, ascending."""
    usable = [s for s in range(sensor_count) if not sensors[s]["skip"] and sensors[s]["vel_valid"]]
    if not usable or rng.random() < 0.2:
        return []
    vote = sorted(rng.sample(usable, rng.randint(1, min(5, len(usable)))))
    for s in vote:
        choice = rng.random()
        if choice < 0.3:
            # The first pass followed a vehicle alongside, the relabel pass the twist
            sensors[s]["vel"] = tuple(clamp(round(c * rng.uniform(0.5, 0.95)), VEL_LIMIT) for c in truth)
            velocity = tuple(clamp(c + round(rng.gauss(0, 20)), VEL_LIMIT) for c in truth)
        elif choice < 0.6:
            velocity = tuple(clamp(c + round(rng.gauss(0, 60)), VEL_LIMIT) for c in truth)
        elif choice < 0.85:
            velocity = tuple(clamp(round(c * rng.uniform(0.5, 0.95)), VEL_LIMIT) for c in truth)
        else:
            velocity = tuple(rng.randint(-VEL_LIMIT, VEL_LIMIT) for _ in range(3))
        sensors[s]["relabel"] = {"vel": velocity, "skip": rng.random() < 0.15}
    return vote


def make_frames(rng, scene, count, relabel_rng=None):
    radars = [Radar(rng, s) for s in range(MAX_SENSORS)]
    ground_z = rng.choice((0, -200, 150))
    cal_clear = 0
    apply = 0
    corr = [0] * MAX_SENSORS
    base_settings = ground_settings(rng, scene)
    record = rng.random() < 0.7
    frames = []
    for index in range(count):
        enable = True
        mode_3d = True
        if scene == "noground" and index % 2 == 1:
            enable, mode_3d = rng.choice(((False, True), (True, False), (False, False)))
        elif scene == "random" and rng.random() < 0.15:
            enable, mode_3d = rng.choice(((False, True), (True, False)))
        settings = dict(base_settings) if scene in ("seeds", "noground", "reset") else ground_settings(rng, scene)
        if scene == "seeds":
            settings[ground.GND_STRAY] = rng.choice((0x260222, 0x260222, 0x100222, 0x26000A))
        if scene == "fused":
            settings[ground.GND_SUSPECT] = rng.choice((0x8, 0x24, 0x60))
            settings[ground.GND_FRAME_GATE] = rng.choice((0x10, 0x5B, 0x200))
        sensor_count = 6 if scene in ("fused", "seeds", "clears") else rng.randint(1, 6)

        # Clears: mount changes, CAL_CLEAR, GROUND_Z and the correction flag
        cal_clear = 0
        if scene in ("clears", "random") and index > 0:
            choice = rng.random()
            if choice < 0.25:
                radar = radars[rng.randrange(MAX_SENSORS)]
                field = rng.randrange(6)
                radar.mount[field] = (radar.mount[field] + rng.choice((-1, 1, 37))) & 0xFFFF
            elif choice < 0.45:
                cal_clear = 1 << rng.randrange(MAX_SENSORS)
            elif choice < 0.6:
                ground_z = rng.choice((0, -200, 150, rng.randint(-1000, 1000)))
            elif choice < 0.8:
                apply ^= 1
        corr = [rng.choice((0, 0, rng.getrandbits(48))) for _ in range(MAX_SENSORS)]

        regs = dict(settings)
        regs[ground.GND_CTRL] = control_word(rng, enable, record)
        regs[ground.GND_REC_ADDR_LO] = rng.getrandbits(25) << 7
        regs[ground.GND_REC_ADDR_HI] = rng.getrandbits(8)
        regs[ground.GROUND_Z] = ground_z & 0xFFFF
        unfold = rng.random() < 0.5
        regs[MODE] = int(mode_3d) | int(unfold) << 1 | sensor_count << 4
        regs[INLIER_THR] = rng.choice((40, 128, 400))
        regs[CAL_CLEAR] = cal_clear
        for s, radar in enumerate(radars):
            for field, base in enumerate((MOUNT_X, MOUNT_Y, MOUNT_Z, MOUNT_YAW, MOUNT_PITCH, MOUNT_ROLL)):
                regs[sensor_reg(base, s)] = radar.mount[field]
            regs[sensor_reg(VUNAMB, s)] = rng.choice((600, 2000, 12000))

        # Sensor hand-overs and lists
        body = (rng.uniform(-0.3, 0.3), rng.uniform(-0.3, 0.3))
        speed = 0.0 if scene == "full" else rng.choice((0.0, rng.uniform(0, 30)))
        truth = (clamp(round(speed * 2048), VEL_LIMIT), clamp(round(rng.gauss(0, 0.3) * 2048), VEL_LIMIT), 0)
        sensors = []
        for s in range(MAX_SENSORS):
            radar = radars[s]
            plane = radar.plane(ground_z, body)
            count = rng.choice((rng.randint(60, 500), rng.randint(60, 500), rng.randint(0, 40)))
            if scene == "seeds" and rng.random() < 0.35:
                count = rng.randint(0, 60)
            if scene == "backpressure":
                count = rng.randint(0, 200)
            shape = rng.choice(("wide", "wide", "wide", "near", "line")) if scene != "seeds" else "wide"
            if scene == "full":
                count, shape = rng.choice((4096, 4096, 4095, 4081)), "full"
            vunamb = regs[sensor_reg(VUNAMB, s)]
            entries = road_list(rng, radar, plane, truth, count, vunamb, unfold, shape)
            skip = rng.random() < 0.08
            vel_valid = rng.random() < 0.92
            labeling = tuple(clamp(c + round(rng.gauss(0, 20)), VEL_LIMIT) for c in truth)
            sensors.append({"entries": [] if skip else entries, "skip": skip, "vel_valid": vel_valid,
                            "vel": labeling if vel_valid else tuple(rng.randint(-VEL_LIMIT, VEL_LIMIT)
                                                                    for _ in range(3)),
                            "address": rng.getrandbits(36) << 4, "3d": rng.random() < 0.9 and mode_3d})
        reset_at = 0
        if scene == "reset" and index in (2, 4):
            reset_at = rng.randint(3, 60)
            radar = radars[0]
            entries = road_list(rng, radar, radar.plane(ground_z, body), truth, rng.randint(300, 600),
                                regs[sensor_reg(VUNAMB, 0)], unfold, "wide")
            sensors[0].update(entries=entries, skip=False, vel_valid=True, vel=truth)
            sensors[0]["3d"] = True
        frame = {"index": index, "regs": regs, "apply": apply, "corr": corr, "sensors": sensors,
                 "reset_at": reset_at, "bresp_err": int(rng.random() < 0.25), "vote": []}
        if relabel_rng is not None:
            frame["vote"] = relabel_passes(relabel_rng, sensors, sensor_count, truth)
        frames.append(frame)
    return frames


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    options = dict(arg[1:].split("=", 1) for arg in args.plusargs if "=" in arg)
    seed = int(options.get("seed", "1"))
    scene = options.get("scene", "random")
    if scene not in SCENES:
        raise SystemExit(f"ground_prep: unknown scene {scene}")
    count = int(options.get("frames", "8"))
    rng = random.Random(seed * 7919 + SCENES.index(scene))
    relabel_rng = random.Random(seed * 104729 + 17) if options.get("relabel", "0") != "0" else None
    frames = make_frames(rng, scene, count, relabel_rng)
    unit = ground.new_unit()
    out = []
    for frame in frames:
        after = run_frame(unit, frame, out)
        unit = ground.new_unit() if frame["reset_at"] else after
    out.append("Q")
    Path(args.out, "ground_vectors.txt").write_text("\n".join(out) + "\n")
    print(f"ground_prep: scene {scene}, seed {seed}, {count} frames{', relabel passes' if relabel_rng else ''}")


if __name__ == "__main__":
    main()
