#!/usr/bin/env python3
"""Top-level test preparation."""

import argparse
import random
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import hem_model, scenes  # noqa: E402

# Control, counter and read-out registers
ID, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE, FRAME_COUNT, FRAME_CYCLES = 0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018
MODE, BUDGET, SEED, DESC_ADDR_LO, EGO_ADDR_LO = 0x040, 0x044, 0x048, 0x04C, 0x054
INLIER_THR, MOVE_THR, ALIAS_STEP, MIN_INLIERS = 0x068, 0x06C, 0x088, 0x090
RF_BASE, RF_STRIDE, RF_WORDS = 0x400, 0x40, 11
ERR_BUSY, ERR_CONFIG, ERR_DESC, ERR_RRESP, ERR_BRESP = 0x200, 0x204, 0x208, 0x20C, 0x210
VUNAMB = 0x118
SENSORS = 6

NAMES = {
    ID: "ID", CTRL: "CTRL", STATUS: "STATUS", IRQ_STATUS: "IRQ_STATUS", IRQ_ENABLE: "IRQ_ENABLE",
    FRAME_COUNT: "FRAME_COUNT", FRAME_CYCLES: "FRAME_CYCLES", 0x040: "MODE", 0x044: "BUDGET", 0x048: "SEED",
    0x04C: "DESC_ADDR_LO", 0x050: "DESC_ADDR_HI", 0x054: "EGO_ADDR_LO", 0x058: "EGO_ADDR_HI",
    0x05C: "GATE_RANGE", 0x060: "GATE_SNR", 0x064: "GATE_ELEV", 0x068: "INLIER_THR", 0x06C: "MOVE_THR",
    0x070: "SPREAD_COS", 0x074: "COND_THR", 0x078: "SPAN_MIN", 0x07C: "PRIOR_SPEED", 0x080: "PRIOR_YAW",
    0x084: "ENVELOPE", 0x088: "ALIAS_STEP", 0x08C: "CONSENSUS", 0x090: "MIN_INLIERS", 0x094: "NOISE_VAR",
    0x098: "HUBER", 0x09C: "MONITOR", 0x0A0: "MONITOR_THR",
    0x200: "ERR_BUSY", 0x204: "ERR_CONFIG", 0x208: "ERR_DESC", 0x20C: "ERR_RRESP", 0x210: "ERR_BRESP",
    0x220: "DROP_INVALID", 0x224: "DROP_RANGE", 0x228: "DROP_SNR", 0x22C: "DROP_ELEV",
}
for _sensor in range(SENSORS):
    for _offset, _name in enumerate(("MOUNT_X", "MOUNT_Y", "MOUNT_Z", "MOUNT_YAW", "MOUNT_PITCH", "MOUNT_ROLL",
                                     "VUNAMB")):
        NAMES[0x100 + 0x20 * _sensor + 4 * _offset] = f"{_name}.s{_sensor}"
    for _offset, _name in enumerate(("R_VX", "R_VY", "R_VZ", "R_FIT", "R_SETS", "R_SPAN", "R_YAW_ERR")):
        NAMES[0x300 + 0x20 * _sensor + 4 * _offset] = f"{_name}.s{_sensor}"
    for _offset, _name in enumerate(("RF_VX", "RF_VY", "RF_VZ", "RF_VAR", "RF_STAT", "RF_COV_XX", "RF_COV_XY",
                                     "RF_COV_XZ", "RF_COV_YY", "RF_COV_YZ", "RF_COV_ZZ")):
        NAMES[RF_BASE + RF_STRIDE * _sensor + 4 * _offset] = f"{_name}.s{_sensor}"

# Reset value and implemented bits of every readable register
RESET = {
    ID: (0x454D0103, 0xFFFFFFFF), CTRL: (0, 0xFFFFFFFF), STATUS: (0, 0xFFFFFFFF), IRQ_STATUS: (0, 0xFFFFFFFF),
    IRQ_ENABLE: (0, 0x3F), FRAME_COUNT: (0, 0xFFFFFFFF), FRAME_CYCLES: (0, 0xFFFFFFFF),
    0x040: (0x10, 0x37F), 0x044: (0x100, 0x1FF), 0x048: (0, 0xFFFFFFFF), 0x04C: (0, 0xFFFFFFFF),
    0x050: (0, 0xFF), 0x054: (0, 0xFFFFFFFF), 0x058: (0, 0xFF), 0x05C: (0xFFFF0000, 0xFFFFFFFF),
    0x060: (0, 0xFFFF), 0x064: (0x4000, 0xFFFF), 0x068: (0x80, 0x3FFF), 0x06C: (0x100, 0x3FFF),
    0x070: (0x1F839, 0x3FFFF), 0x074: (0x800, 0xFFFF), 0x078: (0x104, 0x3F3F), 0x07C: (0, 0xFFFFF),
    0x080: (0, 0xFFFFF), 0x084: (0x800, 0xFFFFF), 0x088: (0, 0xFFFF), 0x08C: (0x4D20, 0xFFFF),
    0x090: (8, 0x1FFF), 0x094: (0x10, 0xFFFF), 0x098: (0x40, 0x3FFF), 0x09C: (0x0A000004, 0xFFFF000F),
    0x0A0: (0xB6, 0xFFFF),
    0x200: (0, 0xFFFFFFFF), 0x204: (0, 0xFFFFFFFF), 0x208: (0, 0xFFFFFFFF), 0x20C: (0, 0xFFFFFFFF),
    0x210: (0, 0xFFFFFFFF), 0x220: (0, 0xFFFF), 0x224: (0, 0xFFFF), 0x228: (0, 0xFFFF), 0x22C: (0, 0xFFFF),
}
for _sensor in range(SENSORS):
    for _offset in range(7):
        RESET[0x100 + 0x20 * _sensor + 4 * _offset] = (0, 0xFFFF)
        RESET[0x300 + 0x20 * _sensor + 4 * _offset] = (0, 0xFFFFFFFF)
    for _offset in range(RF_WORDS):
        RESET[RF_BASE + RF_STRIDE * _sensor + 4 * _offset] = (0, 0xFFFFFFFF)
SHADOW = sorted(offset for offset in RESET if 0x040 <= offset < 0x1C0)
READ_ONLY = [ID, STATUS, FRAME_COUNT, FRAME_CYCLES, 0x220, 0x224, 0x228, 0x22C] + \
    [offset for offset in RESET if offset >= 0x300]
UNMAPPED = [0x01C, 0x03C, 0x0A4, 0x0FC, 0x11C, 0x1BC, 0x1C0, 0x1FC, 0x214, 0x21C, 0x230, 0x2FC, 0x31C, 0x3C0,
            0x3FC, 0x42C, 0x43C, 0x56C, 0x580, 0xFFC]

# Bus timing presets: read latency range, then stall percentages on AR, R, AW, W, B
BUS = {
    "fast": (1, 2, 0, 0, 0, 0, 0),
    "random": (1, 64, 15, 15, 15, 15, 15),
    "stall": (1, 32, 50, 50, 50, 50, 50),
    "lat64": (64, 64, 0, 0, 0, 0, 0),
    "slow": (48, 96, 25, 25, 25, 25, 25),
    "zero": (0, 0, 0, 0, 0, 0, 0),
    "extreme": (100, 300, 80, 80, 80, 80, 80),
}
TIMING_KEYS = ("rd_lat_min", "rd_lat_max", "ar_stall", "r_gap", "aw_stall", "w_stall", "b_gap")

# Scene overrides and how to read them
OVERRIDES = {
    "sensors": int, "mode": str, "budget": int, "seed_reg": int, "noise": float, "outlier_fraction": float,
    "speed": float, "yaw_rate": float, "vz": float, "pitch_rate": float, "prior_error": float, "alias_k": int,
    "gate_fraction": float, "vunamb": float, "unfold": lambda text: text == "1", "prior": lambda text: text == "1",
    "early_stop": lambda text: text == "1",
    "n": lambda text: [int(part) for part in text.split(",")] if "," in text else int(text),
    "desc_errors": lambda text: [None if part == "none" else part for part in text.split(",")],
}
# Register overrides applied after the scene is generated
REGISTER_OPTIONS = {
    "inlier_thr": INLIER_THR, "move_thr": MOVE_THR, "spread_cos": 0x070, "cond_thr": 0x074, "span_min": 0x078,
    "envelope": 0x084, "alias_step": ALIAS_STEP, "consensus": 0x08C, "min_inliers": MIN_INLIERS,
    "noise_var": 0x094, "huber": 0x098, "monitor": 0x09C, "monitor_thr": 0x0A0,
}
SCENE_ONLY = {
    "el_follow": float, "snr_max": float, "layout": str, "vehicle_ratio": float,
    "vehicle_sensors": lambda text: tuple(int(part) for part in text.split(",")),
    "vehicle_fraction": lambda text: tuple(float(part) for part in text.split(":")) if ":" in text else float(text),
    "mount_error": lambda text: tuple((int(part.split(":")[0]), float(part.split(":")[1])) for part in text.split(",")),
}
FLOW_KEYS = ("flow", "gaps", "buses", "sweep", "part", "exokay", "kinds", "overlap", "ignored_bits", "kind",
             "scene_seed", "seed", "bus", "frames", "rerr", "werr", "at", "limit", "latency",
             "random_init", "wall", "truth_sigma", "twist_tol", "twist_sensors",
             "expect") + TIMING_KEYS + tuple(REGISTER_OPTIONS)


def read_plusargs(words, tool, allowed):
    """Options of a test from its plusargs, each key one of allowed."""
    options = {}
    for word in words:
        if not word.startswith("+"):
            raise SystemExit(f"{tool}: '{word}' is not a plusarg")
        key, _, value = word[1:].partition("=")
        if key not in allowed:
            raise SystemExit(f"{tool}: unknown option +{key}")
        options[key] = value
    return options


class Script:
    def __init__(self, out):
        self.out = out
        self.lines = []
        self.frames = 0

    def add(self, text):
        self.lines.append(text)

    def write(self, offset, value, strobe=0xF):
        self.add(f"write {offset:03x} {value & 0xFFFFFFFF:08x} {strobe:x}")

    def read(self, offset, value, mask=0xFFFFFFFF):
        self.add(f"read {offset:03x} {value & 0xFFFFFFFF:08x} {mask:08x} {NAMES.get(offset, hex(offset))}")

    def save(self):
        (self.out / "script.txt").write_text("\n".join(self.lines) + "\n")


def timing_of(options, preset=None):
    values = list(BUS[preset or options.get("bus", "random")])
    for index, key in enumerate(TIMING_KEYS):
        if key in options:
            values[index] = int(options[key])
    return values


def write_memory(out, name, memory):
    with open(out / name, "w") as image:
        for addr, value in memory.beats():
            image.write(f"{addr:010x} {value:032x}\n")


def error_address(scene, kind, sensor, index):
    """Start address of the chosen burst, by the burst split rule.

    'relist' and 'relabel' name the bursts of the second read and the second
    label write of a sensor that the prior vote leaves out, at the same
    addresses as the first.
    """
    meta = scene.meta
    if kind == "desc":
        return meta["desc_addr"], 0
    if kind == "ego":
        return meta["ego_addr"], 0
    if kind not in ("list", "label", "relist", "relabel"):
        raise SystemExit(f"prep_frame: unknown error kind {kind}")
    count = scene.truth["sensors"][sensor]["count"]
    if kind in ("list", "relist"):
        bursts = hem_model.burst_split(meta["list_addr"][sensor], count)
    else:
        bursts = hem_model.burst_split(meta["label_addr"][sensor], (count + 3) // 4)
    if index == "mid":
        index = len(bursts) // 2
    elif index == "last":
        index = len(bursts) - 1
    index = int(index)
    if not 0 <= index < len(bursts):
        raise SystemExit(f"prep_frame: {kind} burst {index} of sensor {sensor} does not exist")
    return bursts[index][0], index


def parse_errors(scene, text):
    """'kind:sensor:burst,...' to model tuples and burst addresses.

    The burst of a second read or write ('relist', 'relabel') is armed with a
    skip count of one, so that the first burst at its address passes.
    """
    items = []
    addresses = []
    for part in filter(None, (text or "").split(",")):
        fields = part.split(":") + ["0", "0"]
        kind, sensor, index = fields[:3]
        sensor = int(sensor)
        addr, index = error_address(scene, kind, sensor, index)
        skip = 1 if kind in ("relist", "relabel") else 0
        if len(fields) > 5 and kind in ("list", "relist"):
            beat = int(fields[3])
            items.append((kind, sensor, index, beat))
            addresses.append(f"{addr:x} {beat}" + (f" {skip}" if skip else ""))
        elif kind == "relist":
            items.append((kind, sensor, index))
            addresses.append(f"{addr:x} -1 {skip}")
        else:
            items.append((kind, sensor, index))
            addresses.append(f"{addr:x}" + (f" {skip}" if skip else ""))
    return items, addresses


def expected_words(result, ego_addr):
    """Expected writes as named 32-bit words, labels in sensor order, then the ground and ego records."""
    words = {}
    for addr, value in result.writes.items():
        word = words.setdefault(addr & ~3, [0, 0])
        word[0] |= value << (8 * (addr & 3))
        word[1] |= 1 << (addr & 3)
    named = []
    record = getattr(result, "ground_record", None)
    for addr, (value, mask) in words.items():
        if ego_addr <= addr < ego_addr + 128:
            named.append(("ego", 0, (addr - ego_addr) // 4, addr, value, mask))
            continue
        if record is not None and record[0] <= addr < record[0] + 16 * len(record[1]):
            named.append(("ground", (addr - record[0]) // 16, (addr - record[0]) % 16 // 4, addr, value, mask))
            continue
        for sensor in sorted(result.label_addr, reverse=True):
            base = result.label_addr[sensor]
            if base <= addr < base + 4 * len(result.labels[sensor]):
                named.append(("label", sensor, (addr - base) // 4, addr, value, mask))
                break
        else:
            named.append(("other", 0, 0, addr, value, mask))
    order = {"label": 0, "ground": 1, "ego": 2, "other": 3}
    named.sort(key=lambda item: (order[item[0]], item[1], item[2], item[3]))
    return named


def configure(script, regs):
    script.write(IRQ_STATUS, 0x7)
    for offset in (ERR_BUSY, ERR_CONFIG, ERR_DESC, ERR_RRESP, ERR_BRESP):
        script.write(offset, 0)
    for offset in sorted(regs):
        script.write(offset, regs[offset])
    script.write(IRQ_ENABLE, 0x1)


def relabel_set(result):
    """Sensors of the relabel set, from TWIST_STATUS bits 29:24, ascending."""
    mask = (result.ego_words[7] >> 24) & 0x3F
    return [sensor for sensor in range(SENSORS) if (mask >> sensor) & 1]


def expected_bursts(regs, memory, result, read_errors):
    """Read and write bursts of a frame in issue order, by the burst split rule.

    The relabel passes of the sensors of the relabel set read their
    lists again after every first read, and write their labels again after
    every first label burst, in ascending sensor order. A relabel pass whose
    second read gets an error writes no label.
    """
    desc_addr = regs.get(DESC_ADDR_LO, 0) | (regs.get(DESC_ADDR_LO + 4, 0) << 32)
    ego_addr = regs.get(EGO_ADDR_LO, 0) | (regs.get(EGO_ADDR_LO + 4, 0) << 32)
    sensor_count = (regs.get(MODE, RESET[MODE][0]) >> 4) & 7
    bursts = [("R", desc_addr, sensor_count)]
    lists = {}
    if not any(item[0] == "desc" for item in read_errors):
        for sensor in range(sensor_count):
            descriptor = hem_model.parse_descriptor(memory.read_beat(desc_addr + 16 * sensor))
            if not descriptor["error"]:
                lists[sensor] = hem_model.burst_split(descriptor["list_addr"], descriptor["count"])
                bursts += [("R", addr, beats) for addr, beats in lists[sensor]]

    # Second reads of the relabel passes
    relabeled = [sensor for sensor in relabel_set(result) if sensor in lists and sensor in result.labels]
    for sensor in relabeled:
        bursts += [("R", addr, beats) for addr, beats in lists[sensor]]

    label_bursts = {}
    for sensor in sorted(result.labels):
        count = len(result.labels[sensor])
        label_bursts[sensor] = hem_model.burst_split(result.label_addr[sensor], (count + 3) // 4)
        bursts += [("W", addr, beats) for addr, beats in label_bursts[sensor]]

    # Second label writes, except after an error in the second read
    refused = {item[1] for item in read_errors if item[0] == "relist" and item[2] < len(lists.get(item[1], ()))}
    for sensor in relabeled:
        if sensor not in refused:
            bursts += [("W", addr, beats) for addr, beats in label_bursts[sensor]]
    bursts.append(("E", ego_addr, 8))
    return bursts


def run_model(regs, memory, frame_number, read_errors=(), write_errors=(), monitor=None):
    """Model of one frame. monitor is the previous result of the same run since reset, or None.

    The monitor and calibration states are carried over from that result.
    """
    began = time.time()
    state = monitor.monitor_state if monitor is not None else None
    cal_state = monitor.cal_state if monitor is not None else None
    result = hem_model.run_frame(regs, memory, frame_number=frame_number, read_error_bursts=read_errors,
                                 write_error_bursts=write_errors, monitor_state=state, cal_state=cal_state)
    result.bursts = expected_bursts(regs, memory, result, read_errors)
    print(f"model frame {frame_number}: {len(result.writes)} bytes written, {time.time() - began:.1f} s", flush=True)
    for sensor, trail in enumerate(result.sensors):
        print(f"  sensor {sensor}: N {trail['N']} A {trail['A']} H {trail['H']} I {trail['I']} "
              f"inliers {trail['inliers']} flags 0x{trail['flags']:02x} winner {trail['winner']}", flush=True)
        refined = trail.get("refiner")
        if refined is not None and refined.refined:
            print(f"    refined {refined.vel} n {refined.inliers} var {refined.var} fixed {refined.fixed} "
                  f"usable {int(refined.usable)}", flush=True)
    if getattr(result, "fusion", None) is not None:
        print(f"  twist {result.fusion.twist} status 0x{result.fusion.status_word:08x}", flush=True)
    return result


def check_frame(script, result, ego_addr, limit, status_extra=0, irq_extra=0, counters=None):
    """Wait for the frame, then compare the interrupt, the written image and the read-outs."""
    script.frames += 1
    name = f"expect_{script.frames}.txt"
    with open(script.out / name, "w") as expect:
        for kind, sensor, index, addr, value, mask in expected_words(result, ego_addr):
            expect.write(f"{kind} {sensor} {index} {addr:010x} {value:08x} {mask:x}\n")
    readouts = dict(result.readouts)
    readouts[STATUS] = readouts[STATUS] | status_extra
    for offset, value in (counters or {}).items():
        readouts[offset] = value
    axi_error = readouts[STATUS] & 0x8
    status = 0x1 | irq_extra | (0x4 if axi_error else 0)
    script.add(f"done {limit}")
    script.read(IRQ_STATUS, status)
    script.write(IRQ_STATUS, 0x6)
    script.read(IRQ_STATUS, 0x1)
    script.add("irq 1")
    if axi_error:
        script.write(IRQ_STATUS, 0x1)
        script.write(IRQ_ENABLE, 0x4)
        script.add("irq 0")
    script.write(IRQ_STATUS, 0x7)
    script.add("irq 0")
    script.write(IRQ_ENABLE, 0x1)
    script.add(f"expect {name}")
    bursts = f"bursts_{script.frames}.txt"
    with open(script.out / bursts, "w") as sequence:
        for kind, addr, beats in result.bursts:
            sequence.write(f"{kind} {addr:010x} {beats}\n")
    script.add(f"bursts {bursts}")
    for offset in sorted(readouts):
        script.read(offset, readouts[offset])
    script.add("cycles")


def describe(scene):
    params = scene.meta["params"]
    counts = [sensor["count"] for sensor in scene.truth["sensors"]]
    text = (f"{scene.kind} seed {scene.seed}: {params['sensors']} sensors, counts {counts}, {params['mode']}, "
            f"unfold {int(params['unfold'])}, prior {int(params['prior'])}, budget {params['budget']}")
    for sensor, degrees in params["mount_error"]:
        text += f", sensor {sensor} mounted {degrees:+g} deg from MOUNT_YAW"
    return text


def scene_of(options, **extra):
    overrides = {key: OVERRIDES[key](value) for key, value in options.items() if key in OVERRIDES}
    overrides.update({key: SCENE_ONLY[key](value) for key, value in options.items() if key in SCENE_ONLY})
    overrides.update(extra)
    seed = int(options.get("scene_seed", options.get("seed", "1")))
    scene = scenes.generate(options.get("kind", "static"), seed, **overrides)
    apply_registers(scene.regs, options)
    return scene


def apply_registers(regs, options):
    """Register values given as options, written over the scene's own."""
    for key, offset in REGISTER_OPTIONS.items():
        if key in options:
            regs[offset] = int(options[key], 0)
    legal, reason = hem_model.check_config(regs)
    if not legal:
        raise SystemExit(f"prep_frame: the options make the configuration illegal ({reason})")


def check_truth(scene, result, sigmas):
    """Refined velocity of every usable sensor against the scene's truth.

    The allowance of a component is the given number of standard deviations
    from the model's own covariance, plus one velocity LSB.
    """
    worst = 0.0
    usable = 0
    for sensor, trail in enumerate(result.sensors):
        refined = trail["refiner"]
        if not refined.usable:
            continue
        usable += 1
        truth = scene.truth["sensors"][sensor]["velocity"]
        for component in range(3 if refined.m == 3 else 2):
            variance = refined.cov[(0, 3, 5)[component]] / 2.0 ** 24
            allowance = sigmas * max(variance, 0.0) ** 0.5 + 1.0 / 2048
            error = abs(refined.vel[component] / 2048.0 - truth[component])
            worst = max(worst, error / allowance)
            print(f"  sensor {sensor} component {component}: refined {refined.vel[component] / 2048.0:.4f} m/s, "
                  f"truth {truth[component]:.4f} m/s, error {1000 * error:.2f} mm/s, "
                  f"allowed {1000 * allowance:.2f} mm/s", flush=True)
    if not usable:
        raise SystemExit("prep_frame: no usable sensor to compare with the truth")
    if worst > 1.0:
        raise SystemExit(f"prep_frame: a refined velocity is {worst:.2f} times its allowance from the truth")
    print(f"prep_frame: refined velocities within {worst:.2f} of their allowance from the truth", flush=True)


def check_twist(scene, result, tolerance, sensors):
    """Fused vx against the scene's speed, and the number of sensors of the twist."""
    vx = result.fusion.twist[0] / 1024
    error = vx - scene.truth["speed"]
    count = (result.fusion.status_word >> 12) & 7
    print(f"prep_frame: fused vx {vx:.4f} m/s, truth {scene.truth['speed']:.4f} m/s, error {1000 * error:+.1f} mm/s, "
          f"{count} sensors of the twist {result.fusion.members}", flush=True)
    if abs(error) > tolerance:
        raise SystemExit(f"prep_frame: fused vx is {abs(error):.4f} m/s from the truth, allowed {tolerance} m/s")
    if sensors is not None and count != sensors:
        raise SystemExit(f"prep_frame: {count} sensors of the twist, expected {sensors}")


def signed32(value):
    return value - (1 << 32) if value & 0x80000000 else value


def signed20(value):
    return value - (1 << 20) if value & 0x80000 else value


def label_truth(scene, result, sensor):
    """Labels of one sensor against the true stationary curve, as (right, judged).

    A return within one noise sigma of the curve is right when labeled
    stationary, and one beyond four sigma when labeled moving or ambiguous.
    The stationary threshold at reset lies at five sigma and the moving
    threshold at ten, so a return in between is ambiguous by design. With
    unfolding on, the distance is taken modulo the Doppler period, as the
    labeler takes it. Gated records and returns in between are not judged.
    """
    params = scene.meta["params"]
    sigma = scene.truth["sigma"]
    period = 2.0 * params["vunamb"] if params["unfold"] else 0.0
    right = 0
    judged = 0
    for truth, word in zip(scene.truth["sensors"][sensor]["detections"], result.labels[sensor]):
        klass = word & 3
        if truth["gate"] is not None or klass == hem_model.CLASS_GATED:
            continue
        distance = truth["measured_doppler"] - truth["stationary_doppler"]
        if period:
            distance -= period * round(distance / period)
        if abs(distance) <= sigma:
            judged += 1
            right += klass == hem_model.CLASS_STATIONARY
        elif abs(distance) > 4.0 * sigma:
            judged += 1
            right += klass in (hem_model.CLASS_MOVING, hem_model.CLASS_AMBIGUOUS)
    return right, judged


# Share of the judged labels of a sensor that must be right
LABEL_TRUTH_SHARE = 0.98

# Expected outcomes that name sensors
SENSOR_OUTCOMES = ("rejected", "prior_kept", "usable", "low_consensus", "relabel_own", "relabel_twist", "truth",
                   "kept")


def outcome_verdict(scene, result, item):
    """(passed, text) of one expected outcome NAME or NAME:ARGUMENT, with sensors joined by '+'."""
    ego = result.ego_words
    status = ego[7]
    held = (status >> 16) & 0x1F
    noise = 0.05
    vx = signed32(ego[2]) / 1024.0
    vy = signed32(ego[3]) / 1024.0
    yaw_rate = signed32(ego[5]) / 1024.0
    yaw_sigma = max(signed32(ego[20]), 0) ** 0.5 / 4096.0
    flags = [trail["flags"] for trail in result.sensors]
    name, _, argument = item.partition(":")
    sensors = [int(part) for part in argument.split("+")] if argument and name in SENSOR_OUTCOMES else []
    if name == "fallback_2d":
        return all(flag & 0x81 == 0x81 for flag in flags), "every sensor has DEGENERATE and FALLBACK_2D"
    if name == "vx_truth":
        return (status & 1 and abs(vx - scene.truth["speed"]) <= noise,
                f"the twist is valid and VX is within {noise} m/s of the truth")
    if name == "vz_held":
        return (held >> 2) & 1, "vz is held (TWIST_STATUS bit 18)"
    if name == "vy_held_or_zero":
        return (held >> 1) & 1 or abs(vy) <= noise, f"vy is held (TWIST_STATUS bit 17) or within {noise} m/s of 0"
    if name == "yaw_held_or_3sigma":
        return ((held >> 3) & 1 or abs(yaw_rate - scene.truth["yaw_rate"]) <= 3.0 * yaw_sigma,
                "the yaw rate is held (TWIST_STATUS bit 19) or within 3 sigma of the truth")
    if name == "vy":
        # The scenes give the body no lateral velocity at the vehicle origin
        limit = float(argument)
        return ((held >> 1) & 1 or abs(vy) <= limit,
                f"vy is held (TWIST_STATUS bit 17) or within {limit} m/s of the truth 0 (VY {vy:.4f} m/s)")
    if name == "vy_solved":
        limit = float(argument)
        return (not (held >> 1) & 1 and abs(vy) <= limit,
                f"vy is solved (TWIST_STATUS bit 17 clear) and within {limit} m/s of the truth 0 (VY {vy:.4f} m/s)")
    if name == "yaw_prior":
        prior = signed20(scene.regs.get(0x080, 0) & 0xFFFFF)
        return ((held >> 3) & 1 and signed32(ego[5]) == prior,
                f"the yaw rate is held (TWIST_STATUS bit 19) at PRIOR_YAW ({prior / 1024.0:.4f} deg/s)")
    if name == "out":
        mask = int(argument, 16)
        return ((status >> 24) & 0x3F) == mask, f"TWIST_STATUS bits 29:24 are 0x{mask:02x}"
    if name == "left_out":
        mask = int(argument, 16)
        return ((status >> 2) & 0x3F) == mask, f"TWIST_STATUS bits 7:2 (left out by the vote) are 0x{mask:02x}"
    if name in ("relabel_own", "relabel_twist"):
        against = "w" if name == "relabel_own" else "p"
        whose = "their own velocity" if against == "w" else "the twist's prediction"
        return (all(result.fusion.relabel_against.get(sensor) == against for sensor in sensors),
                f"sensors {sensors} are labeled again against {whose}")
    if name == "rejected":
        return (all(flags[sensor] & hem_model.FLAG_PRIOR_REJECTED for sensor in sensors),
                f"sensors {sensors} have PRIOR_REJECTED")
    if name == "prior_kept":
        return (not any(flags[sensor] & hem_model.FLAG_PRIOR_REJECTED for sensor in sensors),
                f"sensors {sensors} have PRIOR_REJECTED clear")
    if name == "usable":
        return (not any(flags[sensor] & hem_model.FLAG_LOW_CONSENSUS for sensor in sensors),
                f"sensors {sensors} have LOW_CONSENSUS clear")
    if name == "low_consensus":
        return (all(flags[sensor] & hem_model.FLAG_LOW_CONSENSUS for sensor in sensors),
                f"sensors {sensors} have LOW_CONSENSUS")
    if name == "kept":
        # A read error in the second read leaves the labels of the first pass
        kept = all(result.labels[sensor] == result.first_labels[sensor] and result.relabel[sensor]["read_error"]
                   for sensor in sensors)
        return kept, f"sensors {sensors} keep the labels of their first pass after a read error in the second read"
    if name == "truth":
        texts = []
        passed = True
        for sensor in sensors:
            right, judged = label_truth(scene, result, sensor)
            share = right / judged if judged else 0.0
            passed = passed and judged > 0 and share >= LABEL_TRUTH_SHARE
            texts.append(f"sensor {sensor} {right} of {judged} ({100.0 * share:.1f} %)")
        return passed, (f"at least {100.0 * LABEL_TRUTH_SHARE:.0f} % of the judged labels are right: "
                        + ", ".join(texts))
    raise SystemExit(f"prep_frame: unknown expected outcome {item}")


def check_outcome(scene, result, names):
    """Expected outcome of a scene, judged from the model's ego record, flags and labels."""
    ego = result.ego_words
    status = ego[7]
    vx = signed32(ego[2]) / 1024.0
    vy = signed32(ego[3]) / 1024.0
    yaw_rate = signed32(ego[5]) / 1024.0
    yaw_sigma = max(signed32(ego[20]), 0) ** 0.5 / 4096.0
    flags = [trail["flags"] for trail in result.sensors]
    print(f"  sensor flags {[f'0x{flag:02x}' for flag in flags]}, TWIST_STATUS 0x{status:08x}, "
          f"VX {vx:.4f} (truth {scene.truth['speed']:.4f}), VY {vy:.4f}, yaw rate {yaw_rate:.4f} "
          f"(truth {scene.truth['yaw_rate']:.4f}, sigma {yaw_sigma:.4f}) deg/s", flush=True)
    broken = []
    for name in names.split(","):
        passed, text = outcome_verdict(scene, result, name)
        print(f"prep_frame: expected outcome {name} {'holds' if passed else 'BROKEN'}: {text}", flush=True)
        if not passed:
            broken.append(name)
    if broken:
        raise SystemExit(f"prep_frame: the model breaks the expected outcomes {', '.join(broken)}")


def patch_scene(scene, options):
    """Overlapping label arrays and noise in the ignored descriptor and record bits."""
    rng = random.Random(int(options.get("scene_seed", options.get("seed", "1"))))
    meta = scene.meta
    desc_addr = meta["desc_addr"]
    sensor_count = len(scene.truth["sensors"])
    if options.get("overlap") == "1" and sensor_count >= 2:
        label = meta["label_addr"][0] + 48
        value = scene.mem.read_beat(desc_addr + 16)
        value = (value & ~(((1 << 40) - 1) << 64)) | (label << 64)
        scene.mem.write_beat(desc_addr + 16, value)
        meta["label_addr"][1] = label
    if options.get("ignored_bits") == "1":
        for sensor in range(sensor_count):
            addr = desc_addr + 16 * sensor
            value = scene.mem.read_beat(addr) | (rng.getrandbits(23) << 104) | (rng.getrandbits(8) << 40)
            scene.mem.write_beat(addr, value)
            base = meta["list_addr"][sensor]
            for index in range(scene.truth["sensors"][sensor]["count"]):
                record = scene.mem.read_beat(base + 16 * index)
                record |= (rng.getrandbits(32) << 96) | (rng.getrandbits(15) << 81)
                scene.mem.write_beat(base + 16 * index, record)


def frame_flow(script, options):
    """One scene over one or more frames, with optional error responses."""
    scene = scene_of(options)
    patch_scene(scene, options)
    limit = int(options.get("limit", "2000000"))
    read_errors, read_addresses = parse_errors(scene, options.get("rerr"))
    write_errors, write_addresses = parse_errors(scene, options.get("werr"))
    write_memory(script.out, "memory.txt", scene.mem)
    script.add(f"note {describe(scene)}")
    script.add("timing " + " ".join(str(value) for value in timing_of(options)))
    script.add("mem memory.txt")
    if "exokay" in options:
        script.add(f"exokay {int(options['exokay'])}")
    result = None
    for frame in range(1, int(options.get("frames", "1")) + 1):
        result = run_model(scene.regs, scene.mem, frame, read_errors, write_errors, monitor=result)
        if "truth_sigma" in options:
            check_truth(scene, result, float(options["truth_sigma"]))
        if "twist_tol" in options:
            sensors = int(options["twist_sensors"]) if "twist_sensors" in options else None
            check_twist(scene, result, float(options["twist_tol"]), sensors)
        if "expect" in options:
            check_outcome(scene, result, options["expect"])
        script.add(f"note frame {frame}")
        script.add("logclear")
        configure(script, scene.regs)
        for addr in read_addresses:
            script.add(f"rerr {addr}")
        for addr in write_addresses:
            script.add(f"werr {addr}")
        script.add("start")
        last = len(scene.truth["sensors"]) - 1
        if frame > 1 and last >= 3:
            script.add("note read-outs of the last sensor clear at START")
            script.add("wait 4")
            for offset in (0x300, 0x304, 0x30C, 0x310, 0x314):
                script.read(offset + 0x20 * last, 0)
            for offset in (0x00, 0x0C, 0x10):
                script.read(RF_BASE + RF_STRIDE * last + offset, 0)
        check_frame(script, result, scene.meta["ego_addr"], limit)
        if "latency" in options:
            script.add(f"latency {int(options['latency'])}")


def reset_values(script):
    for offset in sorted(RESET):
        script.read(offset, RESET[offset][0])


def reset_flow(script, options):
    """Reset values, access rules and a second reset."""
    script.add("note reset values")
    reset_values(script)
    script.add("irq 0")

    script.add("note unmapped addresses and read-only registers")
    for offset in UNMAPPED:
        script.add(f"rbad {offset:03x} unmapped_{offset:03x}")
        script.add(f"wbad {offset:03x} ffffffff")
    for offset in READ_ONLY:
        script.add(f"wbad {offset:03x} ffffffff")
    for offset in READ_ONLY:
        script.read(offset, RESET[offset][0])

    script.add("note implemented bits")
    for offset in SHADOW + [IRQ_ENABLE]:
        script.write(offset, 0xFFFFFFFF)
    for offset in SHADOW + [IRQ_ENABLE]:
        script.read(offset, RESET[offset][1])
    script.add("irq 0")
    script.write(CTRL, 0)
    script.read(CTRL, 0)

    script.add("note byte strobes")
    script.write(SEED, 0)
    script.write(SEED, 0x11223344, 0x5)
    script.read(SEED, 0x00220044)
    script.write(SEED, 0xAABBCCDD, 0xA)
    script.read(SEED, 0xAA22CC44)
    script.write(MODE, 0x0000, 0xE)
    script.read(MODE, 0x37F & 0xFF)

    script.add("note counters clear on any write")
    for offset in (ERR_BUSY, ERR_CONFIG, ERR_DESC, ERR_RRESP, ERR_BRESP):
        script.write(offset, 0xFFFFFFFF)
        script.read(offset, 0)
    script.write(IRQ_STATUS, 0x7)
    script.read(IRQ_STATUS, 0)

    script.add("note second reset")
    script.add("reset 5")
    reset_values(script)
    script.add("reset 1")
    script.read(SEED, 0)


def load_scene(script, options):
    """The scene of the options and its one-frame model result, loaded into memory."""
    scene = scene_of(options)
    result = run_model(scene.regs, scene.mem, 1)
    write_memory(script.out, "memory.txt", scene.mem)
    script.add(f"note {describe(scene)}")
    script.add("timing " + " ".join(str(value) for value in timing_of(options)))
    script.add("mem memory.txt")
    return scene, result


def start_running(script, regs):
    """An accepted START, then BUSY once the list reads have begun."""
    script.add("logclear")
    configure(script, regs)
    script.add("start")
    script.read(STATUS, 0x1)
    script.add("wait_ar 2 100000")
    script.read(STATUS, 0x1)


def busy_flow(script, options):
    """START while a frame runs is ignored and counted."""
    scene, result = load_scene(script, options)
    start_running(script, scene.regs)
    script.add("note START while busy, during list reads")
    script.write(CTRL, 1)
    script.read(STATUS, 0x5)
    script.add("wait 4")
    script.read(STATUS, 0x5)
    script.read(ERR_BUSY, 1)
    script.add("note two more STARTs while busy, during label writes")
    script.add("wait_w 2 2000000")
    script.write(CTRL, 1)
    script.write(CTRL, 0x3)
    script.add("wait 4")
    script.read(STATUS, 0x5)
    script.read(ERR_BUSY, 3)
    check_frame(script, result, scene.meta["ego_addr"], int(options.get("limit", "2000000")), status_extra=0x4,
                irq_extra=0x2, counters={ERR_BUSY: 3})


def relabel_busy_flow(script, options):
    """START in the second read and in the label writes of a relabel pass is ignored and counted."""
    scene, result = load_scene(script, options)
    if "expect" in options:
        check_outcome(scene, result, options["expect"])
    first_reads, first_beats = relabel_marks(scene, result)
    script.add("logclear")
    configure(script, scene.regs)
    script.add("start")
    script.read(STATUS, 0x1)
    script.add("note START while busy, in the second read of the first relabel pass")
    script.add(f"wait_ar {first_reads + 2} 2000000")
    script.write(CTRL, 1)
    script.read(STATUS, 0x5)
    script.add("wait 4")
    script.read(STATUS, 0x5)
    script.read(ERR_BUSY, 1)
    script.add("note START while busy, in the label writes of the first relabel pass")
    script.add(f"wait_w {first_beats + 2} 2000000")
    script.write(CTRL, 1)
    script.add("wait 4")
    script.read(STATUS, 0x5)
    script.read(ERR_BUSY, 2)
    check_frame(script, result, scene.meta["ego_addr"], int(options.get("limit", "2000000")), status_extra=0x4,
                irq_extra=0x2, counters={ERR_BUSY: 2})


def shadow_flow(script, options):
    """A shadow write during a frame takes effect at the next START."""
    scene = scene_of(options)
    first = dict(scene.regs)
    second = dict(scene.regs)
    second[SEED] = first[SEED] ^ 0x5A5A1234
    second[BUDGET] = max(1, first[BUDGET] // 2)
    second[INLIER_THR] = first[INLIER_THR] + 16
    second[MOVE_THR] = max(second[INLIER_THR], first[MOVE_THR])
    result_first = run_model(first, scene.mem, 1)
    result_second = run_model(second, scene.mem, 2, monitor=result_first)
    write_memory(script.out, "memory.txt", scene.mem)
    script.add(f"note {describe(scene)}")
    script.add("timing " + " ".join(str(value) for value in timing_of(options)))
    script.add("mem memory.txt")
    script.add("logclear")
    configure(script, first)
    script.add("start")
    script.add("wait_ar 2 100000")
    script.add("note shadow writes during the frame")
    for offset in (SEED, BUDGET, INLIER_THR, MOVE_THR):
        script.write(offset, second[offset])
    for offset in (SEED, BUDGET, INLIER_THR, MOVE_THR):
        script.read(offset, second[offset])
    limit = int(options.get("limit", "2000000"))
    check_frame(script, result_first, scene.meta["ego_addr"], limit)
    script.add("note second frame with the new values")
    script.add("logclear")
    script.write(IRQ_STATUS, 0x7)
    script.add("start")
    check_frame(script, result_second, scene.meta["ego_addr"], limit)


def illegal_cases(regs):
    """Every illegal configuration of the specification, as register changes."""
    mode = regs[MODE]
    sensor_count = (mode >> 4) & 7
    unfold_mode = (mode | 0x2) & ~0x300
    alias_mode = unfold_mode | 0x100
    vunamb = 0x1000
    legal_vunamb = {0x118 + 0x20 * sensor: vunamb for sensor in range(SENSORS)}
    cases = [
        ("SENSOR_COUNT 0", {MODE: mode & ~0x70}),
        ("SENSOR_COUNT 7", {MODE: mode | 0x70}),
        ("BUDGET 0", {BUDGET: 0}),
        ("BUDGET 257", {BUDGET: 257}),
        ("DESC_ADDR_LO bit 6", {DESC_ADDR_LO: regs[DESC_ADDR_LO] | 0x40}),
        ("EGO_ADDR_LO bit 4", {EGO_ADDR_LO: regs[EGO_ADDR_LO] | 0x10}),
        ("T_MOVE below T", {INLIER_THR: 0x100, MOVE_THR: 0xFF}),
        ("MIN_INLIERS 2 in 2-D", {MODE: mode & ~0x1, MIN_INLIERS: 2}),
        ("MIN_INLIERS 3 in 3-D", {MODE: mode | 0x1, MIN_INLIERS: 3}),
        ("VUNAMB 511 with UNFOLD", {**legal_vunamb, MODE: unfold_mode, VUNAMB + 0x20 * (sensor_count - 1): 511}),
        ("ALIAS_STEP 0", {**legal_vunamb, MODE: alias_mode, ALIAS_STEP: 0}),
        ("ALIAS_STEP 2 VUNAMB", {**legal_vunamb, MODE: alias_mode, ALIAS_STEP: 2 * vunamb}),
    ]
    return cases


def illegal_flow(script, options):
    """Every illegal configuration is refused, then a legal frame runs."""
    scene = scene_of(options)
    write_memory(script.out, "memory.txt", scene.mem)
    script.add(f"note {describe(scene)}")
    script.add("timing " + " ".join(str(value) for value in timing_of(options)))
    script.add("mem memory.txt")
    script.write(IRQ_ENABLE, 0x2)
    refused = 0
    for name, changes in illegal_cases(scene.regs):
        regs = dict(scene.regs)
        regs.update(changes)
        legal, reason = hem_model.check_config(regs)
        if legal:
            raise SystemExit(f"prep_frame: the model takes '{name}' as legal")
        refused += 1
        script.add(f"note illegal: {name} ({reason})")
        for offset in sorted(regs):
            script.write(offset, regs[offset])
        script.add("logclear")
        script.add("start")
        script.read(STATUS, 0x2)
        script.add("idle 64")
        script.read(STATUS, 0x2)
        script.read(IRQ_STATUS, 0x2)
        script.add("irq 1")
        script.read(ERR_CONFIG, refused)
        script.read(FRAME_COUNT, 0)
        script.write(IRQ_STATUS, 0x2)
        script.add("irq 0")
    script.add("note legal frame after the refused STARTs")
    result = run_model(scene.regs, scene.mem, 1)
    script.add("logclear")
    configure(script, scene.regs)
    script.add("start")
    check_frame(script, result, scene.meta["ego_addr"], int(options.get("limit", "2000000")))


def status_reads(script, gap, value):
    """STATUS read set up gap idle cycles after the CTRL write, then reads that must not go back."""
    script.add(f"gapread {gap} {STATUS:03x} {value:08x} ffffffff STATUS")
    script.read(STATUS, value)
    for later in (1, 2):
        script.add(f"gapread {later} {STATUS:03x} {value:08x} ffffffff STATUS")


def status_timing_flow(script, options):
    """The outcome of a START in STATUS from the access right after the CTRL write on, at each idle gap.

    Every case runs from reset, so that STATUS holds a different value before the CTRL write.
    """
    scene, result = load_scene(script, options)
    limit = int(options.get("limit", "2000000"))
    illegal = scene.regs[MODE] & ~0x70
    legal, reason = hem_model.check_config({**scene.regs, MODE: illegal})
    if legal:
        raise SystemExit("prep_frame: the model takes SENSOR_COUNT 0 as legal")
    gaps = [int(text) for text in options.get("gaps", "0,1,2,3").split(",")]

    # Refused START
    for gap in gaps:
        script.add(f"note refused START ({reason}), STATUS read after {gap} idle cycles")
        script.add("reset 3")
        script.write(MODE, illegal)
        script.add("logclear")
        script.add("start")
        status_reads(script, gap, 0x2)
        script.read(IRQ_STATUS, 0x2)
        script.read(ERR_CONFIG, 1)
        script.add("idle 32")
        script.read(STATUS, 0x2)

    # START while busy
    for gap in gaps:
        script.add(f"note START while busy, STATUS read after {gap} idle cycles")
        script.add("reset 3")
        start_running(script, scene.regs)
        script.write(CTRL, 1)
        status_reads(script, gap, 0x5)
        script.read(IRQ_STATUS, 0x2, 0x2)
        script.read(ERR_BUSY, 1)
        check_frame(script, result, scene.meta["ego_addr"], limit, status_extra=0x4, irq_extra=0x2,
                    counters={ERR_BUSY: 1})

    # Accepted START after a refused one
    for gap in gaps:
        script.add(f"note accepted START after a refused one, STATUS read after {gap} idle cycles")
        script.add("reset 3")
        configure(script, {**scene.regs, MODE: illegal})
        script.add("start")
        script.read(STATUS, 0x2)
        script.add("idle 32")
        script.read(STATUS, 0x2)
        script.write(MODE, scene.regs[MODE])
        script.add("logclear")
        script.add("start")
        status_reads(script, gap, 0x1)
        script.read(IRQ_STATUS, 0x2, 0x2)
        script.read(ERR_CONFIG, 1)
        check_frame(script, result, scene.meta["ego_addr"], limit, irq_extra=0x2, counters={ERR_CONFIG: 1})


def determinism_flow(script, options):
    """One scene under several bus timings, each run compared with the model and the first run."""
    scene = scene_of(options)
    result = run_model(scene.regs, scene.mem, 1)
    if "expect" in options:
        check_outcome(scene, result, options["expect"])
    write_memory(script.out, "memory.txt", scene.mem)
    script.add(f"note {describe(scene)}")
    script.add("mem memory.txt")
    limit = int(options.get("limit", "2000000"))
    for run, preset in enumerate(options.get("buses", "fast,stall,lat64,random").split(",")):
        if preset not in BUS:
            raise SystemExit(f"prep_frame: unknown bus timing {preset}")
        script.add(f"note run {run + 1} with {preset} bus timing")
        if run:
            script.add("reset 3")
        script.add("timing " + " ".join(str(value) for value in timing_of({}, preset)))
        script.add("logclear")
        configure(script, scene.regs)
        script.add("start")
        check_frame(script, result, scene.meta["ego_addr"], limit)
        script.add("keep" if run == 0 else "same")


def relabel_marks(scene, result):
    """Read bursts and label beats of a frame before its first relabel pass, for waits aimed into it.

    Stops the test when the model's relabel set is empty, because the flow would then not reach a relabel pass.
    """
    relabeled = relabel_set(result)
    if not relabeled:
        raise SystemExit("prep_frame: the relabel set is empty, so the scene has no relabel pass")
    counts = {sensor: scene.truth["sensors"][sensor]["count"] for sensor in relabeled}
    second_reads = sum(len(hem_model.burst_split(scene.meta["list_addr"][sensor], count))
                       for sensor, count in counts.items())
    second_writes = sum(len(hem_model.burst_split(scene.meta["label_addr"][sensor], (count + 3) // 4))
                        for sensor, count in counts.items())
    reads = [item for item in result.bursts if item[0] == "R"]
    writes = [item for item in result.bursts if item[0] == "W"]
    first_reads = len(reads) - second_reads
    first_beats = sum(beats for _, _, beats in writes[:len(writes) - second_writes])
    print(f"prep_frame: sensors {relabeled} relabeled after {first_reads} read bursts and {first_beats} label beats",
          flush=True)
    return first_reads, first_beats


def reset_mid_flow(script, options):
    """Reset during list reads, label writes or a relabel pass's read or writes, then a clean frame."""
    scene, result = load_scene(script, options)
    at = options.get("at", "list")
    if at in ("relist", "relabel"):
        first_reads, first_beats = relabel_marks(scene, result)
    script.add("logclear")
    configure(script, scene.regs)
    script.add("start")
    if at == "list":
        script.add("wait_ar 3 200000")
    elif at == "label":
        script.add("wait_w 6 2000000")
    elif at == "relist":
        script.add("note reset in the second read of the first relabel pass")
        script.add(f"wait_ar {first_reads + 2} 2000000")
    elif at == "relabel":
        script.add("note reset in the label writes of the first relabel pass")
        script.add(f"wait_w {first_beats + 2} 2000000")
    else:
        raise SystemExit(f"prep_frame: unknown reset point {at}")
    script.add("note reset in mid-traffic")
    script.add("reset 4")
    script.read(STATUS, 0)
    script.read(FRAME_COUNT, 0)
    script.add("irq 0")
    script.add("note clean frame after the reset")
    script.add("logclear")
    configure(script, scene.regs)
    script.add("start")
    check_frame(script, result, scene.meta["ego_addr"], int(options.get("limit", "2000000")))


def stale_flow(script, options):
    """Per-sensor constants follow a change of VUNAMB alone and the mount reset values after a reset."""
    scene = scene_of(options)
    first = dict(scene.regs)
    second = dict(first)
    for sensor in range(SENSORS):
        offset = VUNAMB + 0x20 * sensor
        second[offset] = first[offset] * 5 // 4
    third = {offset: value for offset, value in first.items() if not 0x100 <= offset < 0x118 + 0x20 * SENSORS
             or (offset - 0x100) % 0x20 == 0x18}
    results = [run_model(first, scene.mem, 1)]
    results.append(run_model(second, scene.mem, 2, monitor=results[0]))
    results.append(run_model(third, scene.mem, 1))
    write_memory(script.out, "memory.txt", scene.mem)
    script.add(f"note {describe(scene)}")
    script.add("timing " + " ".join(str(value) for value in timing_of(options)))
    script.add("mem memory.txt")
    limit = int(options.get("limit", "2000000"))
    script.add("logclear")
    configure(script, first)
    script.add("start")
    check_frame(script, results[0], scene.meta["ego_addr"], limit)
    script.add("note second frame with only VUNAMB changed")
    script.add("logclear")
    for sensor in range(SENSORS):
        script.write(VUNAMB + 0x20 * sensor, second[VUNAMB + 0x20 * sensor])
    script.write(IRQ_STATUS, 0x7)
    script.add("start")
    check_frame(script, results[1], scene.meta["ego_addr"], limit)
    script.add("note frame after a reset with the mounts at their reset values")
    script.add("reset 3")
    script.add("logclear")
    configure(script, third)
    script.add("start")
    check_frame(script, results[2], scene.meta["ego_addr"], limit)


def sequence_flow(script, options):
    """Back-to-back frames of different scenes and configurations, without a reset between them."""
    kinds = options.get("kinds", "static,random,movers,random").split(",")
    seed = int(options.get("scene_seed", options.get("seed", "1")))
    limit = int(options.get("limit", "2000000"))
    script.add("timing " + " ".join(str(value) for value in timing_of(options)))
    used = set()
    result = None
    for frame, kind in enumerate(kinds, 1):
        scene = scenes.generate(kind, seed + 1000 * frame)
        pages = {addr >> 12 for addr, _ in scene.mem.beats()}
        pages |= {scene.meta["ego_addr"] >> 12}
        for sensor, base in scene.meta["label_addr"].items():
            count = scene.truth["sensors"][sensor]["count"]
            pages |= {page >> 12 for page in range(base, base + 4 * count + 1, 4096)}
        if pages & used:
            raise SystemExit(f"prep_frame: scene {frame} overlaps an earlier scene, choose another seed")
        used |= pages
        name = f"memory_{frame}.txt"
        write_memory(script.out, name, scene.mem)
        apply_registers(scene.regs, options)
        result = run_model({**{offset: RESET[offset][0] for offset in SHADOW}, **scene.regs}, scene.mem, frame,
                           monitor=result)
        script.add(f"note frame {frame}: {describe(scene)}")
        script.add(f"mem {name}")
        script.add("logclear")
        configure(script, {**{offset: RESET[offset][0] for offset in SHADOW}, **scene.regs})
        script.add("start")
        check_frame(script, result, scene.meta["ego_addr"], limit)


def sweep_flow(script, options):
    """A share of the scenes of a relabel or curve sweep, each from reset in one frame, against the model.

    The expectations of the sweep are counted at model level by relabel_sweep.py. This flow shows that
    the block writes exactly what the model writes in every scene of the share.
    """
    import relabel_sweep

    part, parts = (int(text) for text in options.get("part", "1/1").split("/"))
    items = [item for index, item in enumerate(relabel_sweep.scenes_of(options.get("sweep", "truck")))
             if index % parts == part - 1]
    if not items:
        raise SystemExit("prep_frame: the sweep share holds no scene")
    limit = int(options.get("limit", "2000000"))
    script.add("timing " + " ".join(str(value) for value in timing_of(options)))
    for number, (name, seed, scene_options) in enumerate(items, 1):
        scene = scene_of(scene_options)
        result = run_model(scene.regs, scene.mem, 1)
        memory = f"memory_{number}.txt"
        write_memory(script.out, memory, scene.mem)
        if number > 1:
            script.add("reset 3")
        script.add(f"note scene {number} of {len(items)}, {name}: {describe(scene)}")
        script.add("memclear")
        script.add(f"mem {memory}")
        script.add("logclear")
        configure(script, scene.regs)
        script.add("start")
        check_frame(script, result, scene.meta["ego_addr"], limit)


FLOWS = {
    "sweep": sweep_flow,
    "sequence": sequence_flow,
    "stale": stale_flow,
    "frame": frame_flow,
    "reset": reset_flow,
    "busy": busy_flow,
    "shadow": shadow_flow,
    "illegal": illegal_flow,
    "status_timing": status_timing_flow,
    "determinism": determinism_flow,
    "reset_mid": reset_mid_flow,
    "relabel_busy": relabel_busy_flow,
}


def main():
    parser = argparse.ArgumentParser(description="Write the script, memory image and expected results of a test.")
    parser.add_argument("--out", required=True, help="test folder")
    arguments, rest = parser.parse_known_args()
    options = read_plusargs(rest, "prep_frame", (*OVERRIDES, *FLOW_KEYS, *SCENE_ONLY))
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    flow = options.get("flow", "frame")
    if flow not in FLOWS:
        raise SystemExit(f"prep_frame: unknown flow {flow}")
    print(f"prep_frame: flow {flow}, options {options}", flush=True)
    script = Script(out)
    FLOWS[flow](script, options)
    script.save()
    print(f"prep_frame: {len(script.lines)} script lines, {script.frames} frames checked", flush=True)


if __name__ == "__main__":
    main()
