#!/usr/bin/env python3
"""Reset and frame checks of a synthesized netlist."""

import argparse
import shutil
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402

TB_LIST = "dv/tb/tb_netlist.f"
PREP_FRAME = ROOT / "dv" / "tests" / "prep_frame.py"
PREP_CAL = ROOT / "dv" / "tests" / "prep_cal.py"
PREP_KF = ROOT / "dv" / "tests" / "prep_kf.py"
DUT = "hem_top"


def check_inputs(netlist, cells):
    """What is wrong with the inputs, empty when every input is there."""
    problems = []
    if not netlist.is_file() or netlist.stat().st_size == 0:
        problems.append(f"netlist {netlist} is missing or empty")
    elif f"module {DUT}" not in netlist.read_text(errors="replace"):
        problems.append(f"netlist {netlist} has no module {DUT}")
    if not any("RVT" in cell.name for cell in cells):
        problems.append("no RVT cell model is given")
    problems += [f"cell model {cell} is missing" for cell in cells if not cell.is_file()]
    return problems


def run(name, command, folder, wall):
    """Run one simulation into its folder and judge its log."""
    began = time.time()
    print(f"run_netlist: {name} started", flush=True)
    status = run_tests.run_logged(command, folder / "sim.log", folder, wall)
    took = time.time() - began
    if status is None:
        ok, reason = False, f"wall-clock limit of {wall} s"
    else:
        ok, reason = run_tests.judge_log(folder / "sim.log", status)
    verdict = "PASS" if ok else f"FAIL ({reason})"
    print(f"run_netlist: {name} {verdict} in {took:.0f} s, log {folder / 'sim.log'}", flush=True)
    return ok


def frame_run(name, prep, plusargs, out, sim, wall):
    """Prepare a top-level test against the model and run it on the netlist."""
    folder = out / name
    folder.mkdir()
    status = run_tests.run_logged([sys.executable, prep, "--out", folder] + plusargs, folder / "prep.log", ROOT,
                                  wall)
    if status != 0:
        print(f"run_netlist: {name} preparation failed, see {folder / 'prep.log'}", flush=True)
        return False
    seed = next((word.split("=", 1)[1] for word in plusargs if word.startswith("+seed=")), "1")
    command = [sim, "--netlist", "--top", "hem_tb_top", "--files", out / "files.f", "--seed", seed] + plusargs
    return run(name, command, folder, wall)


def main():
    parser = argparse.ArgumentParser(description="Simulate a netlist of hem_top from an unknown and from random "
                                                 "start states, and run top-level frames against the model.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", nargs="*", default=[], help="cell models of the library")
    parser.add_argument("--sim", default=str(run_tests.SIM_WRAPPER), help="simulator wrapper")
    parser.add_argument("--out", default="build/netlist")
    parser.add_argument("--frame", default="", help="plusargs of the frame test, as for prep_frame.py")
    parser.add_argument("--cal-frame", default="", help="plusargs of the calibration frames, as for prep_cal.py")
    parser.add_argument("--kf-frame", default="", help="plusargs of the filter frames, as for prep_kf.py")
    parser.add_argument("--random-seeds", nargs="*", type=int, default=[1],
                        help="seeds of the random starts of the cells' flip-flops")
    parser.add_argument("--two-state-seeds", nargs="*", type=int, default=[],
                        help="seeds of the random starts of the whole netlist in two states")
    parser.add_argument("--wall", type=int, default=3600, help="wall-clock limit of one simulation in s")
    options = parser.parse_args()

    netlist = (ROOT / options.netlist).resolve()
    sim = (ROOT / options.sim).resolve()
    cells = [Path(cell).resolve() for cell in options.cells]
    problems = check_inputs(netlist, cells)
    for problem in problems:
        print(f"run_netlist: {problem}", flush=True)
    if problems:
        print("run_netlist: FAILED, inputs missing", flush=True)
        return 1

    # Resolve sources, cells first
    out = (ROOT / options.out).resolve()
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    files = [str(cell) for cell in cells] + [str(netlist)] + run_tests.flatten_filelist(TB_LIST, [])
    (out / "files.f").write_text("\n".join(files) + "\n")
    print(f"run_netlist: {netlist} with {len(cells)} cell models, bound checkers left out", flush=True)

    # Reset from an unknown state and from random ones
    jobs = [("reset_unknown", 1, [])]
    jobs += [(f"reset_random_{seed}", seed, ["--random-cells"]) for seed in options.random_seeds]
    jobs += [(f"reset_two_state_{seed}", seed, ["--random-module", DUT]) for seed in options.two_state_seeds]
    results = []
    for name, seed, extra in jobs:
        folder = out / name
        folder.mkdir()
        command = [sim, "--netlist", "--top", "hem_reset_tb", "--files", out / "files.f",
                   "--seed", str(seed)] + extra
        results.append((name, run(name, command, folder, options.wall)))

    # Frames against the model, alone, with calibration and with the filter
    frames = (("frame", PREP_FRAME, options.frame), ("cal_frame", PREP_CAL, options.cal_frame),
              ("kf_frame", PREP_KF, options.kf_frame))
    for name, prep, text in frames:
        if text:
            results.append((name, frame_run(name, prep, text.split(), out, sim, options.wall)))

    passed = sum(1 for _, ok in results if ok)
    failed = [name for name, ok in results if not ok]
    if failed:
        print("failed: " + " ".join(failed))
    print(f"{passed} passed, {len(failed)} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
