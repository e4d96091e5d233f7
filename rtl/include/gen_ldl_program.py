#!/usr/bin/env python3
"""Generate the LDL engine program hem_ldl_program.vh.

The program runs the steps of the LDL solve for n = 5 in the specified order.
Every instruction names up to three states with a condition each (active or
held), and the engine skips an instruction whose conditions fail, so the same
program serves every n, input mask and set of failed pivots. Products are
issued ahead of the subtractions that consume them, which keeps each sum in
ascending index order. The engine's scoreboard holds back an instruction
whose operands are still in flight.

With --check N the program is run by a plain interpreter over N random
systems and compared with the reference model instead of writing the file.
"""

import argparse
import random
import sys
from pathlib import Path

N = 5
COLUMNS = 6
TEMPS = 8

OP_END = 0
OP_COPY = 1
OP_MUL = 2
OP_SUB = 3
OP_RECIP = 4
OP_PIVOT = 5
OP_SKIP_INV = 6
OP_NAMES = ("END", "COPY", "MUL", "SUB", "RECIP", "PIVOT", "SKIP_INV")

COND_ALWAYS = 0
COND_ACTIVE = 1
COND_HELD = 2

# Register addresses: writable registers first, then the read-only sources
V_BASE = 0
L_BASE = 30
R_BASE = 40
W_BASE = 45
D_REG = 49
T_BASE = 50
REG_COUNT = 58
A_BASE = 64
B_BASE = 79
F_BASE = 84
ONE_SRC = 89

ADDR_W = 7
PC_W = 9
STATE_W = 3
COND_W = 2
OP_W = 3


def v_reg(col, k):
    return V_BASE + col * N + k


def l_reg(k, j):
    assert j < k
    return L_BASE + k * (k - 1) // 2 + j


def a_src(j, k):
    if j > k:
        j, k = k, j
    return A_BASE + j * N - j * (j - 1) // 2 + (k - j)


class Program:
    def __init__(self):
        self.code = []
        self.temp = 0

    def emit(self, op, dst=0, src1=0, src2=0, conds=(), target=0):
        conds = list(conds) + [(COND_ALWAYS, 0)] * (3 - len(conds))
        self.code.append({"op": op, "dst": dst, "src1": src1, "src2": src2, "conds": conds, "target": target})
        return len(self.code) - 1

    def next_temp(self):
        reg = T_BASE + self.temp
        self.temp = (self.temp + 1) % TEMPS
        return reg

    def chains(self, terms):
        """Subtract products from accumulators, products first in groups of TEMPS.

        terms: (acc, x, y, conds) in the order each accumulator takes them.
        """
        for start in range(0, len(terms), TEMPS):
            group = terms[start:start + TEMPS]
            temps = []
            for acc, x, y, conds in group:
                temp = self.next_temp()
                temps.append(temp)
                self.emit(OP_MUL, temp, x, y, conds)
            for (acc, x, y, conds), temp in zip(group, temps):
                self.emit(OP_SUB, acc, acc, temp, conds)


def active(k):
    return (COND_ACTIVE, k)


def held(k):
    return (COND_HELD, k)


def factor(prog):
    for k in range(N):
        for j in range(k):
            prog.emit(OP_COPY, W_BASE + j, a_src(j, k), 0, [active(k), active(j)])
            prog.chains([(W_BASE + j, W_BASE + i, l_reg(j, i), [active(k), active(j), active(i)]) for i in range(j)])
            prog.emit(OP_MUL, l_reg(k, j), W_BASE + j, R_BASE + j, [active(k), active(j)])
        prog.emit(OP_COPY, D_REG, a_src(k, k), 0, [active(k)])
        prog.chains([(D_REG, W_BASE + j, l_reg(k, j), [active(k), active(j)]) for j in range(k)])
        prog.emit(OP_PIVOT, 0, D_REG, a_src(k, k), [active(k)])
        prog.emit(OP_RECIP, R_BASE + k, D_REG, 0, [active(k)])


def held_rhs(prog):
    for k in range(N):
        prog.emit(OP_COPY, v_reg(0, k), B_BASE + k, 0, [active(k)])
        prog.chains([(v_reg(0, k), a_src(k, h), F_BASE + h, [active(k), held(h)]) for h in range(N)])


def substitute(prog, columns):
    for k in range(N):
        prog.chains([(v_reg(col, k), l_reg(k, j), v_reg(col, j), [active(k), active(j)])
                     for j in range(k) for col in columns])
    for k in range(N):
        for col in columns:
            prog.emit(OP_MUL, v_reg(col, k), v_reg(col, k), R_BASE + k, [active(k)])
    for k in reversed(range(N)):
        prog.chains([(v_reg(col, k), l_reg(j, k), v_reg(col, j), [active(k), active(j)])
                      for j in range(k + 1, N) for col in columns])


def finish(prog):
    for k in range(N):
        prog.emit(OP_COPY, v_reg(0, k), F_BASE + k, 0, [held(k)])
    prog.emit(OP_END)


def build():
    prog = Program()
    factor(prog)
    held_rhs(prog)
    branch = prog.emit(OP_SKIP_INV)
    for c in range(N):
        prog.emit(OP_COPY, v_reg(c + 1, c), ONE_SRC, 0, [active(c)])
    substitute(prog, list(range(COLUMNS)))
    finish(prog)
    prog.code[branch]["target"] = len(prog.code)
    substitute(prog, [0])
    finish(prog)
    return prog.code


def encode(inst):
    word = inst["op"]
    for field, width in (("dst", ADDR_W), ("src1", ADDR_W), ("src2", ADDR_W)):
        word = (word << width) | inst[field]
    for kind, state in inst["conds"]:
        word = (word << (COND_W + STATE_W)) | (kind << STATE_W) | state
    word = (word << PC_W) | inst["target"]
    return word


INST_W = OP_W + 3 * ADDR_W + 3 * (COND_W + STATE_W) + PC_W


def render(code):
    if len(code) > (1 << PC_W):
        raise SystemExit("gen_ldl_program: program longer than the program counter")
    lines = [
        "// Generated by rtl/include/gen_ldl_program.py, do not edit",
        "",
        "// Instruction fields",
        f"localparam integer LDL_PROG_LEN = {len(code)};",
        f"localparam integer LDL_PC_W = {PC_W};",
        f"localparam integer LDL_ADDR_W = {ADDR_W};",
        f"localparam integer LDL_INST_W = {INST_W};",
        f"localparam integer LDL_OP_W = {OP_W};",
        f"localparam integer LDL_COND_W = {COND_W};",
        f"localparam integer LDL_STATE_W = {STATE_W};",
        f"localparam integer LDL_REG_COUNT = {REG_COUNT};",
        "",
        "// Operations",
    ]
    for value, name in enumerate(OP_NAMES):
        lines.append(f"localparam [LDL_OP_W-1:0] LDL_OP_{name} = {OP_W}'d{value};")
    lines += [
        "",
        "// State conditions",
        f"localparam [LDL_COND_W-1:0] LDL_COND_ALWAYS = {COND_W}'d{COND_ALWAYS};",
        f"localparam [LDL_COND_W-1:0] LDL_COND_ACTIVE = {COND_W}'d{COND_ACTIVE};",
        f"localparam [LDL_COND_W-1:0] LDL_COND_HELD = {COND_W}'d{COND_HELD};",
        "",
        "// Read-only sources",
        f"localparam integer LDL_A_BASE = {A_BASE};",
        f"localparam integer LDL_B_BASE = {B_BASE};",
        f"localparam integer LDL_F_BASE = {F_BASE};",
        f"localparam integer LDL_ONE_SRC = {ONE_SRC};",
        f"localparam integer LDL_V_BASE = {V_BASE};",
        "",
        "// Program, one instruction an address",
        "function [LDL_INST_W-1:0] hem_ldl_fetch;",
        "    input [LDL_PC_W-1:0] address;",
        "    begin",
        "        case (address)",
    ]
    for address, inst in enumerate(code):
        conds = " ".join(f"{['-', 'A', 'H'][kind]}{state}" for kind, state in inst["conds"] if kind)
        comment = f"{OP_NAMES[inst['op']]} {inst['dst']} {inst['src1']} {inst['src2']} {conds}".rstrip()
        word = f"{INST_W}'h{encode(inst):0{(INST_W + 3) // 4}x}"
        lines.append(f"            {PC_W}'d{address}: hem_ldl_fetch = {word};  // {comment}")
    lines += [
        f"            default: hem_ldl_fetch = {INST_W}'h0;",
        "        endcase",
        "    end",
        "endfunction",
        "",
    ]
    return "\n".join(lines)


def interpret(code, n, matrix15, rhs5, fallback5, held_mask, want_inverse, emf):
    """Run the program as the engine does, in program order."""
    regs = {}
    for col in range(COLUMNS):
        for k in range(N):
            regs[v_reg(col, k)] = emf.ZERO
    for idx in range(15):
        regs[A_BASE + idx] = matrix15[idx]
    for k in range(N):
        regs[B_BASE + k] = rhs5[k]
        regs[F_BASE + k] = fallback5[k]
    regs[ONE_SRC] = emf.ONE
    present = [k < n for k in range(N)]
    act = [present[k] and not (held_mask >> k) & 1 for k in range(N)]
    failed = 0

    def ok(kind, state):
        if kind == COND_ACTIVE:
            return act[state]
        if kind == COND_HELD:
            return present[state] and not act[state]
        return True

    pc = 0
    while True:
        inst = code[pc]
        pc += 1
        if not all(ok(kind, state) for kind, state in inst["conds"]):
            continue
        op = inst["op"]
        if op == OP_END:
            break
        if op == OP_SKIP_INV:
            if not want_inverse:
                pc = inst["target"]
            continue
        a = regs[inst["src1"]]
        b = regs.get(inst["src2"])
        if op == OP_COPY:
            regs[inst["dst"]] = a
        elif op == OP_MUL:
            regs[inst["dst"]] = emf.fmul(a, b)
        elif op == OP_SUB:
            regs[inst["dst"]] = emf.fsub(a, b)
        elif op == OP_RECIP:
            regs[inst["dst"]] = emf.frecip(a)
        elif op == OP_PIVOT:
            k = inst["conds"][0][1]
            limit = (b[0], b[1], b[2] - 10) if b[1] else emf.ZERO
            if a[0] == 1 or a[1] == 0 or emf.lt(a, limit):
                act[k] = False
                failed |= 1 << k
    x5 = [regs[v_reg(0, k)] for k in range(N)]
    inverse = [emf.ZERO] * 15
    for c in range(N):
        for i in range(c + 1):
            inverse[a_src(i, c) - A_BASE] = regs[v_reg(c + 1, i)]
    return x5, failed, inverse


def check(code, count, seed):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
    from dv.model import emf  # noqa: E402
    rng = random.Random(seed)
    for trial in range(count):
        n = rng.randint(2, N)
        vals = [emf.fl(rng.randint(-(1 << 20), 1 << 20), rng.randint(-30, 0)) for _ in range(25)]
        matrix = [emf.ZERO] * 15
        for j in range(N):
            for k in range(j, N):
                base = vals[j * N + k]
                matrix[a_src(j, k) - A_BASE] = emf.fadd(base, emf.fl(1 << 20, -10)) if j == k else base
        rhs = [emf.fl(rng.randint(-999, 999), -3) for _ in range(N)]
        fallback = [emf.fl(rng.randint(-999, 999), -5) for _ in range(N)]
        held_mask = rng.randrange(1 << N) if rng.randrange(3) == 0 else 0
        want_inverse = rng.randrange(2)
        want = emf.ldl_solve(n, matrix, rhs, fallback, held_mask, want_inverse)
        got = interpret(code, n, matrix, rhs, fallback, held_mask, want_inverse, emf)
        if tuple(want) != tuple(got):
            raise SystemExit(f"gen_ldl_program: trial {trial} differs from the model")
    print(f"gen_ldl_program: {count} random systems match the model")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent / "hem_ldl_program.vh"))
    parser.add_argument("--check", type=int, default=0, metavar="N")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    code = build()
    if options.check:
        check(code, options.check, options.seed)
        return
    Path(options.out).write_text(render(code))
    print(f"gen_ldl_program: {len(code)} instructions written to {options.out}")


if __name__ == "__main__":
    main()
