#!/usr/bin/env python3
"""Filter unit scenes for lateness, flushed timeouts and the anchor behind a late head."""

import sys

import kf_vectors as vectors
from kf_vectors import require
from model import drive, kf

# Frame delays below the frame period, so that a START always comes before the next frame time
SHORT_DELAY = (0.030, 0.045)
TIMEOUT = 30000
STATUS_MASK = 0x03FF001F
FAR_AHEAD = 0x40000000
RESTART_JUMP = 10_000_000
HOLD_TIME = 0.62


# ---------------------------------------------------------------------------
# Testbench steps


def hold():
    """Stop the record consumer once it has taken the records the model has handed off."""
    return dict(kf.rec_hold_event(), tag="H", text="{records}")


def release():
    return dict(kf.rec_release_event(), tag="U")


def status_check():
    """Wait until KF_STATUS shows the model's word, filled in by with_status."""
    return {"kind": "mark", "tag": "K"}


def with_status(events):
    """Fill every KF_STATUS check with the model's word at that point."""
    model = kf.Filter()
    out = []
    for index, event in enumerate(events):
        event = dict(event)
        model.event_index = index
        if event["kind"] == "mark":
            if event["tag"] == "K":
                event["text"] = f"{STATUS_MASK:x} {model.status() & STATUS_MASK:x}"
                event["status"] = model.status()
        else:
            getattr(model, "_on_" + event["kind"])(event)
        out.append(event)
    return out


def queue_before(events, index):
    """Number of queued measurements in front of event index."""
    model = kf.Filter()
    for position, event in enumerate(events[:index]):
        model.event_index = position
        if event["kind"] != "mark":
            getattr(model, "_on_" + event["kind"])(event)
    return len(model.queue)


def position(events, kind, number):
    matches = [index for index, event in enumerate(events) if event["kind"] == kind and event.get("frame") == number]
    require(len(matches) == 1, f"no single {kind} of frame {number}")
    return matches[0]


def first_after(events, time):
    return next(index for index, event in enumerate(events) if event.get("time", 0.0) > time)


def statuses(events):
    return [event["status"] for event in events if event.get("tag") == "K"]


# ---------------------------------------------------------------------------
# Scenes


def scene_after_no_origin(seed):
    """A measurement queued without a time origin, with a frame time of an old time base.

    The first phase holds it in the queue behind a held record until the next START,
    the second lets it go at once. Both must give the same records.
    """
    scene = drive.generate(seed=seed, duration=1.0, delay=SHORT_DELAY)
    held, off, ahead, following = 6, 7, 8, 9
    far = (scene.frames[ahead]["frame_time"] + FAR_AHEAD) % kf.WRAP
    changes = {off: {"en": 0}, ahead: {"frame_time": far}}
    free = scene.events(kf.default_settings(), changes)

    # Hold the record of the frame before the disabling START until after the next START
    events = list(free)
    events.insert(position(events, "start", held), hold())
    ego = position(events, "ego_done", following) + 1
    events[ego:ego] = [status_check(), release()]
    options = {"queued": [queue_before(phase, position(phase, "start", following)) for phase in (events, free)],
               "far": far, "following": scene.frames[following]["frame_time"]}
    return [with_status(events), free], options


def timeout_phase(seed, restart):
    """A timeout that fires while the record buffer is held, then a flush before the update."""
    number = 7
    options = drive.DriveOptions(seed=seed, duration=1.0, delay=SHORT_DELAY)
    period = 1.0 / options.frame_rate
    time = options.delay[1] + 0.02 + number * period
    gap = (time - 0.005, 0.053)
    end = sum(gap)
    restarts = [(end, options.first_tick + round(end / options.tick) + RESTART_JUMP)] if restart else []
    scene = drive.generate(seed=seed, duration=1.0, delay=SHORT_DELAY, imu_gaps=[gap], restarts=restarts)
    frame = scene.frames[number]
    require(abs(frame["time"] - time) < 1e-9 and frame["start"] + 0.0005 < end
            and scene.frames[number + 1]["time"] > end, "the IMU gap does not catch the frame alone")

    changes = {n: {"timeout": TIMEOUT} for n in range(number, len(scene.frames))}
    if not restart:
        changes[number + 1] = {"en": 0}
    events = scene.events(kf.default_settings(), changes)
    events.insert(position(events, "start", number - 1), hold())
    done = position(events, "fus_done", number) + 1
    events[done:done] = [dict(kf.timeout_event(), time=events[done - 1]["time"]), status_check()]
    if restart:
        events.insert(position(events, "start", number + 1), release())
    else:
        events.insert(position(events, "start", number + 1) + 1, release())
    return with_status(events), frame["rec_addr"]


def scene_timeout_flushed(seed):
    phases = []
    flushed = []
    for restart in (False, True):
        events, address = timeout_phase(seed, restart)
        phases.append(events)
        flushed.append(address)
    return phases, {"flushed": flushed, "statuses": [statuses(events) for events in phases]}


def scene_anchor_behind_late_head(seed):
    """A late measurement waits at the head for the held record buffer while the ring fills."""
    scene = drive.generate(seed=seed, duration=1.4, delay=SHORT_DELAY)
    held, following = 5, 6
    frame = scene.frames[held]
    begin = scene.frames[following]["start"]
    resume = begin + HOLD_TIME
    events = scene.events(kf.default_settings())
    later = {f["number"] for f in scene.frames if begin < f["start"] < resume + 0.002}
    events = vectors.drop_frames(events, later)

    # Repeat the held frame's time after its ego record, so that the measurement is late
    events.insert(position(events, "start", held), hold())
    ego = position(events, "ego_done", held) + 1
    time = events[ego - 1]["time"]
    regs = kf.default_settings(frame_time=frame["frame_time"], rec_addr=frame["rec_addr"] + 0x8000)
    events[ego:ego] = [{"kind": "start", "regs": regs, "frame": 1000, "time": time},
                       {"kind": "fus_done", "meas": frame["meas"], "frame": 1000, "time": time},
                       {"kind": "ego_done", "frame": 1000, "time": time}]

    # Check the held anchor with a full ring, then release the record consumer
    at = first_after(events, resume)
    events[at:at] = [status_check(), release()]
    events = with_status(events)
    return [events], {"statuses": statuses(events), "late_address": regs["rec_addr"],
                      "following": scene.frames[following]["frame_time"]}


LATE_SCENES = {
    "after_no_origin": scene_after_no_origin,
    "timeout_flushed": scene_timeout_flushed,
    "anchor_behind_late_head": scene_anchor_behind_late_head,
}


# ---------------------------------------------------------------------------
# What each scene must reach


def flags_of(result):
    """Flags without PSEUDO_VZ by frame time."""
    return {words[0]: words[1] & 0xFF & ~kf.PSEUDO_VZ for _, words in result.records}


def check_late_scene(name, results, options):
    vectors.check_scene(name, results, options)
    if name == "after_no_origin":
        held, free = results
        require(options["queued"] == [1, 0], f"measurements queued at the next START {options['queued']}, not 1 and 0")
        require(held.records == free.records, "the model's records differ between the phases")
        require(all(a == b for i, (a, b) in enumerate(zip(held.counters, free.counters)) if i != kf.OUT_DROP),
                "the model's counters differ between the phases")
        flags = flags_of(held)
        require(held.counters[kf.LATE] == 0 and held.counters[kf.FLUSH] == 0, "late or flushed measurements")
        require(flags.get(options["far"]) == kf.UNINIT, "the measurement without a time origin is not UNINIT")
        require(flags.get(options["following"]) == kf.INIT | kf.APPLIED, "the next measurement does not initialize")
    if name == "timeout_flushed":
        for result, address, status in zip(results, options["flushed"], options["statuses"]):
            counters = result.counters
            require(status == [0x7], f"KF_STATUS {[hex(s) for s in status]} after the timeout, not 0x7")
            require(counters[kf.FLUSH] == 1 and counters[kf.TIMEOUTS] == 0, "no flush, or a timeout counted")
            require(all(a != address for a, _ in result.records), "the flushed frame has a record")
            require(not any(words[1] & kf.TIMEOUT for _, words in result.records), "a record carries TIMEOUT")
        require(results[0].counters[kf.TB_RESET] == 0 and results[1].counters[kf.TB_RESET] == 1,
                "the flushes are not by a disabling START and by a time-base reset")
    if name == "anchor_behind_late_head":
        result = results[0]
        flags = flags_of(result)
        require(options["statuses"] == [0x0200000B], f"KF_STATUS {[hex(s) for s in options['statuses']]} "
                "while held, not 0x200000b")
        require(any(address == options["late_address"] and words[1] & kf.LATE_FLAG
                    for address, words in result.records), "no late record")
        require(flags.get(options["following"]) == kf.APPLIED, "the measurement behind the late one is not applied")
        require(result.counters[kf.RING_ADV] > 0 and result.counters[kf.MEAS_DROP] == 0,
                "no ring advance after the release, or a dropped measurement")


def main():
    return vectors.main(LATE_SCENES, check_late_scene)


if __name__ == "__main__":
    sys.exit(main())
