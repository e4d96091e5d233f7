#!/usr/bin/env python3
"""Ground plane top-level test preparation."""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import prep_cal  # noqa: E402
import prep_frame  # noqa: E402
from model import cal, ground, hem_model, scenes  # noqa: E402
from model import ground_scenes as gs  # noqa: E402
from model import registers as reg  # noqa: E402

# Ground record slots, clear of the drives' memory, of the second bank and of the calibration records
GND_BASE = 0x20_0000_0000
GND_SLOTS = 16
GND_ON = 0x3
STATUS_BUSY = 0x1
FRAME_FLAG_WRITE_ERROR = 0x40
IRQ_ALL = prep_cal.IRQ_ALL
# Largest distance of a truck radar's plane height from the true road, in m, and its fewest GROUND road returns
TRUCK_HEIGHT_LIMIT = 0.05
TRUCK_ROAD_MIN = 20
SENSORS = reg.MAX_SENSORS

CONFIG = (ground.GND_CTRL, ground.GND_REC_ADDR_LO, ground.GND_REC_ADDR_HI, ground.GROUND_Z, ground.GND_WINDOW,
          ground.GND_GATE1, ground.GND_GATE2, ground.GND_BAND, ground.GND_FIT, ground.GND_NOISE, ground.GND_STRAY,
          ground.GND_SUSPECT, ground.GND_SIGMA, ground.GND_FRAME_GATE, ground.GND_CAL_GATE)
CONFIG_NAMES = ("GND_CTRL", "GND_REC_ADDR_LO", "GND_REC_ADDR_HI", "GROUND_Z", "GND_WINDOW", "GND_GATE1",
                "GND_GATE2", "GND_BAND", "GND_FIT", "GND_NOISE", "GND_STRAY", "GND_SUSPECT", "GND_SIGMA",
                "GND_FRAME_GATE", "GND_CAL_GATE")
# Reset values of the interface specification and the implemented bits of each field table
RESET = {
    ground.GND_CTRL: 0x00044600, ground.GND_REC_ADDR_LO: 0, ground.GND_REC_ADDR_HI: 0, ground.GROUND_Z: 0,
    ground.GND_WINDOW: 0x14000280, ground.GND_GATE1: 0x002600B6, ground.GND_GATE2: 0x0013005B,
    ground.GND_BAND: 0x0013005B, ground.GND_FIT: 0x0014000D, ground.GND_NOISE: 0x00000004,
    ground.GND_STRAY: 0x00260222, ground.GND_SUSPECT: 0x00000024, ground.GND_SIGMA: 0x00F60001,
    ground.GND_FRAME_GATE: 0x0000005B, ground.GND_CAL_GATE: 0x0000038E,
}
IMPLEMENTED = {
    ground.GND_CTRL: 0x000FFF03, ground.GND_REC_ADDR_LO: 0xFFFFFFFF, ground.GND_REC_ADDR_HI: 0xFF,
    ground.GROUND_Z: 0xFFFF, ground.GND_WINDOW: 0xFFFFFFFF, ground.GND_GATE1: 0xFFFF0FFF,
    ground.GND_GATE2: 0xFFFF0FFF, ground.GND_BAND: 0xFFFF0FFF, ground.GND_FIT: 0x1FFF3FFF,
    ground.GND_NOISE: 0xFFFF, ground.GND_STRAY: 0xFFFF0FFF, ground.GND_SUSPECT: 0xFFF,
    ground.GND_SIGMA: 0xFFFFFF, ground.GND_FRAME_GATE: 0xFFF, ground.GND_CAL_GATE: 0xFFFF,
}
COUNTERS = (ground.GND_FRAMES, ground.GND_GATED, ground.GND_WR_ERR)
UNMAPPED = (0x6FC, 0x7A0, 0x9E8, 0x9FC)

NAMES = dict(zip(CONFIG, CONFIG_NAMES))
NAMES.update({ground.GND_STATUS: "GND_STATUS", ground.GND_FRAMES: "GND_FRAMES", ground.GND_GATED: "GND_GATED",
              ground.GND_WR_ERR: "GND_WR_ERR"})
for _sensor in range(SENSORS):
    for _index, _name in enumerate(("G_HEIGHT", "G_SLOPE_X", "G_SLOPE_Y", "G_STAT", "G_FLAGS", "G_VAR",
                                    "G_HEIGHT_ERR", "G_CAL")):
        NAMES[ground.G_BASE + ground.G_STRIDE * _sensor + 4 * _index] = f"{_name}.s{_sensor}"
for _index, _name in enumerate(ground.ROAD_WORDS):
    NAMES[ground.ROAD_BASE + 4 * _index] = _name
READ_ONLY = sorted(offset for offset in NAMES if offset >= ground.G_BASE or offset == ground.GND_STATUS)

FLOW_KEYS = ("flow", "seed", "kind", "layout", "frames", "first", "every", "bus", "buses", "cal", "gnd", "mode", "expect",
             "regs", "sensor", "at", "wall", "road_range", "speed", "errors", "latency", "prior") + prep_cal.LATENCY_KEYS


def require(condition, text):
    """Stop when a scene does not exercise what its test claims."""
    if not condition:
        raise SystemExit(f"prep_ground: the scene does not exercise the case: {text}")


def register_name(offset):
    return NAMES.get(offset) or reg.register_name(offset)


# ---------------------------------------------------------------------------
# Model with the ground state since reset


class Model(prep_cal.Model):
    """The frame model with the ground unit, its state carried from frame to frame."""

    def reset(self):
        super().reset()
        self.ground = None
        self.ground_error = False

    def frame(self, regs, mem, read_errors=(), write_errors=(), record_error=False):
        began = time.time()
        self.number += 1
        write_errors = tuple(write_errors)
        if record_error:
            write_errors += (("cal", 0, 0),)
        if self.ground_error:
            write_errors += (("ground",),)
        result = ground.run_frame(regs, mem, frame_number=self.number, read_error_bursts=read_errors,
                                  write_error_bursts=write_errors, monitor_state=self.monitor, cal_state=self.cal,
                                  ground_state=self.ground)
        self.monitor = result.monitor_state
        self.cal = result.cal_state
        self.ground = result.ground_state
        marked = sum(1 for words in result.labels.values() for word in words if word & ground.LABEL_GROUND)
        stat = result.ground_readouts[ground.ROAD_BASE + 12]
        print(f"model frame {self.number}: ground {'on' if result.ground is not None else 'off'}, flags "
              f"{[hex(flag) for flag in result.ground_state.flags]}, ROAD_STAT 0x{stat:08x}, {marked} GROUND "
              f"labels, {time.time() - began:.1f} s", flush=True)
        if result.cal_step is not None:
            for sensor in range(len(result.sensors)):
                words = prep_cal.cal_words(result, sensor)
                print(f"  cal sensor {sensor}: corr {prep_cal.cal_corr(result, sensor)} flags 0x{words[4]:03x} "
                      f"G_CAL 0x{result.ground_readouts[ground.G_BASE + ground.G_STRIDE * sensor + ground.G_CAL]:08x}",
                      flush=True)
        return result


# ---------------------------------------------------------------------------
# Drives over a road


class Drive(prep_cal.Drive):
    """Frames of a generated road scene, every few frames, in two alternating memory banks."""

    def __init__(self, options, count=None, **extra):
        kind = options.get("kind", "level")
        seed = int(options.get("seed", "1"))
        self.every = int(options.get("every", "1"))
        self.first = int(options.get("first", "0"))
        frames = max(count or 0, int(options.get("frames", "3")))
        overrides = {"duration": (self.first + self.every * frames + 1) / gs.FRAME_RATE}
        if "layout" in options:
            overrides["layout"] = options["layout"]
        if "road_range" in options:
            low, high = options["road_range"].split(":")
            overrides["road_range"] = (float(low), float(high))
        if "speed" in options:
            overrides["start_speed"] = float(options["speed"])
        if "errors" in options:
            overrides["mount_errors"] = [tuple(float(part) if index else int(part) for index, part in
                                               enumerate(item.split(":"))) for item in options["errors"].split(",")
                                         if item]
        overrides.update(extra)
        self.drive = gs.scene(kind, seed, **overrides)
        self.sensors = len(self.drive.layout)
        self.kind = kind
        print(f"prep_ground: scene {kind} seed {seed}, {self.sensors} radars, errors {self.drive.errors}",
              flush=True)

    def number(self, index):
        return self.first + self.every * index

    def frame(self, index):
        regs, mem, _ = self.drive.frame_input(self.number(index))
        if index % 2:
            regs, mem = prep_cal.relocate(regs, mem, prep_cal.BANK_OFFSET)
        return regs, mem

    def prior(self, index):
        """PRIOR_VALID with the frame's true speed and yaw rate as the odometry prior."""
        state = self.drive.state(self.number(index))
        return {reg.PRIOR_SPEED: int(round(state["velocity"][0] * 1024)) & 0xFFFFF,
                reg.PRIOR_YAW: int(round(state["rates"][2] / gs.DEG * 1024)) & 0xFFFFF}

    def describe(self, index):
        state = self.drive.state(self.number(index))
        return f"{self.kind} frame {self.number(index)} at {state['time']:.2f} s, speed {state['speed']:.1f} m/s, " \
               f"body pitch {state['pitch'] / gs.DEG:.2f} deg roll {state['roll'] / gs.DEG:.2f} deg"


class TruckDrive(Drive):
    """A road drive in which a vehicle alongside fills most of one radar's list, with the truth of its records."""

    def __init__(self, options, count=None):
        self.truck = int(options.get("sensor", "3"))
        vehicle = ((self.truck,), float(options.get("vehicle_fraction", "0.9")),
                   float(options.get("vehicle_ratio", "0.9")))
        super().__init__(options, count, vehicle=vehicle)
        self.truths = {}

    def frame(self, index):
        number = self.number(index)
        drive = self.drive
        radar = drive.frame_detections(number)[self.truck]
        offsets = radar["points"] - drive.positions[self.truck][:, None]
        stationary = -(radar["velocity"] @ (offsets / np.linalg.norm(offsets, axis=0)))
        measured = radar["fields"]["doppler"] * scenes.DOPPLER_LSB
        records = [{"kind": gs.KIND_NAMES[kind], "distance": float(distance), "gated": bool(flags & 1)}
                   for kind, distance, flags in zip(radar["kind"], measured - stationary, radar["fields"]["flags"])]
        vehicles = sum(1 for record in records if record["kind"] == "vehicle")
        print(f"prep_ground: sensor {self.truck} lists {len(records)} returns, {vehicles} of them on the vehicle",
              flush=True)
        self.truths[index] = {"records": records, "plane": drive.frame_truth(number)["radars"][self.truck]["plane"]}
        return super().frame(index)


def truck_checks(drive, index, result):
    """The vote, the labels and the ground results of the truck radar against the truth of its frame."""
    sensor = drive.truck
    truth = drive.truths[index]
    out = (result.ego_words[7] >> 24) & 0x3F
    print(f"prep_ground: TWIST_STATUS 0x{result.ego_words[7]:08x}, sensor {sensor} flags "
          f"0x{result.sensors[sensor]['flags']:02x}", flush=True)
    require(out == 1 << sensor, f"the relabel set is 0x{out:02x}, not sensor {sensor} alone")

    # Classes against the true stationary curve, as prep_frame.label_truth judges them
    sigma = drive.drive.options.noise
    right = judged = 0
    for record, word in zip(truth["records"], result.labels[sensor]):
        klass = word & 3
        if record["gated"] or klass == hem_model.CLASS_GATED:
            continue
        if abs(record["distance"]) <= sigma:
            judged += 1
            right += klass == hem_model.CLASS_STATIONARY
        elif abs(record["distance"]) > 4.0 * sigma:
            judged += 1
            right += klass in (hem_model.CLASS_MOVING, hem_model.CLASS_AMBIGUOUS)
    print(f"prep_ground: {right} of {judged} judged labels of sensor {sensor} right", flush=True)
    require(judged and right >= prep_frame.LABEL_TRUTH_SHARE * judged,
            f"{right} of {judged} judged labels of sensor {sensor} are right")

    # Ground results from the road returns
    marked = [record["kind"] for record, word in zip(truth["records"], result.labels[sensor])
              if word & ground.LABEL_GROUND]
    road = marked.count("road")
    vehicle = marked.count("vehicle")
    print(f"prep_ground: {len(marked)} GROUND labels on sensor {sensor}, {road} of them on road returns and "
          f"{vehicle} on vehicle returns", flush=True)
    require(road >= TRUCK_ROAD_MIN and not vehicle,
            f"sensor {sensor} marks {road} road returns and {vehicle} vehicle returns GROUND")
    flags = ground_flags(result, sensor)
    height = result.ground_readouts[ground.G_BASE + ground.G_STRIDE * sensor + ground.G_HEIGHT] & 0xFFFFFF
    height = (height - (1 << 24) if height & 0x800000 else height) / 65536.0
    print(f"prep_ground: sensor {sensor} G_FLAGS 0x{flags:02x}, plane height {height:.4f} m, truth "
          f"{truth['plane'][0]:.4f} m", flush=True)
    require(flags & ground.FLAG_VALID and abs(height - truth["plane"][0]) <= TRUCK_HEIGHT_LIMIT,
            f"sensor {sensor} has no valid plane within {TRUCK_HEIGHT_LIMIT} m of the road")


def register_changes(text):
    """'OFFSET:VALUE,...' in hexadecimal to a register dict."""
    changes = {}
    for item in filter(None, (text or "").split(",")):
        offset, value = item.split(":")
        changes[int(offset, 16)] = int(value, 16)
    return changes


# ---------------------------------------------------------------------------
# Bench


class Bench(prep_cal.Bench):
    """Script lines and model frames of a ground test: records, labels, read-outs and ground read-outs."""

    def __init__(self, out, options):
        super().__init__(out, options)
        self.model = Model()
        self.slot = 0

    def read(self, offset, value, mask=0xFFFFFFFF):
        self.add(f"read {offset:03x} {value & 0xFFFFFFFF:08x} {mask:08x} {register_name(offset)}")

    def reset_values(self):
        super().reset_values()
        self.ground_reset_values()

    def ground_reset_values(self):
        for offset in CONFIG:
            self.read(offset, RESET[offset])
        for offset in sorted(ground.new_unit().readouts()):
            self.read(offset, 0)

    def ground_settings(self, gnd_ctrl, changes=None):
        """Ground registers of a frame: reset values, GND_CTRL bits 1:0, a record slot and changes."""
        values = dict(RESET)
        values[ground.GND_CTRL] = (RESET[ground.GND_CTRL] & ~0x3) | gnd_ctrl
        addr = GND_BASE + 0x100 * (self.slot % GND_SLOTS)
        self.slot += 1
        values[ground.GND_REC_ADDR_LO] = addr & 0xFFFFFFFF
        values[ground.GND_REC_ADDR_HI] = addr >> 32
        values.update(changes or {})
        return values

    def run(self, regs, mem, note, read_errors=(), record_error=False, ground_error=False):
        legal, reason = ground.legal(regs)
        require(legal, f"ground settings refused: {reason}")
        self.model.ground_error = ground_error
        result = super().run(regs, mem, note, read_errors, record_error)
        self.model.ground_error = False
        result.ground_error = ground_error and result.ground_record is not None
        if result.ground_record is not None:
            addr, beats = result.ground_record
            result.bursts.insert(len(result.bursts) - 1, ("W", addr, len(beats)))
            for index, beat in enumerate(beats):
                for byte in range(hem_model.BEAT_BYTES):
                    result.writes[addr + hem_model.BEAT_BYTES * index + byte] = (beat >> (8 * byte)) & 0xFF
        return result

    def start(self, result):
        if result.ground_error:
            self.add(f"werr {result.ground_record[0]:x}")
        super().start(result)

    def check(self, result, previous=(), irq=None):
        super().check(result, previous, irq)
        for offset, value in sorted(result.ground_readouts.items()):
            self.read(offset, value)


def frame_regs(bench, drive, index, options, gnd_ctrl=GND_ON, cal_ctrl=False, changes=None):
    """Registers and memory of a drive frame with the test's ground and calibration settings."""
    regs, mem = drive.frame(index)
    ctrl = sequence_of(options, "cal", index + 1, "none")[index] if cal_ctrl is False else cal_ctrl
    if ctrl is not None:
        regs.update(bench.cal_settings(ctrl))
    regs.update(bench.ground_settings(gnd_ctrl, register_changes(options.get("regs"))))
    if options.get("mode") == "2d":
        regs[reg.MODE] &= ~0x1
    if options.get("prior") == "1":
        regs[reg.MODE] |= 0x8
        regs.update(drive.prior(index))
    regs.update(changes or {})
    return regs, mem


def ground_flags(result, sensor):
    return result.ground_readouts[ground.G_BASE + ground.G_STRIDE * sensor + ground.G_FLAGS]


def road_stat(result):
    return result.ground_readouts[ground.ROAD_BASE + 12]


def marked(result):
    return sum(1 for words in result.labels.values() for word in words if word & ground.LABEL_GROUND)


def expect(options, results, drive=None):
    """Properties of the scene that the test is named after, checked on the model's results.

    ground       every frame is a ground frame with GROUND labels and a valid road plane
    no_ground    no frame is a ground frame: no GROUND label, no record, zero ground read-outs
    rows:S       sensor S has ground rows in the calibration step of some frame (CAL_FLAGS bit 8 or 9)
    suspect:S    sensor S is marked suspect in some frame
    invalid      no sensor has a valid final plane in any frame
    held         some final plane holds a slope
    gated        some frame fails the frame gate, and its step has no ground rows
    rejects      some ground rows are rejected at GND_CAL_GATE (G_CAL bits 31:16)
    vel_gated:S  in every frame sensor S has its velocity rows rejected at CAL_GATE and is updated by its
                 ground rows, so CAL_UPDATES and CAL_REJECTS both rise by one
    seeded:S     sensor S has a valid plane from its own seed (SEED_NOMINAL clear) in the last frame
    seed_clear   some sensor returns to the nominal plane after a START that changes whether corrections apply
    vx:T         the fused vx of every frame lies within T m/s of the true forward velocity
    """
    for item in filter(None, options.get("expect", "").split(",")):
        parts = item.split(":")
        if parts[0] == "ground":
            require(all(result.ground is not None and marked(result) and road_stat(result) & ground.ROAD_VALID
                        for result in results), "a frame without ground labels or road plane")
        elif parts[0] == "no_ground":
            require(all(result.ground is None and not marked(result) and result.ground_record is None
                        for result in results), "a ground frame")
        elif parts[0] == "rows":
            sensor = int(parts[1])
            flags = [prep_cal.cal_flags(result, sensor) for result in results if result.cal_step is not None]
            print(f"prep_ground: calibration flags of sensor {sensor}: {[hex(flag) for flag in flags]}", flush=True)
            require(any(flag & (cal.FLAG_GND_UPDATED | cal.FLAG_GND_GATED) for flag in flags),
                    f"sensor {sensor} had no ground rows")
        elif parts[0] == "suspect":
            sensor = int(parts[1])
            require(any(ground_flags(result, sensor) & ground.FLAG_SUSPECT for result in results),
                    f"sensor {sensor} was never suspect")
        elif parts[0] == "invalid":
            require(not any(ground_flags(result, sensor) & ground.FLAG_VALID for result in results
                            for sensor in range(SENSORS)), "a valid final plane")
        elif parts[0] == "held":
            require(any(ground_flags(result, sensor) & (ground.FLAG_HELD_X | ground.FLAG_HELD_Y)
                        for result in results for sensor in range(SENSORS)), "no held slope")
        elif parts[0] == "seeded":
            flags = ground_flags(results[-1], int(parts[1]))
            require(flags & ground.FLAG_VALID and not flags & ground.FLAG_SEED_NOMINAL,
                    f"sensor {parts[1]} does not follow its own seed")
        elif parts[0] == "gated":
            gated = [result for result in results if result.ground_readouts[ground.GND_STATUS] & 0x4]
            require(gated and not any(prep_cal.cal_flags(result, sensor) & (cal.FLAG_GND_UPDATED | cal.FLAG_GND_GATED)
                                      for result in gated if result.cal_step is not None
                                      for sensor in range(len(result.sensors))), "no gated frame without rows")
        elif parts[0] == "rejects":
            require(any(result.ground_readouts[ground.G_BASE + ground.G_STRIDE * sensor + ground.G_CAL] >> 16
                        for result in results for sensor in range(SENSORS)), "no ground row rejected")
        elif parts[0] == "vel_gated":
            sensor = int(parts[1])
            words = [prep_cal.cal_words(result, sensor) for result in results]
            print(f"prep_ground: sensor {sensor} CAL_FLAGS {[hex(word[4]) for word in words]}, CAL_UPDATES "
                  f"{[word[5] for word in words]}, CAL_REJECTS {[word[6] for word in words]}", flush=True)
            both = cal.FLAG_UPDATED | cal.FLAG_GATED | cal.FLAG_GND_UPDATED
            require(all(word[4] & both == both and not word[4] & cal.FLAG_GND_GATED for word in words),
                    f"sensor {sensor} not gated on its velocity rows and updated by its ground rows in every frame")
            require([word[5] for word in words] == list(range(1, len(words) + 1))
                    and [word[6] for word in words] == list(range(1, len(words) + 1)),
                    f"CAL_UPDATES and CAL_REJECTS of sensor {sensor} do not both rise by one a frame")
        elif parts[0] == "seed_clear":
            applied = [result.cal_setup.apply for result in results]
            require(any(applied[index] != applied[index - 1] and any(
                ground_flags(results[index], sensor) & ground.FLAG_SEED_NOMINAL
                and not ground_flags(results[index - 1], sensor) & ground.FLAG_SEED_NOMINAL
                and any(results[index].cal_setup.corr[sensor]) for sensor in range(SENSORS))
                for index in range(1, len(results))), "no seed cleared by a change of applied corrections")
        elif parts[0] == "vx":
            require(drive is not None, "vx needs the frames of a drive")
            worst = 0.0
            for index, result in enumerate(results):
                truth = float(drive.drive.state(drive.number(index))["velocity"][0])
                fused = result.fusion.twist[0] / 1024 if result.fusion else 0.0
                held = [trail["refiner"].fixed for trail in result.sensors]
                print(f"prep_ground: frame {index} fused vx {fused:.4f} m/s, truth {truth:.4f} m/s, "
                      f"held refiner states {held}", flush=True)
                worst = max(worst, abs(fused - truth))
            if worst > float(parts[1]):
                raise SystemExit(f"prep_ground: fused vx is {worst:.4f} m/s from the truth, allowed {parts[1]} m/s")
        else:
            raise SystemExit(f"prep_ground: unknown expectation {item}")


# ---------------------------------------------------------------------------
# Flows


def sequence_of(options, key, frames, default):
    """Values of each frame: +key=3,3,0,1 repeats its last value, and 'none' stands for None."""
    values = [None if text == "none" else int(text, 0) for text in options.get(key, default).split(",")]
    return [values[min(index, len(values) - 1)] for index in range(frames)]


def gnd_sequence(options, frames):
    """GND_CTRL bits 1:0 of each frame."""
    return sequence_of(options, "gnd", frames, "3")


def drive_flow(bench, options):
    """Frames of a road scene with the ground unit, compared frame by frame."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    frames = int(options.get("frames", "3"))
    results = []
    sequence = zip(gnd_sequence(options, frames), sequence_of(options, "cal", frames, "none"))
    for index, (gnd_ctrl, cal_ctrl) in enumerate(sequence):
        regs, mem = frame_regs(bench, drive, index, options, gnd_ctrl, cal_ctrl)
        text = f"{drive.describe(index)}, GND_CTRL bits 0b{gnd_ctrl:02b}"
        if cal_ctrl is not None:
            text += f", CAL_CTRL bits 0b{cal_ctrl:03b}"
        results.append(bench.frame(regs, mem, text))
    expect(options, results, drive)
    return drive, results


def truck_flow(bench, options):
    """A vehicle alongside fills most of one radar's list in ground frames with a prior at the true speed."""
    drive = TruckDrive(options)
    bench.timing(options.get("bus", "random"))
    for index in range(int(options.get("frames", "2"))):
        regs, mem = frame_regs(bench, drive, index, options)
        result = bench.frame(regs, mem, f"{drive.describe(index)}, vehicle alongside on sensor {drive.truck}")
        truck_checks(drive, index, result)


def flat_sensor(regs, mem, sensor):
    """Every detection of one sensor at zero elevation, so its fit falls back to 2-D."""
    desc = regs[reg.DESC_ADDR_LO] | (regs.get(reg.DESC_ADDR_HI, 0) << 32)
    descriptor = hem_model.parse_descriptor(mem.read_beat(desc + 16 * sensor))
    for index in range(descriptor["count"]):
        addr = descriptor["list_addr"] + 16 * index
        fields = hem_model.decode_record(mem.read_beat(addr))
        mem.write_beat(addr, gs.pack_record(fields["range"], fields["azimuth"], 0, fields["doppler"], fields["snr"],
                                            fields["flags"]))


def sensor2d_flow(bench, options):
    """One radar's list flat in elevation: fitted in 2-D in a ground frame, so it gets no ground fit."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    sensor = int(options.get("sensor", "1"))
    results = []
    for index in range(int(options.get("frames", "2"))):
        regs, mem = frame_regs(bench, drive, index, options)
        flat_sensor(regs, mem, sensor)
        results.append(bench.frame(regs, mem, f"{drive.describe(index)}, sensor {sensor} at zero elevation"))
    for result in results:
        require(result.sensors[sensor]["mode"] != 3, f"sensor {sensor} was fitted in 3-D")
        require(ground_flags(result, sensor) == 0, f"sensor {sensor} had a ground fit")
        require(any(ground_flags(result, other) & ground.FLAG_VALID for other in range(drive.sensors)),
                "no other sensor had a valid plane")
    expect(options, results)


def lists_flow(bench, options):
    """A descriptor in error, an empty list and a list read error in ground frames."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    plan = [
        ("sensor 1 descriptor in error, sensor 2 list empty", {"disable": 1, "empty": 2}, ()),
        ("list read error on sensor 3", {}, (("list", 3, 0),)),
        ("every list empty", {"empty": "all"}, ()),
        ("lists restored", {}, ()),
    ]
    results = []
    for index, (text, patches, errors) in enumerate(plan):
        regs, mem = frame_regs(bench, drive, index, options)
        desc = regs[reg.DESC_ADDR_LO] | (regs.get(reg.DESC_ADDR_HI, 0) << 32)
        for sensor in range(drive.sensors):
            descriptor = hem_model.parse_descriptor(mem.read_beat(desc + 16 * sensor))
            enable = patches.get("disable") != sensor
            count = 0 if patches.get("empty") in (sensor, "all") else descriptor["count"]
            mem.write_beat(desc + 16 * sensor, gs.pack_descriptor(descriptor["list_addr"], count,
                                                                  descriptor["label_addr"], enable))
        results.append(bench.frame(regs, mem, f"{drive.describe(index)}, {text}", read_errors=errors))
    require(ground_flags(results[0], 1) == 0 and ground_flags(results[0], 2) == 0, "a failed sensor had a ground fit")
    require(ground_flags(results[1], 3) == 0, "the sensor with a read error had a ground fit")
    require(not road_stat(results[2]) & ground.ROAD_VALID, "a road plane without lists")
    require(road_stat(results[3]) & ground.ROAD_VALID, "no road plane after the lists return")


def determinism_flow(bench, options):
    """One scene under several AXI timings, each run from reset, compared with the model and the first run."""
    for run, preset in enumerate(options.get("buses", "fast,stall,random").split(",")):
        if run:
            bench.reset(3)
            bench.slot = 0
            bench.rec_index = 0
        drive_flow(bench, dict(options, bus=preset))
        bench.add("keep" if run == 0 else "same")


def bresp_flow(bench, options):
    """A write error on the ground record: frame flag, counters and status, the ego record after it."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    wrong = int(options.get("at", "1"))
    results = []
    for index in range(int(options.get("frames", "3"))):
        regs, mem = frame_regs(bench, drive, index, options)
        text = drive.describe(index) + (", write error on the ground record" if index == wrong else "")
        results.append(bench.frame(regs, mem, text, ground_error=index == wrong))
        if index == wrong:
            require(results[-1].ego_words[1] & FRAME_FLAG_WRITE_ERROR, "no frame write-error flag")
            bench.add("note any write clears the ground counters")
            for offset, value in ((ground.GND_WR_ERR, 0xFFFFFFFF), (ground.GND_FRAMES, 1)):
                bench.write(offset, value)
                bench.read(offset, 0)
            bench.model.ground.wr_err = 0
            bench.model.ground.frames = 0
    require(results[wrong].ground_readouts[ground.GND_STATUS] & 0x2, "GND_STATUS.WR_ERR not set")
    require(not results[-1].ground_readouts[ground.GND_STATUS] & 0x2, "WR_ERR not cleared by the next START")


def mount_flow(bench, options):
    """MOUNT_Z, GROUND_Z and CAL_CLEAR rewritten: seeds and height averages cleared (G11)."""
    drive = Drive(options, 8)
    bench.timing(options.get("bus", "random"))
    sensor = int(options.get("sensor", "0"))
    other = (sensor + 1) % drive.sensors
    height = reg.sensor_reg(reg.MOUNT_Z, sensor)
    base, _ = drive.frame(0)
    steps = [
        ("", {}),
        ("", {}),
        (f"MOUNT_Z of sensor {sensor} 5 cm higher", {height: (base[height] + 51) & 0xFFFF}),
        ("", {}),
        ("GROUND_Z -2 cm", {ground.GROUND_Z: (-20) & 0xFFFF}),
        ("", {}),
        (f"CAL_CLEAR bit of sensor {other}", {reg.CAL_CLEAR: 1 << other}),
        ("CAL_CLEAR cleared", {reg.CAL_CLEAR: 0}),
    ]
    learned = {}
    results = []
    for index, (text, changes) in enumerate(steps[:int(options.get("frames", str(len(steps))))]):
        learned.update(changes)
        regs, mem = frame_regs(bench, drive, index, options, changes=learned)
        results.append(bench.frame(regs, mem, f"{drive.describe(index)}{', ' + text if text else ''}"))
    clears = [result.ground_clear for result in results]
    print(f"prep_ground: ground clears {[hex(mask) for mask in clears]}", flush=True)
    require(clears[2] >> sensor & 1 and clears[6] >> other & 1, "a mount change or CAL_CLEAR cleared nothing")
    averages = [result.ground_readouts[ground.G_BASE + ground.G_STRIDE * other + ground.G_HEIGHT_ERR]
                for result in results]
    print(f"prep_ground: G_HEIGHT_ERR of sensor {other}: {averages}", flush=True)
    require(any(averages[:4]), "no height average to clear")


def reset_flow(bench, options):
    """Reset while the ground passes or jobs run, with an APB read in the first cycle after it; then clean frames."""
    drive = Drive(options, 6)
    bench.timing(options.get("bus", "random"))
    bench.add("note ground registers after the first reset")
    bench.ground_reset_values()
    index = 0
    for hold in (4, None):
        for _ in range(2):
            regs, mem = frame_regs(bench, drive, index, options)
            bench.frame(regs, mem, drive.describe(index))
            index += 1
        if hold is None:
            break
        regs, mem = frame_regs(bench, drive, index, options)
        bench.start(bench.prepare(regs, mem, drive.describe(index) + ", reset while GND_STATUS.BUSY"))
        bench.add(f"poll {ground.GND_STATUS:03x} {STATUS_BUSY:08x} {STATUS_BUSY:08x} {prep_cal.LIMIT}")
        bench.reset(hold)
        index += 1


def illegal_cases(regs):
    """Ground settings that refuse a START, and the same registers made legal by one field."""
    addr = regs[ground.GND_REC_ADDR_LO]
    window = regs[ground.GND_WINDOW] & 0xFFFF
    fit = regs[ground.GND_FIT] & 0xFFFF
    ctrl = regs[ground.GND_CTRL] & ~0x3
    return [
        ("GND_REC_ADDR_LO bit 4 with GND_EN and GREC_EN", {ground.GND_REC_ADDR_LO: addr | 0x10},
         {ground.GND_CTRL: ctrl | 0x1}),
        ("GND_REC_ADDR_LO bit 6 with GND_EN and GREC_EN", {ground.GND_REC_ADDR_LO: addr | 0x40},
         {ground.GND_CTRL: ctrl | 0x1}),
        ("GND_RANGE_MAX 8,193 with GND_EN", {ground.GND_WINDOW: window | (8193 << 16)},
         {ground.GND_WINDOW: window | (8192 << 16)}),
        ("GND_MIN_COUNT 3 with GND_EN", {ground.GND_FIT: fit | (3 << 16)}, {ground.GND_FIT: fit | (4 << 16)}),
        ("GND_MIN_COUNT 0 with GND_EN", {ground.GND_FIT: fit}, {ground.GND_CTRL: ctrl | 0x2}),
        ("GND_MIN_COUNT 3 with GND_EN in 2-D", {ground.GND_FIT: fit | (3 << 16), reg.MODE: regs[reg.MODE] & ~0x1},
         {ground.GND_CTRL: ctrl}),
    ]


def illegal_flow(bench, options):
    """Each illegal ground setting refuses a START; the same registers with one field changed run a frame."""
    drive = Drive(options, 7)
    bench.timing(options.get("bus", "random"))
    for index, (text, changes, fix) in enumerate(illegal_cases(frame_regs(bench, drive, 0, options)[0])):
        regs, mem = frame_regs(bench, drive, index, options, changes=changes)
        legal, reason = ground.legal(regs)
        require(not legal and hem_model.check_config(regs)[0], f"{text} is not refused by the ground settings alone")
        bench.add(f"note illegal: {text} ({reason})")
        bench.load(mem)
        bench.configure(regs)
        bench.write(prep_frame.IRQ_STATUS, IRQ_ALL)
        bench.add("logclear")
        bench.add("start")
        bench.read(prep_frame.STATUS, 0x2)
        bench.add("idle 64")
        bench.read(prep_frame.IRQ_STATUS, 0x2, IRQ_ALL)
        bench.add("note the START of every legal frame writes ERR_CONFIG to zero")
        bench.read(prep_frame.ERR_CONFIG, 1)
        kept = bench.model.ground if bench.model.ground is not None else ground.new_unit()
        bench.read(ground.GND_STATUS, kept.status())
        bench.read(ground.GND_FRAMES, kept.frames)
        fixed = dict(regs)
        fixed.update(fix)
        bench.frame(fixed, mem, f"{drive.describe(index)}, legal after {', '.join(register_name(o) for o in fix)}")


def regs_flow(bench, options):
    """Reset values, implemented bits, read-only and unmapped addresses, counters, and a gated frame."""
    bench.add("note ground reset values")
    bench.ground_reset_values()
    bench.add("note implemented bits of the ground configuration")
    for offset in CONFIG:
        bench.write(offset, 0xFFFFFFFF)
    for offset in CONFIG:
        bench.read(offset, IMPLEMENTED[offset])
    bench.add("note byte strobes")
    bench.write(ground.GND_WINDOW, 0)
    bench.script.write(ground.GND_WINDOW, 0x11223344, 0x5)
    bench.read(ground.GND_WINDOW, 0x00220044)
    for offset in CONFIG:
        bench.write(offset, RESET[offset])
    bench.add("note read-only and unmapped ground addresses")
    for offset in READ_ONLY:
        bench.add(f"wbad {offset:03x} ffffffff")
    for offset in UNMAPPED:
        bench.add(f"rbad {offset:03x} unmapped_{offset:03x}")
        bench.add(f"wbad {offset:03x} ffffffff")
    for offset in READ_ONLY:
        bench.read(offset, 0)

    drive = Drive(options, 4)
    bench.timing(options.get("bus", "random"))
    gate = {ground.GND_FRAME_GATE: 0}
    results = []
    for index in range(int(options.get("frames", "3"))):
        regs, mem = frame_regs(bench, drive, index, options, changes=gate if index == 1 else None)
        results.append(bench.frame(regs, mem, drive.describe(index) + (", GND_FRAME_GATE 0" if index == 1 else "")))
        if index == 1:
            bench.add("note a counter write clears it")
            bench.write(ground.GND_GATED, 0)
            bench.read(ground.GND_GATED, 0)
            bench.model.ground.gated = 0
    require(results[1].ground_readouts[ground.GND_GATED] and results[1].ground_readouts[ground.GND_STATUS] & 0x4,
            "GND_FRAME_GATE 0 did not gate the frame")
    require(not results[2].ground_readouts[ground.GND_STATUS] & 0x4, "the next frame was gated too")


def seed_hold_flow(bench, options):
    """SEED_HOLD 2: one frame without a valid plane keeps the seeds, two in a row drop them."""
    drive = Drive(options, 7)
    bench.timing(options.get("bus", "random"))
    hold = {ground.GND_CTRL: (RESET[ground.GND_CTRL] & ~0xF0003) | (2 << 16) | GND_ON}
    starve = dict(hold)
    starve[ground.GND_FIT] = (RESET[ground.GND_FIT] & 0xFFFF) | (0xFFF << 16)
    plan = (hold, hold, starve, hold, starve, starve, hold)
    results = []
    for index, changes in enumerate(plan):
        regs, mem = frame_regs(bench, drive, index, options, changes=changes)
        text = ", GND_MIN_COUNT 4,095" if changes is starve else ""
        results.append(bench.frame(regs, mem, f"{drive.describe(index)}, SEED_HOLD 2{text}"))
    flags = [ground_flags(result, 0) for result in results]
    print(f"prep_ground: G_FLAGS of sensor 0: {[hex(flag) for flag in flags]}", flush=True)
    require(not flags[3] & ground.FLAG_SEED_NOMINAL and flags[6] & ground.FLAG_SEED_NOMINAL
            and flags[3] & ground.FLAG_VALID and not flags[2] & ground.FLAG_VALID,
            "the seed is not kept after one miss and dropped after two")


def busy_flow(bench, options):
    """A START while the ground passes or jobs run is ignored and counted."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    for index in range(int(options.get("frames", "2"))):
        regs, mem = frame_regs(bench, drive, index, options)
        result = bench.prepare(regs, mem, drive.describe(index) + ", START while GND_STATUS.BUSY")
        bench.start(result)
        bench.add(f"poll {ground.GND_STATUS:03x} {STATUS_BUSY:08x} {STATUS_BUSY:08x} {prep_cal.LIMIT}")
        bench.write(prep_frame.CTRL, 1)
        bench.read(prep_frame.STATUS, 0x5, 0x5)
        bench.read(prep_frame.ERR_BUSY, 1)
        bench.wait_frame(result)
        result.readouts[prep_frame.STATUS] |= 0x4
        result.readouts[prep_frame.ERR_BUSY] = 1
        irq = prep_cal.IRQ_FRAME_DONE | 0x2 | (prep_cal.IRQ_AXI_ERR if result.readouts[prep_frame.STATUS] & 0x8 else 0)
        bench.check(result, irq=irq | (prep_cal.IRQ_CAL_DONE if result.calibrating else 0))


def at_once_flow(bench, options):
    """STARTs at once after FRAME_DONE of a ground frame, while its calibration step runs."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    for index in range(0, int(options.get("frames", "4")), 2):
        first = bench.prepare(*frame_regs(bench, drive, index, options), drive.describe(index))
        bench.start(first)
        bench.at_once(first, *frame_regs(bench, drive, index + 1, options), drive.describe(index + 1))


def latency_flow(bench, options):
    """The full-size latency frames with the ground plane on and calibration with correction on."""
    # Keep one record slot, because the second frame's image replaces the first's in the same memory
    settings = bench.ground_settings(GND_ON)
    results = prep_cal.latency_flow(bench, options, lambda: settings, ", ground plane on")
    for result in results:
        require(result.ground is not None and result.ground_record is not None, "a frame without a ground pass")
        print(f"prep_ground: {marked(result)} GROUND labels, ROAD_STAT 0x{road_stat(result):08x}", flush=True)


FLOWS = {
    "drive": drive_flow,
    "truck": truck_flow,
    "sensor2d": sensor2d_flow,
    "lists": lists_flow,
    "determinism": determinism_flow,
    "bresp": bresp_flow,
    "mount": mount_flow,
    "reset": reset_flow,
    "illegal": illegal_flow,
    "regs": regs_flow,
    "seed_hold": seed_hold_flow,
    "busy": busy_flow,
    "at_once": at_once_flow,
    "latency": latency_flow,
}


def main():
    parser = argparse.ArgumentParser(description="Write the script, memory images and expected results of a "
                                     "ground plane top-level test.")
    parser.add_argument("--out", required=True, help="test folder")
    arguments, rest = parser.parse_known_args()
    options = prep_frame.read_plusargs(rest, "prep_ground", FLOW_KEYS)
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    flow = options.get("flow", "drive")
    if flow not in FLOWS:
        raise SystemExit(f"prep_ground: unknown flow {flow}")
    print(f"prep_ground: flow {flow}, options {options}", flush=True)
    bench = Bench(out, options)
    FLOWS[flow](bench, options)
    bench.save()
    print(f"prep_ground: {len(bench.script.lines)} script lines, {bench.script.frames} frames checked", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
