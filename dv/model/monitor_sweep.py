#!/usr/bin/env python3
# Mount-yaw monitor noise sweep on the model

import argparse
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import hem_model, scenes_fusion  # noqa: E402
from model import registers as reg  # noqa: E402

# Layout and the radar turned in it
CASES = (("four", 2), ("six", 3))


def run_case(layout, turned, seed, frames, error_deg, shift):
    """Frames of one seed without a prior. Returns (false flags, frame the turned radar is first flagged)."""
    errors = [0.0] * len(scenes_fusion.LAYOUTS[layout])
    errors[turned] = error_deg
    threshold = abs(scenes_fusion.expected_error(-error_deg)) // 2
    monitor = None
    false_flags = []
    first = None
    for frame in range(1, frames + 1):
        scene = scenes_fusion.mounted(layout, seed * 1000 + 17 * frame, errors, prior=False, n=64, noise=0.05)
        scene.regs[reg.MONITOR] = (0x0A00 << 16) | shift
        scene.regs[reg.MONITOR_THR] = threshold
        result = hem_model.run_frame(scene.regs, scene.mem, frame_number=frame, monitor_state=monitor)
        monitor = result.monitor_state
        fused = result.fusion
        for sensor, flag in enumerate(fused.misaligned):
            if flag and sensor != turned:
                false_flags.append((frame, sensor, fused.yaw_err[sensor]))
        if fused.misaligned[turned] and first is None:
            first = frame
    return false_flags, first


def main():
    parser = argparse.ArgumentParser(description="Count false MOUNT_MISALIGNED flags of the model over seeds, "
                                     "one radar turned, no prior, 64 detections per radar.")
    parser.add_argument("--seeds", type=int, default=40)
    parser.add_argument("--frames", type=int, default=8)
    parser.add_argument("--error", type=float, default=0.5, help="yaw error of the turned radar in degrees")
    parser.add_argument("--alpha", type=int, default=2, help="ALPHA_SHIFT")
    arguments = parser.parse_args()
    began = time.time()
    failures = 0
    for layout, turned in CASES:
        flagged = 0
        wrong = 0
        for seed in range(1, arguments.seeds + 1):
            false_flags, first = run_case(layout, turned, seed, arguments.frames, arguments.error, arguments.alpha)
            flagged += first is not None
            if false_flags:
                wrong += 1
                print(f"monitor_sweep: {layout} seed {seed}: correct radars flagged (frame, sensor, R_YAW_ERR) "
                      f"{false_flags}", flush=True)
        failures += wrong
        print(f"monitor_sweep: {layout} layout, sensor {turned} off by {arguments.error} degrees: "
              f"{wrong} of {arguments.seeds} runs flag a correct radar, {flagged} flag sensor {turned} within "
              f"{arguments.frames} frames, {time.time() - began:.0f} s", flush=True)
    print(f"monitor_sweep: {'FAIL' if failures else 'PASS'}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
