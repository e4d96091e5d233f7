#!/usr/bin/env python3
"""Event sequences and expected results for the twist filter unit test."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import drive  # noqa: E402
from model import kf  # noqa: E402

SETTING_ORDER = ("en", "out_en", "reject_max", "frame_time", "rec_addr", "tick", "gap", "timeout", "gate",
                 "q_acc", "q_att", "q_abias", "q_gbias", "r_gyro", "r_vz", "p0_vel", "p0_att", "p0_abias",
                 "p0_gbias", "att_init")
WINDOW = 4
FLAG_NAMES = ("APPLIED", "REJECTED", "INIT", "TIMEOUT", "REINIT", "PSEUDO_VZ", "LATE", "UNINIT")


class SceneError(Exception):
    pass


def require(condition, text):
    if not condition:
        raise SceneError(text)


# ---------------------------------------------------------------------------
# Event list edits


def lag_imu(events, begin, end, lag):
    """Delay the IMU beats that arrive in [begin, end) by lag seconds, keeping their order."""
    out = []
    for event in events:
        event = dict(event)
        if event["kind"] == "imu" and begin <= event["time"] < end:
            event["time"] += lag
        out.append(event)
    return sort_events(out)


def sort_events(events):
    """Order by time, with a frame's events before a beat of the same time and the list order kept."""
    keyed = [(event["time"], 1 if event["kind"] == "imu" else 0, position, event)
             for position, event in enumerate(events)]
    keyed.sort(key=lambda item: item[:3])
    return [item[3] for item in keyed]


def frame_events(events, number):
    return [event for event in events if event.get("frame") == number]


def drop_frames(events, numbers):
    return [event for event in events if event.get("frame") not in numbers]


def shift_frame(events, number, kinds, delay):
    """Move some events of one frame later by delay seconds."""
    out = []
    for event in events:
        event = dict(event)
        if event.get("frame") == number and event["kind"] in kinds:
            event["time"] += delay
        out.append(event)
    return sort_events(out)


def starts(events):
    return [event for event in events if event["kind"] == "start"]


# ---------------------------------------------------------------------------
# Scenes: each returns (phases, options), a phase being an event list


def basic(seed, fit3d):
    scene = drive.generate(seed=seed, duration=1.6, fit3d=fit3d)
    events = scene.events(kf.default_settings())
    return [events], {}


def scene_basic_2d(seed):
    return basic(seed, False)


def scene_basic_3d(seed):
    return basic(seed, True)


def scene_backpressure(seed):
    phases, _ = basic(seed, False)
    return phases, {"sink": "hold", "expect_out_drop": 1}


def scene_imu_stopped(seed):
    scene = drive.generate(seed=seed, duration=1.6, imu_gaps=[(0.9, 0.085)])
    gap_end = 0.985
    caught = [frame["number"] for frame in scene.frames
              if 0.9 < frame["time"] < gap_end and frame["start"] + 0.0005 < gap_end]
    require(caught, "no frame time falls in the IMU gap before the stream resumes")
    changes = {number: {"timeout": 30000} for number in caught}
    events = scene.events(kf.default_settings(), changes)
    out = []
    for event in events:
        out.append(event)
        if event["kind"] == "fus_done" and event.get("frame") in caught:
            out.append({"kind": "timeout", "time": event["time"], "frame": event["frame"]})
    return [out], {"stopped": caught}


def ring_hold(seed, duration):
    scene = drive.generate(seed=seed, duration=duration)
    events = scene.events(kf.default_settings())
    held = 8
    begin = scene.frames[held]["start"]
    delay = 0.62
    later = [frame["number"] for frame in scene.frames
             if frame["number"] > held and frame["start"] < begin + delay + 0.002]
    events = drop_frames(events, set(later))
    events = shift_frame(events, held, ("fus_done", "ego_done"), delay)
    return events


def scene_ring_full(seed):
    return [ring_hold(seed, 1.9)], {"expect_stall": 1}


def scene_ring_advance(seed):
    scene = drive.generate(seed=seed, duration=1.9, outages=[(0.7, 0.72, "none")])
    return [scene.events(kf.default_settings())], {}


def scene_time_restart(seed):
    scene = drive.generate(seed=seed, duration=1.8, restarts=[(0.95, 0)], first_tick=2_000_000)
    return [scene.events(kf.default_settings())], {}


def scene_time_wrap(seed):
    scene = drive.generate(seed=seed, duration=1.6, first_tick=(1 << 32) - 800_000)
    return [scene.events(kf.default_settings())], {}


def scene_backward_repeated(seed):
    scene = drive.generate(seed=seed, duration=1.5, backward=[(0.62, 400), (1.1, 1)], repeated=[0.81, 1.3])
    return [scene.events(kf.default_settings())], {}


def scene_front_yaw_failed(seed):
    scene = drive.generate(seed=seed, duration=1.8, geometry="front1", require=("corner",))
    return [scene.events(kf.default_settings())], {}


def scene_vz_held_3d(seed):
    scene = drive.generate(seed=seed, duration=1.6, fit3d=True)
    flat = dict(scene.fields, fit3d=0)
    rng = np.random.default_rng(seed + 1000)
    for frame in scene.frames:
        if frame["number"] % 2 == 0 or frame["kind"] != "normal":
            continue
        usable = frame["meas"]["usable"]
        plane = drive.measure(flat, frame["truth"], usable, scene.options.radar_sigma, rng)
        frame["meas"] = drive.fuse(scene.fields, plane["sensors"])
    return [scene.events(kf.default_settings())], {}


def scene_settings_change(seed):
    scene = drive.generate(seed=seed, duration=1.4)
    changes = {
        6: {"q_acc": 0x00F80003, "q_att": 0x00E60001},
        9: {"q_abias": 0x00EA0003, "q_gbias": 0x00F00001, "r_gyro": 0x00F80001},
        12: {"q_acc": 0x00F40001, "gate": 0x00000020},
        15: {"q_acc": 0x00F60001, "q_att": 0x00E80001, "q_abias": 0x00EC0001, "q_gbias": 0x00EC0001},
    }
    early = scene.events(kf.default_settings(), changes)
    second = starts(early)[1]["time"]
    late = lag_imu(early, second + 0.001, 10.0, 0.075)
    return [early, late], {"same_records": 1}


def scene_record_wr_err(seed):
    phases, _ = basic(seed, False)
    return phases, {"wr_err": "first_applied_and_last"}


def scene_disable_pending(seed):
    scene = drive.generate(seed=seed, duration=1.6)
    events = scene.events(kf.default_settings())
    frame = scene.frames[10]
    start = frame["start"]
    events = lag_imu(events, frame["time"] - 0.002, 10.0, start - frame["time"] + 0.03)
    off = kf.default_settings(en=0, frame_time=frame["frame_time"], rec_addr=frame["rec_addr"])
    when = start + 0.002
    meas = frame["meas"]
    events += [{"kind": "start", "regs": off, "time": when, "frame": 1000},
               {"kind": "fus_done", "meas": meas, "time": when + 0.0004, "frame": 1000},
               {"kind": "ego_done", "time": when + 0.0005, "frame": 1000}]
    later = [f["number"] for f in scene.frames if start < f["start"] < when + 0.001]
    events = drop_frames(events, set(later))
    return [sort_events(events)], {}


def scene_repeated_frame_time(seed):
    scene = drive.generate(seed=seed, duration=1.6, repeated_frames=[9])
    events = scene.events(kf.default_settings())

    # Repeat a frame time while the first measurement at it still waits
    frame = scene.frames[18]
    events = lag_imu(events, frame["time"] - 0.002, 10.0, frame["start"] - frame["time"] + 0.03)
    settings = kf.default_settings(frame_time=frame["frame_time"], rec_addr=frame["rec_addr"] + 0x8000)
    when = frame["start"] + 0.002
    events += [{"kind": "start", "regs": settings, "time": when, "frame": 1000},
               {"kind": "fus_done", "meas": frame["meas"], "time": when + 0.0004, "frame": 1000},
               {"kind": "ego_done", "time": when + 0.0005, "frame": 1000}]
    later = [f["number"] for f in scene.frames if frame["start"] < f["start"] < when + 0.001]
    events = drop_frames(events, set(later))
    return [sort_events(events)], {}


def scene_queue_full(seed):
    scene = drive.generate(seed=seed, duration=1.6)
    events = scene.events(kf.default_settings())
    frame = scene.frames[9]
    events = lag_imu(events, frame["time"] - 0.002, 10.0, 0.16)
    return [events], {}


def scene_gate_reinit(seed):
    scene = drive.generate(seed=seed, duration=1.8)
    rng = np.random.default_rng(seed + 2000)
    for frame in scene.frames[10:13]:
        wrong = np.array(frame["truth"]) + np.array([1.5, -0.8, 0.0, 0.0, 0.0])
        frame["meas"] = drive.measure(scene.fields, wrong, frame["meas"]["usable"] or [0, 1, 2, 3],
                                      scene.options.radar_sigma, rng)
    return [scene.events(kf.default_settings())], {}


def scene_reset_mid_stream(seed):
    scene = drive.generate(seed=seed, duration=1.5)
    events = scene.events(kf.default_settings())
    frame = scene.frames[12]
    cut = frame["start"] + 0.0001
    before = [event for event in events if event["time"] <= cut]
    after = [event for event in events if event["time"] > cut
             and (event["kind"] == "imu" or event.get("frame", -1) > frame["number"])]
    require(after and after[0]["kind"] == "imu", "the reset is not followed by an IMU beat")
    return [before, after], {"reset": "mid"}


def scene_cycles(seed):
    return [ring_hold(seed, 1.6)], {"cycles": 1, "expect_stall": 1}


SCENES = {
    "basic_2d": scene_basic_2d,
    "basic_3d": scene_basic_3d,
    "backpressure": scene_backpressure,
    "imu_stopped": scene_imu_stopped,
    "ring_full": scene_ring_full,
    "ring_advance": scene_ring_advance,
    "time_restart": scene_time_restart,
    "time_wrap": scene_time_wrap,
    "backward_repeated": scene_backward_repeated,
    "front_yaw_failed": scene_front_yaw_failed,
    "vz_held_3d": scene_vz_held_3d,
    "settings_change": scene_settings_change,
    "record_wr_err": scene_record_wr_err,
    "disable_pending": scene_disable_pending,
    "repeated_frame_time": scene_repeated_frame_time,
    "queue_full": scene_queue_full,
    "gate_reinit": scene_gate_reinit,
    "reset_mid_stream": scene_reset_mid_stream,
    "cycles": scene_cycles,
}


# ---------------------------------------------------------------------------
# Model runs


def judged(counters):
    return counters[kf.SAMPLES] + counters[kf.DROP_SAMPLE] + counters[kf.TB_RESET]


def run_phase(events, errors=()):
    """Run the model event by event and note its state in front of every frame event.

    An event of kind "mark" is a testbench step that the model does not see.
    """
    model = kf.Filter()
    notes = []
    beats_before = 0
    for index, event in enumerate(events):
        if event["kind"] != "imu":
            notes.append((judged(model.counters), beats_before - len(model.pending), len(model.queue),
                          model.counters[kf.TIMEOUTS], len(model.records)))
        else:
            notes.append(None)
            beats_before += 1
        model.event_index = index
        if event["kind"] == "mark":
            continue
        getattr(model, "_on_" + event["kind"])(event)
        if event["kind"] == "timeout":
            notes[-1] = notes[-1][:3] + (model.counters[kf.TIMEOUTS],) + notes[-1][4:]
    model.event_index = len(events)
    number = 0
    while model.awaiting:
        model._response(number in errors)
        number += 1
    return model.result(), notes


def beat_table(result):
    """Expected beats for every accepted sample and the update counts it can carry."""
    history = result.filter.history
    firsts = sorted((history[u][2], u) for u in history)
    table = []
    for index in range(len(result.samples)):
        counts = [u for first, u in firsts if first <= index]
        if not counts:
            continue
        high = max(counts)
        for u in [u for u in counts if u >= high - WINDOW]:
            beat = result.expected_beat(index, u)
            if beat is not None:
                table.append((index, u, beat))
    return table


# ---------------------------------------------------------------------------
# Files


def hex_settings(regs):
    values = dict(kf.RESET)
    values.update(regs)
    return " ".join(f"{values[name] & ((1 << 40) - 1):x}" for name in SETTING_ORDER)


def meas_line(meas):
    words = drive.measurement_words(meas)
    parts = [f"{words['held']:x}", f"{words['failed']:x}", f"{words['status'] & 0xFFFFFFFF:x}"]
    parts += [f"{value:x}" for value in words["info"]]
    parts += [f"{value:x}" for value in words["infovec"]]
    parts += [f"{value & 0xFFFFFFFF:x}" for value in words["twist"]]
    parts += [f"{value & 0xFFFFFFFF:x}" for value in words["cov"]]
    return " ".join(parts)


def write_phase(out, number, events, notes, result, table, errors):
    lines = []
    for event, note in zip(events, notes):
        kind = event["kind"]
        if kind == "imu":
            lines.append(f"I {event['beat']:032x}")
            continue
        sync = f"{note[0]} {note[1]} {note[2]}"
        if "tag" in event:
            text = event.get("text", "").format(timeouts=note[3], records=note[4])
            lines.append(f"{event['tag']} {sync} {text}".rstrip())
        elif kind == "start":
            lines.append(f"S {sync} {hex_settings(event['regs'])}")
        elif kind == "fus_done":
            lines.append(f"F {sync} {meas_line(event['meas'])}")
        elif kind == "ego_done":
            lines.append(f"E {sync}")
        elif kind == "timeout":
            lines.append(f"T {sync} {note[3]}")
        else:
            raise SceneError(f"unknown event {kind}")

    with open(out / f"records_{number}.txt", "w") as handle:
        for address, words in result.records:
            handle.write(f"{address:010x} " + " ".join(f"{word:08x}" for word in words) + "\n")
    with open(out / f"samples_{number}.txt", "w") as handle:
        for t, _, _ in result.samples:
            handle.write(f"{t:08x}\n")
    with open(out / f"beats_{number}.txt", "w") as handle:
        for index, u, beat in table:
            handle.write(f"{index} {u} {beat:032x}\n")
    names = [name for _, name in result.irq]
    with open(out / f"final_{number}.txt", "w") as handle:
        handle.write(" ".join(f"{value:x}" for value in result.counters) + "\n")
        handle.write(f"{result.status:x} {names.count('FILTER_DONE')} {names.count('FILTER_ERR')} "
                     f"{len(result.beats)} {len(result.records)} {len(result.samples)}\n")
        handle.write(" ".join(str(n) for n in sorted(errors)) + " -1\n")
    return lines


def describe(result):
    flags = {}
    for _, words in result.records:
        for bit, name in enumerate(FLAG_NAMES):
            if words[1] >> bit & 1:
                flags[name] = flags.get(name, 0) + 1
    counters = " ".join(f"{name}={value}" for name, value in zip(kf.COUNTER_NAMES, result.counters) if value)
    return f"{len(result.records)} records, {len(result.samples)} samples, {len(result.beats)} beats; " \
           f"flags {flags}; {counters}"


def check_scene(name, results, options):
    first = results[0]
    counters = first.counters
    flags = [words[1] for _, words in first.records]
    applied = [f for f in flags if f & kf.APPLIED]
    require(len(applied) >= 3 or name == "reset_mid_stream", "fewer than three applied measurements")
    if name == "basic_3d":
        require(any(f >> 8 & 0x4 for f in flags), "no 3-D frame measures vz")
    if name == "imu_stopped":
        require(counters[kf.TIMEOUTS] == len(options["stopped"]) and any(f & kf.TIMEOUT for f in flags),
                "the timeouts did not happen")
    if name in ("ring_full", "cycles"):
        filt = results[0].filter
        require(counters[kf.DROP_SAMPLE] == 0, "samples dropped")
        require(max(filt.history[u][2] for u in filt.history) >= 0, "no update")
    if name == "ring_advance":
        require(counters[kf.RING_ADV] > 0, "no ring advance")
    if name == "time_restart":
        require(counters[kf.TB_RESET] == 1, "no time-base reset")
    if name == "time_wrap":
        stamps = [t for t, _, _ in first.samples]
        require(any(b < a for a, b in zip(stamps, stamps[1:])) and counters[kf.TB_RESET] == 0
                and counters[kf.DROP_SAMPLE] == 0, "no clean wrap")
    if name == "backward_repeated":
        require(counters[kf.DROP_SAMPLE] == 4, f"{counters[kf.DROP_SAMPLE]} samples dropped, not 4")
    if name == "front_yaw_failed":
        require(any(f & kf.APPLIED and not f & kf.INIT and not f >> 8 & 0x8 for f in flags),
                "no update with the yaw pivot failed")
        require(counters[kf.REJECT] == 0, "updates rejected")
    if name == "vz_held_3d":
        require(any(f & kf.PSEUDO_VZ and f & kf.APPLIED and not f >> 8 & 0x4 for f in flags),
                "no pseudo-measurement with vz held")
    if name == "settings_change":
        require(results[0].records == results[1].records, "the model's records differ between the timings")
        require(all(r.counters[kf.MEAS_DROP] == 0 and r.counters[kf.TIMEOUTS] == 0 for r in results),
                "a timing drops or times out a measurement")
    if name == "disable_pending":
        require(counters[kf.FLUSH] == 1, f"{counters[kf.FLUSH]} measurements flushed, not 1")
    if name == "repeated_frame_time":
        require(counters[kf.LATE] >= 3, "fewer than three late measurements")
    if name == "queue_full":
        require(counters[kf.MEAS_DROP] >= 1, "no measurement dropped")
    if name == "gate_reinit":
        require(counters[kf.REJECT] == 3 and any(f & kf.REINIT for f in flags), "no re-initialization")
    if name == "record_wr_err":
        require(counters[kf.WR_ERR] == 2 and first.status & 0x10, "the write errors did not happen")


def main(scenes=None, check=None):
    scenes = SCENES if scenes is None else scenes
    check = check_scene if check is None else check
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    values = {}
    for arg in args.plusargs:
        if arg.startswith("+") and "=" in arg:
            key, value = arg[1:].split("=", 1)
            values[key] = value
    name = values.get("scene", "basic_2d")
    seed = int(values.get("seed", "1"))
    if name not in scenes:
        print(f"kf_vectors: unknown scene {name}")
        return 1
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Build the events and run the model
    print(f"kf_vectors: scene {name}, seed {seed}", flush=True)
    phases, options = scenes[name](seed)
    results = []
    lines = []
    for number, events in enumerate(phases):
        errors = set()
        result, notes = run_phase(events)
        if options.get("wr_err"):
            applied = [i for i, (_, words) in enumerate(result.records) if words[1] & kf.APPLIED]
            errors = {applied[0], len(result.records) - 1}
            result, notes = run_phase(events, errors)
        table = beat_table(result)
        results.append(result)
        print(f"kf_vectors: phase {number}: {len(events)} events, {describe(result)}, "
              f"{len(table)} expected beats", flush=True)
        if number:
            lines.append("C" if options.get("reset") != "mid" else "P")
            lines.append("R")
        lines += write_phase(out, number, events, notes, result, table, errors)
    lines.append("C")
    try:
        check(name, results, options)
    except SceneError as error:
        print(f"kf_vectors: scene {name} does not exercise its case: {error}")
        return 1

    with open(out / "stim.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(out / "config.txt", "w") as handle:
        handle.write(f"scene {name}\nseed {seed}\nphases {len(phases)}\n")
        handle.write(f"sink {options.get('sink', 'random')}\n")
        handle.write(f"expect_out_drop {options.get('expect_out_drop', 0)}\n")
        handle.write(f"expect_stall {options.get('expect_stall', 0)}\n")
        handle.write(f"cycles {options.get('cycles', 0)}\n")
        handle.write("end 0\n")
    print(f"kf_vectors: wrote {len(lines)} stimulus lines to {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
