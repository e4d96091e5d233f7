#!/usr/bin/env python3
"""Twist filter top-level test preparation."""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import prep_frame  # noqa: E402
import prep_sequence  # noqa: E402
from model import drive, hem_model, kf, scenes  # noqa: E402
from model import registers as reg  # noqa: E402

# Filter registers
KF_CTRL, KF_FRAME_TIME, KF_REC_ADDR_LO, KF_GAP = 0x600, 0x604, 0x608, 0x614
KF_STATUS, KF_SAMPLES, KF_OUT_DROP, KF_TIMEOUTS = 0x700, 0x704, 0x720, 0x72C
KF_SNAP_TIME = 0x740
SNAP_NAMES = ("KF_SNAP_VX", "KF_SNAP_VY", "KF_SNAP_VZ", "KF_SNAP_YAW", "KF_SNAP_PITCH")
FILTER_DONE, FILTER_ERR = 0x8, 0x10

# Record region, clear of every address a scene uses
REC_BASE = 0xFF_C000_0000
REC_SIZE = 0x10_0000
LIMIT = 4_000_000
ENGINE_WAIT = 20_000_000

FLOW_KEYS = ("flow", "seed", "sensors", "n", "mode", "frames", "rate", "period", "delay", "bus", "buses", "gaps",
             "stall", "speed", "yaw", "first_tick", "latency", "wall", "gate", "reject_max", "runs")


class Bench:
    """Script lines and model events of one test, built side by side."""

    def __init__(self, out, options):
        self.out = out
        self.options = options
        self.script = prep_frame.Script(out)
        self.seed = int(options.get("seed", "1"))
        self.sensors = int(options.get("sensors", "1"))
        self.n = int(options.get("n", "48"))
        self.mode = options.get("mode", "2d")
        self.runs = 0
        self.add("note twist filter test, seed %d" % self.seed)
        self.add(f"kfregion {REC_BASE:x} {REC_SIZE:x}")

    def add(self, text):
        self.script.add(text)

    def read(self, offset, value, mask=0xFFFFFFFF, name=None):
        name = name or reg_name(offset)
        self.add(f"read {offset:03x} {value & 0xFFFFFFFF:08x} {mask:08x} {name}")

    # one run: reset, a drive and its frames
    def begin(self, drive_options, bus="random", gaps=(0, 0), stall=0, reset=True):
        self.runs += 1
        self.run = self.runs
        self.events = []
        self.frame_count = 0
        self.monitor = None
        self.cal = None
        self.released = 0
        self.bresp_errors = {}
        self.stall = stall
        self.held = False
        self.drive = drive.generate(**drive_options)
        self.imu = list(self.drive.imu)
        self.rec_index = 0
        if reset:
            self.add("reset 8")
        self.add(f"note run {self.run}: AXI timing {bus}, IMU gaps {gaps[0]} to {gaps[1]} cycles, "
                 f"m_kf_tready low {stall} %")
        self.add("timing " + " ".join(str(value) for value in prep_frame.timing_of({}, bus)))
        self.add("kfclear")
        name = f"imu_{self.run}.txt"
        kf.write_hex(self.out / name, [sample["beat"] for sample in self.imu], 32)
        self.add(f"imu {name}")
        self.add(f"imugap {gaps[0]} {gaps[1]}")
        self.add(f"kfsink {stall}")

    def settings(self, **changes):
        values = kf.default_settings(tick=self.drive.tick_word)
        values.update(changes)
        return values

    def samples_before(self, when):
        return sum(1 for sample in self.imu if sample["arrival"] < when)

    def samples_until(self, when):
        """Samples strictly before a time, a microsecond of margin against rounding."""
        return sum(1 for sample in self.imu if sample["time"] < when - 1e-6)

    def release(self, count, wait=False):
        """Let the IMU source send samples up to count; with wait, until they are taken."""
        count = min(count, len(self.imu))
        for sample in self.imu[self.released:count]:
            self.events.append(kf.imu_event(sample["beat"]))
        self.released = max(self.released, count)
        self.add(f"imurel {self.released}")
        if wait:
            self.add(f"imuwait {self.released} {ENGINE_WAIT}")

    def scene(self, when, seed, **extra):
        truth = self.drive.truth.twist(when)
        overrides = dict(sensors=self.sensors, n=self.n, mode=self.mode, speed=float(truth[0]),
                         yaw_rate=float(truth[3]), gate_fraction=0.0, outlier_fraction=0.0)
        if self.mode == "3d":
            overrides.update(vz=float(truth[2]), pitch_rate=float(truth[4]))
        overrides.update(extra)
        return scenes.generate("static", seed, **overrides)

    def frame(self, when, settings, scene=None, frame_time=None, wait_queue=True, check=True, after_start=(),
              before_start=()):
        """One frame: registers, START, the frame's checks; the filter's events for the model."""
        self.frame_count += 1
        number = self.frame_count
        scene = scene or self.scene(when, self.seed * 100 + 1000 * self.run + number)
        settings = dict(settings)
        if frame_time is None:
            frame_time = self.drive.ticks(when)
        settings["frame_time"] = frame_time & 0xFFFFFFFF
        settings["rec_addr"] = REC_BASE + 64 * self.rec_index
        if settings["en"]:
            self.rec_index += 1
        result = hem_model.run_frame(scene.regs, scene.mem, frame_number=number, monitor_state=self.monitor,
                                     cal_state=self.cal)
        self.monitor = result.monitor_state
        self.cal = result.cal_state
        fused = result.fusion
        meas = {"info": fused.kf_info, "infovec": fused.kf_infovec, "held": fused.kf_held,
                "failed": fused.kf_failed, "status": fused.status_word, "twist_words": fused.twist_words[:3]}
        print(f"prep_kf: run {self.run} frame {number}: frame time {settings['frame_time']}, KF_EN "
              f"{settings['en']}, twist {[word / 1024 for word in fused.twist_words]} (held 0b{fused.kf_held:05b}, "
              f"failed 0b{fused.kf_failed:05b})", flush=True)

        # Script
        cfg = reg.Config(scene.regs)
        name = f"memory_{self.run}_{number}.txt"
        prep_frame.write_memory(self.out, name, scene.mem)
        self.add(f"note run {self.run} frame {number}: frame time {settings['frame_time']}, KF_EN {settings['en']}")
        if wait_queue:
            self.add(f"poll {KF_STATUS:03x} 00000008 00000000 {ENGINE_WAIT}")
        self.add("memclear")
        self.add(f"mem {name}")
        self.add("logclear")
        prep_frame.configure(self.script, scene.regs)
        for offset, value in kf.register_writes(settings):
            self.script.write(offset, value)
        for line in before_start:
            self.add(line)
        self.add("start")
        for line in after_start:
            self.add(line)
        self.add(f"wait_irq {LIMIT}")
        self.script.frames += 1
        if check:
            self.check_frame(result, scene, cfg)
        else:
            self.script.write(prep_frame.IRQ_STATUS, 0x7)

        # Model
        self.events.append(kf.start_event(settings))
        self.events.append(kf.fus_done_event(meas))
        self.events.append(kf.ego_done_event())
        return result

    def check_frame(self, result, scene, cfg):
        frame = self.script.frames
        self.read(prep_frame.IRQ_STATUS, 0x1, 0x7)
        self.script.write(prep_frame.IRQ_STATUS, 0x7)
        self.add("irq 0")
        expect = f"expect_{frame}.txt"
        with open(self.out / expect, "w") as handle:
            for kind, sensor, index, addr, value, mask in prep_frame.expected_words(result, cfg.ego_addr):
                handle.write(f"{kind} {sensor} {index} {addr:010x} {value:08x} {mask:x}\n")
        self.add(f"expect {expect}")
        bursts = f"bursts_{frame}.txt"
        result.bursts = prep_frame.expected_bursts(scene.regs, scene.mem, result, ())
        with open(self.out / bursts, "w") as handle:
            for kind, addr, beats in result.bursts:
                handle.write(f"{kind} {addr:010x} {beats}\n")
        self.add(f"bursts {bursts}")
        readouts = dict(result.readouts)
        readouts.update(prep_sequence.readouts_of(result, cfg))
        for offset in sorted(readouts):
            self.read(offset, readouts[offset])

    def sync_samples(self):
        """Wait until the block has judged every beat taken so far, as the model has."""
        self.read_poll(KF_SAMPLES, kf.run(list(self.events)).counters[kf.SAMPLES])

    def first_frames(self, plan, settings):
        """The enabling frame with the stream quiet, then the frame that initializes the filter."""
        for number in (0, 1):
            self.release(self.samples_before(plan[number][1]), wait=True)
            self.frame(plan[number][0], settings)

    def timeout(self, expected_timeouts):
        """The oldest measurement times out while the IMU is stopped."""
        self.events.append(kf.timeout_event())
        self.read_poll(KF_TIMEOUTS, expected_timeouts)

    def read_poll(self, offset, value, mask=0xFFFFFFFF):
        self.add(f"poll {offset:03x} {mask:08x} {value & 0xFFFFFFFF:08x} {ENGINE_WAIT}")

    def finish(self, beats_minimum=1, out_drop=None, snapshot=True, release_all=True, skip=(), settle=200,
               snapshot_wait=100000):
        """Drain the stream and compare records, beats, counters and status with the model."""
        if release_all:
            self.release(len(self.imu), wait=True)
        self.add(f"poll {KF_STATUS:03x} 0000000c 00000000 {ENGINE_WAIT}")
        first = kf.run(self.events)
        responses = [kf.bresp_event(self.bresp_errors.get(index, False)) for index in range(len(first.records))]
        result = kf.run(self.events + responses)
        records = len(result.records)
        self.add(f"kfwait {records} {LIMIT}")
        self.add(f"wait {settle}")
        self.add("drained")
        name = f"records_{self.run}.txt"
        with open(self.out / name, "w") as handle:
            for addr, words in result.records:
                handle.write(f"{addr:010x} " + " ".join(f"{word & 0xFFFFFFFF:08x}" for word in words) + "\n")
        self.add(f"kfrec {name}")
        name = f"beats_{self.run}.txt"
        expected = 0
        with open(self.out / name, "w") as handle:
            for index, (stamp, _, _) in enumerate(result.samples):
                handle.write(f"s {index} {stamp:08x}\n")
            for index in range(len(result.samples)):
                for updates in sorted(result.filter.history):
                    beat = result.expected_beat(index, updates)
                    if beat is not None:
                        handle.write(f"b {index} {updates % 64} {beat:032x}\n")
                        expected += 1
        self.add(f"kfbeats {name} {beats_minimum}")

        # Counters and status
        for position, value in enumerate(result.counters):
            offset = KF_SAMPLES + 4 * position
            if kf.COUNTER_NAMES[position] in skip:
                continue
            if offset == KF_OUT_DROP:
                if out_drop is None:
                    continue
                if out_drop == "some":
                    self.add(f"readmin {offset:03x} 1 ffffffff KF_OUT_DROP")
                    continue
                value = out_drop
            self.read(offset, value, name=kf.COUNTER_NAMES[position])
        if "KF_STATUS" not in skip:
            self.read(KF_STATUS, result.status, name="KF_STATUS")
        irq = 0
        if any(kind == "FILTER_DONE" for _, kind in result.irq):
            irq |= FILTER_DONE
        if any(kind == "FILTER_ERR" for _, kind in result.irq):
            irq |= FILTER_ERR
        self.read(prep_frame.IRQ_STATUS, irq, FILTER_DONE | FILTER_ERR)
        if snapshot:
            self.snapshot(result, snapshot_wait)
        print(f"prep_kf: run {self.run}: {len(result.samples)} accepted samples, {records} records, "
              f"{len(result.beats)} model beats, {expected} expected beat lines, counters {result.counters}, "
              f"KF_STATUS 0x{result.status:08x}, ring peak {result.ring_peak}", flush=True)
        for addr, words in result.records:
            print(f"  record 0x{addr:010x}: frame time {words[0]} flags 0x{words[1]:08x} "
                  f"twist {[kf.signed(word, 32) for word in words[2:7]]}", flush=True)
        return result

    def snapshot(self, result, wait):
        """Snapshot of the quiet current state.

        The last record is written before its re-propagation ends, and no
        status bit shows the re-propagation, so the read waits out the longest
        one (512 steps of under 175 cycles unless the stream is shorter).
        """
        model = result.filter
        if model.current_time is None:
            return
        if wait:
            self.add(f"wait {wait}")
        self.read(KF_SNAP_TIME, model.current_time, name="KF_SNAP_TIME")
        words = [0] * 5
        if model.initialized and model.current is not None:
            words = [word & 0xFFFFFFFF for word in model.engine.twist_words(model.current, model.newest)]
        for position, word in enumerate(words):
            self.read(KF_SNAP_TIME + 4 + 4 * position, word, name=SNAP_NAMES[position])
        self.read(KF_SNAP_TIME + 0x18, model.updates, name="KF_SNAP_UPDATES")

    def save(self):
        self.script.save()


def reg_name(offset):
    names = {KF_STATUS: "KF_STATUS", KF_SNAP_TIME: "KF_SNAP_TIME"}
    return names.get(offset, prep_frame.NAMES.get(offset, f"0x{offset:03x}"))


def drive_options(options, **changes):
    values = dict(seed=int(options.get("seed", "1")), duration=float(options.get("duration", "1.0")),
                  imu_rate=float(options.get("rate", "400")), require=(),
                  start_speed=float(options.get("speed", "15")),
                  first_tick=int(options.get("first_tick", "1000")))
    values.update(changes)
    return values


def frame_plan(options, count=None, first=None):
    """Validity and START times of the frames (seconds)."""
    period = float(options.get("period", "50")) / 1000.0
    delay = float(options.get("delay", "30")) / 1000.0
    count = count or int(options.get("frames", "5"))
    first = first if first is not None else 0.05
    return [(first + period * index, first + period * index + delay) for index in range(count)]


def gaps_of(text):
    low, _, high = text.partition(":")
    return int(low), int(high or low)


# ---------------------------------------------------------------------------
# Flows


def run_stream(bench, options, bus, gaps, stall=0, frame_changes=None, werr=(), rec_rewrite=False,
               repeated=(), late=(), wait_queue=True, reset=True, after_frame=None):
    """Frames with the IMU stream running beside them."""
    plan = frame_plan(options)
    duration = plan[-1][1] + 0.1
    bench.begin(drive_options(options, duration=duration), bus=bus, gaps=gaps, stall=stall, reset=reset)
    settings = bench.settings(gate=int(options.get("gate", "0x14"), 0),
                              reject_max=int(options.get("reject_max", "3")))

    # Enable at the first START with the stream quiet, so that the time origin is fixed
    bench.release(bench.samples_before(plan[0][1]), wait=True)
    for number, (when, start) in enumerate(plan):
        if number:
            bench.release(bench.samples_before(start))
        changes = dict(settings)
        changes.update((frame_changes or {}).get(number, {}))
        frame_time = None
        if number in repeated:
            frame_time = bench.drive.ticks(plan[number - 1][0])
        if number in late:
            frame_time = bench.drive.ticks(plan[number - 2][0] - 0.005)
        after = []
        if rec_rewrite:
            after.append(f"write {KF_REC_ADDR_LO:03x} {(REC_BASE + 0x8000) & 0xFFFFFFFF:08x} f")
        if number in werr:
            addr = REC_BASE + 64 * bench.rec_index
            bench.add(f"werr {addr:x}")
            bench.bresp_errors[bench.rec_index] = True
        bench.frame(when, changes, frame_time=frame_time, wait_queue=wait_queue, after_start=after)
        if number == 0:
            # At least one sample accepted before the next START
            bench.release(bench.samples_before(start) + 2, wait=True)
        elif after_frame:
            after_frame(bench)
    return bench


def stream_flow(bench, options):
    """The filter beside a sequence of frames, once for each AXI and IMU timing given."""
    buses = options.get("buses", options.get("bus", "random")).split(",")
    gap_list = [gaps_of(text) for text in options.get("gaps", "0:200").split(",")]
    runs = max(len(buses), len(gap_list))
    stall = int(options.get("stall", "0"))
    repeated = {3} if options.get("flow") == "stream" else ()
    late = {4} if options.get("flow") == "stream" and int(options.get("frames", "5")) > 4 else ()
    for run in range(runs):
        bus = buses[run % len(buses)]
        gaps = gap_list[run % len(gap_list)]
        run_stream(bench, options, bus, gaps, stall=stall, repeated=repeated, late=late)
        bench.finish(beats_minimum=1, out_drop=0 if stall == 0 else None)


def settings_flow(bench, options):
    """Noise settings changed at START 3, under two IMU arrival timings."""
    changes = {2: dict(q_acc=0x00F80001, q_att=0x00EA0001, r_vz=0x00FA0003, gate=0x00000018),
               3: dict(q_gbias=0x00EE0001, r_gyro=0x00F80001)}
    for gaps, wait in (((0, 0), True), ((300, 2500), False)):
        run_stream(bench, options, "random", gaps, frame_changes=changes, wait_queue=True)
        bench.finish(beats_minimum=1, out_drop=0)


def bresp_flow(bench, options):
    """Write error on the third filter record, its address shadow rewritten after each START."""
    run_stream(bench, options, "random", (0, 300), werr={2}, rec_rewrite=True)
    bench.finish(beats_minimum=1, out_drop=0)
    bench.read(prep_frame.ERR_BRESP, 0, name="ERR_BRESP")
    bench.read(prep_frame.STATUS, 0, 0x8, name="STATUS")


def held_flow(bench, options):
    """m_kf_tready held low over several frames: beats dropped and counted, frames and records unchanged."""
    plan = frame_plan(options)
    bench.begin(drive_options(options, duration=plan[-1][1] + 0.1), bus="random", gaps=(0, 50))
    settings = bench.settings()
    bench.release(bench.samples_before(plan[0][1]), wait=True)
    for number, (when, start) in enumerate(plan):
        if number:
            bench.release(bench.samples_before(start))
        if number == 2:
            bench.add("kfhold 60000")
        bench.frame(when, settings)
        if number == 0:
            bench.release(bench.samples_before(start) + 2, wait=True)
    bench.finish(beats_minimum=1, out_drop="some")


def busy_flow(bench, options):
    """Four STARTs back to back while the anchor catches up, the frame-time samples held back.

    Two measurements take the queue and wait for their samples, the other two
    are dropped. Every frame must finish as fast as without the filter.
    """
    options.setdefault("period", "20")
    options.setdefault("delay", "10")
    plan = frame_plan(options, count=6)
    bench.begin(drive_options(options, duration=plan[-1][1] + 0.2, imu_rate=1000.0), bus="random", gaps=(0, 0))
    settings = bench.settings()
    bench.first_frames(plan, settings)

    # A backlog up to just before frame time 3, then STARTs 3 to 6 back to back
    backlog = bench.samples_until(plan[2][0])
    bench.add(f"poll {KF_STATUS:03x} 0000000c 00000000 {ENGINE_WAIT}")
    bench.release(backlog)
    for number in range(2, 6):
        bench.frame(plan[number][0], settings, wait_queue=False)
        bench.add("latency 150000")
    bench.finish(beats_minimum=1, out_drop=0)


def stopped_flow(bench, options):
    """The IMU stops: without a timeout the queue fills and frames are dropped, with one they time out."""
    plan = frame_plan(options, count=8)
    bench.begin(drive_options(options, duration=plan[-1][1] + 0.2), bus="random", gaps=(0, 100))
    settings = bench.settings()
    bench.first_frames(plan, settings)
    bench.release(bench.samples_before(plan[2][1]), wait=True)
    bench.frame(plan[2][0], settings)

    # Stopped without a timeout: two wait, the third is dropped
    stop = bench.samples_until(plan[3][0])
    bench.release(stop, wait=True)
    bench.add(f"poll {KF_STATUS:03x} 0000000c 00000000 {ENGINE_WAIT}")
    for number in range(3, 6):
        bench.frame(plan[number][0], settings, wait_queue=False)
        bench.add("latency 150000")
    bench.release(bench.samples_before(plan[5][1]), wait=True)
    bench.add(f"poll {KF_STATUS:03x} 0000000c 00000000 {ENGINE_WAIT}")

    # Stopped with a timeout: each measurement is extrapolated, later samples before its frame time dropped
    timed = dict(settings, timeout=20000)
    stop = bench.samples_until(plan[6][0] - 0.012)
    bench.release(stop, wait=True)
    bench.add(f"poll {KF_STATUS:03x} 0000000c 00000000 {ENGINE_WAIT}")
    bench.frame(plan[6][0], timed, wait_queue=False)
    bench.add("latency 150000")
    bench.timeout(1)
    bench.frame(plan[7][0], timed, wait_queue=False)
    bench.timeout(2)
    bench.finish(beats_minimum=1, out_drop=0)


def disable_flow(bench, options):
    """KF_EN cleared at START while a measurement waits for its frame-time sample."""
    plan = frame_plan(options, count=6)
    bench.begin(drive_options(options, duration=plan[-1][1] + 0.2), bus="random", gaps=(0, 100))
    settings = bench.settings()
    bench.first_frames(plan, settings)
    stop = bench.samples_until(plan[2][0])
    bench.release(stop, wait=True)
    bench.frame(plan[2][0], settings)
    bench.frame(plan[3][0], dict(settings, en=0))

    # Samples while disabled are discarded, then the filter is enabled again
    bench.release(bench.samples_before(plan[4][1]), wait=True)
    bench.frame(plan[4][0], settings)
    bench.release(bench.samples_before(plan[4][1]) + 3, wait=True)
    bench.release(bench.samples_before(plan[5][1]))
    bench.frame(plan[5][0], settings)
    bench.finish(beats_minimum=0, out_drop=0)


def disable_timing_flow(bench, options):
    """Enabled at START k, disabled at START k + 1, with the frame-time sample before or after it.

    With the sample before, the test waits for the update, and the record is
    written. With the sample held back, the measurement waits and is flushed.
    """
    for before in (True, False):
        plan = frame_plan(options, count=3)
        bench.begin(drive_options(options, duration=plan[-1][1] + 0.2), bus="random", gaps=(0, 100))
        settings = bench.settings()
        bench.release(bench.samples_before(plan[0][1]), wait=True)
        bench.frame(plan[0][0], settings)
        bench.release(bench.samples_until(plan[1][0]), wait=True)
        bench.frame(plan[1][0], settings)
        if before:
            bench.release(bench.samples_before(plan[2][1]), wait=True)
            bench.add(f"poll {KF_STATUS:03x} 0000000c 00000000 {ENGINE_WAIT}")
        else:
            bench.sync_samples()
        bench.frame(plan[2][0], dict(settings, en=0))
        bench.finish(beats_minimum=0, out_drop=0, snapshot=False)


def flush_reprop_flow(bench, options):
    """A disabling START right after an update that has 300 samples to re-propagate.

    The START follows the KF_UPDATES count by a poll of 32 cycles and the
    register writes of a frame, so it falls early in the re-propagation of
    about 36,000 cycles. The update counts as completed and its record is
    written.
    """
    plan = frame_plan(options, count=3)
    bench.begin(drive_options(options, duration=plan[-1][1] + 0.6, imu_rate=1000.0), bus="fast", gaps=(0, 0))
    settings = bench.settings()
    bench.first_frames(plan, settings)
    bench.release(bench.samples_before(plan[1][1]) + 2, wait=True)

    # 300 samples after frame time 3 in the ring before its START
    ahead = bench.samples_until(plan[2][0]) + 300
    bench.release(ahead, wait=True)
    bench.frame(plan[2][0], settings)
    bench.read_poll(0x724, 2)
    bench.frame(plan[2][0] + 0.02, dict(settings, en=0), wait_queue=False)
    bench.finish(beats_minimum=0, out_drop=0, snapshot=False, release_all=False)


def catchup_flow(bench, options, timeout=0):
    """At START the anchor catches up through 300 samples while new samples keep arriving."""
    plan = frame_plan(options, count=3, first=0.05)
    plan[2] = (plan[1][0] + 0.32, plan[1][0] + 0.32 + 0.03)
    bench.begin(drive_options(options, duration=plan[2][1] + 0.2, imu_rate=1000.0), bus="random",
                gaps=(0, 0))
    settings = bench.settings(timeout=timeout)
    bench.first_frames(plan, settings)
    bench.release(bench.samples_before(plan[1][1]) + 2, wait=True)
    bench.add(f"poll {KF_STATUS:03x} 0000000c 00000000 {ENGINE_WAIT}")

    # Every sample up to 30 ms after frame time 3 in the ring, the next 60 arriving during the catch-up
    ready = bench.samples_before(plan[2][1])
    bench.release(ready, wait=True)
    bench.add("imugap 2000 2000")
    bench.frame(plan[2][0], settings, after_start=[f"imurel {ready + 60}"])
    bench.add("imustall 0 150000 1500")
    bench.events.extend(kf.imu_event(sample["beat"]) for sample in bench.imu[ready:ready + 60])
    bench.released = ready + 60
    bench.add("imugap 0 100")
    bench.finish(beats_minimum=1, out_drop=0)


def timeout_catchup_flow(bench, options):
    """KF_TIMEOUT far shorter than the anchor's catch-up: the timeout must not fire."""
    catchup_flow(bench, options, timeout=20000)


def ring_adv_flow(bench, options):
    """A radar outage fills the ring: ring advances, then a START before and one after the anchor."""
    plan = frame_plan(options, count=2)
    outage = plan[1][0] + 0.7
    bench.begin(drive_options(options, duration=outage + 0.2, imu_rate=1000.0), bus="random", gaps=(0, 0))
    settings = bench.settings()
    bench.first_frames(plan, settings)

    # 700 ms of samples without a START, then a frame time before the anchor and one after it
    bench.release(bench.samples_before(outage), wait=True)
    bench.sync_samples()
    bench.frame(plan[1][0] + 0.1, settings, wait_queue=False)
    bench.frame(outage - 0.05, settings)
    bench.finish(beats_minimum=1, out_drop=0)


def gap_illegal_flow(bench, options):
    """KF_GAP of 0 or from 2^31 with KF_EN set refuses START, as a misaligned KF_REC_ADDR does."""
    plan = frame_plan(options, count=3)
    bench.begin(drive_options(options, duration=plan[-1][1] + 0.2), bus="fast", gaps=(0, 50))
    settings = bench.settings()
    scene = bench.scene(plan[0][0], bench.seed)
    bench.add("note illegal filter settings")
    prep_frame.configure(bench.script, scene.regs)
    for gap, addr, en, refused in ((0, REC_BASE, 1, True), (0x80000000, REC_BASE, 1, True),
                                   (0xFFFFFFFF, REC_BASE, 1, True), (100000, REC_BASE + 0x20, 1, True)):
        for offset, value in kf.register_writes(dict(settings, gap=gap, rec_addr=addr, en=en)):
            bench.script.write(offset, value)
        bench.script.write(prep_frame.IRQ_STATUS, 0x1F)
        bench.script.write(prep_frame.ERR_CONFIG, 0)
        bench.add("start")
        bench.read(prep_frame.STATUS, 0x2, name="STATUS")
        bench.read(prep_frame.ERR_CONFIG, 1, name="ERR_CONFIG")
        bench.add("idle 200")
    bench.script.write(prep_frame.IRQ_STATUS, 0x1F)
    bench.script.write(prep_frame.ERR_CONFIG, 0)

    # KF_GAP of 2^31 - 1, and 0 with the filter disabled, are legal
    bench.release(bench.samples_before(plan[0][1]), wait=True)
    bench.frame(plan[0][0], dict(settings, gap=0, en=0), scene=scene)
    bench.frame(plan[0][0], dict(settings, gap=0x7FFFFFFF))
    bench.release(bench.samples_before(plan[0][1]) + 2, wait=True)
    bench.release(bench.samples_before(plan[1][1]))
    bench.frame(plan[1][0], dict(settings, gap=0x7FFFFFFF))
    bench.release(bench.samples_before(plan[2][1]))
    bench.frame(plan[2][0], settings)
    bench.finish(beats_minimum=1, out_drop=0)


def beats_init_flow(bench, options):
    """Updates rejected by a small gate, REJECT_MAX 1: beats around every initialization and uninitialization."""
    options.setdefault("frames", "7")
    options.setdefault("gate", "0x00F40001")
    options.setdefault("reject_max", "1")
    run_stream(bench, options, "random", (0, 150))
    bench.finish(beats_minimum=1, out_drop=0)


def snap_flow(bench, options):
    """Snapshot reads after rejections that leave the filter uninitialized.

    After each frame the test waits until its measurement is processed. When
    the model is uninitialized then, every latched state word must read zero.
    """
    options.setdefault("frames", "6")
    options.setdefault("gate", "0x00F40001")
    options.setdefault("reject_max", "1")

    def check_snapshot(bench):
        bench.add(f"poll {KF_STATUS:03x} 0000000c 00000000 {ENGINE_WAIT}")
        model = kf.run(list(bench.events)).filter
        if model.initialized:
            return
        bench.add("note the filter is uninitialized: the snapshot words read zero")
        bench.read(KF_SNAP_TIME, 0, 0, name="KF_SNAP_TIME")
        for position, name in enumerate(SNAP_NAMES):
            bench.read(KF_SNAP_TIME + 4 + 4 * position, 0, name=name)

    run_stream(bench, options, "random", (0, 150), after_frame=check_snapshot)
    bench.finish(beats_minimum=1, out_drop=0)


def beat_at_start_flow(bench, options):
    """IMU beats back to back across the enabling and the disabling START.

    While the filter is uninitialized the choice of time origin changes no
    arithmetic, so the records and beats do not depend on which beat the
    START cycle takes. KF_SAMPLES and KF_DROP_SAMPLE do, and are not compared.
    """
    plan = frame_plan(options, count=4)
    bench.begin(drive_options(options, duration=plan[-1][1] + 0.2, imu_rate=1000.0), bus="fast", gaps=(0, 2))
    settings = bench.settings()
    first = bench.samples_before(plan[0][1])
    bench.release(first - 40, wait=True)
    bench.frame(plan[0][0], settings, before_start=[f"imurel {first}"])
    bench.events.extend(kf.imu_event(sample["beat"]) for sample in bench.imu[first - 40:first])
    bench.released = first
    bench.add(f"imuwait {first} {ENGINE_WAIT}")
    for number in (1, 2):
        bench.release(bench.samples_before(plan[number][1]), wait=True)
        bench.frame(plan[number][0], settings)
    bench.add(f"poll {KF_STATUS:03x} 0000000c 00000000 {ENGINE_WAIT}")

    # The model takes every beat before the disabling START, the block a prefix of them
    last = bench.samples_before(plan[3][1])
    bench.release(last - 40, wait=True)
    bench.release(last)
    bench.frame(plan[3][0], dict(settings, en=0))
    bench.add(f"imuwait {last} {ENGINE_WAIT}")
    bench.finish(beats_minimum=0, out_drop=0, snapshot=False, release_all=False,
                 skip=("KF_SAMPLES", "KF_DROP_SAMPLE"))


def reset_mid_flow(bench, options):
    """A reset in the middle of the stream, then the filter from reset again."""
    plan = frame_plan(options, count=4)
    bench.begin(drive_options(options, duration=plan[-1][1] + 0.2), bus="random", gaps=(0, 100))
    settings = bench.settings()
    bench.first_frames(plan, settings)
    bench.release(bench.samples_before(plan[3][1]))
    bench.frame(plan[2][0], settings, check=False)
    bench.add("wait 3000")
    bench.add("note reset with samples, measurements and both streams in flight")
    bench.add("reset 5")
    reset_checks(bench)
    run_stream(bench, options, "random", (0, 200), reset=False)
    bench.finish(beats_minimum=1, out_drop=0)


def reset_checks(bench):
    bench.add("kfclear")
    bench.read(KF_STATUS, 0, name="KF_STATUS")
    for position, name in enumerate(kf.COUNTER_NAMES):
        bench.read(KF_SAMPLES + 4 * position, 0, name=name)
    bench.read(KF_CTRL, 0x300, name="KF_CTRL")
    bench.read(KF_GAP, kf.RESET["gap"], name="KF_GAP")
    bench.read(prep_frame.IRQ_STATUS, 0, name="IRQ_STATUS")
    bench.read(prep_frame.FRAME_COUNT, 0, name="FRAME_COUNT")
    for position in range(7):
        bench.read(KF_SNAP_TIME + 4 * position, 0, name="KF_SNAP_" + str(position))


def first_cycle_flow(bench, options):
    """An APB access and an IMU beat in the first cycle after reset, the filter disabled."""
    bench.begin(drive_options(options, duration=0.5), bus="random", gaps=(0, 0), reset=False)
    bench.add("imureset 8")
    bench.add("reset 4")
    bench.add("imufirst 4")
    bench.add(f"imuwait 8 {ENGINE_WAIT}")
    reset_checks(bench)
    run_stream(bench, options, "random", (0, 100), reset=False)
    bench.finish(beats_minimum=1, out_drop=0)


def short_flow(bench, options):
    """Two frames beside a short IMU stream, so that the second frame updates the filter.

    Every sample has arrived before the update, so its beats come out in the
    re-propagation after the record. That covers at most the samples accepted
    from the enabling START on, so the beats and the snapshot are read 175
    cycles for each of them after the records instead of after the longest
    re-propagation.
    """
    options.setdefault("period", "20")
    options.setdefault("delay", "10")
    plan = frame_plan(options, count=2)
    bench.begin(drive_options(options, duration=plan[-1][1] + 0.02), bus=options.get("bus", "fast"),
                gaps=gaps_of(options.get("gaps", "0:20")))
    bench.first_frames(plan, bench.settings())
    accepted = len(bench.imu) - bench.samples_before(plan[0][1])
    bench.finish(beats_minimum=1, out_drop=0, settle=175 * accepted + 1000, snapshot_wait=0)


def latency_flow(bench, options):
    """Full-size frame with the filter enabled and an IMU stream running."""
    plan = frame_plan(options, count=3)
    bench.begin(drive_options(options, duration=plan[-1][1] + 0.3, imu_rate=1000.0), bus="lat64", gaps=(0, 200))
    settings = bench.settings()
    bench.first_frames(plan, settings)
    bench.release(bench.samples_before(plan[1][1]) + 2, wait=True)
    bench.release(bench.samples_before(plan[2][1]) + 150)
    scene = scenes.generate("static", 99, sensors=6, n=4096, mode="3d", budget=256, early_stop=False)
    bench.frame(plan[2][0], settings, scene=scene)
    bench.add("cycles")
    bench.add(f"latency {int(options.get('latency', '150000'))}")
    bench.finish(beats_minimum=1, out_drop=0)


FLOWS = {
    "stream": stream_flow,
    "determinism": stream_flow,
    "settings": settings_flow,
    "bresp": bresp_flow,
    "held": held_flow,
    "busy": busy_flow,
    "stopped": stopped_flow,
    "disable": disable_flow,
    "disable_timing": disable_timing_flow,
    "flush_reprop": flush_reprop_flow,
    "catchup": catchup_flow,
    "timeout_catchup": timeout_catchup_flow,
    "ring_adv": ring_adv_flow,
    "ring_full": stream_flow,
    "gap_illegal": gap_illegal_flow,
    "beats_init": beats_init_flow,
    "snap": snap_flow,
    "beat_at_start": beat_at_start_flow,
    "reset_mid": reset_mid_flow,
    "first_cycle": first_cycle_flow,
    "latency": latency_flow,
    "short": short_flow,
}


def main():
    parser = argparse.ArgumentParser(description="Write the script, memory images, IMU stream and expected "
                                     "results of a twist filter top-level test.")
    parser.add_argument("--out", required=True, help="test folder")
    arguments, rest = parser.parse_known_args()
    options = prep_frame.read_plusargs(rest, "prep_kf", FLOW_KEYS)
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    flow = options.get("flow", "stream")
    if flow not in FLOWS:
        raise SystemExit(f"prep_kf: unknown flow {flow}")
    print(f"prep_kf: flow {flow}, options {options}", flush=True)
    bench = Bench(out, options)
    FLOWS[flow](bench, options)
    bench.save()
    print(f"prep_kf: {len(bench.script.lines)} script lines, {bench.script.frames} frames", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
