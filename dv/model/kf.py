# Twist filter transaction model

"""Bit-accurate transaction model of the twist filter.

Events
------
The model takes an ordered list of events, each a dict with a "kind":

  {"kind": "imu", "beat": int}          an IMU beat as it transfers (128-bit int)
  {"kind": "start", "regs": dict}       an accepted START; regs are the filter
                                        registers of the new active copy, as
                                        returned by default_settings() with
                                        changes (frame_time, rec_addr, en, ...)
  {"kind": "fus_done", "meas": dict}    the frame's twist solve has finished;
                                        meas holds info (15), infovec (5) as
                                        41-bit words or float tuples, held,
                                        failed, status (TWIST_STATUS) and
                                        twist_words (VX, VY, VZ of the ego
                                        record; further words are not used)
  {"kind": "ego_done"}                  the write response of the frame's ego record
  {"kind": "timeout"}                   the timeout of the measurement at the head of
                                        the queue, not late and queued with a time
                                        origin, fired (give it where the
                                        testbench's cycle count says so: KF_TIMEOUT
                                        cycles with the information in and no beat
                                        at or after the frame time taken). The
                                        anchor then steps through the ring and
                                        extrapolates at once. With "hold": True it
                                        steps through the ring samples before the
                                        frame time, also those that arrive later,
                                        until an "extrap" event gives the moment of
                                        the extrapolation.
  {"kind": "extrap"}                    the extrapolation of a held timeout starts
  {"kind": "bresp", "err": bool}        write response of the oldest filter
                                        record still without one (optional:
                                        records left without one get an OKAY
                                        response at the end of the run)
  {"kind": "rec_hold"}                  the record consumer stops taking records:
                                        a record whose ego record is done stays
                                        in the record buffer
  {"kind": "rec_release"}               the record consumer takes records again

fus_done and ego_done belong to the last START, as the frame controller runs one
frame at a time. drive.Drive.events(settings) builds such a list from a generated
drive, and start_event, imu_event and so on build single events.

Results
-------
run(events) returns a Result with

  records    list of (address, [16 words]) in write order
  counters   the 12 counter increments in KFC_* order (KF_SAMPLES first)
  status     KF_STATUS after the last event
  irq        list of (event index, "FILTER_DONE" or "FILTER_ERR")
  beats      output beats in the order the model made them for this interleaving
  samples    accepted samples as (timestamp, fields, beat)
  anchors    (frame time, anchor state) after every processed measurement
             that leaves the filter initialized, for error figures
  expected_beat(sample, updates)
             the output beat of accepted sample number `sample` (index into
             samples) stepped with `updates` applied measurements, or None
             when the filter was uninitialized then. The RTL's UPDATES field is
             this count modulo 64, so a testbench checks each beat with
             expected_beat(index, count) for the count that the beat's UPDATES
             field matches (see beat_matches).

Settings
--------
A START's regs dict holds the registers of the filter configuration by name:
en, out_en, reject_max (KF_CTRL fields), frame_time, rec_addr (40 bits), tick,
gap, timeout, gate, q_acc, q_att, q_abias, q_gbias, r_gyro, r_vz, p0_vel,
p0_att, p0_abias, p0_gbias (raw register words) and att_init. RESET holds the
reset values, default_settings(**changes) the reset values with KF_EN and OUT_EN set, and
register_writes(settings) the APB writes (offset, value) that load them.

Files
-----
write_hex(path, words, width) writes one hex word per line. record_words(result)
flattens the records (16 words each, word 0 first, 8 hex digits), and
beat_words(result) gives the model's beats (32 hex digits). For the stimulus
of a generated drive, the IMU beats are [s["beat"] for s in scene.imu] and a
frame's hand-over as words is drive.measurement_words(frame["meas"]) (info and
infovec as 41-bit words, held, failed, twist, cov, status).

Example::

    from model import drive, kf
    scene = drive.generate(seed=1, duration=2.0)
    events = scene.events(kf.default_settings())
    result = kf.run(events)
    kf.write_hex("imu.hex", [s["beat"] for s in scene.imu], 32)
    kf.write_hex("records.hex", kf.record_words(result), 8)

    # check an RTL beat of accepted sample i
    ok = kf.beat_matches(result, i, rtl_beat)
"""

from collections import deque

from . import emf

WRAP = 1 << 32
RING = 512
QUEUE = 2

# Counter order
SAMPLES, DROP_SAMPLE, TB_RESET, RING_ADV, REJECT, LATE, MEAS_DROP, OUT_DROP, UPDATES, FLUSH, TIMEOUTS, WR_ERR = \
    range(12)
COUNTER_NAMES = ("KF_SAMPLES", "KF_DROP_SAMPLE", "KF_TB_RESET", "KF_RING_ADV", "KF_REJECT", "KF_LATE",
                 "KF_MEAS_DROP", "KF_OUT_DROP", "KF_UPDATES", "KF_FLUSH", "KF_TIMEOUTS", "KF_WR_ERR")

# Record flags
APPLIED, REJECTED, INIT, TIMEOUT, REINIT, PSEUDO_VZ, LATE_FLAG, UNINIT = (1 << bit for bit in range(8))

# Register reset values
RESET = {
    "en": 0, "out_en": 0, "reject_max": 3, "frame_time": 0, "rec_addr": 0,
    "tick": 0xD58637BD, "gap": 100000, "timeout": 0,
    "gate": 0x00000014, "q_acc": 0x00F60001, "q_att": 0x00E80001, "q_abias": 0x00EC0001,
    "q_gbias": 0x00EC0001, "r_gyro": 0x00F90001, "r_vz": 0x00F90001, "p0_vel": 0x00000001,
    "p0_att": 0x00F70001, "p0_abias": 0x00FB0001, "p0_gbias": 0x00FE0001, "att_init": 0,
}

# Register offsets of the settings
OFFSETS = {
    "frame_time": 0x604, "tick": 0x610, "gap": 0x614, "timeout": 0x618, "gate": 0x61C,
    "q_acc": 0x620, "q_att": 0x624, "q_abias": 0x628, "q_gbias": 0x62C, "r_gyro": 0x630,
    "r_vz": 0x634, "p0_vel": 0x638, "p0_att": 0x63C, "p0_abias": 0x640, "p0_gbias": 0x644,
    "att_init": 0x648,
}


def default_settings(**changes):
    """Filter registers at their reset values with KF_EN and OUT_EN set, and the given changes."""
    settings = dict(RESET, en=1, out_en=1)
    settings.update(changes)
    return settings


def register_writes(settings):
    """(offset, value) APB writes that give these settings in the shadow registers."""
    ctrl = (settings["en"] & 1) | ((settings["out_en"] & 1) << 1) | ((settings["reject_max"] & 0xF) << 8)
    writes = [(0x600, ctrl),
              (0x608, settings["rec_addr"] & 0xFFFFFFFF),
              (0x60C, (settings["rec_addr"] >> 32) & 0xFF)]
    writes += [(offset, settings[name] & 0xFFFFFFFF) for name, offset in OFFSETS.items()]
    return sorted(writes)


def imu_event(beat):
    return {"kind": "imu", "beat": beat}


def start_event(settings):
    return {"kind": "start", "regs": dict(settings)}


def fus_done_event(meas):
    return {"kind": "fus_done", "meas": meas}


def ego_done_event():
    return {"kind": "ego_done"}


def timeout_event(hold=False):
    return {"kind": "timeout", "hold": bool(hold)}


def extrap_event():
    return {"kind": "extrap"}


def bresp_event(err=False):
    return {"kind": "bresp", "err": bool(err)}


def rec_hold_event():
    return {"kind": "rec_hold"}


def rec_release_event():
    return {"kind": "rec_release"}


# ---------------------------------------------------------------------------
# Times


def diff(t, u):
    """t - u modulo 2^32 as a signed 32-bit number."""
    return ((t - u + (1 << 31)) % WRAP) - (1 << 31)


def after(t, u):
    return diff(t, u) > 0


def sample_fields(beat):
    """FX, FY, FZ, GX, GY, GZ of a beat as signed integers."""
    values = []
    for position in range(6):
        raw = (beat >> (32 + 16 * position)) & 0xFFFF
        values.append(raw - 0x10000 if raw & 0x8000 else raw)
    return values


def _as_float(value):
    if isinstance(value, tuple):
        return value
    return emf.unpack(value)


def measurement(meas):
    """Hand-over with float tuples, from either words or tuples."""
    return {
        "info": [_as_float(v) for v in meas["info"]],
        "infovec": [_as_float(v) for v in meas["infovec"]],
        "held": meas["held"] & 0x1F, "failed": meas["failed"] & 0x1F,
        "twist_words": list(meas.get("twist_words", meas.get("twist", [0] * 5)))[:3],
        "status": meas["status"],
    }


# ---------------------------------------------------------------------------
# Sequencer


class Entry:
    def __init__(self, settings, number):
        self.settings = settings
        self.frame_time = settings["frame_time"] & 0xFFFFFFFF
        self.rec_addr = settings["rec_addr"]
        self.number = number
        self.late = False
        self.no_origin = False
        self.meas = None
        self.fired = False
        self.extrap_due = False
        self.extrap_fields = None
        self.ego_done = False
        self.processed = False
        self.record = None


class Result:
    pass


class Filter:
    """The filter's sequencer around an arithmetic engine."""

    def __init__(self, engine=None):
        self.engine = engine if engine is not None else BitEngine()
        self.active = dict(RESET)
        self.counters = [0] * 12
        self.irq = []
        self.records = []
        self.awaiting = deque()
        self.wr_err = 0
        self.beats = []
        self.samples = []
        self.pending = deque()
        self.queue = []
        self.buffer = None
        self.consumer_held = False
        self.newest = [0] * 6
        self.frame_entry = None
        self.frames = 0
        self.updates = 0
        self.history = {}
        self.anchor_log = []
        self.ring_peak = 0
        self.event_index = 0
        self._forget_time()

    # state that a disable or a time-base reset clears
    def _forget_time(self):
        self.origin = False
        self.last = 0
        self.anchor_time = 0
        self.ring = deque()
        self._uninit()
        self.step_settings = None
        self.current_settings = None

    def _set_origin(self, t, fields):
        self.origin = True
        self.last = self.anchor_time = self.current_time = t
        self.ring.clear()
        self.newest = fields

    def _uninit(self):
        self.initialized = False
        self.anchor = None
        self.current = None
        self.current_time = None
        self.rejections = 0
        self.reinit = False
        self.anchor_sample = None

    def count(self, counter):
        self.counters[counter] += 1

    def pulse(self, name):
        self.irq.append((self.event_index, name))

    # events
    def run(self, events):
        for index, event in enumerate(events):
            self.event_index = index
            getattr(self, "_on_" + event["kind"])(event)
        while self.awaiting:
            self._response(False)
        return self.result()

    def _on_imu(self, event):
        if not self.active["en"]:
            return
        self.pending.append(event["beat"])
        self._feed()

    def _on_start(self, event):
        regs = dict(RESET)
        regs.update(event["regs"])
        if regs["en"] and (regs["rec_addr"] & 0x3F or not 0 < regs["gap"] < 1 << 31):
            raise ValueError("a START with KF_EN set, a misaligned KF_REC_ADDR or KF_GAP 0 or from 2^31 "
                             "is refused as illegal and gives no event")
        was_enabled = self.active["en"]
        self.active = regs
        self.frames += 1
        self.frame_entry = None
        if not regs["en"]:
            if was_enabled:
                self._flush()
                self.pending.clear()
                self._forget_time()
            return
        if not was_enabled:
            self._forget_time()

        # Judge the measurement
        if len(self.queue) >= QUEUE:
            self.count(MEAS_DROP)
            self.pulse("FILTER_ERR")
            return
        entry = Entry(regs, self.frames)
        if not self.origin:
            entry.no_origin = True
        else:
            waiting = [other for other in self.queue if not other.late and not other.no_origin]
            if not after(entry.frame_time, self.anchor_time) or \
                    any(not after(entry.frame_time, other.frame_time) for other in waiting):
                entry.late = True
                self.count(LATE)
                self.pulse("FILTER_ERR")
        self.queue.append(entry)
        self.frame_entry = entry
        self._advance()

    def _on_fus_done(self, event):
        if self.frame_entry is not None:
            self.frame_entry.meas = measurement(event["meas"])
            self._advance()

    def _on_ego_done(self, event):
        if self.frame_entry is not None:
            self.frame_entry.ego_done = True
        self._advance()

    def _on_timeout(self, event):
        # Only the head counts, and only when it is not late and has a time origin
        target = self._target()
        if target is None or target is not self._head() or target.meas is None or target.fired \
                or not target.settings["timeout"] or self.anchor_time == target.frame_time:
            return
        if any(not after(target.frame_time, t) for t, _, _ in self.ring) or \
                any(not after(target.frame_time, beat & 0xFFFFFFFF) for beat in self.pending):
            return
        target.fired = True
        target.extrap_due = not event.get("hold", False)
        target.extrap_fields = self.newest
        self._advance()

    def _on_extrap(self, event):
        target = self._target()
        if target is not None and target.fired and not target.extrap_due:
            target.extrap_due = True
            self._advance()

    def _on_rec_hold(self, event):
        self.consumer_held = True

    def _on_rec_release(self, event):
        self.consumer_held = False
        self._advance()

    def _on_bresp(self, event):
        if self.awaiting:
            self._response(event.get("err", False))

    def _response(self, error):
        self.awaiting.popleft()
        self.pulse("FILTER_DONE")
        self.wr_err = 1 if error else 0
        if error:
            self.count(WR_ERR)
            self.pulse("FILTER_ERR")

    # samples
    def _feed(self):
        while self.pending:
            target = self._target()
            if len(self.ring) >= RING and (self._held() or target is not None and target.fired):
                return
            self._judge(self.pending.popleft())

    def _judge(self, beat):
        t = beat & 0xFFFFFFFF
        fields = sample_fields(beat)
        if not self.origin:
            self._set_origin(t, fields)
            return
        if abs(diff(t, self.last)) > (self.active["gap"] & 0xFFFFFFFF):
            self.count(TB_RESET)
            self._flush()
            self._forget_time()
            self._set_origin(t, fields)
            return
        if not after(t, self.last) or not after(t, self.anchor_time):
            self.count(DROP_SAMPLE)
            return

        # Accept
        self.count(SAMPLES)
        if len(self.ring) >= RING:
            self.count(RING_ADV)
            self._anchor_step(self.ring.popleft(), None)
        index = len(self.samples)
        sample = (t, fields, index)
        self.samples.append((t, fields, None))
        self.ring.append(sample)
        self.ring_peak = max(self.ring_peak, len(self.ring))
        self.last = t
        self.newest = fields
        if self.initialized:
            self.current = self.engine.cur_step(self.current, diff(t, self.current_time), fields,
                                                self.current_settings)
            if self.active["out_en"]:
                beat = self.engine.out_beat(self.current, t, fields, self.updates, self.current_settings)
                self.beats.append(beat)
                self.samples[index] = (t, fields, beat)
        self.current_time = t
        self._advance()

    def _anchor_step(self, sample, stop):
        """Step the anchor through a sample, or up to stop within its interval."""
        t, fields, _ = sample
        end = t if stop is None else stop
        span = diff(end, self.anchor_time)
        if self.initialized:
            self.anchor = self.engine.anc_step(self.anchor, span, fields, self.step_settings)
        self.anchor_time = end
        self.anchor_sample = fields

    # queue
    def _head(self):
        return self.queue[0] if self.queue else None

    def _target(self):
        """Oldest queued measurement that is not late and has a time origin."""
        for entry in self.queue:
            if not entry.late and not entry.no_origin:
                return entry
        return None

    def _held(self):
        target = self._target()
        return target is not None and self.anchor_time == target.frame_time

    def _advance(self):
        while True:
            self._hand_off()

            # Move the anchor toward the target, also while a late measurement waits ahead of it
            target = self._target()
            if target is not None and self.anchor_time != target.frame_time:
                if target.fired:
                    self._catch_up(target)
                else:
                    while self.ring and self.anchor_time != target.frame_time:
                        first = self.ring[0]
                        if after(first[0], target.frame_time):
                            self._anchor_step(first, target.frame_time)
                        else:
                            self._anchor_step(self.ring.popleft(), None)

            # Process the head in START order
            head = self._head()
            if head is None:
                break
            if head is target and self.anchor_time != head.frame_time:
                break
            if head.meas is None or self.buffer is not None:
                break
            self._process(head, timeout=head.fired)
        self._feed()

    def _catch_up(self, target):
        """Anchor through the ring samples before the frame time, then the extrapolation when due."""
        while self.ring and after(target.frame_time, self.ring[0][0]):
            sample = self.ring.popleft()
            self._anchor_step(sample, None)
            target.extrap_fields = sample[1]
        if not target.extrap_due:
            return

        # Extrapolate from the newest sample before the frame time
        span = min(diff(target.frame_time, self.anchor_time), target.settings["gap"] & 0xFFFFFFFF)
        if self.initialized and span > 0:
            self.anchor = self.engine.extrap(self.anchor, span, target.extrap_fields, self.step_settings)
        self.anchor_time = target.frame_time
        self.anchor_sample = target.extrap_fields

        # A sample at the frame time leaves the ring without a step
        if self.ring and self.ring[0][0] == target.frame_time:
            self.ring.popleft()

    def _process(self, entry, timeout=False):
        flags = 0
        measured = 0
        nis = None
        if entry.late:
            flags |= LATE_FLAG
        elif not entry.no_origin:
            meas = entry.meas
            measured = ~(meas["held"] | meas["failed"]) & 0x1F
            settings = entry.settings
            applied = False
            if not self.initialized:
                if meas["status"] & 1 and measured & 0x3 == 0x3:
                    self.anchor, pseudo = self.engine.init(meas, settings, self.anchor_sample)
                    self.initialized = True
                    flags |= INIT | APPLIED | (REINIT if self.reinit else 0) | (PSEUDO_VZ if pseudo else 0)
                    self.reinit = False
                    applied = True
            else:
                anchor, accepted, nis, pseudo = self.engine.update(self.anchor, meas, settings, self.anchor_sample)
                flags |= PSEUDO_VZ if pseudo else 0
                if accepted:
                    self.anchor = anchor
                    flags |= APPLIED
                    applied = True
                else:
                    flags |= REJECTED
                    self.count(REJECT)
                    self.rejections += 1
                    if self.rejections >= max(1, settings["reject_max"]):
                        self._uninit()
                        self.reinit = True
            if timeout:
                flags |= TIMEOUT
                self.count(TIMEOUTS)
            self.step_settings = settings
            if applied:
                self.rejections = 0
                self.current_settings = settings
                self.updates += 1
                self.count(UPDATES)
                self._repropagate(entry)
        else:
            measured = ~(entry.meas["held"] | entry.meas["failed"]) & 0x1F
        if not self.initialized:
            flags |= UNINIT
        words = [0] * 16
        words[0] = entry.frame_time
        words[1] = flags | (measured << 8) | ((self.updates & 0xFFFF) << 16)
        if self.initialized and not entry.late and not entry.no_origin:
            words[2:16] = self.engine.record_words(self.anchor, self.anchor_sample, nis, entry.settings)
        elif nis is not None:
            words[10] = self.engine.nis_word(nis) << 16
        entry.record = words
        entry.processed = True
        if self.initialized and not entry.late and not entry.no_origin:
            self.anchor_log.append((entry.frame_time, self.anchor))
        self.queue.pop(0)
        self.buffer = entry

    def _repropagate(self, entry):
        self.current = self.engine.current_of(self.anchor)
        self.current_time = self.anchor_time
        first = self.ring[0][2] if self.ring else len(self.samples)
        self.history[self.updates] = (self.current, self.current_time, first, self.current_settings)
        for t, fields, _ in self.ring:
            self.current = self.engine.cur_step(self.current, diff(t, self.current_time), fields,
                                                self.current_settings)
            self.current_time = t

    def _hand_off(self):
        if self.buffer is not None and self.buffer.ego_done and not self.consumer_held:
            entry = self.buffer
            self.buffer = None
            self.records.append((entry.rec_addr, entry.record))
            self.awaiting.append(entry)

    def _flush(self):
        for entry in self.queue:
            self.count(FLUSH)
            self.pulse("FILTER_ERR")
            if entry is self.frame_entry:
                self.frame_entry = None
        self.queue = []

    # results
    def status(self):
        word = (1 if self.initialized else 0) | ((1 if self._held() else 0) << 1)
        word |= (len(self.queue) & 3) << 2
        word |= self.wr_err << 4
        word |= (len(self.ring) & 0x3FF) << 16
        return word

    def expected_beat(self, sample, updates):
        """Output beat of accepted sample number sample with this many applied measurements."""
        if updates not in self.history:
            return None
        _, _, first, settings = self.history[updates]
        if sample < first or sample >= len(self.samples):
            return None
        chain = self._chains.setdefault(updates, [])
        while len(chain) <= sample - first:
            state, time = chain[-1] if chain else self.history[updates][:2]
            t, fields, _ = self.samples[first + len(chain)]
            chain.append((self.engine.cur_step(state, diff(t, time), fields, settings), t))
        t, fields, _ = self.samples[sample]
        return self.engine.out_beat(chain[sample - first][0], t, fields, updates, settings)

    def result(self):
        out = Result()
        out.records = list(self.records)
        out.counters = list(self.counters)
        out.status = self.status()
        out.irq = list(self.irq)
        out.beats = list(self.beats)
        out.samples = list(self.samples)
        out.updates = self.updates
        out.anchors = list(self.anchor_log)
        out.ring_peak = self.ring_peak
        self._chains = {}
        out.expected_beat = self.expected_beat
        out.filter = self
        return out


def run(events, engine=None):
    """Run the model over an event list, see the module text."""
    return Filter(engine).run(events)


def beat_matches(result, sample, beat):
    """Whether beat is the expected output of accepted sample number sample for its UPDATES field."""
    count = (beat >> 122) & 0x3F
    for updates in sorted(result.filter.history):
        if updates % 64 == count and result.expected_beat(sample, updates) == beat:
            return True
    return False


def record_words(result):
    return [word for _, words in result.records for word in words]


def beat_words(result):
    return list(result.beats)


def write_hex(path, words, width=None):
    """One hex word per line; width in hex digits (from the largest word when not given)."""
    words = list(words)
    if width is None:
        width = max(8, max((len(f"{word:x}") for word in words), default=8))
    with open(path, "w") as handle:
        for word in words:
            handle.write(f"{word:0{width}x}\n")


# ---------------------------------------------------------------------------
# Arithmetic

ZERO = emf.ZERO
ONE = emf.ONE
GRAV = (0, 658113141, -26)
BAM2RAD = (0, 843314857, -43)
SIN_TERMS = ((1, 872628276, -42), (0, 572662306, -36), (1, 715827883, -32))
COS_TERMS = ((0, 872628276, -45), (1, 763549742, -39), (0, 715827883, -34), (1, 536870912, -30))
TAN_TERMS = ((0, 609076908, -36), (0, 751429904, -35), (0, 927167543, -34), (0, 572662306, -32),
             (0, 715827883, -31))

mul = emf.fmul
add = emf.fadd
sub = emf.fsub
neg = emf.neg

STATES = 10
ROW_SUPPORT = (0, 1, 2, 8, 9)
NEIGHBOURS = ((0, 1, 2, 4, 5, 8, 9), (0, 1, 2, 3, 4, 6, 9), (0, 1, 2, 3, 4, 7, 8), (3, 4, 8, 9), (3, 4, 8, 9))
COV_DIAGONAL = (0, 5, 9, 12, 14)


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def scaled16(word):
    """fl(M, E) of an S16 register."""
    return emf.fl(word & 0xFFFF, signed(word >> 16, 8))


def scaled24(word):
    """fl(M, E) of an S24 register."""
    return emf.fl(word & 0xFFFFFF, signed(word >> 24, 8))


def fsum(terms):
    total = ZERO
    for term in terms:
        total = add(total, term)
    return total


def _poly(terms, s2):
    c = terms[0]
    for term in terms[1:]:
        c = add(mul(c, s2), term)
    return add(mul(c, s2), ONE)


def sin(a):
    return mul(_poly(SIN_TERMS, mul(a, a)), a)


def cos(a):
    return _poly(COS_TERMS, mul(a, a))


def tan(a):
    return mul(_poly(TAN_TERMS, mul(a, a)), a)


def tri(j, k):
    """Index of (j, k) in the 55-entry upper triangle of P."""
    if j > k:
        j, k = k, j
    return j * STATES - j * (j - 1) // 2 + (k - j)


class State:
    """Velocity sums V, their float views, roll, pitch, biases and (anchor only) P."""

    def __init__(self):
        self.V = [0, 0, 0]
        self.v = [ZERO, ZERO, ZERO]
        self.roll = ZERO
        self.pitch = ZERO
        self.ba = [ZERO, ZERO, ZERO]
        self.bg = [ZERO, ZERO]   # pitch-rate bias, yaw-rate bias
        self.P = None

    def copy(self, with_p=True):
        out = State()
        out.V = list(self.V)
        out.v = list(self.v)
        out.roll = self.roll
        out.pitch = self.pitch
        out.ba = list(self.ba)
        out.bg = list(self.bg)
        out.P = list(self.P) if with_p and self.P is not None else None
        return out

    def entry(self, k):
        if k < 3:
            return self.v[k]
        if k == 3:
            return self.roll
        if k == 4:
            return self.pitch
        if k < 8:
            return self.ba[k - 5]
        return self.bg[k - 8]

    def set_entry(self, k, value):
        if k == 3:
            self.roll = value
        elif k == 4:
            self.pitch = value
        elif 5 <= k < 8:
            self.ba[k - 5] = value
        elif k >= 8:
            self.bg[k - 8] = value


def acc(V, a):
    return sat(V + emf.tofix(a, -32, 48), 48)


class Settings:
    """Float views of a measurement's settings."""

    def __init__(self, regs):
        self.regs = regs
        self.tick = scaled24(regs["tick"])
        for name in ("gate", "q_acc", "q_att", "q_abias", "q_gbias", "r_gyro", "r_vz", "p0_vel", "p0_att",
                     "p0_abias", "p0_gbias"):
            setattr(self, name, scaled16(regs[name]))
        self.roll0 = signed(regs["att_init"], 16)
        self.pitch0 = signed(regs["att_init"] >> 16, 16)


def settings_of(regs):
    cached = regs.get("_float")
    if cached is None:
        cached = Settings(regs)
        regs["_float"] = cached
    return cached


def step_values(state, span, fields, settings):
    """Named values of a state step over span ticks."""
    fx, fy, fz = (emf.fl(value, -10) for value in fields[:3])
    gx, gy, gz = (emf.fl(value, -8) for value in fields[3:])
    dt = mul(emf.fl(span & 0xFFFFFFFF, 0), settings.tick)
    d = emf.DEG2RAD
    p = mul(gx, d)
    q = mul(sub(gy, state.bg[0]), d)
    r = mul(sub(gz, state.bg[1]), d)
    sr, cr = sin(state.roll), cos(state.roll)
    sp, cp, tp = sin(state.pitch), cos(state.pitch), tan(state.pitch)
    gs = mul(GRAV, sp)
    gc = mul(GRAV, cp)
    gbx = gs
    gby = neg(mul(gc, sr))
    gbz = neg(mul(gc, cr))
    vx, vy, vz = state.v
    wx = sub(mul(q, vz), mul(r, vy))
    wy = sub(mul(r, vx), mul(p, vz))
    wz = sub(mul(p, vy), mul(q, vx))
    ax = sub(add(sub(fx, state.ba[0]), gbx), wx)
    ay = sub(add(sub(fy, state.ba[1]), gby), wy)
    az = sub(add(sub(fz, state.ba[2]), gbz), wz)
    u = add(mul(q, sr), mul(r, cr))
    rd = add(p, mul(tp, u))
    pd = sub(mul(q, cr), mul(r, sr))
    return dict(dt=dt, p=p, q=q, r=r, sr=sr, cr=cr, sp=sp, cp=cp, tp=tp, gs=gs, gc=gc, gby=gby, gbz=gbz,
                a=(ax, ay, az), u=u, rd=rd, pd=pd)


def move(state, named):
    """New state of a step from its named values."""
    out = state.copy(with_p=False)
    dt = named["dt"]
    for k in range(3):
        out.V[k] = acc(state.V[k], mul(named["a"][k], dt))
        out.v[k] = emf.fl(out.V[k], -32)
    out.roll = add(state.roll, mul(named["rd"], dt))
    out.pitch = add(state.pitch, mul(named["pd"], dt))
    return out


def transition(state, named):
    """Rows 0 to 4 of F as dicts column -> value."""
    dt = named["dt"]
    d = emf.DEG2RAD
    p, q, r = named["p"], named["q"], named["r"]
    sr, cr, tp, gs, gc = named["sr"], named["cr"], named["tp"], named["gs"], named["gc"]
    vx, vy, vz = state.v
    u = named["u"]
    rows = [
        {1: mul(r, dt), 2: mul(neg(q), dt), 4: mul(gc, dt), 5: neg(dt), 8: mul(mul(d, vz), dt),
         9: mul(neg(mul(d, vy)), dt)},
        {0: mul(neg(r), dt), 2: mul(p, dt), 3: mul(named["gbz"], dt), 4: mul(mul(gs, sr), dt), 6: neg(dt),
         9: mul(mul(d, vx), dt)},
        {0: mul(q, dt), 1: mul(neg(p), dt), 3: mul(neg(named["gby"]), dt), 4: mul(mul(gs, cr), dt), 7: neg(dt),
         8: mul(neg(mul(d, vx)), dt)},
        {3: mul(mul(tp, named["pd"]), dt), 4: mul(mul(add(ONE, mul(tp, tp)), u), dt),
         8: mul(neg(mul(mul(d, tp), sr)), dt), 9: mul(neg(mul(mul(d, tp), cr)), dt)},
        {3: mul(neg(u), dt), 8: mul(neg(mul(d, cr)), dt), 9: mul(mul(d, sr), dt)},
    ]
    F = []
    for i, row in enumerate(rows):
        entries = {}
        for j in NEIGHBOURS[i]:
            if j == i:
                entries[j] = add(ONE, row[3]) if i == 3 else ONE
            else:
                entries[j] = row.get(j, ZERO)
        F.append(entries)
    return F


def covariance_step(P, F, named, settings):
    dt = named["dt"]
    T = [[fsum(mul(F[i][j], P[tri(j, k)]) for j in NEIGHBOURS[i]) for k in range(STATES)] for i in range(5)]
    out = list(P)
    for k in range(5):
        for i in range(k + 1):
            out[tri(i, k)] = fsum(mul(T[i][j], F[k][j]) for j in NEIGHBOURS[k])
    for i in range(5):
        for k in range(5, STATES):
            out[tri(i, k)] = T[i][k]
    noise = [mul(settings.q_acc, dt)] * 3 + [mul(settings.q_att, dt)] * 2 + [mul(settings.q_abias, dt)] * 3 \
        + [mul(settings.q_gbias, dt)] * 2
    for i in range(STATES):
        out[tri(i, i)] = add(out[tri(i, i)], noise[i])
    return out


def measurement_rows(meas, settings):
    """Radar rows (h, y, r) and the pseudo row, in ascending state order."""
    A = meas["info"]
    b = meas["infovec"]
    held = meas["held"]
    failed = meas["failed"]

    def a(j, k):
        return A[emf.upper_index(j, k)]

    # Factor again, failing exactly the states of F
    active = []
    W, L, R = {}, {}, {}
    for k in range(5):
        if held >> k & 1:
            continue
        for j in active:
            c = a(j, k)
            for i in active:
                if i >= j:
                    break
                c = sub(c, mul(W[(k, i)], L[(j, i)]))
            W[(k, j)] = c
            L[(k, j)] = mul(c, R[j])
        d = a(k, k)
        for j in active:
            d = sub(d, mul(W[(k, j)], L[(k, j)]))
        if failed >> k & 1:
            continue
        R[k] = emf.frecip(d)
        active.append(k)

    # Forward substitution over the measured states
    Z = {}
    for k in active:
        z = b[k]
        for j in active:
            if j >= k:
                break
            z = sub(z, mul(L[(k, j)], Z[j]))
        Z[k] = z

    rows = []
    for j in range(5):
        if j in active:
            h = [ZERO] * 5
            h[j] = ONE
            for c in range(j + 1, 5):
                if not held >> c & 1:
                    h[c] = L.get((c, j), ZERO)
            rows.append((h, mul(Z[j], R[j]), R[j]))
        elif j == 2:
            rows.append(([ZERO, ZERO, ONE, ZERO, ZERO], ZERO, settings.r_vz))
    return rows, sum(1 << j for j in active), not (2 in active)


def filter_row(h):
    row = [ZERO] * STATES
    row[0], row[1], row[2] = h[0], h[1], h[2]
    row[8] = neg(h[4])
    row[9] = neg(h[3])
    return row


class BitEngine:
    """The filter's arithmetic as the specification gives it."""

    def cur_step(self, state, span, fields, regs):
        if span == 0:
            return state
        return move(state, step_values(state, span, fields, settings_of(regs)))

    def anc_step(self, anchor, span, fields, regs):
        if span == 0:
            return anchor
        settings = settings_of(regs)
        named = step_values(anchor, span, fields, settings)
        out = move(anchor, named)
        out.P = covariance_step(anchor.P, transition(anchor, named), named, settings)
        return out

    extrap = anc_step

    def current_of(self, anchor):
        return anchor.copy(with_p=False)

    def init(self, meas, regs, fields):
        """Prior at the twist words updated with the measurement's rows, without a gate.

        Returns (anchor, pseudo row used).
        """
        settings = settings_of(regs)
        prior = State()
        for k in range(3):
            prior.V[k] = sat(signed(meas["twist_words"][k], 32) << 22, 48)
            prior.v[k] = emf.fl(prior.V[k], -32)
        prior.roll = mul(emf.fl(settings.roll0, 0), BAM2RAD)
        prior.pitch = mul(emf.fl(settings.pitch0, 0), BAM2RAD)
        P = [ZERO] * 55
        for k in range(3):
            P[tri(k, k)] = settings.p0_vel
        P[tri(3, 3)] = P[tri(4, 4)] = settings.p0_att
        for k in (5, 6, 7):
            P[tri(k, k)] = settings.p0_abias
        P[tri(8, 8)] = P[tri(9, 9)] = settings.p0_gbias
        prior.P = P
        state, _, _, pseudo = self.update(prior, meas, regs, fields, gate=False)
        return state, pseudo

    def update(self, anchor, meas, regs, fields, gate=True):
        """(anchor, accepted, NIS, pseudo row used)."""
        settings = settings_of(regs)
        rows, _, pseudo = measurement_rows(meas, settings)
        m = len(rows)
        P = anchor.P
        gy = emf.fl(fields[4], -8)
        gz = emf.fl(fields[5], -8)

        # Noise, innovation, cross and innovation covariance
        Rm = {}
        for i in range(m):
            for l in range(i, m):
                hi, hl = rows[i][0], rows[l][0]
                n = add(mul(hi[3], hl[3]), mul(hi[4], hl[4]))
                Rm[(i, l)] = add(rows[i][2], mul(settings.r_gyro, n)) if i == l else mul(settings.r_gyro, n)
        tw = [anchor.v[0], anchor.v[1], anchor.v[2], sub(gz, anchor.bg[1]), sub(gy, anchor.bg[0])]
        nu = [sub(y, fsum(mul(h[c], tw[c]) for c in range(5))) for h, y, _ in rows]
        Hs = [filter_row(h) for h, _, _ in rows]
        B = [[fsum(mul(P[tri(k, s)], Hs[i][s]) for s in ROW_SUPPORT) for i in range(m)] for k in range(STATES)]
        S = [ZERO] * 15
        for i in range(m):
            for l in range(i, m):
                c = fsum(mul(Hs[i][s], B[s][l]) for s in ROW_SUPPORT)
                S[emf.upper_index(i, l)] = add(c, Rm[(i, l)])

        # Solve and gate
        w, _, Si = emf.ldl_solve(m, S, nu + [ZERO] * (5 - m), [ZERO] * 5, 0, True)
        nis = fsum(mul(nu[i], w[i]) for i in range(m))
        if gate and emf.gt(nis, settings.gate):
            return anchor, False, nis, pseudo

        # Gain, state and covariance
        def si(i, l):
            return Si[emf.upper_index(i, l)]

        K = [[fsum(mul(B[k][l], si(i, l)) for l in range(m)) for i in range(m)] for k in range(STATES)]
        out = anchor.copy(with_p=False)
        for k in range(STATES):
            dx = fsum(mul(K[k][i], nu[i]) for i in range(m))
            if k < 3:
                out.V[k] = acc(anchor.V[k], dx)
                out.v[k] = emf.fl(out.V[k], -32)
            else:
                out.set_entry(k, add(anchor.entry(k), dx))
        out.P = [ZERO] * 55
        for k in range(STATES):
            for j in range(k, STATES):
                c = fsum(mul(K[k][i], B[j][i]) for i in range(m))
                out.P[tri(k, j)] = sub(P[tri(k, j)], c)
        return out, True, nis, pseudo

    @staticmethod
    def nis_word(nis):
        return min(65535, max(0, emf.tofix(nis, -4, 32)))

    def twist_words(self, state, fields):
        gy = emf.fl(fields[4], -8)
        gz = emf.fl(fields[5], -8)
        words = [sat(rnd(V, 22), 32) for V in state.V]
        words.append(emf.tofix(sub(gz, state.bg[1]), -10, 32))
        words.append(emf.tofix(sub(gy, state.bg[0]), -10, 32))
        return words

    def record_words(self, anchor, fields, nis, regs):
        """Words 2 to 15 of the record; nis is the float NIS or None without a gate test."""
        settings = settings_of(regs)
        twist = self.twist_words(anchor, fields)

        def half(value, F):
            return emf.tofix(value, F, 16) & 0xFFFF

        roll = emf.tofix(mul(anchor.roll, emf.BAM), 0, 16) & 0xFFFF
        pitch = emf.tofix(mul(anchor.pitch, emf.BAM), 0, 16) & 0xFFFF
        nis_word = 0 if nis is None else self.nis_word(nis)
        P = anchor.P
        cov = [emf.tofix(P[tri(k, k)], -24, 32) for k in range(3)]
        cov.append(emf.tofix(add(P[tri(9, 9)], settings.r_gyro), -24, 32))
        cov.append(emf.tofix(add(P[tri(8, 8)], settings.r_gyro), -24, 32))
        words = [word & 0xFFFFFFFF for word in twist]
        words.append(roll | pitch << 16)
        words.append(half(anchor.ba[0], -12) | half(anchor.ba[1], -12) << 16)
        words.append(half(anchor.ba[2], -12) | half(anchor.bg[0], -10) << 16)
        words.append(half(anchor.bg[1], -10) | nis_word << 16)
        words += [word & 0xFFFFFFFF for word in cov]
        return words

    def out_beat(self, state, t, fields, updates, regs):
        words = self.twist_words(state, fields)
        beat = t & 0xFFFFFFFF
        for position, word in enumerate(words):
            beat |= (sat(word, 18) & 0x3FFFF) << (32 + 18 * position)
        return beat | ((updates & 63) << 122)
