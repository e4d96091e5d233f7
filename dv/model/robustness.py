#!/usr/bin/env python3
# Robustness run on the RTL and the reference model

import argparse
import math
import os
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor, as_completed
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import float_ref, hem_model, scenes  # noqa: E402
from model.registers import Config  # noqa: E402

SPEED_LIMIT = 0.05
SPEED_TARGET = 0.99
LABEL_TARGET = 0.98
VELOCITY_SCALE = 1.0 / 2048
TWIST_SCALE = 1.0 / 1024
SIM_WRAPPER = ROOT / "tools" / "sim"
TB_FILES = "dv/tb/tb_top.f"
FRAME_LIMIT = 2000000
IRQ_STATUS, IRQ_ENABLE, ERR_FIRST = 0x00C, 0x010, 0x200


def make_scene(job):
    kind, seed, noise, outliers = job
    prior = bool(seed % 2)
    return scenes.generate(kind, seed, noise=noise, outlier_fraction=outliers, prior=prior,
                           prior_error=0.2 if prior else 0.0, gate_fraction=0.03)


def fused_speed_error(scene, vx_word, vy_word):
    """Speed error of an ego record against the scene's truth, in m/s."""
    vx = (vx_word - (1 << 32) if vx_word >> 31 else vx_word) * TWIST_SCALE
    vy = (vy_word - (1 << 32) if vy_word >> 31 else vy_word) * TWIST_SCALE
    return abs(math.hypot(vx, vy) - abs(scene.truth["speed"]))


def label_stats(scene, labels_of):
    """Labels checked and correct (within 1 sigma or beyond 4 sigma of the stationary curve)."""
    sigma = scene.truth["sigma"]
    checked = correct = 0
    first_wrong = None
    for sensor, truth in enumerate(scene.truth["sensors"]):
        words = labels_of(sensor)
        if words is None:
            continue
        for index, detection in enumerate(truth["detections"]):
            if detection["gate"] is not None:
                continue
            distance = abs(detection["measured_doppler"] - detection["stationary_doppler"]) / sigma
            if 1.0 < distance <= 4.0:
                continue
            expected = hem_model.CLASS_STATIONARY if distance <= 1.0 else hem_model.CLASS_MOVING
            got = words[index] & 3 if index < len(words) and words[index] is not None else None
            checked += 1
            if got == expected:
                correct += 1
            elif first_wrong is None:
                first_wrong = f"sensor {sensor} label {index} CLASS expected {expected} got {got}"
    return checked, correct, first_wrong


def run_batch_model(batch):
    """Model statistics of the scenes of one simulation, run as consecutive frames after a reset."""
    monitor = None
    stats = []
    for number, job in enumerate(batch, start=1):
        stats.append(run_model(job, number, monitor))
        monitor = stats[-1].pop("monitor")
    return stats


def run_model(job, frame_number=1, monitor=None):
    """Model statistics of one scene as a plain dict."""
    scene = make_scene(job)
    cfg = Config(scene.regs)
    result = hem_model.run_frame(scene.regs, scene.mem, frame_number=frame_number, monitor_state=monitor)
    stats = {"seed": job[1], "sensor_errors": [], "float_errors": [], "fits": 0, "low": 0}
    stats["fused_error"] = fused_speed_error(scene, result.ego_words[2], result.ego_words[3])
    for sensor, trail in enumerate(result.sensors):
        truth = scene.truth["sensors"][sensor]
        if trail["fail"]:
            continue
        stats["fits"] += 1
        if trail["flags"] & hem_model.FLAG_LOW_CONSENSUS:
            stats["low"] += 1

        # Winner against ground truth
        winner = np.array(trail["winner"], dtype=np.float64) * VELOCITY_SCALE
        true_velocity = np.array(truth["velocity"])
        if trail["mode"] == 2:
            true_velocity = true_velocity.copy()
            true_velocity[2] = 0.0
        stats["sensor_errors"].append(abs(float(np.linalg.norm(winner)) - float(np.linalg.norm(true_velocity))))

        # Winner against the float64 solve over its inliers
        records = [scene.mem.read_beat(scene.meta["list_addr"][sensor] + 16 * i) for i in range(truth["count"])]
        entries, _, _, _ = hem_model.ingest_list(records, cfg, sensor)
        period = hem_model.wrap_constants(cfg.vunamb[sensor])[0]
        reference = float_ref.winner_reference(trail, entries, cfg, sensor, cfg.unfold, period)
        if reference is not None:
            stats["float_errors"].append(float(np.max(np.abs(winner - reference))))
    checked, correct, first_wrong = label_stats(scene, lambda sensor: result.labels.get(sensor))
    stats.update(labels_checked=checked, labels_correct=correct, first_wrong=first_wrong)
    stats["writes"] = dict(result.writes)
    stats["ego_addr"] = cfg.ego_addr
    stats["monitor"] = result.monitor_state
    return stats


# ---------------------------------------------------------------------------
# RTL


def flatten(filelist, out, seen=()):
    """Resolve a file list against the repository root."""
    path = ROOT / filelist
    if not path.is_file():
        raise FileNotFoundError(f"file list {filelist} is missing")
    words = []
    for line in path.read_text().splitlines():
        words.extend(line.split("//", 1)[0].split())
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            flatten(words[index + 1], out, seen)
            index += 2
            continue
        if word.startswith("+incdir+"):
            out.append("+incdir+" + "+".join(str(ROOT / part) for part in word[8:].split("+") if part))
        elif word.startswith(("+", "-")):
            out.append(word)
        else:
            if not (ROOT / word).is_file():
                raise FileNotFoundError(f"{filelist}: {word} is missing")
            out.append(str(ROOT / word))
        index += 1
    return out


def write_batch(folder, jobs):
    """Memory images and the script of one simulation of many frames."""
    folder.mkdir(parents=True, exist_ok=True)
    lines = ["timing 1 32 10 10 10 10 10"]
    for number, job in enumerate(jobs):
        scene = make_scene(job)
        memory = folder / f"memory_{number}.txt"
        with open(memory, "w") as image:
            for addr, value in scene.mem.beats():
                image.write(f"{addr:010x} {value:032x}\n")
        lines += [f"note scene {job[1]}", "memclear", f"mem {memory.name}", "logclear"]
        lines.append(f"write {IRQ_STATUS:03x} 00000007 f")
        for offset in sorted(scene.regs):
            lines.append(f"write {offset:03x} {scene.regs[offset] & 0xFFFFFFFF:08x} f")
        lines.append(f"write {IRQ_ENABLE:03x} 00000001 f")
        lines += ["start", f"done {FRAME_LIMIT}", f"dump written_{number}.txt"]
    (folder / "script.txt").write_text("\n".join(lines) + "\n")


def run_batch(folder, files, seed, wall):
    """Run one batch in the simulator; returns (ok, message)."""
    if not os.access(SIM_WRAPPER, os.X_OK):
        return False, f"{SIM_WRAPPER} is missing"
    (folder / "files.f").write_text("\n".join(files) + "\n")
    command = [str(SIM_WRAPPER), "--top", "hem_tb_top", "--files", str(folder / "files.f"), "--seed", str(seed)]
    began = time.time()
    with open(folder / "sim.log", "w") as log:
        try:
            status = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT, timeout=wall).returncode
        except subprocess.TimeoutExpired:
            return False, f"wall-clock limit of {wall} s"
    text = (folder / "sim.log").read_text(errors="replace")
    if "top-level testbench" not in text:
        return False, f"simulator exited {status} before the testbench ran"
    return True, f"{time.time() - began:.0f} s, simulator exit {status}"


def read_dump(path):
    words = {}
    for line in path.read_text().split("\n"):
        parts = line.split()
        if len(parts) == 2:
            words[int(parts[0], 16)] = int(parts[1], 16)
    return words


def rtl_stats(job, model_stats, words):
    """RTL statistics of one scene from the words it wrote."""
    scene = make_scene(job)
    ego = model_stats["ego_addr"]
    if ego + 8 not in words or ego + 12 not in words:
        return {"seed": job[1], "complete": False}
    stats = {"seed": job[1], "complete": True}
    stats["fused_error"] = fused_speed_error(scene, words[ego + 8], words[ego + 12])

    def labels_of(sensor):
        base = scene.meta["label_addr"].get(sensor)
        count = scene.truth["sensors"][sensor]["count"]
        if base is None:
            return None
        return [words.get(base + 4 * index) for index in range(count)]

    checked, correct, first_wrong = label_stats(scene, labels_of)
    stats.update(labels_checked=checked, labels_correct=correct, first_wrong=first_wrong)

    # Bit-exact agreement with the model
    expected = {}
    for addr, value in model_stats["writes"].items():
        word = addr & ~3
        expected[word] = expected.get(word, 0) | (value << (8 * (addr & 3)))
    stats["mismatches"] = sum(1 for addr, value in expected.items() if words.get(addr) != value)
    stats["extra"] = sum(1 for addr in words if addr not in expected)
    return stats


# ---------------------------------------------------------------------------
# Report


def percentile(values, fraction):
    if not values:
        return float("nan")
    return float(np.quantile(np.array(values), fraction))


def main():
    parser = argparse.ArgumentParser(description="Ego-speed and label robustness of the RTL and the model")
    parser.add_argument("--count", type=int, default=500)
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--kind", default="movers")
    parser.add_argument("--noise", type=float, default=0.05)
    parser.add_argument("--outliers", type=float, default=0.4)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--batch", type=int, default=50, help="frames per simulation")
    parser.add_argument("--wall", type=int, default=5400, help="wall-clock limit of one simulation in s")
    parser.add_argument("--out", default=str(ROOT / "build" / "robustness"))
    parser.add_argument("--model-only", action="store_true", help="skip the RTL (the RTL rows then fail)")
    parser.add_argument("--filelist", default=TB_FILES, help="testbench file list, relative to the repository")
    args = parser.parse_args()

    jobs = [(args.kind, args.seed + i, args.noise, args.outliers) for i in range(args.count)]
    print(f"robustness: {args.count} '{args.kind}' scenes, noise {args.noise} m/s, "
          f"outliers {args.outliers:.0%}", flush=True)
    out = Path(args.out).resolve()
    problems = []

    # Simulations of the RTL, started first because they take longest
    batches = [jobs[start:start + args.batch] for start in range(0, len(jobs), args.batch)]
    futures = []
    rtl_pool = None
    if not args.model_only:
        try:
            files = flatten(args.filelist, [])
        except FileNotFoundError as error:
            files = None
            problems.append(str(error))
        if files:
            for number, batch in enumerate(batches):
                write_batch(out / f"batch_{number}", batch)
            print(f"robustness: {len(batches)} simulations of up to {args.batch} frames", flush=True)
            rtl_pool = ThreadPoolExecutor(max_workers=max(1, args.jobs))
            futures = [rtl_pool.submit(run_batch, out / f"batch_{number}", files, args.seed + number, args.wall)
                       for number in range(len(batches))]

    # Let the simulations finish before the model takes the same cores
    for done, _ in enumerate(as_completed(futures), start=1):
        print(f"  simulation {done}/{len(futures)} finished", flush=True)
    outcomes = [future.result() for future in futures]
    if rtl_pool:
        rtl_pool.shutdown()

    # Model, each batch as the same sequence of frames as its simulation
    model = []
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for stats in pool.map(run_batch_model, batches):
            model.extend(stats)
            print(f"  model {len(model)}/{len(jobs)} scenes", flush=True)

    # RTL results
    rtl = []
    for number, (ok, message) in enumerate(outcomes):
        print(f"  simulation {number + 1}/{len(outcomes)}: {message}", flush=True)
        if not ok:
            problems.append(f"simulation {number}: {message}")
        folder = out / f"batch_{number}"
        for index, job in enumerate(batches[number]):
            dump = folder / f"written_{index}.txt"
            position = number * args.batch + index
            if not dump.is_file():
                rtl.append({"seed": job[1], "complete": False})
                continue
            rtl.append(rtl_stats(job, model[position], read_dump(dump)))
    incomplete = [stats["seed"] for stats in rtl if not stats["complete"]]
    if futures and (incomplete or len(rtl) != len(jobs)):
        problems.append(f"{len(incomplete) + len(jobs) - len(rtl)} scenes without an RTL ego record")

    # Figures
    def fraction(values):
        return sum(value <= SPEED_LIMIT for value in values) / len(jobs) if jobs else 0.0

    model_fused = [s["fused_error"] for s in model]
    sensor_errors = [e for s in model for e in s["sensor_errors"]]
    float_errors = [e for s in model for e in s["float_errors"]]
    model_checked = sum(s["labels_checked"] for s in model)
    model_labels = sum(s["labels_correct"] for s in model) / model_checked if model_checked else 0.0
    complete = [s for s in rtl if s["complete"]]
    rtl_fused = [s["fused_error"] for s in complete]
    rtl_checked = sum(s["labels_checked"] for s in complete)
    rtl_labels = sum(s["labels_correct"] for s in complete) / rtl_checked if rtl_checked else 0.0
    mismatched = sum(1 for s in complete if s["mismatches"] or s["extra"])

    print()
    print(f"{'measure':52s} {'value':>12s} {'target':>10s}  result")
    rows = [
        ("RTL scenes with ego speed within 0.05 m/s", f"{fraction(rtl_fused):.2%}", f"{SPEED_TARGET:.0%}",
         bool(futures) and not problems and fraction(rtl_fused) >= SPEED_TARGET),
        ("RTL labels correct (within 1 sigma or beyond 4 sigma)", f"{rtl_labels:.2%}", f"{LABEL_TARGET:.0%}",
         bool(futures) and not problems and rtl_labels >= LABEL_TARGET),
        ("model scenes with ego speed within 0.05 m/s", f"{fraction(model_fused):.2%}", f"{SPEED_TARGET:.0%}",
         fraction(model_fused) >= SPEED_TARGET),
        ("model labels correct (within 1 sigma or beyond 4 sigma)", f"{model_labels:.2%}", f"{LABEL_TARGET:.0%}",
         model_labels >= LABEL_TARGET),
    ]
    for name, value, target, ok in rows:
        print(f"{name:52s} {value:>12s} {target:>10s}  {'met' if ok else 'MISSED'}")
    info = [
        ("RTL ego speed error p50 / p99 (m/s)",
         f"{percentile(rtl_fused, 0.5):.4f} / {percentile(rtl_fused, 0.99):.4f}"),
        ("RTL scenes differing from the model", f"{mismatched} of {len(complete)}"),
        ("model ego speed error p50 / p99 (m/s)",
         f"{percentile(model_fused, 0.5):.4f} / {percentile(model_fused, 0.99):.4f}"),
        ("model sensor winner speed error p50 / p99 (m/s)",
         f"{percentile(sensor_errors, 0.5):.4f} / {percentile(sensor_errors, 0.99):.4f}"),
        ("model winner vs float64 inlier solve p50 / p99 (m/s)",
         f"{percentile(float_errors, 0.5):.4f} / {percentile(float_errors, 0.99):.4f}"),
        ("model low-consensus sensor fits", f"{sum(s['low'] for s in model)} of {sum(s['fits'] for s in model)}"),
        ("labels checked (model / RTL)", f"{model_checked} / {rtl_checked}"),
    ]
    for name, value in info:
        print(f"{name:52s} {value:>12s} {'info':>10s}")

    print()
    print("largest ego speed errors:")
    source = complete if complete else model
    for stats in sorted(source, key=lambda s: -s["fused_error"])[:5]:
        print(f"  kind {args.kind} seed {stats['seed']}: {stats['fused_error']:.4f} m/s"
              + (f", {stats['first_wrong']}" if stats.get("first_wrong") else ""))
    for problem in problems:
        print(f"robustness: {problem}")
    missed = [name for name, _, _, ok in rows if not ok]
    print(f"{len(rows) - len(missed)} passed, {len(missed)} failed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
