#!/usr/bin/env python3
"""Ground unit vectors with frame gates set just below the road's step."""

import copy
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ground_prep  # noqa: E402
from ground_prep import ground  # noqa: E402

GATE_STEP = 1 << 7


def gate_below(step):
    """Angle field whose frame gate is the largest multiple of 2^7 under the step, or None."""
    for angle in range(ground.ANGLE_MASK + 1):
        gate = ground.slope(angle) << 7
        if gate < step <= gate + GATE_STEP - 1:
            return angle
    return None


def road_step(unit, frame):
    """Larger of the two slope steps of the frame's fused road from the running means, or None."""
    seen = {}
    finish = ground.finish_fused

    def record(state, fits, fused, settings, sensor_count):
        words = ground.road_words(fused)
        stat = words[3]
        if (stat & ground.ROAD_VALID) and not (stat & (ground.ROAD_HELD_X | ground.ROAD_HELD_Y)):
            seen["step"] = max(abs(ground.to_signed(words[1], 32) - state.mean_x),
                               abs(ground.to_signed(words[2], 32) - state.mean_y))
        return finish(state, fits, fused, settings, sensor_count)

    # Run the frame on copies to read the step
    ground.finish_fused = record
    try:
        run_plain(copy.deepcopy(unit), copy.deepcopy(frame), [])
    finally:
        ground.finish_fused = finish
    return seen.get("step")


def run_frame(unit, frame, out):
    """Set the frame gate of a level road so that the step misses it by less than 2^7, then run the frame."""
    step = road_step(unit, frame)
    angle = gate_below(step) if step is not None else None
    if angle is not None:
        frame["regs"][ground.GND_FRAME_GATE] = angle
        print(f"ground_gate_prep: frame {frame['index']} step {step}, gate angle {angle:#x} "
              f"({ground.slope(angle) << 7})")
    return run_plain(unit, frame, out)


run_plain = ground_prep.run_frame

if __name__ == "__main__":
    ground_prep.run_frame = run_frame
    ground_prep.main()
