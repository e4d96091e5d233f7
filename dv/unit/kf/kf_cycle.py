#!/usr/bin/env python3
"""Exact-cycle scenes and expected results for the twist filter unit test."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import kf_vectors as vectors  # noqa: E402
from model import drive, kf  # noqa: E402

OFFSETS = (-3, -2, -1, 0, 1, 2, 3)

# The record is offered a few cycles after the update ends, so reach further back there
UPDATE_END_OFFSETS = (-6, -5, -4) + OFFSETS
ALT_PHASE = 100
IMU_GAP = 300
TIMEOUT_ORIGIN = 3000
TIMEOUT_RULE = 4000

# Aim bases and snapshot expectations of the testbench
AIM_PAIR, AIM_PROBE, AIM_FUS = 0, 1, 2
SNAP_ZERO, SNAP_STATE, SNAP_EITHER = 0, 1, 2

SceneError = vectors.SceneError
require = vectors.require


class Phase:
    """One run of a scene: the events in the model's order and, where the specification
    leaves the outcome free, the other order and the counter that tells them apart."""

    def __init__(self, events, alt=None, decider=None):
        self.events = events
        self.alt = alt
        self.decider = decider


def mark(tag, text=""):
    return {"kind": "mark", "tag": tag, "text": text}


def aim(base, offset, extra=0):
    return mark("A", f"{base} {offset} {extra}")


def short_drive(seed, duration=0.30, **settings):
    return drive.generate(seed=seed, duration=duration, delay=(0.03, 0.04), **settings)


def index_of(events, test):
    return next(i for i, event in enumerate(events) if test(event))


def kind_of(events, kind, frame):
    return index_of(events, lambda e: e["kind"] == kind and e.get("frame") == frame)


def without(events, *positions):
    return [event for i, event in enumerate(events) if i not in positions]


def disabling_start(frame):
    regs = kf.default_settings(en=0, frame_time=frame["frame_time"], rec_addr=frame["rec_addr"])
    return {"kind": "start", "regs": regs, "frame": 1000}


# ---------------------------------------------------------------------------
# Scenes: each returns (phases, options)


def scene_beat_enable(seed):
    """An IMU beat taken around the cycle of the START that enables the filter."""
    scene = short_drive(seed)
    events = scene.events(kf.default_settings())
    start = kind_of(events, "start", 0)

    # Keep a few of the beats that the disabled filter discards
    events = [e for i, e in enumerate(events) if i >= start - 6 or e["kind"] != "imu"]
    start = kind_of(events, "start", 0)
    beat = index_of(events, lambda e: e["kind"] == "imu" and e["time"] > events[start]["time"])
    head, pair, tail = events[:start], [events[beat], events[start]], without(events[start + 1:], beat - start - 1)
    phases = []
    for offset in OFFSETS:
        order = pair if offset <= 0 else pair[::-1]
        phases.append(Phase(head + [aim(AIM_PAIR, offset)] + order + tail))
    return phases, {"check": lambda results: results[0].counters[kf.SAMPLES] != results[-1].counters[kf.SAMPLES]}


def scene_beat_disable(seed):
    """An IMU beat taken around the cycle of a START that disables the filter."""
    scene = short_drive(seed)
    events = vectors.drop_frames(scene.events(kf.default_settings()), {3, 4, 5})
    when = events[kind_of(events, "ego_done", 2)]["time"] + 0.02
    head = [e for e in events if e["time"] < when]
    beats = [e for e in events if e["time"] >= when and e["kind"] == "imu"][:4]
    off = disabling_start(scene.frames[2])
    discarded = head + [off] + beats
    phases = []
    for offset in OFFSETS:
        marked = head + [aim(AIM_PAIR, offset)]
        if offset < 0:
            phases.append(Phase(marked + [beats[0], off] + beats[1:], discarded, kf.SAMPLES))
        else:
            phases.append(Phase(marked + [off] + beats))
    return phases, {"check": lambda results: results[0].counters[kf.UPDATES] >= 2}


def scene_disable_at_update_end(seed):
    """A disabling START around the cycle in which an update's record is offered."""
    scene = short_drive(seed)
    frame = scene.frames[2]
    events = vectors.drop_frames(scene.events(kf.default_settings()), {3, 4, 5})
    events = vectors.lag_imu(events, frame["time"] - 0.002, 10.0, frame["start"] - frame["time"] + 0.01)
    sample = index_of(events, lambda e: e["kind"] == "imu"
                      and kf.diff(e["beat"] & 0xFFFFFFFF, frame["frame_time"]) >= 0)
    events = events[:sample + 1]
    off = disabling_start(frame)
    pending = without(events, kind_of(events, "fus_done", 2), kind_of(events, "ego_done", 2))
    phases = [Phase(events + [off])]
    for offset in UPDATE_END_OFFSETS:
        marked = events + [aim(AIM_PROBE, offset), off]
        phases.append(Phase(marked, pending + [off] if offset < 0 else None, kf.UPDATES))
    records = len(vectors.run_phase(events)[0].records)
    return phases, {"probe": "record", "probe_index": records - 1}


def snapshot_phases(events, position):
    """A probe run, then a snapshot read aimed around the probed event for every offset."""
    phases = [Phase(events)]
    for offset in OFFSETS:
        expect = SNAP_STATE if offset < 0 else SNAP_ZERO if offset > 0 else SNAP_EITHER
        read = [aim(AIM_PROBE, offset), mark("Q", str(expect))]
        phases.append(Phase(events[:position] + read + events[position:]))
    return phases, {"probe": "uninit", "probe_index": 0}


def scene_snap_tb_reset(seed):
    """A snapshot read around the cycle in which a time-base reset uninitializes the filter."""
    scene = short_drive(seed, duration=0.26, restarts=[(0.235, 0)], first_tick=2_000_000)
    events = [e for e in scene.events(kf.default_settings()) if e.get("frame", 0) < 3]
    reset = index_of(events, lambda e: e["kind"] == "imu" and e["time"] >= 0.235)
    events = events[:reset + 4]
    phases, options = snapshot_phases(events, reset + 1)
    options["check"] = lambda results: results[0].counters[kf.TB_RESET] == 1 and results[0].counters[kf.UPDATES] >= 1
    return phases, options


def scene_snap_reject(seed):
    """A snapshot read around the cycle in which a gate rejection uninitializes the filter."""
    scene = short_drive(seed, duration=0.26)
    rng = np.random.default_rng(seed + 3000)
    frame = scene.frames[3]
    wrong = np.array(frame["truth"]) + np.array([1.5, -0.8, 0.0, 0.0, 0.0])
    frame["meas"] = drive.measure(scene.fields, wrong, frame["meas"]["usable"] or [0, 1, 2, 3],
                                  scene.options.radar_sigma, rng)
    events = [e for e in scene.events(kf.default_settings(), {3: {"reject_max": 1}}) if e.get("frame", 0) < 4]
    done = kind_of(events, "fus_done", 3)
    events = events[:done + 1] + [mark("W", "0")] + events[done + 1:]
    phases, options = snapshot_phases(events, done + 1)
    flags = kf.REJECTED | kf.UNINIT
    options["check"] = lambda results: results[0].records[3][1][1] & flags == flags
    return phases, options


def scene_timeout_origin(seed):
    """A timeout right after the time-origin sample, with the next beat aimed around its cycle."""
    scene = short_drive(seed)
    first, second = scene.frames[0], scene.frames[1]
    origin = next(s for s in scene.imu if s["time"] > first["start"] + 0.001)
    frame_time = (origin["timestamp"] + 9_500) & 0xFFFFFFFF
    later = [s for s in scene.imu if kf.diff(s["timestamp"], frame_time) >= 0][:5]
    regs = kf.default_settings(frame_time=first["frame_time"], rec_addr=first["rec_addr"])
    events = [kf.start_event(regs), kf.fus_done_event(first["meas"]), kf.ego_done_event(),
              kf.imu_event(origin["beat"])]
    regs = kf.default_settings(frame_time=frame_time, rec_addr=second["rec_addr"], timeout=TIMEOUT_ORIGIN)
    events += [kf.start_event(regs), kf.fus_done_event(second["meas"]), kf.ego_done_event()]
    beat = kf.imu_event(later[0]["beat"])
    fired = dict(kf.timeout_event(), tag="N")
    rest = [kf.imu_event(s["beat"]) for s in later[1:]]
    phases = []
    for offset in OFFSETS:
        marked = events + [aim(AIM_FUS, offset, TIMEOUT_ORIGIN)]
        taken, timed_out = marked + [beat, fired] + rest, marked + [fired, beat] + rest
        if offset < 0:
            phases.append(Phase(taken))
        elif offset > 0:
            phases.append(Phase(timed_out))
        else:
            phases.append(Phase(taken, timed_out, kf.TIMEOUTS))
    flags = kf.INIT | kf.APPLIED | kf.TIMEOUT
    return phases, {"check": lambda results: results[-1].records[1][1][1] & flags == flags
                    and results[0].records[1][1][1] & flags == kf.INIT | kf.APPLIED}


def scene_timeout_rule(seed):
    """A late measurement waits at the head of the queue for the record buffer, held by its
    consumer, while the measurement behind it waits past its timeout. Only the head counts, so
    no timeout fires and the frame-time sample that arrives meanwhile is used."""
    scene = short_drive(seed, duration=0.35)
    held, following = scene.frames[2], scene.frames[3]
    changes = {3: {"timeout": TIMEOUT_RULE}}
    events = [e for e in scene.events(kf.default_settings(), changes) if e.get("frame", 0) < 4]
    events = vectors.lag_imu(events, following["time"] - 0.002, 10.0, 1.0)
    lagged = index_of(events, lambda e: e["kind"] == "imu" and e["time"] > following["start"] + 0.5)
    events = events[:lagged + 8]

    # Hold the record consumer from the held frame's START
    start = kind_of(events, "start", 2)
    events.insert(start, dict(kf.rec_hold_event(), tag="H", text="{records}"))

    # Repeat the held frame's time after its ego record, so that the measurement is late
    ego = kind_of(events, "ego_done", 2)
    regs = kf.default_settings(frame_time=held["frame_time"], rec_addr=held["rec_addr"] + 0x8000)
    late = [{"kind": "start", "regs": regs, "frame": 1000}, {"kind": "fus_done", "meas": held["meas"], "frame": 1000},
            {"kind": "ego_done", "frame": 1000}]
    events = events[:ego + 1] + late + events[ego + 1:]

    # Let the timeout fire while the consumer holds, then release it
    ego = kind_of(events, "ego_done", 3)
    wait = [dict(kf.timeout_event(), tag="W", text=str(TIMEOUT_RULE + 500)),
            dict(kf.rec_release_event(), tag="U")]
    events = events[:ego + 1] + wait + events[ego + 1:]

    def check(results):
        flags = [words[1] for _, words in results[0].records]
        return (len(flags) == 5 and flags[3] & kf.LATE_FLAG and not flags[4] & kf.TIMEOUT
                and results[0].counters[kf.TIMEOUTS] == 0)
    return [Phase(events)], {"check": check}


SCENES = {
    "beat_enable": scene_beat_enable,
    "beat_disable": scene_beat_disable,
    "disable_at_update_end": scene_disable_at_update_end,
    "snap_tb_reset": scene_snap_tb_reset,
    "snap_reject": scene_snap_reject,
    "timeout_origin": scene_timeout_origin,
    "timeout_rule": scene_timeout_rule,
}


# ---------------------------------------------------------------------------
# Files


def write_outcome(out, number, events):
    result, notes = vectors.run_phase(events)
    table = vectors.beat_table(result)
    lines = vectors.write_phase(out, number, events, notes, result, table, set())
    return result, lines, len(table)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    values = dict(arg[1:].split("=", 1) for arg in args.plusargs if arg.startswith("+") and "=" in arg)
    name = values.get("scene", "beat_enable")
    seed = int(values.get("seed", "1"))
    if name not in SCENES:
        print(f"kf_cycle: unknown scene {name}")
        return 1
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Build the phases and run the model on each order
    print(f"kf_cycle: scene {name}, seed {seed}", flush=True)
    try:
        phases, options = SCENES[name](seed)
    except (SceneError, StopIteration) as error:
        print(f"kf_cycle: scene {name} cannot be built: {error!r}")
        return 1
    results = []
    lines = []
    for number, phase in enumerate(phases):
        result, phase_lines, beats = write_outcome(out, number, phase.events)
        results.append(result)
        print(f"kf_cycle: phase {number}: {len(phase.events)} events, {vectors.describe(result)}, "
              f"{beats} expected beats", flush=True)
        if phase.alt is not None:
            other, _, _ = write_outcome(out, number + ALT_PHASE, phase.alt)
            (out / f"alt_{number}.txt").write_text(f"{phase.decider}\n")
            print(f"kf_cycle: phase {number} other outcome: {vectors.describe(other)}", flush=True)
            if other.counters[phase.decider] == result.counters[phase.decider]:
                print(f"kf_cycle: the two outcomes of phase {number} share {kf.COUNTER_NAMES[phase.decider]}")
                return 1
        if number:
            lines += ["C", "R"]
        lines += phase_lines
    lines.append("C")
    check = options.get("check")
    if check is not None and not check(results):
        print(f"kf_cycle: scene {name} does not exercise its case")
        return 1

    config = {"scene": name, "seed": seed, "phases": len(phases), "sink": "random", "timing": "fixed",
              "imu_gap": IMU_GAP, "probe": options.get("probe", "none"), "probe_index": options.get("probe_index", 0),
              "end": 0}
    (out / "config.txt").write_text("".join(f"{key} {value}\n" for key, value in config.items()))
    (out / "stim.txt").write_text("\n".join(lines) + "\n")
    print(f"kf_cycle: wrote {len(lines)} stimulus lines to {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
