#!/usr/bin/env python3
"""Frames and expected results of the calibration model for the calibration engine test."""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "rtl" / "include"))
sys.path.insert(0, str(ROOT))

import gen_cal_program as gen  # noqa: E402
import gen_ground_program as ground_gen  # noqa: E402
from dv.model import cal, emf, ground  # noqa: E402


def packed(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def beyond(state, detail, settings):
    """Axes of an update whose estimate lies beyond LIMIT by more than four standard deviations."""
    bound = emf.fmul(emf.fl(settings["limit"], 0), cal.RAD)
    axes = 0
    for j in range(gen.AXES):
        if not (state.observed >> j) & 1:
            continue
        size = cal.magnitude(state.dhat[j])
        excess = emf.fsub(size, bound)
        if emf.gt(size, bound) and emf.gt(emf.fmul(excess, excess),
                                          emf.fmul(cal.SIXTEEN, detail["data_variance"][j])):
            axes |= 1 << j
    return axes


def frame_lines(clear, frame, result, settings, with_ground=False):
    """Text of one frame: inputs, expected results and the state after the step."""
    lines = [" ".join(f"{value:x}" for value in (
        clear, frame["sensor_count"], frame["fit3d"], frame["apply"], frame["forget"], frame["sigma"],
        frame["gate"], frame["eps"], frame["var_thr"], frame["alat"], frame["min_speed"], frame["limit"],
        frame["prior_valid"], frame["prior_speed"], frame["prior_yaw"]))]
    for s in range(gen.SENSORS):
        lines.append(" ".join(f"{value:x}" for value in (
            frame["usable"][s], packed(frame["vel"][s], 20), packed(frame["info"][s], 41),
            packed(frame["pred"][s], 41), frame["kind"][s], frame["vert"][s], packed(frame["geom"][s], 20),
            packed(frame["corr"][s], 16))))
    details = {detail["sensor"]: detail for detail in result.details}
    expected = gen.expected_results(result, frame)
    lines.append(f"{len(expected):x}")
    for want in expected:
        s = want["sensor"]
        state = result.unit.sensors[s]
        axes = beyond(state, details[s], settings) if want["updated"] else 0
        fields = [s, want["updated"], want["gated"], want["prior_ref"], want["alat_refused"], want["observed"], axes,
                  packed(want["target"], 16)]
        if with_ground:
            flags = state.flags()
            fields += [flags >> 8 & 1, flags >> 9 & 1]
        lines.append(" ".join(f"{value:x}" for value in fields))
    for s in range(gen.SENSORS):
        state = result.unit.sensors[s]
        lines.append(" ".join(f"{emf.pack(value):x}" for value in state.lam + state.eta + state.dhat))
    return lines


class RowSequence(gen.Sequence):
    """Random drive whose steps take the ground rows that the fused job left."""

    rows = [None] * gen.SENSORS
    gsigma = 0
    ggate = 0

    def model_step(self, setup, inputs):
        limits = self.cal.ground_constants(self.gsigma, self.ggate)
        return self.cal.step(self.unit, setup, inputs, dict(limits, sensors=self.rows))


def job_line(kind, sensor, count, enough, held, sums, planes, held_all):
    return "P " + " ".join(f"{value:x}" for value in (kind, sensor, count, enough, held, packed(sums, 48), planes,
                                                        held_all))


def pass_expect(job, held_in):
    """Expected results of a pass job: valid, plane, held, words."""
    if not job["valid"]:
        return f"{0:x} {0:x} {held_in:x} {0:x} {0:x} {0:x} {0:x} {0:x}"
    plane = packed(job["fixed"], 18)
    held = (job["held"] >> 1) & 3
    words = 0
    if "words" in job:
        words = packed([job["words"][0], job["words"][1], job["words"][2], job["words"][4]], 32) | \
            ((job["eh"] & 0xFFFF) << 128)
    return " ".join(f"{value:x}" for value in (1, plane, held, words, 0, 0, 0, 0))


def tally(outcomes, name):
    outcomes[name] = outcomes.get(name, 0) + 1


def ground_frame_lines(rng, sequence, setting, full, planes_wanted=None):
    """Pass jobs of every sensor, the fused job and the step with its ground rows.

    planes_wanted, when given, is the number of sensors whose pass 1 has enough entries.
    """
    lines = []
    planes = {}
    held_all = 0
    outcomes = {}
    for sensor in range(gen.SENSORS):
        job = ground_gen.pass_case(rng, setting, sensor, True, 0)
        if full:
            job["count"] = 600
            job["sums"] = ground_gen.random_sums(rng, 600, "plane")
        if planes_wanted is not None:
            job["count"] = 600 if sensor < planes_wanted else 2
            job["sums"] = ground_gen.random_sums(rng, job["count"], "plane")
        count, sums = job["count"], job["sums"]
        enough = int(count >= setting["min_count"])
        first = ground.plane_job(sums, count, setting["min_count"], 0, False)
        lines += [job_line(0, sensor, count, enough, 0, sums, 0, 0), pass_expect(first, 0)]
        if not first["valid"]:
            tally(outcomes, "count below minimum")
            continue
        if first["held"]:
            tally(outcomes, "pass 1 failed slope pivot")
        if rng.randrange(5) == 0:
            sums = ground_gen.random_sums(rng, count, rng.choice(("line", "point", "plane")))
        held_in = first["held"]
        final = ground.plane_job(sums, count, setting["min_count"], held_in, True, setting["mount"][sensor][2],
                                 setting["ground_z"], setting["noise"])
        lines += [job_line(1, sensor, count, enough, held_in >> 1, sums, 0, 0), pass_expect(final, held_in >> 1)]
        if held_in:
            tally(outcomes, "pass 2 held slopes in")
        if final["valid"] and final["held"] & ~held_in:
            tally(outcomes, "pass 2 failed slope pivot")
        tally(outcomes, "held slope" if final["held"] else "plane")
        planes[sensor] = final
        held_all |= ((final["held"] >> 1) & 3) << (2 * sensor)

    # Fused job
    mask = sum(1 << s for s in planes)
    fused = ground_gen.model_fused(ground, planes, setting["mount"], setting["suspect"])
    lines.append(job_line(2, 0, 0, 1, 0, [0] * 10, mask, held_all))
    suspects = sum(1 << s for s in fused["suspects"])
    road = ground.road_words(fused)
    refs = sum(1 << s for s, reference in fused["references"].items() if reference[1])
    rows_mask = 0
    for s, row in fused["rows"].items():
        for index in row["rows"]:
            rows_mask |= 1 << (2 * s + index)
    lines.append(" ".join(f"{value:x}" for value in (int(fused["road"]["valid"]), 0, 0, 0, packed(road, 32),
                                                      suspects, refs, rows_mask)))
    tally(outcomes, f"fused {len(planes)} planes, {len(fused['suspects'])} suspects")
    if not planes:
        tally(outcomes, "fused without a valid plane")
    if fused["suspects"]:
        tally(outcomes, "fused with a suspect")
    if planes and len(fused["rows"]) < len(planes):
        tally(outcomes, "fused with a plane without a reference")

    # Step with the rows of a frame that passes the gate
    passed = full or rng.randrange(4) != 0
    sequence.rows = [None] * gen.SENSORS
    step_rows = 0
    if passed:
        for s, row in fused["rows"].items():
            if row["rows"]:
                sequence.rows[s] = {"rows": row["rows"], "zg": row["zg"], "wg": row["wg"]}
        step_rows = rows_mask
    sequence.gsigma = rng.choice((0x00F60001, 0x00F60001, 0x00FA0003, 0x00F00001))
    sequence.ggate = rng.choice((0x38E, 0x38E, 0x40, 0x2000))
    clear, frame, result = sequence.next()
    lines.append(f"G {sequence.gsigma:x} {sequence.ggate:x} {step_rows:x}")
    lines += frame_lines(clear, frame, result, sequence.settings, with_ground=True)
    for detail in result.details:
        name = detail.get("ground_outcome")
        if name:
            outcomes["ground rows " + name] = outcomes.get("ground rows " + name, 0) + 1
    return lines, outcomes


def ground_drive(rng, frames, full, directed=False):
    """A drive of ground frames; a directed drive starts with frames of no, one and two planes."""
    setting = ground_gen.random_setting(rng)
    sequence = RowSequence(rng, emf, cal, full)
    mount = packed([value for triple in setting["mount"] for value in triple], 16)
    lines = ["DG", " ".join(f"{value:x}" for value in (setting["noise"], setting["suspect"],
                                                      setting["ground_z"] & 0xFFFF, mount))]
    outcomes = {}
    for frame in range(frames):
        wanted = (0, 1, 2)[frame] if directed and frame < 3 else None
        more, counts = ground_frame_lines(rng, sequence, setting, full, wanted)
        lines += more
        for name, value in counts.items():
            outcomes[name] = outcomes.get(name, 0) + value
    return lines, outcomes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    values = dict(arg[1:].split("=", 1) for arg in args.plusargs if arg.startswith("+") and "=" in arg)
    seed = int(values.get("seed", "1"))
    drives = int(values.get("drives", "10"))
    frames = int(values.get("frames", "12"))
    full = "+budget" in args.plusargs
    with_ground = "+ground" in args.plusargs
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    print(f"cal_engine_vectors: seed {seed}, {drives} drives of {frames} frames"
          f"{', every sensor updated in 3-D' if full else ''}", flush=True)

    # Drives with the unit reset between them
    rng = random.Random(seed)
    lines = []
    outcomes = {}
    for drive in range(drives if with_ground else 0):
        more, counts = ground_drive(rng, frames, full, directed=drive == 0 and not full)
        lines += more
        for name, value in counts.items():
            outcomes[name] = outcomes.get(name, 0) + value
    for _ in range(0 if with_ground else drives):
        sequence = gen.Sequence(rng, emf, cal, full)
        lines.append("D")
        for _ in range(frames):
            clear, frame, result = sequence.next()
            lines.append("F")
            lines += frame_lines(clear, frame, result, sequence.settings)
            for detail in result.details:
                outcomes[detail["outcome"]] = outcomes.get(detail["outcome"], 0) + 1
    required = ("count below minimum", "pass 1 failed slope pivot", "pass 2 held slopes in", "fused with a suspect",
                "fused without a valid plane", "fused with a plane without a reference", "ground rows updated",
                "ground rows gated")
    missing = [name for name in required if with_ground and not full and not outcomes.get(name)]
    if missing:
        raise SystemExit("cal_engine_vectors: the drives miss the cases: " + ", ".join(missing))
    lines.append("E")
    (out / "frames.txt").write_text("\n".join(lines) + "\n")
    print("cal_engine_vectors: sensor steps " + ", ".join(f"{name} {count}" for name, count in sorted(outcomes.items())))


if __name__ == "__main__":
    main()
