#!/usr/bin/env python3
"""Ground job program generator for the calibration engine."""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cal_program as cal_gen  # noqa: E402
from gen_cal_program import CONSTS, FIX_SOURCES, FLAG_FAILED, FLAG_INPUT, FLAG_TRUE, INST_W, PC_W, RAD, REGION_BASE, \
    SENSORS, SRC_CONST, SRC_LDL_P, SRC_LDL_X, ZERO, Flag, Inst, Machine, Program, Reg, describe, encode, \
    table  # noqa: E402
from gen_kf_program import pack_float  # noqa: E402

# Program addresses: the ground table follows the step's table
GROUND_PC_BASE = 2560

# Register file: plane results of every sensor, then the rows for the step
PLANE_WORDS = 7
PLANE_BASE = 184
ROW_WORDS = 5
ROW_BASE = PLANE_BASE + SENSORS * PLANE_WORDS
TEMP_ADDRESSES = list(range(cal_gen.TEMP_BASE, PLANE_BASE))
REG_COUNT = ROW_BASE + SENSORS * ROW_WORDS

# Constants of the ground jobs above those of the step
SRC_GCONST = SRC_CONST + 8
TINY = (0, 1 << 29, -39)
GCONSTS = (TINY,)

# Result flags of the jobs
GF_HELD_A = 73
GF_HELD_B = GF_HELD_A + 1
GF_VALID = GF_HELD_A + 2
GF_DR_A = GF_HELD_A + 3
GF_DR_B = GF_HELD_A + 4
GF_SUS = GF_HELD_A + 5
GF_REF = GF_SUS + SENSORS
GF_ROW0 = GF_REF + SENSORS
GF_ROW1 = GF_ROW0 + SENSORS
GF_END = GF_ROW1 + SENSORS
SCRATCH_FLAGS = [flag for flag in range(cal_gen.PROGRAM_FLAGS) if not GF_HELD_A <= flag < GF_END]

# Input flags of the jobs
GIN_HELD_A = 160
GIN_HELD_B = GIN_HELD_A + 1
GIN_SENSOR = GIN_HELD_A + 2
GIN_PLANE = GIN_SENSOR + SENSORS
GIN_HA = GIN_PLANE + SENSORS
GIN_HB = GIN_HA + SENSORS
GIN_VS_GE = GIN_HB + SENSORS
GIN_END = GIN_VS_GE + SENSORS

# Ground rows of the step: input rows and result flags of every sensor
GIN_ROW0 = GIN_END
GIN_ROW1 = GIN_ROW0 + SENSORS
GS_UPDATED = 102
GS_GATED = GS_UPDATED + SENSORS
STEP_FLAGS = [flag for flag in range(cal_gen.FLAG_SCRATCH, cal_gen.PROGRAM_FLAGS)
              if not GS_UPDATED <= flag < GS_GATED + SENSORS]
STEP_PC_BASE = 4608
PC_BITS = 13

# Fixed-point sources of the jobs, after those of the step
GROUND_FIX = [("S0", 48, True), ("SX", 48, True), ("SY", 48, True), ("SZ", 48, True), ("SXX", 48, True),
              ("SXY", 48, True), ("SYY", 48, True), ("SXZ", 48, True), ("SYZ", 48, True), ("SZZ", 48, True),
              ("NM3", 14, True), ("NOISE", 16, False), ("MZG", 17, True), ("SUSPECT", 12, False)] + \
    [(f"{axis}{s}", 16, True) for axis in ("MX", "MY", "MZ") for s in range(SENSORS)] + \
    [("GSIGMA", 16, False), ("GGATE", 16, False)]
STEP_FIX_COUNT = len(FIX_SOURCES)
GFIX = {name: STEP_FIX_COUNT + index for index, (name, _, _) in enumerate(GROUND_FIX)}
FIX_SOURCES.extend(GROUND_FIX)
SUM_NAMES = ("S0", "SX", "SY", "SZ", "SXX", "SXY", "SYY", "SXZ", "SYZ", "SZZ")

# Solve immediates: region 0, ground solve (relative test, job mask), inverse
LDL_GROUND = 2
LDL_INVERSE = 4

# Conversion words out
WORD_HQ, WORD_AQ, WORD_BQ, WORD_HEIGHT, WORD_SLOPE_X, WORD_SLOPE_Y, WORD_VAR, WORD_EH = range(8)
ROAD_OUT = ((-16, 24), (-24, 32), (-24, 32), (-32, 32), (-40, 32), (-40, 32), (-40, 32))

# Cycles that the reciprocal unit is held by one operation, for the scheduler
RECIP_GAP = 36

# Suspect removals that the unrolled search allows: |VS| >= 2 k + 3 for removal k
REMOVALS = max(0, (SENSORS - 1) // 2)


class Jobs:
    """Registers, flags and programs of the three ground jobs."""

    def __init__(self):
        self.const = {value: Reg(f"k{index}", SRC_CONST + index) for index, value in enumerate(CONSTS)}
        self.tiny = Reg("tiny", SRC_GCONST)
        self.x = [Reg(f"x{k}", SRC_LDL_X + k) for k in range(3)]
        self.P = [Reg(f"P{index}", SRC_LDL_P + index) for index in range(6)]
        self.region = [Reg(f"S0_{k}", REGION_BASE + k) for k in range(cal_gen.REGION_WORDS)]
        self.plane = [[Reg(f"g{s}_{name}", PLANE_BASE + PLANE_WORDS * s + index)
                       for index, name in enumerate(("h", "a", "b", "Maa", "Mab", "Mbb", "om"))]
                      for s in range(SENSORS)]
        self.rows = [[Reg(f"r{s}_{name}", ROW_BASE + ROW_WORDS * s + index)
                      for index, name in enumerate(("zg0", "zg1", "wg00", "wg01", "wg11"))]
                     for s in range(SENSORS)]

    def cin(self, prog, name, exp, dst=None):
        dst = dst or prog.temp(name.lower())
        prog.emit(Inst("CIN", dst, GFIX[name], imm=exp))
        return dst

    # Pass jobs
    def pass_job(self, final):
        prog = Program()
        k = self.const
        prog.start(f"pass {2 if final else 1}")
        prog.part("sums")
        region = self.region
        for index, (name, exp) in enumerate((("S0", 0), ("SX", -7), ("SY", -7), ("SXX", -14), ("SXY", -14),
                                             ("SYY", -14), ("SZ", -7), ("SXZ", -14), ("SYZ", -14))):
            self.cin(prog, name, exp, dst=region[index])
        A = {(0, 0): region[0], (0, 1): region[1], (0, 2): region[2], (1, 1): region[3], (1, 2): region[4],
             (2, 2): region[5]}
        c = region[6:9]

        prog.part("solve")
        inst = prog.emit(Inst("LDL", imm=LDL_GROUND | (LDL_INVERSE if final else 0)))
        inst.extra_reads = list(region) + [("u", "LDL")]
        inst.extra_writes = list(self.x) + list(self.P) + [("f", FLAG_FAILED + j) for j in range(3)] + \
            [("u", "LDL")]
        prog.flag(GF_HELD_A, GIN_HELD_A, FLAG_FAILED + 1, fop=cal_gen.FOP_OR)
        prog.flag(GF_HELD_B, GIN_HELD_B, FLAG_FAILED + 2, fop=cal_gen.FOP_OR)
        theta = self.x
        prog.cout(WORD_HQ, theta[0], -7)
        prog.cout(WORD_AQ, theta[1], -17)
        prog.cout(WORD_BQ, theta[2], -17)
        if final:
            self.final_plane(prog, A, c, theta)
        prog.emit(Inst("END"))
        prog.start(None)
        return prog

    def final_plane(self, prog, A, c, theta):
        k = self.const
        active_a = (GF_HELD_A, 0)
        active_b = (GF_HELD_B, 0)
        both = Flag("both")
        prog.flag(both, GF_HELD_A, GF_HELD_B, px=1, py=1)

        # Weighted residual sum at the solution
        prog.part("residual")
        zz = self.cin(prog, "SZZ", -14)
        R = prog.sub(zz, prog.mul(theta[0], c[0]), name="R")
        prog.sub(R, prog.mul(theta[1], c[1], cond=active_a), dst=R, cond=active_a)
        prog.sub(R, prog.mul(theta[2], c[2], cond=active_b), dst=R, cond=active_b)

        # Variance per unit weight, floored
        prog.part("variance")
        nv = self.cin(prog, "NOISE", -14)
        V = prog.mul(R, prog.recip(self.cin(prog, "NM3", 0)), name="V")
        above = Flag("above")
        prog.cmp(above, nv, V)
        prog.copy(nv, dst=V, cond=(above, 0))

        # Information, zero in held rows and columns
        prog.part("information")
        iv = prog.recip(V)
        conditions = {(0, 0): None, (0, 1): active_a, (0, 2): active_b, (1, 1): active_a, (1, 2): (both, 1),
                      (2, 2): active_b}
        info = {}
        for pair, cond in conditions.items():
            if cond is None:
                info[pair] = prog.mul(A[pair], iv, name="I")
            else:
                info[pair] = prog.copy(k[ZERO], name="I")
                prog.mul(A[pair], iv, dst=info[pair], cond=cond)

        # Slope information with h eliminated
        prog.part("slope information")
        r0 = prog.recip(info[(0, 0)])
        ta = prog.mul(info[(0, 1)], r0, name="ta")
        tb = prog.mul(info[(0, 2)], r0, name="tb")
        maa = prog.sub(info[(1, 1)], prog.mul(ta, info[(0, 1)]), name="Maa")
        mab = prog.sub(info[(1, 2)], prog.mul(ta, info[(0, 2)]), name="Mab")
        mbb = prog.sub(info[(2, 2)], prog.mul(tb, info[(0, 2)]), name="Mbb")

        # Height information and height error
        prog.part("height")
        om = prog.recip(prog.mul(self.P[0], V))
        eh = prog.copy(prog.add(theta[0], self.cin(prog, "MZG", -10)), na=1, name="eh")

        # Read-outs and the plane of the sensor
        prog.part("read-outs")
        prog.cout(WORD_HEIGHT, theta[0], -16)
        prog.cout(WORD_SLOPE_X, theta[1], -24)
        prog.cout(WORD_SLOPE_Y, theta[2], -24)
        prog.cout(WORD_VAR, V, -14)
        prog.cout(WORD_EH, eh, -10)
        for s in range(SENSORS):
            for dst, value in zip(self.plane[s], list(theta) + [maa, mab, mbb, om]):
                prog.copy(value, dst=dst, cond=(GIN_SENSOR + s, 1))

    # Fused job
    def solve2(self, prog, sums, enable, tag, covariance=False):
        """solve2 of (p, r, t, ma, mb), skipped where enable is clear. Returns x, (Da, Db) and C when asked."""
        k = self.const
        p, r, t, ma, mb = sums
        cp, ct, good, small, full, only_p, only_t, db = (Flag(f"{name}{tag}") for name in (
            "cp", "ct", "good", "small", "full", "onlyp", "onlyt", "db"))
        positive = Flag(f"pp{tag}")
        prog.cmp(positive, k[ZERO], p)
        prog.flag(cp, positive, enable)
        prog.cmp(positive, k[ZERO], t)
        prog.flag(ct, positive, enable)
        pt = prog.mul(p, t, name="pt")
        det = prog.sub(pt, prog.mul(r, r), name="det")
        prog.cmp(good, k[ZERO], det)
        prog.cmp(small, det, prog.mul(pt, self.tiny))
        prog.flag(good, good, small, py=1)
        prog.flag(full, cp, ct)
        prog.flag(full, full, good)
        prog.flag(only_p, cp, full, py=1)
        prog.flag(only_t, cp, ct, px=1)
        xa = prog.copy(k[ZERO], name="xa")
        xb = prog.copy(k[ZERO], name="xb")
        C = [prog.copy(k[ZERO], name="C") for _ in range(3)] if covariance else None
        # One reciprocal serves the branch taken: of det, of p alone or of t alone
        on = (full, 1)
        solved = Flag(f"solved{tag}")
        prog.flag(solved, cp, ct, fop=cal_gen.FOP_OR)
        divisor = prog.copy(det, name="den")
        prog.copy(p, dst=divisor, cond=(only_p, 1))
        prog.copy(t, dst=divisor, cond=(only_t, 1))
        inverse = prog.recip(divisor, cond=(solved, 1))
        prog.block[-1].occupies = True
        prog.mul(prog.sub(prog.mul(t, ma), prog.mul(r, mb)), inverse, dst=xa, cond=on)
        prog.mul(prog.sub(prog.mul(p, mb), prog.mul(r, ma)), inverse, dst=xb, cond=on)
        if covariance:
            prog.mul(t, inverse, dst=C[0], cond=on)
            prog.copy(prog.mul(r, inverse, cond=on), na=1, dst=C[1], cond=on)
            prog.mul(p, inverse, dst=C[2], cond=on)
        prog.mul(ma, inverse, dst=xa, cond=(only_p, 1))
        prog.mul(mb, inverse, dst=xb, cond=(only_t, 1))
        if covariance:
            prog.copy(inverse, dst=C[0], cond=(only_p, 1))
            prog.copy(inverse, dst=C[2], cond=(only_t, 1))
        prog.flag(db, full, only_t, fop=cal_gen.FOP_OR)
        # a is determined exactly when p > 0
        return (xa, xb), (cp, db), C

    def excluded_sums(self, prog, moments, members, wanted):
        """Sums over the members without t, for every t of wanted, sharing the sums over the members below t."""
        k = self.const
        below = [prog.copy(k[ZERO], name="pre") for _ in range(5)]
        result = {}
        for t in range(SENSORS):
            values = self.plane[t][3:6] + list(moments[t])
            if t in wanted:
                sums = [prog.copy(value, name="sum") for value in below]
                for u in range(t + 1, SENSORS):
                    for index in range(5):
                        prog.add(sums[index], (self.plane[u][3:6] + list(moments[u]))[index], dst=sums[index],
                                 cond=(members[u], 1))
                result[t] = sums
            if t < SENSORS - 1:
                for index in range(5):
                    prog.add(below[index], values[index], dst=below[index], cond=(members[t], 1))
        return result

    def set_sums(self, prog, moments, members):
        """Sums of M and m over the sensors whose flag in members is set, from zero in ascending order."""
        k = self.const
        sums = [prog.copy(k[ZERO], name="sum") for _ in range(5)]
        for u, flag in members:
            values = self.plane[u][3:6] + list(moments[u])
            for index in range(5):
                prog.add(sums[index], values[index], dst=sums[index], cond=(flag, 1))
        return sums

    def count_at_least(self, prog, removed, count, tag):
        """Flag of |VS - SUS| >= count, from the removals and the inputs |VS| >= c."""
        result = Flag(f"ge{count}{tag}")
        prog.flag(result, FLAG_TRUE, FLAG_TRUE, invert=1)
        for r in range(len(removed) + 1):
            if count + r > SENSORS:
                continue
            exact = Flag(f"ex{r}{tag}")
            if r == 0 and not removed:
                prog.flag(exact, FLAG_TRUE, FLAG_TRUE)
            elif r == 0:
                prog.flag(exact, removed[0], removed[0], px=1, py=1)
            elif r < len(removed):
                prog.flag(exact, removed[r - 1], removed[r], py=1)
            else:
                prog.flag(exact, removed[r - 1], removed[r - 1])
            term = Flag(f"te{r}{tag}")
            if count + r <= 0:
                prog.flag(term, exact, exact)
            else:
                prog.flag(term, exact, GIN_VS_GE + count + r - 1)
            prog.flag(result, result, term, fop=cal_gen.FOP_OR)
        return result

    def fused_job(self):
        prog = Program()
        k = self.const
        prog.start("fused")

        # Slope moments of every valid plane
        prog.part("moments")
        moments = []
        for s in range(SENSORS):
            h, a, b, maa, mab, mbb, _ = self.plane[s]
            valid = (GIN_PLANE + s, 1)
            ma = prog.add(prog.mul(maa, a, cond=valid), prog.mul(mab, b, cond=valid), cond=valid, name="ma")
            mb = prog.add(prog.mul(mab, a, cond=valid), prog.mul(mbb, b, cond=valid), cond=valid, name="mb")
            moments.append((ma, mb))
        sus = prog.mul(self.cin(prog, "SUSPECT", 0), k[RAD], name="sus")

        # Suspects by successive removal, each plane against the others
        members = [Flag(f"in{s}") for s in range(SENSORS)]
        for s in range(SENSORS):
            prog.flag(members[s], GIN_PLANE + s, FLAG_TRUE)
            prog.flag(GF_SUS + s, FLAG_TRUE, FLAG_TRUE, invert=1)
        removed = []
        for step in range(REMOVALS):
            prog.start(f"suspect search {step}")
            run = Flag(f"run{step}")
            if step == 0:
                prog.flag(run, GIN_VS_GE + 2, FLAG_TRUE)
            else:
                prog.flag(run, removed[-1], GIN_VS_GE + 2 * step + 2)
            devs = []
            acts = []
            excluded = self.excluded_sums(prog, moments, members, range(SENSORS))
            for t in range(SENSORS):
                act = Flag(f"act{step}_{t}")
                prog.flag(act, members[t], run)
                mu, determined, _ = self.solve2(prog, excluded[t], act, f"{step}_{t}")
                dev = prog.copy(k[ZERO], name="dev")
                for index, diagonal in ((0, self.plane[t][3]), (1, self.plane[t][5])):
                    positive = Flag(f"pos{step}_{t}_{index}")
                    prog.cmp(positive, k[ZERO], diagonal, cond=(act, 1))
                    use = Flag(f"use{step}_{t}_{index}")
                    prog.flag(use, positive, determined[index])
                    d = prog.copy(prog.sub(self.plane[t][1 + index], mu[index], cond=(use, 1)), absa=1,
                                  cond=(use, 1), name="d")
                    larger = Flag(f"gt{step}_{t}_{index}")
                    prog.cmp(larger, dev, d, cond=(use, 1))
                    prog.flag(larger, larger, use)
                    prog.copy(d, dst=dev, cond=(larger, 1))
                devs.append(dev)
                acts.append(act)

            # Lowest sensor with the largest deviation
            prog.start(f"suspect {step}")
            best = prog.copy(k[ZERO], name="best")
            winner = [Flag(f"win{step}_{t}") for t in range(SENSORS)]
            for t in range(SENSORS):
                take = Flag(f"take{step}_{t}")
                prog.cmp(take, best, devs[t])
                prog.flag(take, take, acts[t])
                prog.copy(devs[t], dst=best, cond=(take, 1))
                for u in range(t):
                    prog.flag(winner[u], winner[u], take, py=1)
                prog.flag(winner[t], take, take)
            out = Flag(f"out{step}")
            prog.cmp(out, sus, best)
            prog.flag(out, out, run)
            for t in range(SENSORS):
                gone = Flag(f"gone{step}_{t}")
                prog.flag(gone, winner[t], out)
                prog.flag(GF_SUS + t, GF_SUS + t, gone, fop=cal_gen.FOP_OR)
                prog.flag(members[t], members[t], gone, py=1)
            removed.append(out)

        # References, suspects included
        prog.start("references")
        trusted = members
        at_least = {count: self.count_at_least(prog, removed, count, "n") for count in (1, 2, 3)}
        excluded = self.excluded_sums(prog, moments, trusted, range(SENSORS))
        for s in range(SENSORS):
            ok = Flag(f"ok{s}")
            inside = Flag(f"inside{s}")
            prog.flag(inside, trusted[s], at_least[3])
            prog.flag(ok, trusted[s], at_least[2], px=1)
            prog.flag(ok, ok, inside, fop=cal_gen.FOP_OR)
            prog.flag(ok, ok, GIN_PLANE + s)
            ref, determined, _ = self.solve2(prog, excluded[s], ok, f"r{s}")
            prog.flag(GF_REF + s, determined[0], determined[1], fop=cal_gen.FOP_OR)
            prog.flag(GF_ROW0 + s, determined[1], GIN_HB + s, py=1)
            prog.flag(GF_ROW1 + s, determined[0], GIN_HA + s, py=1)
            h, a, b, maa, mab, mbb, _ = self.plane[s]
            zg0, zg1, wg00, wg01, wg11 = self.rows[s]
            on = (ok, 1)
            prog.sub(ref[1], b, dst=zg0, cond=on)
            prog.sub(a, ref[0], dst=zg1, cond=on)
            prog.copy(mbb, dst=wg00, cond=on)
            prog.copy(mab, na=1, dst=wg01, cond=on)
            prog.copy(maa, dst=wg11, cond=on)

        # Road plane
        prog.start("road plane")
        prog.flag(GF_VALID, at_least[1], FLAG_TRUE)
        road = (GF_VALID, 1)
        (ar, br), determined, C = self.solve2(prog, self.set_sums(prog, moments, list(enumerate(trusted))),
                                              GF_VALID, "road", covariance=True)
        prog.flag(GF_DR_A, determined[0], FLAG_TRUE)
        prog.flag(GF_DR_B, determined[1], FLAG_TRUE)
        weight = prog.copy(k[ZERO], name="W")
        total = prog.copy(k[ZERO], name="tot")
        for t in range(SENSORS):
            on = (trusted[t], 1)
            h = self.plane[t][0]
            x = self.cin(prog, f"MX{t}", -10)
            y = self.cin(prog, f"MY{t}", -10)
            z = self.cin(prog, f"MZ{t}", -10)
            tilt = prog.add(prog.mul(ar, x, cond=on), prog.mul(br, y, cond=on), cond=on, name="tilt")
            z0 = prog.sub(prog.add(z, h, cond=on), tilt, cond=on, name="z0")
            prog.add(weight, self.plane[t][6], dst=weight, cond=on)
            prog.add(total, prog.mul(self.plane[t][6], z0, cond=on), dst=total, cond=on)
        inverse = prog.recip(weight, cond=road)
        height = prog.mul(total, inverse, cond=road, name="z0r")
        for word, (value, (exp, _)) in enumerate(zip([height, ar, br, inverse] + C, ROAD_OUT)):
            prog.cout(word, value, exp, cond=road)
        prog.emit(Inst("END"))
        prog.start(None)
        return prog


class GroundStep(cal_gen.Step):
    """The calibration step of a ground frame, with the ground rows of every sensor."""

    def __init__(self, prog):
        super().__init__(prog)
        self.rows = Jobs().rows
        self.ground = [None] * SENSORS

    def preamble(self):
        super().preamble()
        prog = self.prog
        prog.part("ground settings")
        sg = prog.emit(Inst("CIN", prog.temp("sg"), GFIX["GSIGMA"], imm=0)).dst
        self.keep("wgmax", prog.recip(prog.mul(sg, sg)))
        gg = prog.mul(prog.emit(Inst("CIN", prog.temp("gg"), GFIX["GGATE"], imm=0)).dst, self.const[RAD])
        self.keep("gg2", prog.mul(gg, gg))

    def velocity_flag(self, s):
        return self.sflag(s, "VU")

    def ground_rows(self, s, values):
        prog = self.prog
        k = self.const
        G = self.globals
        F = lambda name: self.sflag(s, name)  # noqa: E731
        row0 = GIN_ROW0 + s
        row1 = GIN_ROW1 + s

        # Ground candidate and its rows
        prog.part("ground rows")
        prog.flag(F("grows"), row0, row1, fop=cal_gen.FOP_OR)
        prog.flag(F("gc"), F("grows"), FLAG_INPUT + cal_gen.INPUTS_PER_SENSOR * s + cal_gen.IN_CONF)
        prog.flag(F("gboth"), row0, row1)
        on = (F("gc"), 1)
        zg_in, _, wg00, wg01, wg11 = self.rows[s]
        W = {}
        for pair, value, flag in (((0, 0), wg00, row0), ((0, 1), wg01, F("gboth")), ((1, 1), wg11, row1)):
            W[pair] = prog.copy(k[ZERO], name="Wg")
            prog.copy(value, dst=W[pair], cond=(flag, 1))
        W[(1, 0)] = W[(0, 1)]

        # Weight, capped at 1 / sigma_g^2
        dmax = prog.copy(W[(0, 0)], name="gdmax")
        prog.copy(W[(1, 1)], dst=dmax, cond=(row0, 0))
        prog.cmp(F("glarger"), W[(0, 0)], W[(1, 1)])
        prog.flag(F("gtake"), F("glarger"), F("gboth"))
        prog.copy(W[(1, 1)], dst=dmax, cond=(F("gtake"), 1))
        prog.cmp(F("gover"), G["wgmax"], dmax)
        prog.flag(F("gcap"), F("gover"), F("gc"))
        capped = (F("gcap"), 1)
        scale = prog.mul(G["wgmax"], prog.recip(dmax, cond=capped), cond=capped, name="gq")
        for pair in ((0, 0), (0, 1), (1, 1)):
            prog.mul(W[pair], scale, dst=W[pair], cond=capped)

        # Rows 0 and 1 of G, columns pitch and roll, with the sign of each entry
        b = values["b"]
        H = [[(values["sy"], 1), (b[0], 0)], [(values["cy"], 0), (b[1], 0)]]
        u = values["u"]

        # Measured rotation with the correction in use added back
        zg = []
        for i in range(2):
            value = prog.add(self.rows[s][i], prog.mul(H[i][0][0], u[1], na=H[i][0][1], cond=on), cond=on,
                             name="zg")
            prog.add(value, prog.mul(H[i][1][0], u[2], na=H[i][1][1], cond=on), dst=value, cond=on)
            zg.append(value)

        # Own gate on the misfit against the estimate
        error = []
        for i in range(2):
            value = prog.sub(zg[i], prog.mul(H[i][0][0], self.dhat[s][1], na=H[i][0][1], cond=on), cond=on,
                             name="eg")
            prog.sub(value, prog.mul(H[i][1][0], self.dhat[s][2], na=H[i][1][1], cond=on), dst=value, cond=on)
            error.append(value)
        qg = prog.copy(k[ZERO], name="qg")
        for i, flag in ((0, row0), (1, row1)):
            prog.add(qg, prog.mul(error[i], error[i], cond=on), dst=qg, cond=(flag, 1))
        prog.cmp(F("gmisfit"), G["gg2"], qg)
        prog.flag(GS_GATED + s, F("gmisfit"), F("gc"))
        prog.flag(GS_UPDATED + s, F("gmisfit"), F("gc"), px=1)
        prog.flag(F("UPDATED"), F("VU"), GS_UPDATED + s, fop=cal_gen.FOP_OR)
        self.ground[s] = {"W": W, "H": H, "zg": zg}

    def ground_accumulate(self, s):
        prog = self.prog
        rows = self.ground[s]
        W, H, zg = rows["W"], rows["H"], rows["zg"]
        on = (GS_UPDATED + s, 1)
        prog.part("ground sums")

        def product(i, j, value, name="p"):
            """mul(Hg[i][j], value) for the pitch (j = 1) and roll (j = 2) columns."""
            register, negate = H[i][j - 1]
            return prog.mul(register, value, na=negate, cond=on, name=name)

        T = {(i, j): prog.add(prog.mul(W[(i, 0)], H[0][j - 1][0], nb=H[0][j - 1][1], cond=on),
                              prog.mul(W[(i, 1)], H[1][j - 1][0], nb=H[1][j - 1][1], cond=on), cond=on, name="Tg")
             for i in range(2) for j in (1, 2)}
        for j, kk in ((1, 1), (1, 2), (2, 2)):
            total = prog.add(product(0, j, T[(0, kk)]), product(1, j, T[(1, kk)]), cond=on, name="S")
            prog.add(self.L(s, j, kk), total, dst=self.L(s, j, kk), cond=on)
        w = [prog.add(prog.mul(W[(i, 0)], zg[0], cond=on), prog.mul(W[(i, 1)], zg[1], cond=on), cond=on, name="wg")
             for i in range(2)]
        for j in (1, 2):
            total = prog.add(product(0, j, w[0]), product(1, j, w[1]), cond=on, name="S")
            prog.add(self.eta[s][j], total, dst=self.eta[s][j], cond=on)

    def result(self, s):
        super().result(s)
        self.prog.block[-1].extra_reads += [("f", GS_UPDATED + s), ("f", GS_GATED + s)]


def build():
    jobs = Jobs()
    programs = [jobs.pass_job(False), jobs.pass_job(True), jobs.fused_job()]
    codes = []
    for prog in programs:
        code, _ = cal_gen.assemble(prog, TEMP_ADDRESSES, SCRATCH_FLAGS, RECIP_GAP)
        codes.append(code)
    step = cal_gen.build(GroundStep)
    step_code, _ = cal_gen.assemble(step, TEMP_ADDRESSES, STEP_FLAGS)
    return jobs, codes, step_code


def render(codes, step_code):
    entries = []
    address = 0
    for code in codes:
        entries.append(address)
        address += len(code)
    flat = [inst for code in codes for inst in code]
    if GROUND_PC_BASE + len(flat) > STEP_PC_BASE or STEP_PC_BASE + len(step_code) > 1 << PC_BITS:
        raise SystemExit("gen_ground_program: program too long")
    lines = [
        "// Generated by rtl/include/gen_ground_program.py, do not edit",
        "",
        "// Job entries, from the start of the ground table",
        f"localparam integer GRP_PC_W = {PC_BITS};",
        f"localparam integer GRP_PC_BASE = {GROUND_PC_BASE};",
        f"localparam integer GRP_STEP_BASE = {STEP_PC_BASE};",
        f"localparam integer GRP_STEP_LEN = {len(step_code)};",
        f"localparam integer GRP_PROG_LEN = {len(flat)};",
        f"localparam integer GRP_ENTRY_PASS1 = {GROUND_PC_BASE + entries[0]};",
        f"localparam integer GRP_ENTRY_PASS2 = {GROUND_PC_BASE + entries[1]};",
        f"localparam integer GRP_ENTRY_FUSED = {GROUND_PC_BASE + entries[2]};",
        "",
        "// Register file",
        f"localparam integer GRP_REG_COUNT = {REG_COUNT};",
        f"localparam integer GRP_PLANE_BASE = {PLANE_BASE};",
        f"localparam integer GRP_ROW_BASE = {ROW_BASE};",
        f"localparam integer GRP_SRC_CONST = {SRC_GCONST};",
        "",
        "// Solve immediates",
        f"localparam integer GRP_LDL_GROUND = {LDL_GROUND.bit_length() - 1};",
        f"localparam integer GRP_LDL_INVERSE = {LDL_INVERSE.bit_length() - 1};",
        "",
        "// Result flags",
        f"localparam integer GRP_FLAG_HELD_A = {GF_HELD_A};",
        f"localparam integer GRP_FLAG_HELD_B = {GF_HELD_B};",
        f"localparam integer GRP_FLAG_VALID = {GF_VALID};",
        f"localparam integer GRP_FLAG_DR_A = {GF_DR_A};",
        f"localparam integer GRP_FLAG_DR_B = {GF_DR_B};",
        f"localparam integer GRP_FLAG_SUS = {GF_SUS};",
        f"localparam integer GRP_FLAG_REF = {GF_REF};",
        f"localparam integer GRP_FLAG_ROW0 = {GF_ROW0};",
        f"localparam integer GRP_FLAG_ROW1 = {GF_ROW1};",
        "",
        "// Input flags",
        f"localparam integer GRP_IN_HELD_A = {GIN_HELD_A};",
        f"localparam integer GRP_IN_HELD_B = {GIN_HELD_B};",
        f"localparam integer GRP_IN_SENSOR = {GIN_SENSOR};",
        f"localparam integer GRP_IN_PLANE = {GIN_PLANE};",
        f"localparam integer GRP_IN_HA = {GIN_HA};",
        f"localparam integer GRP_IN_HB = {GIN_HB};",
        f"localparam integer GRP_IN_VS_GE = {GIN_VS_GE};",
        f"localparam integer GRP_IN_ROW0 = {GIN_ROW0};",
        f"localparam integer GRP_IN_ROW1 = {GIN_ROW1};",
        f"localparam integer GRP_FLAG_GND_UPDATED = {GS_UPDATED};",
        f"localparam integer GRP_FLAG_GND_GATED = {GS_GATED};",
        "",
        "// Fixed-point sources",
    ]
    for name in ("S0", "NM3", "NOISE", "MZG", "SUSPECT", "MX0", "MY0", "MZ0", "GSIGMA", "GGATE"):
        lines.append(f"localparam integer GRP_FIX_{name} = {GFIX[name]};")
    lines += [f"localparam integer GRP_FIX_COUNT = {len(FIX_SOURCES)};", "",
              "// Words out"]
    for name, word in (("HQ", WORD_HQ), ("AQ", WORD_AQ), ("BQ", WORD_BQ), ("HEIGHT", WORD_HEIGHT),
                       ("SLOPE_X", WORD_SLOPE_X), ("SLOPE_Y", WORD_SLOPE_Y), ("VAR", WORD_VAR), ("EH", WORD_EH)):
        lines.append(f"localparam integer GRP_WORD_{name} = {word};")
    lines += ["", "// Constants"]
    lines += table("hem_ground_const", "[40:0]", "[2:0] index", 3,
                   [(f"41'h{pack_float(value):011x}", str(value)) for value in GCONSTS], "41'h0")
    lines += ["", "// Programs, one instruction an address from GRP_PC_BASE"]
    lines += table("hem_ground_fetch", "[CLE_INST_W-1:0]", "[CLE_PC_W-1:0] address", PC_W,
                   [(f"{INST_W}'h{encode(inst):0{(INST_W + 3) // 4}x}", describe(inst)) for inst in flat],
                   f"{INST_W}'h0")
    lines += ["", "// Step of a ground frame, one instruction an address from GRP_STEP_BASE"]
    lines += table("hem_ground_step_fetch", "[CLE_INST_W-1:0]", "[CLE_PC_W-1:0] address", PC_W,
                   [(f"{INST_W}'h{encode(inst):0{(INST_W + 3) // 4}x}", describe(inst)) for inst in step_code],
                   f"{INST_W}'h0")
    return "\n".join(lines) + "\n"


# Interpreter

class GroundMachine(Machine):
    """Runs the ground jobs with the model's operations, beside the step's register file."""

    def __init__(self, emf):
        super().__init__([], emf)
        self.words = [0] * 8

    def value(self, addr):
        if addr == SRC_GCONST:
            return TINY
        if addr < 384 and addr not in self.regs:
            raise SystemExit(f"gen_ground_program: register {addr} read before it is written")
        return super().value(addr)

    def input_flags(self):
        job = self.frame
        if "info" in job:
            super().input_flags()
            for sensor in range(SENSORS):
                self.flags[GIN_ROW0 + sensor] = job["rows"][sensor] & 1
                self.flags[GIN_ROW1 + sensor] = job["rows"][sensor] >> 1 & 1
            return
        flags = {GIN_HELD_A: job["held"] >> 1 & 1, GIN_HELD_B: job["held"] >> 2 & 1, FLAG_TRUE: 1}
        for s in range(SENSORS):
            flags[GIN_SENSOR + s] = int(job["sensor"] == s)
            flags[GIN_PLANE + s] = job["planes"] >> s & 1
            flags[GIN_HA + s] = job["held_all"] >> (2 * s) & 1
            flags[GIN_HB + s] = job["held_all"] >> (2 * s + 1) & 1
            flags[GIN_VS_GE + s] = int(bin(job["planes"]).count("1") >= s + 1)
        for flag, value in flags.items():
            self.flags[flag] = value
        for j in range(3):
            self.flags[FLAG_FAILED + j] = 0

    def fixed(self, index):
        job = self.frame
        if index < STEP_FIX_COUNT:
            return super().fixed(index)
        name, width, signed = GROUND_FIX[index - STEP_FIX_COUNT]
        if name == "GSIGMA":
            raw = job["gsigma"]
            exp = ((raw >> 16) & 0xFF) - (256 if raw & 0x800000 else 0)
            return raw & 0xFFFF, exp
        if name == "GGATE":
            return job["ggate"], 0
        if name in SUM_NAMES:
            raw = job["sums"][SUM_NAMES.index(name)]
        elif name == "NM3":
            raw = job["count"] - 3
        elif name == "NOISE":
            raw = max(1, job["noise"])
        elif name == "MZG":
            raw = job["mount"][job["sensor"]][2] - job["ground_z"]
        elif name == "SUSPECT":
            raw = job["suspect"]
        else:
            raw = job["mount"][int(name[2:])]["XYZ".index(name[1])]
        low, high = (-(1 << (width - 1)), 1 << (width - 1)) if signed else (0, 1 << width)
        if not low <= raw < high:
            raise SystemExit(f"gen_ground_program: source {name} value {raw} is wider than {width} bits")
        return raw, 0

    def convert_out(self, inst):
        return self.emf.tofix(self.operand(inst.a.addr, 0), inst.imm, 16 if "info" in self.frame else 40)

    def result(self, s):
        result = super().result(s)
        result["target"] = result["target"][:3]
        result.update(gnd_updated=self.flags[GS_UPDATED + s], gnd_gated=self.flags[GS_GATED + s])
        return result

    def solve(self, imm, held=0, inverse=True, relative=False):
        if imm & LDL_GROUND:
            held = (self.frame["held"] & 6) if imm & LDL_INVERSE else 0
            super().solve(imm, held, bool(imm & LDL_INVERSE), True)
        else:
            super().solve(imm)

    def job(self, code, job):
        self.code = code
        self.words = [0] * 8
        self.run(job)
        return list(self.words)


# The model's fused job on the planes of a frame

def model_fused(ground, planes, mount, suspect):
    """ground.fused_job on the pass-2 results of the sensors in planes, with the frame's positions."""
    from types import SimpleNamespace
    fits = [{"valid": True, "job2": planes[s]} if s in planes else None for s in range(SENSORS)]
    cfg = SimpleNamespace(mount_x=[m[0] for m in mount], mount_y=[m[1] for m in mount],
                          mount_z=[m[2] for m in mount])
    return ground.fused_job(fits, cfg, SimpleNamespace(suspect=suspect))


# Random jobs for the check

def random_sums(rng, count, kind):
    """The ten exact sums of count weighted points near a random plane."""
    h = rng.uniform(-300.0, -30.0)
    a = rng.uniform(-0.08, 0.08)
    b = rng.uniform(-0.08, 0.08)
    sums = [0] * 10
    for _ in range(count):
        if kind == "line":
            dx, dy = rng.randint(-8000, 8000), 0
        elif kind == "point":
            dx, dy = 0, 0
        elif kind == "ridge":
            dx = rng.randint(300, 8000)
            dy = round(dx * 0.5)
        else:
            dx, dy = rng.randint(-8000, 8000), rng.randint(-8000, 8000)
        dz = max(-8192, min(8192, round(h + a * dx + b * dy + rng.gauss(0.0, 3.0))))
        q = rng.randint(1, 255)
        for index, value in enumerate((1, dx, dy, dz, dx * dx, dx * dy, dy * dy, dx * dz, dy * dz, dz * dz)):
            sums[index] += q * value
    return sums


def random_setting(rng):
    mount = [(rng.randint(-4000, 4000), rng.randint(-2000, 2000), rng.randint(200, 1500)) for _ in range(SENSORS)]
    return {"mount": mount, "ground_z": rng.randint(-200, 200), "noise": rng.choice((0, 1, 4, 40, 65535)),
            "suspect": rng.choice((0x24, 0x24, 0, 0x400, 0xFFF)), "min_count": rng.choice((4, 8, 20))}


def pass_case(rng, setting, sensor, final, held):
    count = rng.choice((2, 5, 8, 30, 150, 150, 600, 600, 2000))
    kind = rng.choice(("plane",) * 6 + ("line", "point", "ridge"))
    job = dict(setting, sensor=sensor, count=count, sums=random_sums(rng, count, kind), held=held, planes=0,
               held_all=0)
    return job


def check(codes, count, seed):
    sys.path.insert(0, str(ROOT))
    from dv.model import emf, ground  # noqa: E402
    rng = random.Random(seed)
    machine = GroundMachine(emf)
    outcomes = {}
    for trial in range(count):
        setting = random_setting(rng)
        planes = {}
        held_all = 0
        for sensor in range(SENSORS):
            held = rng.choice((0,) * 6 + (2, 4, 6))
            job = pass_case(rng, setting, sensor, True, held)
            enough = job["count"] >= setting["min_count"]
            model = ground.plane_job(job["sums"], job["count"], setting["min_count"], held, True,
                                     setting["mount"][sensor][2], setting["ground_z"], setting["noise"])
            first = dict(job, held=0)
            model1 = ground.plane_job(job["sums"], job["count"], setting["min_count"], 0, False)
            problems = []
            if enough:
                words1 = machine.job(codes[0], first)
                got1 = (machine.flags[GF_HELD_A] << 1 | machine.flags[GF_HELD_B] << 2,
                        tuple(ground_sat(words1[index], 18) for index in range(3)))
                if got1 != (model1["held"], model1["fixed"]):
                    problems.append(f"pass 1 {got1} != {(model1['held'], model1['fixed'])}")
                words = machine.job(codes[1], job)
                held_out = machine.flags[GF_HELD_A] << 1 | machine.flags[GF_HELD_B] << 2
                got = {"held": held_out, "fixed": tuple(ground_sat(words[index], 18) for index in range(3)),
                       "words": [ground_sat(words[WORD_HEIGHT], 24) & 0xFFFFFFFF,
                                 ground_sat(words[WORD_SLOPE_X], 32) & 0xFFFFFFFF,
                                 ground_sat(words[WORD_SLOPE_Y], 32) & 0xFFFFFFFF, 0,
                                 min((1 << 32) - 1, words[WORD_VAR])],
                       "eh": ground_sat(words[WORD_EH], 16)}
                for key, value in got.items():
                    if value != model[key]:
                        problems.append(f"pass 2 {key} {value} != {model[key]}")
                regs = [machine.regs[PLANE_BASE + PLANE_WORDS * sensor + index] for index in range(PLANE_WORDS)]
                if regs != list(model["theta"]) + list(model["M"]) + [model["om"]]:
                    problems.append("plane registers")
                outcome = "held" if held_out else "plane"
                planes[sensor] = model
                held_all |= (held_out >> 1) << (2 * sensor)
            else:
                outcome = "count below minimum"
            outcomes[outcome] = outcomes.get(outcome, 0) + 1
            if problems:
                raise SystemExit(f"gen_ground_program: trial {trial} sensor {sensor}: " + "; ".join(problems))

        # Fused job over the valid planes
        mask = sum(1 << s for s in planes)
        fused = dict(setting, sensor=0, count=0, sums=[0] * 10, held=0, planes=mask, held_all=held_all)
        words = machine.job(codes[2], fused)
        want = model_fused(ground, planes, setting["mount"], setting["suspect"])
        flags = machine.flags
        problems = []
        suspects = [s for s in range(SENSORS) if flags[GF_SUS + s]]
        if suspects != sorted(want["suspects"]):
            problems.append(f"suspects {suspects} != {want['suspects']}")
        if flags[GF_VALID] != int(want["road"]["valid"]):
            problems.append("road valid")
        if want["road"]["valid"]:
            road = ground.road_words(want)
            got = [ground_sat(value, width) & 0xFFFFFFFF for value, (_, width) in zip(words[:7], ROAD_OUT)]
            if got != road[:3] + road[4:]:
                problems.append(f"road words {got} != {road}")
            determined = want["road"]["determined"]
            if (flags[GF_DR_A], flags[GF_DR_B]) != (int("a" in determined), int("b" in determined)):
                problems.append("road axes")
        for s in range(SENSORS):
            row = want["rows"].get(s)
            reference = want["references"].get(s)
            got_rows = [row_index for row_index in (0, 1) if flags[(GF_ROW0, GF_ROW1)[row_index] + s]]
            if flags[GF_REF + s] != int(reference is not None and bool(reference[1])) or \
                    got_rows != (row["rows"] if row is not None else []):
                problems.append(f"sensor {s} reference or rows")
            if row is not None:
                regs = [machine.regs[ROW_BASE + ROW_WORDS * s + index] for index in range(ROW_WORDS)]
                if regs != row["zg"] + row["wg"]:
                    problems.append(f"sensor {s} row registers")
        outcome = f"fused {len(planes)} planes, {len(want['suspects'])} suspects"
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        if problems:
            raise SystemExit(f"gen_ground_program: trial {trial} fused job: " + "; ".join(problems))
    print(f"gen_ground_program: {count} frames of jobs match the ground model ("
          + ", ".join(f"{name} {value}" for name, value in sorted(outcomes.items())) + ")")


class GroundSequence(cal_gen.Sequence):
    """Random drive whose steps have ground rows."""

    def model_step(self, setup, inputs):
        rng = self.rng
        emf = self.emf
        self.gsigma = rng.choice((0x00F60001, 0x00F60001, 0x00FA0003, 0, 0x00F00001))
        self.ggate = rng.choice((0x38E, 0x38E, 0x40, 0x2000, 0))
        rows = [None] * SENSORS
        for sensor in range(SENSORS):
            chosen = rng.choice(([], [0, 1], [0, 1], [0], [1]))
            if not chosen:
                continue
            angle = [rng.gauss(0.0, 0.01) for _ in range(2)]
            info = [rng.uniform(1e3, 3e6), rng.uniform(1e3, 3e6)]
            cross = rng.uniform(-0.4, 0.4) * (info[0] * info[1]) ** 0.5
            rows[sensor] = {"rows": chosen, "zg": [emf.fl(round(value * 2 ** 30), -30) for value in angle],
                            "wg": [emf.fl(round(info[0] * 64), -6), emf.fl(round(cross * 64), -6),
                                   emf.fl(round(info[1] * 64), -6)]}
        self.rows = rows
        limits = self.cal.ground_constants(self.gsigma, self.ggate)
        return self.cal.step(self.unit, setup, inputs, dict(limits, sensors=rows))


def check_step(code, count, seed, frames=10):
    sys.path.insert(0, str(ROOT))
    from dv.model import cal, emf  # noqa: E402
    rng = random.Random(seed)
    outcomes = {}
    for trial in range(count):
        sequence = GroundSequence(rng, emf, cal)
        machine = GroundMachine(emf)
        machine.code = code
        for index in range(frames):
            before = [list(state.corr) for state in sequence.unit.sensors]
            clear, frame, result = sequence.next()
            machine.clear(clear)
            frame.update(gsigma=sequence.gsigma, ggate=sequence.ggate,
                         rows=[sum(1 << row for row in (entry or {"rows": []})["rows"]) for entry in sequence.rows])
            for sensor, entry in enumerate(sequence.rows):
                if entry is not None:
                    for word, value in enumerate(entry["zg"] + entry["wg"]):
                        machine.regs[ROW_BASE + ROW_WORDS * sensor + word] = value
            got = machine.run(frame)
            problems = cal_gen.compare(machine, got, frame, result, before, clear, sequence.settings)
            for mine in got:
                flags = result.unit.sensors[mine["sensor"]].flags()
                if (mine["gnd_updated"], mine["gnd_gated"]) != (flags >> 8 & 1, flags >> 9 & 1):
                    problems.append(f"sensor {mine['sensor']} ground flags")
                name = "ground updated" if mine["gnd_updated"] else "ground gated" if mine["gnd_gated"] else \
                    "updated" if mine["updated"] else "gated" if mine["gated"] else "skipped"
                outcomes[name] = outcomes.get(name, 0) + 1
            if problems:
                raise SystemExit(f"gen_ground_program: step sequence {trial} frame {index}: " + "; ".join(problems[:8]))
    print(f"gen_ground_program: {count * frames} steps with ground rows match the calibration model (sensor steps: "
          + ", ".join(f"{name} {value}" for name, value in sorted(outcomes.items())) + ")")


def ground_sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def main():
    parser = argparse.ArgumentParser(description="Write hem_ground_program.vh, or check the ground jobs against "
                                     "the ground model in dv/model/ground.py.")
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent / "hem_ground_program.vh"))
    parser.add_argument("--check", type=int, default=0, metavar="N",
                        help="run the jobs of N random frames beside the model, and write nothing")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--listing", action="store_true", help="print the scheduled programs")
    options = parser.parse_args()
    _, codes, step_code = build()
    if options.listing:
        for code in codes + [step_code]:
            for address, inst in enumerate(code):
                print(f"{address:5d} {describe(inst)}")
    if options.check:
        check(codes, options.check, options.seed)
        check_step(step_code, max(1, options.check // 10), options.seed)
        return
    Path(options.out).write_text(render(codes, step_code))
    print(f"gen_ground_program: pass 1 {len(codes[0])}, pass 2 {len(codes[1])}, fused {len(codes[2])}, "
          f"step {len(step_code)} instructions, written to {options.out}")


if __name__ == "__main__":
    main()
