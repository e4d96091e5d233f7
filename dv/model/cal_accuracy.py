#!/usr/bin/env python3
# Mount calibration convergence and accuracy over generated drives

import argparse
import math
import pickle
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import cal_drive, cal_float, emf, hem_model  # noqa: E402
from model import registers as reg  # noqa: E402

DEG = math.pi / 180.0
BAM = cal_float.BAM
AXES = ("yaw", "pitch", "roll")

# Targets, degrees and m/s
ESTIMATE_TARGET = 0.1
CORRECT_MOUNT_TARGET = 0.05
OBSERVED_LIMIT = 0.3
SPEED_TARGET = 0.05
SPEED_SHARE = 0.99
SPEED_WINDOW = 30.0
FIXED_TARGET = 0.01


# ---------------------------------------------------------------------------
# Frame hand-over


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def lever(cfg, sensor):
    x, y, z = cfg.mount_x[sensor] / 1024.0, cfg.mount_y[sensor] / 1024.0, cfg.mount_z[sensor] / 1024.0
    return np.array([[1.0, 0.0, 0.0, -y * DEG, z * DEG],
                     [0.0, 1.0, 0.0, x * DEG, 0.0],
                     [0.0, 0.0, 1.0, 0.0, -x * DEG]])


def information(refined):
    values = [emf.to_float(value) for value in refined.info]
    return np.array([[values[0], values[1], values[2]],
                     [values[1], values[3], values[4]],
                     [values[2], values[4], values[5]]])


def handover(regs, result, applied):
    """Per usable radar the inputs of the calibration step, from a model frame result."""
    cfg = reg.Config(regs)
    fused = result.fusion
    prior_lateral = 0.0
    if cfg.prior_valid:
        prior_lateral = abs(cfg.prior_speed / 1024.0 * cfg.prior_yaw / 1024.0 * DEG)
    items = {}
    for sensor in fused.usable:
        trail = result.sensors[sensor]
        refined = trail["refiner"]
        step = fused.monitor[sensor]
        twist = None if step.get("t") is None else np.array([emf.to_float(value) for value in step["t"]])
        predicted = None if twist is None else lever(cfg, sensor) @ twist
        angles = tuple(signed(value, 16) / BAM for value in
                       (cfg.mount_yaw[sensor], cfg.mount_pitch[sensor], cfg.mount_roll[sensor]))
        items[sensor] = {
            "measured": np.array(refined.vel) / 2048.0,
            "info": information(refined),
            "predicted": predicted,
            "source": step["source"] if twist is not None else "none",
            "fit3d": bool(cfg.fit3d),
            "sensor3d": trail["mode"] == 3 and not refined.fixed & 4,
            "angles": angles,
            "applied": applied,
            "prior_lateral": prior_lateral,
        }
    return items


# ---------------------------------------------------------------------------
# Drives


def run_drive(scene, settings, correct, log=None):
    """Frame model and float64 step over a drive, correction emulated through the mount registers.

    Returns per-frame records: time, truth twist, fused twist, hand-over,
    estimates, corrections, observed masks and step events.
    """
    settings = cal_float.Settings(**{**settings.__dict__, "correct": correct})
    states = cal_float.new_state(len(scene.layout))
    monitor = None
    frames = []
    began = time.time()
    for frame in scene.frames:
        number = frame["number"]
        correction = {sensor: state.correction for sensor, state in enumerate(states)} if correct else None
        regs, mem = scene.frame_input(number, correction)
        if monitor is not None:
            # A change of c must not clear the monitor average
            cfg = reg.Config(regs)
            monitor.kept_yaw = [cfg.mount_yaw[sensor] & 0xFFFF for sensor in range(reg.MAX_SENSORS)]
        result = hem_model.run_frame(regs, mem, number + 1, monitor_state=monitor)
        monitor = result.monitor_state
        items = handover(regs, result, correct)
        states, events = cal_float.step(states, items, settings)
        frames.append({
            "time": frame["time"],
            "truth": frame["twist"],
            "twist": np.array(result.fusion.twist) / 1024.0,
            "items": items,
            "events": events,
            "estimate": np.array([state.estimate for state in states]),
            "correction": np.array([state.correction for state in states]),
            "observed": np.array([state.observed for state in states]),
            "limited": [state.limited for state in states],
        })
        if log and (number + 1) % 200 == 0:
            log(f"    frame {number + 1}/{len(scene.frames)} at {time.time() - began:.0f} s")
    return frames


def replay(frames, scene, settings):
    """Float64 step over stored hand-overs of a drive without correction."""
    settings = cal_float.Settings(**{**settings.__dict__, "correct": True})
    states = cal_float.new_state(len(scene.layout))
    out = []
    for frame in frames:
        states, events = cal_float.step(states, frame["items"], settings)
        out.append(dict(frame, events=events,
                        estimate=np.array([state.estimate for state in states]),
                        correction=np.array([state.correction for state in states]),
                        observed=np.array([state.observed for state in states]),
                        limited=[state.limited for state in states]))
    return out


# ---------------------------------------------------------------------------
# Figures


def convergence(scene, frames):
    """Per radar: final estimate error (deg) of observed axes, largest |c| (deg), worst observed error."""
    truth = np.array(scene.errors) * DEG
    figures = []
    for sensor in range(len(scene.layout)):
        misaligned = bool(np.any(truth[sensor] != 0.0))
        final = frames[-1]
        error = (final["estimate"][sensor] - truth[sensor]) / DEG
        observed = final["observed"][sensor]
        correction = max(float(np.max(np.abs(frame["correction"][sensor]))) for frame in frames) * 360.0 / 65536.0
        worst = 0.0
        for frame in frames:
            wrong = np.abs(frame["estimate"][sensor] - truth[sensor]) / DEG
            wrong = np.where(frame["observed"][sensor], wrong, 0.0)
            worst = max(worst, float(np.max(wrong)))
        updates = sum(1 for frame in frames if frame["events"].get(sensor, {}).get("updated"))
        gated = sum(1 for frame in frames if frame["events"].get(sensor, {}).get("gated"))
        figures.append({"sensor": sensor, "misaligned": misaligned, "error": error, "observed": observed,
                        "max_correction": correction, "worst_observed": worst, "updates": updates,
                        "gated": gated})
    return figures


def speed_share(frames, window=SPEED_WINDOW):
    """Share of frames in the last window seconds whose ego speed error is within target, and the errors."""
    end = frames[-1]["time"]
    errors = np.array([abs(math.hypot(*frame["twist"][:2]) - math.hypot(*frame["truth"][:2]))
                       for frame in frames if frame["time"] > end - window])
    return float(np.mean(errors <= SPEED_TARGET)), errors


def degrees(binary):
    return float(binary) * 360.0 / 65536.0


def correction_history(frames, sensor, axis):
    return np.array([frame["correction"][sensor][axis] for frame in frames])


def cosine_of_yaw(scene, sensor):
    return abs(math.cos(scene.layout[sensor][3] * DEG))


# ---------------------------------------------------------------------------
# Checks of each drive kind, each giving (name, passed, text)


def estimate_checks(scene, frames):
    """Observed axes of misaligned radars within target, correct radars' c within target, no wrong observed axis."""
    checks = []
    for figure in convergence(scene, frames):
        sensor = figure["sensor"]
        if figure["misaligned"]:
            wrong = [AXES[axis] for axis in range(3)
                     if figure["observed"][axis] and abs(figure["error"][axis]) > ESTIMATE_TARGET]
            seen = "".join(axis[0] if figure["observed"][index] else "-" for index, axis in enumerate(AXES))
            checks.append((f"estimate s{sensor}", not wrong,
                           f"observed {seen}, error " + " ".join(f"{value:+.3f}" for value in figure["error"])
                           + " deg" + (f", off target: {' '.join(wrong)}" if wrong else "")))
        else:
            checks.append((f"correct mount s{sensor}", figure["max_correction"] <= CORRECT_MOUNT_TARGET,
                           f"largest |c| {figure['max_correction']:.3f} deg"))
        checks.append((f"observed limit s{sensor}", figure["worst_observed"] <= OBSERVED_LIMIT,
                       f"worst observed error {figure['worst_observed']:.3f} deg"))
    return checks


def speed_check(frames, label="speed"):
    share, errors = speed_share(frames)
    return (label, share >= SPEED_SHARE, f"{100 * share:.1f} % of {len(errors)} frames within {SPEED_TARGET} m/s, "
            f"worst {errors.max():.3f} m/s")


def yaw_check(scene, frames):
    """Yaw of every misaligned radar observed and within target at the end."""
    checks = []
    for figure in convergence(scene, frames):
        if figure["misaligned"]:
            sensor = figure["sensor"]
            error = figure["error"][0]
            checks.append((f"yaw s{sensor}", bool(figure["observed"][0]) and abs(error) <= ESTIMATE_TARGET,
                           f"observed {bool(figure['observed'][0])}, error {error:+.3f} deg, "
                           f"{figure['updates']} steps, {figure['gated']} gated"))
    return checks


def roll_held_check(scene, frames):
    """Roll correction of fore and aft radars stays at zero."""
    checks = []
    for sensor in range(len(scene.layout)):
        if cosine_of_yaw(scene, sensor) > 0.9:
            moved = int(np.max(np.abs(correction_history(frames, sensor, 2))))
            checks.append((f"roll held s{sensor}", moved == 0, f"largest roll |c| {moved} binary angles"))
    return checks


def straight_then_turn_checks(scene, frames):
    """Pitch and roll corrections unmoved while straight, converged after the turns."""
    straight = [frame for frame in frames if frame["time"] < scene.options.straight_time]
    checks = []
    for figure in convergence(scene, frames):
        if not figure["misaligned"]:
            continue
        sensor = figure["sensor"]
        moved = max(int(np.max(np.abs(correction_history(straight, sensor, axis)))) for axis in (1, 2))
        checks.append((f"pitch and roll held s{sensor}", moved == 0,
                       f"largest pitch or roll |c| {moved} binary angles in the first {scene.options.straight_time:g} s"))
        converged = all(figure["observed"][axis] and abs(figure["error"][axis]) <= ESTIMATE_TARGET for axis in (1, 2))
        checks.append((f"pitch and roll converged s{sensor}", converged,
                       "observed " + "".join("pr"[index] if figure["observed"][axis] else "-"
                                             for index, axis in enumerate((1, 2)))
                       + f", error {figure['error'][1]:+.3f} {figure['error'][2]:+.3f} deg at the end"))
    return checks


KIND_CHECKS = {
    "turns": lambda scene, frames: estimate_checks(scene, frames) + [speed_check(frames)],
    "straight": lambda scene, frames: yaw_check(scene, frames) + estimate_checks(scene, frames),
    "front_prior": estimate_checks,
    "corner_roll": lambda scene, frames: straight_then_turn_checks(scene, frames) + estimate_checks(scene, frames),
    "weak": lambda scene, frames: roll_held_check(scene, frames) + estimate_checks(scene, frames),
    "startup": lambda scene, frames: yaw_check(scene, frames) + estimate_checks(scene, frames),
}


def check_family(kind):
    for family in ("startup", "turns"):
        if kind.startswith(family):
            return family
    return kind


# ---------------------------------------------------------------------------
# Runs

SHORT_DRIVES = (("turns", 1), ("straight", 1), ("startup25", 1), ("front_prior", 1))
FULL_DRIVES = (
    ("turns", 1), ("turns", 2), ("turns", 3), ("turns", 4), ("turns_prior", 1), ("turns_prior", 2),
    ("turns_four", 1), ("turns_four", 2), ("turns_2d", 1), ("straight", 1), ("straight", 2), ("straight", 3),
    ("front_prior", 1), ("corner_roll", 1), ("weak", 1), ("startup10", 1), ("startup25", 1), ("startup40", 1),
)


def describe(scene):
    options = scene.options
    errors = ", ".join(f"s{sensor} " + " ".join(f"{value:+.2f}" for value in error)
                       for sensor, error in enumerate(scene.errors) if any(error)) or "none"
    return (f"{options.layout} {'3-D' if options.fit3d else '2-D'}, {options.duration:g} s {options.motion}, "
            f"{scene.turns} turns, prior {'on' if options.prior else 'off'}, mount errors (yaw pitch roll deg) {errors}")


def run_job(job):
    kind, seed, settings, compare_off = job
    began = time.time()
    scene = cal_drive.generate(**cal_drive.kinds()[kind](seed))
    frames = run_drive(scene, settings, True)
    elapsed = time.time() - began
    checks = KIND_CHECKS[check_family(kind)](scene, frames)
    notes = [f"model and step {elapsed:.0f} s for {len(frames)} frames ({1000 * elapsed / len(frames):.0f} ms a frame)"]
    if compare_off:
        off = run_drive(scene, settings, False)
        share, errors = speed_share(off)
        notes.append(f"correction off: {100 * share:.1f} % of {len(errors)} frames within {SPEED_TARGET} m/s, "
                     f"worst {errors.max():.3f} m/s")
    return kind, seed, describe(scene), checks, notes


def main():
    parser = argparse.ArgumentParser(description="Mount calibration convergence over generated drives")
    parser.add_argument("--short", action="store_true", help="four drives, for CI")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--drive", action="append", help="KIND:SEED instead of the drive set")
    args = parser.parse_args()

    began = time.time()
    if args.drive:
        drives = [(item.split(":")[0], int(item.split(":")[1])) for item in args.drive]
    else:
        drives = SHORT_DRIVES if args.short else FULL_DRIVES
    settings = cal_float.Settings()
    print(f"cal_accuracy: {len(drives)} drives, {args.jobs} at a time, settings {settings}", flush=True)
    jobs = [(kind, seed, settings, not args.short and check_family(kind) == "turns") for kind, seed in drives]
    passed = failed = 0
    with Pool(args.jobs) as pool:
        for kind, seed, text, checks, notes in pool.imap_unordered(run_job, jobs):
            print(f"{kind}:{seed} {text}", flush=True)
            for name, ok, detail in checks:
                print(f"  {'PASS' if ok else 'FAIL'} {name}: {detail}", flush=True)
                passed += ok
                failed += not ok
            for note in notes:
                print(f"  {note}", flush=True)
    print(f"cal_accuracy: {time.time() - began:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
