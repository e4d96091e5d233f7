#!/usr/bin/env python3
"""Frame sequences and expected results for the calibration unit test."""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "fusion"))

from model import cal  # noqa: E402
from model import emf  # noqa: E402
import fusion_vectors  # noqa: E402

SENSORS = cal.SENSORS
DEG = math.pi / 180
BAM_PER_DEG = 65536 / 360


class SceneError(Exception):
    pass


def require(condition, text):
    if not condition:
        raise SceneError(text)


def s16(value, exponent):
    """S16 register word of value 2^exponent units."""
    mantissa = max(-32768, min(32767, int(round(value / 2.0 ** exponent))))
    return ((exponent & 0xFF) << 16) | (mantissa & 0xFFFF)


def packed(value, exponent):
    """41-bit float word of a real value on a grid of 2^exponent."""
    return emf.pack(emf.fl(int(round(value / 2.0 ** exponent)), exponent))


# ---------------------------------------------------------------------------
# Settings of a frame


class Profile:
    """How a scene draws its frames."""

    def __init__(self, **values):
        self.fit3d = 0.5
        self.count = (1, 6)
        self.cal_en = 0.92
        self.corr_en = 0.7
        self.rec_en = 0.7
        self.forget = (0, 8)
        self.limit = (0x100, 0x600)
        self.limit_zero = 0.03
        self.step = (1, 0x80)
        self.gate = (0x200, 0x800)
        self.var_thr = (-18, -12)
        self.sigma = (0.02, 0.2)
        self.sigma_zero = 0.03
        self.clear = 0.04
        self.mount_change = 0.02
        self.prior_valid = 0.4
        self.turn = 0.3
        self.usable = 0.88
        self.kinds = (0.15, 0.6, 0.25)
        self.vert = 0.7
        self.wrong_fit = 0.06
        self.slow = 0.05
        self.small_info = 0.2
        self.tall = 0.1
        self.reset = 0.0
        self.hold_long = 0.05
        self.bresp_err = 0.08
        self.ego_soon = 0.7
        self.full = 0.0
        self.__dict__.update(values)


def draw_settings(rng, profile, frame):
    """Active words of one frame."""
    full = rng.random() < profile.full
    count = SENSORS if full else rng.randint(*profile.count)
    fit3d = 1 if full else int(rng.random() < profile.fit3d)
    ctrl = int(full or rng.random() < profile.cal_en)
    ctrl |= int(rng.random() < profile.corr_en) << 1
    ctrl |= int(full or rng.random() < profile.rec_en) << 2
    ctrl |= rng.randint(*profile.forget) << 8
    limit = 0 if rng.random() < profile.limit_zero else rng.randint(*profile.limit)
    step = rng.randint(*profile.step)
    sigma = 0 if rng.random() < profile.sigma_zero else s16(rng.uniform(*profile.sigma), -10)
    ridge = rng.choice((0.25, 1, 16, 128, 2048, 2048))
    eps = s16(ridge, -4 if ridge < 1 else 0)
    var_thr = s16(1, rng.randint(*profile.var_thr))
    prior_valid = int(rng.random() < profile.prior_valid)
    speed = rng.uniform(0, 35)
    yaw = rng.uniform(-25, 25) if rng.random() < profile.turn else rng.uniform(-0.5, 0.5)
    return {
        "ctrl": ctrl,
        "step": (limit << 16) | step,
        "rec_addr": rng.randrange(0, 1 << 33) << 7,
        "sigma": sigma,
        "eps": eps,
        "var_thr": var_thr,
        "gate": rng.randint(*profile.gate),
        "alat": rng.randint(0x80, 0x800),
        "clear": 0,
        "mode_3d": fit3d,
        "reserved": 0,
        "count": count,
        "prior_valid": prior_valid,
        "prior_speed": int(round(speed * 1024)) & 0xFFFFF,
        "prior_yaw": int(round(yaw * 1024)) & 0xFFFFF,
        "min_speed": rng.randint(0x200, 0x1400),
    }


SETTING_ORDER = ("ctrl", "step", "rec_addr", "sigma", "eps", "var_thr", "gate", "alat", "clear", "mode_3d",
                 "reserved", "count", "prior_valid", "prior_speed", "prior_yaw", "min_speed")


def model_settings(words):
    return cal.settings_from_ports(words["ctrl"], words["step"], words["sigma"], words["eps"], words["var_thr"],
                                   words["gate"], words["alat"], words["mode_3d"], words["count"],
                                   words["prior_valid"], words["prior_speed"], words["prior_yaw"],
                                   words["min_speed"], words["rec_addr"])


# ---------------------------------------------------------------------------
# Inputs of a sensor


def rotate(p, geom, angles):
    """p turned by the small angles (yaw, pitch, roll) about the axes of the step's H."""
    sy, cy, b0, b1, b2 = (value / 2.0 ** 18 for value in geom)
    axis = [angles[0] * 0 + angles[1] * -sy + angles[2] * b0,
            angles[1] * cy + angles[2] * b1,
            angles[0] + angles[2] * b2]
    return [p[0] + p[1] * axis[2] - p[2] * axis[1],
            p[1] + p[2] * axis[0] - p[0] * axis[2],
            p[2] + p[0] * axis[1] - p[1] * axis[0]]


def draw_sensor(rng, profile, words, sensor, geom, truth, used):
    """ref_* and fus_cal_* of one sensor."""
    three_d = bool(words["mode_3d"]) and rng.random() < 0.85
    full = rng.random() < profile.full
    kind = 1 if full else rng.choices((0, 1, 2), weights=profile.kinds)[0]
    usable = 1 if full else int(rng.random() < profile.usable)
    vert = int(kind == 1 and (full or rng.random() < profile.vert))

    # Reference velocity of the sensor
    speed = rng.uniform(0.5, 3.0) if rng.random() < profile.slow else rng.uniform(4, 38)
    heading = rng.uniform(-0.6, 0.6) + (math.pi if rng.random() < 0.1 else 0.0)
    p = [speed * math.cos(heading), speed * math.sin(heading), rng.uniform(-0.6, 0.6) if three_d else 0.0]
    if kind == 2:
        p[2] = 0.0

    # Fitted velocity: the reference turned by the mount error left after the correction in use
    angles = [truth[axis] - used[axis] for axis in range(3)]
    if rng.random() < profile.wrong_fit:
        angles[0] += rng.choice((-1, 1)) * rng.uniform(12, 40) * DEG
    m = rotate(p, geom, angles)
    vel = []
    for axis in range(3):
        raw = int(round(m[axis] * 2048 + rng.gauss(0, 3)))
        vel.append(max(-(1 << 19), min((1 << 19) - 1, raw)))
    if not three_d:
        vel[2] = 0
    scale = rng.uniform(0.05, 3.0) if rng.random() < profile.small_info else rng.choice((2.0e4, 4.0e5, 3.0e6))
    info = fusion_vectors.information(rng, three_d, scale)

    # Let the vertical row carry the largest weight now and then
    if three_d and rng.random() < profile.tall:
        factor = rng.uniform(3, 8)
        for index, power in ((2, 1), (4, 1), (5, 2)):
            info[index] = emf.fmul(info[index], emf.fl(int(factor ** power * 1024), -10))
    info = [emf.pack(value) for value in info]
    return {
        "usable": usable,
        "vel": tuple(vel),
        "info": info,
        "pred": [packed(p[axis], -20) for axis in range(3)],
        "kind": kind,
        "vert": vert,
        "geom": geom,
    }


# ---------------------------------------------------------------------------
# Scenes


class Scene:
    """Mount angles and true mount errors that persist over the frames."""

    def __init__(self, rng):
        self.yaw = [rng.randrange(0, 65536) for _ in range(SENSORS)]
        self.pitch = [int(rng.uniform(-3, 3) * BAM_PER_DEG) & 0xFFFF for _ in range(SENSORS)]
        self.roll = [int(rng.uniform(-3, 3) * BAM_PER_DEG) & 0xFFFF for _ in range(SENSORS)]
        self.truth = [[rng.uniform(-3, 3) * DEG, rng.uniform(-2, 2) * DEG, rng.uniform(-2, 2) * DEG]
                      for _ in range(SENSORS)]


def frame_timing(rng, profile, words, reset):
    """Reset point, ego-record delay, START delay, record hold-off and response error of a frame."""
    ego = rng.randint(5, 400) if rng.random() < profile.ego_soon else rng.randint(4500, 6000)
    commit = rng.randint(0, 40) if rng.random() < 0.8 else rng.randint(200, 3000)
    hold = rng.randint(500, 6000) if rng.random() < profile.hold_long else rng.randint(0, 20)
    error = int(rng.random() < profile.bresp_err)
    return [rng.randint(1, 120) if reset else 0, ego, commit, hold, error]


def frames_of(rng, profile, total, edits=None):
    """Draw the frames of a scene, edits[n](words, scene, rng) changing frame n."""
    scene = Scene(rng)
    frames = []
    for number in range(total):
        words = draw_settings(rng, profile, number)
        if rng.random() < profile.clear:
            words["clear"] = rng.randrange(1, 1 << SENSORS)
        for sensor in range(SENSORS):
            if rng.random() < profile.mount_change:
                scene.yaw[sensor] = (scene.yaw[sensor] + rng.randint(1, 400)) & 0xFFFF
                words["clear"] |= 1 << sensor
        reset = rng.random() < profile.reset and words["ctrl"] & 1
        if edits and number in edits:
            reset = edits[number](words, scene, rng) or reset
        frames.append({"words": words, "reset": bool(reset),
                       "mounts": (list(scene.yaw), list(scene.pitch), list(scene.roll)),
                       "truth": [list(t) for t in scene.truth],
                       "timing": frame_timing(rng, profile, words, reset)})
    return frames


def run_model(rng, profile, frames):
    """Drive the model frame by frame and collect the inputs and expected values."""
    unit = cal.new_unit()
    out = []
    for number, frame in enumerate(frames):
        words = frame["words"]
        settings = model_settings(words)
        unit, setup = cal.start(unit, settings, words["clear"])
        setup_words = unit.readout_words()
        yaw, pitch, roll = frame["mounts"]
        inputs = []
        for sensor in range(SENSORS):
            angles = cal.angles_in_use(setup, sensor, yaw[sensor], pitch[sensor], roll[sensor])
            geom = cal.geometry(*angles)
            used = [c * 2 * math.pi / 65536 for c in setup.corr[sensor]] if setup.apply else [0.0] * 3
            inputs.append(draw_sensor(rng, profile, words, sensor, geom, frame["truth"][sensor], used))
        result = cal.step(unit, setup, inputs)
        if frame["reset"]:
            unit = cal.new_unit()
            after = unit.readout_words()
            corr = [(0, 0, 0)] * SENSORS
            beats = []
        elif result is None:
            after = unit.readout_words()
            corr = [tuple(c) for c in setup.corr]
            beats = []
        else:
            unit = result.unit
            after = result.readouts
            corr = result.corr
            beats = result.beats if result.rec_en else []
        out.append({"number": number, "frame": frame, "setup": setup, "setup_words": setup_words,
                    "inputs": inputs, "result": result, "after": after, "corr": corr, "beats": beats})
    return out


def corr_word(corr):
    return "".join(f"{value & 0xFFFF:04x}" for value in reversed(corr))


def geom_word(geom):
    value = 0
    for index, field in enumerate(geom):
        value |= (field & 0xFFFFF) << (20 * index)
    return f"{value:025x}"


def vel_word(vel):
    value = 0
    for index, field in enumerate(vel):
        value |= (field & 0xFFFFF) << (20 * index)
    return f"{value:015x}"


def frame_lines(entry):
    frame = entry["frame"]
    words = frame["words"]
    setup = entry["setup"]
    lines = ["F " + " ".join(str(value) for value in [entry["number"]] + frame["timing"])]
    lines.append("S " + " ".join(f"{words[name]:x}" for name in SETTING_ORDER))
    lines.append("G " + " ".join(geom_word(item["geom"]) for item in entry["inputs"]))
    for sensor, item in enumerate(entry["inputs"]):
        lines.append(f"I{sensor} {item['usable']} {vel_word(item['vel'])} "
                     + " ".join(f"{word:011x}" for word in item["info"]) + " "
                     + " ".join(f"{word:011x}" for word in item["pred"]) + f" {item['kind']} {item['vert']}")
    lines.append("E " + " ".join(corr_word(c) for c in setup.corr) + f" {setup.apply} {setup.misaligned:x}")
    lines.append("  " + " ".join(f"{word:x}" for words_of in entry["setup_words"] for word in words_of))
    lines.append("X " + " ".join(f"{word:x}" for words_of in entry["after"] for word in words_of))
    lines.append("  " + " ".join(corr_word(c) for c in entry["corr"]) + f" {len(entry['beats'])}")
    if entry["beats"]:
        lines.append("  " + " ".join(f"{beat:032x}" for beat in entry["beats"]))
    return lines


def summary(entries):
    """Counts of the cases the frames reach."""
    counts = {"steps": 0, "updated": 0, "gated": 0, "capped": 0, "limit": 0, "refused": 0, "resets": 0,
              "observed": 0, "unobserved": 0, "records": 0, "three_rows": 0}
    last_observed = [0] * SENSORS
    for entry in entries:
        if entry["frame"]["reset"]:
            counts["resets"] += 1
            last_observed = [0] * SENSORS
        result = entry["result"]
        if result is None:
            continue
        counts["steps"] += 1
        counts["records"] += bool(entry["beats"])
        for detail in result.details:
            outcome = detail["outcome"]
            counts["updated"] += outcome == "updated"
            counts["gated"] += outcome == "gated"
            counts["capped"] += bool(detail.get("capped"))
            counts["three_rows"] += len(detail.get("rows", ())) == 3
        for sensor, words in enumerate(entry["after"]):
            flags = words[4]
            counts["limit"] += bool(flags & cal.FLAG_LIMIT and flags & cal.FLAG_UPDATED)
            counts["refused"] += bool(flags & cal.FLAG_ALAT_REFUSED)
            if flags & cal.FLAG_UPDATED:
                observed = flags & 7
                counts["observed"] += bool(observed & ~last_observed[sensor])
                counts["unobserved"] += bool(last_observed[sensor] & ~observed)
                last_observed[sensor] = observed
        for sensor in range(SENSORS):
            if (entry["frame"]["words"]["clear"] >> sensor) & 1:
                last_observed[sensor] = 0
    return counts


# ---------------------------------------------------------------------------
# Scene table: profile, frame count, frame edits and the cases the scene must reach


def edits_modes(total):
    """Switch every setting in turn."""
    def lowered(words, scene, rng):
        words["step"] = (rng.randint(1, 0x40) << 16) | (words["step"] & 0xFFFF)

    def limit_zero(words, scene, rng):
        words["step"] &= 0xFFFF

    def clear_bit(words, scene, rng):
        words["clear"] |= 1 << rng.randrange(SENSORS)

    def mount(words, scene, rng):
        sensor = rng.randrange(SENSORS)
        scene.pitch[sensor] = (scene.pitch[sensor] + 7) & 0xFFFF
        words["clear"] |= 1 << sensor

    table = {}
    for number in range(10, total, 9):
        table[number] = (lowered, limit_zero, clear_bit, mount)[(number // 9) % 4]
    return table


def edits_observe(total):
    """Excite every axis, then only yaw with strong forgetting."""
    def rich(words, scene, rng):
        words.update(mode_3d=1, count=6, ctrl=0x0307, var_thr=s16(1, -12))

    def poor(words, scene, rng):
        words.update(mode_3d=0, count=6, ctrl=0x0107, var_thr=s16(1, -12))

    return {number: rich if number < total // 2 else poor for number in range(total)}


SCENES = {
    "random": (Profile(), 200, None, ("updated", "gated")),
    "modes": (Profile(clear=0.1, mount_change=0.05, cal_en=0.8), 200, edits_modes, ("updated", "gated")),
    "clamp": (Profile(limit=(0, 0x30), step=(0x40, 0x400), corr_en=1.0, gate=(0x600, 0x1000),
                      var_thr=(-12, -8)), 150, None, ("limit",)),
    "observe": (Profile(kinds=(0, 1, 0), usable=1.0, wrong_fit=0.0, slow=0.0, vert=1.0, turn=0.9,
                        forget=(2, 3)), 120, edits_observe, ("observed", "unobserved")),
    "prior": (Profile(kinds=(0.1, 0.2, 0.7), prior_valid=0.9, turn=0.5), 150, None, ("refused",)),
    "backpressure": (Profile(hold_long=0.5, bresp_err=0.3, ego_soon=0.9), 100, None, ("records",)),
    "reset": (Profile(reset=0.2, count=(4, 6)), 100, None, ("resets",)),
    "cycles": (Profile(full=1.0, wrong_fit=0.0, slow=0.0, hold_long=0.0, ego_soon=1.0, forget=(1, 8)), 40,
               None, ("three_rows",)),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    values = dict(arg[1:].split("=", 1) for arg in args.plusargs if arg.startswith("+") and "=" in arg)
    name = values.get("scene", "random")
    seed = int(values.get("seed", "1"))
    if name not in SCENES:
        print(f"cal_vectors: unknown scene {name}")
        return 1
    profile, total, edits, needs = SCENES[name]
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Draw the frames and run the model
    print(f"cal_vectors: scene {name}, seed {seed}, {total} frames", flush=True)
    rng = random.Random(seed * 7919 + sum(map(ord, name)))
    frames = frames_of(rng, profile, total, edits(total) if edits else None)
    entries = run_model(rng, profile, frames)
    counts = summary(entries)
    print("cal_vectors: " + ", ".join(f"{key} {value}" for key, value in counts.items()), flush=True)
    try:
        for need in needs:
            require(counts[need] > 0, f"no frame reaches '{need}'")
    except SceneError as error:
        print(f"cal_vectors: scene {name} does not exercise its case: {error}")
        return 1

    lines = []
    for entry in entries:
        lines += frame_lines(entry)
    with open(out / "stim.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(out / "config.txt", "w") as handle:
        handle.write(f"scene {name}\nseed {seed}\nframes {total}\n")
    print(f"cal_vectors: wrote {len(lines)} stimulus lines to {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
