#!/usr/bin/env python3
"""Filter unit scenes for the rarely run steps of the filter program."""

import sys

import numpy as np

import kf_vectors as vectors
from kf_vectors import require
from model import drive, kf

# Frame delays below the frame period, so that a START always comes before the next frame time
SHORT_DELAY = (0.030, 0.045)
WRONG = np.array([1.5, -0.8, 0.0, 0.0, 0.0])
SLANT = np.array([1.0, 0.0, 1.0]) / np.sqrt(2.0)


# ---------------------------------------------------------------------------
# Hand-overs of chosen shapes


def radar(info, seen):
    """One refined radar with information info (3 x 3) that saw velocity seen."""
    entries = [info[0, 0], info[0, 1], info[0, 2], info[1, 1], info[1, 2], info[2, 2]]
    return {"usable": True, "info": [drive.to_emf(value) for value in entries],
            "infovec": [drive.to_emf(value) for value in info @ seen]}


def shaped(fields, truth, usable, info, rng):
    """Fusion hand-over of radars that all have the information info."""
    sensors = []
    for sensor in range(fields["sensor_count"]):
        if sensor not in usable:
            sensors.append({"usable": False})
            continue
        seen = drive.sensor_jacobian(fields, sensor) @ truth + rng.normal(0.0, 0.03, 3)
        sensors.append(radar(info, seen))
    return drive.fuse(fields, sensors)


def hand_over(scene, kind, truth, rng):
    """A fusion result of one shape for the true twist.

    all, pair, single and none are radar subsets of the corner geometry.
    boresight radars see only along x, so vy fails. slant radars see y and
    a line 45 degrees down ahead, so vz cannot be told from vx in 3-D. flat
    radars are fitted in 2-D in a 3-D frame, so fusion holds vz and pitch rate.
    """
    fields = scene.fields
    sigma = scene.options.radar_sigma
    subsets = {"all": [0, 1, 2, 3], "pair": [0, 1], "single": [0], "none": []}
    if kind in subsets:
        return drive.measure(fields, truth, subsets[kind], sigma, rng)
    if kind == "wrong":
        return drive.measure(fields, truth + WRONG, [0, 1, 2, 3], sigma, rng)
    if kind.startswith("flat"):
        flat = dict(fields, fit3d=0)
        plane = drive.measure(flat, truth, subsets[kind.split("_")[1]], sigma, rng)
        return drive.fuse(fields, plane["sensors"])
    if kind.startswith("boresight"):
        usable = [0, 1] if kind == "boresight_pair" else [0]
        return shaped(fields, truth, usable, np.diag([600.0, 0.0, 0.0]), rng)
    if kind.startswith("slant"):
        usable = [0, 1, 2, 3] if kind == "slant_all" else [0]
        return shaped(fields, truth, usable, 400.0 * np.outer(SLANT, SLANT) + np.diag([0.0, 300.0, 0.0]), rng)
    raise vectors.SceneError(f"unknown hand-over {kind}")


def planned(scene, plan, rng):
    """Events of a drive whose frames follow plan: frame number -> (hand-over, setting changes)."""
    changes = {}
    for number, (kind, settings) in plan.items():
        frame = scene.frames[number]
        if kind is not None:
            frame["meas"] = hand_over(scene, kind, np.array(frame["truth"]), rng)
        if settings:
            changes[number] = settings
    return scene.events(kf.default_settings(), changes)


def off():
    """A disabling START in place of a frame's."""
    return (None, {"en": 0})


def add_timeouts(events, numbers):
    """A timeout event right after the twist hand-over of each frame in numbers."""
    out = []
    for event in events:
        out.append(event)
        if event["kind"] == "fus_done" and event.get("frame") in numbers:
            out.append({"kind": "timeout", "time": event["time"], "frame": event["frame"]})
    return out


def frame_flags(result):
    """(flags, measured states) of every record."""
    return [(words[1] & 0xFF, words[1] >> 8 & 0x1F) for _, words in result.records]


# ---------------------------------------------------------------------------
# Scenes


def scene_reinit(seed):
    scene = drive.generate(seed=seed, duration=1.25, delay=SHORT_DELAY)
    rng = np.random.default_rng(seed + 3000)
    plan = {
        # One rejection with REJECT_MAX 0, then a frame without radar while uninitialized
        4: ("wrong", {"reject_max": 0}), 5: ("none", None), 6: ("all", None), 7: ("all", None),

        # A frame without radar while initialized, and two rejections in a row with REJECT_MAX 2
        8: ("none", None), 9: ("wrong", {"reject_max": 2}), 10: ("all", None),
        11: ("wrong", {"reject_max": 2}), 12: ("wrong", {"reject_max": 2}),

        # A disabling START clears the re-initialization mark
        13: off(), 14: ("all", None), 15: ("all", None), 16: ("all", None),
        17: ("wrong", {"reject_max": 15}), 18: ("all", None),
    }
    return [planned(scene, plan, rng)], {}


def held_plan(updates, inits):
    """Frames that run every shape in updates and initialize from every shape in inits.

    The first START enables the filter, so frame 0 has no time origin and frame 1 initializes.
    """
    plan = {0: ("all", None), 1: ("all", None)}
    for kind in updates:
        plan[len(plan)] = (kind, None)
    for kind in inits:
        number = len(plan)
        plan[number] = off()
        plan[number + 1] = ("all", None)
        plan[number + 2] = (kind, None)
        plan[number + 3] = ("all", None)
    return plan


def scene_held_2d(seed):
    scene = drive.generate(seed=seed, duration=1.25, delay=SHORT_DELAY)
    rng = np.random.default_rng(seed + 4000)
    plan = held_plan(["single", "all", "boresight_pair", "boresight", "none", "pair"], ["single"])
    plan[len(plan)] = ("none", None)
    plan[len(plan)] = ("boresight", None)
    plan[len(plan)] = ("all", None)
    return [planned(scene, plan, rng)], {}


def scene_held_3d(seed):
    scene = drive.generate(seed=seed, duration=1.45, delay=SHORT_DELAY, fit3d=True)
    rng = np.random.default_rng(seed + 5000)
    plan = held_plan(["single", "pair", "slant", "slant_all", "flat_all", "flat_single", "none", "boresight"],
                     ["single", "slant", "flat_single"])
    return [planned(scene, plan, rng)], {}


def caught(scene, begin, end):
    """Frames whose time falls in an IMU gap and whose twist is handed over before the stream resumes."""
    return [frame["number"] for frame in scene.frames
            if begin < frame["time"] < end and frame["start"] + 0.0005 < end]


def scene_timeouts(seed):
    gaps = [(0.112, 0.058), (0.5, 0.13)]
    scene = drive.generate(seed=seed, duration=1.4, delay=SHORT_DELAY, imu_gaps=gaps)
    rng = np.random.default_rng(seed + 6000)

    # Initialization by timeout, then extrapolations, the second one cut at KF_GAP
    first = caught(scene, gaps[0][0], sum(gaps[0]))
    stopped = caught(scene, gaps[1][0], sum(gaps[1]))
    require(first == [1] and len(stopped) == 2, f"frames {first} and {stopped} in the IMU gaps")
    times = [scene.frames[number]["frame_time"] for number in stopped]
    require(kf.diff(times[1], times[0]) > 20000, "the second extrapolation is not cut at KF_GAP")
    plan = {number: (None, {"timeout": 30000}) for number in first}
    plan.update({number: (None, {"timeout": 30000, "gap": 20000}) for number in stopped})

    # A rejected update by timeout while the samples before its frame time are late
    late = scene.frames[16]
    plan[16] = ("wrong", {"timeout": 30000})
    events = add_timeouts(planned(scene, plan, rng), set(first + stopped + [16]))
    events = vectors.lag_imu(events, late["time"] - 0.002, 10.0, late["start"] - late["time"] + 0.03)
    return [events], {}


def scene_time_base(seed):
    options = dict(seed=seed, duration=1.3, delay=SHORT_DELAY)
    gap = kf.RESET["gap"]
    tick = drive.DriveOptions.tick

    # Find a sample that arrives between a START and its twist hand-over
    plain = drive.generate(**options)
    window = [(frame["number"], sample["time"]) for frame in plain.frames[16:] for sample in plain.imu
              if frame["start"] < sample["arrival"] < frame["start"] + drive.DriveOptions.fusion_latency]
    require(window, "no sample arrives between a START and its hand-over")
    flushed, restart = window[0]

    # A jump of exactly KF_GAP at 0.62 s, and one tick more at that sample
    first = plain.options.first_tick + round(0.619 / tick) + gap
    second = first + round((restart - 0.001 - 0.62) / tick) + gap + 1
    rejected = plain.frames[6]
    back = rejected["start"] + drive.DriveOptions.fusion_latency + 0.001
    scene = drive.generate(restarts=[(0.62, first), (restart, second)], backward=[(0.3, gap), (back, gap + 1)],
                           **options)

    # A rejection that uninitializes, then a time-base reset before the next frame
    rng = np.random.default_rng(seed + 7000)
    plan = {6: ("wrong", {"reject_max": 1})}
    return [planned(scene, plan, rng)], {"flushed": flushed}


def scene_partial(seed):
    scene = drive.generate(seed=seed, duration=1.3, delay=SHORT_DELAY, fit3d=True)
    rng = np.random.default_rng(seed + 8000)

    # Frame times inside a sample interval, at its ends and in its middle, with changing noise settings
    offsets = [1, -1, 500, -999, 999, -500] + [int(value) for value in rng.integers(-999, 1000, len(scene.frames))]
    noise = [{}, {"q_acc": 0x00F40001, "q_att": 0x00E60001}, {"tick": drive.tick_register(1.02e-6)},
             {"q_abias": 0x00EA0003, "q_gbias": 0x00F00001}]
    plan = {}
    for frame in scene.frames:
        number = frame["number"]
        settings = dict(noise[number % len(noise)], frame_time=(frame["frame_time"] + offsets[number]) % kf.WRAP)
        plan[number] = ("all" if number % 5 else "flat_all", settings)
    return [planned(scene, plan, rng)], {}


GAP_SCENES = {
    "reinit": scene_reinit,
    "held_2d": scene_held_2d,
    "held_3d": scene_held_3d,
    "timeouts": scene_timeouts,
    "time_base": scene_time_base,
    "partial": scene_partial,
}


# ---------------------------------------------------------------------------
# What each scene must reach

# Measured states (bit k for twist state k) of the updates and initializations
HELD_SHAPES = {
    "held_2d": ((0b00000, 0b00001, 0b00011, 0b01001, 0b01011), (0b00011, 0b01011)),
    "held_3d": ((0b00000, 0b00001, 0b00011, 0b00111, 0b01011, 0b01111, 0b11011, 0b11111), (0b00011, 0b00111, 0b11111)),
}


def has(records, flags, without=0, measured=None):
    return any(f & flags == flags and not f & without and (measured is None or m == measured)
               for f, m in records)


def check_gap_scene(name, results, options):
    vectors.check_scene(name, results, options)
    first = results[0]
    counters = first.counters
    records = frame_flags(first)
    if name == "reinit":
        require(has(records, kf.REJECTED | kf.UNINIT), "no rejection that uninitializes")
        require(has(records, kf.INIT | kf.REINIT), "no re-initialization")
        marks = [bool(f & kf.REINIT) for f, _ in records if f & kf.INIT]
        require(marks == [False, True, False], f"initializations with REINIT {marks}, not without, with, without")
        require(has(records, kf.UNINIT, kf.LATE_FLAG | kf.REJECTED, measured=0),
                "no frame without radar uninitialized")
        require(has(records, kf.APPLIED | kf.PSEUDO_VZ, kf.INIT, measured=0), "no update from the pseudo row alone")
        require(counters[kf.REJECT] == 5, f"{counters[kf.REJECT]} rejections, not 5")
    if name == "timeouts":
        require(counters[kf.TIMEOUTS] == 4 and counters[kf.TB_RESET] == 1 and counters[kf.DROP_SAMPLE] > 0,
                "the timeouts, the time-base reset or the late samples did not happen")
        require(has(records, kf.INIT | kf.TIMEOUT) and has(records, kf.REJECTED | kf.TIMEOUT),
                "no initialization or rejection by timeout")
    if name == "time_base":
        require(counters[kf.TB_RESET] == 3 and counters[kf.FLUSH] == 1 and counters[kf.DROP_SAMPLE] == 1,
                "not three time-base resets, one flush and one dropped sample")
        marks = [bool(f & kf.REINIT) for f, _ in records if f & kf.INIT]
        require(len(marks) >= 3 and not any(marks), f"initializations with REINIT {marks}")
        require(has(records, kf.REJECTED | kf.UNINIT), "no rejection that uninitializes")
        flushed = drive.DriveOptions.record_base + 64 * options["flushed"]
        require(all(address != flushed for address, _ in first.records), "the flushed frame has a record")
    if name == "partial":
        require(counters[kf.LATE] == 0 and counters[kf.REJECT] == 0 and counters[kf.UPDATES] >= 20,
                "late or rejected measurements")
    if name in HELD_SHAPES:
        updates, inits = HELD_SHAPES[name]
        shapes = {(bool(f & kf.INIT), m) for f, m in records if f & kf.APPLIED}
        missing = {(False, m) for m in updates} | {(True, m) for m in inits}
        missing -= shapes
        require(not missing, f"no update (False) or initialization (True) with the measured states {sorted(missing)}")
        require(counters[kf.REJECT] == 0, "updates rejected")


def main():
    return vectors.main(GAP_SCENES, check_gap_scene)


if __name__ == "__main__":
    sys.exit(main())
