#!/usr/bin/env python3
"""Job sequences and expected results for the twist filter engine unit test."""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "rtl" / "include"))
sys.path.insert(0, str(ROOT))

import gen_kf_program as gen  # noqa: E402
from dv.model import emf, kf  # noqa: E402

S16 = ("GATE", "Q_ACC", "Q_ATT", "Q_ABIAS", "Q_GBIAS", "R_GYRO", "R_VZ", "P0_VEL", "P0_ATT", "P0_ABIAS",
       "P0_GBIAS")
FIELDS = ("FX", "FY", "FZ", "GX", "GY", "GZ")


def pack_cfg(fixed):
    value = fixed["TICK"] & 0xFFFFFFFF
    for name in S16:
        value = (value << 24) | (fixed[name] & 0xFFFFFF)
    value = (value << 32) | (fixed["ATT_ROLL"] & 0xFFFF) | ((fixed["ATT_PITCH"] & 0xFFFF) << 16)
    return (value << 4) | (fixed["REJECT_MAX"] & 0xF)


def pack_list(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def flags_word(machine):
    flags = machine.flags
    word = 0
    for bit in (gen.FLAG_APPLIED, gen.FLAG_REJECTED, gen.FLAG_INIT, gen.FLAG_REINIT, gen.FLAG_PSEUDO_VZ,
                gen.FLAG_UNINIT):
        word |= flags[bit] << bit
    for k in range(5):
        word |= flags[gen.FLAG_MEASURED + k] << (8 + k)
    return word


def budget_sequence():
    """An initialization, an anchor catch-up, an update of five rows and a 512-step re-propagation."""
    return ["UNINIT", "UPDATE"] + ["ANC_STEP"] * 20 + ["ANC_PART", "UPDATE", "COPY_CUR"] + ["CUR_STEP"] * 512 + \
        ["OUT"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    values = dict(arg[1:].split("=", 1) for arg in args.plusargs if arg.startswith("+") and "=" in arg)
    mode = values.get("mode", "random")
    seed = int(values.get("seed", "1"))
    count = int(values.get("jobs", "2000"))
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    print(f"kf_engine_vectors: mode {mode}, seed {seed}", flush=True)

    # Run the program, the reference steps and the model side by side
    rng = random.Random(seed)
    prog = gen.build()
    code, entries, banks = gen.assemble(prog)
    machine = gen.Machine(code, entries, prog.consts, emf)
    ref = gen.RefFilter(emf)
    model = gen.ModelFilter(kf)
    sequence = gen.job_sequence(rng, count, ref) if mode == "random" else budget_sequence()
    lines = []
    runs = {}
    for job_name in sequence:
        job = gen.random_job(rng, emf, job_name, ref)
        if mode == "budget" and job_name == "UPDATE":
            job["held"] = 0
            job["failed"] = 0
            job["status"] |= 1
            job["fixed"]["GATE"] = 0xFFFF | (8 << 16)
        code_value = gen.JOBS.index(job_name)
        machine.run(code_value, job)
        ref.run(job_name, job)
        model.run(job_name, job)
        gen.compare(machine, ref, 0, job_name, prog.filter)
        gen.compare_model(machine, model, 0, job_name, prog.filter, kf)
        runs[job_name] = runs.get(job_name, 0) + 1

        # Inputs the engine does not read carry random bits
        fixed = job["fixed"]
        sample = rng.getrandbits(32)
        for index, name in enumerate(FIELDS):
            sample |= (fixed[name] & 0xFFFF) << (32 + 16 * index)
        twist = [fixed[f"TWIST{k}"] for k in range(3)] + [rng.getrandbits(32) for _ in range(2)]
        fields = [
            code_value,
            fixed["DT"] & 0xFFFFFFFF,
            sample,
            pack_cfg(fixed),
            pack_list([emf.pack(value) for value in job["info"]], 41),
            pack_list([emf.pack(value) for value in job["vec"]], 41),
            job["held"],
            job["failed"],
            pack_list(twist, 32),
            pack_list([rng.getrandbits(32) for _ in range(15)], 32),
            job["status"],
            pack_list(machine.words[gen.OUT_CUR:gen.OUT_CUR + 5], 32),
            pack_list([0, 0] + machine.words[2:16], 32),
            flags_word(machine),
            machine.flags[gen.FLAG_INITIALIZED],
        ]
        lines.append(" ".join(f"{value:x}" for value in fields))
    (out / "jobs.txt").write_text("\n".join(lines) + "\n")
    detail = ", ".join(f"{name} {runs.get(name, 0)}" for name in gen.JOBS)
    print(f"kf_engine_vectors: {len(lines)} jobs ({detail}), program {len(code)} instructions, "
          f"{banks} register banks, every job matches the reference steps and the filter model", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
