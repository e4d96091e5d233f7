#!/usr/bin/env python3
"""Hypothesis controller scenarios with expected results from the specification."""

import argparse
import math
import random
from pathlib import Path

NREQ_MAX = 65535
FLAG_DEGENERATE = 1 << 0
FLAG_PRIOR_REJECTED = 1 << 1
FLAG_LOW_CONSENSUS = 1 << 2
FLAG_SENSOR_MISSING = 1 << 3
FLAG_READ_ERROR = 1 << 5
FLAG_FALLBACK_2D = 1 << 7


def nreq(m, ratio):
    """Sets required for an early stop, in float64."""
    if ratio == 0:
        return NREQ_MAX
    p = (ratio / 64.0) ** m
    if p >= 1.0:
        return 1
    return min(max(math.ceil(math.log(0.01) / math.log(1.0 - p)), 1), NREQ_MAX)


def better(a, b):
    """Candidate a = (cost, inliers, index) beats b."""
    if b is None:
        return True
    if a[0] != b[0]:
        return a[0] < b[0]
    if a[1] != b[1]:
        return a[1] > b[1]
    return a[2] < b[2]


def fit(cfg, sensor):
    """Batches, trackers, early stop and end-of-fit decisions for one sensor."""
    stream = sensor["stream"]
    accepted = sensor["accepted"]
    m = 3 if cfg["mode_3d"] and sensor["el"] >= cfg["el_min"] else 2
    scored = 0
    sets = 0
    best_all = None
    best_env = None
    stopping = False
    while True:
        members = stream[scored:scored + min(4, cfg["budget"] - scored)]
        if not members:
            break
        for offset, hyp in enumerate(members):
            candidate = (hyp["cost"], hyp["inliers"], scored + offset)
            if better(candidate, best_all):
                best_all = candidate
            if not hyp["tag"] and better(candidate, best_env):
                best_env = candidate
            sets += hyp["first"]
        scored += len(members)
        if stopping or scored >= cfg["budget"] or scored >= len(stream):
            break
        if cfg["early_stop"] and accepted > 0:
            tracker = best_env if cfg["prior_valid"] else best_all
            count = tracker[1] if tracker else 0
            if sets >= nreq(m, (64 * count) // accepted):
                stopping = True

    flags = 0
    if sensor["az"] < cfg["az_min"]:
        flags |= FLAG_DEGENERATE
    if cfg["mode_3d"] and sensor["el"] < cfg["el_min"]:
        flags |= FLAG_DEGENERATE | FLAG_FALLBACK_2D
    rejected = cfg["prior_valid"] and best_env is not None and \
        256 * best_env[1] < cfg["prior_reject"] * accepted
    winner = best_env if cfg["prior_valid"] and not rejected else best_all
    low = winner is None or winner[1] < cfg["min_inliers"] or 256 * winner[1] < cfg["low_cons"] * accepted
    confirmed = cfg["prior_valid"] and not rejected and best_all is not None and not stream[best_all[2]]["tag"]
    if rejected:
        flags |= FLAG_PRIOR_REJECTED
    if low:
        flags |= FLAG_LOW_CONSENSUS
    winner_vel = stream[winner[2]]["vel"] if winner else (0, 0, 0)
    best_vel = stream[best_all[2]]["vel"] if best_all else (0, 0, 0)
    return {
        "flags": flags, "inliers": winner[1] if winner else 0, "accepted": accepted,
        "hyps": scored, "sets": sets, "vel": winner_vel, "low": low, "rejected": rejected,
        "confirmed": confirmed, "best": (int(best_all is not None), best_vel),
        "az": sensor["az"], "el": sensor["el"], "m": m,
    }


def refine(rng, cfg, sensor, res):
    """Refiner answer and the labeling velocity of the Labeling velocity rule."""
    run = not res["low"]
    ref_flags = rng.choice((0, 0, FLAG_DEGENERATE, FLAG_LOW_CONSENSUS, FLAG_DEGENERATE | FLAG_LOW_CONSENSUS)) \
        if run else 0
    ref_vel = (rng.randrange(-(1 << 19), 1 << 19), rng.randrange(-(1 << 19), 1 << 19),
               rng.randrange(-(1 << 19), 1 << 19) if res["m"] == 3 else 0) if run else (0, 0, 0)
    if run and not ref_flags & FLAG_LOW_CONSENSUS:
        lab = (1, ref_vel)
    elif cfg["prior_valid"] and not res["rejected"]:
        lab = (1, sensor["vp"])
    else:
        lab = (0, (0, 0, 0))
    fallback = sensor["vp"][:2] + (0,) if cfg["prior_valid"] else (0, 0, 0)
    return run, ref_flags, ref_vel, lab, fallback


def relabel_passes(rng, cfg, sensors):
    """Vote of fusion and the relabel halves that follow it, in ascending sensor order."""
    usable = [sensor for sensor in sensors if sensor["fail"] == 0]
    left_out = []
    if len(usable) > 1 and rng.random() < 0.6:
        left_out = sorted(rng.sample(usable, rng.randint(1, len(usable) - 1)), key=lambda item: item["sensor"])
    velocities = [(0, 0, 0)] * 6
    lines = []
    mask = 0
    for sensor in left_out:
        index = sensor["sensor"]
        mask |= 1 << index
        velocities[index] = tuple(rng.randrange(0, 1 << 20) for _ in range(3))
        fail = 2 if rng.random() < 0.2 else 0
        az, el = (sensor["az"], sensor["el"]) if fail == 0 else (rng.randint(0, 63), rng.randint(0, 63))
        mode_3d = int(bool(cfg["mode_3d"]) and el >= cfg["el_min"])
        lines.append(f"R {index} {sensor['count']:x} {fail} {az} {el} {sensor['addr']:x} {mode_3d} "
                     f"{int(fail != 0)} {vel_text(velocities[index])}")
    vote = f"V {mask:x} " + " ".join(vel_text(velocity) for velocity in velocities)
    return vote, lines


def vel_text(vel):
    return " ".join(f"{c & 0xFFFFF:x}" for c in vel)


def make_stream(rng, cfg, accepted, vp, length):
    """Hypotheses as the solver sends them: the prior, then sets of one or more trials."""
    stream = []
    cost_pool = [rng.randrange(0, 1 << 20) for _ in range(3)] + [rng.randrange(0, 1 << 47)]
    if cfg["prior_valid"]:
        stream.append({"tag": 0, "first": 1})
    while len(stream) < length:
        trials = rng.choice((1, 1, 1, 3, 5))
        for trial in range(trials):
            if len(stream) >= length:
                break
            stream.append({"tag": int(cfg["prior_valid"] and rng.random() < 0.3), "first": int(trial == 0)})
    high = rng.random() < 0.6
    for index, hyp in enumerate(stream):
        hyp["vel"] = (index + 1, rng.randrange(-(1 << 19), 1 << 19), rng.randrange(-(1 << 19), 1 << 19))
        if index == 0 and cfg["prior_valid"]:
            hyp["vel"] = vp
        hyp["cost"] = rng.choice(cost_pool) if rng.random() < 0.5 else rng.randrange(0, 1 << 48)
        if accepted == 0:
            hyp["inliers"] = 0
        elif high:
            hyp["inliers"] = rng.choice((accepted, accepted - accepted // 16, rng.randint(0, accepted)))
        else:
            hyp["inliers"] = rng.choice((rng.randint(0, accepted), 3, accepted // 2))
        hyp["inliers"] = max(0, min(accepted, hyp["inliers"]))
        if high and rng.random() < 0.8:
            hyp["cost"] = (accepted - hyp["inliers"]) * 1000 + rng.choice(cost_pool[:3]) % 4
    return stream


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    options = dict(arg[1:].split("=", 1) for arg in args.plusargs if "=" in arg)
    seed = int(options.get("seed", "1"))
    frames = int(options.get("frames", "24"))
    stop_heavy = options.get("profile") == "stop"
    rng = random.Random(seed)
    vote_rng = random.Random(seed * 7919 + 1)

    lines = []
    sensors_total = 0
    relabels_total = 0
    for frame in range(frames):
        cfg = {
            "mode_3d": rng.random() < 0.4,
            "early_stop": rng.random() < 0.6,
            "prior_valid": rng.random() < 0.5,
            "budget": rng.choice((1, 2, 3, 4, 5, rng.randint(6, 40), rng.randint(6, 40), 256)),
            "prior_reject": rng.choice((0, 77, 200, 255)),
            "low_cons": rng.choice((0, 32, 77, 255)),
            "min_inliers": rng.randint(3, 12),
            "az_min": rng.randint(0, 10),
            "el_min": rng.randint(0, 6),
        }
        if stop_heavy:
            cfg["early_stop"] = True
            cfg["budget"] = rng.randint(9, 64)
        lines.append("F " + " ".join(str(int(cfg[key])) for key in (
            "mode_3d", "early_stop", "prior_valid", "budget", "prior_reject", "low_cons",
            "min_inliers", "az_min", "el_min")))
        frame_sensors = []
        for sensor_index in range(rng.randint(1, 6)):
            count = rng.choice((0, rng.randint(1, 40), rng.randint(1, 4096)))
            accepted = rng.randint(0, count) if rng.random() < 0.3 else count - count // 10
            fail = rng.choice((0, 0, 0, 0, 0, 1, 2))
            vp = (rng.randrange(-(1 << 19), 1 << 19), rng.randrange(-(1 << 19), 1 << 19), 0)
            length = rng.choice((0, 1, 3, 4, 5, 8, cfg["budget"], cfg["budget"] + 3, rng.randint(0, 300),
                                 rng.randint(cfg["budget"], cfg["budget"] + 300)))
            if stop_heavy:
                count = rng.randint(50, 4096)
                accepted = count - rng.randint(0, 40)
                length = rng.randint(cfg["budget"], cfg["budget"] + 100)
            length = max(length, 1 if cfg["prior_valid"] else 0)
            sensor = {
                "sensor": sensor_index, "count": count, "accepted": accepted, "fail": fail,
                "az": rng.randint(0, 63), "el": rng.randint(0, 63), "vp": vp,
                "addr": rng.randrange(0, 1 << 36) << 4,
            }
            if rng.random() < 0.3:
                sensor["el"] = rng.randint(0, 3)
                sensor["az"] = rng.randint(0, 8)
            sensor["stream"] = make_stream(rng, cfg, accepted, vp, length) if fail == 0 else []
            lines.append(f"S {sensor_index} {count:x} {accepted:x} {fail} {sensor['az']} {sensor['el']} "
                         f"{sensor['addr']:x} {len(sensor['stream'])} {vel_text(vp)}")
            for hyp in sensor["stream"]:
                lines.append(f"{vel_text(hyp['vel'])} {hyp['tag']} {hyp['first']} {hyp['cost']:x} {hyp['inliers']:x}")
            if fail:
                flags = FLAG_SENSOR_MISSING | FLAG_LOW_CONSENSUS | (FLAG_READ_ERROR if fail == 2 else 0)
                lines.append("Y 0 0 " + " ".join(["0"] * 6) + " 0 0 0 " + " ".join(["0"] * 3))
                lines.append(f"X {flags:x} " + " ".join(["0"] * 13) + " 1 0")
            else:
                res = fit(cfg, sensor)
                run, ref_flags, ref_vel, lab, fallback = refine(rng, cfg, sensor, res)
                lines.append(f"Y {int(run)} {ref_flags:x} {vel_text(ref_vel)} {vel_text(fallback)} "
                             f"{int(bool(res['rejected']))} {int(bool(res['confirmed']))} "
                             f"{res['best'][0]} {vel_text(res['best'][1])}")
                lines.append(f"X {res['flags'] | ref_flags:x} {res['inliers']:x} {res['accepted']:x} {res['hyps']:x} "
                             f"{res['sets']:x} {vel_text(res['vel'])} {lab[0]} {vel_text(lab[1])} "
                             f"{res['az']} {res['el']} 0 {res['m'] == 3:d}")
            frame_sensors.append(sensor)
            sensors_total += 1
        vote, relabels = relabel_passes(vote_rng, cfg, frame_sensors)
        lines.append(vote)
        lines.extend(relabels)
        relabels_total += len(relabels)
        lines.append("N")
    lines.append("E")
    Path(args.out, "hypctl_vectors.txt").write_text("\n".join(lines) + "\n")
    print(f"hypctl_prep: seed {seed}, {frames} frames, {sensors_total} sensors, {relabels_total} relabel passes")


if __name__ == "__main__":
    main()
