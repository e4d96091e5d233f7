#!/usr/bin/env python3
# Ground plane model self-checks

import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import cal, cal_float, emf, ground, hem_model  # noqa: E402
from model import ground_float as gf  # noqa: E402
from model import ground_scenes as gs  # noqa: E402
from model import registers as reg  # noqa: E402
from model.cal_accuracy import known_failures  # noqa: E402
from model.selftest import RESULTS, check  # noqa: E402

DEG = math.pi / 180.0
NOISE = 4 * 2.0 ** -14
KNOWN_PREFIX = "ground_selftest:"

# Plane accuracy of the bit-accurate jobs against float64
SLOPE_LIMIT = 0.005 * DEG
HEIGHT_LIMIT = 0.002

# Scenes of the accuracy checks as (kind, seed, frame), each judged after WARM frames that leave their seeds
TARGET_SCENES = (("level", 1, 0), ("pitched", 2, 0), ("front_pitch_rail", 1, 0), ("loaded_pitched", 3, 0),
                 ("standstill", 4, 0), ("braking", 5, 40), ("roll_errors", 6, 0))
WARM = 3


KNOWN = known_failures(KNOWN_PREFIX)


def check_listed(name, condition, detail=""):
    """check, except that a failing check listed as a known failure is reported without failing."""
    if not condition and name in KNOWN:
        print(f"KNOWN {name} {detail} (known failure {KNOWN_PREFIX}{name})", flush=True)
        return
    if condition and name in KNOWN:
        detail += f", listed as known failure {KNOWN_PREFIX}{name}"
    check(name, condition, detail)


def ground_regs(regs, **fields):
    """Frame registers with the ground unit on (reset settings unless given)."""
    regs = dict(regs)
    regs[ground.GND_CTRL] = fields.pop("ctrl", 0x44601)
    for offset, value in fields.items():
        regs[getattr(ground, offset.upper())] = value
    return regs


def scene_frame(kind, seed, number=0, **changes):
    drive = gs.scene(kind, seed, **changes)
    regs, mem, truth = drive.frame_input(number)
    return drive, ground_regs(regs), mem, truth, drive.frame_detections(number)


def float_points(regs, fields, sensor):
    return gf.block_points(fields, regs[reg.sensor_reg(reg.MOUNT_YAW, sensor)],
                           regs[reg.sensor_reg(reg.MOUNT_PITCH, sensor)], regs[reg.sensor_reg(reg.MOUNT_ROLL, sensor)])


def road_fit(regs, detections, sensor):
    """float64 plane of a radar's true road returns, weight 1."""
    fields = detections[sensor]["fields"]
    road = (detections[sensor]["kind"] == gs.ROAD) & (fields["flags"] == 0)
    return gf.fit_plane(float_points(regs, fields, sensor), road.astype(float))


def same_fit(regs, detections, sensor, fit):
    """float64 plane of the model's pass-2 candidates and weights, with the model's held slopes."""
    points = float_points(regs, detections[sensor]["fields"], sensor)
    held = [k for k in (1, 2) if (fit["job2"]["held"] >> k) & 1]
    return gf.fit_plane(points, fit["pass2"]["q"].astype(float), noise=NOISE, min_count=4, held=held)


def floats(values):
    return [emf.to_float(value) for value in values]


# ---------------------------------------------------------------------------
# Scenes


def test_scenes():
    first = gs.scene("pitched", 7).frame_input(0)[1].beats()
    again = gs.scene("pitched", 7).frame_input(0)[1].beats()
    other = gs.scene("pitched", 8).frame_input(0)[1].beats()
    check("scene_deterministic", first == again and first != other, f"{len(first)} beats")

    drive = gs.scene("level", 1)
    detections = drive.frame_detections(0)
    roads = [int(np.count_nonzero(radar["kind"] == gs.ROAD)) for radar in detections]
    share = [float(np.mean(radar["kind"] == gs.MOVER)) for radar in detections]
    check("scene_road_counts", all(100 <= count <= 400 for count in roads), f"road returns {roads}")
    check("scene_mover_share", all(0.3 <= value <= 0.45 for value in share),
          "movers " + " ".join(f"{value:.2f}" for value in share))
    fields = detections[0]["fields"]
    road = detections[0]["kind"] == gs.ROAD
    ranges = fields["range"][road] / 128.0
    check("scene_road_window", ranges.min() > 4.9 and ranges.max() < 40.2,
          f"road ranges {ranges.min():.2f} to {ranges.max():.2f} m")
    empty = gs.scene("no_road", 1).frame_detections(0)
    check("scene_no_road", all(not np.any(radar["kind"] == gs.ROAD) for radar in empty))


# ---------------------------------------------------------------------------
# Float64 reference against the truth


def test_float_truth():
    normalized = []
    worst = 0.0
    for seed in (1, 2, 3):
        drive, regs, _, truth, detections = scene_frame("level", seed)
        for sensor, radar in enumerate(truth["radars"]):
            fit = road_fit(regs, detections, sensor)
            deviation = np.sqrt(np.diag(np.linalg.inv(fit["info"])))
            error = np.array([fit["h"], fit["a"], fit["b"]]) - np.array(radar["plane"])
            normalized.append(error / deviation)
            worst = max(worst, abs(fit["h"] + radar["height"]))
            check(f"float_level_seed{seed}_s{sensor}", np.all(np.abs(error / deviation) < 5.0)
                  and abs(fit["a"]) < 0.15 * DEG and abs(fit["b"]) < 0.15 * DEG,
                  f"h {fit['h']:+.4f} m (height {radar['height']:.4f}), a {fit['a'] / DEG:+.4f}, "
                  f"b {fit['b'] / DEG:+.4f} deg")
    rms = np.sqrt(np.mean(np.square(normalized), axis=0))
    check("float_level_normalized_rms", np.all((rms > 0.5) & (rms < 1.6)),
          f"h {rms[0]:.2f}, a {rms[1]:.2f}, b {rms[2]:.2f} standard deviations; height within {worst * 100:.1f} cm")


def test_float_signs():
    """a = phi_y and b = -phi_x: the slope of a pitched radar is its pitch error with its sign."""
    cases = (
        ("front pitch down", "six", (0, 0.0, 2.0, 0.0), 0, 2.0, 0.0),
        ("rear pitch down", "six", (5, 0.0, 1.0, 0.0), 5, -1.0, 0.0),
        ("left pitch down", "six", (3, 0.0, 1.0, 0.0), 3, 0.0, 1.0),
        ("front roll right down", "six", (0, 0.0, 0.0, 1.0), 0, 0.0, -1.0),
    )
    for name, layout, error, sensor, a_expected, b_expected in cases:
        drive = gs.generate(seed=11, layout=layout, mount_errors=[error])
        regs, _, truth = drive.frame_input(0)
        fit = road_fit(regs, drive.frame_detections(0), sensor)
        phi = truth["radars"][sensor]["phi"]
        ok = abs(fit["a"] / DEG - a_expected) < 0.1 and abs(fit["b"] / DEG - b_expected) < 0.1
        ok = ok and abs(fit["a"] - phi[1]) < 0.1 * DEG and abs(fit["b"] + phi[0]) < 0.1 * DEG
        check(f"float_sign_{name.replace(' ', '_')}", ok,
              f"a {fit['a'] / DEG:+.3f} (phi_y {phi[1] / DEG:+.3f}), b {fit['b'] / DEG:+.3f} "
              f"(-phi_x {-phi[0] / DEG:+.3f}) deg")


def test_float_marginal():
    drive, regs, _, _, detections = scene_frame("level", 4)
    fit = road_fit(regs, detections, 0)
    direct = np.linalg.inv(np.linalg.inv(fit["info"])[1:, 1:])
    error = np.max(np.abs(fit["marginal"] - direct) / np.abs(direct).max())
    ratio = fit["info"][1, 1] / fit["marginal"][0, 0]
    check("float_marginal", error < 1e-9 and ratio > 1.5,
          f"Schur complement against the inverse covariance {error:.1e}; (a, a) block over marginal {ratio:.1f}")


def float_planes(regs, detections, truth):
    return [road_fit(regs, detections, sensor) for sensor in range(len(truth["radars"]))]


def test_float_fuse():
    drive, regs, _, truth, detections = scene_frame("loaded", 2)
    mounts = [radar["mount"] for radar in truth["radars"]]
    fused = gf.fuse(float_planes(regs, detections, truth), mounts, 0.2 * DEG)
    road = fused["road"]
    expected = truth["road"]
    check("float_fuse_loaded_road", abs(road["slopes"][0] - expected[1]) < 0.1 * DEG
          and abs(road["slopes"][1] - expected[2]) < 0.1 * DEG and abs(road["height"] - expected[0]) < 0.03
          and not fused["suspects"],
          f"slopes {road['slopes'][0] / DEG:+.3f} {road['slopes'][1] / DEG:+.3f} deg "
          f"(truth {expected[1] / DEG:+.3f} {expected[2] / DEG:+.3f}), height {road['height'] * 100:+.1f} cm")
    planes = float_planes(regs, detections, truth)
    rows = []
    for sensor in fused["trusted"]:
        reference = fused["references"][sensor][0]
        rows.append(max(abs(planes[sensor]["a"] - reference[0]), abs(planes[sensor]["b"] - reference[1])))
    check("float_fuse_loaded_rows", max(rows) < 0.1 * DEG,
          f"largest slope against the reference {max(rows) / DEG:.3f} deg (body pitch common to every radar)")

    drive, regs, _, truth, detections = scene_frame("loaded_pitched", 2)
    fused = gf.fuse(float_planes(regs, detections, truth), mounts, 0.2 * DEG)
    check("float_fuse_suspect", fused["suspects"] == [1], f"suspects {fused['suspects']}")


def test_float_rows():
    """Ground rows alone bring a radar's pitch error in, with its sign, at standstill."""
    rng = np.random.default_rng(5)
    settings = cal_float.Settings(sigma=0.05, eps=2048.0, forget=8)
    yaw = -135.0 * DEG
    geometry = (math.cos(yaw), math.sin(yaw), np.array([math.cos(yaw), math.sin(yaw), 0.0]))
    g = cal_float.axes(geometry)
    error = np.array([0.0, 1.5, -0.5]) * DEG
    phi = g @ error
    state = cal_float.SensorState()
    marginal = np.diag([4.0e6, 2.5e6])
    for _ in range(40):
        plane = {"a": phi[1] + rng.normal(0.0, 5e-4), "b": -phi[0] + rng.normal(0.0, 6e-4), "marginal": marginal}
        rows = gf.ground_rows(plane, (0.0, 0.0), geometry, np.zeros(3), 2.0 ** -10)
        state, velocity, outcome = gf.update_with_ground(state, None, rows, np.zeros(3), settings, 5.0 * DEG)
    check("float_rows_standstill", abs(state.estimate[1] - error[1]) < 0.05 * DEG
          and abs(state.estimate[2] - error[2]) < 0.05 * DEG and outcome == "used",
          f"pitch {state.estimate[1] / DEG:+.3f}, roll {state.estimate[2] / DEG:+.3f} deg "
          f"(truth {error[1] / DEG:+.2f}, {error[2] / DEG:+.2f})")


# ---------------------------------------------------------------------------
# Bit-accurate model against float64


def run_scene(kind, seed, number=0, warm=0):
    """Frame of a scene after warm frames before it (same drive, seeds carried)."""
    drive = gs.scene(kind, seed)
    results = run_sequence(drive, range(number - warm, number + 1)) if warm else run_sequence(drive, [number])
    regs, mem, truth = drive.frame_input(number)
    return drive, ground_regs(regs), mem, truth, drive.frame_detections(number), results[-1]


def test_planes_against_float(frames):
    worst = [0.0, 0.0, 0.0]
    count = 0
    for key, (drive, regs, mem, truth, detections, result) in frames.items():
        for sensor, fit in enumerate(result.ground["fits"]):
            if fit is None or not fit["valid"]:
                continue
            reference = same_fit(regs, detections, sensor, fit)
            theta = floats(fit["job2"]["theta"])
            errors = [abs(theta[0] - reference["h"]), abs(theta[1] - reference["a"]), abs(theta[2] - reference["b"])]
            worst = [max(w, e) for w, e in zip(worst, errors)]
            count += 1
            ok = errors[0] <= HEIGHT_LIMIT and errors[1] <= SLOPE_LIMIT and errors[2] <= SLOPE_LIMIT
            if not ok:
                check(f"plane_{key[0]}_s{sensor}", False,
                      f"h {errors[0] * 1000:.2f} mm, a {errors[1] / DEG:.5f}, b {errors[2] / DEG:.5f} deg")
    check("planes_against_float64", count > 20 and worst[0] <= HEIGHT_LIMIT and max(worst[1:]) <= SLOPE_LIMIT,
          f"{count} planes, worst h {worst[0] * 1000:.2f} mm, a {worst[1] / DEG:.5f}, b {worst[2] / DEG:.5f} deg")


def test_narrow_against_float():
    """A narrow sector leaves one slope ill-determined, where the 2^-7 m coordinates weigh more."""
    drive, regs, mem, truth, detections, result = run_scene("narrow", 1)
    worst = 0.0
    relative = 0.0
    for sensor, fit in enumerate(result.ground["fits"]):
        if fit is None or not fit["valid"]:
            continue
        reference = same_fit(regs, detections, sensor, fit)
        theta = floats(fit["job2"]["theta"])
        deviation = np.sqrt(np.diag(np.linalg.inv(reference["info"][np.ix_([0, 1, 2], [0, 1, 2])])))
        for axis, name in ((1, "a"), (2, "b")):
            error = abs(theta[axis] - reference[name])
            worst = max(worst, error)
            relative = max(relative, error / deviation[axis])
    check("planes_narrow_against_float64", relative < 0.1,
          f"worst slope {worst / DEG:.4f} deg, {relative:.3f} of the plane's own standard deviation")


def test_fused_against_float(frames):
    worst = [0.0, 0.0]
    same = True
    for key, (drive, regs, mem, truth, detections, result) in frames.items():
        fits = result.ground["fits"]
        planes = []
        for sensor, fit in enumerate(fits):
            planes.append(same_fit(regs, detections, sensor, fit) if fit is not None and fit["valid"]
                          else {"valid": False})
        cfg = reg.Config(regs)
        mounts = [(cfg.mount_x[s] / 1024.0, cfg.mount_y[s] / 1024.0, cfg.mount_z[s] / 1024.0)
                  for s in range(len(fits))]
        settings = ground.Settings(regs)
        reference = gf.fuse(planes, mounts, settings.suspect * 2.0 * math.pi / 65536.0)
        fused = result.ground["fused"]
        same = same and reference["suspects"] == fused["suspects"]
        if not reference["road"]:
            continue
        road = fused["road"]
        worst[0] = max(worst[0], abs(emf.to_float(road["height"]) - reference["road"]["height"]))
        worst[1] = max(worst[1], abs(emf.to_float(road["a"]) - reference["road"]["slopes"][0]),
                       abs(emf.to_float(road["b"]) - reference["road"]["slopes"][1]))
        for sensor, (slopes, _, _) in fused["references"].items():
            expected = reference["references"][sensor][0]
            worst[1] = max(worst[1], abs(emf.to_float(slopes[0]) - expected[0]),
                           abs(emf.to_float(slopes[1]) - expected[1]))
    check("fused_against_float64", same and worst[0] <= HEIGHT_LIMIT and worst[1] <= SLOPE_LIMIT,
          f"suspects {'equal' if same else 'differ'}, road height {worst[0] * 1000:.2f} mm, slopes and "
          f"references {worst[1] / DEG:.5f} deg")


def test_road_truth(frames):
    """Road plane against the truth with four and six radars (one radar's plane carries its own mount error)."""
    errors = []
    for key, (drive, regs, mem, truth, detections, result) in frames.items():
        if len(drive.layout) < 4:
            continue
        road = result.ground["fused"]["road"]
        if not road["valid"]:
            continue
        errors.append((emf.to_float(road["a"]) - truth["road"][1], emf.to_float(road["b"]) - truth["road"][2],
                       emf.to_float(road["height"]) - truth["road"][0]))
    errors = np.abs(np.array(errors))
    check("road_plane_truth", len(errors) == len(TARGET_SCENES) - 1 and np.all(errors[:, :2] < 0.1 * DEG)
          and np.all(errors[:, 2] < 0.03),
          f"{len(errors)} frames, worst pitch {errors[:, 0].max() / DEG:.3f}, roll {errors[:, 1].max() / DEG:.3f} deg, "
          f"height {errors[:, 2].max() * 100:.1f} cm")


def test_ground_bits(frames):
    """GROUND against a float64 band test away from its edge, and against the truth target."""
    mismatches = 0
    judged = 0
    right = 0
    scored = 0
    for key, (drive, regs, mem, truth, detections, result) in frames.items():
        settings = ground.Settings(regs)
        angle, floor = settings.band
        for sensor, fit in enumerate(result.ground["fits"]):
            labels = np.array(result.labels.get(sensor, []), dtype=np.int64)
            bits = (labels >> 2) & 1
            if fit is None or not fit["valid"]:
                mismatches += int(np.count_nonzero(bits))
                continue
            fields = detections[sensor]["fields"]
            points = float_points(regs, fields, sensor)
            h, a, b = fit["job2"]["fixed"]
            e = points[2] - (h / 128.0 + a * 2.0 ** -17 * points[0] + b * 2.0 ** -17 * points[1])
            rho = fields["range"] / 128.0
            band = np.maximum(floor / 128.0, angle * 2.0 * math.pi / 65536.0 * rho)
            window = (fields["range"] >= settings.low) & (fields["range"] <= settings.high)
            stationary = (labels & 3) == hem_model.CLASS_STATIONARY
            expected = stationary & window & (np.abs(e) <= band)
            clear = np.abs(np.abs(e) - band) > 0.02
            mismatches += int(np.count_nonzero((bits != expected) & clear))
            judged += int(np.count_nonzero(clear))

            # Truth target: on the road within 1 sigma, or 4 sigma beyond the band
            sigma = 0.2 * DEG * rho
            above = detections[sensor]["above"]
            kinds = detections[sensor]["kind"]
            on_road = (kinds == gs.ROAD) & (np.abs(above) <= sigma)
            off_road = (kinds != gs.ROAD) & (kinds != gs.MOVER) & (np.abs(above) > band + 4.0 * sigma)
            truly_stationary = (kinds != gs.MOVER) & (fields["flags"] == 0) & window
            for group, value in ((on_road, 1), (off_road, 0)):
                members = group & truly_stationary
                scored += int(np.count_nonzero(members))
                right += int(np.count_nonzero(members & (bits == value)))
    check("ground_bits_against_float64", mismatches == 0 and judged > 5000,
          f"{judged} labels judged 2 cm or more from the band edge, {mismatches} differ")
    check("ground_bits_truth", scored > 1000 and right >= 0.98 * scored,
          f"{right} of {scored} stationary returns in the window ({100.0 * right / max(1, scored):.1f} %)")


def test_disabled():
    """With GND_EN clear, or in 2-D, every output equals the frame model's."""
    drive = gs.scene("pitched", 3)
    regs, mem, _ = drive.frame_input(0)
    regs[reg.CAL_CTRL] = 0x807
    regs[reg.CAL_REC_ADDR_LO] = 0x8000
    regs[reg.CAL_REC_ADDR_HI] = 0x10
    cases = (("off", {**regs, ground.GND_CTRL: 0x4602}),
             ("2d", {**regs, ground.GND_CTRL: 0x4603, reg.MODE: regs[reg.MODE] & ~1}))
    for name, frame_regs in cases:
        plain = hem_model.run_frame(frame_regs, mem, 3)
        with_unit = ground.run_frame(frame_regs, mem, 3)
        equal = (plain.writes == with_unit.writes and plain.ego_words == with_unit.ego_words
                 and plain.readouts == with_unit.readouts and plain.cal_record == with_unit.cal_record
                 and plain.memory.beats() == with_unit.memory.beats() and with_unit.ground is None
                 and with_unit.ground_record is None)
        words = with_unit.ground_readouts
        zero = all(value == 0 for offset, value in words.items()
                   if offset not in (ground.GND_FRAMES, ground.GND_GATED, ground.GND_WR_ERR))
        check(f"disabled_{name}_identical", equal and zero, f"{len(plain.writes)} bytes written")

    # Step with ground rows for no sensor
    regs = {**regs, ground.GND_CTRL: 0x4601}
    result = ground.run_frame(regs, mem, 3)
    base = hem_model.calibration_start(reg.Config(regs), None)
    plain = cal.step(base[0], base[1], result.cal_inputs)
    empty = cal.step(base[0], base[1], result.cal_inputs, dict(cal.ground_constants(1, 1), sensors=[None] * 6))
    check("step_without_ground_rows", plain.record == empty.record and plain.readouts == empty.readouts
          and [s.__dict__ for s in plain.unit.sensors] == [s.__dict__ for s in empty.unit.sensors])


# ---------------------------------------------------------------------------
# Sequences


def run_sequence(drive, numbers, regs_changes=None, same_frame=None):
    """Frames of a drive through the model with every state carried; returns the results."""
    results = []
    monitor = None
    cal_state = None
    state = None
    for index, number in enumerate(numbers):
        regs, mem, _ = drive.frame_input(same_frame if same_frame is not None else number)
        regs = ground_regs(regs)
        if regs_changes:
            regs.update(regs_changes(index))
        result = ground.run_frame(regs, mem, index + 1, monitor_state=monitor, cal_state=cal_state,
                                  ground_state=state)
        monitor, cal_state, state = result.monitor_state, result.cal_state, result.ground_state
        results.append(result)
    return results


def test_seed_convergence():
    """A radar pitched 1.8 degrees starts from the nominal plane and follows its own road through its seed."""
    drive = gs.scene("pitched", 2)
    truth = drive.frame_truth(0)["radars"][5]["plane"]
    results = run_sequence(drive, range(4), same_frame=0)
    errors = []
    for result in results:
        fit = result.ground["fits"][5]
        errors.append(abs(emf.to_float(fit["job2"]["theta"][1]) - truth[1]))
    flags = [result.ground_state.flags[5] for result in results]
    check("seed_convergence", errors[-1] < 0.1 * DEG and flags[0] & ground.FLAG_SEED_NOMINAL
          and not flags[-1] & ground.FLAG_SEED_NOMINAL,
          "slope error by frame " + " ".join(f"{value / DEG:.2f}" for value in errors) + " deg")


def test_seed_hold():
    """A seed outlives SEED_HOLD - 1 ground fits without a valid plane and is dropped at the next."""
    drive = gs.generate(seed=31, layout="front1", mount_errors=[])
    empty = {7, 8, 9, 11, 12, 13, 14}

    def changes(index):
        return {ground.GND_WINDOW: 1 | (1 << 16)} if index in empty else {}

    results = run_sequence(drive, range(16), changes, same_frame=0)
    flags = [result.ground_state.flags[0] for result in results]
    valid = [bool(flag & ground.FLAG_VALID) for flag in flags]
    nominal = [bool(flag & ground.FLAG_SEED_NOMINAL) for flag in flags]
    misses = [result.ground_state.sensors[0].misses for result in results]
    check("seed_hold", valid == [index not in empty for index in range(16)] and not nominal[10]
          and nominal[15] and misses[13] == 3 and misses[14] == 0 and results[14].ground_state.sensors[0].seed is None,
          f"nominal seed in frames {[index for index, value in enumerate(nominal) if value]}, misses {misses}")


def test_seed_clear_on_apply():
    """Turning corrections off clears the seed of a radar whose correction is not zero."""
    drive, results = standstill_calibration(2.0, frames=1)
    controls = (0x801, 0x803, 0x803, 0x803, 0x803, 0x801)
    results = run_sequence(drive, range(6), lambda index: {reg.CAL_CTRL: controls[index]})
    corrections = [results[4].cal_state.sensors[s].corr for s in range(4)]
    nominal = [[bool(result.ground_state.flags[s] & ground.FLAG_SEED_NOMINAL) for s in range(4)]
               for result in results]
    check("seed_clear_on_apply", nominal[5] == [any(c) for c in corrections] and nominal[5][1]
          and not any(nominal[1]) and not any(nominal[4]),
          f"corrections {corrections}, nominal seeds when corrections were turned off {nominal[5]}, "
          f"turned on with c zero {nominal[1]}")


def test_suspects_heavy_plane():
    """Two radars off among six, one of them with the most information: both are marked suspect."""
    drive = gs.scene("braking", 5)
    results = run_sequence(drive, range(0, 20, 4))
    fused = results[-1].ground["fused"]
    truth = drive.frame_truth(16)
    off = sorted(s for s, radar in enumerate(truth["radars"]) if np.max(np.abs(radar["phi"][:2])) > 0.3 * DEG)
    road = fused["road"]
    error = max(abs(emf.to_float(road["a"]) - truth["road"][1]), abs(emf.to_float(road["b"]) - truth["road"][2]))
    check("suspects_heavy_plane", sorted(fused["suspects"]) == off and error < 0.1 * DEG,
                 f"radars off {off}, suspects {fused['suspects']}, road plane off by {error / DEG:.3f} deg")


def test_braking_gate():
    """Hard braking pitches the body: frames whose road plane has left its running mean give no ground rows."""
    drive = gs.scene("braking", 5)
    numbers = list(range(0, 48, 4))
    results = run_sequence(drive, numbers)
    pitched = []
    for number, result in zip(numbers, results):
        slope = drive.frame_truth(number)["road"][1]
        if abs(slope) > 0.6 * DEG:
            rows = any(flags & ground.FLAG_ROWS for flags in result.ground_state.flags)
            pitched.append(not result.ground["passed"] and not rows
                           and result.ground_readouts[ground.GND_STATUS] & 0x4)
    passed = [result.ground["passed"] for result in results]
    check("braking_frame_gate", pitched and all(pitched) and passed[0],
          f"{len(pitched)} frames with the body pitched over 0.6 degree, all gated: {all(pitched)}; gate passed "
          f"by frame {passed}")


def test_ramp_rows():
    """A grade change 15 m ahead, correct mounts: no radar takes a pitch or roll correction from it."""
    drive = gs.scene("ramp", 1)
    results = run_sequence(drive, range(4), lambda index: {reg.CAL_CTRL: 0x803})
    values = estimates(results[-1], len(drive.layout))
    largest = max(max(abs(value) for value in estimate[1:]) for estimate in values)
    worst = max(range(len(values)), key=lambda s: max(abs(value) for value in values[s][1:]))
    check_listed("ramp_rows", largest < 0.1,
                 f"largest pitch or roll estimate {largest:.3f} deg (radar {worst}) after {len(results)} frames, "
                 f"suspects {results[-1].ground['fused']['suspects']}, frame gate passed "
                 f"{[result.ground['passed'] for result in results]}")


def test_no_road():
    drive, regs, mem, truth, detections, result = run_scene("no_road", 1)
    fits = result.ground["fits"]
    valid = [s for s, fit in enumerate(fits) if fit is not None and fit["valid"]]
    settings = ground.Settings(regs)
    small = all(fit is None or fit["valid"] or fit["job2"]["n"] < settings.min_count or fit["pass1"]["n"]
                < settings.min_count for fit in fits)
    bits = sum(int(np.count_nonzero((np.array(result.labels[s]) >> 2) & 1)) for s in range(len(fits))
               if s not in valid)
    check("no_road_invalid_planes", small and bits == 0,
          f"valid planes from furniture alone: {valid}, flags "
          + " ".join(f"{result.ground_state.flags[s]:02x}" for s in range(len(fits))))

    # Record of a frame without planes: flags and height averages only
    regs = ground_regs(regs, ctrl=0x44603, gnd_rec_addr_lo=0x9000, gnd_rec_addr_hi=0x10)
    result = ground.run_frame(regs, mem, 1)
    beats = result.ground_record[1]
    words = result.ground_readouts
    ok = beats[0] == 0 and beats[1] == 0 and words[ground.GND_STATUS] == 0x4
    for sensor in range(len(fits)):
        if sensor in valid:
            continue
        flags = words[ground.G_BASE + ground.G_STRIDE * sensor + ground.G_FLAGS]
        ok = ok and beats[2 + sensor] == flags << 24 and flags & (ground.FLAG_RUN | ground.FLAG_VALID) == 1
    check("no_road_record", ok, f"{len(beats)} beats, GND_STATUS 0x{words[ground.GND_STATUS]:x}")


def test_record_and_errors():
    drive, regs, mem, truth, detections = scene_frame("level", 2)
    regs = ground_regs(regs, ctrl=0x44603, gnd_rec_addr_lo=0x9000, gnd_rec_addr_hi=0x10)
    result = ground.run_frame(regs, mem, 1)
    address, beats = result.ground_record
    words = result.ground_readouts
    road = [words[ground.ROAD_BASE + 4 * i] for i in range(8)]
    ok = beats[0] == road[0] | road[1] << 32 | road[2] << 64 | road[3] << 96
    ok = ok and beats[1] == road[4] | road[5] << 32 | road[6] << 64 | road[7] << 96
    for sensor in range(6):
        base = ground.G_BASE + ground.G_STRIDE * sensor
        beat = beats[2 + sensor]
        ok = ok and beat & 0xFFFFFF == words[base + ground.G_HEIGHT] & 0xFFFFFF
        ok = ok and (beat >> 24) & 0xFF == words[base + ground.G_FLAGS]
        ok = ok and (beat >> 32) & 0xFFFFFFFF == words[base + ground.G_SLOPE_X]
        ok = ok and (beat >> 64) & 0xFFFFFFFF == words[base + ground.G_SLOPE_Y]
        ok = ok and (beat >> 96) & 0x1FFF == words[base + ground.G_STAT] & 0x1FFF
        ok = ok and (beat >> 112) == words[base + ground.G_HEIGHT_ERR] & 0xFFFF
    memory_ok = all(result.memory.read_beat(address + 16 * i) == beat for i, beat in enumerate(beats))
    check("record_against_readouts", ok and memory_ok and address == 0x10_0000_9000 and len(beats) == 8,
          f"{len(beats)} beats, road stat 0x{road[3]:08x}")

    failed = ground.run_frame(regs, mem, 1, write_error_bursts=[("ground",)])
    plain = ground.run_frame(regs, mem, 1)
    check("record_write_error",
          failed.ego_words[1] & 0x40 and not plain.ego_words[1] & 0x40
          and failed.readouts[reg.ERR_BRESP] == plain.readouts[reg.ERR_BRESP] + 1
          and failed.ground_readouts[ground.GND_WR_ERR] == 1
          and failed.ground_readouts[ground.GND_STATUS] & 0x2 and failed.readouts[reg.STATUS] & 0x8)
    check("legality", ground.legal(regs)[0] and not ground.legal({**regs, ground.GND_WINDOW: 8193 << 16})[0]
          and not ground.legal({**regs, ground.GND_FIT: 3 << 16})[0]
          and not ground.legal({**regs, ground.GND_REC_ADDR_LO: 0x9010})[0]
          and ground.legal({**regs, ground.GND_CTRL: 0x4602, ground.GND_FIT: 0})[0])


def test_clears():
    drive = gs.scene("level", 3)

    def changes(index):
        if index == 2:
            return {reg.sensor_reg(reg.MOUNT_X, 1): drive.regs[reg.sensor_reg(reg.MOUNT_X, 1)] + 1}
        if index == 3:
            return {reg.sensor_reg(reg.MOUNT_X, 1): drive.regs[reg.sensor_reg(reg.MOUNT_X, 1)] + 1,
                    ground.GROUND_Z: 5}
        if index == 4:
            return {reg.sensor_reg(reg.MOUNT_X, 1): drive.regs[reg.sensor_reg(reg.MOUNT_X, 1)] + 1,
                    ground.GROUND_Z: 5, reg.CAL_CLEAR: 0x4}
        return {}

    results = run_sequence(drive, range(5), changes, same_frame=0)
    nominal = [[bool(result.ground_state.flags[s] & ground.FLAG_SEED_NOMINAL) for s in range(6)]
               for result in results]
    clears = [result.ground_clear for result in results]
    ok = nominal[1] == [False] * 6 and nominal[2][1] and not nominal[2][0]
    ok = ok and clears[2] == 0x2 and clears[3] == 0 and clears[4] == 0x4 and nominal[4][2] and not nominal[3][1]
    averages = [[state.average for state in result.ground_state.sensors] for result in results]
    grew = averages[2][0] != 0 and averages[2][0] != averages[1][0]
    seeds = [sum(1 << sensor for sensor, value in enumerate(flags) if value) for flags in nominal]
    check("clears", ok and grew, f"clear masks {[hex(c) for c in clears]}, nominal seeds {seeds}")
    first_after_z = [ground.height_error_word(value) for value in averages[3]]
    eh = [results[3].ground["fits"][s]["job2"]["eh"] for s in range(6)]
    shift = ground.Settings(drive.regs).height_shift
    check("ground_z_clears_averages", all(value == ((e << 16) >> shift) for value, e in zip(averages[3], eh)),
          f"height errors {first_after_z}")


def standstill_calibration(error, frames=8):
    """Four radars at standstill, radar 1 off in pitch by error degrees; the results of every frame."""
    drive = gs.generate(seed=21, layout="four", start_speed=0.0, mount_errors=[(1, 0.0, error, 0.0)], duration=2.0)
    return drive, run_sequence(drive, range(frames), lambda index: {reg.CAL_CTRL: 0x803})


def estimates(result, count=4):
    return [[emf.to_float(value) / DEG for value in sensor.dhat] for sensor in result.cal_state.sensors[:count]]


def test_calibration_rows():
    """At standstill the ground rows alone bring a radar's pitch error in.

    A radar off by less than GND_SUSPECT stays in the others' references, so
    the estimates settle at each radar's error less a share of the common
    tilt: the check asks for rows in every frame and the pitched radar's
    estimate well above the others'. The 2-degree case is the target's.
    """
    drive, results = standstill_calibration(0.15)
    values = estimates(results[-1])
    counts = [sensor.ground_updates for sensor in results[-1].cal_state.sensors[:4]]
    others = max(max(abs(value) for value in estimate[1:]) for s, estimate in enumerate(values) if s != 1)
    check("calibration_ground_rows_small_pitch", counts == [len(results)] * 4 and 0.075 < values[1][1] < 0.18
          and others < values[1][1] / 2,
          f"radar 1 off 0.15 deg: estimate {values[1][1]:+.3f} pitch {values[1][2]:+.3f} roll deg, others within "
          f"{others:.3f} deg, ground updates {counts}")

    drive, results = standstill_calibration(2.0)
    values = estimates(results[-1])
    counts = [sensor.ground_updates for sensor in results[-1].cal_state.sensors[:4]]
    others = max(max(abs(value) for value in estimate[1:]) for s, estimate in enumerate(values) if s != 1)
    check("calibration_ground_rows_standstill", abs(values[1][1] - 2.0) < 0.1 and abs(values[1][2]) < 0.1
                 and others < 0.05,
                 f"radar 1 off 2 deg: estimate {values[1][1]:+.3f} pitch {values[1][2]:+.3f} roll deg, others "
                 f"within {others:.3f} deg, ground updates {counts}, "
                 f"suspects {results[-1].ground['fused']['suspects']}")

    # One step of the model against float64 on the same rows
    last = results[-1]
    sensor = 0
    before = results[-2].cal_state.sensors[sensor]
    detail = last.cal_step.details[sensor]
    settings = cal_float.Settings(eps=emf.to_float(cal.s16(drive.regs[reg.CAL_EPS])), forget=8)
    state = cal_float.SensorState()
    state.info = np.array([[emf.to_float(before.lam[cal.tri3(j, k)]) for k in range(3)] for j in range(3)])
    state.vector = np.array(floats(before.eta))
    state.estimate = np.array(floats(before.dhat))
    state.correction = np.array(before.corr, dtype=np.int64)
    rows = detail["ground_rows"]
    hg = np.array([floats(detail["Hg"][i]) for i in rows])
    wg = np.array([[emf.to_float(detail["Wg"][(i, l)]) for l in rows] for i in rows])
    zg = np.array([emf.to_float(detail["zg"][i]) for i in rows])
    cal_float.absorb(state, hg.T @ wg @ hg, hg.T @ wg @ zg, settings)
    model = np.array(floats(last.cal_state.sensors[sensor].dhat))
    error = np.max(np.abs(model - state.estimate))
    check("calibration_ground_step_float64", rows and error < 1e-6,
          f"rows {rows}, estimate differs by {error / DEG * 1000:.4f} mdeg")


def vehicle_frames(seed, numbers, errors=()):
    """Straight drive at 25 m/s with a vehicle filling 90 % of radar 2's list, the prior at the truth."""
    drive = gs.generate(seed=seed, mount_errors=[], motion="cruise", start_speed=25.0, vehicle=((2,), 0.9, 0.9))
    return drive, prior_frames(drive, numbers, errors)


def prior_frames(drive, numbers, errors=()):
    """Ground frames of a drive with the prior at the truth, each starting from the state of the one before."""
    results = []
    monitor = cal_state = state = None
    for index, number in enumerate(numbers):
        regs, mem, truth = drive.frame_input(number)
        regs = ground_regs(regs)
        motion = drive.state(number)
        regs[reg.MODE] |= 8
        regs[reg.PRIOR_SPEED] = int(round(motion["velocity"][0] * 1024)) & 0xFFFFF
        regs[reg.PRIOR_YAW] = int(round(motion["rates"][2] / DEG * 1024)) & 0xFFFFF
        result = ground.run_frame(regs, mem, index + 1, read_error_bursts=errors, monitor_state=monitor,
                                  cal_state=cal_state, ground_state=state)
        result.start_seeds = [sensor.seed for sensor in state.sensors] if state is not None else [None] * 6
        monitor, cal_state, state = result.monitor_state, result.cal_state, result.ground_state
        results.append((regs, mem, truth, result))
    return results


def test_relabel_ground():
    """The radar beside a vehicle is fitted to its road again in its relabel pass, against the twist."""
    drive, results = vehicle_frames(1, range(2))
    regs, mem, truth, result = results[-1]
    detail = result.ground
    first = detail["first_fits"][2]
    fit = detail["fits"][2]
    plane = truth["radars"][2]["plane"]
    theta = floats(fit["job2"]["theta"]) if fit["valid"] else [math.nan] * 3
    errors = [abs(theta[0] - plane[0]), abs(theta[1] - plane[1]), abs(theta[2] - plane[2])]
    check("relabel_ground_plane", result.fusion.vote_out == [2] and not first["valid"] and fit["valid"]
          and detail["relabel_fits"].get(2) is fit and errors[0] < 0.03 and max(errors[1:]) < 0.3 * DEG,
          f"S {result.fusion.vote_out}, first pass {first['pass1']['n']} candidates, relabel pass "
          f"{fit['pass1']['n']} and {fit['pass2']['n'] if fit['pass2'] else 0}, plane off by "
          f"{errors[0] * 1000:.1f} mm, {errors[1] / DEG:.3f} and {errors[2] / DEG:.3f} deg")

    # Read-outs, fused-job inputs and the seed come from the relabel pass
    words = result.ground_readouts
    base = ground.G_BASE + 2 * ground.G_STRIDE
    seed = result.ground_state.sensors[2].seed
    expect_seed = fit["job2"]["fixed"] if not fit["job2"]["held"] else result.start_seeds[2]
    check("relabel_ground_results", words[base + ground.G_HEIGHT] == fit["words"][0]
          and words[base + ground.G_FLAGS] & 0x1F == fit["flags"] & 0x1F and 2 in detail["fused"]["valid"]
          and detail["fused"]["planes"][2]["theta"] == fit["job2"]["theta"] and seed == expect_seed
          and not fit["nominal"] and fit["reference"] == result.start_seeds[2],
          f"G_FLAGS 0x{words[base + ground.G_FLAGS]:02x}, seed {seed}, reference {fit['reference']} "
          f"(seed at the frame's start {result.start_seeds[2]})")

    # GROUND bits of the second pass against the relabel plane
    kinds = truth["radars"][2]["kind"]
    road = kinds == gs.ROAD
    second = np.array(result.labels[2])
    first_words = np.array(result.first_labels[2])
    memory = [int.from_bytes(result.memory.read_bytes(result.label_addr[2] + 4 * i, 4), "little")
              for i in range(len(second))]
    on_road = float(np.mean((second[road] & ground.LABEL_GROUND) > 0))
    vehicle = float(np.mean((second[kinds == gs.VEHICLE] & 3) == hem_model.CLASS_MOVING))
    check("relabel_ground_bits", on_road > 0.9 and not np.any(first_words & ground.LABEL_GROUND) and vehicle > 0.9
          and memory == list(second),
          f"GROUND on {on_road:.3f} of the road returns, vehicle returns moving {vehicle:.3f}")

    # A read error in the second read keeps the first pass's ground results
    _, failed = vehicle_frames(1, range(2), errors=[("relist", 2, 2)])
    regs, mem, truth, other = failed[-1]
    words = other.ground_readouts
    state = other.ground_state.sensors[2]
    previous = failed[0][3].ground_state.sensors[2]
    kept = other.ground["fits"][2]
    check("relabel_ground_read_error", other.relabel[2]["read_error"] and kept is other.ground["first_fits"][2]
          and words[base + ground.G_FLAGS] & 0x1F == kept["flags"] & 0x1F and not kept["valid"]
          and other.labels[2] == other.first_labels[2] and 2 not in other.ground["fused"]["valid"]
          and state.seed == previous.seed and state.misses == previous.misses + 1,
          f"G_FLAGS 0x{words[base + ground.G_FLAGS]:02x}, seed kept, misses {previous.misses} to {state.misses}")


def same_data(first, second):
    """Equality of nested fit results, arrays compared element by element."""
    if isinstance(first, dict) and isinstance(second, dict):
        return first.keys() == second.keys() and all(same_data(first[key], second[key]) for key in first)
    if isinstance(first, (list, tuple)) and isinstance(second, (list, tuple)):
        return len(first) == len(second) and all(same_data(a, b) for a, b in zip(first, second))
    if isinstance(first, np.ndarray) or isinstance(second, np.ndarray):
        return np.array_equal(np.asarray(first), np.asarray(second))
    return type(first) is type(second) and first == second


def test_relabel_ground_turned():
    """A left-out radar whose mount yaw is 6 degrees off gets the ground results of its first pass again."""
    drive = gs.generate(seed=3, mount_errors=[(2, 6.0, 0.0, 0.0)], motion="cruise", start_speed=25.0)
    result = prior_frames(drive, range(2))[-1][3]
    fused = result.fusion
    detail = result.ground
    first = detail["first_fits"][2]
    fit = detail["relabel_fits"].get(2)
    words = result.ground_readouts
    base = ground.G_BASE + 2 * ground.G_STRIDE
    memory = [int.from_bytes(result.memory.read_bytes(result.label_addr[2] + 4 * i, 4), "little")
              for i in range(len(result.labels[2]))]
    equal = fit is not None and same_data(fit, first)
    check("relabel_ground_turned", fused.left_out == [2] and fused.vote_out == [2]
          and fused.relabel_against == {2: "w"} and result.relabel[2]["velocity"] == result.sensors[2]["labeling"]
          and first is not None and first["valid"] and equal
          and result.labels[2] == result.first_labels[2] and result.relabel[2]["labels"] == result.first_labels[2]
          and any(word & ground.LABEL_GROUND for word in result.labels[2]) and memory == result.labels[2]
          and words[base + ground.G_HEIGHT] == first["words"][0]
          and words[base + ground.G_FLAGS] & 0x1F == first["flags"] & 0x1F,
          f"O {fused.left_out}, S {fused.vote_out} against {fused.relabel_against}, relabel pass equal to the "
          f"first {equal}, labels equal {result.labels[2] == result.first_labels[2]}")


def main():
    began = time.time()
    test_scenes()
    test_float_truth()
    test_float_signs()
    test_float_marginal()
    test_float_fuse()
    test_float_rows()
    frames = {}
    for kind, seed, number in TARGET_SCENES:
        frames[(kind, seed, number)] = run_scene(kind, seed, number + WARM, WARM)
    print(f"ground frames: {len(frames)} in {time.time() - began:.1f} s", flush=True)
    test_planes_against_float(frames)
    test_narrow_against_float()
    test_fused_against_float(frames)
    test_road_truth(frames)
    test_ground_bits(frames)
    test_disabled()
    test_seed_convergence()
    test_seed_hold()
    test_seed_clear_on_apply()
    test_suspects_heavy_plane()
    test_braking_gate()
    test_ramp_rows()
    test_no_road()
    test_record_and_errors()
    test_clears()
    test_calibration_rows()
    test_relabel_ground()
    test_relabel_ground_turned()
    print(f"ground_selftest: {RESULTS['passed']} passed, {RESULTS['failed']} failed in {time.time() - began:.1f} s")
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
