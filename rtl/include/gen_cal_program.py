#!/usr/bin/env python3
"""Calibration engine program generator."""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))

from gen_kf_program import BAM, DEG2RAD, ONE, ZERO, Reg, pack_float, sign_field  # noqa: E402

# Instruction fields, from the top
OP_W = 4
ADDR_W = 9
FLAG_W = 8
IMM_W = 8
PC_W = 12
INST_W = OP_W + 3 * ADDR_W + 3 + 2 + FLAG_W + IMM_W

OP_NAMES = ("NOP", "END", "MUL", "ADD", "RECIP", "COPY", "CIN", "COUT", "CMP", "FLAG", "LDL", "RES")
OP = {name: value for value, name in enumerate(OP_NAMES)}
FLOAT_WRITERS = ("MUL", "ADD", "RECIP", "COPY", "CIN")

# Compare modes and flag operations
CMP_LT = 0
CMP_LE = 1
CMP_EQ = 2
FOP_AND = 0
FOP_OR = 1

SENSORS = 6
AXES = 3
PAIRS = ((0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2))

# Register file: the state of every sensor, two solve regions, then temporaries
STATE_WORDS = 12
STATE_COUNT = SENSORS * STATE_WORDS
REGION_BASE = STATE_COUNT
REGION_WORDS = 9
TEMP_BASE = REGION_BASE + 2 * REGION_WORDS
REG_LIMIT = 256

# Read-only sources at the top of the address space
SRC_INFO = 384
SRC_PRED = SRC_INFO + SENSORS * 6
SRC_LDL_X = SRC_PRED + SENSORS * 3
SRC_LDL_P = SRC_LDL_X + AXES
SRC_CONST = SRC_LDL_P + 6

# Flags: the result flags of every sensor, the refusal, scratch flags, then inputs
SENSOR_FLAGS = 12
FLAG_REFUSED = SENSORS * SENSOR_FLAGS
FLAG_SCRATCH = FLAG_REFUSED + 1
PROGRAM_FLAGS = 128
FLAG_INPUT = PROGRAM_FLAGS
INPUTS_PER_SENSOR = 4
IN_CONF = 0
IN_OK = 1
IN_PRIOR = 2
IN_ROWS3 = 3
FLAG_FAILED = FLAG_INPUT + SENSORS * INPUTS_PER_SENSOR
FLAG_TRUE = FLAG_FAILED + AXES
FLAG_FORGET_ON = FLAG_TRUE + 1
FLAG_PRIOR_VALID = FLAG_TRUE + 2
FLAG_APPLY = FLAG_TRUE + 3

# Named flags of a sensor block, read by the result
SENSOR_FLAG_NAMES = ("CAND", "ROWS3", "CAP", "GATED", "UPDATED", "FU", "OBS0", "OBS1", "OBS2", "BEYOND0",
                     "BEYOND1", "BEYOND2")

# Fixed-point sources of a conversion: name, width, signed
SENSOR_FIX = (("VX", 20, True), ("VY", 20, True), ("VZ", 20, True), ("SY", 20, True), ("CY", 20, True),
              ("R00", 20, True), ("R10", 20, True), ("R20", 20, True), ("C0", 16, True), ("C1", 16, True),
              ("C2", 16, True))
GLOBAL_FIX = (("SIGMA", 16, False), ("GATE", 16, False), ("EPS", 16, False), ("VAR_THR", 16, False),
              ("ALAT", 16, False), ("MIN_SPEED", 16, False), ("PRIOR_SPEED", 20, True), ("PRIOR_YAW", 20, True),
              ("FORGET", 2, False), ("LIMIT", 15, False))
FIX_SOURCES = [(f"{name}{s}", width, signed) for s in range(SENSORS) for name, width, signed in SENSOR_FIX] + \
    list(GLOBAL_FIX)
FIX = {name: index for index, (name, _, _) in enumerate(FIX_SOURCES)}
FIX_SCALED = ("SIGMA", "EPS", "VAR_THR")

# Cycles from issue until a dependent instruction can issue
LDL_CYCLES = 520
LATENCY = {"NOP": 1, "END": 1, "MUL": 7, "ADD": 7, "RECIP": 37, "COPY": 3, "CIN": 6, "COUT": 6, "CMP": 3,
           "FLAG": 1, "LDL": LDL_CYCLES, "RES": 1}

# Constants
RAD = (0, 843314857, -43)
SIXTEENTH = (0, 1 << 29, -33)
SIXTEEN = (0, 1 << 29, -25)
CONSTS = (ZERO, ONE, RAD, BAM, DEG2RAD, SIXTEENTH, SIXTEEN)


def tri(j, k):
    return PAIRS.index((min(j, k), max(j, k)))


def ldl_index(j, k):
    """Position of entry (j, k) in the solve's 5 x 5 upper triangle."""
    j, k = min(j, k), max(j, k)
    return j * 5 - j * (j - 1) // 2 + (k - j)


class Flag:
    """A scratch flag. It gets its number after scheduling."""

    def __init__(self, name):
        self.name = name
        self.addr = None

    def __repr__(self):
        return self.name


def flag_number(flag):
    return flag.addr if isinstance(flag, Flag) else flag


class Inst:
    def __init__(self, op, dst=None, a=None, b=None, na=0, nb=0, absa=0, cond=None, imm=0):
        self.op = op
        self.dst = dst
        self.a = a
        self.b = b
        self.na = na
        self.nb = nb
        self.absa = absa
        self.cond = cond
        self.imm = imm
        self.block = None
        self.step = None
        self.extra_reads = []
        self.extra_writes = []

    def reads(self):
        keys = [r for r in (self.a, self.b) if isinstance(r, Reg)]
        if self.op in ("FLAG",):
            keys = [("f", self.a), ("f", self.b)]
        if self.cond is not None:
            keys.append(("f", self.cond[0]))
            if self.op in FLOAT_WRITERS:
                keys.append(self.dst)
            if self.op in ("FLAG", "CMP"):
                keys.append(("f", self.dst))
        return keys + self.extra_reads

    def writes(self):
        keys = []
        if self.op in FLOAT_WRITERS:
            keys.append(self.dst)
        elif self.op in ("FLAG", "CMP"):
            keys.append(("f", self.dst))
        elif self.op == "COUT":
            keys.append(("w", self.dst))
        return keys + self.extra_writes


class Program:
    """Collects the instructions of the step in blocks."""

    def __init__(self):
        self.blocks = []
        self.block = []
        self.block_name = None
        self.step_name = None
        self.temp_count = 0

    def start(self, name):
        if self.block:
            self.blocks.append(self.block)
        self.block = []
        self.block_name = name

    def part(self, name):
        self.step_name = name

    def emit(self, inst):
        inst.block = self.block_name
        inst.step = self.step_name
        self.block.append(inst)
        return inst

    def temp(self, name="t"):
        self.temp_count += 1
        return Reg(f"{name}{self.temp_count}")

    # Operations that write a new temporary unless a destination is given
    def mul(self, a, b, na=0, nb=0, dst=None, cond=None, name="m"):
        dst = dst or self.temp(name)
        self.emit(Inst("MUL", dst, a, b, na, nb, cond=cond))
        return dst

    def add(self, a, b, na=0, nb=0, absa=0, dst=None, cond=None, name="a"):
        dst = dst or self.temp(name)
        self.emit(Inst("ADD", dst, a, b, na, nb, absa, cond=cond))
        return dst

    def sub(self, a, b, dst=None, cond=None, name="a"):
        return self.add(a, b, nb=1, dst=dst, cond=cond, name=name)

    def copy(self, a, na=0, absa=0, dst=None, cond=None, name="c"):
        dst = dst or self.temp(name)
        self.emit(Inst("COPY", dst, a, na=na, absa=absa, cond=cond))
        return dst

    def recip(self, a, dst=None, cond=None):
        dst = dst or self.temp("r")
        self.emit(Inst("RECIP", dst, a, cond=cond))
        return dst

    def cin(self, source, exp, name="v"):
        dst = self.temp(name)
        self.emit(Inst("CIN", dst, FIX[source], imm=exp))
        return dst

    def cout(self, word, a, exp=0, cond=None):
        self.emit(Inst("COUT", word, a, imm=exp, cond=cond))

    def cmp(self, flag, a, b, mode=CMP_LT, na=0, cond=None):
        self.emit(Inst("CMP", flag, a, b, na=na, cond=cond, imm=mode))

    def flag(self, dst, x, y, fop=FOP_AND, px=0, py=0, invert=0, cond=None):
        self.emit(Inst("FLAG", dst, x, y, cond=cond, imm={"op": fop, "px": px, "py": py, "inv": invert}))

    def sum(self, terms, name="s"):
        """Sum of products (a, b) from zero in the order given."""
        total = None
        for a, b in terms:
            product = self.mul(a, b, name="p")
            total = product if total is None else self.add(total, product, name=name)
        return total


# The step

class Step:
    """Registers, flags and the program of the calibration step."""

    def __init__(self, prog):
        self.prog = prog
        self.lam = [[Reg(f"L{s}_{j}{k}", s * STATE_WORDS + index) for index, (j, k) in enumerate(PAIRS)]
                    for s in range(SENSORS)]
        self.eta = [[Reg(f"eta{s}_{j}", s * STATE_WORDS + 6 + j) for j in range(AXES)] for s in range(SENSORS)]
        self.dhat = [[Reg(f"d{s}_{j}", s * STATE_WORDS + 9 + j) for j in range(AXES)] for s in range(SENSORS)]
        self.region = [[Reg(f"S{r}_{k}", REGION_BASE + r * REGION_WORDS + k) for k in range(REGION_WORDS)]
                       for r in range(2)]
        self.info = [[Reg(f"I{s}_{j}{k}", SRC_INFO + 6 * s + index) for index, (j, k) in enumerate(PAIRS)]
                     for s in range(SENSORS)]
        self.pred = [[Reg(f"p{s}_{i}", SRC_PRED + 3 * s + i) for i in range(AXES)] for s in range(SENSORS)]
        self.x = [Reg(f"x{k}", SRC_LDL_X + k) for k in range(AXES)]
        self.P = [Reg(f"P{j}{k}", SRC_LDL_P + index) for index, (j, k) in enumerate(PAIRS)]
        self.const = {value: Reg(f"k{index}", SRC_CONST + index) for index, value in enumerate(CONSTS)}
        self.globals = {}
        self.sensor_flags = [{} for _ in range(SENSORS)]
        for s in range(SENSORS):
            for index, name in enumerate(SENSOR_FLAG_NAMES):
                self.sensor_flags[s][name] = s * SENSOR_FLAGS + index
        self.global_flags = {}

    def L(self, s, j, k):
        return self.lam[s][tri(j, k)]

    def I(self, s, j, k):
        return self.info[s][tri(j, k)]

    def sflag(self, s, name):
        """A result flag of the sensor, or a scratch flag of its own."""
        block = self.sensor_flags[s]
        if name not in block:
            block[name] = Flag(f"{name}{s}")
        return block[name]

    def gflag(self, name):
        if name not in self.global_flags:
            self.global_flags[name] = FLAG_REFUSED if name == "REFUSED" else Flag(name)
        return self.global_flags[name]

    def keep(self, name, value):
        self.globals[name] = value
        return value

    # Values formed once per step
    def preamble(self):
        prog = self.prog
        k = self.const
        prog.part("settings")
        sig = prog.cin("SIGMA", 0, "sig")
        self.keep("wmax", prog.recip(prog.mul(sig, sig)))
        g = prog.mul(prog.cin("GATE", 0, "g"), k[RAD])
        self.keep("g2", prog.mul(g, g))
        ms = prog.cin("MIN_SPEED", -9, "ms")
        self.keep("ms2", prog.mul(ms, ms))
        self.keep("eps", prog.cin("EPS", 0, "eps"))
        self.keep("vthr", prog.cin("VAR_THR", 0, "vthr"))
        self.keep("f", prog.cin("FORGET", 0, "f"))
        self.keep("lim", prog.mul(prog.cin("LIMIT", 0, "lim"), k[RAD]))
        apply_one = prog.copy(k[ZERO], name="apply")
        prog.copy(k[ONE], dst=apply_one, cond=(FLAG_APPLY, 1))
        self.keep("apply", apply_one)

        # Prior refusal on the magnitude of the lateral acceleration
        prog.part("prior refusal")
        speed = prog.cin("PRIOR_SPEED", -10, "ps")
        yaw = prog.cin("PRIOR_YAW", -10, "py")
        lateral = prog.mul(prog.mul(speed, yaw), k[DEG2RAD])
        alat = prog.cin("ALAT", -10, "alat")
        below_pos = self.gflag("below_pos")
        below_neg = self.gflag("below_neg")
        prog.cmp(below_pos, lateral, alat)
        prog.cmp(below_neg, lateral, alat, na=1)
        below = self.gflag("below")
        prog.flag(below, below_pos, below_neg)
        prog.flag(self.gflag("REFUSED"), FLAG_PRIOR_VALID, below, py=1)

    # Sensor s up to its solve
    def pre(self, s):
        prog = self.prog
        k = self.const
        G = self.globals
        p = self.pred[s]
        F = lambda name: self.sflag(s, name)  # noqa: E731
        inp = FLAG_INPUT + INPUTS_PER_SENSOR * s

        # Inputs of the sensor
        prog.part("inputs")
        m = [prog.cin(f"{name}{s}", -11, "m") for name in ("VX", "VY", "VZ")]
        sy = prog.cin(f"SY{s}", -18, "sy")
        cy = prog.cin(f"CY{s}", -18, "cy")
        b = [prog.cin(f"{name}{s}", -18, "b") for name in ("R00", "R10", "R20")]
        uc = [prog.mul(prog.cin(f"C{j}{s}", 0, "c"), k[RAD], name="uc") for j in range(AXES)]
        u = [prog.mul(uc[j], G["apply"], name="u") for j in range(AXES)]

        # Candidate and rows
        prog.part("candidate")
        speed2 = prog.add(prog.mul(p[0], p[0]), prog.mul(p[1], p[1]), name="sp2")
        prog.cmp(F("fast"), G["ms2"], speed2)
        prog.flag(F("prior_refused"), inp + IN_PRIOR, self.gflag("REFUSED"))
        prog.flag(F("ok"), inp + IN_OK, F("prior_refused"), py=1)
        prog.flag(F("CAND"), F("ok"), F("fast"))
        prog.cmp(F("zz_zero"), self.I(s, 2, 2), k[ZERO], mode=CMP_EQ)
        prog.flag(F("rows3_in"), inp + IN_ROWS3, F("zz_zero"), py=1)
        prog.flag(F("ROWS3"), F("CAND"), F("rows3_in"))

        # Weight, capped at 1 / sigma_c^2
        prog.part("weight")
        dmax = prog.copy(self.I(s, 0, 0), name="dmax")
        prog.cmp(F("above1"), dmax, self.I(s, 1, 1))
        prog.flag(F("take1"), F("above1"), F("CAND"))
        prog.copy(self.I(s, 1, 1), dst=dmax, cond=(F("take1"), 1))
        prog.cmp(F("above2"), dmax, self.I(s, 2, 2))
        prog.flag(F("take2"), F("above2"), F("ROWS3"))
        prog.copy(self.I(s, 2, 2), dst=dmax, cond=(F("take2"), 1))
        prog.cmp(F("over"), G["wmax"], dmax)
        prog.flag(F("CAP"), F("over"), F("CAND"))
        scale = prog.copy(k[ONE], name="q")
        inverse = prog.recip(dmax, cond=(F("CAP"), 1))
        prog.mul(G["wmax"], inverse, dst=scale, cond=(F("CAP"), 1))
        row3 = prog.copy(k[ZERO], name="r3")
        prog.copy(k[ONE], dst=row3, cond=(F("ROWS3"), 1))
        scale3 = prog.mul(scale, row3, name="q3")
        W = {}
        for j, kk in PAIRS:
            W[(j, kk)] = prog.mul(self.I(s, j, kk), scale3 if kk == 2 else scale, name="W")
            W[(kk, j)] = W[(j, kk)]

        # H = [p]x G, columns yaw, pitch, roll, with H[1][0] = neg(p0) and H[2][0] = 0
        prog.part("jacobian")
        H = [[None] * 3 for _ in range(3)]
        H[0][0] = p[1]
        H[0][1] = prog.mul(p[2], cy, name="H")
        H[1][1] = prog.mul(p[2], sy, name="H")
        H[2][1] = prog.add(prog.mul(p[0], cy), prog.mul(p[1], sy), name="H")
        H[0][2] = prog.sub(prog.mul(p[1], b[2]), prog.mul(p[2], b[1]), name="H")
        H[1][2] = prog.sub(prog.mul(p[2], b[0]), prog.mul(p[0], b[2]), name="H")
        H[2][2] = prog.sub(prog.mul(p[0], b[1]), prog.mul(p[1], b[0]), name="H")
        # Sign of each stored entry against H itself
        sign = [[0, 1, 0], [1, 1, 0], [0, 0, 0]]
        H[1][0] = p[0]

        def product(i, j, value, name="p"):
            """mul(H[i][j], value), or None when H[i][j] is zero."""
            if i == 2 and j == 0:
                return None
            return prog.mul(H[i][j], value, na=sign[i][j], name=name)

        # Residual with the correction in use taken back out
        prog.part("residual")
        z = []
        for i in range(AXES):
            value = prog.sub(m[i], p[i], name="z")
            for j in range(AXES):
                term = product(i, j, u[j])
                if term is not None:
                    value = prog.add(value, term, name="z")
            z.append(value)

        # Gate on the misfit against the estimate
        prog.part("gate")
        e = []
        for i in range(AXES):
            value = z[i]
            for j in range(AXES):
                term = product(i, j, self.dhat[s][j])
                if term is not None:
                    value = prog.sub(value, term, name="e")
            e.append(value)
        e2 = prog.mul(e[2], row3, name="e2")
        p2 = prog.mul(p[2], row3, name="p2")
        qe = prog.sum([(e[0], e[0]), (e[1], e[1]), (e2, e2)], name="qe")
        qp = prog.sum([(p[0], p[0]), (p[1], p[1]), (p2, p2)], name="qp")
        prog.cmp(F("misfit"), prog.mul(G["g2"], qp), qe)
        prog.flag(F("GATED"), F("CAND"), F("misfit"))
        velocity = self.velocity_flag(s)
        prog.flag(velocity, F("CAND"), F("misfit"), py=1)
        self.ground_rows(s, {"sy": sy, "cy": cy, "b": b, "u": u})
        prog.flag(F("FU"), F("UPDATED"), FLAG_FORGET_ON)

        # Forgetting, skipped for k = 0
        prog.part("forgetting")
        updated = (velocity, 1)
        for reg in self.lam[s] + self.eta[s]:
            prog.sub(reg, prog.mul(reg, G["f"]), dst=reg, cond=(F("FU"), 1))

        # Accumulate H^T W H and H^T W z
        prog.part("accumulate")

        def hsum(j, values, name):
            """Sum over i of mul(H[i][j], values[i]), zero terms left out."""
            total = None
            for i in range(AXES):
                term = product(i, j, values[i])
                if term is not None:
                    total = term if total is None else prog.add(total, term, name=name)
            return total

        T = [[None] * 3 for _ in range(3)]
        for i in range(AXES):
            for j in range(AXES):
                total = None
                for l in range(AXES):
                    if l == 2 and j == 0:
                        continue
                    term = prog.mul(W[(i, l)], H[l][j], nb=sign[l][j], name="p")
                    total = term if total is None else prog.add(total, term, name="T")
                T[i][j] = total
        for j, kk in PAIRS:
            prog.add(self.L(s, j, kk), hsum(j, [T[i][kk] for i in range(AXES)], "S"), dst=self.L(s, j, kk),
                     cond=updated)
        w = [prog.sum([(W[(i, l)], z[l]) for l in range(AXES)], name="w") for i in range(AXES)]
        for j in range(AXES):
            prog.add(self.eta[s][j], hsum(j, w, "S"), dst=self.eta[s][j], cond=updated)
        self.ground_accumulate(s)

        # Ridge solve anchored at the correction, into the region of the sensor
        prog.part("solve inputs")
        region = self.region[s % 2]
        for index, (j, kk) in enumerate(PAIRS):
            if j == kk:
                prog.add(self.L(s, j, j), G["eps"], dst=region[index])
            else:
                prog.copy(self.L(s, j, kk), dst=region[index])
        for j in range(AXES):
            value = self.eta[s][j]
            for kk in range(AXES):
                value = prog.sub(value, prog.mul(self.L(s, j, kk), self.dhat[s][kk]), name="rhs")
            anchor = prog.mul(G["eps"], prog.sub(uc[j], self.dhat[s][j]))
            prog.add(value, anchor, dst=region[6 + j])

    def velocity_flag(self, s):
        return self.sflag(s, "UPDATED")

    def ground_rows(self, s, values):
        """Ground rows of a ground frame's step, none in this program."""

    def ground_accumulate(self, s):
        """Sums of the ground rows of a ground frame's step, none in this program."""

    def solve(self, s):
        prog = self.prog
        prog.part("solve")
        inst = prog.emit(Inst("LDL", cond=(self.sflag(s, "UPDATED"), 1), imm=s % 2))
        inst.extra_reads = list(self.region[s % 2]) + [("u", "LDL")]
        inst.extra_writes = list(self.x) + list(self.P) + [("f", FLAG_FAILED + j) for j in range(AXES)] + \
            [("u", "LDL")]

    # Sensor s after its solve
    def post(self, s):
        prog = self.prog
        k = self.const
        G = self.globals
        F = lambda name: self.sflag(s, name)  # noqa: E731
        updated = (F("UPDATED"), 1)

        # Take the solve's results before the next solve starts
        prog.part("solve results")
        for j in range(AXES):
            prog.add(self.dhat[s][j], self.x[j], dst=self.dhat[s][j], cond=updated)
            prog.flag(F(f"held{j}"), FLAG_FAILED + j, FLAG_TRUE)
        P = [prog.copy(value, name="P") for value in self.P]

        # Observed axes: variance from the data, and resolution
        prog.part("observed")
        Q = []
        square = [prog.mul(value, value, name="sq") for value in P]
        for j in range(AXES):
            spread = prog.add(prog.add(square[tri(j, 0)], square[tri(j, 1)], name="ss"), square[tri(j, 2)],
                              name="ss")
            Q.append(prog.sub(P[tri(j, j)], prog.mul(G["eps"], spread), name="Q"))
            prog.cmp(F(f"var{j}"), Q[j], G["vthr"], cond=updated)
            share = prog.mul(G["eps"], P[tri(j, j)], name="share")
            prog.cmp(F(f"res{j}"), share, k[SIXTEENTH], mode=CMP_LE, cond=updated)
            prog.flag(F(f"vr{j}"), F(f"var{j}"), F(f"res{j}"), cond=updated)
            prog.flag(F(f"OBS{j}"), F(f"vr{j}"), F(f"held{j}"), py=1, cond=updated)

        # Estimate beyond the limit by more than four standard deviations
        prog.part("limit test")
        for j in range(AXES):
            size = prog.copy(self.dhat[s][j], absa=1, name="size")
            prog.cmp(F(f"past{j}"), G["lim"], size, cond=updated)
            excess = prog.sub(size, G["lim"], name="ex")
            prog.cmp(F(f"far{j}"), prog.mul(k[SIXTEEN], Q[j]), prog.mul(excess, excess), cond=updated)
            prog.flag(F(f"beyond{j}"), F(f"past{j}"), F(f"far{j}"), cond=updated)
            prog.flag(F(f"BEYOND{j}"), F(f"beyond{j}"), F(f"OBS{j}"), cond=updated)

    def result(self, s):
        prog = self.prog
        prog.part("result")
        for j in range(AXES):
            prog.cout(j, prog.mul(self.dhat[s][j], self.const[BAM], name="t"))
        inst = prog.emit(Inst("RES", cond=(FLAG_INPUT + INPUTS_PER_SENSOR * s + IN_CONF, 1), imm=s))
        inst.extra_reads = [("w", j) for j in range(AXES)] + \
            [("f", self.sflag(s, name)) for name in SENSOR_FLAG_NAMES] + [("f", self.gflag("REFUSED"))]
        inst.extra_writes = [("o", "result")]


def build(step_class=Step):
    prog = Program()
    step = step_class(prog)
    prog.start("sensor 0")
    step.preamble()
    step.pre(0)
    step.solve(0)
    for s in range(1, SENSORS):
        prog.start(f"sensor {s}")
        step.pre(s)
        prog.start(f"sensor {s - 1} results")
        step.post(s - 1)
        step.solve(s)
        step.result(s - 1)
    prog.start(f"sensor {SENSORS - 1} results")
    step.post(SENSORS - 1)
    step.result(SENSORS - 1)
    prog.emit(Inst("END"))
    prog.start(None)
    prog.step = step
    return prog


# Scheduling and registers

def key_of(item):
    return ("r", item.addr) if isinstance(item, Reg) and item.addr is not None else \
        (("t", id(item)) if isinstance(item, Reg) else item)


def schedule(block, recip_gap=0):
    """Order a block by list scheduling on the engine's latencies, END last.

    The engine issues in program order and holds an instruction whose operands
    or destination are still in flight, so every order that keeps the
    dependences gives the same values. The block after the solve of sensor s
    holds the arithmetic of sensor s + 1 up to its own solve, which therefore
    runs while the solve of s is in flight.
    """
    body = [inst for inst in block if inst.op != "END"]
    tail = [inst for inst in block if inst.op == "END"]
    count = len(body)
    preds = [dict() for _ in range(count)]
    writer = {}
    readers = {}
    for index, inst in enumerate(body):
        reads = [key_of(item) for item in inst.reads()]
        writes = [key_of(item) for item in inst.writes()]
        for key in reads:
            if key in writer:
                before = writer[key]
                preds[index][before] = max(preds[index].get(before, 0), LATENCY[body[before].op])
        for key in writes:
            if key in writer:
                before = writer[key]
                preds[index][before] = max(preds[index].get(before, 0), LATENCY[body[before].op])
            for before in readers.get(key, []):
                # A solve reads its region until it ends
                delay = LATENCY["LDL"] if body[before].op == "LDL" else 0
                preds[index][before] = max(preds[index].get(before, 0), delay)
        for key in reads:
            readers.setdefault(key, []).append(index)
        for key in writes:
            writer[key] = index
            readers[key] = []
    succs = [[] for _ in range(count)]
    for index in range(count):
        for before, delay in preds[index].items():
            succs[before].append((index, delay))
    height = [0] * count
    for index in reversed(range(count)):
        # A solve's results are wanted by later blocks, so it counts its own latency
        height[index] = max(LATENCY[body[index].op],
                            1 + max((height[after] + delay for after, delay in succs[index]), default=0))
    ready_at = [0] * count
    waiting = [len(preds[index]) for index in range(count)]
    ready = [index for index in range(count) if waiting[index] == 0]
    order = []
    cycle = 0
    recip_free = 0

    def earliest(index):
        """Issue cycle of a ready instruction; a marked reciprocal also waits for the unit."""
        start = max(cycle, ready_at[index])
        return max(start, recip_free) if getattr(body[index], "occupies", False) else start

    while ready:
        choice = min(ready, key=lambda index: (earliest(index), -height[index], index))
        cycle = earliest(choice) + 1
        if getattr(body[choice], "occupies", False):
            recip_free = cycle - 1 + recip_gap
        order.append(choice)
        ready.remove(choice)
        for after, delay in succs[choice]:
            ready_at[after] = max(ready_at[after], cycle - 1 + delay)
            waiting[after] -= 1
            if waiting[after] == 0:
                ready.append(after)
    if len(order) != count:
        raise SystemExit("gen_cal_program: dependence cycle in a block")
    return [body[index] for index in order] + tail


def allocate(code, addresses=None):
    """Give every temporary a register, free again after its last use."""
    last = {}
    for index, inst in enumerate(code):
        for item in inst.reads() + inst.writes():
            if isinstance(item, Reg) and item.addr is None or id(item) in last:
                last[id(item)] = index
    free = sorted(addresses or range(TEMP_BASE, REG_LIMIT), reverse=True)
    release = {}
    high = TEMP_BASE
    for index, inst in enumerate(code):
        for item in inst.reads() + inst.writes():
            if isinstance(item, Reg) and item.addr is None:
                if not free:
                    raise SystemExit("gen_cal_program: out of registers")
                item.addr = free.pop()
                high = max(high, item.addr + 1)
                release.setdefault(last[id(item)], []).append(item.addr)
        free.extend(release.pop(index, []))
        free.sort(reverse=True)
    return high


def allocate_flags(code, numbers=None):
    """Give every scratch flag a number, free again after its last use."""
    last = {}
    for index, inst in enumerate(code):
        for item in inst.reads() + inst.writes():
            if isinstance(item, tuple) and isinstance(item[1], Flag):
                last[id(item[1])] = index
    free = sorted(numbers or range(FLAG_SCRATCH, PROGRAM_FLAGS), reverse=True)
    release = {}
    for index, inst in enumerate(code):
        for item in inst.reads() + inst.writes():
            if isinstance(item, tuple) and isinstance(item[1], Flag) and item[1].addr is None:
                if not free:
                    raise SystemExit("gen_cal_program: out of flags")
                item[1].addr = free.pop()
                release.setdefault(last[id(item[1])], []).append(item[1].addr)
        free.extend(release.pop(index, []))
        free.sort(reverse=True)


def assemble(prog, addresses=None, numbers=None, recip_gap=0):
    """Schedule and place the blocks. Returns the code and the register count."""
    code = [inst for block in prog.blocks for inst in schedule(block, recip_gap)]
    high = allocate(code, addresses)
    allocate_flags(code, numbers)
    if len(code) > (1 << PC_W):
        raise SystemExit("gen_cal_program: program too long")
    return code, high


# Encoding

def encode(inst):
    dst = a = b = imm = 0
    if inst.op in FLOAT_WRITERS:
        dst = inst.dst.addr
    if isinstance(inst.a, Reg):
        a = inst.a.addr
    if isinstance(inst.b, Reg):
        b = inst.b.addr
    if inst.op == "CIN":
        a = inst.a
        imm = sign_field(inst.imm, IMM_W)
    elif inst.op == "COUT":
        dst = inst.dst
        imm = sign_field(inst.imm, IMM_W)
    elif inst.op == "CMP":
        dst = flag_number(inst.dst)
        imm = inst.imm
    elif inst.op == "FLAG":
        dst, a, b = flag_number(inst.dst), flag_number(inst.a), flag_number(inst.b)
        imm = inst.imm["op"] | (inst.imm["px"] << 2) | (inst.imm["py"] << 3) | (inst.imm["inv"] << 4)
    elif inst.op in ("LDL", "RES"):
        imm = inst.imm
    condition = (0, 0, 0) if inst.cond is None else (1, 1 - inst.cond[1], flag_number(inst.cond[0]))
    fields = [OP[inst.op], dst, a, b, inst.na, inst.nb, inst.absa, *condition, imm]
    widths = [OP_W, ADDR_W, ADDR_W, ADDR_W, 1, 1, 1, 1, 1, FLAG_W, IMM_W]
    word = 0
    for field, width in zip(fields, widths):
        if not 0 <= field < 1 << width:
            raise SystemExit(f"gen_cal_program: {describe(inst)}: {field} is wider than {width} bits")
        word = word << width | field
    return word


def describe(inst):
    def name(item, negate=0, magnitude=0):
        text = item.name if isinstance(item, Reg) else str(item)
        return ("-" if negate else "") + (f"|{text}|" if magnitude else text)
    text = inst.op
    if inst.op in FLOAT_WRITERS:
        text += f" {inst.dst.name}={inst.dst.addr}"
    if inst.op in ("COUT", "CMP", "FLAG"):
        text += f" {'w' if inst.op == 'COUT' else 'f'}{flag_number(inst.dst)}"
    if inst.op == "CIN":
        text += f" {FIX_SOURCES[inst.a][0]} e{inst.imm}"
    elif inst.op == "FLAG":
        fop = ("and", "or")[inst.imm["op"]]
        text += f" {'!' if inst.imm['px'] else ''}f{flag_number(inst.a)} {fop} " \
            f"{'!' if inst.imm['py'] else ''}f{flag_number(inst.b)}"
    elif inst.op in ("LDL", "RES"):
        text += f" {inst.imm}"
    else:
        if isinstance(inst.a, Reg):
            text += " " + name(inst.a, inst.na, inst.absa)
        if isinstance(inst.b, Reg):
            text += " " + name(inst.b, inst.nb)
    if inst.cond is not None:
        text += f" if {'' if inst.cond[1] else '!'}f{flag_number(inst.cond[0])}"
    return text


def render(code, high, step):
    flags = step.sensor_flags[0]
    lines = [
        "// Generated by rtl/include/gen_cal_program.py, do not edit",
        "",
        "// Instruction fields",
        f"localparam integer CLE_PROG_LEN = {len(code)};",
        f"localparam integer CLE_PC_W = {PC_W};",
        f"localparam integer CLE_OP_W = {OP_W};",
        f"localparam integer CLE_ADDR_W = {ADDR_W};",
        f"localparam integer CLE_FLAG_W = {FLAG_W};",
        f"localparam integer CLE_IMM_W = {IMM_W};",
        f"localparam integer CLE_INST_W = {INST_W};",
        "",
        "// Operations",
    ]
    lines += [f"localparam [CLE_OP_W-1:0] CLE_OP_{name} = {OP_W}'d{value};" for value, name in enumerate(OP_NAMES)]
    lines += [
        "",
        "// Compare modes and flag operations",
        f"localparam [1:0] CLE_CMP_LT = 2'd{CMP_LT};",
        f"localparam [1:0] CLE_CMP_LE = 2'd{CMP_LE};",
        f"localparam [1:0] CLE_CMP_EQ = 2'd{CMP_EQ};",
        f"localparam [1:0] CLE_FOP_AND = 2'd{FOP_AND};",
        f"localparam [1:0] CLE_FOP_OR = 2'd{FOP_OR};",
        "",
        "// Register file and read-only sources",
        f"localparam integer CLE_STATE_WORDS = {STATE_WORDS};",
        f"localparam integer CLE_STATE_COUNT = {STATE_COUNT};",
        f"localparam integer CLE_REGION_BASE = {REGION_BASE};",
        f"localparam integer CLE_REGION_WORDS = {REGION_WORDS};",
        f"localparam integer CLE_REG_COUNT = {high};",
        f"localparam integer CLE_SRC_INFO = {SRC_INFO};",
        f"localparam integer CLE_SRC_PRED = {SRC_PRED};",
        f"localparam integer CLE_SRC_LDL_X = {SRC_LDL_X};",
        f"localparam integer CLE_SRC_LDL_P = {SRC_LDL_P};",
        f"localparam integer CLE_SRC_CONST = {SRC_CONST};",
        f"localparam integer CLE_CONST_COUNT = {len(CONSTS)};",
        "",
        "// Flags",
        f"localparam integer CLE_SENSOR_FLAGS = {SENSOR_FLAGS};",
        f"localparam integer CLE_PROGRAM_FLAGS = {PROGRAM_FLAGS};",
    ]
    for name in SENSOR_FLAG_NAMES:
        lines.append(f"localparam integer CLE_FLAG_{name} = {flags[name]};")
    lines += [
        f"localparam integer CLE_FLAG_REFUSED = {step.global_flags['REFUSED']};",
        f"localparam integer CLE_FLAG_INPUT = {FLAG_INPUT};",
        f"localparam integer CLE_INPUTS_PER_SENSOR = {INPUTS_PER_SENSOR};",
        f"localparam integer CLE_IN_CONF = {IN_CONF};",
        f"localparam integer CLE_IN_OK = {IN_OK};",
        f"localparam integer CLE_IN_PRIOR = {IN_PRIOR};",
        f"localparam integer CLE_IN_ROWS3 = {IN_ROWS3};",
        f"localparam integer CLE_FLAG_FAILED = {FLAG_FAILED};",
        f"localparam integer CLE_FLAG_TRUE = {FLAG_TRUE};",
        f"localparam integer CLE_FLAG_FORGET_ON = {FLAG_FORGET_ON};",
        f"localparam integer CLE_FLAG_PRIOR_VALID = {FLAG_PRIOR_VALID};",
        f"localparam integer CLE_FLAG_APPLY = {FLAG_APPLY};",
        "",
        "// Fixed-point sources",
        f"localparam integer CLE_FIX_PER_SENSOR = {len(SENSOR_FIX)};",
    ]
    for index, (name, _, _) in enumerate(SENSOR_FIX):
        lines.append(f"localparam integer CLE_FIX_{name} = {index};")
    for name, _, _ in GLOBAL_FIX:
        lines.append(f"localparam integer CLE_FIX_{name} = {FIX[name]};")
    lines += [f"localparam integer CLE_FIX_COUNT = {len(FIX_SOURCES)};", "", "// Constants"]
    lines += table("hem_cal_const", "[40:0]", "[2:0] index", 3,
                   [(f"41'h{pack_float(value):011x}", str(value)) for value in CONSTS], "41'h0")
    lines += ["", "// Program, one instruction an address"]
    lines += table("hem_cal_fetch", "[CLE_INST_W-1:0]", "[CLE_PC_W-1:0] address", PC_W,
                   [(f"{INST_W}'h{encode(inst):0{(INST_W + 3) // 4}x}", describe(inst)) for inst in code],
                   f"{INST_W}'h0")
    return "\n".join(lines) + "\n"


def table(name, width, argument, select_w, rows, default):
    """A function that returns one of the rows by its index."""
    select = argument.split()[-1]
    lines = [f"function {width} {name};", f"    input {argument};", "    begin", f"        case ({select})"]
    for index, (value, note) in enumerate(rows):
        lines.append(f"            {select_w}'d{index}: {name} = {value};  // {note}")
    return lines + [f"            default: {name} = {default};", "        endcase", "    end", "endfunction"]


def render_listing(code):
    lines = ["# Generated by rtl/include/gen_cal_program.py from the program of hem_cal_program.vh",
             f"program {len(code)}", "# pc\tblock\tstep\tcondition\tinstruction"]
    for address, inst in enumerate(code):
        condition = "-" if inst.cond is None else f"{'' if inst.cond[1] else '!'}f{flag_number(inst.cond[0])}"
        lines.append("\t".join((str(address), str(inst.block), str(inst.step), condition, describe(inst))))
    return "\n".join(lines) + "\n"


# Interpreter

class Machine:
    """Runs the assembled program in program order with the model's operations."""

    def __init__(self, code, emf):
        self.code = code
        self.emf = emf
        self.regs = {addr: emf.ZERO for addr in range(STATE_COUNT)}
        self.flags = [0] * (1 << FLAG_W)
        self.ldl_x = [emf.ZERO] * AXES
        self.ldl_p = [emf.ZERO] * 6
        self.words = [0] * AXES

    def clear(self, mask):
        for s in range(SENSORS):
            if (mask >> s) & 1:
                for word in range(STATE_WORDS):
                    self.regs[s * STATE_WORDS + word] = self.emf.ZERO

    def value(self, addr):
        frame = self.frame
        if addr < SRC_INFO:
            if addr not in self.regs:
                raise SystemExit(f"gen_cal_program: register {addr} read before it is written")
            return self.regs[addr]
        if addr < SRC_PRED:
            return self.emf.unpack(frame["info"][(addr - SRC_INFO) // 6][(addr - SRC_INFO) % 6])
        if addr < SRC_LDL_X:
            return self.emf.unpack(frame["pred"][(addr - SRC_PRED) // 3][(addr - SRC_PRED) % 3])
        if addr < SRC_LDL_P:
            return self.ldl_x[addr - SRC_LDL_X]
        if addr < SRC_CONST:
            return self.ldl_p[addr - SRC_LDL_P]
        index = addr - SRC_CONST
        return CONSTS[index] if index < len(CONSTS) else self.emf.ZERO

    def operand(self, addr, negate, magnitude=0):
        value = self.value(addr)
        if magnitude and value[1]:
            value = (0, value[1], value[2])
        return self.emf.neg(value) if negate else value

    def input_flags(self):
        frame = self.frame
        flags = {}
        for s in range(SENSORS):
            base = FLAG_INPUT + INPUTS_PER_SENSOR * s
            conf = int(s < frame["sensor_count"])
            kind = frame["kind"][s]
            flags[base + IN_CONF] = conf
            flags[base + IN_OK] = int(conf and frame["usable"][s] and kind != 0)
            flags[base + IN_PRIOR] = int(kind == 2)
            flags[base + IN_ROWS3] = int(kind == 1 and frame["fit3d"] and frame["vert"][s])
        flags[FLAG_TRUE] = 1
        flags[FLAG_FORGET_ON] = int(frame["forget"] != 0)
        flags[FLAG_PRIOR_VALID] = frame["prior_valid"]
        flags[FLAG_APPLY] = frame["apply"]
        for flag, value in flags.items():
            self.flags[flag] = value

    def fixed(self, index):
        """Value and own exponent of a fixed-point source."""
        frame = self.frame
        name, width, signed = FIX_SOURCES[index]
        if index < SENSORS * len(SENSOR_FIX):
            s, field = divmod(index, len(SENSOR_FIX))
            raw = (frame["vel"][s] + frame["geom"][s] + frame["corr"][s])[field]
        elif name == "FORGET":
            return 1, -frame["forget"]
        else:
            raw = frame[name.lower()]
        exp = 0
        if name in FIX_SCALED:
            exp = ((raw >> 16) & 0xFF) - (256 if raw & 0x800000 else 0)
        value = raw & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        return value, exp

    def run(self, frame):
        """Run the step of a frame. Returns the result of every configured sensor."""
        emf = self.emf
        self.frame = frame
        self.input_flags()
        results = []
        for inst in self.code:
            if inst.cond is not None and self.flags[flag_number(inst.cond[0])] != (1 if inst.cond[1] else 0):
                continue
            op = inst.op
            if op in ("MUL", "ADD"):
                a = self.operand(inst.a.addr, inst.na, inst.absa)
                b = self.operand(inst.b.addr, inst.nb)
                self.regs[inst.dst.addr] = emf.fmul(a, b) if op == "MUL" else emf.fadd(a, b)
            elif op == "RECIP":
                a = self.operand(inst.a.addr, 0)
                self.regs[inst.dst.addr] = (0, (1 << 30) - 1, 511) if a[1] == 0 else emf.frecip(a)
            elif op == "COPY":
                self.regs[inst.dst.addr] = self.operand(inst.a.addr, inst.na, inst.absa)
            elif op == "CIN":
                value, exp = self.fixed(inst.a)
                self.regs[inst.dst.addr] = emf.fl(value, exp + inst.imm)
            elif op == "COUT":
                self.words[inst.dst] = self.convert_out(inst)
            elif op == "CMP":
                a = self.operand(inst.a.addr, inst.na, inst.absa)
                b = self.operand(inst.b.addr, inst.nb)
                test = {CMP_LT: emf.lt, CMP_LE: emf.le, CMP_EQ: emf.eq}[inst.imm]
                self.flags[flag_number(inst.dst)] = int(test(a, b))
            elif op == "FLAG":
                x = self.flags[flag_number(inst.a)] ^ inst.imm["px"]
                y = self.flags[flag_number(inst.b)] ^ inst.imm["py"]
                value = (x & y) if inst.imm["op"] == FOP_AND else (x | y)
                self.flags[flag_number(inst.dst)] = value ^ inst.imm["inv"]
            elif op == "LDL":
                self.solve(inst.imm)
            elif op == "RES":
                results.append(self.result(inst.imm))
        return results

    def convert_out(self, inst):
        return self.emf.tofix(self.operand(inst.a.addr, 0), inst.imm, 16)

    def solve(self, imm, held=0, inverse=True, relative=False):
        emf = self.emf
        base = REGION_BASE + REGION_WORDS * (imm & 1)
        matrix = [emf.ZERO] * 15
        for index, (j, k) in enumerate(PAIRS):
            matrix[ldl_index(j, k)] = self.regs[base + index]
        rhs = [self.regs[base + 6 + j] for j in range(AXES)] + [emf.ZERO] * 2
        x5, failed, P = emf.ldl_solve(AXES, matrix, rhs, [emf.ZERO] * 5, held, inverse, relative=relative)
        self.ldl_x = list(x5[:AXES])
        self.ldl_p = [P[ldl_index(j, k)] for j, k in PAIRS]
        for j in range(AXES):
            self.flags[FLAG_FAILED + j] = (failed >> j) & 1

    def result(self, s):
        flags = self.flags
        base = s * SENSOR_FLAGS
        named = {name: flags[base + index] for index, name in enumerate(SENSOR_FLAG_NAMES)}
        prior = flags[FLAG_INPUT + INPUTS_PER_SENSOR * s + IN_PRIOR]
        updated = named["UPDATED"]
        return {
            "sensor": s,
            "updated": updated,
            "gated": named["GATED"],
            "prior_ref": prior & named["CAND"],
            "alat_refused": prior & flags[FLAG_REFUSED],
            "observed": sum(named[f"OBS{j}"] << j for j in range(AXES)) if updated else 0,
            "beyond": sum(named[f"BEYOND{j}"] << j for j in range(AXES)) if updated else 0,
            "target": list(self.words),
        }

    def state(self, s):
        words = [self.regs[s * STATE_WORDS + k] for k in range(STATE_WORDS)]
        return words[:6], words[6:9], words[9:]


# Random frames for the check

def s16_word(mantissa, exp):
    return (mantissa & 0xFFFF) | ((exp & 0xFF) << 16)


def random_settings(rng):
    """Register words of a frame's calibration settings."""
    return {
        "cal_ctrl": 1 | (rng.choice((0, 1, 1)) << 1) | (rng.choice((0, 0, 2, 5, 9, 15)) << 8),
        "cal_step": rng.choice((4, 20, 200)) | (rng.choice((0x38E, 0x100, 20, 0)) << 16),
        "sigma": rng.choice((s16_word(51, -10), s16_word(51, -10), s16_word(1, -16), 0, s16_word(200, -4))),
        "eps": rng.choice((s16_word(1, 7), s16_word(1, 7), s16_word(3, 2), s16_word(1, 12), s16_word(1, -40))),
        "var_thr": rng.choice((s16_word(1, -19), s16_word(1, -19), s16_word(1, -12), s16_word(7, -30))),
        "gate": rng.choice((0x38E, 0x38E, 0x40, 0x2000)),
        "alat": rng.choice((0x200, 0x200, 0, 0x40)),
        "mode_3d": rng.choice((0, 1, 1)),
        "sensor_count": rng.choice((6, 6, 6, 4, 1, 0)),
        "prior_valid": rng.choice((0, 1, 1)),
        "prior_speed": rng.randint(-30 << 10, 30 << 10),
        "prior_yaw": rng.choice((0, rng.randint(-20 << 10, 20 << 10))),
        "min_speed": rng.choice((512, 512, 0, 8000)),
    }


def random_inputs(rng, emf, cal, mounts, errors, settings, full=False):
    """Per-sensor inputs as the model takes them, for sensors with the given mounts and mount errors.

    With full set, every sensor is a candidate with three rows, the longest step.
    """
    inputs = []
    for s in range(SENSORS):
        yaw, pitch, roll = mounts[s]
        kind = 1 if full else rng.choice((0, 1, 1, 1, 2, 2))
        p = [rng.uniform(-35.0, 35.0), rng.uniform(-35.0, 35.0), rng.uniform(-1.5, 1.5) if kind == 1 else 0.0]
        if full:
            p[0] = rng.choice((-1, 1)) * rng.uniform(8.0, 35.0)
        elif rng.randrange(12) == 0:
            p = [rng.uniform(-0.5, 0.5), rng.uniform(-0.5, 0.5), 0.0]
        geom = cal.geometry(yaw, pitch, roll)
        cy, sy = geom[1] / 2.0 ** 18, geom[0] / 2.0 ** 18
        b = [value / 2.0 ** 18 for value in geom[2:]]
        d = errors[s]
        turn = [p[1] * d[0] - p[2] * cy * d[1] + (p[1] * b[2] - p[2] * b[1]) * d[2],
                -p[0] * d[0] - p[2] * sy * d[1] + (p[2] * b[0] - p[0] * b[2]) * d[2],
                (p[0] * cy + p[1] * sy) * d[1] + (p[0] * b[1] - p[1] * b[0]) * d[2]]
        noise = 0.3 if rng.randrange(10) == 0 and not full else 0.02
        vel = [max(-(1 << 19), min((1 << 19) - 1, round((p[i] + turn[i] + rng.gauss(0.0, noise)) * 2048)))
               for i in range(AXES)]
        flat = not full and (not settings["fit3d"] or rng.randrange(4) == 0)
        diagonal = [rng.uniform(2e2, 4e5) for _ in range(AXES)]
        info = []
        for j, k in PAIRS:
            if flat and 2 in (j, k):
                value = 0.0
            elif j == k:
                value = diagonal[j]
            else:
                value = rng.uniform(-0.3, 0.3) * (diagonal[j] * diagonal[k]) ** 0.5
            info.append(emf.pack(emf.fl(round(value * 2 ** 12), -12)))
        pred = [emf.pack(emf.fl(round(value * 2 ** 16), -16)) for value in p]
        inputs.append({"usable": int(full or rng.randrange(10) != 0), "vel": tuple(vel), "info": info,
                       "pred": pred, "kind": kind, "vert": 1 if full else rng.choice((0, 1, 1)),
                       "geom": tuple(geom)})
    return inputs


def frame_of(settings, setup, inputs):
    """The engine's inputs of a frame, as the interpreter takes them."""
    model = setup.settings
    return {
        "info": [entry["info"] for entry in inputs],
        "pred": [entry["pred"] for entry in inputs],
        "kind": [entry["kind"] for entry in inputs],
        "usable": [entry["usable"] for entry in inputs],
        "vert": [entry["vert"] for entry in inputs],
        "vel": [list(entry["vel"]) for entry in inputs],
        "geom": [list(entry["geom"]) for entry in inputs],
        "corr": [list(corr) for corr in setup.corr],
        "sensor_count": model["sensor_count"],
        "fit3d": model["fit3d"],
        "forget": model["forget"],
        "prior_valid": model["prior_valid"],
        "apply": setup.apply,
        "sigma": model["sigma"],
        "gate": model["gate"],
        "eps": model["eps"],
        "var_thr": model["var_thr"],
        "alat": model["alat"],
        "min_speed": model["min_speed"],
        "prior_speed": model["prior_speed"] & 0xFFFFF,
        "prior_yaw": model["prior_yaw"] & 0xFFFFF,
        "limit": model["limit"],
    }


class Sequence:
    """Frames of one random drive: settings, clears and inputs, with the model's unit beside them."""

    def __init__(self, rng, emf, cal, full=False):
        self.full = full
        self.rng = rng
        self.emf = emf
        self.cal = cal
        self.unit = cal.new_unit()
        self.mounts = [(rng.randrange(1 << 16), rng.randint(-3000, 3000) & 0xFFFF, rng.randint(-3000, 3000) & 0xFFFF)
                       for _ in range(SENSORS)]
        self.errors = [[rng.uniform(-0.05, 0.05) for _ in range(AXES)] for _ in range(SENSORS)]

    def model_step(self, setup, inputs):
        return self.cal.step(self.unit, setup, inputs)

    def next(self):
        """Returns the clear mask, the engine frame and the model's step result of the next frame."""
        rng, cal = self.rng, self.cal
        words = random_settings(rng)
        if self.full:
            words.update(mode_3d=1, sensor_count=SENSORS, gate=0x2000, min_speed=512)
        settings = cal.settings_from_ports(words["cal_ctrl"], words["cal_step"], words["sigma"], words["eps"],
                                           words["var_thr"], words["gate"], words["alat"], words["mode_3d"],
                                           words["sensor_count"], words["prior_valid"], words["prior_speed"],
                                           words["prior_yaw"], words["min_speed"])
        clear = rng.getrandbits(SENSORS) if rng.randrange(15) == 0 else 0
        self.settings = settings
        self.unit, setup = cal.start(self.unit, settings, clear)
        inputs = random_inputs(rng, self.emf, cal, self.mounts, self.errors, settings, self.full)
        result = self.model_step(setup, inputs)
        self.unit = result.unit
        return clear, frame_of(words, setup, inputs), result


def expected_results(result, frame):
    """Result of every configured sensor as the engine gives it, from the model's step."""
    expected = []
    for s in range(frame["sensor_count"]):
        state = result.unit.sensors[s]
        flags = state.flags()
        updated = int(bool(flags & 0x10))
        expected.append({
            "sensor": s,
            "updated": updated,
            "gated": int(bool(flags & 0x20)),
            "prior_ref": int(bool(flags & 0x40)),
            "alat_refused": int(bool(flags & 0x80)),
            "observed": state.observed if updated else 0,
            "target": state.estimate(),
        })
    return expected


def corrected(result, corr, settings_limit, step, corr_en):
    """The correction and LIMIT flag that the unit forms from an engine result."""
    if not result["updated"]:
        return None
    if not corr_en:
        return list(corr), False
    corr = list(corr)
    for j in range(AXES):
        if (result["observed"] >> j) & 1:
            target = max(-settings_limit, min(settings_limit, result["target"][j]))
            corr[j] += max(-step, min(step, target - corr[j]))
    return corr, bool(result["beyond"]) or any(abs(value) > settings_limit for value in corr)


def check(code, count, seed, frames=12):
    sys.path.insert(0, str(ROOT))
    from dv.model import cal, emf  # noqa: E402
    rng = random.Random(seed)
    outcomes = {}
    for trial in range(count):
        sequence = Sequence(rng, emf, cal)
        machine = Machine(code, emf)
        for index in range(frames):
            before = [list(state.corr) for state in sequence.unit.sensors]
            clear, frame, result = sequence.next()
            machine.clear(clear)
            got = machine.run(frame)
            problems = compare(machine, got, frame, result, before, clear, sequence.settings)
            for mine in got:
                name = "updated" if mine["updated"] else "gated" if mine["gated"] else "skipped"
                outcomes[name] = outcomes.get(name, 0) + 1
            if problems:
                raise SystemExit(f"gen_cal_program: sequence {trial} frame {index}: " + "; ".join(problems[:8]))
    print(f"gen_cal_program: {count * frames} frames in {count} random sequences match the calibration model "
          f"(sensor steps: " + ", ".join(f"{name} {value}" for name, value in sorted(outcomes.items())) + ")")


def compare(machine, got, frame, result, before, clear, settings):
    """Differences of the state, the results and the correction formed from them against the model."""
    problems = []
    model = result.unit
    for s in range(SENSORS):
        state = model.sensors[s]
        if machine.state(s) != (state.lam, state.eta, state.dhat):
            problems.append(f"state of sensor {s}")
    want = expected_results(result, frame)
    if len(got) != len(want):
        problems.append(f"{len(got)} results for {len(want)} sensors")
    for mine, theirs in zip(got, want):
        for key, value in theirs.items():
            if mine[key] != value:
                problems.append(f"sensor {mine['sensor']} {key} {mine[key]} != {value}")
        s = mine["sensor"]
        old = [0, 0, 0] if (clear >> s) & 1 else before[s]
        formed = corrected(mine, old, settings["limit"], settings["step"], settings["corr_en"])
        if formed is not None and formed != (model.sensors[s].corr, model.sensors[s].limit):
            problems.append(f"sensor {s} correction {formed} != {model.sensors[s].corr} {model.sensors[s].limit}")
    return problems


def main():
    parser = argparse.ArgumentParser(description="Write hem_cal_program.vh, or check the program against the "
                                     "calibration model in dv/model/cal.py.")
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent / "hem_cal_program.vh"))
    parser.add_argument("--check", type=int, default=0, metavar="N",
                        help="run the program on N random sequences of frames beside the model, and write nothing")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--listing", action="store_true", help="print the scheduled program")
    parser.add_argument("--listing-out", metavar="FILE", help="write the program listing to FILE, and not the table")
    options = parser.parse_args()
    prog = build()
    code, high = assemble(prog)
    if options.listing:
        for address, inst in enumerate(code):
            print(f"{address:5d} {describe(inst)}")
    if options.check:
        check(code, options.check, options.seed)
        return
    if options.listing_out:
        Path(options.listing_out).write_text(render_listing(code))
        print(f"gen_cal_program: listing of {len(code)} instructions written to {options.listing_out}")
        return
    Path(options.out).write_text(render(code, high, prog.step))
    print(f"gen_cal_program: {len(code)} instructions, {high} registers, written to {options.out}")


if __name__ == "__main__":
    main()
