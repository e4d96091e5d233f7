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
N random inputs per job and compared with the direct rendering of the steps
in this file (the reference functions), instead of writing the file.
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

OP_NAMES = ("NOP", "END", "MUL", "ADD", "RECIP", "COPY", "CIN", "COUT", "CMP", "FLAG", "JUMP", "LDL")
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
JOBS = ("CUR_STEP", "ANC_STEP", "ANC_PART", "COPY_CUR", "UPDATE", "EXTRAP", "UNINIT")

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
FLAG_FIT3D = 49
FLAG_STATUS_HELD = 50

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
] + [(f"TWIST{k}", 32, True) for k in range(5)] + [(f"COV{k}", 32, True) for k in range(15)]
FIX = {name: index for index, (name, _, _) in enumerate(FIX_SOURCES)}
# Sources that carry their own exponent (S24 and S16 settings)
FIX_SCALED = {"TICK"} | {name for name, _, _ in FIX_SOURCES[8:19]}

# Output words: record words 0 to 15, then the current-state words
OUT_REC = 0
OUT_CUR = 16

# Cycles from issue until a dependent instruction can issue
LATENCY = {"COPY": 3, "MUL": 7, "ADD": 7, "CIN": 6, "RECIP": 37, "CMP": 3, "FLAG": 1, "COUT": 1, "LDL": 700,
           "NOP": 1, "END": 1, "JUMP": 2}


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

    def float_reads(self):
        regs = [r for r in (self.a, self.b) if isinstance(r, Reg)] if self.op in ("MUL", "ADD", "CMP") else []
        if self.op in ("RECIP", "COPY", "COUT") and isinstance(self.a, Reg):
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
        self.block.append(Inst("NOP", label=f"entry {job}"))

    def label(self, name):
        self.close()
        self.block.append(Inst("NOP", label=name))

    def emit(self, inst):
        self.block.append(inst)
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
        if inst.op == "COUT":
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
    entries = [labels[f"entry {job}"] for job in JOBS]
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
    elif inst.op in ("RECIP", "COPY", "COUT"):
        a = inst.a.addr
    if inst.op == "CIN":
        a = inst.a
        imm = sign_field(inst.imm, IMM_W)
    elif inst.op == "COUT":
        word, part, unsigned = inst.dst
        dst = word | (part << 5) | (unsigned << 7)
        imm = sign_field(inst.imm, IMM_W)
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
    if inst.op in ("MUL", "ADD", "CMP", "RECIP", "COPY", "COUT") and isinstance(inst.a, Reg):
        text += f" {'-' if inst.na else ''}{name(inst.a)}"
    if inst.op in ("MUL", "ADD", "CMP"):
        text += f" {'-' if inst.nb else ''}{name(inst.b)}"
    if inst.op == "CIN":
        text += f" {FIX_SOURCES[inst.a][0]} e{inst.imm}"
    if inst.op == "COUT":
        text += f" w{inst.dst[0]} p{inst.dst[1]} e{inst.imm}"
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
        f"localparam integer KFE_FLAG_FIT3D = {FLAG_FIT3D};",
        f"localparam integer KFE_FLAG_STATUS_HELD = {FLAG_STATUS_HELD};",
        "",
        "// Output words",
        f"localparam integer KFE_OUT_REC = {OUT_REC};",
        f"localparam integer KFE_OUT_CUR = {OUT_CUR};",
        "",
        "// Fixed-point sources",
    ]
    for index, (name, width, signed) in enumerate(FIX_SOURCES):
        lines.append(f"localparam integer KFE_FIX_{name} = {index};")
    lines += [f"localparam integer KFE_FIX_COUNT = {len(FIX_SOURCES)};", "", "// Job entry points",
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

    def value(self, addr):
        emf = self.emf
        if addr < SRC_LDL_X:
            return self.regs.get(addr, emf.ZERO)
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
        if index == FLAG_FIT3D:
            return (job["status"] >> 1) & 1
        if FLAG_STATUS_HELD <= index < FLAG_STATUS_HELD + 5:
            return (job["status"] >> (16 + index - FLAG_STATUS_HELD)) & 1
        return 0

    def fixed(self, index):
        name, width, signed = FIX_SOURCES[index]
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

def build():
    """The jobs of the filter, step by step."""
    prog = Program()
    vel = [prog.reg(f"v{k}") for k in range(3)]

    # Step the velocity by the specific force over the interval
    prog.entry("CUR_STEP")
    seconds = prog.temp("dt")
    prog.cin(seconds, "DT", -10)
    for k in range(3):
        force = prog.temp("f")
        step = prog.temp("s")
        prog.cin(force, ("FX", "FY", "FZ")[k], -10)
        prog.mul(step, force, seconds)
        prog.add(vel[k], vel[k], step)
    for k in range(3):
        prog.cout(OUT_CUR + k, vel[k], -10)
    prog.end()

    for job in ("ANC_STEP", "ANC_PART", "COPY_CUR", "EXTRAP"):
        prog.entry(job)
        prog.end()

    # Solve the measurement's system and keep its solution
    prog.entry("UPDATE")
    for k in range(15):
        prog.copy(Reg(f"S{k}", LDL_A_BASE + k), Reg(f"info{k}", SRC_INFO + k))
    for k in range(5):
        prog.copy(Reg(f"B{k}", LDL_B_BASE + k), Reg(f"vec{k}", SRC_VEC + k))
        prog.copy(Reg(f"F{k}", LDL_F_BASE + k), prog.const((0, 0, 0)))
    prog.ldl(5, FLAG_HELD, 1)
    for k in range(3):
        prog.copy(vel[k], Reg(f"X{k}", SRC_LDL_X + k))
    for k in range(5):
        prog.cout(OUT_REC + 2 + k, Reg(f"X{k}", SRC_LDL_X + k), -10)
        prog.cout(OUT_REC + 11 + k, Reg(f"P{k}", SRC_LDL_P + (0, 5, 9, 12, 14)[k]), -24)
    recip = prog.temp("r")
    prog.recip(recip, Reg("P0", SRC_LDL_P))
    prog.cout(OUT_REC + 7, recip, -10, PART_LOW)
    prog.cout(OUT_REC + 7, vel[0], -10, PART_HIGH, unsigned=1)
    prog.cmp(FLAG_REJECTED, vel[0], prog.const((0, 1 << 29, -29)), CMP_LT)
    prog.move_flag(FLAG_APPLIED, FLAG_REJECTED, invert=1)
    prog.set_flag(FLAG_INITIALIZED, 1)
    for k in range(5):
        prog.flag(FLAG_MEASURED + k, FLAG_HELD + k, FLAG_LDL_FAILED + k, FOP_OR, invert=1)
    prog.jump("update done", cond=(FLAG_REJECTED, False))
    prog.cin(vel[2], "GATE", 0)
    prog.label("update done")
    prog.end()

    prog.entry("UNINIT")
    for k in range(3):
        prog.copy(vel[k], prog.const((0, 0, 0)))
    prog.set_flag(FLAG_INITIALIZED, 0)
    prog.end()
    return prog


# Reference: the same steps on plain values

class State:
    def __init__(self, emf):
        self.v = [emf.ZERO] * 3
        self.initialized = 0
        self.words = [0] * 32
        self.flags = {}


def reference(state, job_code, job, emf):
    job_name = JOBS[job_code]
    fixed = job["fixed"]

    def s16(name, width=16):
        raw = fixed[name]
        value = raw & ((1 << width) - 1)
        field = (raw >> width) & 0xFF
        return value, field - 256 if field & 0x80 else field

    def signed(raw, width):
        raw &= (1 << width) - 1
        return raw - (1 << width) if raw >> (width - 1) else raw

    if job_name == "CUR_STEP":
        seconds = emf.fl(fixed["DT"] & 0xFFFFFFFF, -10)
        for k, name in enumerate(("FX", "FY", "FZ")):
            state.v[k] = emf.fadd(state.v[k], emf.fmul(emf.fl(signed(fixed[name], 16), -10), seconds))
        for k in range(3):
            state.words[OUT_CUR + k] = emf.tofix(state.v[k], -10, 32) & 0xFFFFFFFF
    elif job_name == "UPDATE":
        x5, failed, inverse = emf.ldl_solve(5, job["info"], job["vec"], [emf.ZERO] * 5, job["held"], 1)
        state.v = list(x5[:3])
        for k in range(5):
            state.words[OUT_REC + 2 + k] = emf.tofix(x5[k], -10, 32) & 0xFFFFFFFF
            state.words[OUT_REC + 11 + k] = emf.tofix(inverse[(0, 5, 9, 12, 14)[k]], -24, 32) & 0xFFFFFFFF
        low = min(max(emf.tofix(unit_recip(inverse[0], emf), -10, 32), -0x8000), 0x7FFF) & 0xFFFF
        high = min(max(emf.tofix(state.v[0], -10, 32), 0), 0xFFFF)
        state.words[OUT_REC + 7] = low | (high << 16)
        rejected = 1 if emf.lt(state.v[0], emf.ONE) else 0
        state.flags[FLAG_REJECTED] = rejected
        state.flags[FLAG_APPLIED] = 1 - rejected
        state.initialized = 1
        for k in range(5):
            state.flags[FLAG_MEASURED + k] = 0 if ((job["held"] | failed) >> k) & 1 else 1
        if rejected:
            value, exp = s16("GATE")
            state.v[2] = emf.fl(value, exp)
    elif job_name == "UNINIT":
        state.v = [emf.ZERO] * 3
        state.initialized = 0


def random_job(rng, emf):
    fixed = {}
    for name, width, signed in FIX_SOURCES:
        raw = rng.getrandbits(width)
        if name in FIX_SCALED:
            raw |= rng.randint(-40, 20) % 256 << width
        fixed[name] = raw
    info = [emf.fl(rng.randint(-(1 << 20), 1 << 20), rng.randint(-30, 0)) for _ in range(15)]
    for k, index in enumerate((0, 5, 9, 12, 14)):
        info[index] = emf.fl(rng.randint(1 << 22, 1 << 24), -10)
    vec = [emf.fl(rng.randint(-999, 999), -3) for _ in range(5)]
    return {"fixed": fixed, "info": info, "vec": vec, "held": rng.randrange(32) if rng.randrange(3) == 0 else 0,
            "failed": rng.randrange(32), "status": rng.getrandbits(32)}


def compare(machine, state, trial, job_name):
    vel = [machine.regs.get(LDL_REGION + k) for k in range(3)]
    vel = [value if value is not None else machine.emf.ZERO for value in vel]
    if vel != state.v:
        raise SystemExit(f"gen_kf_program: trial {trial} {job_name}: state {vel} differs from {state.v}")
    if machine.words != state.words:
        raise SystemExit(f"gen_kf_program: trial {trial} {job_name}: output words differ")
    for flag, value in state.flags.items():
        if machine.flags[flag] != value:
            raise SystemExit(f"gen_kf_program: trial {trial} {job_name}: flag {flag} differs")
    if machine.flags[FLAG_INITIALIZED] != state.initialized:
        raise SystemExit(f"gen_kf_program: trial {trial} {job_name}: initialized flag differs")


def check(code, entries, consts, count, seed):
    sys.path.insert(0, str(ROOT))
    from dv.model import emf  # noqa: E402
    rng = random.Random(seed)
    machine = Machine(code, entries, consts, emf)
    state = State(emf)
    runs = 0
    for trial in range(count):
        for job_code in [rng.randrange(len(JOBS)) for _ in range(8)]:
            job = random_job(rng, emf)
            machine.run(job_code, job)
            reference(state, job_code, job, emf)
            compare(machine, state, trial, JOBS[job_code])
            runs += 1
    print(f"gen_kf_program: {runs} jobs over {count} random sequences match the reference steps")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent / "hem_kf_program.vh"))
    parser.add_argument("--check", type=int, default=0, metavar="N")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--listing", action="store_true", help="print the scheduled program")
    options = parser.parse_args()
    prog = build()
    code, entries, banks = assemble(prog)
    if options.listing:
        for address, inst in enumerate(code):
            print(f"{address:5d} {describe(inst)}")
    if options.check:
        check(code, entries, prog.consts, options.check, options.seed)
        return
    Path(options.out).write_text(render(code, entries, banks, prog.consts))
    print(f"gen_kf_program: {len(code)} instructions, {banks} register banks, written to {options.out}")


if __name__ == "__main__":
    main()
