#!/usr/bin/env python3
"""Mount autocalibration top-level test preparation."""

import argparse
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import prep_frame  # noqa: E402
import prep_kf  # noqa: E402
from model import cal, cal_drive, emf, hem_model, scenes  # noqa: E402
from model import registers as reg  # noqa: E402

# Calibration registers and fields
CAL_CTRL, CAL_CLEAR, CAL_EPS, CAL_VAR_THR, CAL_STEP = reg.CAL_CTRL, reg.CAL_CLEAR, reg.CAL_EPS, reg.CAL_VAR_THR, \
    reg.CAL_STEP
CAL_STATUS, CAL_STEPS, CAL_WR_ERR = reg.CAL_STATUS, reg.CAL_STEPS, reg.CAL_WR_ERR
CAL_READOUT, CAL_STRIDE, CAL_WORDS = reg.CAL_EST, reg.CAL_STRIDE, 7
CAL_CONFIG = (reg.CAL_CTRL, reg.CAL_CLEAR, reg.CAL_REC_ADDR_LO, reg.CAL_REC_ADDR_HI, reg.CAL_SIGMA, reg.CAL_GATE,
              reg.CAL_EPS, reg.CAL_VAR_THR, reg.CAL_STEP, reg.CAL_ALAT)
CAL_EN, REC_EN = 0x1, 0x4
STATUS_BUSY, STATUS_HOLD = 0x1, 0x2
FLAG_LIMIT, FLAG_UPDATED, FLAG_GATED, FLAG_PRIOR_REF, FLAG_ALAT_REFUSED = 0x08, 0x10, 0x20, 0x40, 0x80
OBSERVED_AXES = 0x07
FORGET_FIELD, FORGET_SHIFT = 0xF00, 8
IRQ_FRAME_DONE, IRQ_AXI_ERR, IRQ_CAL_DONE, IRQ_ALL = 0x01, 0x04, 0x20, 0x3F
SENSORS = reg.MAX_SENSORS

# Record region, clear of the drives' memory and of the filter's records
REC_BASE = 0xFF_8000_0000
REC_SIZE = 0x10_0000
# The second bank of a frame's descriptors, lists, labels and ego record
BANK_OFFSET = 0x1_0000_0000
LIMIT = 4_000_000
STEP_WAIT = 200_000
# Longer than any step, to show that no CAL_DONE follows a frame without calibration
QUIET = 8000

# Reads quick, the write channel held off most of the time
TIMING = {"wr_stall": (1, 8, 0, 0, 80, 80, 60)}

# Scene of the latency frames: its kind, the scene settings taken from the options and the relabel set it must give
LATENCY_KEYS = ("scene", "vehicle_sensors", "vehicle_fraction", "vehicle_ratio", "prior_error", "outlier_fraction",
                "seed_reg", "out", "spread_cos")

# A front radar at a mount pitch of -3 degrees beside the other radars of the six-radar layout
cal_drive.LAYOUTS.setdefault("six_pitched", ((cal_drive.LAYOUTS["six"][0][:4] + (-3.0,) + cal_drive.LAYOUTS["six"][0][5:]),)
                             + cal_drive.LAYOUTS["six"][1:])

FLOW_KEYS = ("flow", "seed", "kind", "layout", "mode", "frames", "every", "n", "bus", "buses", "cal", "prior",
             "errors", "limit", "step", "speed", "at", "latency", "wall", "sensor", "first", "expect", "eps", "var_thr", "sensors",
             "forget") + LATENCY_KEYS


def require(condition, text):
    """Stop when a scene does not exercise what its test claims."""
    if not condition:
        raise SystemExit(f"prep_cal: the scene does not exercise the case: {text}")


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# ---------------------------------------------------------------------------
# Frame model with its state since reset


class Model:
    """The frame model with the monitor and calibration states carried from frame to frame."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.monitor = None
        self.cal = None
        self.number = 0

    def frame(self, regs, mem, read_errors=(), write_errors=(), record_error=False):
        began = time.time()
        self.number += 1
        calibrating = bool(regs.get(CAL_CTRL, 0) & CAL_EN)
        if record_error:
            write_errors = tuple(write_errors) + (("cal", 0, 0),)
        result = hem_model.run_frame(regs, mem, frame_number=self.number, read_error_bursts=read_errors,
                                     write_error_bursts=write_errors, monitor_state=self.monitor,
                                     cal_state=self.cal)
        self.monitor = result.monitor_state
        self.cal = result.cal_state
        fused = result.fusion
        print(f"model frame {self.number}: twist {[word / 1024 for word in fused.twist_words]}, flags "
              f"{[hex(trail['flags']) for trail in result.sensors]}, suspect {fused.suspect}, "
              f"{time.time() - began:.1f} s", flush=True)
        if calibrating:
            for sensor in range(len(result.sensors)):
                words = cal_words(result, sensor)
                print(f"  cal sensor {sensor}: est {[signed16(words[0]), signed16(words[0] >> 16), signed16(words[1])]} "
                      f"corr {[signed16(words[2]), signed16(words[2] >> 16), signed16(words[3])]} "
                      f"flags 0x{words[4]:02x} updates {words[5]} rejects {words[6]}", flush=True)
        return result


def cal_words(result, sensor):
    """The seven read-out words of a sensor after the frame's step."""
    return [result.cal_readouts[CAL_READOUT + CAL_STRIDE * sensor + 4 * index] for index in range(CAL_WORDS)]


def cal_flags(result, sensor):
    return cal_words(result, sensor)[4]


def cal_corr(result, sensor):
    words = cal_words(result, sensor)
    return signed16(words[2]), signed16(words[2] >> 16), signed16(words[3])


def cal_record(result):
    """(address, beats) of the frame's calibration record, or None."""
    record = getattr(result, "cal_record", None)
    if not record:
        return None
    addr, beats = record
    return addr, list(beats)


# ---------------------------------------------------------------------------
# Drives


def relocate(regs, mem, offset):
    """A frame moved by offset: descriptors, lists, labels and ego record."""
    regs = dict(regs)
    desc = regs[reg.DESC_ADDR_LO] | (regs.get(reg.DESC_ADDR_HI, 0) << 32)
    ego = regs[reg.EGO_ADDR_LO] | (regs.get(reg.EGO_ADDR_HI, 0) << 32)
    sensor_count = (regs[reg.MODE] >> 4) & 7
    moved = hem_model.Memory()
    for addr, value in mem.beats():
        moved.write_beat(addr + offset, value)
    for sensor in range(sensor_count):
        descriptor = hem_model.parse_descriptor(mem.read_beat(desc + 16 * sensor))
        moved.write_beat(desc + offset + 16 * sensor, scenes.pack_descriptor(
            descriptor["list_addr"] + offset, descriptor["count"], descriptor["label_addr"] + offset,
            descriptor["enable"]))
    for low, value in ((reg.DESC_ADDR_LO, desc + offset), (reg.EGO_ADDR_LO, ego + offset)):
        regs[low] = value & 0xFFFFFFFF
        regs[low + 4] = value >> 32
    return regs, moved


def rotate_list(regs, mem, sensor, degrees):
    """Turn every detection of one sensor by an azimuth offset, which makes its fit wrong by that angle."""
    desc = regs[reg.DESC_ADDR_LO] | (regs.get(reg.DESC_ADDR_HI, 0) << 32)
    descriptor = hem_model.parse_descriptor(mem.read_beat(desc + 16 * sensor))
    turn = scenes.binary_angle(degrees)
    for index in range(descriptor["count"]):
        addr = descriptor["list_addr"] + 16 * index
        fields = hem_model.decode_record(mem.read_beat(addr))
        mem.write_beat(addr, scenes.pack_record(fields["range"], fields["azimuth"] + turn, fields["elevation"],
                                                fields["doppler"], fields["snr"], fields["flags"]))


class Drive:
    """Frames of a generated drive, every few frames of it, in two alternating memory banks."""

    def __init__(self, options, count=None, **settings):
        low, _, high = options.get("n", "32:64").partition(":")
        values = dict(seed=int(options.get("seed", "1")), detections=(int(low), int(high or low)))
        kind = options.get("kind")
        if kind:
            values.update(cal_drive.kinds()[kind](values["seed"]))
            values["detections"] = (int(low), int(high or low))
        if "layout" in options:
            values["layout"] = options["layout"]
        if "mode" in options:
            values["fit3d"] = options["mode"] == "3d"
        if "prior" in options:
            values["prior"] = options["prior"] == "1"
        if "speed" in options:
            values["start_speed"] = float(options["speed"])
        if "errors" in options:
            values["mount_errors"] = [tuple(float(part) if index else int(part) for index, part in
                                            enumerate(item.split(":"))) for item in options["errors"].split(",")
                                      if item]
        values.update(settings)
        self.every = int(options.get("every", "1"))
        self.first = int(options.get("first", "0"))
        frames = max(count or 0, int(options.get("frames", "6")))
        values.setdefault("duration", (self.first + self.every * frames + 1) / cal_drive.FRAME_RATE)
        self.drive = cal_drive.generate(**values)
        self.sensors = len(self.drive.layout)
        print(f"prep_cal: drive {values}, errors {self.drive.errors}, turns {self.drive.turns}", flush=True)

    def frame(self, index):
        """Registers and memory of the index-th frame used, in bank index % 2."""
        number = self.first + self.every * index
        regs, mem = self.drive.frame_input(number)
        if index % 2:
            regs, mem = relocate(regs, mem, BANK_OFFSET)
        return regs, mem

    def describe(self, index):
        frame = self.drive.frames[self.first + self.every * index]
        twist = ", ".join(f"{value:.2f}" for value in frame["twist"])
        return f"drive frame {frame['number']} at {frame['time']:.2f} s, twist ({twist}), lateral " \
               f"{frame['lateral']:.2f} m/s^2"


# ---------------------------------------------------------------------------
# Script


def list_burst(regs, mem, sensor, index):
    """Start address of a burst of a sensor's list read."""
    desc = regs[reg.DESC_ADDR_LO] | (regs.get(reg.DESC_ADDR_HI, 0) << 32)
    descriptor = hem_model.parse_descriptor(mem.read_beat(desc + 16 * sensor))
    return hem_model.burst_split(descriptor["list_addr"], descriptor["count"])[index][0]


class Bench:
    """Script lines and model frames of one test."""

    def __init__(self, out, options):
        self.out = out
        self.options = options
        self.script = prep_frame.Script(out)
        self.model = Model()
        self.records = []
        self.rec_index = 0
        self.memories = 0
        self.record_files = 0
        self.written = {}
        self.add(f"calregion {REC_BASE:x} {REC_SIZE:x}")
        self.add("calclear")

    def add(self, text):
        self.script.add(text)

    def read(self, offset, value, mask=0xFFFFFFFF):
        self.add(f"read {offset:03x} {value & 0xFFFFFFFF:08x} {mask:08x} {reg.register_name(offset)}")

    def write(self, offset, value):
        self.script.write(offset, value)

    def timing(self, preset):
        self.add(f"note AXI timing {preset}")
        values = TIMING[preset] if preset in TIMING else prep_frame.timing_of({}, preset)
        self.add("timing " + " ".join(str(value) for value in values))

    def reset(self, hold=4):
        """Reset, then the reset values of the calibration registers."""
        self.add(f"reset {hold}")
        self.model.reset()
        self.written = {}
        self.records = []
        self.add("calclear")
        self.reset_values()

    def reset_values(self):
        self.read(CAL_STATUS, 0)
        for offset in CAL_CONFIG + (CAL_STEPS, CAL_WR_ERR):
            self.read(offset, reg.SHADOW[offset][0] if offset in reg.SHADOW else 0)
        for sensor in range(SENSORS):
            for index in range(CAL_WORDS):
                self.read(CAL_READOUT + CAL_STRIDE * sensor + 4 * index, 0)

    def cal_settings(self, ctrl, changes=None):
        """Calibration registers of a frame: reset values, CAL_CTRL bits 2:0, a record slot and changes."""
        values = {offset: reg.SHADOW[offset][0] for offset in CAL_CONFIG}
        values[CAL_CTRL] = (values[CAL_CTRL] & ~0x7) | ctrl
        addr = REC_BASE + 0x80 * (self.rec_index % (REC_SIZE // 0x80))
        values[reg.CAL_REC_ADDR_LO] = addr & 0xFFFFFFFF
        values[reg.CAL_REC_ADDR_HI] = addr >> 32
        values.update(changes or {})
        return values

    def load(self, mem, clear=True):
        self.memories += 1
        name = f"memory_{self.memories}.txt"
        prep_frame.write_memory(self.out, name, mem)
        if clear:
            self.add("memclear")
        self.add(f"mem {name}")

    def configure(self, regs):
        """Shadow writes of the registers whose value the block does not hold yet."""
        for offset in sorted(regs):
            if self.written.get(offset) != regs[offset]:
                self.write(offset, regs[offset])
                self.written[offset] = regs[offset]

    def run(self, regs, mem, note, read_errors=(), record_error=False):
        """Model of a frame; the record it expects joins the record checks."""
        result = self.model.frame(regs, mem, read_errors, (), record_error)
        result.bursts = prep_frame.expected_bursts(regs, mem, result, read_errors)
        result.regs = regs
        result.mem = mem
        result.note = note
        result.ego_addr = regs[reg.EGO_ADDR_LO] | (regs.get(reg.EGO_ADDR_HI, 0) << 32)
        result.read_errors = read_errors
        result.calibrating = bool(regs.get(CAL_CTRL, 0) & CAL_EN)
        result.recording = result.calibrating and bool(regs.get(CAL_CTRL, 0) & REC_EN)
        result.record_error = record_error and result.recording
        if result.recording:
            record = cal_record(result)
            require(record is not None, "the model wrote no calibration record")
            self.records.append(record)
            self.rec_index += 1
        return result

    def prepare(self, regs, mem, note, clear_memory=True, **errors):
        """Model a frame, load its memory and write its registers, short of the START."""
        result = self.run(regs, mem, note, **errors)
        self.add(f"note frame {self.model.number}: {note}")
        self.load(mem, clear_memory)
        self.configure(regs)
        return result

    def start(self, result):
        """Clear the interrupt and counters, arm the frame's errors and START."""
        self.add("logclear")
        self.write(prep_frame.IRQ_STATUS, IRQ_ALL)
        for offset in (prep_frame.ERR_BUSY, prep_frame.ERR_CONFIG, prep_frame.ERR_DESC, prep_frame.ERR_RRESP,
                       prep_frame.ERR_BRESP):
            self.write(offset, 0)
        self.write(prep_frame.IRQ_ENABLE, IRQ_FRAME_DONE)
        for kind, sensor, index in result.read_errors:
            self.add(f"rerr {list_burst(result.regs, result.mem, sensor, index):x}")
        if result.record_error:
            self.add(f"werr {self.records[-1][0]:x}")
        self.add("start")

    def wait_frame(self, result):
        """Wait for FRAME_DONE and for the frame's CAL_DONE; without a step, for none."""
        self.add(f"wait_irq {LIMIT}")
        if result.calibrating:
            self.add(f"poll {prep_frame.IRQ_STATUS:03x} {IRQ_CAL_DONE:08x} {IRQ_CAL_DONE:08x} {STEP_WAIT}")
        else:
            self.add(f"wait {QUIET}")
        self.add("drained")

    def check(self, result, previous=(), irq=None):
        """Compare the interrupt, the written image, the bursts, every read-out and the records."""
        self.script.frames += 1
        frame = self.script.frames
        readouts = dict(result.readouts)
        axi = readouts[prep_frame.STATUS] & 0x8
        if irq is None:
            irq = IRQ_FRAME_DONE | (IRQ_AXI_ERR if axi else 0) | (IRQ_CAL_DONE if result.calibrating else 0)
        self.read(prep_frame.IRQ_STATUS, irq, IRQ_ALL)
        if irq & IRQ_CAL_DONE:
            self.add("note CAL_DONE alone raises irq, and its W1C lowers it")
            self.write(prep_frame.IRQ_ENABLE, IRQ_CAL_DONE)
            self.add("irq 1")
            self.write(prep_frame.IRQ_STATUS, IRQ_CAL_DONE)
            self.add("irq 0")
            self.write(prep_frame.IRQ_ENABLE, IRQ_FRAME_DONE)
            self.add("irq 1")
        self.write(prep_frame.IRQ_STATUS, IRQ_ALL)
        self.add("irq 0")
        name = f"expect_{frame}.txt"
        with open(self.out / name, "w") as expect:
            for item in list(previous) + [result]:
                for kind, sensor, index, addr, value, mask in prep_frame.expected_words(item, item.ego_addr):
                    expect.write(f"{kind} {sensor} {index} {addr:010x} {value:08x} {mask:x}\n")
        self.add(f"expect {name}")
        bursts = f"bursts_{frame}.txt"
        with open(self.out / bursts, "w") as sequence:
            for kind, addr, beats in result.bursts:
                sequence.write(f"{kind} {addr:010x} {beats}\n")
        self.add(f"bursts {bursts}")
        readouts.update(result.cal_readouts)
        for offset in sorted(readouts):
            self.read(offset, readouts[offset])
        self.check_records()
        self.add("cycles")

    def check_records(self):
        self.record_files += 1
        check_records(self, f"cal_records_{self.record_files}.txt", self.records)

    def frame(self, regs, mem, note, **errors):
        """One frame from its registers to its checks."""
        result = self.prepare(regs, mem, note, **errors)
        self.start(result)
        self.wait_frame(result)
        self.check(result)
        return result

    def at_once(self, first, regs, mem, note, same_memory=False, aim=None, latency=None):
        """A frame STARTed at once after FRAME_DONE of the frame before, while its step runs.

        The two frames are checked together after the second.
        """
        second = self.start_at_once(first, regs, mem, note, same_memory, aim, latency)
        self.finish_at_once(first, second, same_memory)
        return second

    def start_at_once(self, first, regs, mem, note, same_memory=False, aim=None, latency=None, logclear=False):
        """Model a frame and START it at once after FRAME_DONE of the frame before.

        The frame's memory and registers go in while the frame before runs, so
        the START follows FRAME_DONE by one APB write, or lands aim cycles from
        the end of the step.
        """
        second = self.run(regs, mem, note)
        self.add(f"note frame {self.model.number} at once after FRAME_DONE: {note}")
        if not same_memory:
            self.load(mem, clear=False)
        self.configure(regs)
        if aim is not None:
            self.add(f"aim calend {aim} {prep_frame.CTRL:03x} 00000001")
            self.add(f"wait_irq {LIMIT}")
            self.add("busclear")
            self.add(f"aimcheck {aim} {LIMIT}")
            self.write(prep_frame.IRQ_STATUS, IRQ_FRAME_DONE)
            self.add("irq 0")
            return second
        self.add(f"wait_irq {LIMIT}")
        if latency is not None:
            self.add(f"latency {latency}")
        self.write(prep_frame.IRQ_STATUS, IRQ_FRAME_DONE)
        self.add("irq 0")
        if logclear:
            self.add("logclear")
        self.add("start")
        if first.calibrating:
            self.add("note the START waits for the step of the frame before, HOLD from the second access")
            self.read(prep_frame.STATUS, 0x1, 0x1)
            self.read(CAL_STATUS, STATUS_BUSY | STATUS_HOLD, STATUS_BUSY | STATUS_HOLD)
            self.add("idle 0")
        return second

    def finish_at_once(self, first, second, same_memory=False):
        """Wait for a frame STARTed at once, then check it together with the frame before."""
        self.add(f"wait_irq {LIMIT}")
        if second.calibrating:
            self.add(f"poll {CAL_STATUS:03x} {STATUS_BUSY:08x} 00000000 {STEP_WAIT}")
        self.add(f"calwait {len(self.records)} {STEP_WAIT}")
        self.add("drained")
        irq = IRQ_FRAME_DONE | (IRQ_CAL_DONE if first.calibrating or second.calibrating else 0)
        irq |= IRQ_AXI_ERR if second.readouts[prep_frame.STATUS] & 0x8 else 0
        self.check(second, () if same_memory else (first,), irq=irq)

    def save(self):
        self.script.save()


def check_records(bench, name, records):
    """Wait for the records and compare them, in write order, with the model's."""
    with open(bench.out / name, "w") as handle:
        for addr, beats in records:
            handle.write(f"{addr:010x} {len(beats)} " + " ".join(f"{beat:032x}" for beat in beats) + "\n")
    bench.add(f"calwait {len(records)} {STEP_WAIT}")
    bench.add(f"calrec {name}")


def cal_ctrl(options, default="7"):
    """CAL_CTRL bits 2:0, or None to leave every calibration register at its reset value."""
    text = options.get("cal", default)
    return None if text == "none" else int(text, 0)


def drive_regs(bench, drive, index, ctrl, overrides=None, cal=None):
    regs, mem = drive.frame(index)
    if ctrl is not None:
        regs.update(bench.cal_settings(ctrl, cal))
    regs.update(overrides or {})
    return regs, mem


# ---------------------------------------------------------------------------
# Flows


def drive_flow(bench, options):
    """Frames of a drive with calibration, compared frame by frame; several drive kinds run from reset each."""
    for run, kind in enumerate(options.get("kind", "").split(",")):
        if run:
            bench.reset(3)
        drive = Drive(dict(options, kind=kind) if kind else options)
        bench.timing(options.get("bus", "random"))
        ctrl = cal_ctrl(options)
        results = []
        for index in range(int(options.get("frames", "6"))):
            regs, mem = drive_regs(bench, drive, index, ctrl, cal=cal_changes(options))
            results.append(bench.frame(regs, mem, drive.describe(index)))
        expect(options, results)
    if "steplen" in options.get("expect", ""):
        bench.add("steplen 4000")
    return drive, results


def cold_drive_flow(bench, options):
    """The calibration registers at their reset values after the first reset, then a drive.

    A netlist starts from unknown values, so the read-outs are read before any step has written them.
    """
    bench.add("note calibration registers after the first reset")
    bench.reset_values()
    return drive_flow(bench, options)


AXIS_NAMES = {"y": 0, "p": 1, "r": 2}


def relative_test_fails(detail):
    """Whether the step's solve has a pivot that the relative test would fail and the calibration keeps."""
    if "matrix" not in detail:
        return False
    _, failed_relative, _ = emf.ldl_solve(3, detail["matrix"], detail["rhs"], [emf.ZERO] * 5, 0, True)
    return bool(failed_relative & ~detail["failed"])


def expect(options, results):
    """Properties of the drive that the test is named after, checked on the model's results.

    updated:S   sensor S updated in every frame and never gated
    still:S:AX  the correction of sensor S stays zero on the axes AX (y, p, r)
    observed:S:AX  some update of sensor S finds the axes AX observed
    corrected:S the first frame moves the correction of sensor S, so the next START applies it
    pivot       some solve has a pivot below the relative test that the calibration keeps
    steplen     every step takes under 4,000 cycles (checked in the testbench)
    """
    for item in filter(None, options.get("expect", "").split(",")):
        parts = item.split(":")
        if parts[0] == "updated":
            sensor = int(parts[1])
            flags = [cal_flags(result, sensor) for result in results]
            print(f"prep_cal: flags of sensor {sensor}: {[hex(flag) for flag in flags]}", flush=True)
            require(all(flag & FLAG_UPDATED and not flag & FLAG_GATED for flag in flags),
                    f"sensor {sensor} was not updated in every frame")
        elif parts[0] == "still":
            sensor = int(parts[1])
            corrections = [cal_corr(result, sensor) for result in results]
            print(f"prep_cal: corrections of sensor {sensor}: {corrections}", flush=True)
            require(all(corr[AXIS_NAMES[axis]] == 0 for corr in corrections for axis in parts[2]),
                    f"the correction of sensor {sensor} moved on an axis of {parts[2]}")
        elif parts[0] == "observed":
            sensor = int(parts[1])
            mask = sum(1 << AXIS_NAMES[axis] for axis in parts[2])
            flags = [cal_flags(result, sensor) for result in results]
            print(f"prep_cal: flags of sensor {sensor}: {[hex(flag) for flag in flags]}", flush=True)
            require(any(flag & mask == mask for flag in flags), f"sensor {sensor} never had {parts[2]} observed")
        elif parts[0] == "corrected":
            sensor = int(parts[1])
            corrections = [cal_corr(result, sensor) for result in results]
            print(f"prep_cal: corrections of sensor {sensor}: {corrections}", flush=True)
            require(len(results) > 1 and any(corrections[0]),
                    f"no correction of sensor {sensor} from the first frame reaches a later START")
        elif parts[0] == "steplen":
            continue
        elif parts[0] == "pivot":
            require(any(relative_test_fails(detail) for result in results if result.cal_step is not None
                        for detail in result.cal_step.details), "no solve with a pivot below the relative test")
        else:
            raise SystemExit(f"prep_cal: unknown expectation {item}")


def cal_changes(options):
    """Calibration settings given as options."""
    changes = {}
    if "step" in options:
        changes[CAL_STEP] = (reg.SHADOW[CAL_STEP][0] & 0x7FFF0000) | int(options["step"], 0)
    if "eps" in options:
        changes[CAL_EPS] = int(options["eps"], 0)
    if "var_thr" in options:
        changes[CAL_VAR_THR] = int(options["var_thr"], 0)
    if "limit" in options:
        step = changes.get(CAL_STEP, reg.SHADOW[CAL_STEP][0])
        changes[CAL_STEP] = (step & 0xFFFF) | (int(options["limit"], 0) << 16)
    return changes


def determinism_flow(bench, options):
    """One drive under several AXI timings, each run from reset against the model."""
    for run, preset in enumerate(options.get("buses", "fast,stall,random").split(",")):
        if run:
            bench.reset(3)
        drive_flow(bench, dict(options, bus=preset))


# Settings of each frame of the toggle flow: CAL_CTRL bits 2:0
TOGGLE = (7, 7, 7, 5, 5, 7, 6, 6, 7, 1, 3, 7)


def toggle_flow(bench, options):
    """Correction on, off and on again, calibration disabled in mid-drive, and steps without a record."""
    drive = Drive(options, len(TOGGLE))
    bench.timing(options.get("bus", "random"))
    sequence = TOGGLE[:int(options.get("frames", str(len(TOGGLE))))]
    for index, ctrl in enumerate(sequence):
        regs, mem = drive_regs(bench, drive, index, ctrl, cal=cal_changes(options))
        bench.frame(regs, mem, f"{drive.describe(index)}, CAL_CTRL bits 0b{ctrl:03b}")


def mount_flow(bench, options):
    """Mount registers rewritten and the clear bit, with calibration on and off."""
    drive = Drive(options, 12)
    bench.timing(options.get("bus", "random"))
    sensor = int(options.get("sensor", "0"))
    yaw = reg.sensor_reg(reg.MOUNT_YAW, sensor)
    pitch = reg.sensor_reg(reg.MOUNT_PITCH, sensor)
    roll = reg.sensor_reg(reg.MOUNT_ROLL, sensor)
    other = (sensor + 1) % drive.sensors
    base, _ = drive.frame(0)
    learned = {}
    steps = [
        ("calibrate", 7, {}),
        ("calibrate", 7, {}),
        ("calibrate", 7, {}),
        (f"MOUNT_YAW of sensor {sensor} rewritten", 7, {yaw: (base[yaw] + 40) & 0xFFFF}),
        ("calibrate", 7, {}),
        (f"CAL_CLEAR bit of sensor {other}", 7, {CAL_CLEAR: 1 << other}),
        (f"CAL_CLEAR bit of sensor {other} still set", 7, {CAL_CLEAR: 1 << other}),
        ("CAL_CLEAR cleared", 7, {CAL_CLEAR: 0}),
        (f"MOUNT_PITCH and the CAL_CLEAR bit of sensor {sensor} at one START", 7,
         {pitch: (base[pitch] + 20) & 0xFFFF, CAL_CLEAR: 1 << sensor}),
        ("CAL_CLEAR cleared", 7, {CAL_CLEAR: 0}),
        (f"calibration off, MOUNT_ROLL of sensor {sensor} rewritten", 0, {roll: (base[roll] - 20) & 0xFFFF}),
        ("calibration on again", 7, {}),
    ]
    for index, (text, ctrl, changes) in enumerate(steps[:int(options.get("frames", str(len(steps))))]):
        learned.update(changes)
        regs, mem = drive_regs(bench, drive, index, ctrl, learned, cal=cal_changes(options))
        bench.frame(regs, mem, f"{drive.describe(index)}: {text}")


def dropout_flow(bench, options):
    """A sensor dropping out for a read error, and the sensor count reduced and restored."""
    drive = Drive(options, 8)
    bench.timing(options.get("bus", "random"))
    sensor = int(options.get("sensor", "1"))
    count = drive.sensors
    fewer = max(1, count - 2)
    plan = [("", ()), ("", ()), (f"list read error on sensor {sensor}", (("list", sensor, 0),)), ("", ()),
            (f"SENSOR_COUNT {fewer}", ()), (f"SENSOR_COUNT {fewer}", ()), (f"SENSOR_COUNT {count} again", ()),
            ("", ())]
    for index, (text, errors) in enumerate(plan[:int(options.get("frames", str(len(plan))))]):
        regs, mem = drive_regs(bench, drive, index, cal_ctrl(options), cal=cal_changes(options))
        if text.startswith(f"SENSOR_COUNT {fewer}"):
            regs[reg.MODE] = (regs[reg.MODE] & ~0x70) | (fewer << 4)
        bench.frame(regs, mem, f"{drive.describe(index)} {text}", read_errors=errors)


def prior_turn_flow(bench, options):
    """One radar with the prior, frames straight and in turns (C4)."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    limit = 0.5 * 1.0
    frames = int(options.get("frames", "8"))
    straight = [index for index, frame in enumerate(drive.drive.frames) if abs(frame["lateral"]) < 0.3]
    turning = [index for index, frame in enumerate(drive.drive.frames) if abs(frame["lateral"]) > 2.0 * limit]
    require(straight and turning, "the drive has no straight part or no turn")
    chosen = sorted(straight[::max(1, len(straight) // (frames - frames // 2))][:frames - frames // 2] +
                    turning[::max(1, len(turning) // (frames // 2))][:frames // 2])
    results = []
    for position, number in enumerate(chosen):
        regs, mem = drive.drive.frame_input(number)
        if position % 2:
            regs, mem = relocate(regs, mem, BANK_OFFSET)
        regs.update(bench.cal_settings(cal_ctrl(options), cal_changes(options)))
        frame = drive.drive.frames[number]
        results.append(bench.frame(regs, mem, f"drive frame {number}, lateral {frame['lateral']:.2f} m/s^2"))
    flags = [cal_flags(result, 0) for result in results]
    require(any(flag & FLAG_ALAT_REFUSED for flag in flags), "no frame refused the prior in a turn")
    require(any(flag & FLAG_PRIOR_REF and flag & FLAG_UPDATED for flag in flags),
            "no frame updated against the prior")


def suspect_flow(bench, options):
    """Misaligned radars, one of them the monitor's suspect in some frame."""
    drive, results = drive_flow(bench, options)
    misaligned = {sensor for sensor, error in enumerate(drive.drive.errors) if any(error)}
    suspects = [result.fusion.suspect for result in results]
    print(f"prep_cal: misaligned {sorted(misaligned)}, suspects {suspects}", flush=True)
    require(any(suspect in misaligned for suspect in suspects), "no misaligned radar was the suspect")


def limit_flow(bench, options):
    """A small LIMIT holds the correction: LIMIT flag and MOUNT_MISALIGNED, then LIMIT raised.

    With LIMIT 0 and correctly mounted radars (C6) the LIMIT stays and no sensor may be flagged.
    """
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    frames = int(options.get("frames", "8"))
    small = int(options.get("limit", "6"), 0)
    step = int(options.get("step", "0x40"), 0)
    # Observe the axes early with a large variance threshold
    fast = {CAL_VAR_THR: 0x00FA0001}
    results = []
    for index in range(frames):
        limit = small if index < frames - 2 or not small else reg.SHADOW[CAL_STEP][0] >> 16
        cal = dict(fast)
        cal[CAL_STEP] = (limit << 16) | step
        regs, mem = drive_regs(bench, drive, index, cal_ctrl(options), cal=cal)
        results.append(bench.frame(regs, mem, f"{drive.describe(index)}, LIMIT {limit}"))
    cut = [sensor for sensor in range(drive.sensors) if any(cal_flags(result, sensor) & FLAG_LIMIT
                                                           for result in results)]
    print(f"prep_cal: LIMIT flags on sensors {cut}", flush=True)
    if small:
        require(cut, "no update set the LIMIT flag")
        require(any(result.sensors[sensor]["flags"] & hem_model.FLAG_MOUNT_MISALIGNED
                    for result in results for sensor in cut), "no MOUNT_MISALIGNED from the LIMIT flag")
    else:
        require(not cut, "LIMIT 0 flagged a correctly mounted radar")


def limit_lowered_flow(bench, options):
    """A correction near LIMIT, then LIMIT lowered: c returns by STEP per update with the LIMIT flag set."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    frames = int(options.get("frames", "10"))
    lowered = int(options.get("at", "6"))
    low = int(options.get("limit", "400"), 0)
    step = int(options.get("step", "0x100"), 0)
    high = reg.SHADOW[CAL_STEP][0] >> 16
    results = []
    for index in range(frames):
        limit = high if index < lowered else low
        cal = {CAL_VAR_THR: 0x00FA0001, CAL_STEP: (limit << 16) | step}
        regs, mem = drive_regs(bench, drive, index, cal_ctrl(options), cal=cal)
        results.append(bench.frame(regs, mem, f"{drive.describe(index)}, LIMIT {limit}"))
    sensor = int(options.get("sensor", "0"))
    yaws = [cal_corr(result, sensor)[0] for result in results]
    print(f"prep_cal: yaw corrections of sensor {sensor}: {yaws}", flush=True)
    require(abs(yaws[lowered - 1]) > low, f"the yaw correction of sensor {sensor} did not pass {low} before the change")
    require(any(abs(yaw) > low and cal_flags(result, sensor) & FLAG_LIMIT
                for yaw, result in zip(yaws[lowered:], results[lowered:])), "no LIMIT flag above the lowered LIMIT")


def lost_axes(results, sensors):
    """(frame, sensor, axes) of every update that drops axes observed at the frame before."""
    lost = []
    for sensor in range(sensors):
        flags = [cal_flags(result, sensor) for result in results]
        print(f"prep_cal: flags of sensor {sensor}: {[hex(flag) for flag in flags]}", flush=True)
        lost += [(index, sensor, flags[index - 1] & ~flags[index] & OBSERVED_AXES) for index in range(1, len(results))
                 if flags[index] & FLAG_UPDATED and flags[index - 1] & ~flags[index] & OBSERVED_AXES]
    print(f"prep_cal: observed axes lost at (frame, sensor, axes) {lost}", flush=True)
    return lost


def unobserve_flow(bench, options):
    """Axes observed under a large variance threshold, then lost again under a smaller one.

    From frame +at on, FORGET is 1 and CAL_VAR_THR is +var_thr (its reset value unless given).
    """
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    frames = int(options.get("frames", "10"))
    weak = int(options.get("at", "5"))
    ctrl = cal_ctrl(options)
    results = []
    for index in range(frames):
        cal = {CAL_VAR_THR: 0x00FA0001}
        text = drive.describe(index)
        if index >= weak:
            cal = {CAL_VAR_THR: int(options.get("var_thr", hex(reg.SHADOW[CAL_VAR_THR][0])), 0),
                   CAL_CTRL: (reg.SHADOW[CAL_CTRL][0] & ~FORGET_FIELD) | (1 << FORGET_SHIFT) | ctrl}
            text += f", FORGET 1, CAL_VAR_THR 0x{cal[CAL_VAR_THR]:08x}"
        regs, mem = drive_regs(bench, drive, index, ctrl, cal=cal)
        results.append(bench.frame(regs, mem, text))

    # Find an update that drops an axis observed at the update before
    lost = lost_axes(results, drive.sensors)
    require(lost, "no update lost an observed axis")


def forget_flow(bench, options):
    """An axis observed while the drive excites it and lost through forgetting alone once it stops.

    Every frame runs with the same calibration settings: FORGET +forget and CAL_VAR_THR +var_thr (their
    reset values unless given). Only the drive's own registers change from frame to frame.
    """
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    frames = int(options.get("frames", "8"))
    ctrl = cal_ctrl(options)
    cal = cal_changes(options)
    forget = int(options.get("forget", "8"), 0)
    cal[CAL_CTRL] = (reg.SHADOW[CAL_CTRL][0] & ~FORGET_FIELD & ~0x7) | (forget << FORGET_SHIFT) | ctrl
    frame_inputs = []
    results = []
    for index in range(frames):
        regs, mem = drive_regs(bench, drive, index, ctrl, cal=cal)
        frame_inputs.append((regs, mem))
        results.append(bench.frame(regs, mem, drive.describe(index) + f", FORGET {forget}"))

    # Find an axis that was observed, then dropped by an update
    lost = lost_axes(results, drive.sensors)
    require(lost, "no update lost an observed axis")

    # Run the same frames without forgetting, where no observed axis may be lost
    print("prep_cal: the same frames with FORGET 0", flush=True)
    kept = Model()
    kept_results = [kept.frame({**regs, CAL_CTRL: regs[CAL_CTRL] & ~FORGET_FIELD}, mem)
                    for regs, mem in frame_inputs]
    kept_lost = lost_axes(kept_results, drive.sensors)
    require(not kept_lost, "the drive loses an observed axis without forgetting too")
    require(all(cal_flags(kept_results[index], sensor) & axes == axes for index, sensor, axes in lost),
            "an axis lost with forgetting is not observed at the same frame without it")


def gate_flow(bench, options):
    """A wrong fit (the detections of one radar turned by 30 degrees) is rejected at the gate."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    sensor = int(options.get("sensor", "0"))
    wrong = int(options.get("at", "3"))
    results = []
    for index in range(int(options.get("frames", "6"))):
        regs, mem = drive_regs(bench, drive, index, cal_ctrl(options), cal=cal_changes(options))
        text = drive.describe(index)
        if index == wrong:
            rotate_list(regs, mem, sensor, 30.0)
            text += f", detections of sensor {sensor} turned by 30 degrees"
        results.append(bench.frame(regs, mem, text))
    require(cal_flags(results[wrong], sensor) & FLAG_GATED, "the wrong fit was not gated")


def bresp_flow(bench, options):
    """A write error on a calibration record, then records without error (C7)."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    wrong = int(options.get("at", "2"))
    for index in range(int(options.get("frames", "4"))):
        regs, mem = drive_regs(bench, drive, index, cal_ctrl(options), cal=cal_changes(options))
        text = drive.describe(index) + (", write error on the calibration record" if index == wrong else "")
        bench.frame(regs, mem, text, record_error=index == wrong)
        if index == wrong:
            bench.add("note any write clears the calibration counters")
            for offset, value in ((CAL_WR_ERR, 0x12345678), (CAL_STEPS, 0xFFFFFFFF)):
                bench.write(offset, value)
                bench.read(offset, 0)
                bench.model.cal = cal.counter_written(bench.model.cal, offset)


def illegal_flow(bench, options):
    """Calibration settings that refuse a START, then the same settings legal with CAL_EN clear."""
    drive = Drive(options, 2)
    bench.timing(options.get("bus", "random"))
    regs, mem = drive_regs(bench, drive, 0, 0x7)
    addr = regs[reg.CAL_REC_ADDR_LO]
    eps = regs[CAL_EPS]
    cases = [
        ("CAL_REC_ADDR_LO bit 4 with CAL_EN and REC_EN", {reg.CAL_REC_ADDR_LO: addr | 0x10}),
        ("CAL_REC_ADDR_LO bit 6 with CAL_EN and REC_EN", {reg.CAL_REC_ADDR_LO: addr | 0x40}),
        ("CAL_EPS with M zero and CAL_EN", {CAL_EPS: eps & 0xFF0000}),
    ]
    bench.load(mem)
    refused = 0
    for text, changes in cases:
        wrong = dict(regs)
        wrong.update(changes)
        legal, reason = hem_model.check_config(wrong)
        require(not legal, f"the model takes {text} as legal")
        refused += 1
        bench.add(f"note illegal: {text} ({reason})")
        bench.configure(wrong)
        bench.write(prep_frame.IRQ_STATUS, IRQ_ALL)
        bench.add("logclear")
        bench.add("start")
        bench.read(prep_frame.STATUS, 0x2)
        bench.add("idle 64")
        bench.read(prep_frame.STATUS, 0x2)
        bench.read(prep_frame.IRQ_STATUS, 0x2, IRQ_ALL)
        bench.read(prep_frame.ERR_CONFIG, refused)
        bench.read(prep_frame.FRAME_COUNT, 0)
        bench.read(CAL_STATUS, 0)
    regs_off = dict(regs)
    regs_off.update(cases[0][1])
    regs_off[CAL_CTRL] = (regs[CAL_CTRL] & ~0x7) | 0x6
    regs_off[CAL_EPS] = eps & 0xFF0000
    bench.frame(regs_off, mem, drive.describe(0) + ", CORR_EN and REC_EN with a misaligned record and no ridge, "
                "legal with CAL_EN clear")
    regs, mem = drive_regs(bench, drive, 1, 0x7)
    bench.frame(regs, mem, drive.describe(1) + ", calibration on")


def busy_flow(bench, options):
    """STARTs at once after FRAME_DONE while the step runs (C5)."""
    drive = Drive(options)
    bench.timing(options.get("bus", "random"))
    frames = int(options.get("frames", "6"))
    index = 0
    while index < frames:
        regs, mem = drive_regs(bench, drive, index, cal_ctrl(options), cal=cal_changes(options))
        first = bench.prepare(regs, mem, drive.describe(index))
        bench.start(first)
        if index + 1 < frames:
            regs, mem = drive_regs(bench, drive, index + 1, cal_ctrl(options), cal=cal_changes(options))
            bench.at_once(first, regs, mem, drive.describe(index + 1))
        else:
            bench.wait_frame(first)
            bench.check(first)
        index += 2


def chain_flow(bench, options):
    """Every START at once after FRAME_DONE, the write channel held off; the wait of each START is bounded.

    The records of every frame, and the images and read-outs of the last two, are compared.
    """
    drive = Drive(options)
    bench.timing(options.get("bus", "wr_stall"))
    frames = int(options.get("frames", "6"))
    ctrl = cal_ctrl(options)
    first = bench.prepare(*drive_regs(bench, drive, 0, ctrl), drive.describe(0))
    bench.start(first)
    bench.add(f"startar keep {LIMIT}")
    before = first
    for index in range(1, frames):
        second = bench.start_at_once(before, *drive_regs(bench, drive, index, ctrl), drive.describe(index),
                                     logclear=index == frames - 2)
        bench.add(f"startar {int(options.get('latency', '4000'))} {LIMIT}")
        first, before = before, second
    bench.finish_at_once(first, before)
    bench.add("steplen 4000")


def step_end_flow(bench, options):
    """STARTs aimed at the last cycles of a step and just after it (C5).

    The first run finds the cycle of the step's end from the START, under an
    AXI timing without random stalls. Every later run repeats that frame from
    reset and aims the next START at a cycle near the end of its step.
    """
    drive = Drive(options, 2)
    bench.timing("lat64")
    ctrl = cal_ctrl(options)
    frames = [drive_regs(bench, drive, index, ctrl) for index in range(2)]
    bench.frame(*frames[0], drive.describe(0) + ", finding the end of its step")
    bench.add("calib calend")
    for delta in (int(text) for text in options.get("at", "-3,-2,-1,0,1").split(",")):
        bench.reset(3)
        first = bench.prepare(*frames[0], drive.describe(0))
        bench.start(first)
        bench.at_once(first, *frames[1], f"{drive.describe(1)}, START {delta} cycles from the end of the step",
                      aim=delta)


def reset_flow(bench, options):
    """Reset in mid-step and in mid-frame, each followed by the drive from a cleared state."""
    drive = Drive(options, 9)
    bench.timing(options.get("bus", "random"))
    bench.add("note calibration registers after the first reset")
    bench.reset_values()
    ctrl = cal_ctrl(options)
    interruptions = (
        (", reset while its step runs", (f"wait_irq {LIMIT}", f"read {CAL_STATUS:03x} {STATUS_BUSY:08x} "
                                          f"{STATUS_BUSY:08x} CAL_STATUS"), 5),
        (", reset during its list reads", ("wait_ar 3 200000",), 4),
        None,
    )
    index = 0
    for interruption in interruptions:
        for _ in range(2):
            regs, mem = drive_regs(bench, drive, index, ctrl)
            bench.frame(regs, mem, drive.describe(index))
            index += 1
        if interruption is None:
            break
        text, lines, hold = interruption
        regs, mem = drive_regs(bench, drive, index, ctrl)
        bench.start(bench.prepare(regs, mem, drive.describe(index) + text))
        for line in lines:
            bench.add(line)
        bench.reset(hold)
        index += 1


def latency_flow(bench, options, settings=None, text=""):
    """Full-size frames with calibration and correction on, the second STARTed at once (C5).

    settings, when given, returns further registers of each frame, and text names them in the notes.
    """
    bench.timing("lat64")
    overrides = {key: prep_frame.SCENE_ONLY.get(key, prep_frame.OVERRIDES.get(key))(options[key])
                 for key in ("vehicle_sensors", "vehicle_fraction", "vehicle_ratio", "prior_error", "outlier_fraction",
                             "seed_reg", "speed")
                 if key in options}
    scene = scenes.generate(options.get("scene", "static"), int(options.get("seed", "99")), sensors=6, n=4096,
                            mode="3d", budget=256, early_stop=False, **overrides)
    prep_frame.apply_registers(scene.regs, {key: options[key] for key in ("spread_cos",) if key in options})
    ctrl = cal_ctrl(options)

    def frame_regs():
        regs = dict(scene.regs)
        if ctrl is not None:
            regs.update(bench.cal_settings(ctrl))
        if settings is not None:
            regs.update(settings())
        return regs

    first = bench.prepare(frame_regs(), scene.mem, f"6 x 4,096 detections of a {scene.kind} scene, 3-D, budget 256"
                          + text)
    if "out" in options:
        out = (first.ego_words[7] >> 24) & 0x3F
        require(out == int(options["out"], 16), f"the relabel set is 0x{out:02x}, not 0x{options['out']}")
        print(f"prep_cal: the relabel set is 0x{out:02x}", flush=True)
    bench.start(first)
    limit = int(options.get("latency", "150000"))
    second = bench.at_once(first, frame_regs(), scene.mem, "the same lists at once after FRAME_DONE" + text,
                           same_memory=True, latency=limit)
    bench.add(f"latency {limit}")
    return first, second


class FilterBench(prep_kf.Bench):
    """The twist filter's bench with calibration, correction and records in every frame."""

    def __init__(self, out, options, calibration):
        super().__init__(out, options)
        self.calibration = calibration
        self.records = []
        self.last = None
        self.add(f"calregion {REC_BASE:x} {REC_SIZE:x}")

    def begin(self, *args, **kwargs):
        super().begin(*args, **kwargs)
        self.add("calclear")
        self.records = []

    def scene(self, when, seed, **extra):
        scene = super().scene(when, seed, **extra)
        scene.regs.update(self.calibration.cal_settings(0x7))
        self.calibration.rec_index += 1
        return scene

    def frame(self, *args, **kwargs):
        result = super().frame(*args, **kwargs)
        if result.cal_record is not None:
            self.records.append(result.cal_record)
        self.last = result
        return result

    def check_calibration(self):
        """The records of the run in write order and the read-outs after its last step."""
        check_records(self, f"cal_records_{self.run}.txt", self.records)
        for offset, value in sorted(self.last.cal_readouts.items()):
            self.read(offset, value, name=reg.register_name(offset))


def filter_flow(bench, options):
    """The twist filter and the calibration in every frame: both records, in either order, against the model."""
    settings = {"seed": options.get("seed", "1"), "sensors": options.get("sensors", "4"), "n": options.get("n", "48"),
                "mode": options.get("mode", "3d"), "frames": options.get("frames", "5")}
    filtered = FilterBench(bench.out, settings, bench)
    for bus in options.get("buses", "random").split(","):
        prep_kf.run_stream(filtered, settings, bus, (0, 200))
        filtered.finish(beats_minimum=1, out_drop=0)
        filtered.check_calibration()
    bench.script = filtered.script


FLOWS = {
    "drive": drive_flow,
    "cold_drive": cold_drive_flow,
    "determinism": determinism_flow,
    "toggle": toggle_flow,
    "mount": mount_flow,
    "dropout": dropout_flow,
    "prior_turn": prior_turn_flow,
    "suspect": suspect_flow,
    "limit": limit_flow,
    "gate": gate_flow,
    "unobserve": unobserve_flow,
    "forget": forget_flow,
    "bresp": bresp_flow,
    "illegal": illegal_flow,
    "filter": filter_flow,
    "busy": busy_flow,
    "chain": chain_flow,
    "limit_lowered": limit_lowered_flow,
    "step_end": step_end_flow,
    "reset": reset_flow,
    "latency": latency_flow,
}


def main():
    parser = argparse.ArgumentParser(description="Write the script, memory images and expected results of a "
                                     "mount autocalibration top-level test.")
    parser.add_argument("--out", required=True, help="test folder")
    arguments, rest = parser.parse_known_args()
    options = prep_frame.read_plusargs(rest, "prep_cal", FLOW_KEYS)
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    flow = options.get("flow", "drive")
    if flow not in FLOWS:
        raise SystemExit(f"prep_cal: unknown flow {flow}")
    print(f"prep_cal: flow {flow}, options {options}", flush=True)
    bench = Bench(out, options)
    FLOWS[flow](bench, options)
    bench.save()
    print(f"prep_cal: {len(bench.script.lines)} script lines, {bench.script.frames} frames checked", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
