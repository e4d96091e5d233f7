#!/usr/bin/env python3
# Twist filter drive stimulus

import argparse
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import drive, kf, kf_accuracy  # noqa: E402

SETTING_ORDER = ("en", "out_en", "reject_max", "frame_time", "rec_addr", "tick", "gap", "timeout", "gate",
                 "q_acc", "q_att", "q_abias", "q_gbias", "r_gyro", "r_vz", "p0_vel", "p0_att", "p0_abias",
                 "p0_gbias", "att_init")


def drive_lines(events):
    """Lines of drive.txt, one event a line."""
    lines = []
    for event in events:
        kind = event["kind"]
        if kind == "imu":
            lines.append(f"I {event['beat']:032x}")
        elif kind == "start":
            regs = dict(kf.RESET)
            regs.update(event["regs"])
            lines.append("S " + " ".join(f"{regs[name] & ((1 << 40) - 1):010x}" for name in SETTING_ORDER))
        elif kind == "fus_done":
            words = drive.measurement_words(event["meas"])
            fields = [words["held"], words["failed"], words["status"]] + words["twist"] + words["cov"]
            line = "F " + " ".join(f"{value & 0xFFFFFFFF:08x}" for value in fields)
            line += " " + " ".join(f"{value:011x}" for value in words["info"] + words["infovec"])
            lines.append(line)
        elif kind == "ego_done":
            lines.append("E")
        else:
            raise ValueError(f"the drive player has no event '{kind}'")
    return lines


def expect_lines(result):
    """Lines of expect.txt: record count, counters, then each record's address and words."""
    lines = [str(len(result.records)), " ".join(str(value) for value in result.counters)]
    for address, words in result.records:
        lines.append(f"{address:010x} " + " ".join(f"{word:08x}" for word in words))
    return lines


def write_drive(folder, options):
    """Write the stimulus and the model's records of one drive into folder; returns the model result."""
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    scene = drive.Drive(options)
    events = scene.events(kf.default_settings())
    result = kf.run(events)
    (folder / "drive.txt").write_text("\n".join(drive_lines(events)) + "\n")
    (folder / "expect.txt").write_text("\n".join(expect_lines(result)) + "\n")
    return result


def select(name, short):
    """Options of drive name ("float" or "truth_<n>") of the figure run."""
    float_options, truth_list = kf_accuracy.drive_set(short)
    if name == "float":
        return float_options
    if name.startswith("truth_"):
        return truth_list[int(name.split("_", 1)[1])]
    raise ValueError(f"unknown drive '{name}'")


def main():
    parser = argparse.ArgumentParser(description="Stimulus and model records of a generated drive")
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    settings = {"drive": "float", "short": "1"}
    for item in args.plusargs:
        key, _, value = item.lstrip("+").partition("=")
        settings[key] = value

    began = time.time()
    options = select(settings["drive"], settings["short"] != "0")
    result = write_drive(args.out, options)
    counters = " ".join(f"{name}={value}" for name, value in zip(kf.COUNTER_NAMES, result.counters) if value)
    print(f"kf_drive: drive {settings['drive']}, {options.duration:g} s, seed {options.seed}, "
          f"{len(result.records)} records, {counters}, model {time.time() - began:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
