#!/usr/bin/env python3
# Twist filter model self-checks

import math
import random
import sys
import time
import zlib
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import drive, emf, kf, kf_accuracy, kf_float  # noqa: E402

RESULTS = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        RESULTS["passed"] += 1
        print(f"PASS {name} {detail}".rstrip(), flush=True)
    else:
        RESULTS["failed"] += 1
        print(f"FAIL {name} {detail}".rstrip(), flush=True)


class TraceEngine:
    """Engine that keeps a checksum of its steps, the anchor's ticks and its step count."""

    @staticmethod
    def _mix(state, *step):
        return zlib.crc32(repr((state[0],) + step).encode())

    def cur_step(self, state, span, fields, settings):
        return (self._mix(state, "c", span, fields[0]), state[1] + span, state[2] + 1)

    def anc_step(self, anchor, span, fields, settings):
        return (self._mix(anchor, "a", span, fields[0]), anchor[1] + span, anchor[2] + 1)

    def extrap(self, anchor, span, fields, settings):
        return (self._mix(anchor, "x", span, fields[0]), anchor[1] + span, anchor[2])

    def init(self, meas, settings, fields):
        return (self._mix((0,), "i", meas["status"]), 0, 0), False

    def update(self, anchor, meas, settings, fields):
        accepted = not meas["status"] & 0x80000000
        return (self._mix(anchor, "u", meas["status"]), anchor[1], anchor[2]), accepted, 0, False

    def current_of(self, anchor):
        return anchor

    @staticmethod
    def nis_word(nis):
        return nis

    def record_words(self, anchor, fields, nis, settings):
        return [anchor[0], anchor[1] & 0xFFFFFFFF, anchor[2], fields[0] & 0xFFFF] + [0] * 10

    def out_beat(self, state, t, fields, updates, settings):
        return t | (state[0] << 32) | ((updates & 63) << 122)


# Hand-made event lists

PERIOD = 1000


def beat(t, fx=0):
    return drive.pack_imu(t & 0xFFFFFFFF, [fx / 1024.0, 0.0, 9.81], [0.0, 0.0, 0.0])


def meas(tag=0, reject=False, valid=True, held=0x14, failed=0):
    return {"info": [0] * 15, "infovec": [0] * 5, "held": held, "failed": failed, "twist_words": [0] * 3,
            "status": (0x80000000 if reject else 0) | (1 if valid else 0) | (tag << 24 & 0x7F000000)}


def frame(events, frame_time, tag=0, settings=None, **kwargs):
    regs = kf.default_settings(frame_time=frame_time & 0xFFFFFFFF, rec_addr=0x1000 + 64 * tag)
    regs.update(settings or {})
    events.append(kf.start_event(regs))
    events.append(kf.fus_done_event(meas(tag, **kwargs)))
    events.append(kf.ego_done_event())


def samples(events, first, last, fx=0):
    for t in range(first, last + 1, PERIOD):
        events.append(kf.imu_event(beat(t, fx)))


def trace_run(events):
    return kf.run(events, TraceEngine())


# ---------------------------------------------------------------------------
# Time rules


def test_time_rules():
    # Origin, partial step at the frame time, re-propagation
    events = []
    frame(events, 0, tag=1, settings={"en": 1})
    samples(events, 10000, 20000)
    frame(events, 15500, tag=2)
    samples(events, 21000, 25000)
    result = trace_run(events)
    counters = result.counters
    check("origin_not_stored", counters[kf.SAMPLES] == 15, f"samples {counters[kf.SAMPLES]}")
    first, second = result.records
    check("first_record_uninit", first[1][1] & kf.UNINIT and not first[1][1] & kf.APPLIED,
          f"flags {first[1][1]:#x}")
    check("init_at_frame_time", second[1][1] & (kf.INIT | kf.APPLIED) == kf.INIT | kf.APPLIED,
          f"flags {second[1][1]:#x}")

    # Anchor stepped 15500 -> 22300 in eight steps, the first and last partial
    events = []
    frame(events, 0, tag=1)
    samples(events, 10000, 20000)
    frame(events, 15500, tag=2)
    samples(events, 21000, 25000)
    frame(events, 22300, tag=3)
    samples(events, 26000, 27000)
    result = trace_run(events)
    words = result.records[2][1]
    check("anchor_steps_to_frame_time", words[3] == 22300 - 15500 and words[4] == 8,
          f"span {words[3]} steps {words[4]}")
    check("frame_time_sample", words[5] == 0, "interval sample used")
    check("updates_counted", result.counters[kf.UPDATES] == 2 and result.records[2][1][1] >> 16 == 2)

    # Backward and repeated samples are dropped
    events = []
    frame(events, 0, tag=1)
    for t in (1000, 2000, 2000, 1500, 3000, 2999, 4000):
        events.append(kf.imu_event(beat(t)))
    result = trace_run(events)
    check("drop_backward_repeated", result.counters[kf.DROP_SAMPLE] == 3 and result.counters[kf.SAMPLES] == 3,
          f"dropped {result.counters[kf.DROP_SAMPLE]} accepted {result.counters[kf.SAMPLES]}")

    # Gap of either sign resets the time base
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 5000)
    events.append(kf.imu_event(beat(5000 + 100001)))
    events.append(kf.imu_event(beat(5000 + 100001 + 1000)))
    events.append(kf.imu_event(beat(100)))
    result = trace_run(events)
    check("time_base_reset_both_signs", result.counters[kf.TB_RESET] == 2, f"resets {result.counters[kf.TB_RESET]}")
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 5000)
    events.append(kf.imu_event(beat(5000 + 100000)))
    result = trace_run(events)
    check("gap_limit_inclusive", result.counters[kf.TB_RESET] == 0 and result.counters[kf.SAMPLES] == 5)

    # Wrap of the timestamp
    events = []
    frame(events, 0, tag=1)
    base = (1 << 32) - 5500
    samples(events, base, base + 12000)
    frame(events, (base + 3000) & 0xFFFFFFFF, tag=2)
    frame(events, (base + 8200) & 0xFFFFFFFF, tag=3)
    samples(events, base + 13000, base + 14000)
    result = trace_run(events)
    flags = [words[1] & 0xFF for _, words in result.records]
    check("wrap", result.counters[kf.DROP_SAMPLE] == 0 and result.counters[kf.LATE] == 0
          and flags[2] & kf.APPLIED and result.records[2][1][3] == 5200, f"flags {flags}")


def test_measurement_rules():
    # Repeated frame time is late (a frame re-run)
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 9000)
    frame(events, 5500, tag=2)
    frame(events, 5500, tag=3)
    samples(events, 10000, 12000)
    result = trace_run(events)
    third = result.records[2][1]
    check("repeated_frame_time_late", third[1] & kf.LATE_FLAG and not any(third[2:]) and result.counters[kf.LATE] == 1,
          f"flags {third[1]:#x}")
    check("late_interrupt", sum(1 for _, name in result.irq if name == "FILTER_ERR") == 1)

    # Frame time at or before the anchor is late
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 9000)
    frame(events, 5500, tag=2)
    frame(events, 4000, tag=3)
    result = trace_run(events)
    check("before_anchor_late", result.records[2][1][1] & kf.LATE_FLAG)

    # Third measurement while two wait is dropped
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 3000)
    frame(events, 5500, tag=2)
    frame(events, 6500, tag=3)
    frame(events, 7500, tag=4)
    samples(events, 4000, 9000)
    result = trace_run(events)
    check("queue_full_drop", result.counters[kf.MEAS_DROP] == 1 and len(result.records) == 3
          and result.records[2][1][0] == 6500, f"drops {result.counters[kf.MEAS_DROP]} records {len(result.records)}")

    # Rejections in a row make the filter uninitialized, the next one re-initializes
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 2000)
    time_now = 2000
    for tag in range(2, 8):
        frame(events, time_now + 500, tag=tag, reject=tag in (3, 4, 5))
        samples(events, time_now + 1000, time_now + 3000)
        time_now += 3000
    result = trace_run(events, )
    flags = [words[1] & 0xFF for _, words in result.records]
    expected = [kf.UNINIT, kf.INIT | kf.APPLIED, kf.REJECTED, kf.REJECTED, kf.REJECTED | kf.UNINIT,
                kf.INIT | kf.APPLIED | kf.REINIT, kf.APPLIED]
    check("reject_max_reinit", flags == expected, f"flags {[hex(f) for f in flags]}")

    # Not initialized by a frame without vx and vy
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 3000)
    frame(events, 2500, tag=2, failed=0x2)
    samples(events, 4000, 6000)
    frame(events, 5500, tag=3, valid=False, failed=0x1F)
    result = trace_run(events)
    flags = [words[1] & 0xFF for _, words in result.records]
    check("no_init_without_vx_vy", flags == [kf.UNINIT] * 3, f"flags {[hex(f) for f in flags]}")


def test_limits():
    # Held anchor with a full ring holds the stream off
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 3000)
    frame(events, 2500, tag=2)
    samples(events, 4000, 10000)
    regs = kf.default_settings(frame_time=10500, rec_addr=0x2000)
    events.append(kf.start_event(regs))
    samples(events, 11000, 11000 + 600 * PERIOD)
    held = kf.Filter(TraceEngine())
    for index, event in enumerate(events):
        held.event_index = index
        getattr(held, "_on_" + event["kind"])(event)
    check("ring_full_holds_stream", len(held.ring) == kf.RING and len(held.pending) == 89
          and held.status() >> 16 == kf.RING and held.status() & 2, f"ring {len(held.ring)} waiting {len(held.pending)}")
    events.append(kf.fus_done_event(meas(3)))
    events.append(kf.ego_done_event())
    result = trace_run(events)
    check("ring_full_released", result.counters[kf.SAMPLES] == 610 and result.counters[kf.RING_ADV] == 89
          and len(result.records) == 3, f"samples {result.counters[kf.SAMPLES]}")

    # Ring advance without a queued measurement
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 3000)
    frame(events, 2500, tag=2)
    samples(events, 4000, 4000 + 520 * PERIOD)
    result = trace_run(events)
    check("ring_advance", result.counters[kf.RING_ADV] == 520 + 1 - (kf.RING - 1) and result.status >> 16 == kf.RING,
          f"advances {result.counters[kf.RING_ADV]}")


def test_disable_timeout():
    # Disable with a measurement pending flushes it
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 3000)
    frame(events, 5500, tag=2)
    events.append(kf.start_event(kf.default_settings(en=0)))
    samples(events, 4000, 9000)
    result = trace_run(events)
    check("disable_flushes", result.counters[kf.FLUSH] == 1 and len(result.records) == 1
          and result.counters[kf.SAMPLES] == 2, f"flush {result.counters[kf.FLUSH]} records {len(result.records)}")

    # Timeout extrapolates from the newest sample, capped at the gap limit
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 3000)
    frame(events, 2500, tag=2)
    samples(events, 4000, 5000, fx=7)
    frame(events, 5000 + 90000, tag=3, settings={"gap": 50000, "timeout": 1000})
    events.append(kf.timeout_event())
    samples(events, 6000, 96000)
    result = trace_run(events)
    words = result.records[2][1]
    check("timeout_extrapolates", words[1] & kf.TIMEOUT and words[3] == 2500 + 50000 and words[5] == 7
          and result.counters[kf.TIMEOUTS] == 1, f"flags {words[1]:#x} span {words[3]}")
    check("after_timeout_drop", result.counters[kf.DROP_SAMPLE] == 50 and result.counters[kf.TB_RESET] == 1,
          f"dropped {result.counters[kf.DROP_SAMPLE]} resets {result.counters[kf.TB_RESET]}")

    # Timeout held open: samples before the frame time are stepped, one at it leaves unstepped
    def timed_out(hold):
        events = []
        frame(events, 0, tag=1)
        samples(events, 1000, 3000)
        frame(events, 2500, tag=2)
        samples(events, 4000, 5000, fx=7)
        frame(events, 9500, tag=3, settings={"timeout": 1000})
        late = [kf.imu_event(beat(t, fx)) for t, fx in ((6000, 9), (7000, 9), (9500, 11), (10000, 13))]
        if hold:
            events += [kf.timeout_event(hold=True)] + late + [kf.extrap_event()]
        else:
            events += late[:2] + [kf.timeout_event()] + late[2:]
        samples(events, 11000, 12000)
        frame(events, 10500, tag=4)
        samples(events, 13000, 14000)
        return trace_run(events)

    held, direct = timed_out(True), timed_out(False)
    words = held.records[2][1]
    check("timeout_catch_up", words[1] & kf.TIMEOUT and words[3] == 9500 - 2500 and words[4] == 5 and words[5] == 9,
          f"flags {words[1]:#x} span {words[3]} steps {words[4]} fx {words[5]}")
    words = held.records[3][1]
    check("timeout_frame_time_sample_unstepped", words[3] == 10500 - 2500 and words[4] == 7,
          f"span {words[3]} steps {words[4]}")
    check("timeout_hold_same_records", held.records == direct.records
          and held.counters[kf.SAMPLES] == direct.counters[kf.SAMPLES] + 1
          and direct.counters[kf.DROP_SAMPLE] == 1 and held.counters[kf.DROP_SAMPLE] == 0,
          f"samples {held.counters[kf.SAMPLES]} against {direct.counters[kf.SAMPLES]}")

    # Timeout that fires before the information is in, and after the frame-time sample, is ignored
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 3000)
    frame(events, 2500, tag=2)
    samples(events, 4000, 5000)
    regs = kf.default_settings(frame_time=9500, rec_addr=0x1000 + 64 * 3, timeout=1000)
    events.append(kf.start_event(regs))
    samples(events, 6000, 10000)
    events.append(kf.timeout_event())
    events.append(kf.fus_done_event(meas(3)))
    events.append(kf.ego_done_event())
    result = trace_run(events)
    check("timeout_ignored_before_information", not result.records[2][1][1] & kf.TIMEOUT
          and result.counters[kf.TIMEOUTS] == 0, f"flags {result.records[2][1][1]:#x}")

    # Timeout before any accepted sample extrapolates from the time-origin sample
    events = []
    frame(events, 0, tag=1)
    events.append(kf.imu_event(beat(1000, fx=5)))
    frame(events, 5500, tag=2, settings={"timeout": 1000})
    events.append(kf.timeout_event())
    result = trace_run(events)
    words = result.records[1][1]
    check("timeout_from_origin_sample", words[1] & 0xFF == kf.INIT | kf.APPLIED | kf.TIMEOUT and words[5] == 5,
          f"flags {words[1]:#x} fx {words[5]}")

    # No timeout behind a late measurement that waits for the record buffer, because only the head
    # counts, so the frame-time sample that arrives after the release is used
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 3000)
    frame(events, 2500, tag=2)
    events.append(kf.rec_hold_event())
    samples(events, 4000, 5000)
    frame(events, 4500, tag=3)
    frame(events, 4500, tag=4)
    samples(events, 6000, 6000, fx=6)
    frame(events, 7500, tag=5, settings={"timeout": 1000})
    events.append(kf.timeout_event())
    events.append(kf.rec_release_event())
    samples(events, 8000, 9000)
    result = trace_run(events)
    flags = [words[1] & 0xFF for _, words in result.records]
    words = result.records[4][1]
    check("no_timeout_behind_late_head", flags[3] & kf.LATE_FLAG and not words[1] & kf.TIMEOUT
          and words[1] & kf.APPLIED and result.counters[kf.TIMEOUTS] == 0,
          f"flags {[hex(f) for f in flags]} record flags {words[1]:#x}")

    # Write error on a record
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 3000)
    frame(events, 2500, tag=2)
    samples(events, 4000, 5000)
    events.insert(4, kf.bresp_event(True))
    result = trace_run(events)
    names = [name for _, name in result.irq]
    check("write_error", result.counters[kf.WR_ERR] == 1 and names.count("FILTER_DONE") == 2
          and names.count("FILTER_ERR") == 1 and result.status & 0x10 == 0, f"irq {names}")


def stepped(events):
    """Filter after the events, without the end-of-run record responses."""
    model = kf.Filter(TraceEngine())
    for index, event in enumerate(events):
        model.event_index = index
        getattr(model, "_on_" + event["kind"])(event)
    return model


def initialized():
    """An initialization at 2500 and samples up to 5000."""
    events = []
    frame(events, 0, tag=1)
    samples(events, 1000, 3000)
    frame(events, 2500, tag=2)
    samples(events, 4000, 5000)
    return events


def test_queue_order():
    # The anchor moves toward a measurement behind a late head that waits for the record buffer
    events = initialized()
    events.append(kf.rec_hold_event())
    frame(events, 4500, tag=3)
    frame(events, 4500, tag=4)
    frame(events, 7500, tag=5)
    samples(events, 6000, 6000 + 600 * PERIOD)
    held = stepped(events)
    check("anchor_behind_late_head", held.anchor_time == 7500 and held.status() & 0xE == 0xA
          and len(held.ring) == kf.RING and held.counters[kf.RING_ADV] == 0 and len(held.pending) == 87,
          f"anchor {held.anchor_time} status {held.status():#x} advances {held.counters[kf.RING_ADV]}")
    events.append(kf.rec_release_event())
    result = trace_run(events)
    words = result.records[4][1]
    check("update_behind_late_head", result.records[3][1][1] & kf.LATE_FLAG and words[1] & kf.APPLIED
          and words[3] == 7500 - 2500 and words[4] == 7 and result.counters[kf.RING_ADV] == 87,
          f"span {words[3]} steps {words[4]} advances {result.counters[kf.RING_ADV]}")

    # A measurement queued without a time origin makes no later one late, however long it waits
    def far_ahead(hold):
        events = initialized()
        if hold:
            events.append(kf.rec_hold_event())
        frame(events, 4500, tag=3)
        events.append(kf.start_event(kf.default_settings(en=0)))
        frame(events, 0x40000000, tag=4)
        samples(events, 6000, 8000)
        frame(events, 7500, tag=5)
        queued = len(stepped(events).queue)
        events.append(kf.rec_release_event())
        samples(events, 9000, 10000)
        frame(events, 9500, tag=6)
        samples(events, 11000, 12000)
        return trace_run(events), queued

    (held, queued), (free, gone) = far_ahead(True), far_ahead(False)
    flags = [words[1] & 0xFF for _, words in held.records]
    check("no_origin_not_compared", queued == 2 and gone == 0 and held.records == free.records
          and held.counters == free.counters and held.counters[kf.LATE] == 0
          and flags[3:] == [kf.UNINIT, kf.INIT | kf.APPLIED, kf.APPLIED],
          f"queued {queued} and {gone}, flags {[hex(f) for f in flags]}")

    # A measurement flushed after its timeout fired is not counted, and the next one carries no TIMEOUT
    def flushed(by_reset):
        events = initialized()
        events.append(kf.rec_hold_event())
        frame(events, 4500, tag=3)
        frame(events, 9500, tag=4, settings={"timeout": 1000})
        events.append(kf.timeout_event())
        status = stepped(events).status()
        if by_reset:
            samples(events, 5000 + 200000, 5000 + 203000)
        else:
            events.append(kf.start_event(kf.default_settings(en=0)))
            frame(events, 0, tag=5)
            samples(events, 6000, 9000)
        events.append(kf.rec_release_event())
        base = 5000 + 200000 if by_reset else 6000
        frame(events, base + 3500, tag=6, settings={"timeout": 1000})
        samples(events, base + 4000, base + 6000)
        return trace_run(events), status

    for name, by_reset in (("disable", False), ("time_base_reset", True)):
        result, status = flushed(by_reset)
        flags = [words[1] & 0xFF for _, words in result.records]
        check(f"timeout_flushed_{name}", status & 0xE == 0x6 and result.counters[kf.FLUSH] == 1
              and result.counters[kf.TIMEOUTS] == 0 and not any(f & kf.TIMEOUT for f in flags)
              and flags[-1] & kf.APPLIED, f"status {status:#x} flags {[hex(f) for f in flags]}")


# ---------------------------------------------------------------------------
# Interleaving


def shuffled(events, rng, spread):
    """Events with every IMU beat after the second START delayed by up to spread frame events.

    The beats before it stay in place, so that the same samples follow the
    enabling START and one of them comes before the next START.
    """
    imu = [event for event in events if event["kind"] == "imu"]
    other = [event for event in events if event["kind"] != "imu"]
    keys = []
    position = 0
    frame_rank = 0
    latest = 0.0
    starts = 0
    for event in events:
        starts += event["kind"] == "start"
        if event["kind"] == "imu":
            delay = rng.uniform(0.0, spread) if starts >= 2 else 0.0
            latest = max(latest, frame_rank + delay)
            keys.append((latest, 1, position))
        else:
            frame_rank += 1
            keys.append((frame_rank, 0, position))
        position += 1
    order = sorted(range(len(events)), key=lambda i: keys[i])
    out = [events[i] for i in order]
    assert [e for e in out if e["kind"] == "imu"] == imu and [e for e in out if e["kind"] != "imu"] == other
    return out


def test_interleaving(engine_factory, name, duration=1.0, seeds=(11,), spreads=(0.0, 1.5, 4.0), frame_changes=None,
                      **drive_settings):
    for seed in seeds:
        scene = drive.generate(seed=seed, duration=duration, **drive_settings)
        events = scene.events(kf.default_settings(), frame_changes)
        reference = kf.run(events, engine_factory())
        rng = random.Random(seed)
        same = True
        peak = 0
        for spread in spreads:
            result = kf.run(shuffled(events, rng, spread), engine_factory())
            same &= result.records == reference.records and result.counters[:kf.OUT_DROP] == \
                reference.counters[:kf.OUT_DROP]
            bad = [i for i, (t, fields, out) in enumerate(result.samples)
                   if out is not None and not kf.beat_matches(result, i, out)]
            same &= not bad
            peak = max(peak, result.ring_peak)
        check(f"interleaving_{name}_seed{seed}", same and len(reference.records) > 5,
              f"{len(reference.records)} records, {len(reference.samples)} samples, ring up to {peak} samples")


# ---------------------------------------------------------------------------
# Arithmetic


def nearest(value):
    """Nearest 30-bit float to a Fraction."""
    exponent = value.numerator.bit_length() - value.denominator.bit_length() - 30
    while Fraction(1 << 29) * Fraction(2) ** exponent > value:
        exponent -= 1
    while Fraction(1 << 30) * Fraction(2) ** exponent <= value:
        exponent += 1
    mantissa = round(value / Fraction(2) ** exponent)
    return (0, mantissa, exponent)


PI = Fraction("3.14159265358979323846264338327950288419716939937510")


def test_constants():
    exact = {
        "GRAV": (kf.GRAV, Fraction("9.80665")),
        "BAM2RAD": (kf.BAM2RAD, 2 * PI / 65536),
    }
    for name, (value, reference) in exact.items():
        check(f"constant_{name}", value == nearest(reference), str(value))
    series = [(kf.SIN_TERMS, [Fraction(-1, 5040), Fraction(1, 120), Fraction(-1, 6)]),
              (kf.COS_TERMS, [Fraction(1, 40320), Fraction(-1, 720), Fraction(1, 24), Fraction(-1, 2)]),
              (kf.TAN_TERMS, [Fraction(1382, 155925), Fraction(62, 2835), Fraction(17, 315), Fraction(2, 15),
                              Fraction(1, 3)])]
    good = True
    for terms, values in series:
        for term, value in zip(terms, values):
            sign = 1 if value < 0 else 0
            good &= term == (sign,) + nearest(abs(value))[1:]
    check("constant_series", good)


def test_trig():
    worst = [0.0, 0.0, 0.0]
    for step in range(-700, 701):
        angle = step * 0.0005
        a = drive.to_emf(angle)
        x = emf.to_float(a)
        worst[0] = max(worst[0], abs(emf.to_float(kf.sin(a)) - math.sin(x)))
        worst[1] = max(worst[1], abs(emf.to_float(kf.cos(a)) - math.cos(x)))
        worst[2] = max(worst[2], abs(emf.to_float(kf.tan(a)) - math.tan(x)))
    check("trig_within_0.35_rad", worst[0] < 4e-9 and worst[1] < 4e-9 and worst[2] < 1e-8,
          "sin {:.1e} cos {:.1e} tan {:.1e}".format(*worst))


def compare_float(result, events):
    """Worst record difference against the float64 filter, and flag mismatches."""
    reference = kf_float.run(events)
    worst = [0.0] * 5
    mismatches = 0
    compared = 0
    for (_, words), expected in zip(result.records, reference):
        flags = words[1] & 0x47
        wanted = ((1 if expected["applied"] else 0) | (2 if expected["rejected"] else 0)
                  | (4 if expected["init"] else 0) | (0x40 if expected["late"] else 0))
        if flags != wanted or words[0] != expected["frame_time"]:
            mismatches += 1
            continue
        if expected["twist"] is None:
            continue
        compared += 1
        for k in range(5):
            worst[k] = max(worst[k], abs(kf.signed(words[2 + k], 32) / 1024.0 - expected["twist"][k]))
    return worst, mismatches + abs(len(result.records) - len(reference)), compared


def within_targets(worst):
    return all(error <= 0.002 for error in worst[:3]) and all(error <= 0.01 for error in worst[3:])


def test_float_reference():
    scene = drive.generate(seed=4, duration=5.0)
    events = scene.events(kf.default_settings())
    result = kf.run(events)
    worst, mismatches, compared = compare_float(result, events)
    check("float64_short_drive", within_targets(worst) and not mismatches and compared > 70,
          "worst vx {:.5f} vy {:.5f} vz {:.5f} m/s yaw {:.5f} pitch {:.5f} deg/s, ".format(*worst)
          + f"{compared} records, {mismatches} flag mismatches")

    # Cornering at 0.3 g, braking at 0.5 g and a 6 % grade without a rejection
    check("no_rejection_manoeuvres", result.counters[kf.REJECT] == 0,
          f"rejections {result.counters[kf.REJECT]} of {len(result.records)}")
    filtered, radar = kf_accuracy.twist_errors(scene, result.records)
    check("rms_below_radar_short_drive", kf_accuracy.rms_table(filtered, radar, "short drive "))


def test_three_d():
    # 3-D frames: vz and pitch rate measured, the pseudo row only where their pivots fail
    scene = drive.generate(seed=9, duration=2.0, fit3d=True)
    events = scene.events(kf.default_settings())
    result = kf.run(events)
    worst, mismatches, compared = compare_float(result, events)
    measured = sum(1 for _, words in result.records if (words[1] >> 8) & 0x1F == 0x1F and words[1] & kf.APPLIED)
    check("three_d_float64", within_targets(worst) and not mismatches and measured > 10,
          "worst {}, {} updates with all five states measured".format(
              " ".join(f"{value:.5f}" for value in worst), measured))


def test_front_radar():
    # One front radar, 2-D, turning: the yaw pivot fails in every frame
    scene = drive.generate(seed=6, duration=3.0, geometry="front1", require=("corner",), restarts=[(2.4, 0)])
    events = scene.events(kf.default_settings())
    result = kf.run(events)
    records = [(frame, words) for (_, words), frame in zip(result.records, scene.frames)]
    applied = [(frame, words) for frame, words in records if words[1] & kf.APPLIED and not words[1] & kf.INIT]
    failed_yaw = all(not (words[1] >> 8) & 0x8 for _, words in applied)
    yaw_error = max(abs(kf.signed(words[5], 32) / 1024.0 - frame["truth"][3]) for frame, words in applied[-15:])
    check("front_radar_yaw_failed", failed_yaw and result.counters[kf.REJECT] == 0 and len(applied) > 35,
          f"{len(applied)} updates, {result.counters[kf.REJECT]} rejections")
    check("front_radar_yaw_from_gyro", yaw_error < 0.5, f"worst yaw error {yaw_error:.3f} deg/s over the last 15")

    # Initialization in the turn, after the IMU restart. Without a prior the
    # fused twist holds vy at 0, because vy shares the failed yaw rate's row.
    frame, words = [(frame, words) for frame, words in records if words[1] & kf.INIT][-1]
    turning = abs(frame["truth"][3]) > 5.0
    error = abs(kf.signed(words[3], 32) / 1024.0 - frame["truth"][1])
    radar = abs(frame["radar"][1] - frame["truth"][1])
    held_vy = (frame["meas"]["status"] >> 17) & 1 and frame["radar"][1] == 0.0
    check("front_radar_init_in_turn", turning and error < 0.1 and held_vy,
          f"yaw rate {frame['truth'][3]:.1f} deg/s, vy error {error:.3f} m/s, fused vy held at 0 "
          f"({'yes' if held_vy else 'no'}), {radar:.3f} m/s from the truth")


def test_time_base():
    # Timestamp wrap, then an IMU restart at 0: one time-base reset, then a new initialization
    scene = drive.generate(seed=8, duration=3.0, first_tick=(1 << 32) - 1_000_000, restarts=[(2.0, 0)],
                           repeated_frames=[15], backward=[(1.2, 400)], repeated=[1.4])
    events = scene.events(kf.default_settings())
    result = kf.run(events)
    records = {frame["number"]: words for (_, words), frame in zip(result.records, scene.frames)}
    inits = [number for number, words in records.items() if words[1] & kf.INIT]
    check("restart_resets_time_base", result.counters[kf.TB_RESET] == 1 and len(inits) == 2
          and result.counters[kf.MEAS_DROP] == 0 and len(records) == len(scene.frames),
          f"resets {result.counters[kf.TB_RESET]} inits at frames {inits}")
    straddling = [frame["number"] for frame in scene.frames if frame["time"] < 2.0 <= frame["start"]]
    check("restart_older_frames_late", straddling and all(records[n][1] & kf.LATE_FLAG for n in straddling),
          f"frames {straddling}")
    check("backward_repeated_dropped", result.counters[kf.DROP_SAMPLE] == 2,
          f"dropped {result.counters[kf.DROP_SAMPLE]}")
    repeated = [frame["number"] for frame in scene.frames if frame["kind"] == "repeated"]
    check("repeated_frame_late", repeated and all(records[n][1] & kf.LATE_FLAG for n in repeated))
    wrapped = [n for n, words in records.items() if inits[0] < n < straddling[0] and n not in repeated]
    check("wrap_no_late", all(records[n][1] & kf.APPLIED for n in wrapped),
          f"{len(wrapped)} frames across the wrap at 1 s")


def main():
    began = time.time()
    test_time_rules()
    test_measurement_rules()
    test_limits()
    test_disable_timeout()
    test_queue_order()
    test_interleaving(TraceEngine, "trace")
    test_interleaving(TraceEngine, "trace_ring_near_full", duration=2.0, spreads=(0.0, 3.0, 6.0), imu_rate=3200.0)
    test_constants()
    test_trig()
    test_float_reference()
    test_three_d()
    test_front_radar()
    test_time_base()
    test_interleaving(kf.BitEngine, "bit", spreads=(1.5, 4.0), frame_changes={8: {"q_acc": 0x00F70001, "r_gyro": 0x00FA0001}})
    print(f"kf_selftest: {RESULTS['passed']} passed, {RESULTS['failed']} failed in {time.time() - began:.1f} s")
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
