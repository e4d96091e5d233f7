# Register map and configuration fields

# Control and status
ID = 0x000
CTRL = 0x004
STATUS = 0x008
IRQ_STATUS = 0x00C
IRQ_ENABLE = 0x010
FRAME_COUNT = 0x014
FRAME_CYCLES = 0x018

# Frame configuration
MODE = 0x040
BUDGET = 0x044
SEED = 0x048
DESC_ADDR_LO = 0x04C
DESC_ADDR_HI = 0x050
EGO_ADDR_LO = 0x054
EGO_ADDR_HI = 0x058
GATE_RANGE = 0x05C
GATE_SNR = 0x060
GATE_ELEV = 0x064
INLIER_THR = 0x068
MOVE_THR = 0x06C
SPREAD_COS = 0x070
COND_THR = 0x074
SPAN_MIN = 0x078
PRIOR_SPEED = 0x07C
PRIOR_YAW = 0x080
ENVELOPE = 0x084
ALIAS_STEP = 0x088
CONSENSUS = 0x08C
MIN_INLIERS = 0x090
NOISE_VAR = 0x094
HUBER = 0x098
MONITOR = 0x09C
MONITOR_THR = 0x0A0

# Per-sensor mount registers
SENSOR_STRIDE = 0x20
MOUNT_X = 0x100
MOUNT_Y = 0x104
MOUNT_Z = 0x108
MOUNT_YAW = 0x10C
MOUNT_PITCH = 0x110
MOUNT_ROLL = 0x114
VUNAMB = 0x118

# Counters
ERR_BUSY = 0x200
ERR_CONFIG = 0x204
ERR_DESC = 0x208
ERR_RRESP = 0x20C
ERR_BRESP = 0x210
DROP_INVALID = 0x220
DROP_RANGE = 0x224
DROP_SNR = 0x228
DROP_ELEV = 0x22C

# Calibration configuration
CAL_CTRL = 0x680
CAL_CLEAR = 0x684
CAL_REC_ADDR_LO = 0x688
CAL_REC_ADDR_HI = 0x68C
CAL_SIGMA = 0x690
CAL_GATE = 0x694
CAL_EPS = 0x698
CAL_VAR_THR = 0x69C
CAL_STEP = 0x6A0
CAL_ALAT = 0x6A4

# Calibration status and per-sensor read-outs
CAL_STATUS = 0x780
CAL_STEPS = 0x784
CAL_WR_ERR = 0x788
CAL_STRIDE = 0x20
CAL_EST = 0x800
CAL_EST_ROLL = 0x804
CAL_CORR = 0x808
CAL_CORR_ROLL = 0x80C
CAL_FLAGS = 0x810
CAL_UPDATES = 0x814
CAL_REJECTS = 0x818

# Per-sensor read-outs
R_VX = 0x300
R_VY = 0x304
R_VZ = 0x308
R_FIT = 0x30C
R_SETS = 0x310
R_SPAN = 0x314
R_YAW_ERR = 0x318

# Per-sensor refined read-outs
RF_STRIDE = 0x40
RF_VX = 0x400
RF_VY = 0x404
RF_VZ = 0x408
RF_VAR = 0x40C
RF_STAT = 0x410
RF_COV = 0x414
RF_COV_WORDS = 6

# RF_STAT fields
RF_STAT_INLIERS = 0x1FFF
RF_STAT_FIXED_SHIFT = 16
RF_STAT_REFINED = 1 << 24
RF_STAT_USABLE = 1 << 25

MAX_SENSORS = 6

# Shadow registers as offset -> (reset value, writable mask)
SHADOW = {
    MODE: (0x00000010, 0x0000037F),
    BUDGET: (0x00000100, 0x000001FF),
    SEED: (0x00000000, 0xFFFFFFFF),
    DESC_ADDR_LO: (0x00000000, 0xFFFFFFFF),
    DESC_ADDR_HI: (0x00000000, 0x000000FF),
    EGO_ADDR_LO: (0x00000000, 0xFFFFFFFF),
    EGO_ADDR_HI: (0x00000000, 0x000000FF),
    GATE_RANGE: (0xFFFF0000, 0xFFFFFFFF),
    GATE_SNR: (0x00000000, 0x0000FFFF),
    GATE_ELEV: (0x00004000, 0x0000FFFF),
    INLIER_THR: (0x00000080, 0x00003FFF),
    MOVE_THR: (0x00000100, 0x00003FFF),
    SPREAD_COS: (0x0001F839, 0x0003FFFF),
    COND_THR: (0x00000800, 0x0000FFFF),
    SPAN_MIN: (0x00000104, 0x00003F3F),
    PRIOR_SPEED: (0x00000000, 0x000FFFFF),
    PRIOR_YAW: (0x00000000, 0x000FFFFF),
    ENVELOPE: (0x00000800, 0x000FFFFF),
    ALIAS_STEP: (0x00000000, 0x0000FFFF),
    CONSENSUS: (0x00004D20, 0x0000FFFF),
    MIN_INLIERS: (0x00000008, 0x00001FFF),
    NOISE_VAR: (0x00000010, 0x0000FFFF),
    HUBER: (0x00000040, 0x00003FFF),
    MONITOR: (0x0A000004, 0xFFFF000F),
    MONITOR_THR: (0x000000B6, 0x0000FFFF),
    CAL_CTRL: (0x00000800, 0x00000F07),
    CAL_CLEAR: (0x00000000, 0x0000003F),
    CAL_REC_ADDR_LO: (0x00000000, 0xFFFFFFFF),
    CAL_REC_ADDR_HI: (0x00000000, 0x000000FF),
    CAL_SIGMA: (0x00F60033, 0x00FFFFFF),
    CAL_GATE: (0x0000038E, 0x0000FFFF),
    CAL_EPS: (0x000B0001, 0x00FFFFFF),
    CAL_VAR_THR: (0x00EB0001, 0x00FFFFFF),
    CAL_STEP: (0x038E0004, 0x7FFFFFFF),
    CAL_ALAT: (0x00000200, 0x0000FFFF),
}
for _sensor in range(MAX_SENSORS):
    for _base in (MOUNT_X, MOUNT_Y, MOUNT_Z, MOUNT_YAW, MOUNT_PITCH, MOUNT_ROLL, VUNAMB):
        SHADOW[_base + SENSOR_STRIDE * _sensor] = (0x00000000, 0x0000FFFF)


def sensor_reg(base, sensor):
    return base + SENSOR_STRIDE * sensor


def refined_reg(base, sensor):
    return base + RF_STRIDE * sensor


def refined_offsets(sensor):
    """Every refined read-out of a sensor, in address order."""
    base = refined_reg(RF_VX, sensor)
    return [base + 4 * index for index in range(5 + RF_COV_WORDS)]


def _get(source, name, default=0):
    if isinstance(source, dict):
        return source.get(name, default)
    return getattr(source, name, default)


def refined_values(result):
    """Refined read-outs of one sensor from its refiner result, as eleven words in address order.

    result is the refiner's object or dict (vel, var, inliers, fixed, refined,
    usable, cov_words), or None for a sensor that was not refined. A sensor that
    was not refined reads zero.
    """
    words = [0] * (5 + RF_COV_WORDS)
    if result is None or not _get(result, "refined", False):
        return words
    velocity = list(_get(result, "vel", (0, 0, 0)))
    words[0] = velocity[0] & 0xFFFFFFFF
    words[1] = velocity[1] & 0xFFFFFFFF
    words[2] = velocity[2] & 0xFFFFFFFF
    words[3] = min(int(_get(result, "var", 0)), 0xFFFFFFFF)
    words[4] = ((int(_get(result, "inliers", 0)) & RF_STAT_INLIERS)
                | ((int(_get(result, "fixed", 0)) & 0x7) << RF_STAT_FIXED_SHIFT)
                | RF_STAT_REFINED
                | (RF_STAT_USABLE if _get(result, "usable", False) else 0))
    for index, word in enumerate(list(_get(result, "cov_words", [0] * RF_COV_WORDS))[:RF_COV_WORDS]):
        words[5 + index] = word & 0xFFFFFFFF
    return words


def refined_readouts(results, sensor_count):
    """Refined read-outs of every sensor after a frame, as offset -> value.

    results holds the refiner result of each configured sensor (None for one
    that was not refined). Sensors at or above sensor_count read zero, because
    an accepted START clears every read-out.
    """
    readouts = {}
    for sensor in range(MAX_SENSORS):
        result = results[sensor] if sensor < min(sensor_count, len(results)) else None
        for offset, word in zip(refined_offsets(sensor), refined_values(result)):
            readouts[offset] = word
    return readouts


def yaw_err_readouts(yaw_err):
    """R_YAW_ERR of every sensor from the six signed monitor read-outs, sign-extended."""
    return {sensor_reg(R_YAW_ERR, sensor): int(yaw_err[sensor]) & 0xFFFFFFFF for sensor in range(MAX_SENSORS)}


def cal_reg(base, sensor):
    return base + CAL_STRIDE * sensor


def cal_readouts(words, steps=0, wr_err=0, status=0):
    """Calibration status, counters and every sensor's read-outs as offset -> value.

    words holds the seven read-out words of each of the six sensors, as
    cal.Unit.readout_words() gives them.
    """
    readouts = {CAL_STATUS: status, CAL_STEPS: steps & 0xFFFFFFFF, CAL_WR_ERR: wr_err & 0xFFFFFFFF}
    for sensor in range(MAX_SENSORS):
        for index, word in enumerate(words[sensor]):
            readouts[cal_reg(CAL_EST, sensor) + 4 * index] = word & 0xFFFFFFFF
    return readouts


def register_name(offset):
    """Name of a readable register, for messages."""
    names = {
        ID: "ID", CTRL: "CTRL", STATUS: "STATUS", IRQ_STATUS: "IRQ_STATUS", IRQ_ENABLE: "IRQ_ENABLE",
        FRAME_COUNT: "FRAME_COUNT", FRAME_CYCLES: "FRAME_CYCLES", MODE: "MODE", BUDGET: "BUDGET", SEED: "SEED",
        DESC_ADDR_LO: "DESC_ADDR_LO", DESC_ADDR_HI: "DESC_ADDR_HI", EGO_ADDR_LO: "EGO_ADDR_LO",
        EGO_ADDR_HI: "EGO_ADDR_HI", GATE_RANGE: "GATE_RANGE", GATE_SNR: "GATE_SNR", GATE_ELEV: "GATE_ELEV",
        INLIER_THR: "INLIER_THR", MOVE_THR: "MOVE_THR", SPREAD_COS: "SPREAD_COS", COND_THR: "COND_THR",
        SPAN_MIN: "SPAN_MIN", PRIOR_SPEED: "PRIOR_SPEED", PRIOR_YAW: "PRIOR_YAW", ENVELOPE: "ENVELOPE",
        ALIAS_STEP: "ALIAS_STEP", CONSENSUS: "CONSENSUS", MIN_INLIERS: "MIN_INLIERS", NOISE_VAR: "NOISE_VAR",
        HUBER: "HUBER", MONITOR: "MONITOR", MONITOR_THR: "MONITOR_THR", ERR_BUSY: "ERR_BUSY",
        ERR_CONFIG: "ERR_CONFIG", ERR_DESC: "ERR_DESC", ERR_RRESP: "ERR_RRESP", ERR_BRESP: "ERR_BRESP",
        DROP_INVALID: "DROP_INVALID", DROP_RANGE: "DROP_RANGE", DROP_SNR: "DROP_SNR", DROP_ELEV: "DROP_ELEV",
    }
    names.update({
        CAL_CTRL: "CAL_CTRL", CAL_CLEAR: "CAL_CLEAR", CAL_REC_ADDR_LO: "CAL_REC_ADDR_LO",
        CAL_REC_ADDR_HI: "CAL_REC_ADDR_HI", CAL_SIGMA: "CAL_SIGMA", CAL_GATE: "CAL_GATE", CAL_EPS: "CAL_EPS",
        CAL_VAR_THR: "CAL_VAR_THR", CAL_STEP: "CAL_STEP", CAL_ALAT: "CAL_ALAT", CAL_STATUS: "CAL_STATUS",
        CAL_STEPS: "CAL_STEPS", CAL_WR_ERR: "CAL_WR_ERR",
    })
    if offset in names:
        return names[offset]
    calibration = ("CAL_EST", "CAL_EST_ROLL", "CAL_CORR", "CAL_CORR_ROLL", "CAL_FLAGS", "CAL_UPDATES", "CAL_REJECTS")
    if CAL_EST <= offset < CAL_EST + CAL_STRIDE * MAX_SENSORS and (offset - CAL_EST) % CAL_STRIDE < 28:
        sensor, rest = divmod(offset - CAL_EST, CAL_STRIDE)
        return f"{calibration[rest // 4]}.s{sensor}"
    mounts = ("MOUNT_X", "MOUNT_Y", "MOUNT_Z", "MOUNT_YAW", "MOUNT_PITCH", "MOUNT_ROLL", "VUNAMB")
    results = ("R_VX", "R_VY", "R_VZ", "R_FIT", "R_SETS", "R_SPAN", "R_YAW_ERR")
    refined = ("RF_VX", "RF_VY", "RF_VZ", "RF_VAR", "RF_STAT") + tuple(f"RF_COV{i}" for i in range(RF_COV_WORDS))
    if MOUNT_X <= offset < MOUNT_X + SENSOR_STRIDE * MAX_SENSORS and (offset - MOUNT_X) % SENSOR_STRIDE < 28:
        sensor, rest = divmod(offset - MOUNT_X, SENSOR_STRIDE)
        return f"{mounts[rest // 4]}.s{sensor}"
    if R_VX <= offset < R_VX + SENSOR_STRIDE * MAX_SENSORS and (offset - R_VX) % SENSOR_STRIDE < 28:
        sensor, rest = divmod(offset - R_VX, SENSOR_STRIDE)
        return f"{results[rest // 4]}.s{sensor}"
    if RF_VX <= offset < RF_VX + RF_STRIDE * MAX_SENSORS and (offset - RF_VX) % RF_STRIDE < 44:
        sensor, rest = divmod(offset - RF_VX, RF_STRIDE)
        return f"{refined[rest // 4]}.s{sensor}"
    return f"0x{offset:03x}"


def shadow_value(regs, offset):
    reset, mask = SHADOW[offset]
    return regs.get(offset, reset) & mask


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Config:
    """Decoded fields of the active configuration."""

    def __init__(self, regs):
        self.regs = {offset: shadow_value(regs, offset) for offset in SHADOW}
        value = self.regs
        mode = value[MODE]
        self.fit3d = mode & 1
        self.mode_3d = self.fit3d
        self.unfold = (mode >> 1) & 1
        self.early_stop = (mode >> 2) & 1
        self.prior_valid = (mode >> 3) & 1
        self.sensor_count = (mode >> 4) & 7
        self.alias_k = (mode >> 8) & 3
        self.budget = value[BUDGET]
        self.seed = value[SEED]
        self.desc_addr = value[DESC_ADDR_LO] | (value[DESC_ADDR_HI] << 32)
        self.ego_addr = value[EGO_ADDR_LO] | (value[EGO_ADDR_HI] << 32)
        self.range_min = value[GATE_RANGE] & 0xFFFF
        self.range_max = value[GATE_RANGE] >> 16
        self.snr_min = value[GATE_SNR]
        self.elev_max = value[GATE_ELEV]
        self.t = value[INLIER_THR]
        self.t_move = value[MOVE_THR]
        self.spread_cos = value[SPREAD_COS]
        self.cond_thr = value[COND_THR]
        self.az_span_min = value[SPAN_MIN] & 0x3F
        self.el_span_min = (value[SPAN_MIN] >> 8) & 0x3F
        self.prior_speed = _signed(value[PRIOR_SPEED], 20)
        self.prior_yaw = _signed(value[PRIOR_YAW], 20)
        self.envelope = value[ENVELOPE]
        self.alias_step = value[ALIAS_STEP]
        self.prior_reject = value[CONSENSUS] & 0xFF
        self.low_cons = value[CONSENSUS] >> 8
        self.min_inliers = value[MIN_INLIERS]
        self.noise_var = value[NOISE_VAR]
        self.huber = value[HUBER]
        self.alpha_shift = value[MONITOR] & 0xF
        self.min_speed = value[MONITOR] >> 16
        self.monitor_thr = value[MONITOR_THR]
        self.mount_x = [_signed(value[sensor_reg(MOUNT_X, s)], 16) for s in range(MAX_SENSORS)]
        self.mount_y = [_signed(value[sensor_reg(MOUNT_Y, s)], 16) for s in range(MAX_SENSORS)]
        self.mount_z = [_signed(value[sensor_reg(MOUNT_Z, s)], 16) for s in range(MAX_SENSORS)]
        self.mount_yaw = [value[sensor_reg(MOUNT_YAW, s)] for s in range(MAX_SENSORS)]
        self.mount_pitch = [value[sensor_reg(MOUNT_PITCH, s)] for s in range(MAX_SENSORS)]
        self.mount_roll = [value[sensor_reg(MOUNT_ROLL, s)] for s in range(MAX_SENSORS)]
        self.vunamb = [value[sensor_reg(VUNAMB, s)] for s in range(MAX_SENSORS)]
        self.cal_ctrl = value[CAL_CTRL]
        self.cal_en = self.cal_ctrl & 1
        self.corr_en = (self.cal_ctrl >> 1) & 1
        self.rec_en = (self.cal_ctrl >> 2) & 1
        self.forget = (self.cal_ctrl >> 8) & 0xF
        self.cal_clear = value[CAL_CLEAR]
        self.cal_rec_addr = value[CAL_REC_ADDR_LO] | (value[CAL_REC_ADDR_HI] << 32)
        self.cal_sigma = value[CAL_SIGMA]
        self.cal_gate = value[CAL_GATE]
        self.cal_eps = value[CAL_EPS]
        self.cal_var_thr = value[CAL_VAR_THR]
        self.cal_step = value[CAL_STEP]
        self.cal_alat = value[CAL_ALAT]


def check_config(regs):
    """Legality of the shadow registers."""
    cfg = Config(regs)
    if cfg.sensor_count == 0 or cfg.sensor_count > MAX_SENSORS:
        return False, f"SENSOR_COUNT {cfg.sensor_count} outside 1 to 6"
    if cfg.budget == 0 or cfg.budget > 256:
        return False, f"BUDGET {cfg.budget} outside 1 to 256"
    if cfg.regs[DESC_ADDR_LO] & 0x7F:
        return False, "DESC_ADDR_LO bits 6:0 not zero"
    if cfg.regs[EGO_ADDR_LO] & 0x7F:
        return False, "EGO_ADDR_LO bits 6:0 not zero"
    if cfg.t_move < cfg.t:
        return False, "T_MOVE below T"
    if cfg.min_inliers < (4 if cfg.fit3d else 3):
        return False, f"MIN_INLIERS {cfg.min_inliers} too small for the mode"
    if cfg.unfold:
        for sensor in range(cfg.sensor_count):
            vunamb = cfg.vunamb[sensor]
            if vunamb < 512:
                return False, f"VUNAMB of sensor {sensor} below 512 with UNFOLD set"
            if cfg.alias_k and (cfg.alias_step == 0 or cfg.alias_step >= 2 * vunamb):
                return False, f"ALIAS_STEP {cfg.alias_step} illegal for sensor {sensor}"
    if cfg.cal_en and cfg.rec_en and cfg.regs[CAL_REC_ADDR_LO] & 0x7F:
        return False, "CAL_REC_ADDR_LO bits 6:0 not zero with CAL_EN and REC_EN set"
    if cfg.cal_en and not cfg.cal_eps & 0xFFFF:
        return False, "CAL_EPS zero with CAL_EN set"
    return True, "legal"
