#!/usr/bin/env python3
"""Generate the twist filter engine program hem_kf_program.vh.

The program for every job is written below as a list of float operations on
named registers. Within each straight run of instructions a list scheduler
reorders the operations by data dependence so that independent work fills
the latency of the units, and the temporaries are then given registers. The
engine issues in program order and holds an instruction whose operands or
destination are still in flight, so any order the scheduler picks computes
the same values.

With --check N the program is run by a plain interpreter in program order on
N random job sequences and compared after every job with the direct rendering
of the steps in this file (the reference functions) and with the arithmetic of
the filter model in dv/model/kf.py, instead of writing the file.
"""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Instruction fields, from the top: op, dst, a, b, negate a, negate b,
# condition enable, condition invert, condition flag, immediate
OP_W = 4
ADDR_W = 9
FLAG_W = 6
IMM_W = 12
PC_W = 12
INST_W = OP_W + 3 * ADDR_W + 2 + 2 + FLAG_W + IMM_W

OP_NAMES = ("NOP", "END", "MUL", "ADD", "RECIP", "COPY", "CIN", "COUT", "CMP", "FLAG", "JUMP", "LDL", "ACC", "VMOV",
            "VOUT")
OP = {name: value for value, name in enumerate(OP_NAMES)}

# Compare modes and flag operations
CMP_LT = 0
CMP_LE = 1
CMP_EQ = 2
FOP_AND = 0
FOP_OR = 1
FOP_XOR = 2

# Output word parts of a conversion
PART_FULL = 0
PART_LOW = 1
PART_HIGH = 2

# Register file: banks of 64 registers, the solve's inputs at the bottom
BANK_WORDS = 64
MAX_BANKS = 6
LDL_A_BASE = 0
LDL_B_BASE = 15
LDL_F_BASE = 20
LDL_REGION = 25

# Read-only sources above the register file
SRC_LDL_X = 384
SRC_LDL_P = 389
SRC_INFO = 404
SRC_VEC = 419
SRC_CONST = 424
CONST_LIMIT = 512 - SRC_CONST

# Jobs, in eng_job code order
JOBS = ("CUR_STEP", "ANC_STEP", "ANC_PART", "COPY_CUR", "UPDATE", "EXTRAP", "UNINIT", "OUT")

# Flags: 0 to 31 are written by the program and kept between jobs
FLAG_APPLIED = 0
FLAG_REJECTED = 1
FLAG_INIT = 2
FLAG_REINIT = 4
FLAG_PSEUDO_VZ = 5
FLAG_UNINIT = 7
FLAG_MEASURED = 8
FLAG_INITIALIZED = 13
FLAG_SCRATCH = 14
FLAG_HELD = 32
FLAG_FAILED = 37
FLAG_LDL_FAILED = 42
FLAG_TRUE = 47
FLAG_TWIST_VALID = 48

# Fixed-point sources of a conversion in: name, width, signed, exponent field
FIX_SOURCES = [
    ("DT", 32, False),
    ("FX", 16, True),
    ("FY", 16, True),
    ("FZ", 16, True),
    ("GX", 16, True),
    ("GY", 16, True),
    ("GZ", 16, True),
    ("TICK", 24, False),
    ("GATE", 16, False),
    ("Q_ACC", 16, False),
    ("Q_ATT", 16, False),
    ("Q_ABIAS", 16, False),
    ("Q_GBIAS", 16, False),
    ("R_GYRO", 16, False),
    ("R_VZ", 16, False),
    ("P0_VEL", 16, False),
    ("P0_ATT", 16, False),
    ("P0_ABIAS", 16, False),
    ("P0_GBIAS", 16, False),
    ("ATT_ROLL", 16, True),
    ("ATT_PITCH", 16, True),
    ("REJECT_MAX", 4, False),
] + [(f"TWIST{k}", 32, True) for k in range(3)] + \
    [(f"ACC{k}", 48, True) for k in range(6)]
FIX = {name: index for index, (name, _, _) in enumerate(FIX_SOURCES)}
# Sources that carry their own exponent (S24 and S16 settings)
FIX_SCALED = {"TICK"} | {name for name, _, _ in FIX_SOURCES[8:19]}

# Output words: record words 0 to 15, then the current-state words
OUT_REC = 0
OUT_CUR = 16

# Cycles from issue until a dependent instruction can issue
LATENCY = {"COPY": 3, "MUL": 7, "ADD": 7, "CIN": 6, "RECIP": 37, "CMP": 3, "FLAG": 1, "COUT": 1, "LDL": 700,
           "NOP": 1, "END": 1, "JUMP": 2, "ACC": 8, "VMOV": 3, "VOUT": 1}


def sign_field(value, width):
    return value & ((1 << width) - 1)


class Reg:
    """A float register. Temporaries get their address after scheduling."""

    def __init__(self, name, addr=None):
        self.name = name
        self.addr = addr

    def __repr__(self):
        return self.name


class Inst:
    def __init__(self, op, dst=None, a=None, b=None, na=0, nb=0, cond=None, imm=0, label=None):
        self.op = op
        self.dst = dst
        self.a = a
        self.b = b
        self.na = na
        self.nb = nb
        self.cond = cond
        self.imm = imm
        self.label = label
        self.section = None
        self.part = None

    def float_reads(self):
        regs = [r for r in (self.a, self.b) if isinstance(r, Reg)] if self.op in ("MUL", "ADD", "CMP") else []
        if self.op in ("RECIP", "COPY", "COUT", "ACC") and isinstance(self.a, Reg):
            regs = [self.a]
        if self.op == "LDL":
            regs = list(self.a)
        if self.cond is not None and self.op in FLOAT_WRITERS:
            regs = regs + [self.dst]
        return regs

    def float_writes(self):
        if self.op in FLOAT_WRITERS:
            return [self.dst]
        if self.op == "LDL":
            return list(self.dst)
        return []

    def acc_reads(self):
        if self.op in ("VMOV", "VOUT"):
            return [self.a]
        if self.op == "CIN" and FIX_SOURCES[self.a][0].startswith("ACC"):
            return [self.a - FIX["ACC0"]]
        if self.op == "ACC" and not self.dst[1]:
            return [self.dst[0]]
        return []

    def acc_writes(self):
        if self.op == "ACC":
            return [self.dst[0]]
        if self.op == "VMOV":
            return [self.dst]
        return []

    def flag_reads(self):
        flags = [] if self.cond is None else [self.cond[0]]
        if self.op == "FLAG":
            flags += [self.a, self.b]
            if self.cond is not None:
                flags.append(self.dst)
        if self.op == "LDL":
            flags += [self.imm["held"] + k for k in range(5)]
        return flags

    def flag_writes(self):
        if self.op in ("CMP", "FLAG"):
            return [self.dst]
        if self.op == "LDL":
            return [FLAG_LDL_FAILED + k for k in range(5)]
        return []


FLOAT_WRITERS = ("MUL", "ADD", "RECIP", "COPY", "CIN")


class Program:
    """Collects the instructions of every job in basic blocks."""

    def __init__(self):
        self.blocks = []
        self.block = []
        self.entries = {}
        self.consts = [(0, 0, 0)]
        self.fixed = {}
        self.next_fixed = LDL_REGION
        self.temp_count = 0
        self.aliases = {}
        self.section = None
        self.part_name = None

    # Registers and constants
    def reg(self, name):
        if name not in self.fixed:
            self.fixed[name] = Reg(name, self.next_fixed)
            self.next_fixed += 1
        return self.fixed[name]

    def temp(self, name="t"):
        self.temp_count += 1
        return Reg(f"{name}{self.temp_count}")

    def const(self, value):
        if value not in self.consts:
            self.consts.append(value)
        return Reg(f"c{value}", SRC_CONST + self.consts.index(value))

    # Blocks
    def close(self):
        if self.block:
            self.blocks.append(self.block)
        self.block = []

    def entry(self, job):
        self.close()
        self.entries[job] = len(self.blocks)
        self.section = job
        self.part_name = "entry"
        self.place(Inst("NOP", label=f"entry {job}"))

    def part(self, name):
        """Name the program step of the instructions that follow, for the listing."""
        self.part_name = name

    def place(self, inst):
        inst.section = self.section
        inst.part = self.part_name
        self.block.append(inst)

    def alias(self, job, other):
        self.aliases[job] = other

    def label(self, name):
        self.close()
        self.place(Inst("NOP", label=name))

    def emit(self, inst):
        self.place(inst)
        if inst.op in ("JUMP", "END"):
            self.close()
        return inst

    # Operations
    def mul(self, dst, a, b, na=0, nb=0, cond=None):
        return self.emit(Inst("MUL", dst, a, b, na, nb, cond))

    def add(self, dst, a, b, na=0, nb=0, cond=None):
        return self.emit(Inst("ADD", dst, a, b, na, nb, cond))

    def sub(self, dst, a, b, cond=None):
        return self.emit(Inst("ADD", dst, a, b, 0, 1, cond))

    def recip(self, dst, a, cond=None):
        return self.emit(Inst("RECIP", dst, a, cond=cond))

    def copy(self, dst, a, na=0, cond=None):
        return self.emit(Inst("COPY", dst, a, na=na, cond=cond))

    def cin(self, dst, source, exp=0, cond=None):
        return self.emit(Inst("CIN", dst, FIX[source], imm=exp, cond=cond))

    def cout(self, word, a, exp, part=PART_FULL, unsigned=0, cond=None):
        return self.emit(Inst("COUT", (word, part, unsigned), a, imm=exp, cond=cond))

    def cmp(self, flag, a, b, mode=CMP_LT, cond=None):
        return self.emit(Inst("CMP", flag, a, b, imm=mode, cond=cond))

    def flag(self, dst, x, y, fop=FOP_AND, px=0, py=0, invert=0, cond=None):
        return self.emit(Inst("FLAG", dst, x, y, imm={"op": fop, "px": px, "py": py, "inv": invert}, cond=cond))

    def set_flag(self, dst, value, cond=None):
        return self.flag(dst, FLAG_TRUE, FLAG_TRUE, invert=0 if value else 1, cond=cond)

    def move_flag(self, dst, src, invert=0, cond=None):
        return self.flag(dst, src, FLAG_TRUE, invert=invert, cond=cond)

    def jump(self, target, cond=None):
        return self.emit(Inst("JUMP", imm=target, cond=cond))

    def ldl(self, n, held, inverse, cond=None):
        reads = [Reg(f"S{k}", LDL_A_BASE + k) for k in range(LDL_REGION)]
        writes = [Reg(f"X{k}", SRC_LDL_X + k) for k in range(5)] + [Reg(f"P{k}", SRC_LDL_P + k) for k in range(15)]
        return self.emit(Inst("LDL", writes, reads, imm={"n": n, "held": held, "inverse": inverse}, cond=cond))

    def end(self):
        return self.emit(Inst("END"))

    def acc(self, index, a, load=0, cond=None):
        return self.emit(Inst("ACC", (index, load), a, imm=-32, cond=cond))

    def vmov(self, dst, src, cond=None):
        return self.emit(Inst("VMOV", dst, src, cond=cond))

    def vout(self, word, src, cond=None):
        return self.emit(Inst("VOUT", (word, PART_FULL, 0), src, cond=cond))


# Scheduling

def reg_key(reg):
    return ("r", reg.addr) if reg.addr is not None else ("t", id(reg))


def schedule_block(block):
    """Reorder a block by list scheduling on the engine's latencies."""
    head = [inst for inst in block if inst.op == "NOP"]
    tail = [inst for inst in block if inst.op in ("JUMP", "END")]
    body = [inst for inst in block if inst.op not in ("NOP", "JUMP", "END")]
    count = len(body)
    preds = [set() for _ in range(count)]
    last_write = {}
    reads_since = {}
    for index, inst in enumerate(body):
        reads = [reg_key(r) for r in inst.float_reads()] + [("f", f) for f in inst.flag_reads()]
        writes = [reg_key(r) for r in inst.float_writes()] + [("f", f) for f in inst.flag_writes()]
        reads += [("a", k) for k in inst.acc_reads()]
        writes += [("a", k) for k in inst.acc_writes()]
        if inst.op in ("COUT", "VOUT"):
            writes.append(("o", inst.dst[0]))
        if inst.op in ("RECIP", "LDL"):
            reads.append(("u", inst.op))
            writes.append(("u", inst.op))
        for key in reads:
            if key in last_write:
                preds[index].add((last_write[key], "raw"))
        for key in writes:
            if key in last_write:
                preds[index].add((last_write[key], "waw"))
            for reader in reads_since.get(key, []):
                if reader != index:
                    preds[index].add((reader, "war"))
        for key in reads:
            reads_since.setdefault(key, []).append(index)
        for key in writes:
            last_write[key] = index
            reads_since[key] = []
    succs = [[] for _ in range(count)]
    for index in range(count):
        for pred, kind in preds[index]:
            succs[pred].append((index, kind))
    priority = [0] * count
    for index in reversed(range(count)):
        best = 0
        for succ, kind in succs[index]:
            delay = LATENCY[body[index].op] if kind in ("raw", "waw") else 0
            best = max(best, priority[succ] + delay)
        priority[index] = best + 1
    done_at = [None] * count
    waiting = [len(preds[index]) for index in range(count)]
    ready = [index for index in range(count) if waiting[index] == 0]
    order = []
    cycle = 0
    while ready:
        def earliest(index):
            start = cycle
            for pred, kind in preds[index]:
                if kind in ("raw", "waw"):
                    start = max(start, done_at[pred])
            return start
        choice = min(ready, key=lambda index: (earliest(index), -priority[index], index))
        start = earliest(choice)
        cycle = start + 1
        done_at[choice] = start + LATENCY[body[choice].op]
        order.append(choice)
        ready.remove(choice)
        for succ, _ in succs[choice]:
            waiting[succ] -= 1
            if waiting[succ] == 0:
                ready.append(succ)
    if len(order) != count:
        raise SystemExit("gen_kf_program: dependence cycle in a block")
    return head + [body[index] for index in order] + tail


def allocate(code, first, limit):
    """Give every temporary a register, reusing one after its last read."""
    last_use = {}
    for index, inst in enumerate(code):
        for reg in inst.float_reads() + inst.float_writes():
            if reg.addr is None or id(reg) in last_use:
                last_use[id(reg)] = index
    free = list(range(limit - 1, first - 1, -1))
    taken = {}
    releases = {}
    high = first
    for index, inst in enumerate(code):
        for reg in inst.float_reads() + inst.float_writes():
            if reg.addr is None and id(reg) not in taken:
                if not free:
                    raise SystemExit("gen_kf_program: out of registers")
                reg.addr = free.pop()
                high = max(high, reg.addr + 1)
                taken[id(reg)] = reg
                releases.setdefault(last_use[id(reg)], []).append(reg.addr)
        for addr in releases.pop(index, []):
            free.append(addr)
        free.sort(reverse=True)
    return high


def assemble(prog):
    """Schedule, place and resolve labels. Returns code, entry addresses and register count."""
    prog.close()
    blocks = [schedule_block(block) for block in prog.blocks]
    code = [inst for block in blocks for inst in block]
    high = allocate(code, prog.next_fixed, MAX_BANKS * BANK_WORDS)
    labels = {}
    for index, inst in enumerate(code):
        if inst.label:
            labels[inst.label] = index
    for inst in code:
        if inst.op == "JUMP" and isinstance(inst.imm, str):
            inst.imm = labels[inst.imm]
    entries = [labels[f"entry {prog.aliases.get(job, job)}"] for job in JOBS]
    banks = (high + BANK_WORDS - 1) // BANK_WORDS
    if len(code) > (1 << PC_W) or len(prog.consts) > CONST_LIMIT:
        raise SystemExit("gen_kf_program: program or constant table too long")
    return code, entries, banks


# Encoding

def encode(inst):
    op = OP[inst.op]
    dst = a = b = 0
    imm = 0
    if inst.op in FLOAT_WRITERS:
        dst = inst.dst.addr
    if inst.op in ("MUL", "ADD", "CMP"):
        a, b = inst.a.addr, inst.b.addr
    elif inst.op in ("RECIP", "COPY", "COUT", "ACC"):
        a = inst.a.addr
    if inst.op == "CIN":
        a = inst.a
        imm = sign_field(inst.imm, IMM_W)
    elif inst.op == "COUT":
        word, part, unsigned = inst.dst
        dst = word | (part << 5) | (unsigned << 7)
        imm = sign_field(inst.imm, IMM_W)
    elif inst.op == "ACC":
        dst = inst.dst[0] | (inst.dst[1] << 3)
        imm = sign_field(inst.imm, IMM_W)
    elif inst.op == "VMOV":
        dst, a = inst.dst, inst.a
    elif inst.op == "VOUT":
        word, part, unsigned = inst.dst
        dst = word | (part << 5) | (unsigned << 7)
        a = inst.a
    elif inst.op == "CMP":
        dst = inst.dst
        imm = inst.imm
    elif inst.op == "FLAG":
        dst, a, b = inst.dst, inst.a, inst.b
        imm = inst.imm["op"] | (inst.imm["px"] << 2) | (inst.imm["py"] << 3) | (inst.imm["inv"] << 4)
    elif inst.op == "JUMP":
        imm = inst.imm
    elif inst.op == "LDL":
        a = inst.imm["held"]
        imm = inst.imm["n"] | (inst.imm["inverse"] << 3)
    cond_en, cond_inv, cond_flag = 0, 0, 0
    if inst.cond is not None:
        cond_en, cond_flag = 1, inst.cond[0]
        cond_inv = 0 if inst.cond[1] else 1
    word = op
    for value, width in ((dst, ADDR_W), (a, ADDR_W), (b, ADDR_W), (inst.na, 1), (inst.nb, 1),
                         (cond_en, 1), (cond_inv, 1), (cond_flag, FLAG_W), (imm, IMM_W)):
        if value < 0 or value >= (1 << width):
            raise SystemExit(f"gen_kf_program: field value {value} does not fit {width} bits")
        word = (word << width) | value
    return word


def describe(inst):
    def name(item):
        return item.name if isinstance(item, Reg) else str(item)
    text = inst.op
    if inst.op in FLOAT_WRITERS:
        text += f" {name(inst.dst)}={inst.dst.addr}"
    if inst.op in ("MUL", "ADD", "CMP", "RECIP", "COPY", "COUT", "ACC") and isinstance(inst.a, Reg):
        text += f" {'-' if inst.na else ''}{name(inst.a)}"
    if inst.op in ("MUL", "ADD", "CMP"):
        text += f" {'-' if inst.nb else ''}{name(inst.b)}"
    if inst.op == "CIN":
        text += f" {FIX_SOURCES[inst.a][0]} e{inst.imm}"
    if inst.op in ("COUT", "VOUT"):
        text += f" w{inst.dst[0]} p{inst.dst[1]}"
    if inst.op == "ACC":
        text += f" acc{inst.dst[0]}{' load' if inst.dst[1] else ''}"
    if inst.op in ("VMOV", "VOUT"):
        text += f" acc{inst.a}"
    if inst.op == "VMOV":
        text += f" to acc{inst.dst}"
    if inst.op in ("FLAG", "CMP"):
        text += f" f{inst.dst}"
    if inst.op == "JUMP":
        text += f" {inst.imm}"
    if inst.cond is not None:
        text += f" if {'' if inst.cond[1] else '!'}f{inst.cond[0]}"
    if inst.label:
        text += f" ({inst.label})"
    return text


def pack_float(value):
    s, m, e = value
    return (s << 40) | ((e & 0x3FF) << 30) | m


def render(code, entries, banks, consts):
    lines = [
        "// Generated by rtl/include/gen_kf_program.py, do not edit",
        "",
        "// Instruction fields",
        f"localparam integer KFE_PROG_LEN = {len(code)};",
        f"localparam integer KFE_PC_W = {PC_W};",
        f"localparam integer KFE_OP_W = {OP_W};",
        f"localparam integer KFE_ADDR_W = {ADDR_W};",
        f"localparam integer KFE_FLAG_W = {FLAG_W};",
        f"localparam integer KFE_IMM_W = {IMM_W};",
        f"localparam integer KFE_INST_W = {INST_W};",
        "",
        "// Operations",
    ]
    for value, name in enumerate(OP_NAMES):
        lines.append(f"localparam [KFE_OP_W-1:0] KFE_OP_{name} = {OP_W}'d{value};")
    lines += [
        "",
        "// Compare modes, flag operations and output parts",
        f"localparam [1:0] KFE_CMP_LT = 2'd{CMP_LT};",
        f"localparam [1:0] KFE_CMP_LE = 2'd{CMP_LE};",
        f"localparam [1:0] KFE_CMP_EQ = 2'd{CMP_EQ};",
        f"localparam [1:0] KFE_FOP_AND = 2'd{FOP_AND};",
        f"localparam [1:0] KFE_FOP_OR = 2'd{FOP_OR};",
        f"localparam [1:0] KFE_FOP_XOR = 2'd{FOP_XOR};",
        f"localparam [1:0] KFE_PART_FULL = 2'd{PART_FULL};",
        f"localparam [1:0] KFE_PART_LOW = 2'd{PART_LOW};",
        f"localparam [1:0] KFE_PART_HIGH = 2'd{PART_HIGH};",
        "",
        "// Register file and read-only sources",
        f"localparam integer KFE_BANK_WORDS = {BANK_WORDS};",
        f"localparam integer KFE_BANKS = {banks};",
        f"localparam integer KFE_REG_COUNT = {banks * BANK_WORDS};",
        f"localparam integer KFE_LDL_A_BASE = {LDL_A_BASE};",
        f"localparam integer KFE_LDL_B_BASE = {LDL_B_BASE};",
        f"localparam integer KFE_LDL_F_BASE = {LDL_F_BASE};",
        f"localparam integer KFE_LDL_REGION = {LDL_REGION};",
        f"localparam integer KFE_SRC_LDL_X = {SRC_LDL_X};",
        f"localparam integer KFE_SRC_LDL_P = {SRC_LDL_P};",
        f"localparam integer KFE_SRC_INFO = {SRC_INFO};",
        f"localparam integer KFE_SRC_VEC = {SRC_VEC};",
        f"localparam integer KFE_SRC_CONST = {SRC_CONST};",
        f"localparam integer KFE_CONST_COUNT = {len(consts)};",
        "",
        "// Flags",
        f"localparam integer KFE_FLAG_APPLIED = {FLAG_APPLIED};",
        f"localparam integer KFE_FLAG_REJECTED = {FLAG_REJECTED};",
        f"localparam integer KFE_FLAG_INIT = {FLAG_INIT};",
        f"localparam integer KFE_FLAG_REINIT = {FLAG_REINIT};",
        f"localparam integer KFE_FLAG_PSEUDO_VZ = {FLAG_PSEUDO_VZ};",
        f"localparam integer KFE_FLAG_UNINIT = {FLAG_UNINIT};",
        f"localparam integer KFE_FLAG_MEASURED = {FLAG_MEASURED};",
        f"localparam integer KFE_FLAG_INITIALIZED = {FLAG_INITIALIZED};",
        f"localparam integer KFE_FLAG_HELD = {FLAG_HELD};",
        f"localparam integer KFE_FLAG_FAILED = {FLAG_FAILED};",
        f"localparam integer KFE_FLAG_LDL_FAILED = {FLAG_LDL_FAILED};",
        f"localparam integer KFE_FLAG_TRUE = {FLAG_TRUE};",
        f"localparam integer KFE_FLAG_TWIST_VALID = {FLAG_TWIST_VALID};",
        "",
        "// Output words",
        f"localparam integer KFE_OUT_REC = {OUT_REC};",
        f"localparam integer KFE_OUT_CUR = {OUT_CUR};",
        "",
        "// Fixed-point sources",
    ]
    for index, (name, width, signed) in enumerate(FIX_SOURCES):
        lines.append(f"localparam integer KFE_FIX_{name} = {index};")
    twist_words = sum(1 for name, _, _ in FIX_SOURCES if name.startswith("TWIST"))
    lines += [f"localparam integer KFE_FIX_COUNT = {len(FIX_SOURCES)};",
              f"localparam integer KFE_TWIST_WORDS = {twist_words};", "", "// Job codes"]
    for code_value, job in enumerate(JOBS):
        lines.append(f"localparam [2:0] KFE_JOB_{job} = 3'd{code_value};")
    lines += ["", "// Job entry points",
              "function [KFE_PC_W-1:0] hem_kf_entry;", "    input [2:0] job;", "    begin", "        case (job)"]
    for code_value, job in enumerate(JOBS):
        lines.append(f"            3'd{code_value}: hem_kf_entry = {PC_W}'d{entries[code_value]};  // {job}")
    lines += [f"            default: hem_kf_entry = {PC_W}'d{entries[JOBS.index('UNINIT')]};", "        endcase",
              "    end", "endfunction", "", "// Constants", "function [40:0] hem_kf_const;",
              f"    input [{ADDR_W - 1}:0] index;", "    begin", "        case (index)"]
    for index, value in enumerate(consts):
        lines.append(f"            {ADDR_W}'d{index}: hem_kf_const = 41'h{pack_float(value):011x};  // {value}")
    lines += ["            default: hem_kf_const = 41'h0;", "        endcase", "    end", "endfunction", "",
              "// Program, one instruction an address", "function [KFE_INST_W-1:0] hem_kf_fetch;",
              "    input [KFE_PC_W-1:0] address;", "    begin", "        case (address)"]
    for address, inst in enumerate(code):
        word = f"{INST_W}'h{encode(inst):0{(INST_W + 3) // 4}x}"
        lines.append(f"            {PC_W}'d{address}: hem_kf_fetch = {word};  // {describe(inst)}")
    lines += [f"            default: hem_kf_fetch = {INST_W}'h0;", "        endcase", "    end", "endfunction", ""]
    return "\n".join(lines)


def reach(code, start):
    """Addresses a job can run from its entry, following both ways of a conditional jump."""
    seen = set()
    todo = [start]
    while todo:
        address = todo.pop()
        if address in seen or address >= len(code):
            continue
        seen.add(address)
        inst = code[address]
        if inst.op == "END":
            continue
        if inst.op == "JUMP":
            todo.append(inst.imm)
            if inst.cond is None:
                continue
        todo.append(address + 1)
    return seen


def render_listing(code, entries):
    """Program listing for coverage: address, section, step, jobs that reach it, condition, instruction."""
    reached = [reach(code, entry) for entry in entries]
    lines = ["# Generated by rtl/include/gen_kf_program.py from the program of hem_kf_program.vh",
             f"program {len(code)}"]
    for code_value, job in enumerate(JOBS):
        lines.append(f"entry {code_value} {job} {entries[code_value]}")
    lines.append("# pc\tsection\tstep\tjobs\tcondition\tinstruction")
    for address, inst in enumerate(code):
        jobs = ",".join(job for code_value, job in enumerate(JOBS) if address in reached[code_value]) or "-"
        condition = "-" if inst.cond is None else f"{'' if inst.cond[1] else '!'}f{inst.cond[0]}"
        lines.append("\t".join((str(address), inst.section, inst.part, jobs, condition, describe(inst))))
    return "\n".join(lines) + "\n"


# Interpreter

def unit_recip(value, emf):
    """The reciprocal unit, which gives the largest value for zero."""
    if value[1] == 0:
        return (value[0], (1 << 30) - 1, 511)
    return emf.frecip(value)


class Machine:
    """Runs the assembled program in program order with the model's operations."""

    def __init__(self, code, entries, consts, emf):
        self.code = code
        self.entries = entries
        self.consts = consts
        self.emf = emf
        self.regs = {}
        self.flags = [0] * 64
        self.words = [0] * 32
        self.ldl_x = [emf.ZERO] * 5
        self.ldl_p = [emf.ZERO] * 15
        self.acc = [0] * 6

    def value(self, addr):
        emf = self.emf
        if addr < SRC_LDL_X:
            if addr not in self.regs:
                raise SystemExit(f"gen_kf_program: register {addr} read before it is written")
            return self.regs[addr]
        if addr < SRC_LDL_P:
            return self.ldl_x[addr - SRC_LDL_X]
        if addr < SRC_INFO:
            return self.ldl_p[addr - SRC_LDL_P]
        if addr < SRC_VEC:
            return self.job["info"][addr - SRC_INFO]
        if addr < SRC_CONST:
            return self.job["vec"][addr - SRC_VEC]
        index = addr - SRC_CONST
        return self.consts[index] if index < len(self.consts) else emf.ZERO

    def operand(self, addr, negate):
        value = self.value(addr)
        return self.emf.neg(value) if negate else value

    def read_flag(self, index):
        job = self.job
        if index < 32:
            return self.flags[index]
        if FLAG_HELD <= index < FLAG_HELD + 5:
            return (job["held"] >> (index - FLAG_HELD)) & 1
        if FLAG_FAILED <= index < FLAG_FAILED + 5:
            return (job["failed"] >> (index - FLAG_FAILED)) & 1
        if FLAG_LDL_FAILED <= index < FLAG_LDL_FAILED + 5:
            return self.flags[index]
        if index == FLAG_TRUE:
            return 1
        if index == FLAG_TWIST_VALID:
            return job["status"] & 1
        return 0

    def fixed(self, index):
        name, width, signed = FIX_SOURCES[index]
        if name.startswith("ACC"):
            return self.acc[int(name[3:])], 0
        raw = self.job["fixed"][name]
        value = raw & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        exp = 0
        if name in FIX_SCALED:
            field = (raw >> width) & 0xFF
            exp = field - 256 if field & 0x80 else field
        return value, exp

    def run(self, job_code, job):
        emf = self.emf
        self.job = job
        pc = self.entries[job_code]
        if JOBS[job_code] == "UPDATE":
            for word in range(OUT_REC + 2, OUT_REC + 16):
                self.words[word] = 0
        steps = 0
        while True:
            inst = self.code[pc]
            pc += 1
            steps += 1
            if steps > 100000:
                raise SystemExit("gen_kf_program: job does not end")
            if inst.cond is not None and self.read_flag(inst.cond[0]) != (1 if inst.cond[1] else 0):
                continue
            op = inst.op
            if op == "END":
                return
            if op == "NOP":
                continue
            if op == "JUMP":
                pc = inst.imm
            elif op == "MUL":
                self.regs[inst.dst.addr] = emf.fmul(self.operand(inst.a.addr, inst.na),
                                                    self.operand(inst.b.addr, inst.nb))
            elif op == "ADD":
                self.regs[inst.dst.addr] = emf.fadd(self.operand(inst.a.addr, inst.na),
                                                    self.operand(inst.b.addr, inst.nb))
            elif op == "RECIP":
                self.regs[inst.dst.addr] = unit_recip(self.operand(inst.a.addr, inst.na), emf)
            elif op == "COPY":
                self.regs[inst.dst.addr] = self.operand(inst.a.addr, inst.na)
            elif op == "CIN":
                value, exp = self.fixed(inst.a)
                self.regs[inst.dst.addr] = emf.fl(value, exp + inst.imm)
            elif op == "COUT":
                word, part, unsigned = inst.dst
                value = emf.tofix(self.operand(inst.a.addr, inst.na), inst.imm, 32)
                if part == PART_FULL:
                    self.words[word] = value & 0xFFFFFFFF
                else:
                    half = min(max(value, 0), 0xFFFF) if unsigned else min(max(value, -0x8000), 0x7FFF)
                    shift = 0 if part == PART_LOW else 16
                    keep = self.words[word] & ~(0xFFFF << shift) & 0xFFFFFFFF
                    self.words[word] = keep | ((half & 0xFFFF) << shift)
            elif op == "ACC":
                index, load = inst.dst
                step = emf.tofix(self.operand(inst.a.addr, inst.na), inst.imm, 48)
                total = step + (0 if load else self.acc[index])
                self.acc[index] = min(max(total, -(1 << 47)), (1 << 47) - 1)
            elif op == "VMOV":
                self.acc[inst.dst] = self.acc[inst.a]
            elif op == "VOUT":
                value = (self.acc[inst.a] + (1 << 21)) >> 22
                self.words[inst.dst[0]] = min(max(value, -(1 << 31)), (1 << 31) - 1) & 0xFFFFFFFF
            elif op == "CMP":
                x = self.operand(inst.a.addr, inst.na)
                y = self.operand(inst.b.addr, inst.nb)
                result = {CMP_LT: emf.lt, CMP_LE: emf.le, CMP_EQ: emf.eq}[inst.imm](x, y)
                self.flags[inst.dst] = 1 if result else 0
            elif op == "FLAG":
                x = self.read_flag(inst.a) ^ inst.imm["px"]
                y = self.read_flag(inst.b) ^ inst.imm["py"]
                result = {FOP_AND: x & y, FOP_OR: x | y, FOP_XOR: x ^ y}[inst.imm["op"]]
                self.flags[inst.dst] = result ^ inst.imm["inv"]
            elif op == "LDL":
                held = sum(self.read_flag(inst.imm["held"] + k) << k for k in range(5))
                matrix = [self.value(LDL_A_BASE + k) for k in range(15)]
                rhs = [self.value(LDL_B_BASE + k) for k in range(5)]
                fallback = [self.value(LDL_F_BASE + k) for k in range(5)]
                x5, failed, inverse = emf.ldl_solve(inst.imm["n"], matrix, rhs, fallback, held,
                                                    inst.imm["inverse"])
                self.ldl_x = list(x5)
                self.ldl_p = list(inverse)
                for k in range(5):
                    self.flags[FLAG_LDL_FAILED + k] = (failed >> k) & 1
            else:
                raise SystemExit(f"gen_kf_program: no interpreter for {op}")


# Program

ZERO = (0, 0, 0)
ONE = (0, 1 << 29, -29)
DEG2RAD = (0, 599690565, -35)
BAM = (0, 683565276, -16)
GRAV = (0, 658113141, -26)
BAM2RAD = (0, 843314857, -43)
SIN_TERMS = ((1, 715827883, -32), (0, 572662306, -36), (1, 872628276, -42))
COS_TERMS = ((1, 536870912, -30), (0, 715827883, -34), (1, 763549742, -39), (0, 872628276, -45))
TAN_TERMS = ((0, 715827883, -31), (0, 572662306, -32), (0, 927167543, -34), (0, 751429904, -35),
             (0, 609076908, -36))
SUPPORT = (0, 1, 2, 8, 9)
F_COLUMNS = ((0, 1, 2, 4, 5, 8, 9), (0, 1, 2, 3, 4, 6, 9), (0, 1, 2, 3, 4, 7, 8), (3, 4, 8, 9), (3, 4, 8, 9))
STATE_NAMES = ("vx", "vy", "vz", "roll", "pitch", "bax", "bay", "baz", "bgp", "bgy")
COV_DIAGONAL = (0, 5, 9, 12, 14)
REC_VX = OUT_REC + 2

# Scratch flags
FLAG_REINIT_MARK = 14
FLAG_OK = 15
FLAG_ROW_HELD = 16
FLAG_TEST = 21


def twist_index(j, k):
    """Position of entry (j, k) of the 5 x 5 upper triangle in row order."""
    if j > k:
        j, k = k, j
    return j * 5 - j * (j - 1) // 2 + (k - j)


class Filter:
    """The filter's registers and the steps of every job."""

    def __init__(self, prog):
        self.prog = prog
        self.anc = [prog.reg("a_" + name) for name in STATE_NAMES]
        self.cur = [prog.reg("c_" + name) for name in STATE_NAMES]
        self.cov = {(i, j): prog.reg(f"P{i}_{j}") for i in range(10) for j in range(i, 10)}
        self.rejections = prog.reg("rejections")

    def p(self, i, j):
        return self.cov[(min(i, j), max(i, j))]

    def const(self, value):
        return self.prog.const(value)

    # Sum from zero in the order given. A term is (a, b, negate a, negate b) for
    # a product or (a, negate) for a value that is a product with ONE.
    def total(self, terms, dst=None, name="s"):
        prog = self.prog
        values = []
        for term in terms:
            if len(term) == 4:
                product = prog.temp(name)
                prog.mul(product, term[0], term[1], term[2], term[3])
                values.append((product, 0))
            else:
                values.append(term)
        current, negate = values[0]
        if len(values) == 1:
            if dst is None and not negate:
                return current
            out = dst if dst is not None else prog.temp(name)
            prog.copy(out, current, na=negate)
            return out
        for index, (value, value_negate) in enumerate(values[1:], 1):
            last = index == len(values) - 1
            out = dst if last and dst is not None else prog.temp(name)
            prog.add(out, current, value, na=negate, nb=value_negate)
            current, negate = out, 0
        return current

    def mul(self, a, b, na=0, nb=0, name="m"):
        out = self.prog.temp(name)
        self.prog.mul(out, a, b, na, nb)
        return out

    def add(self, a, b, na=0, nb=0, name="a"):
        out = self.prog.temp(name)
        self.prog.add(out, a, b, na, nb)
        return out

    def cin(self, source, exp, name="c"):
        out = self.prog.temp(name)
        self.prog.cin(out, source, exp)
        return out

    def horner(self, terms, s2, finish):
        c = self.const(terms[-1])
        for term in reversed(terms[:-1]):
            c = self.add(self.mul(c, s2), self.const(term))
        return self.add(self.mul(c, s2), self.const(ONE)) if finish else c

    def trig(self, angle, want_tan):
        s2 = self.mul(angle, angle, name="s2")
        sine = self.mul(self.horner(SIN_TERMS, s2, True), angle, name="sin")
        cosine = self.horner(COS_TERMS, s2, True)
        tangent = self.mul(self.horner(TAN_TERMS, s2, True), angle, name="tan") if want_tan else None
        return sine, cosine, tangent

    def sample(self):
        forces = [self.cin(name, -10, "f") for name in ("FX", "FY", "FZ")]
        rates = [self.cin(name, -8, "g") for name in ("GX", "GY", "GZ")]
        return forces, rates

    # State step, and for the anchor the covariance step
    def step(self, x, acc_base, with_cov):
        prog = self.prog
        D = self.const(DEG2RAD)
        prog.part("time step and sample")
        ticks = self.cin("DT", 0, "n")
        tick = self.cin("TICK", 0, "tick")
        dt = self.mul(ticks, tick, name="dt")
        (fx, fy, fz), (gx, gy, gz) = self.sample()
        vx, vy, vz, roll, pitch, bax, bay, baz, bgp, bgy = x

        # Body rates and trigonometry
        prog.part("body rates and trigonometry")
        p = self.mul(gx, D, name="p")
        q = self.mul(self.add(gy, bgp, nb=1), D, name="q")
        r = self.mul(self.add(gz, bgy, nb=1), D, name="r")
        sr, cr, _ = self.trig(roll, False)
        sp, cp, tp = self.trig(pitch, True)

        # Gravity, with gby = -gc sr and gbz = -gc cr
        prog.part("gravity and accelerations")
        gs = self.mul(self.const(GRAV), sp, name="gs")
        gc = self.mul(self.const(GRAV), cp, name="gc")
        gc_sr = self.mul(gc, sr)
        gc_cr = self.mul(gc, cr)

        # Rotation term and accelerations
        wx = self.add(self.mul(q, vz), self.mul(r, vy), nb=1)
        wy = self.add(self.mul(r, vx), self.mul(p, vz), nb=1)
        wz = self.add(self.mul(p, vy), self.mul(q, vx), nb=1)
        ax = self.add(self.add(self.add(fx, bax, nb=1), gs), wx, nb=1)
        ay = self.add(self.add(self.add(fy, bay, nb=1), gc_sr, nb=1), wy, nb=1)
        az = self.add(self.add(self.add(fz, baz, nb=1), gc_cr, nb=1), wz, nb=1)

        # Attitude rates
        prog.part("attitude rates")
        u = self.add(self.mul(q, sr), self.mul(r, cr), name="u")
        rd = self.add(p, self.mul(tp, u))
        pd = self.add(self.mul(q, cr), self.mul(r, sr), nb=1)

        if with_cov:
            self.cov_step(dt, D, p, q, r, sr, cr, tp, gs, gc, gc_sr, gc_cr, u, pd, x)

        # New state
        prog.part("new state")
        for k, a in enumerate((ax, ay, az)):
            prog.acc(acc_base + k, self.mul(a, dt))
            prog.cin(x[k], f"ACC{acc_base + k}", -32)
        prog.add(roll, roll, self.mul(rd, dt))
        prog.add(pitch, pitch, self.mul(pd, dt))

    def cov_step(self, dt, D, p, q, r, sr, cr, tp, gs, gc, gc_sr, gc_cr, u, pd, x):
        vx, vy, vz = x[0], x[1], x[2]
        mul = self.mul
        self.prog.part("transition matrix")
        d_vx = mul(D, vx)
        d_tp = mul(D, tp)
        G = {
            (0, 1): (mul(r, dt), 0), (0, 2): (mul(q, dt, na=1), 0), (0, 4): (mul(gc, dt), 0), (0, 5): (dt, 1),
            (0, 8): (mul(mul(D, vz), dt), 0), (0, 9): (mul(mul(D, vy), dt, na=1), 0),
            (1, 0): (mul(r, dt, na=1), 0), (1, 2): (mul(p, dt), 0), (1, 3): (mul(gc_cr, dt, na=1), 0),
            (1, 4): (mul(mul(gs, sr), dt), 0), (1, 6): (dt, 1), (1, 9): (mul(d_vx, dt), 0),
            (2, 0): (mul(q, dt), 0), (2, 1): (mul(p, dt, na=1), 0), (2, 3): (mul(gc_sr, dt), 0),
            (2, 4): (mul(mul(gs, cr), dt), 0), (2, 7): (dt, 1), (2, 8): (mul(d_vx, dt, na=1), 0),
            (3, 3): (mul(mul(tp, pd), dt), 0),
            (3, 4): (mul(mul(self.add(self.const(ONE), mul(tp, tp)), u), dt), 0),
            (3, 8): (mul(mul(d_tp, sr), dt, na=1), 0), (3, 9): (mul(mul(d_tp, cr), dt, na=1), 0),
            (4, 3): (mul(u, dt, na=1), 0), (4, 8): (mul(mul(D, cr), dt, na=1), 0), (4, 9): (mul(mul(D, sr), dt), 0),
        }
        G[(3, 3)] = (self.add(self.const(ONE), G[(3, 3)][0], name="f33"), 0)

        def f_term(i, j, other):
            if i == j and i != 3:
                return (other, 0)
            value, negate = G[(i, j)]
            return (value, other, negate, 0)

        # T = F P for the first five rows
        self.prog.part("covariance times transition")
        T = {}
        for i in range(5):
            for k in range(10):
                T[(i, k)] = self.total([f_term(i, j, self.p(j, k)) for j in F_COLUMNS[i]], name="t")

        # Process noise per state group
        self.prog.part("covariance step")
        noise = [self.mul(self.cin(name, 0, "qs"), dt, name="q") for name in ("Q_ACC", "Q_ATT", "Q_ABIAS", "Q_GBIAS")]
        group = (0, 0, 0, 1, 1, 2, 2, 2, 3, 3)

        # Upper triangle of T F^T, then the rows of T right of the corner
        for k in range(5):
            for i in range(k + 1):
                terms = [f_term(k, j, T[(i, j)]) for j in F_COLUMNS[k]]
                if i == k:
                    terms.append((noise[group[k]], 0))
                self.total(terms, dst=self.p(i, k), name="pt")
        for i in range(5):
            for k in range(5, 10):
                self.prog.copy(self.p(i, k), T[(i, k)])
        for i in range(5, 10):
            self.prog.add(self.p(i, i), self.p(i, i), noise[group[i]])

    # Result words
    def out_words(self, x, acc_base, word_base, gy, gz):
        prog = self.prog
        for k in range(3):
            prog.vout(word_base + k, acc_base + k)
        prog.cout(word_base + 3, self.add(gz, x[9], nb=1), -10)
        prog.cout(word_base + 4, self.add(gy, x[8], nb=1), -10)

    def record_words(self, gy, gz, rgyro):
        prog = self.prog
        x = self.anc
        self.out_words(x, 0, REC_VX, gy, gz)
        bam = self.const(BAM)
        prog.cout(REC_VX + 5, self.mul(x[3], bam), 0, PART_LOW)
        prog.cout(REC_VX + 5, self.mul(x[4], bam), 0, PART_HIGH)
        prog.cout(REC_VX + 6, x[5], -12, PART_LOW)
        prog.cout(REC_VX + 6, x[6], -12, PART_HIGH)
        prog.cout(REC_VX + 7, x[7], -12, PART_LOW)
        prog.cout(REC_VX + 7, x[8], -10, PART_HIGH)
        prog.cout(REC_VX + 8, x[9], -10, PART_LOW)
        for k in range(3):
            prog.cout(REC_VX + 9 + k, self.p(k, k), -24)
        prog.cout(REC_VX + 12, self.add(self.p(9, 9), rgyro), -24)
        prog.cout(REC_VX + 13, self.add(self.p(8, 8), rgyro), -24)

    # Jobs
    def cur_step(self):
        prog = self.prog
        prog.entry("CUR_STEP")
        self.step(self.cur, 3, False)
        prog.part("output words")
        gy = self.cin("GY", -8, "g")
        gz = self.cin("GZ", -8, "g")
        self.out_words(self.cur, 3, OUT_CUR, gy, gz)
        prog.end()

    def anc_step(self):
        prog = self.prog
        prog.entry("ANC_STEP")
        self.step(self.anc, 0, True)
        prog.end()
        prog.alias("ANC_PART", "ANC_STEP")
        prog.alias("EXTRAP", "ANC_STEP")

    def copy_cur(self):
        prog = self.prog
        prog.entry("COPY_CUR")
        prog.part("copy of the anchor")
        for k in range(10):
            prog.copy(self.cur[k], self.anc[k])
        for k in range(3):
            prog.vmov(3 + k, k)
        prog.part("output words")
        prog.label("entry OUT")
        gy = self.cin("GY", -8, "g")
        gz = self.cin("GZ", -8, "g")
        self.out_words(self.cur, 3, OUT_CUR, gy, gz)
        prog.end()

    def uninit(self):
        prog = self.prog
        prog.entry("UNINIT")
        prog.part("forget the state")
        prog.set_flag(FLAG_INITIALIZED, 0)
        prog.set_flag(FLAG_REINIT_MARK, 0)
        prog.copy(self.rejections, self.const(ZERO))
        prog.end()

    def update(self):
        prog = self.prog
        prog.entry("UPDATE")
        prog.part("flags and settings")
        for flag in (FLAG_APPLIED, FLAG_REJECTED, FLAG_INIT, FLAG_REINIT, FLAG_PSEUDO_VZ, FLAG_UNINIT):
            prog.set_flag(flag, 0)
        for k in range(5):
            prog.flag(FLAG_MEASURED + k, FLAG_HELD + k, FLAG_FAILED + k, FOP_OR, invert=1)
        rgyro = self.cin("R_GYRO", 0, "rg")
        gy = self.cin("GY", -8, "g")
        gz = self.cin("GZ", -8, "g")
        prog.jump("update", cond=(FLAG_INITIALIZED, True))

        # Initialization, or not applied
        prog.part("initialization test")
        prog.flag(FLAG_OK, FLAG_TWIST_VALID, FLAG_MEASURED, FOP_AND)
        prog.flag(FLAG_OK, FLAG_OK, FLAG_MEASURED + 1, FOP_AND)
        prog.set_flag(FLAG_UNINIT, 1, cond=(FLAG_OK, False))
        prog.jump("done", cond=(FLAG_OK, False))
        prog.part("initialization")
        self.prior()

        # Update the anchor, or the prior without a gate test
        prog.label("update")
        self.measure(gy, gz, rgyro)

        prog.part("record words")
        prog.label("words")
        prog.jump("done", cond=(FLAG_INITIALIZED, False))
        self.record_words(gy, gz, rgyro)
        prog.part("end")
        prog.label("done")
        prog.end()

    def prior(self):
        prog = self.prog
        x = self.anc
        zero = self.const(ZERO)
        for k in range(3):
            value = prog.temp("tw")
            prog.cin(value, f"TWIST{k}", -10)
            prog.acc(k, value, load=1)
            prog.cin(x[k], f"ACC{k}", -32)
        bam2rad = self.const(BAM2RAD)
        prog.mul(x[3], self.cin("ATT_ROLL", 0, "att"), bam2rad)
        prog.mul(x[4], self.cin("ATT_PITCH", 0, "att"), bam2rad)
        for k in range(5, 10):
            prog.copy(x[k], zero)
        for (i, j), reg in self.cov.items():
            if i != j:
                prog.copy(reg, zero)
        for k, name in ((0, "P0_VEL"), (1, "P0_VEL"), (2, "P0_VEL"), (3, "P0_ATT"), (4, "P0_ATT"),
                        (5, "P0_ABIAS"), (6, "P0_ABIAS"), (7, "P0_ABIAS"), (8, "P0_GBIAS"), (9, "P0_GBIAS")):
            prog.cin(self.p(k, k), name, 0)
        prog.set_flag(FLAG_INIT, 1)
        prog.move_flag(FLAG_REINIT, FLAG_REINIT_MARK)
        prog.set_flag(FLAG_REINIT_MARK, 0)
        prog.set_flag(FLAG_INITIALIZED, 1)

    def measure(self, gy, gz, rgyro):
        prog = self.prog
        x = self.anc
        zero = self.const(ZERO)
        one = self.const(ONE)
        info = [Reg(f"A{k}", SRC_INFO + k) for k in range(15)]
        vec = [Reg(f"b{k}", SRC_VEC + k) for k in range(5)]

        def A(j, k):
            return info[twist_index(j, k)]

        # Factor of the fused solve. Every product is formed, and the
        # reciprocal of a state that is not measured is zero, which gives the
        # zero entries of its column.
        prog.part("factor")
        W = {}
        L = {}
        R = {}
        for k in range(5):
            for j in range(k):
                terms = [(A(j, k), 0)] + [(W[(k, i)], L[(j, i)], 0, 1) for i in range(j)]
                W[(k, j)] = self.total(terms, name="w")
                L[(k, j)] = self.mul(W[(k, j)], R[j], name="l")
            terms = [(A(k, k), 0)] + [(W[(k, j)], L[(k, j)], 0, 1) for j in range(k)]
            d = self.total(terms, name="d")
            R[k] = prog.temp("rd")
            prog.recip(R[k], d, cond=(FLAG_MEASURED + k, True))
            prog.copy(R[k], zero, cond=(FLAG_MEASURED + k, False))

        # Forward substitution
        prog.part("forward substitution")
        Z = {}
        for k in range(5):
            Z[k] = self.total([(vec[k], 0)] + [(L[(k, j)], Z[j], 0, 1) for j in range(k)], name="z")

        # Row entries: L of a row in H0 reads as zero
        prog.part("measurement rows")
        mask = {}
        for c in range(1, 5):
            mask[c] = prog.temp("mask")
            prog.copy(mask[c], one)
            prog.copy(mask[c], zero, cond=(FLAG_HELD + c, True))
        h = {}
        for j in range(5):
            for c in range(5):
                if c < j:
                    h[(j, c)] = None
                elif c == j:
                    h[(j, c)] = "one"
                else:
                    h[(j, c)] = self.mul(L[(c, j)], mask[c], name="h")
        y = [self.mul(Z[j], R[j], name="y") for j in range(5)]
        r = [R[j] for j in range(5)]
        rvz = prog.temp("rvz")
        prog.copy(rvz, R[2])
        prog.cin(rvz, "R_VZ", 0, cond=(FLAG_MEASURED + 2, False))
        r[2] = rvz
        prog.move_flag(FLAG_PSEUDO_VZ, FLAG_MEASURED + 2, invert=1)
        for j in range(5):
            if j == 2:
                prog.set_flag(FLAG_ROW_HELD + j, 0)
            else:
                prog.move_flag(FLAG_ROW_HELD + j, FLAG_MEASURED + j, invert=1)

        # Row over the filter states: (value, negate) or None for zero
        def hs(i, s):
            c = {0: 0, 1: 1, 2: 2, 8: 4, 9: 3}[s]
            entry = h[(i, c)]
            negate = 1 if s >= 8 else 0
            if entry is None:
                return None
            return ("one", negate) if entry == "one" else (entry, negate)

        def times(entry, value, value_negate=0):
            if entry[0] == "one":
                return (value, entry[1] ^ value_negate)
            return (entry[0], value, entry[1], value_negate)

        # Noise of the rows
        def h_entry(i, c):
            entry = h[(i, c)]
            if entry is None:
                return None
            return ("one", 0) if entry == "one" else (entry, 0)

        prog.part("row noise")
        Rm = {}
        for i in range(5):
            for l in range(i, 5):
                terms = []
                for c in (3, 4):
                    a = h_entry(i, c)
                    b = h_entry(l, c)
                    if a is None or b is None:
                        continue
                    if a[0] == "one":
                        terms.append((b[0], 0) if b[0] != "one" else (one, 0))
                    elif b[0] == "one":
                        terms.append((a[0], 0))
                    else:
                        terms.append((a[0], b[0], 0, 0))
                n = self.total(terms, name="n") if terms else None
                noise = self.mul(rgyro, n, name="rn") if n is not None else None
                if i == l:
                    Rm[(i, l)] = self.add(r[i], noise) if noise is not None else r[i]
                else:
                    Rm[(i, l)] = noise

        # Innovation
        prog.part("innovation")
        tw = [x[0], x[1], x[2], self.add(gz, x[9], nb=1, name="tw"), self.add(gy, x[8], nb=1, name="tw")]
        nu = []
        for i in range(5):
            terms = [times(h_entry(i, c), tw[c]) for c in range(5) if h[(i, c)] is not None]
            e = self.total(terms, name="e")
            nu.append(self.add(y[i], e, nb=1, name="nu"))

        # Cross covariance
        prog.part("cross covariance")
        B = {}
        for k in range(10):
            for i in range(5):
                terms = [times(hs(i, s), self.p(k, s)) for s in SUPPORT if hs(i, s) is not None]
                B[(k, i)] = self.total(terms, name="b")

        # Innovation covariance into the solve's inputs
        prog.part("innovation covariance")
        for i in range(5):
            for l in range(i, 5):
                terms = [times(hs(i, s), B[(s, l)]) for s in SUPPORT if hs(i, s) is not None]
                if Rm[(i, l)] is not None:
                    terms.append((Rm[(i, l)], 0))
                self.total(terms, dst=Reg(f"S{i}{l}", LDL_A_BASE + twist_index(i, l)), name="sc")
            prog.copy(Reg(f"rhs{i}", LDL_B_BASE + i), nu[i])
            prog.copy(Reg(f"fb{i}", LDL_F_BASE + i), zero)
        prog.part("solve")
        prog.ldl(5, FLAG_ROW_HELD, 1)
        w = [Reg(f"w{k}", SRC_LDL_X + k) for k in range(5)]
        Si = {(i, l): Reg(f"Si{i}{l}", SRC_LDL_P + twist_index(i, l)) for i in range(5) for l in range(5)}

        # Gate
        prog.part("gate")
        nis = self.total([(nu[i], w[i], 0, 0) for i in range(5)], name="nis")
        gate = self.cin("GATE", 0, "gate")
        prog.cmp(FLAG_REJECTED, gate, nis, CMP_LT, cond=(FLAG_INIT, False))
        prog.jump("reject", cond=(FLAG_REJECTED, True))

        # Gain, state and covariance
        prog.part("gain and correction")
        K = {}
        for k in range(10):
            for i in range(5):
                K[(k, i)] = self.total([(B[(k, l)], Si[(i, l)], 0, 0) for l in range(5)], name="k")
        for k in range(10):
            dx = self.total([(K[(k, i)], nu[i], 0, 0) for i in range(5)], name="dx")
            if k < 3:
                prog.acc(k, dx)
                prog.cin(x[k], f"ACC{k}", -32)
            else:
                prog.add(x[k], x[k], dx)
        for k in range(10):
            for j in range(k, 10):
                c = self.total([(K[(k, i)], B[(j, i)], 0, 0) for i in range(5)], name="pc")
                prog.add(self.p(k, j), self.p(k, j), c, nb=1)
        prog.set_flag(FLAG_APPLIED, 1)
        prog.copy(self.rejections, zero)
        prog.jump("nis")

        # Rejection, and after REJECT_MAX of them in a row the filter forgets its state
        prog.part("rejection")
        prog.label("reject")
        prog.add(self.rejections, self.rejections, one)
        limit = self.cin("REJECT_MAX", 0, "rmax")
        prog.cmp(FLAG_TEST, limit, one, CMP_LT)
        prog.copy(limit, one, cond=(FLAG_TEST, True))
        prog.cmp(FLAG_TEST + 1, limit, self.rejections, CMP_LE)
        prog.set_flag(FLAG_INITIALIZED, 0, cond=(FLAG_TEST + 1, True))
        prog.set_flag(FLAG_UNINIT, 1, cond=(FLAG_TEST + 1, True))
        prog.set_flag(FLAG_REINIT_MARK, 1, cond=(FLAG_TEST + 1, True))
        prog.copy(self.rejections, zero, cond=(FLAG_TEST + 1, True))

        prog.part("gate word")
        prog.label("nis")
        prog.cout(REC_VX + 8, nis, -4, PART_HIGH, unsigned=1, cond=(FLAG_INIT, False))


def build():
    prog = Program()
    kf = Filter(prog)
    kf.cur_step()
    kf.anc_step()
    kf.copy_cur()
    kf.update()
    kf.uninit()
    prog.filter = kf
    return prog


# Reference: the filter's steps written out directly on values

def sat(value, width):
    return min(max(value, -(1 << (width - 1))), (1 << (width - 1)) - 1)


class RefFilter:
    def __init__(self, emf):
        self.emf = emf
        Z = emf.ZERO
        self.ax = [Z] * 10
        self.aV = [0] * 3
        self.cx = [Z] * 10
        self.cV = [0] * 3
        self.P = [[Z] * 10 for _ in range(10)]
        self.initialized = 0
        self.rejections = 0
        self.mark = 0
        self.words = [0] * 32
        self.flags = {}

    def Pget(self, i, j):
        return self.P[min(i, j)][max(i, j)]

    def Pset(self, i, j, value):
        self.P[min(i, j)][max(i, j)] = value

    def sin(self, a):
        f = self.emf
        s2 = f.mul(a, a)
        c = SIN_TERMS[2]
        c = f.add(f.mul(c, s2), SIN_TERMS[1])
        c = f.add(f.mul(c, s2), SIN_TERMS[0])
        c = f.add(f.mul(c, s2), ONE)
        return f.mul(c, a)

    def cos(self, a):
        f = self.emf
        s2 = f.mul(a, a)
        c = COS_TERMS[3]
        c = f.add(f.mul(c, s2), COS_TERMS[2])
        c = f.add(f.mul(c, s2), COS_TERMS[1])
        c = f.add(f.mul(c, s2), COS_TERMS[0])
        return f.add(f.mul(c, s2), ONE)

    def tan(self, a):
        f = self.emf
        s2 = f.mul(a, a)
        c = TAN_TERMS[4]
        for term in (TAN_TERMS[3], TAN_TERMS[2], TAN_TERMS[1], TAN_TERMS[0], ONE):
            c = f.add(f.mul(c, s2), term)
        return f.mul(c, a)

    def acc(self, V, a):
        return sat(V + self.emf.tofix(a, -32, 48), 48)

    def setting(self, job, name):
        raw = job["fixed"][name]
        width = 24 if name == "TICK" else 16
        field = (raw >> width) & 0xFF
        return self.emf.fl(raw & ((1 << width) - 1), field - 256 if field & 0x80 else field)

    def sample(self, job):
        f = self.emf
        raw = job["fixed"]

        def s16(value):
            value &= 0xFFFF
            return value - 0x10000 if value & 0x8000 else value
        fx, fy, fz = (f.fl(s16(raw[n]), -10) for n in ("FX", "FY", "FZ"))
        gx, gy, gz = (f.fl(s16(raw[n]), -8) for n in ("GX", "GY", "GZ"))
        return fx, fy, fz, gx, gy, gz

    def step(self, job, x, V, with_cov):
        f = self.emf
        dt = f.mul(f.fl(job["fixed"]["DT"] & 0xFFFFFFFF, 0), self.setting(job, "TICK"))
        fx, fy, fz, gx, gy, gz = self.sample(job)
        vx, vy, vz, roll, pitch, bax, bay, baz, bgp, bgy = x
        D = DEG2RAD
        p = f.mul(gx, D)
        q = f.mul(f.sub(gy, bgp), D)
        r = f.mul(f.sub(gz, bgy), D)
        sr, cr = self.sin(roll), self.cos(roll)
        sp, cp, tp = self.sin(pitch), self.cos(pitch), self.tan(pitch)
        gs = f.mul(GRAV, sp)
        gc = f.mul(GRAV, cp)
        gbx = gs
        gby = f.neg(f.mul(gc, sr))
        gbz = f.neg(f.mul(gc, cr))
        wx = f.sub(f.mul(q, vz), f.mul(r, vy))
        wy = f.sub(f.mul(r, vx), f.mul(p, vz))
        wz = f.sub(f.mul(p, vy), f.mul(q, vx))
        ax = f.sub(f.add(f.sub(fx, bax), gbx), wx)
        ay = f.sub(f.add(f.sub(fy, bay), gby), wy)
        az = f.sub(f.add(f.sub(fz, baz), gbz), wz)
        u = f.add(f.mul(q, sr), f.mul(r, cr))
        rd = f.add(p, f.mul(tp, u))
        pd = f.sub(f.mul(q, cr), f.mul(r, sr))

        if with_cov:
            G = [[None] * 10 for _ in range(5)]
            G[0][1] = f.mul(r, dt)
            G[0][2] = f.mul(f.neg(q), dt)
            G[0][4] = f.mul(gc, dt)
            G[0][5] = f.neg(dt)
            G[0][8] = f.mul(f.mul(D, vz), dt)
            G[0][9] = f.mul(f.neg(f.mul(D, vy)), dt)
            G[1][0] = f.mul(f.neg(r), dt)
            G[1][2] = f.mul(p, dt)
            G[1][3] = f.mul(gbz, dt)
            G[1][4] = f.mul(f.mul(gs, sr), dt)
            G[1][6] = f.neg(dt)
            G[1][9] = f.mul(f.mul(D, vx), dt)
            G[2][0] = f.mul(q, dt)
            G[2][1] = f.mul(f.neg(p), dt)
            G[2][3] = f.mul(f.neg(gby), dt)
            G[2][4] = f.mul(f.mul(gs, cr), dt)
            G[2][7] = f.neg(dt)
            G[2][8] = f.mul(f.neg(f.mul(D, vx)), dt)
            G[3][3] = f.mul(f.mul(tp, pd), dt)
            G[3][4] = f.mul(f.mul(f.add(ONE, f.mul(tp, tp)), u), dt)
            G[3][8] = f.mul(f.neg(f.mul(f.mul(D, tp), sr)), dt)
            G[3][9] = f.mul(f.neg(f.mul(f.mul(D, tp), cr)), dt)
            G[4][3] = f.mul(f.neg(u), dt)
            G[4][8] = f.mul(f.neg(f.mul(D, cr)), dt)
            G[4][9] = f.mul(f.mul(D, sr), dt)

            def F(i, j):
                if i == j:
                    return f.add(ONE, G[3][3]) if i == 3 else ONE
                return G[i][j]

            T = [[None] * 10 for _ in range(5)]
            for i in range(5):
                for k in range(10):
                    c = ZERO
                    for j in F_COLUMNS[i]:
                        c = f.add(c, f.mul(F(i, j), self.Pget(j, k)))
                    T[i][k] = c
            new = {}
            for k in range(5):
                for i in range(k + 1):
                    c = ZERO
                    for j in F_COLUMNS[k]:
                        c = f.add(c, f.mul(T[i][j], F(k, j)))
                    new[(i, k)] = c
            for i in range(5):
                for k in range(5, 10):
                    new[(i, k)] = T[i][k]
            for (i, k), value in new.items():
                self.Pset(i, k, value)
            qv = f.mul(self.setting(job, "Q_ACC"), dt)
            qa = f.mul(self.setting(job, "Q_ATT"), dt)
            qb = f.mul(self.setting(job, "Q_ABIAS"), dt)
            qg = f.mul(self.setting(job, "Q_GBIAS"), dt)
            for i in range(10):
                q_i = (qv, qv, qv, qa, qa, qb, qb, qb, qg, qg)[i]
                self.Pset(i, i, f.add(self.Pget(i, i), q_i))

        for k, a in enumerate((ax, ay, az)):
            V[k] = self.acc(V[k], f.mul(a, dt))
            x[k] = f.fl(V[k], -32)
        x[3] = f.add(roll, f.mul(rd, dt))
        x[4] = f.add(pitch, f.mul(pd, dt))

    def out(self, job, x, V, base):
        f = self.emf
        _, _, _, _, gy, gz = self.sample(job)
        for k in range(3):
            self.words[base + k] = sat((V[k] + (1 << 21)) >> 22, 32) & 0xFFFFFFFF
        self.words[base + 3] = f.tofix(f.sub(gz, x[9]), -10, 32) & 0xFFFFFFFF
        self.words[base + 4] = f.tofix(f.sub(gy, x[8]), -10, 32) & 0xFFFFFFFF

    def run(self, job_name, job):
        if job_name == "CUR_STEP":
            self.step(job, self.cx, self.cV, False)
            self.out(job, self.cx, self.cV, OUT_CUR)
        elif job_name in ("ANC_STEP", "ANC_PART", "EXTRAP"):
            self.step(job, self.ax, self.aV, True)
        elif job_name == "COPY_CUR":
            self.cx = list(self.ax)
            self.cV = list(self.aV)
            self.out(job, self.cx, self.cV, OUT_CUR)
        elif job_name == "OUT":
            self.out(job, self.cx, self.cV, OUT_CUR)
        elif job_name == "UNINIT":
            self.initialized = 0
            self.rejections = 0
            self.mark = 0
        elif job_name == "UPDATE":
            self.update(job)

    def update(self, job):
        f = self.emf
        for word in range(2, 16):
            self.words[word] = 0
        fl = self.flags
        for flag in (FLAG_APPLIED, FLAG_REJECTED, FLAG_INIT, FLAG_REINIT, FLAG_PSEUDO_VZ, FLAG_UNINIT):
            fl[flag] = 0
        H0 = [(job["held"] >> k) & 1 for k in range(5)]
        Fs = [(job["failed"] >> k) & 1 for k in range(5)]
        measured = [int(not H0[k] and not Fs[k]) for k in range(5)]
        for k in range(5):
            fl[FLAG_MEASURED + k] = measured[k]
        _, _, _, _, gy, gz = self.sample(job)
        rgyro = self.setting(job, "R_GYRO")
        nis = None

        if not self.initialized:
            if (job["status"] & 1) and measured[0] and measured[1]:
                def word(name):
                    raw = job["fixed"][name] & 0xFFFFFFFF
                    return raw - (1 << 32) if raw >> 31 else raw
                for k in range(3):
                    self.aV[k] = sat(word(f"TWIST{k}") << 22, 48)
                    self.ax[k] = f.fl(self.aV[k], -32)

                def s16(value):
                    value &= 0xFFFF
                    return value - 0x10000 if value & 0x8000 else value
                self.ax[3] = f.mul(f.fl(s16(job["fixed"]["ATT_ROLL"]), 0), BAM2RAD)
                self.ax[4] = f.mul(f.fl(s16(job["fixed"]["ATT_PITCH"]), 0), BAM2RAD)
                for k in range(5, 10):
                    self.ax[k] = ZERO
                self.P = [[ZERO] * 10 for _ in range(10)]
                for i, name in ((0, "P0_VEL"), (1, "P0_VEL"), (2, "P0_VEL"), (3, "P0_ATT"), (4, "P0_ATT"),
                                (5, "P0_ABIAS"), (6, "P0_ABIAS"), (7, "P0_ABIAS"), (8, "P0_GBIAS"), (9, "P0_GBIAS")):
                    self.P[i][i] = self.setting(job, name)
                fl[FLAG_INIT] = 1
                fl[FLAG_REINIT] = self.mark
                self.mark = 0
                self.initialized = 1
                self.ref_measure(job, measured, H0, Fs, gy, gz, rgyro, gate=False)
            else:
                fl[FLAG_UNINIT] = 1
        else:
            nis = self.ref_measure(job, measured, H0, Fs, gy, gz, rgyro)

        if nis is not None:
            self.words[10] = min(65535, max(0, f.tofix(nis, -4, 32))) << 16
        if self.initialized:
            x = self.ax
            for k in range(3):
                self.words[2 + k] = sat((self.aV[k] + (1 << 21)) >> 22, 32) & 0xFFFFFFFF
            self.words[5] = f.tofix(f.sub(gz, x[9]), -10, 32) & 0xFFFFFFFF
            self.words[6] = f.tofix(f.sub(gy, x[8]), -10, 32) & 0xFFFFFFFF

            def half(value, unsigned=0):
                if unsigned:
                    return min(65535, max(0, value))
                return sat(value, 16) & 0xFFFF

            def pair(low, high):
                return half(low) | (high << 16)
            self.words[7] = pair(f.tofix(f.mul(x[3], BAM), 0, 16), half(f.tofix(f.mul(x[4], BAM), 0, 16)))
            self.words[8] = pair(f.tofix(x[5], -12, 16), half(f.tofix(x[6], -12, 16)))
            self.words[9] = pair(f.tofix(x[7], -12, 16), half(f.tofix(x[8], -10, 16)))
            self.words[10] |= half(f.tofix(x[9], -10, 16))
            for k in range(3):
                self.words[11 + k] = f.tofix(self.P[k][k], -24, 32) & 0xFFFFFFFF
            self.words[14] = f.tofix(f.add(self.P[9][9], rgyro), -24, 32) & 0xFFFFFFFF
            self.words[15] = f.tofix(f.add(self.P[8][8], rgyro), -24, 32) & 0xFFFFFFFF

    def ref_measure(self, job, measured, H0, Fs, gy, gz, rgyro, gate=True):
        f = self.emf
        fl = self.flags
        A = lambda j, k: job["info"][twist_index(j, k)]
        b = job["vec"]

        # Factor over the states not in H0, a state of F failing without a test
        active = []
        W, L, R = {}, {}, {}
        for k in range(5):
            if H0[k]:
                continue
            for j in active:
                c = A(j, k)
                for i in active:
                    if i >= j:
                        break
                    c = f.sub(c, f.mul(W[(k, i)], L[(j, i)]))
                W[(k, j)] = c
                L[(k, j)] = f.mul(c, R[j])
            if Fs[k]:
                continue
            d = A(k, k)
            for j in active:
                d = f.sub(d, f.mul(W[(k, j)], L[(k, j)]))
            R[k] = unit_recip(d, f)
            active.append(k)

        # Forward substitution
        Z = {}
        for k in active:
            z = b[k]
            for j in active:
                if j >= k:
                    break
                z = f.sub(z, f.mul(L[(k, j)], Z[j]))
            Z[k] = z

        # Rows in ascending state order
        rows = []
        for j in range(5):
            if measured[j]:
                h = [ZERO] * 5
                h[j] = ONE
                for c in range(j + 1, 5):
                    if not H0[c] and (c, j) in L:
                        h[c] = L[(c, j)]
                rows.append((j, h, f.mul(Z[j], R[j]), R[j]))
            elif j == 2:
                rows.append((2, [ZERO, ZERO, ONE, ZERO, ZERO], ZERO, self.setting(job, "R_VZ")))
        fl[FLAG_PSEUDO_VZ] = 0 if measured[2] else 1
        m = len(rows)

        def Hs(h):
            out = [ZERO] * 10
            out[0], out[1], out[2] = h[0], h[1], h[2]
            out[8] = f.neg(h[4])
            out[9] = f.neg(h[3])
            return out
        hs = [Hs(row[1]) for row in rows]

        Rm = {}
        for i in range(m):
            for l in range(i, m):
                hi, hl = rows[i][1], rows[l][1]
                n = f.add(f.mul(hi[3], hl[3]), f.mul(hi[4], hl[4]))
                Rm[(i, l)] = f.mul(rgyro, n) if i < l else f.add(rows[i][3], f.mul(rgyro, n))

        x = self.ax
        tw = [x[0], x[1], x[2], f.sub(gz, x[9]), f.sub(gy, x[8])]
        nu = []
        for i in range(m):
            e = ZERO
            for c in range(5):
                e = f.add(e, f.mul(rows[i][1][c], tw[c]))
            nu.append(f.sub(rows[i][2], e))

        B = [[ZERO] * m for _ in range(10)]
        for k in range(10):
            for i in range(m):
                c = ZERO
                for s in SUPPORT:
                    c = f.add(c, f.mul(self.Pget(k, s), hs[i][s]))
                B[k][i] = c
        S = [ZERO] * 15
        for i in range(m):
            for l in range(i, m):
                c = ZERO
                for s in SUPPORT:
                    c = f.add(c, f.mul(hs[i][s], B[s][l]))
                S[twist_index(i, l)] = f.add(c, Rm[(i, l)])
        rhs = nu + [ZERO] * (5 - m)
        w, failed, Si15 = f.ldl_solve(m, S, rhs, [ZERO] * 5, 0, 1)

        def Si(i, l):
            return Si15[twist_index(i, l)]

        nis = ZERO
        for i in range(m):
            nis = f.add(nis, f.mul(nu[i], w[i]))
        if gate and f.gt(nis, self.setting(job, "GATE")):
            fl[FLAG_REJECTED] = 1
            self.rejections += 1
            limit = max(1, job["fixed"]["REJECT_MAX"] & 0xF)
            if self.rejections >= limit:
                self.initialized = 0
                fl[FLAG_UNINIT] = 1
                self.rejections = 0
                self.mark = 1
            return nis

        K = [[ZERO] * m for _ in range(10)]
        for k in range(10):
            for i in range(m):
                c = ZERO
                for l in range(m):
                    c = f.add(c, f.mul(B[k][l], Si(i, l)))
                K[k][i] = c
        dx = []
        for k in range(10):
            c = ZERO
            for i in range(m):
                c = f.add(c, f.mul(K[k][i], nu[i]))
            dx.append(c)
        newP = {}
        for k in range(10):
            for j in range(k, 10):
                c = ZERO
                for i in range(m):
                    c = f.add(c, f.mul(K[k][i], B[j][i]))
                newP[(k, j)] = f.sub(self.P[k][j], c)
        for k in range(10):
            if k < 3:
                self.aV[k] = self.acc(self.aV[k], dx[k])
                x[k] = f.fl(self.aV[k], -32)
            else:
                x[k] = f.add(x[k], dx[k])
        for (k, j), value in newP.items():
            self.P[k][j] = value
        fl[FLAG_APPLIED] = 1
        self.rejections = 0
        return nis


# The same jobs on the arithmetic of the filter model, written apart from this file

class ModelFilter:
    def __init__(self, kf):
        self.kf = kf
        self.engine = kf.BitEngine()
        self.anchor = None
        self.current = None
        self.initialized = 0
        self.rejections = 0
        self.reinit = 0
        self.words = [0] * 32
        self.flags = {}

    @staticmethod
    def regs(job):
        fixed = job["fixed"]
        regs = {name.lower(): fixed[name] for name in ("TICK", "GATE", "Q_ACC", "Q_ATT", "Q_ABIAS", "Q_GBIAS",
                                                       "R_GYRO", "R_VZ", "P0_VEL", "P0_ATT", "P0_ABIAS",
                                                       "P0_GBIAS")}
        regs["att_init"] = (fixed["ATT_ROLL"] & 0xFFFF) | ((fixed["ATT_PITCH"] & 0xFFFF) << 16)
        regs["reject_max"] = fixed["REJECT_MAX"] & 0xF
        return regs

    @staticmethod
    def fields(job):
        return [sat_signed(job["fixed"][name], 16) for name in ("FX", "FY", "FZ", "GX", "GY", "GZ")]

    def out(self, fields):
        for k, word in enumerate(self.engine.twist_words(self.current, fields)):
            self.words[OUT_CUR + k] = word & 0xFFFFFFFF

    def run(self, job_name, job):
        engine = self.engine
        regs = self.regs(job)
        fields = self.fields(job)
        span = job["fixed"]["DT"] & 0xFFFFFFFF
        if job_name == "CUR_STEP":
            self.current = engine.cur_step(self.current, span, fields, regs)
            self.out(fields)
        elif job_name in ("ANC_STEP", "ANC_PART", "EXTRAP"):
            self.anchor = engine.anc_step(self.anchor, span, fields, regs)
        elif job_name == "COPY_CUR":
            self.current = engine.current_of(self.anchor)
            self.out(fields)
        elif job_name == "OUT":
            self.out(fields)
        elif job_name == "UNINIT":
            self.initialized = 0
            self.rejections = 0
            self.reinit = 0
        elif job_name == "UPDATE":
            self.update(job, regs, fields)

    def update(self, job, regs, fields):
        fl = self.flags
        for flag in (FLAG_APPLIED, FLAG_REJECTED, FLAG_INIT, FLAG_REINIT, FLAG_PSEUDO_VZ, FLAG_UNINIT):
            fl[flag] = 0
        for word in range(2, 16):
            self.words[word] = 0
        meas = {"info": job["info"], "infovec": job["vec"], "held": job["held"], "failed": job["failed"],
                "status": job["status"], "twist_words": [job["fixed"][f"TWIST{k}"] for k in range(3)]}
        measured = ~(job["held"] | job["failed"]) & 0x1F
        nis = None
        if not self.initialized:
            if job["status"] & 1 and measured & 0x3 == 0x3:
                self.anchor, pseudo = self.engine.init(meas, regs, fields)
                self.initialized = 1
                fl[FLAG_INIT] = fl[FLAG_APPLIED] = 1
                fl[FLAG_REINIT] = self.reinit
                fl[FLAG_PSEUDO_VZ] = int(pseudo)
                self.reinit = 0
                self.rejections = 0
        else:
            anchor, accepted, nis, pseudo = self.engine.update(self.anchor, meas, regs, fields)
            fl[FLAG_PSEUDO_VZ] = int(pseudo)
            if accepted:
                self.anchor = anchor
                fl[FLAG_APPLIED] = 1
                self.rejections = 0
            else:
                fl[FLAG_REJECTED] = 1
                self.rejections += 1
                if self.rejections >= max(1, regs["reject_max"]):
                    self.initialized = 0
                    self.rejections = 0
                    self.reinit = 1
        fl[FLAG_UNINIT] = 1 - self.initialized
        if self.initialized:
            record = self.engine.record_words(self.anchor, fields, nis, regs)
            for k, word in enumerate(record):
                self.words[2 + k] = word & 0xFFFFFFFF
        elif nis is not None:
            self.words[10] = self.engine.nis_word(nis) << 16


def sat_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Random jobs for the check

def random_job(rng, emf, job_name, ref):
    fixed = {}
    for name, width, signed in FIX_SOURCES:
        if name.startswith("ACC"):
            continue
        fixed[name] = rng.getrandbits(width)

    def s16(mantissa, exp):
        return (mantissa & 0xFFFF) | ((exp & 0xFF) << 16)
    fixed["TICK"] = (rng.randint(1 << 20, 1 << 23)) | ((-46 & 0xFF) << 24)
    fixed["DT"] = rng.choice((0, rng.randint(1, 50), rng.randint(1, 2000)))
    fixed["FX"] = rng.randint(-3000, 3000) & 0xFFFF
    fixed["FY"] = rng.randint(-3000, 3000) & 0xFFFF
    fixed["FZ"] = (10042 + rng.randint(-2000, 2000)) & 0xFFFF
    for name in ("GX", "GY", "GZ"):
        fixed[name] = rng.randint(-8000, 8000) & 0xFFFF
    fixed["GATE"] = s16(rng.choice((rng.randint(1, 50), 0xFFFF)), rng.choice((0, 4, -4)))
    for name, exp in (("Q_ACC", -12), ("Q_ATT", -20), ("Q_ABIAS", -24), ("Q_GBIAS", -20), ("R_GYRO", -16),
                      ("R_VZ", -10), ("P0_VEL", -8), ("P0_ATT", -26), ("P0_ABIAS", -22), ("P0_GBIAS", -18)):
        fixed[name] = s16(rng.randint(1, 0xFFFF), exp + rng.randint(-3, 3))
    fixed["ATT_ROLL"] = rng.randint(-1500, 1500) & 0xFFFF
    fixed["ATT_PITCH"] = rng.randint(-1500, 1500) & 0xFFFF
    fixed["REJECT_MAX"] = rng.randrange(16)
    # Velocity words near the current anchor, now and then a word whose velocity
    # sum saturates or sits at the edge of the sum's range
    for k in range(3):
        base = emf.tofix(ref.ax[k], -10, 32) if ref.initialized else rng.randint(-30000, 30000)
        fixed[f"TWIST{k}"] = (base + rng.randint(-50, 50)) & 0xFFFFFFFF
        if rng.randrange(24) == 0:
            edge = rng.choice((rng.getrandbits(32), 1 << 25, (1 << 25) - 1, -(1 << 25), -(1 << 25) - 1,
                               (1 << 31) - 1, -(1 << 31), (1 << 30) + 1))
            fixed[f"TWIST{k}"] = edge & 0xFFFFFFFF
    # Information of a well-posed twist solve
    info = [emf.ZERO] * 15
    for j in range(5):
        for k in range(j, 5):
            if j == k:
                info[twist_index(j, k)] = emf.fl(rng.randint(1 << 20, 1 << 24), rng.randint(-14, -6))
            else:
                info[twist_index(j, k)] = emf.fl(rng.randint(-(1 << 18), 1 << 18), rng.randint(-16, -10))
    vec = [emf.fl(rng.randint(-(1 << 20), 1 << 20), rng.randint(-16, -8)) for _ in range(5)]
    held = rng.choice((0, 0, 0b11000, 0b00100, 0b10100, rng.randrange(32)))
    failed = rng.choice((0, 0, 0, 0b01000, rng.randrange(32))) & ~held
    status = rng.getrandbits(32) | (1 if rng.randrange(8) else 0)
    return {"fixed": fixed, "info": info, "vec": vec, "held": held, "failed": failed, "status": status}


def job_sequence(rng, count, ref):
    """Jobs in an order the sequencer can give: steps only while initialized, an
    update at the anchor, and after an applied one the re-propagation."""
    issued = 0
    yield "UNINIT"
    while issued < count:
        choice = rng.random()
        if not ref.initialized:
            jobs = ["UNINIT"] if choice < 0.1 else ["UPDATE"]
        elif choice < 0.03:
            jobs = ["UNINIT"]
        elif choice < 0.35:
            jobs = ["ANC_STEP"] * rng.randint(0, 3) + [rng.choice(("ANC_PART", "EXTRAP")), "UPDATE"]
        elif choice < 0.4:
            jobs = ["OUT"]
        else:
            jobs = ["CUR_STEP"]
        for job in jobs:
            yield job
            issued += 1
            if job == "UPDATE" and ref.flags.get(FLAG_APPLIED, 0):
                for step in ["COPY_CUR"] + ["CUR_STEP"] * rng.randint(0, 3):
                    yield step
                    issued += 1


def compare(machine, ref, trial, job_name, filt):
    emf = machine.emf
    problems = []
    for name, regs, values in (("anchor", filt.anc, ref.ax), ("current", filt.cur, ref.cx)):
        for k in range(10):
            got = machine.regs.get(regs[k].addr, emf.ZERO)
            if ref.initialized and got != values[k]:
                problems.append(f"{name} x[{k}] {got} != {values[k]}")
    if ref.initialized:
        for (i, j), reg in filt.cov.items():
            if machine.regs.get(reg.addr, emf.ZERO) != ref.P[i][j]:
                problems.append(f"P[{i}][{j}]")
        if machine.acc[:3] != ref.aV or machine.acc[3:] != ref.cV:
            problems.append(f"sums {machine.acc} != {ref.aV + ref.cV}")
    report(machine, ref, trial, job_name, problems, "")


def report(machine, other, trial, job_name, problems, prefix):
    """Add the differences of words and flags and stop on any."""
    if machine.words[2:21] != other.words[2:21]:
        problems.append(prefix + "words " + " ".join(f"{k}:{machine.words[k]:x}/{other.words[k]:x}"
                                                     for k in range(2, 21) if machine.words[k] != other.words[k]))
    for flag, value in other.flags.items():
        if machine.flags[flag] != value:
            problems.append(f"{prefix}flag {flag}")
    if machine.flags[FLAG_INITIALIZED] != other.initialized:
        problems.append(prefix + "initialized")
    if problems:
        raise SystemExit(f"gen_kf_program: trial {trial} {job_name}: " + "; ".join(problems[:8]))


def compare_model(machine, model, trial, job_name, filt, kf):
    emf = machine.emf
    problems = []

    def state(name, regs, values, sums, offset):
        for k in range(10):
            got = machine.regs.get(regs[k].addr, emf.ZERO)
            if got != values.entry(k):
                problems.append(f"model {name} x[{k}] {got} != {values.entry(k)}")
        if machine.acc[offset:offset + 3] != sums:
            problems.append(f"model {name} sums {machine.acc[offset:offset + 3]} != {sums}")
    if model.initialized:
        state("anchor", filt.anc, model.anchor, model.anchor.V, 0)
        for (i, j), reg in filt.cov.items():
            if machine.regs.get(reg.addr, emf.ZERO) != model.anchor.P[kf.tri(i, j)]:
                problems.append(f"model P[{i}][{j}]")
        if model.current is not None:
            state("current", filt.cur, model.current, model.current.V, 3)
    report(machine, model, trial, job_name, problems, "model ")


def check(prog, code, entries, count, seed, jobs_per_trial=40):
    sys.path.insert(0, str(ROOT))
    from dv.model import emf, kf  # noqa: E402
    rng = random.Random(seed)
    filt = prog.filter
    runs = {}
    outcomes = {}
    for trial in range(count):
        machine = Machine(code, entries, prog.consts, emf)
        ref = RefFilter(emf)
        model = ModelFilter(kf)
        for job_name in job_sequence(rng, jobs_per_trial, ref):
            job = random_job(rng, emf, job_name, ref)
            machine.run(JOBS.index(job_name), job)
            ref.run(job_name, job)
            model.run(job_name, job)
            compare(machine, ref, trial, job_name, filt)
            compare_model(machine, model, trial, job_name, filt, kf)
            runs[job_name] = runs.get(job_name, 0) + 1
            if job_name == "UPDATE":
                for flag, name in ((FLAG_INIT, "init"), (FLAG_REINIT, "reinit"), (FLAG_APPLIED, "applied"),
                                   (FLAG_REJECTED, "rejected"), (FLAG_UNINIT, "uninit"), (FLAG_PSEUDO_VZ, "pseudo")):
                    if machine.flags[flag]:
                        outcomes[name] = outcomes.get(name, 0) + 1
    total = sum(runs.values())
    detail = ", ".join(f"{name} {runs.get(name, 0)}" for name in JOBS)
    print(f"gen_kf_program: {total} jobs in {count} random sequences match the reference steps and the "
          f"filter model ({detail})")
    print("gen_kf_program: update outcomes " + ", ".join(f"{name} {value}" for name, value in sorted(outcomes.items())))



def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent / "hem_kf_program.vh"))
    parser.add_argument("--check", type=int, default=0, metavar="N")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--listing", action="store_true", help="print the scheduled program")
    parser.add_argument("--listing-out", metavar="FILE",
                        help="write the program listing with steps and jobs to FILE, and not the table")
    options = parser.parse_args()
    prog = build()
    code, entries, banks = assemble(prog)
    if options.listing:
        for address, inst in enumerate(code):
            print(f"{address:5d} {describe(inst)}")
    if options.check:
        check(prog, code, entries, options.check, options.seed)
        return
    if options.listing_out:
        Path(options.listing_out).write_text(render_listing(code, entries))
        print(f"gen_kf_program: listing of {len(code)} instructions written to {options.listing_out}")
        return
    Path(options.out).write_text(render(code, entries, banks, prog.consts))
    print(f"gen_kf_program: {len(code)} instructions, {banks} register banks, written to {options.out}")


if __name__ == "__main__":
    main()
