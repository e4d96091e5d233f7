#!/usr/bin/env python3
"""Filter engine jobs on the program in written order."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# The file list kf_engine_in_order.f names this folder ahead of rtl/include
INCLUDE = ROOT / "build" / "kf_engine_in_order"
sys.path.insert(0, str(HERE))

import kf_engine_vectors as vectors  # noqa: E402

gen = vectors.gen


def in_written_order(block):
    """Keep a block as written, with the same NOP head and JUMP or END tail as the scheduler."""
    head = [inst for inst in block if inst.op == "NOP"]
    tail = [inst for inst in block if inst.op in ("JUMP", "END")]
    body = [inst for inst in block if inst.op not in ("NOP", "JUMP", "END")]
    return head + body + tail


def main():
    # Replace the list scheduler, so that an operation often follows the one it reads
    gen.schedule_block = in_written_order
    prog = gen.build()
    code, entries, banks = gen.assemble(prog)
    INCLUDE.mkdir(parents=True, exist_ok=True)
    (INCLUDE / "hem_kf_program.vh").write_text(gen.render(code, entries, banks, prog.consts))
    print(f"kf_engine_in_order: {len(code)} instructions in written order, {banks} register banks, "
          f"program in {INCLUDE.relative_to(ROOT)}", flush=True)

    # Write the jobs and their expected results from the interpreter on the same program
    return vectors.main()


if __name__ == "__main__":
    sys.exit(main())
