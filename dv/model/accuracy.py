#!/usr/bin/env python3
# Refiner and fusion accuracy of the RTL against float64 least squares

import argparse
import concurrent.futures
import math
import re
import sys
import time
from pathlib import Path

import numpy as np
from scipy import linalg

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import prep_frame  # noqa: E402
import run_tests  # noqa: E402
from model import float_ref, hem_model, scenes  # noqa: E402
from model.registers import Config  # noqa: E402

VELOCITY_LIMIT = 0.002
YAW_RATE_LIMIT = 0.01
PERCENTILE = 99.0
AZIMUTH_SPAN_MIN = 60.0
KINDS = ("static", "movers", "random", "highway_alias", "truck", "reversing", "odometry_scale")
MISMATCH = re.compile(r"MISMATCH (\S+) \(0x([0-9a-fA-F]+)\) expected 0x([0-9a-fA-F]+) got 0x([0-9a-fA-F]+)")
TWIST_NAMES = ("vx", "vy", "vz", "yaw rate", "pitch rate")


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


# Scenes

def azimuth_span(scene, sensor):
    """Spread in degrees of the accepted azimuths of a sensor's list."""
    cfg = Config(scene.regs)
    descriptor = hem_model.parse_descriptor(scene.mem.read_beat(cfg.desc_addr + 16 * sensor))
    angles = []
    for index in range(descriptor["count"]):
        fields = hem_model.decode_record(scene.mem.read_beat(descriptor["list_addr"] + 16 * index))
        if hem_model.gate_record(fields, cfg) is None:
            angles.append(scenes.angle_radians(fields["azimuth"]))
    return math.degrees(max(angles) - min(angles)) if len(angles) > 1 else 0.0


def pick_scenes(count, first_seed, mode=None):
    """Generated scenes whose every sensor sees at least the minimum azimuth span.

    With a mode, every scene is generated in that mode whatever its kind would draw.
    """
    chosen = []
    seed = first_seed
    overrides = {"mode": mode} if mode else {}
    while len(chosen) < count:
        kind = KINDS[seed % len(KINDS)]
        rng = np.random.default_rng(seed)
        scene = scenes.generate(kind, seed, n=int(rng.integers(64, 200)), **overrides)
        spans = [azimuth_span(scene, sensor) for sensor in range(len(scene.truth["sensors"]))]
        if min(spans) >= AZIMUTH_SPAN_MIN:
            chosen.append((f"{kind} {mode}" if mode else kind, seed, scene))
        seed += 1
    return chosen


# Simulation runs

def prepare_run(folder, batch):
    """Script, memory images and expected results of one simulation run of several frames."""
    folder.mkdir(parents=True, exist_ok=True)
    script = prep_frame.Script(folder)
    script.add("timing " + " ".join(str(value) for value in prep_frame.timing_of({}, "fast")))
    previous = None
    frames = []
    for frame, (kind, seed, scene) in enumerate(batch, 1):
        regs = {**{offset: prep_frame.RESET[offset][0] for offset in prep_frame.SHADOW}, **scene.regs}
        state = previous.monitor_state if previous is not None else None
        result = hem_model.run_frame(regs, scene.mem, frame_number=frame, monitor_state=state)
        result.bursts = prep_frame.expected_bursts(regs, scene.mem, result, ())
        name = f"memory_{frame}.txt"
        prep_frame.write_memory(folder, name, scene.mem)
        script.add(f"note frame {frame}: {kind} seed {seed}")
        script.add("memclear")
        script.add(f"mem {name}")
        script.add("logclear")
        prep_frame.configure(script, regs)
        script.add("start")
        prep_frame.check_frame(script, result, scene.meta["ego_addr"], 4000000)
        script.add(f"dump written_{frame}.txt")
        frames.append((kind, seed, scene, result))
        previous = result
    script.save()
    return frames


def simulate(folder, wall, rtl):
    """Run the top-level testbench on a prepared folder. Returns (completed, reason)."""
    files = run_tests.flatten_filelist("dv/tb/tb_top.f", [])
    if rtl:
        files = [word.replace(str(ROOT / "rtl"), str(rtl)) for word in files]
    (folder / "files.f").write_text("\n".join(files) + "\n")
    command = [run_tests.SIM_WRAPPER, "--top", "hem_tb_top", "--files", folder / "files.f", "--seed", "1",
               "+script=script.txt"]
    status = run_tests.run_logged(command, folder / "sim.log", folder, wall)
    if status is None:
        return False, f"wall-clock limit of {wall} s"
    text = (folder / "sim.log").read_text(errors="replace")
    if "TEST PASSED" not in text and "TEST FAILED" not in text:
        return False, f"simulator exited {status} without a verdict"
    return True, ""


def read_rtl(folder, frames):
    """RTL refined read-outs and twist words of every frame."""
    log = (folder / "sim.log").read_text(errors="replace").splitlines()
    got = {}
    frame = 0
    for line in log:
        if "] note frame " in line:
            frame = int(line.split("note frame ")[1].split(":")[0])
        match = MISMATCH.search(line)
        if match:
            got[(frame, int(match.group(2), 16))] = int(match.group(4), 16)
    mismatches = sum(1 for line in log if "MISMATCH" in line)
    outcome = []
    for frame, (kind, seed, scene, result) in enumerate(frames, 1):
        dump = folder / f"written_{frame}.txt"
        if not dump.is_file():
            raise RuntimeError(f"{dump} is missing")
        words = {}
        for line in dump.read_text().splitlines():
            addr, value = line.split()
            words[int(addr, 16)] = int(value, 16)
        ego = scene.meta["ego_addr"]
        if ego + 4 * 22 not in words:
            raise RuntimeError(f"frame {frame}: no ego record in {dump}")
        readouts = {}
        for offset, value in result.readouts.items():
            readouts[offset] = got.get((frame, offset), value)
        outcome.append({
            "twist": [signed32(words[ego + 4 * (2 + state)]) for state in range(5)],
            "status": words[ego + 4 * 7],
            "readouts": readouts,
        })
    return outcome, mismatches


# float64 references

def inlier_rows(scene, result, sensor):
    """float64 directions, unfolded Dopplers in m/s and weights of the pass-3 inliers."""
    cfg = Config(scene.regs)
    refined = result.sensors[sensor]["refiner"]
    last = refined.passes[-1]
    descriptor = hem_model.parse_descriptor(scene.mem.read_beat(cfg.desc_addr + 16 * sensor))
    records = [scene.mem.read_beat(descriptor["list_addr"] + 16 * i) for i in range(descriptor["count"])]
    entries = hem_model.ingest_list(records, cfg, sensor)[0]
    period = 8 * cfg.vunamb[sensor] if cfg.unfold else 0
    chosen = [entries[i] for i in last.inlier_index]
    dopplers = []
    for entry in chosen:
        k = hem_model.wrap(hem_model.residual(entry["u"], entry["doppler"], last.start), period)[1]
        dopplers.append((4 * entry["doppler"] + k * period) / 2048.0)
    u = float_ref.directions([e["azimuth"] for e in chosen], [e["elevation"] for e in chosen],
                             float_ref.mount_rotation(cfg, sensor))
    return u, np.array(dopplers), np.array(last.q, dtype=np.float64)


def constrained_lstsq(design, target, weights, held, values):
    """Weighted least squares with the held columns fixed at their values."""
    root = np.sqrt(weights)
    free = [column for column in range(design.shape[1]) if column not in held]
    target = target - sum((design[:, column] * values[column] for column in held), np.zeros(len(target)))
    solution = np.array(values, dtype=np.float64)
    if free:
        fitted, _, rank, _ = linalg.lstsq(design[:, free] * root[:, None], target * root)
        if rank < len(free):
            return None
        solution[free] = fitted
    return solution


def sensor_reference(scene, result, sensor):
    refined = result.sensors[sensor]["refiner"]
    u, d, q = inlier_rows(scene, result, sensor)
    m = refined.m
    held = [state for state in range(m) if (refined.fixed >> state) & 1]
    fallback = np.array(refined.passes[-1].end, dtype=np.float64) / 2048.0
    return constrained_lstsq(u[:, :m], -d, q, held, fallback[:m])


def lever_float(cfg, sensor):
    x, y, z = (cfg.mount_x[sensor] / 1024.0, cfg.mount_y[sensor] / 1024.0, cfg.mount_z[sensor] / 1024.0)
    rad = math.pi / 180.0
    return np.array([[1.0, 0.0, 0.0, -y * rad, z * rad],
                     [0.0, 1.0, 0.0, x * rad, 0.0],
                     [0.0, 0.0, 1.0, 0.0, -x * rad]])


def twist_reference(scene, result):
    """Joint float64 solve over every usable sensor's pass-3 inliers, each weighted by q / variance."""
    cfg = Config(scene.regs)
    rows = []
    targets = []
    weights = []
    for sensor, trail in enumerate(result.sensors):
        refined = trail["refiner"]
        if not refined.usable:
            continue
        if refined.fixed:
            return None, "a usable sensor holds a state"
        u, d, q = inlier_rows(scene, result, sensor)
        m = refined.m
        rows.append(u[:, :m] @ lever_float(cfg, sensor)[:m])
        targets.append(-d)
        weights.append(q / (refined.var / 1024.0))
    if not rows:
        return None, "no usable sensor"
    fused = result.fusion
    held = [state for state in range(5) if (fused.held >> state) & 1 or (fused.failed >> state) & 1]
    fallback = np.zeros(5)
    if cfg.prior_valid:
        fallback[0] = cfg.prior_speed / 1024.0
        fallback[3] = cfg.prior_yaw / 1024.0
    solution = constrained_lstsq(np.vstack(rows), np.concatenate(targets), np.concatenate(weights), held, fallback)
    if solution is None:
        return None, "rank-deficient joint solve"
    return solution, ""


# Runs

def model_outcome(frames):
    """The model's own read-outs and twist, for a run without the simulator."""
    return [{"twist": list(result.fusion.twist), "status": result.fusion.status_word,
             "readouts": dict(result.readouts)} for _, _, _, result in frames], 0


def run_batch(job):
    index, batch, out, wall, model_only, rtl = job
    folder = out / f"run_{index:03d}"
    began = time.time()
    frames = prepare_run(folder, batch)
    if model_only:
        outcome, mismatches = model_outcome(frames)
    else:
        completed, reason = simulate(folder, wall, rtl)
        if not completed:
            return {"index": index, "error": reason, "folder": str(folder)}
        try:
            outcome, mismatches = read_rtl(folder, frames)
        except (RuntimeError, ValueError) as error:
            return {"index": index, "error": str(error), "folder": str(folder)}

    sensor_errors = []
    twist_errors = []
    skipped = []
    for (kind, seed, scene, result), rtl in zip(frames, outcome):
        for sensor, trail in enumerate(result.sensors):
            refined = trail["refiner"]
            if not refined.refined:
                continue
            reference = sensor_reference(scene, result, sensor)
            if reference is None:
                skipped.append(f"{kind} {seed} sensor {sensor}: rank-deficient")
                continue
            base = prep_frame.RF_BASE + prep_frame.RF_STRIDE * sensor
            velocity = [signed32(rtl["readouts"][base + 4 * c]) / 2048.0 for c in range(3)]
            for component in range(refined.m):
                if not (refined.fixed >> component) & 1:
                    sensor_errors.append((component, velocity[component] - reference[component],
                                          f"{kind} seed {seed} sensor {sensor}"))
        reference, why = twist_reference(scene, result)
        if reference is None:
            skipped.append(f"{kind} {seed} twist: {why}")
            continue
        # Compare only states that the solve gives, not those held at their fallback
        held = result.fusion.held | result.fusion.failed | result.fusion.coupled
        if result.fusion.coupled:
            names = ", ".join(TWIST_NAMES[state] for state in range(5) if (result.fusion.coupled >> state) & 1)
            skipped.append(f"{kind} {seed} twist: {names} held by the dependence test")
        for state in range(5):
            if not (held >> state) & 1:
                twist_errors.append((state, rtl["twist"][state] / 1024.0 - reference[state], f"{kind} seed {seed}"))
    print(f"accuracy: run {index} done, {len(frames)} frames, {mismatches} mismatches with the model, "
          f"{time.time() - began:.0f} s", flush=True)
    return {"index": index, "error": "", "sensor": sensor_errors, "twist": twist_errors, "skipped": skipped,
            "mismatches": mismatches, "folder": str(folder)}


def summary(name, errors, limit, unit, scale, min_samples):
    values = np.abs(np.array([error for _, error, _ in errors]))
    if not len(values):
        print(f"accuracy: {name}: no sample: FAIL", flush=True)
        return False
    worst = int(np.argmax(values))
    p99 = float(np.percentile(values, PERCENTILE))
    ok = float(values[worst]) <= limit and p99 <= limit
    enough = len(values) >= min_samples
    verdict = "PASS" if ok and enough else "FAIL"
    beyond = int(np.count_nonzero(values > limit))
    if beyond:
        verdict += f", {beyond} beyond the limit"
    if not enough:
        verdict += f", fewer than {min_samples} samples"
    print(f"accuracy: {name}: {len(values)} samples, worst {values[worst] * scale:.3f} {unit} ({errors[worst][2]}), "
          f"99th percentile {p99 * scale:.3f} {unit}, limit {limit * scale:.3f} {unit}: {verdict}",
          flush=True)
    return ok and enough


def main():
    parser = argparse.ArgumentParser(description="Refined and fused velocities of the RTL against float64 solves.")
    parser.add_argument("--count", type=int, default=500, help="scenes as generated, mostly 2-D")
    parser.add_argument("--count-3d", type=int, default=0, help="further scenes, all generated in 3-D mode")
    parser.add_argument("--seed-3d", type=int, default=50000, help="first seed of the 3-D scenes")
    parser.add_argument("--min-samples", type=int, default=500,
                        help="fewest compared fits that a figure may rest on")
    parser.add_argument("--per-run", type=int, default=25, help="frames per simulation run")
    parser.add_argument("--seed", type=int, default=5000, help="first scene seed")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--wall", type=int, default=3000, help="wall-clock limit of one simulation run in s")
    parser.add_argument("--out", default="build/accuracy")
    parser.add_argument("--rtl", default="", help="simulate the RTL of this folder instead of rtl/")
    parser.add_argument("--model-only", action="store_true",
                        help="measure the model instead of the RTL (a check of the references, not the figure)")
    options = parser.parse_args()

    out = (ROOT / options.out).resolve()
    print(f"accuracy: choosing {options.count} scenes with at least {AZIMUTH_SPAN_MIN:.0f} degrees of azimuth span",
          flush=True)
    chosen = pick_scenes(options.count, options.seed)
    batches = [chosen[start:start + options.per_run] for start in range(0, len(chosen), options.per_run)]
    if options.count_3d:
        print(f"accuracy: choosing {options.count_3d} more scenes in 3-D mode", flush=True)
        chosen = pick_scenes(options.count_3d, options.seed_3d, mode="3d")
        batches += [chosen[start:start + options.per_run] for start in range(0, len(chosen), options.per_run)]
    print(f"accuracy: {len(batches)} simulation runs of up to {options.per_run} frames, {options.jobs} jobs",
          flush=True)
    rtl = (ROOT / options.rtl).resolve() if options.rtl else None
    jobs = [(index, batch, out, options.wall, options.model_only, rtl) for index, batch in enumerate(batches)]
    if options.model_only:
        print("accuracy: model only, the simulator is not run", flush=True)
    results = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        for result in pool.map(run_batch, jobs):
            results.append(result)

    failed_runs = [result for result in results if result["error"]]
    for result in failed_runs:
        print(f"accuracy: run {result['index']} did not complete: {result['error']} ({result['folder']})", flush=True)
    sensor_errors = [item for result in results if not result["error"] for item in result["sensor"]]
    twist_errors = [item for result in results if not result["error"] for item in result["twist"]]
    skipped = [item for result in results if not result["error"] for item in result["skipped"]]
    mismatches = sum(result.get("mismatches", 0) for result in results)
    for item in skipped:
        print(f"accuracy: not compared: {item}", flush=True)
    print(f"accuracy: {mismatches} read-out or write mismatches between the RTL and the model", flush=True)

    verdicts = []
    for component, name in enumerate(("x", "y", "z")):
        errors = [item for item in sensor_errors if item[0] == component]
        verdicts.append(summary(f"refined v{name}", errors, VELOCITY_LIMIT, "mm/s", 1000.0, options.min_samples))
    for state in range(4):
        errors = [item for item in twist_errors if item[0] == state]
        limit = YAW_RATE_LIMIT if state == 3 else VELOCITY_LIMIT
        unit, scale = ("deg/s", 1.0) if state == 3 else ("mm/s", 1000.0)
        verdicts.append(summary(f"fused {TWIST_NAMES[state]}", errors, limit, unit, scale, options.min_samples))
    pitch = [item for item in twist_errors if item[0] == 4]
    if pitch:
        values = np.abs(np.array([error for _, error, _ in pitch]))
        print(f"accuracy: fused pitch rate (no limit set): {len(values)} samples, worst {values.max():.4f} deg/s, "
              f"99th percentile {np.percentile(values, PERCENTILE):.4f} deg/s", flush=True)

    passed = sum(verdicts) if not failed_runs else 0
    failed = len(verdicts) - sum(verdicts) + len(failed_runs)
    print(f"{passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
