#!/usr/bin/env python3
"""Multi-frame fusion, monitor and contention test preparation."""

import argparse
import json
import re
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import prep_frame  # noqa: E402
from model import emf, fusion, hem_model, scenes  # noqa: E402
from model import registers as reg  # noqa: E402
from model import scenes_fusion  # noqa: E402

SENSORS = reg.MAX_SENSORS
LIMIT = 4000000
SCENE_KEYS = {
    "sensors": int, "mode": str, "budget": int, "noise": float, "outlier_fraction": float, "speed": float,
    "yaw_rate": float, "prior_error": float, "vunamb": float, "n": int, "gate_fraction": float, "el_spread": float,
    "prior": lambda text: text == "1", "early_stop": lambda text: text == "1",
}
FLOW_KEYS = ("flow", "seed", "kind", "frames", "bus", "alpha", "thr", "error", "fix", "deltas", "min_speed",
             "trace_handover", "layout", "turned", "second", "settle", "missing", "hold")


def parse_plusargs(words):
    return prep_frame.read_plusargs(words, "prep_sequence", (*SCENE_KEYS, *FLOW_KEYS))


def scene_overrides(options):
    return {key: SCENE_KEYS[key](value) for key, value in options.items() if key in SCENE_KEYS}


class Sequence:
    """Frames of one test with the monitor and calibration states carried from frame to frame."""

    def __init__(self, script):
        self.script = script
        self.monitor = None
        self.cal = None
        self.frame = 0
        self.memories = 0
        self.fusion_frames = []

    def load(self, scene, clear=True):
        self.memories += 1
        name = f"memory_{self.memories}.txt"
        prep_frame.write_memory(self.script.out, name, scene.mem)
        if clear:
            self.script.add("memclear")
        self.script.add(f"mem {name}")

    def model(self, regs, mem, read_errors=()):
        began = time.time()
        self.frame += 1
        result = hem_model.run_frame(regs, mem, frame_number=self.frame, read_error_bursts=read_errors,
                                     monitor_state=self.monitor, cal_state=self.cal)
        self.monitor = result.monitor_state
        self.cal = result.cal_state
        self.fusion_frames.append(hem_model.fusion_fields(reg.Config(regs)))
        result.bursts = prep_frame.expected_bursts(regs, mem, result, read_errors)
        fused = result.fusion
        print(f"model frame {self.frame}: twist {[value / 1024 for value in fused.twist]}, "
              f"status 0x{fused.status_word:08x}, R_YAW_ERR {fused.yaw_err}, "
              f"misaligned {[int(flag) for flag in fused.misaligned]}, suspect {fused.suspect}, "
              f"{time.time() - began:.1f} s", flush=True)
        for sensor, trail in enumerate(result.sensors):
            refined = trail["refiner"]
            print(f"  sensor {sensor}: flags 0x{trail['flags']:02x} winner {trail['winner']} refined "
                  f"{tuple(refined.vel)} usable {int(refined.usable)} monitor "
                  f"{fused.monitor.get(sensor, {}).get('error')}", flush=True)
        return result

    def fail(self, text):
        print(f"prep_sequence: {text}", flush=True)
        self.script.add(f"fail {text}")

    def truth(self, scene, result, label):
        for problem in scenes_fusion.check_twist(scene, result.fusion, label):
            self.fail(problem)


def readouts_of(result, cfg):
    """Expected refined read-outs and R_YAW_ERR of a frame."""
    values = reg.refined_readouts([trail["refiner"] for trail in result.sensors], cfg.sensor_count)
    values.update(reg.yaw_err_readouts(result.fusion.yaw_err))
    for offset, value in values.items():
        if offset in result.readouts and result.readouts[offset] != value:
            print(f"prep_sequence: the frame model gives {reg.register_name(offset)} "
                  f"0x{result.readouts[offset]:08x}, the register model 0x{value:08x}, which is used", flush=True)
    return values


def read_named(script, offset, value):
    script.add(f"read {offset:03x} {value & 0xFFFFFFFF:08x} ffffffff {reg.register_name(offset)}")


def check(script, scene, result):
    """Wait for the frame and compare the image, the bursts and every read-out with the model."""
    cfg = reg.Config(scene.regs)
    extra = readouts_of(result, cfg)
    prep_frame.check_frame(script, result, cfg.ego_addr, LIMIT, counters=extra)


def run_scene_frame(sequence, scene, read_errors=(), note=""):
    script = sequence.script
    result = sequence.model(scene.regs, scene.mem, read_errors)
    script.add(f"note frame {sequence.frame}: {note or prep_frame.describe(scene)}")
    script.add("logclear")
    prep_frame.configure(script, scene.regs)
    for item in read_errors:
        addr, _ = prep_frame.error_address(scene, item[0], item[1], item[2])
        script.add(f"rerr {addr:x}")
    script.add("start")
    check(script, scene, result)
    return result


def timing(script, options, preset=None):
    script.add("timing " + " ".join(str(value) for value in prep_frame.timing_of(options, preset)))


def monitor_regs(scene, options):
    alpha = int(options.get("alpha", "2"))
    threshold = int(options.get("thr", "120"))
    min_speed = int(options.get("min_speed", str(0x0A00)))
    scene.regs[reg.MONITOR] = (min_speed << 16) | alpha
    scene.regs[reg.MONITOR_THR] = threshold
    return alpha, threshold


# ---------------------------------------------------------------------------
# Flows


def misalign_flow(script, options):
    """Front centreline radar turned from its MOUNT_YAW, then the mount corrected.

    Each radar alone leaves the yaw rate open, so both predict from the prior. The
    front one must be flagged exactly at the frame the averaging gives for the
    turn and stay flagged, the rear one never.
    """
    sequence = Sequence(script)
    seed = int(options.get("seed", "1"))
    frames = int(options.get("frames", "6"))
    error_deg = float(options.get("error", "1.0"))
    timing(script, options)
    first = {0: None, 1: None}
    expected_frame = None
    # The front radar sees the world turned by minus the error
    front_error = scenes_fusion.expected_error(-error_deg)
    for frame in range(1, frames + 1):
        scene = scenes_fusion.centreline(seed + 17 * frame, front_error=error_deg, **scene_overrides(options))
        alpha, threshold = monitor_regs(scene, options)
        if expected_frame is None:
            expected_frame = scenes_fusion.first_flag_frame(front_error, alpha, threshold)
            if expected_frame is None or expected_frame > frames:
                sequence.fail(f"{frames} frames are too few: ALPHA_SHIFT {alpha} and MONITOR_THR {threshold} flag "
                              f"an error of {front_error} at frame {expected_frame}")
            script.add(f"note MONITOR_THR {threshold}, ALPHA_SHIFT {alpha}: MOUNT_MISALIGNED expected on the "
                       f"front sensor from frame {expected_frame}, never on the rear")
            print(f"prep_sequence: MOUNT_MISALIGNED expected on sensor 0 from frame {expected_frame}, never on "
                  f"sensor 1", flush=True)
        sequence.load(scene)
        result = run_scene_frame(sequence, scene)
        fused = result.fusion
        for sensor in (0, 1):
            if fused.misaligned[sensor] and first[sensor] is None:
                first[sensor] = frame

        # Check the monitor step of each radar
        for sensor, target in ((0, front_error), (1, 0)):
            step = fused.monitor.get(sensor, {})
            if step.get("t") != fused.fallback:
                sequence.fail(f"frame {frame}: sensor {sensor} does not predict from the prior, failed pivots "
                              f"0b{step.get('failed', 0):05b}")
            if step.get("error") is None or abs(step["error"] - target) > 20:
                sequence.fail(f"frame {frame}: sensor {sensor} monitor error {step.get('error')} far from {target}")
        if fused.misaligned[1]:
            sequence.fail(f"frame {frame}: rear sensor flagged, R_YAW_ERR {fused.yaw_err[1]}")
        if first[0] is not None and not fused.misaligned[0]:
            sequence.fail(f"frame {frame}: front sensor flag dropped after frame {first[0]}, R_YAW_ERR "
                          f"{fused.yaw_err[0]}")
    if first[0] != expected_frame:
        sequence.fail(f"front sensor flagged first at frame {first[0]}, expected {expected_frame}")

    # Correct the front mount, whose average clears at START while the rear keeps its own
    if options.get("fix", "1") == "1":
        before = list(sequence.monitor.averages)
        for extra in range(2):
            scene = scenes_fusion.centreline(seed + 17 * (frames + 1 + extra), front_error=0.0,
                                             configured_front=error_deg, **scene_overrides(options))
            monitor_regs(scene, options)
            sequence.load(scene)
            result = sequence.model(scene.regs, scene.mem)
            script.add(f"note frame {sequence.frame}: front MOUNT_YAW corrected to {error_deg} degrees")
            script.add("logclear")
            prep_frame.configure(script, scene.regs)
            script.add("start")
            if extra == 0:
                # Read the clears in the first three accesses after the CTRL write
                script.add("note read-outs in the accesses right after the START that changed MOUNT_YAW of sensor 0")
                read_named(script, reg.STATUS, 0x1)
                read_named(script, reg.refined_reg(reg.RF_STAT, 0), 0)
                read_named(script, reg.sensor_reg(reg.R_YAW_ERR, 0), 0)
                read_named(script, reg.sensor_reg(reg.R_YAW_ERR, 1), fusion.yaw_readout(before[1]))
                read_named(script, reg.refined_reg(reg.RF_VX, 1), 0)
            check(script, scene, result)
            if result.fusion.misaligned[0]:
                sequence.fail(f"frame {sequence.frame}: front sensor still flagged after its mount was corrected")
            if result.fusion.misaligned[1]:
                sequence.fail(f"frame {sequence.frame}: rear sensor flagged, R_YAW_ERR {result.fusion.yaw_err[1]}")

        # Check that a reset clears every average
        script.add("note reset clears R_YAW_ERR")
        script.add("reset 3")
        for sensor in range(SENSORS):
            read_named(script, reg.sensor_reg(reg.R_YAW_ERR, sensor), 0)
    return sequence.fusion_frames


def mount_errors(options):
    """Layout and yaw errors (degrees) of a mount test: +turned by +error, +second=SENSOR:DEGREES."""
    layout = options.get("layout", "four")
    errors = [0.0] * len(scenes_fusion.LAYOUTS[layout])
    errors[int(options.get("turned", "0"))] = float(options.get("error", "1.0"))
    if "second" in options:
        sensor, degrees = options["second"].split(":")
        errors[int(sensor)] = float(degrees)
    return layout, errors


def mount_scenes(options):
    """Frames of a mount test as (frame, scene, ALPHA_SHIFT, MONITOR_THR).

    MONITOR_THR defaults to half the error of the +turned radar, which reads as
    MOUNT_YAW minus the true yaw.
    """
    seed = int(options.get("seed", "1"))
    layout, errors = mount_errors(options)
    error = scenes_fusion.expected_error(-errors[int(options.get("turned", "0"))])
    options.setdefault("thr", str(abs(error) // 2))
    for frame in range(1, int(options.get("frames", "10")) + 1):
        scene = scenes_fusion.mounted(layout, seed + 17 * frame, errors, **scene_overrides(options))
        if "missing" in options:
            scenes_fusion.drop_sensor(scene, int(options["missing"]))
        alpha, threshold = monitor_regs(scene, options)
        yield frame, scene, alpha, threshold


def mount_flow(script, options):
    """Radars of a layout with one or two of them turned from their MOUNT_YAW.

    The radar named by +turned must be the suspect in every frame. From frame
    +settle on, it must be flagged at a MONITOR_THR of half its error, and every
    radar with a correct mount must read below a quarter of it. Correct mounts
    must never be flagged. A second turned
    radar (+second=SENSOR:DEGREES) stays in the correct radars' predictions until
    its read-out passes MONITOR_THR, so the quarter rule applies in the last
    three frames only, against the second radar, which must then read within
    15 % of its own error.
    """
    sequence = Sequence(script)
    frames = int(options.get("frames", "10"))
    settle = int(options.get("settle", "4"))
    layout, errors = mount_errors(options)
    turned = int(options.get("turned", "0"))
    second = int(options["second"].split(":")[0]) if "second" in options else None
    error = scenes_fusion.expected_error(-errors[turned])
    correct = [sensor for sensor in range(len(errors)) if errors[sensor] == 0.0]
    timing(script, options)
    for frame, scene, alpha, threshold in mount_scenes(options):
        if frame == 1:
            flag_frame = scenes_fusion.first_flag_frame(error, alpha, threshold)
            if flag_frame is None or flag_frame > settle or settle > frames:
                sequence.fail(f"ALPHA_SHIFT {alpha} and MONITOR_THR {threshold} flag an error of {error} at frame "
                              f"{flag_frame}, after the checks start at frame {settle} of {frames}")
            script.add(f"note {layout} layout, sensor {turned} off by {errors[turned]} degrees, MONITOR_THR "
                       f"{threshold}, ALPHA_SHIFT {alpha}: checked from frame {settle}")
        sequence.load(scene)
        result = run_scene_frame(sequence, scene)
        fused = result.fusion
        readout = fused.yaw_err

        # Check correct mounts in every frame
        for sensor in correct:
            if fused.misaligned[sensor]:
                sequence.fail(f"frame {frame}: correct sensor {sensor} flagged, R_YAW_ERR {readout[sensor]}")
        if fused.suspect != turned:
            # The rule names the suspect only for a single turned radar with every radar usable
            if second is None and len(fused.usable) == len(errors):
                sequence.fail(f"frame {frame}: suspect {fused.suspect}, not the turned sensor {turned}")
            else:
                print(f"prep_sequence: frame {frame}: suspect {fused.suspect}, not sensor {turned}", flush=True)
        if "missing" in options:
            check_missing(sequence, fused, frame, int(options["missing"]))
        if layout == "four_level" and reg.Config(scene.regs).fit3d:
            check_side_set(sequence, fused, frame)
        if second is not None:
            check_second(sequence, fused, frame, turned, second, correct)
        if frame < settle:
            continue

        # Check the settled read-outs
        if not fused.misaligned[turned]:
            sequence.fail(f"frame {frame}: sensor {turned} not flagged, R_YAW_ERR {readout[turned]}")
        if second is None:
            for sensor in correct:
                if 4 * abs(readout[sensor]) >= abs(readout[turned]):
                    sequence.fail(f"frame {frame}: sensor {sensor} reads {readout[sensor]}, not below a quarter "
                                  f"of {readout[turned]}")
        elif frame >= frames - 2:
            own = scenes_fusion.expected_error(-errors[second])
            if abs(readout[second] - own) > abs(own) * 0.15:
                sequence.fail(f"frame {frame}: second sensor {second} reads {readout[second]}, not within 15 % "
                              f"of its error {own}")
            for sensor in correct:
                if 4 * abs(readout[sensor]) >= abs(readout[second]):
                    sequence.fail(f"frame {frame}: sensor {sensor} reads {readout[sensor]}, not below a quarter "
                                  f"of {readout[second]}")
    return sequence.fusion_frames


def check_second(sequence, fused, frame, turned, second, correct):
    """Prediction sets with two radars off, before and after the second one's read-out passes MONITOR_THR."""
    separated = second in fused.flagged
    if separated and not all(sensor in fused.flagged or sensor == fused.suspect for sensor in (turned, second)):
        sequence.fail(f"frame {frame}: F {fused.flagged} and suspect {fused.suspect} do not hold sensors {turned} "
                      f"and {second}")
    for sensor in correct:
        step = fused.monitor.get(sensor)
        if step is None or step["source"] != "others":
            continue
        if separated and (turned in step["members"] or second in step["members"]):
            sequence.fail(f"frame {frame}: sensor {sensor} predicted from {step['members']} after sensor {second} "
                          f"passed MONITOR_THR")
        if not separated and second not in step["members"]:
            sequence.fail(f"frame {frame}: sensor {sensor} predicted without sensor {second} before it passed "
                          f"MONITOR_THR")
    for sensor, other in ((turned, second), (second, turned)):
        step = fused.monitor.get(sensor)
        if separated and step is not None and other in step["members"]:
            sequence.fail(f"frame {frame}: sensor {sensor} predicted with sensor {other}")


def check_missing(sequence, fused, frame, missing):
    """A radar missing from the frame stays out of the monitor and keeps its average from reset."""
    if missing in fused.usable:
        sequence.fail(f"frame {frame}: sensor {missing} usable although its descriptor is in error")
    if fused.yaw_err[missing] != 0 or fused.misaligned[missing]:
        sequence.fail(f"frame {frame}: missing sensor {missing} reads {fused.yaw_err[missing]}, flag "
                      f"{int(fused.misaligned[missing])}")


def check_side_set(sequence, fused, frame):
    """With the front radar the suspect, the rear one is predicted by the side radars with pitch rate open.

    Both side radars sit at one X, so their set fails the pitch-rate pivot, which
    must keep its fallback and leave the prediction standing.
    """
    step = fused.monitor.get(1, {})
    if fused.suspect != 0:
        return
    if step.get("members") != [2, 3] or not step.get("failed", 0) & 0x10 or step.get("source") != "others":
        sequence.fail(f"frame {frame}: rear sensor predicted from {step.get('members')} ({step.get('source')}), "
                      f"failed pivots 0b{step.get('failed', 0):05b}, expected the side radars with pitch rate open")


def mount_hold_flow(script, options):
    """Three usable radars, the first +hold frames without a valid prior and the rest with it.

    Without the prior the monitor cannot tell which of three radars is off, so
    every average must keep its value, 0 from reset, and no radar may be
    flagged. With the prior every usable radar's average must move, and correct
    mounts must still never be flagged.
    """
    sequence = Sequence(script)
    hold = int(options.get("hold", "5"))
    layout, errors = mount_errors(options)
    correct = [sensor for sensor in range(len(errors)) if errors[sensor] == 0.0]
    options["prior"] = "1"
    timing(script, options)
    for frame, scene, alpha, threshold in mount_scenes(options):
        before = list(sequence.monitor.averages) if sequence.monitor else [0] * SENSORS
        with_prior = frame > hold
        if not with_prior:
            scene.regs[reg.MODE] &= ~0x8
        script.add(f"note {layout} layout, frame {frame} {'with' if with_prior else 'without'} a valid prior")
        sequence.load(scene)
        result = run_scene_frame(sequence, scene)
        fused = result.fusion
        after = list(sequence.monitor.averages)
        if "missing" in options:
            check_missing(sequence, fused, frame, int(options["missing"]))
        if len(fused.usable) != 3:
            sequence.fail(f"frame {frame}: {len(fused.usable)} usable sensors, the test needs three")

        # Check the held or stepped averages
        if not with_prior:
            if after != before or any(fused.yaw_err) or any(fused.misaligned):
                sequence.fail(f"frame {frame}: averages {after} changed from {before} without a prior, "
                              f"R_YAW_ERR {fused.yaw_err}")
        else:
            still = [sensor for sensor in fused.usable if after[sensor] == before[sensor]]
            if still:
                sequence.fail(f"frame {frame}: averages of sensors {still} unchanged with a prior")
        for sensor in correct:
            if fused.misaligned[sensor]:
                sequence.fail(f"frame {frame}: correct sensor {sensor} flagged, R_YAW_ERR {fused.yaw_err[sensor]}")
    return sequence.fusion_frames


def correct_flow(script, options):
    """A long sequence with correct mounts never sets MOUNT_MISALIGNED."""
    sequence = Sequence(script)
    seed = int(options.get("seed", "1"))
    frames = int(options.get("frames", "12"))
    timing(script, options)
    for frame in range(1, frames + 1):
        scene = scenes_fusion.centreline(seed + 13 * frame, front_error=0.0, **scene_overrides(options))
        monitor_regs(scene, options)
        sequence.load(scene)
        result = run_scene_frame(sequence, scene)
        sequence.truth(scene, result, f"frame {frame}")
        if any(result.fusion.misaligned):
            sequence.fail(f"frame {frame}: MOUNT_MISALIGNED with correct mounts, R_YAW_ERR "
                          f"{result.fusion.yaw_err}")
    return sequence.fusion_frames


def scene_flow(script, options):
    """Scenes of one kind, a new scene every frame, each twist against its truth."""
    sequence = Sequence(script)
    seed = int(options.get("seed", "1"))
    frames = int(options.get("frames", "1"))
    kind = options.get("kind", "static")
    timing(script, options)
    for frame in range(1, frames + 1):
        scene = scenes.generate(kind, seed + 1000 * (frame - 1), **scene_overrides(options))
        sequence.load(scene)
        result = run_scene_frame(sequence, scene)
        sequence.truth(scene, result, f"frame {frame} ({kind})")
    return sequence.fusion_frames


def low_consensus_flow(script, options):
    """Every sensor low-consensus with a valid prior gives the prior twist."""
    sequence = Sequence(script)
    seed = int(options.get("seed", "1"))
    timing(script, options)
    overrides = dict(sensors=3, n=6, speed=30.0, yaw_rate=2.0, prior=True, prior_error=0.0, gate_fraction=0.0)
    overrides.update(scene_overrides(options))
    scene = scenes.generate("static", seed, **overrides)
    sequence.load(scene)
    result = run_scene_frame(sequence, scene)
    cfg = reg.Config(scene.regs)
    fused = result.fusion
    expect = [cfg.prior_speed, 0, 0, cfg.prior_yaw, 0]
    if fused.twist != expect or fused.status_word & 1 or not fused.degenerate:
        sequence.fail(f"all sensors low-consensus: twist {fused.twist}, status 0x{fused.status_word:08x}, "
                      f"expected the prior twist {expect} without TWIST_VALID")
    if any(trail["refiner"].usable for trail in result.sensors):
        sequence.fail("a sensor is usable although every list is shorter than MIN_INLIERS")
    sequence.truth(scene, result, "all low-consensus")
    return sequence.fusion_frames


def dropout_flow(script, options):
    """Each sensor in turn missing, then hit by a read error, leaves a twist from the others."""
    sequence = Sequence(script)
    seed = int(options.get("seed", "1"))
    timing(script, options)
    overrides = dict(sensors=4, n=96, prior=True, prior_error=0.0)
    overrides.update(scene_overrides(options))
    scene = scenes.generate("static", seed, **overrides)
    cfg = reg.Config(scene.regs)
    sequence.load(scene)
    original = {sensor: scene.mem.read_beat(cfg.desc_addr + 16 * sensor) for sensor in range(cfg.sensor_count)}
    for sensor in range(cfg.sensor_count):
        # Disable the descriptor
        disabled = original[sensor] & ~(1 << 127)
        scene.mem.write_beat(cfg.desc_addr + 16 * sensor, disabled)
        name = f"desc_{sensor}.txt"
        (script.out / name).write_text(f"{cfg.desc_addr + 16 * sensor:010x} {disabled:032x}\n")
        script.add(f"mem {name}")
        result = run_scene_frame(sequence, scene, note=f"sensor {sensor} disabled")
        sequence.truth(scene, result, f"sensor {sensor} missing")
        if result.fusion.status_word >> 12 & 7 != cfg.sensor_count - 1:
            sequence.fail(f"sensor {sensor} missing: {result.fusion.status_word >> 12 & 7} sensors in the twist")

        # Restore the descriptor and hit the list with a read error
        scene.mem.write_beat(cfg.desc_addr + 16 * sensor, original[sensor])
        name = f"desc_{sensor}_ok.txt"
        (script.out / name).write_text(f"{cfg.desc_addr + 16 * sensor:010x} {original[sensor]:032x}\n")
        script.add(f"mem {name}")
        result = run_scene_frame(sequence, scene, read_errors=[("list", sensor, 0)],
                                 note=f"read error on the list of sensor {sensor}")
        sequence.truth(scene, result, f"sensor {sensor} read error")
    return sequence.fusion_frames


def contention_flow(script, options):
    """Same-cycle meetings at the register file, aimed at the hand-over pulses."""
    sequence = Sequence(script)
    seed = int(options.get("seed", "1"))
    timing(script, options, options.get("bus", "zero"))
    overrides = dict(sensors=2, n=48, budget=16, prior=True)
    overrides.update(scene_overrides(options))
    scene = scenes.generate("static", seed, **overrides)
    cfg = reg.Config(scene.regs)
    errors = [("list", 1, 0)]
    error_addr, _ = prep_frame.error_address(scene, "list", 1, 0)
    sequence.load(scene)
    deltas = [int(value) for value in options.get("deltas", "-1,0,1").split(",")]
    limit = LIMIT

    def frame_start(note, clear_counters=True):
        result = sequence.model(scene.regs, scene.mem, errors)
        script.add(f"note frame {sequence.frame}: {note}")
        script.add("logclear")
        script.write(reg.IRQ_STATUS, 0x7)
        if clear_counters:
            for offset in (reg.ERR_BUSY, reg.ERR_CONFIG, reg.ERR_DESC, reg.ERR_RRESP, reg.ERR_BRESP):
                script.write(offset, 0)
        for offset in sorted(scene.regs):
            script.write(offset, scene.regs[offset])
        script.write(reg.IRQ_ENABLE, 0x1)
        script.add(f"rerr {error_addr:x}")
        script.add(f"holdb {cfg.ego_addr:x}")
        script.add("start")
        return result

    def image(result):
        script.frames += 1
        name = f"expect_{script.frames}.txt"
        with open(script.out / name, "w") as expect:
            for kind, sensor, index, addr, value, mask in prep_frame.expected_words(result, cfg.ego_addr):
                expect.write(f"{kind} {sensor} {index} {addr:010x} {value:08x} {mask:x}\n")
        script.add(f"expect {name}")
        bursts = f"bursts_{script.frames}.txt"
        with open(script.out / bursts, "w") as sequence_file:
            for kind, addr, beats in result.bursts:
                sequence_file.write(f"{kind} {addr:010x} {beats}\n")
        script.add(f"bursts {bursts}")

    def model_reads(result, skip=()):
        values = dict(result.readouts)
        values.update(readouts_of(result, cfg))
        for offset in sorted(values):
            if offset in skip:
                continue
            read_named(script, offset, values[offset])

    # Calibrate on a first frame
    result = frame_start("calibration of the frame-done and read-error pulses")
    script.add(f"releaseb 4 {limit}")
    script.add(f"done {limit}")
    image(result)
    script.add("calibb")
    script.add("calib rresp")

    # Meet the FRAME_DONE set with its W1C
    for delta in deltas:
        result = frame_start(f"W1C of FRAME_DONE {delta} cycles from frame done")
        script.add(f"aimb {delta} {reg.IRQ_STATUS:03x} 00000001")
        script.add(f"aimcheck {delta} {limit}")
        script.add("wait 8")
        image(result)
        kept = 1 if delta <= 0 else 0
        script.add(f"note FRAME_DONE expected {kept}: the set wins in the same cycle")
        script.add(f"read {reg.IRQ_STATUS:03x} {kept | 0x4:08x} ffffffff IRQ_STATUS")
        script.add(f"irq {kept}")
        model_reads(result)

    # Meet an ERR_RRESP increment with a write
    for delta in deltas:
        result = frame_start(f"write of ERR_RRESP {delta} cycles from its increment", clear_counters=False)
        script.add(f"aim rresp {delta} {reg.ERR_RRESP:03x} 00000000")
        script.add(f"aimcheck {delta} {limit}")
        script.add(f"releaseb 4 {limit}")
        script.add(f"done {limit}")
        image(result)
        count = 1 if delta < 0 else 0
        script.add(f"note ERR_RRESP expected {count}: the write wins in the same cycle")
        read_named(script, reg.ERR_RRESP, count)
        model_reads(result, skip=(reg.ERR_BUSY, reg.ERR_CONFIG, reg.ERR_DESC, reg.ERR_RRESP, reg.ERR_BRESP))

    # Meet frame done with a START, the same cycle last so that a wrongly accepted START disturbs no other case
    for delta in sorted(deltas, key=lambda value: (value == 0, value)):
        result = frame_start(f"START {delta} cycles from frame done")
        script.add(f"aimb {delta} {reg.CTRL:03x} 00000001")
        script.add(f"aimcheck {delta} {limit}")
        script.add("wait 4")
        image(result)
        if delta <= 0:
            script.add("note the START sees the block busy and is ignored")
            read_named(script, reg.STATUS, 0x4 | 0x8)
            read_named(script, reg.IRQ_STATUS, 0x7)
            read_named(script, reg.ERR_BUSY, 1)
            read_named(script, reg.FRAME_COUNT, sequence.frame)
            script.add("logclear")
            script.add("idle 64")
        else:
            script.add("note the START after frame done is accepted")
            script.add(f"rerr {error_addr:x}")
            script.add(f"holdb {cfg.ego_addr:x}")
            read_named(script, reg.STATUS, 0x1)
            script.write(reg.IRQ_STATUS, 0x7)
            second = sequence.model(scene.regs, scene.mem, errors)
            script.add("logclear")
            script.add(f"note frame {sequence.frame}: started by the aimed START")
            script.add(f"releaseb 4 {limit}")
            script.add(f"done {limit}")
            image(second)
            read_named(script, reg.FRAME_COUNT, sequence.frame)
            model_reads(second, skip=(reg.FRAME_COUNT, reg.ERR_BUSY, reg.ERR_CONFIG, reg.ERR_DESC, reg.ERR_RRESP,
                                      reg.ERR_BRESP))
    return sequence.fusion_frames


# ---------------------------------------------------------------------------
# Triage of a run traced with +trace_handover


def unpack_floats(text, count):
    value = int(text, 16)
    return [emf.unpack((value >> (41 * index)) & ((1 << 41) - 1)) for index in range(count)]


def signed_fields(text, width, count):
    value = int(text, 16)
    fields = [(value >> (width * index)) & ((1 << width) - 1) for index in range(count)]
    return [field - (1 << width) if field >> (width - 1) else field for field in fields]


def triage(folder):
    """Fusion model fed with the refiner hand-overs of the RTL, against the RTL's fusion outputs."""
    frames = json.loads((folder / "fusion_frames.json").read_text())
    traced = []
    inputs = {}
    pattern_ref = re.compile(r"ref_done sensor (\d+) usable (\d) vel (\w+) info (\w+) infovec (\w+)")
    pattern_fus = re.compile(r"fus_done twist (\w+) cov (\w+) status (\w+) yaw_err (\w+) degenerate (\d) "
                             r"misaligned (\d+)")
    for line in (folder / "sim.log").read_text(errors="replace").splitlines():
        match = pattern_ref.search(line)
        if match:
            inputs[int(match.group(1))] = {
                "usable": match.group(2) == "1", "vel": signed_fields(match.group(3), 20, 3),
                "info": unpack_floats(match.group(4), 6), "infovec": unpack_floats(match.group(5), 3)}
        match = pattern_fus.search(line)
        if match:
            traced.append((inputs, match.groups()))
            inputs = {}
    if not traced:
        print("prep_sequence: no TRACE lines, run the simulation with +trace_handover")
        return 1
    state = fusion.new_monitor_state()
    differ = 0
    for number, (cfg, (refs, outputs)) in enumerate(zip(frames, traced), 1):
        state = fusion.commit_monitor(state, cfg)
        members = [refs.get(sensor, {"usable": False, "vel": [0, 0, 0]}) for sensor in range(cfg["sensor_count"])]
        result, state = fusion.fuse_frame(cfg, members, state)
        expected = {
            "twist": sum(word << (32 * index) for index, word in enumerate(result.twist_words)),
            "cov": sum(word << (32 * index) for index, word in enumerate(result.cov_words)),
            "status": result.status_word,
            "yaw_err": sum((value & 0xFFFF) << (16 * index) for index, value in enumerate(result.yaw_err)),
            "degenerate": int(result.degenerate),
            "misaligned": sum(int(flag) << index for index, flag in enumerate(result.misaligned)),
        }
        got = {"twist": int(outputs[0], 16), "cov": int(outputs[1], 16), "status": int(outputs[2], 16),
               "yaw_err": int(outputs[3], 16), "degenerate": int(outputs[4], 2), "misaligned": int(outputs[5], 2)}
        wrong = [name for name in expected if expected[name] != got[name]]
        differ += bool(wrong)
        print(f"frame {number}: {'fusion matches' if not wrong else 'fusion differs in ' + ', '.join(wrong)}; "
              f"R_YAW_ERR {result.yaw_err}, monitor errors "
              f"{ {sensor: step.get('error') for sensor, step in result.monitor.items()} }")
    if len(traced) != len(frames):
        print(f"prep_sequence: {len(traced)} traced frames against {len(frames)} modelled")
    print(f"{len(traced) - differ} frames match, {differ} differ")
    return 1 if differ or len(traced) != len(frames) else 0


FLOWS = {
    "misalign": misalign_flow,
    "mount": mount_flow,
    "mount_hold": mount_hold_flow,
    "correct": correct_flow,
    "scene": scene_flow,
    "low_consensus": low_consensus_flow,
    "dropout": dropout_flow,
    "contention": contention_flow,
}


def main():
    parser = argparse.ArgumentParser(description="Write the script, memory images and expected results of a "
                                     "multi-frame fusion test.")
    parser.add_argument("--out", help="test folder")
    parser.add_argument("--triage", metavar="FOLDER",
                        help="compare the fusion outputs of a run traced with +trace_handover with the model")
    arguments, rest = parser.parse_known_args()
    if arguments.triage:
        return triage(Path(arguments.triage))
    if not arguments.out:
        parser.error("--out is required")
    options = parse_plusargs(rest)
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    flow = options.get("flow", "scene")
    if flow not in FLOWS:
        raise SystemExit(f"prep_sequence: unknown flow {flow}")
    print(f"prep_sequence: flow {flow}, options {options}", flush=True)
    script = prep_frame.Script(out)
    sequence_frames = FLOWS[flow](script, options)
    (out / "fusion_frames.json").write_text(json.dumps(sequence_frames or []))
    script.save()
    print(f"prep_sequence: {len(script.lines)} script lines, {script.frames} frames checked", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
