#!/usr/bin/env python3
# Mount calibration convergence and accuracy over generated drives

import argparse
import math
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
AXES = ("yaw", "pitch", "roll")

# Targets, degrees and m/s
ESTIMATE_TARGET = 0.1
CORRECT_MOUNT_TARGET = 0.05
OBSERVED_LIMIT = 0.3
SPEED_TARGET = 0.05
SPEED_SHARE = 0.99
SPEED_WINDOW = 30.0
FIXED_TARGET = 0.01

KNOWN_FILE = ROOT / "dv" / "tests" / "known_failures.txt"
KNOWN_PREFIX = "cal_accuracy:"


# ---------------------------------------------------------------------------
# Frame hand-over


def to_float(word):
    return emf.to_float(emf.unpack(word))


def handover(inputs):
    """The bit-accurate step's inputs of a frame in float64, one dict or None per configured sensor."""
    items = []
    for entry in inputs:
        if entry is None:
            items.append(None)
            continue
        info = [to_float(word) for word in entry["info"]]
        sy, cy, r00, r10, r20 = (value / float(1 << 18) for value in entry["geom"])
        items.append({
            "usable": bool(entry["usable"]),
            "measured": np.array(entry["vel"], dtype=float) / 2048.0,
            "info": np.array([[info[0], info[1], info[2]], [info[1], info[3], info[4]], [info[2], info[4], info[5]]]),
            "predicted": np.array([to_float(word) for word in entry["pred"]]),
            "kind": entry["kind"],
            "vertical": bool(entry["vert"]),
            "geometry": (cy, sy, np.array([r00, r10, r20])),
        })
    return items


def calibration_registers(correct, overrides=None):
    """Calibration registers of every frame: reset settings with the step on, and the correction on or off."""
    regs = {reg.CAL_CTRL: (reg.SHADOW[reg.CAL_CTRL][0] & ~0x7) | 0x1 | (0x2 if correct else 0)}
    regs.update(overrides or {})
    return regs


# ---------------------------------------------------------------------------
# Drives


def model_view(unit, count):
    """Estimate (rad), correction, observed mask and LIMIT flag of the bit-accurate unit."""
    sensors = unit.sensors[:count]
    return (np.array([[emf.to_float(value) for value in state.dhat] for state in sensors]),
            np.array([list(state.corr) for state in sensors]),
            np.array([[bool((state.observed >> axis) & 1) for axis in range(3)] for state in sensors]),
            [bool(state.limit) for state in sensors])


def run_drive(scene, correct, overrides=None, log=None):
    """Frame model with its calibration step over a drive, and the float64 step beside it.

    Returns per frame: time, truth and fused twist, the outcome of each
    sensor, and estimate, correction, observed and limit of the model and of
    the float64 step.
    """
    count = len(scene.layout)
    states = cal_float.new_state(count)
    monitor = None
    unit = None
    frames = []
    began = time.time()
    for frame in scene.frames:
        number = frame["number"]
        regs = scene.frame_registers(number)
        regs.update(calibration_registers(correct, overrides))
        result = hem_model.run_frame(regs, scene.frame_memory(number), number + 1, monitor_state=monitor,
                                     cal_state=unit)
        monitor = result.monitor_state
        unit = result.cal_state
        settings = cal_float.Settings.from_config(reg.Config(regs))
        setup = result.cal_setup
        states, outcomes = cal_float.step(states, handover(result.cal_inputs), settings,
                                          setup.corr if setup.apply else None)
        estimate, correction, observed, limit = model_view(unit, count)
        frames.append({
            "time": frame["time"],
            "truth": frame["twist"],
            "twist": np.array(result.fusion.twist) / 1024.0,
            "outcomes": outcomes,
            "estimate": estimate,
            "correction": correction,
            "observed": observed,
            "limit": limit,
            "misaligned": [bool(trail["flags"] & hem_model.FLAG_MOUNT_MISALIGNED) for trail in result.sensors],
            "updates": [state.updates for state in unit.sensors[:count]],
            "rejects": [state.rejects for state in unit.sensors[:count]],
            "float_estimate": np.array([state.estimate for state in states]),
            "float_correction": np.array([state.correction for state in states]),
            "float_observed": np.array([state.observed for state in states]),
        })
        if log and (number + 1) % 400 == 0:
            log(f"frame {number + 1} of {len(scene.frames)} after {time.time() - began:.0f} s")
    return frames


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
        updates = final["updates"][sensor]
        gated = final["rejects"][sensor]
        figures.append({"sensor": sensor, "misaligned": misaligned, "error": error, "observed": observed,
                        "max_correction": correction, "worst_observed": worst, "updates": updates,
                        "gated": gated})
    return figures


def fixed_point_error(frames):
    """Largest difference of the bit-accurate estimate from the float64 step, per axis in degrees."""
    return np.max([np.max(np.abs(frame["estimate"] - frame["float_estimate"]), axis=0) for frame in frames],
                  axis=0) / DEG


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


def fixed_point_check(frames):
    error = fixed_point_error(frames)
    corrections = sum(bool(np.any(frame["correction"] != frame["float_correction"])) for frame in frames)
    observed = sum(bool(np.any(frame["observed"] != frame["float_observed"])) for frame in frames)
    return ("fixed point", bool(np.all(error <= FIXED_TARGET)),
            "largest estimate difference from float64 " + " ".join(f"{value:.1e}" for value in error)
            + f" deg (yaw pitch roll), c differs in {corrections} and the observed mask in {observed} "
            f"of {len(frames)} frames")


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


def startup_checks(scene, frames):
    """Yaw estimate and correction of the misaligned radar at its true error by the end."""
    checks = yaw_check(scene, frames)
    for figure in convergence(scene, frames):
        if figure["misaligned"]:
            sensor = figure["sensor"]
            error = degrees(frames[-1]["correction"][sensor][0]) - scene.errors[sensor][0]
            checks.append((f"yaw correction s{sensor}", abs(error) <= ESTIMATE_TARGET,
                           f"c {degrees(frames[-1]['correction'][sensor][0]):+.3f} deg, {error:+.3f} deg from the error"))
    return checks


def flag_shares(scene, frames):
    """Share of frames with MOUNT_MISALIGNED for every radar, as text."""
    shares = [100.0 * np.mean([frame["misaligned"][sensor] for frame in frames]) for sensor in range(len(scene.layout))]
    return "MOUNT_MISALIGNED in " + ", ".join(f"s{sensor} {share:.1f} %" for sensor, share in enumerate(shares)) \
        + " of frames"


def roll_held_check(scene, frames):
    """Roll correction of fore and aft radars stays at zero."""
    checks = []
    for sensor in range(len(scene.layout)):
        if cosine_of_yaw(scene, sensor) > 0.9:
            moved = int(np.max(np.abs(correction_history(frames, sensor, 2))))
            checks.append((f"roll held s{sensor}", moved == 0, f"largest roll |c| {moved} binary angles"))
    return checks


def corner_checks(scene, frames):
    """Pitch and roll corrections of the misaligned corner radar unmoved through the whole drive."""
    checks = []
    for figure in convergence(scene, frames):
        if not figure["misaligned"]:
            continue
        sensor = figure["sensor"]
        moved = max(int(np.max(np.abs(correction_history(frames, sensor, axis)))) for axis in (1, 2))
        checks.append((f"pitch and roll held s{sensor}", moved == 0,
                       f"largest pitch or roll |c| {moved} binary angles, straight for "
                       f"{scene.options.straight_time:g} s and then turning"))
    return checks


def first_observed(scene, frames):
    """Per radar the time at which each axis was first marked observed, as text."""
    lines = []
    for sensor in range(len(scene.layout)):
        times = []
        for axis in range(3):
            seen = [frame["time"] for frame in frames if frame["observed"][sensor][axis]]
            times.append(f"{AXES[axis]} {seen[0]:.2f} s" if seen else f"{AXES[axis]} never")
        lines.append(f"s{sensor} first observed: " + ", ".join(times))
    return lines


KIND_CHECKS = {
    "turns": lambda scene, frames: estimate_checks(scene, frames) + [speed_check(frames)],
    "straight": lambda scene, frames: yaw_check(scene, frames) + estimate_checks(scene, frames),
    "front_prior": estimate_checks,
    "corner_roll": lambda scene, frames: corner_checks(scene, frames) + estimate_checks(scene, frames),
    "weak": lambda scene, frames: roll_held_check(scene, frames) + estimate_checks(scene, frames),
    "startup": lambda scene, frames: startup_checks(scene, frames) + estimate_checks(scene, frames),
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


def determinism_check(kind, seed, scene):
    """A second drive of the same seed gives the same registers and memory image in its middle frame."""
    again = cal_drive.generate(**cal_drive.kinds()[kind](seed))
    number = len(scene.frames) // 2
    regs, mem = scene.frame_input(number)
    regs_again, mem_again = again.frame_input(number)
    same = regs == regs_again and mem.data == mem_again.data
    return ("deterministic", same, f"frame {number} registers and {len(mem.data)} memory bytes "
            + ("identical" if same else "differ") + " in a second generation")


def run_job(job):
    kind, seed, overrides, compare_off = job
    began = time.time()
    scene = cal_drive.generate(**cal_drive.kinds()[kind](seed))
    frames = run_drive(scene, True, overrides, log=lambda text: print(f"  {kind}:{seed} correction on, {text}",
                                                                         flush=True))
    elapsed = time.time() - began
    checks = KIND_CHECKS[check_family(kind)](scene, frames) + [fixed_point_check(frames),
                                                                determinism_check(kind, seed, scene)]
    notes = first_observed(scene, frames) + [flag_shares(scene, frames)]
    notes.append(f"model and steps {elapsed:.0f} s for {len(frames)} frames ({1000 * elapsed / len(frames):.0f} ms a frame)")
    if compare_off:
        off = run_drive(scene, False, overrides)
        share, errors = speed_share(off)
        notes.append(f"correction off: {100 * share:.1f} % of {len(errors)} frames within {SPEED_TARGET} m/s, "
                     f"worst {errors.max():.3f} m/s")
    return kind, seed, describe(scene), checks, notes


def known_failures(prefix=KNOWN_PREFIX):
    """Checks listed as known failures under a prefix, as 'KIND:SEED:CHECK' -> reason."""
    known = {}
    if KNOWN_FILE.exists():
        for line in KNOWN_FILE.read_text().splitlines():
            words = line.split("#", 1)[0].split(None, 1)
            if words and words[0].startswith(prefix):
                known[words[0][len(prefix):]] = words[1] if len(words) > 1 else ""
    return known


def check_key(kind, seed, name):
    return f"{kind}:{seed}:{name.replace(' ', '_')}"


def register_overrides(items):
    """Register values from NAME=VALUE words."""
    overrides = {}
    for item in items or []:
        name, _, value = item.partition("=")
        if not hasattr(reg, name):
            raise SystemExit(f"cal_accuracy: unknown register {name}")
        overrides[getattr(reg, name)] = int(value, 0)
    return overrides


def main():
    parser = argparse.ArgumentParser(description="Mount calibration convergence over generated drives")
    parser.add_argument("--short", action="store_true", help="four drives, for CI")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--drive", action="append", help="KIND:SEED instead of the drive set")
    parser.add_argument("--reg", action="append", help="NAME=VALUE written in every frame, after the reset values")
    args = parser.parse_args()

    began = time.time()
    if args.drive:
        drives = [(item.split(":")[0], int(item.split(":")[1])) for item in args.drive]
    else:
        drives = SHORT_DRIVES if args.short else FULL_DRIVES
    overrides = register_overrides(args.reg)
    settings = {offset: cal_drive.base_registers(cal_drive.CalDriveOptions(), cal_drive.LAYOUTS["six"]).get(offset, reg.SHADOW[offset][0])
                for offset in (reg.CAL_SIGMA, reg.CAL_GATE, reg.CAL_EPS, reg.CAL_VAR_THR, reg.CAL_STEP, reg.CAL_ALAT,
                               reg.MONITOR, reg.MONITOR_THR)}
    settings[reg.CAL_CTRL] = calibration_registers(True)[reg.CAL_CTRL]
    settings.update(overrides)
    print(f"cal_accuracy: {len(drives)} drives, {args.jobs} at a time, six-radar settings "
          + " ".join(f"{reg.register_name(offset)}=0x{value:08X}" for offset, value in settings.items()), flush=True)
    jobs = [(kind, seed, overrides, not args.short and check_family(kind) == "turns") for kind, seed in drives]
    known = known_failures()
    passed = failed = expected = 0
    with Pool(args.jobs) as pool:
        for kind, seed, text, checks, notes in pool.imap_unordered(run_job, jobs):
            print(f"{kind}:{seed} {text}", flush=True)
            for name, ok, detail in checks:
                key = check_key(kind, seed, name)
                if not ok and key in known:
                    print(f"  KNOWN {name}: {detail} (known failure {KNOWN_PREFIX}{key})", flush=True)
                    expected += 1
                    continue
                print(f"  {'PASS' if ok else 'FAIL'} {name}: {detail}", flush=True)
                passed += ok
                failed += not ok
            for note in notes:
                print(f"  {note}", flush=True)
    print(f"cal_accuracy: {time.time() - began:.0f} s, {expected} known failures")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
