# Hronov-EME

Hronov-EME is a six-radar ego-motion estimator for the central radar processor
of an automated car. For every frame it reads up to 4,096 detections per radar
over a 128-bit AXI4 master, turns each detection into vehicle-frame direction
cosines, fits each radar's velocity with LFSR-sampled RANSAC, refines the fit by
reweighted least squares, labels every detection as stationary, moving,
ambiguous or gated, and fuses the radar fits into the vehicle twist with its
covariance. It writes the labels and an ego record back to memory, keeps a
mount-yaw monitor per radar, and raises a level interrupt at the end of each
frame. Software configures it over APB4. The block is written in Verilog-2005
for ASAP7 at 360 MHz.

```
            APB4                                               AXI4 master (128-bit)
              |                                                      ^   |
      +-------v--------+   +-------------+   twist, covariance       |   |
      | hem_regs       |-->| hem_frame_  |<------------+             |   |
      | shadow/active  |   | ctrl        |----------+  |             |   |
      +----------------+   +------^------+ ego rec. v  |             |   v
                                  | results  +--------------------+  |
                                  |          | hem_dma (rd, wr)   |<-+
   +-------------+   +--------+   |          +--------------------+
   | hem_ingest  |<--| lists  |<--+--------------------|      ^ labels
   | gates, spans|   +--------+                        |      |
   +------+------+                                     |  +---+---------+
          v                                            |  | hem_labeler |
   +-------------+   +---------------------------+     |  +---^---------+
   | hem_dcu     |-->| hem_store                 |-----+------|  label scan
   | CORDIC,mount|   | 2 halves x 16 banks       |            |
   +-------------+   | scan / random / compaction|    refined velocity
                     +----+-----------------^----+            |
                          | random reads    | fit scan  +-----+--------+   +------------+
                     +----v--------+   +----+--------+  | hem_refiner  |-->| hem_fusion |
                     | hem_sampler |-->| hem_solver  |  | 3 passes,LDL |   | twist, LDL,|
                     | 3 LFSRs     |   | Cramer      |  +-----^--------+   | monitor    |
                     +-------------+   +------+------+        | winner     +------------+
                                              v               |
                     +-----------------+   +--+---------------+-+
                     | hem_scorer      |<->| hem_hypctl          |
                     | 16 lanes x 4    |   | batches, trackers   |
                     +-----------------+   +---------------------+
```

## Features

Everything below runs at the top level and is tested against the reference
model:

- APB4 register file with shadow and active copies, legality check at START,
  error and drop counters, per-sensor fit, refined and monitor read-outs and a
  level interrupt.
- Descriptor DMA with one read ID, 16 outstanding read bursts that never cross
  4 KB, label writes of four labels per beat with strobes on a short last beat,
  the ego-record write after the last label response, and every read and write
  error case of the specification.
- Ingest at one record per cycle with range, SNR, elevation and invalid-flag
  gates, SNR weights, a compaction index and trimmed-histogram angular spans.
- Pipelined 22-iteration CORDIC and mount rotation giving Q1.17 vehicle-frame
  cosines within 1.4 LSB of float64, with mount matrices recomputed at every
  START.
- Ping-pong detection store of two halves of 16 `fakeram_256x128` banks and a
  `fakeram7_2048x39` compaction RAM each, with ownership states and a 16-wide
  scan port, a random-read port and a compaction port.
- Sampler with three Galois LFSRs, 16-step leap-forward, mask-and-reject,
  duplicate rejection, a set cap and an angular-spread check.
- Minimal solver with exact 2x2 and 3x3 Cramer quotients, a conditioning test,
  the prior hypothesis, the envelope tag, prior-based unfolding and trial-speed
  alias expansion.
- Consensus scorer of 16 lanes times 4 hypotheses with wrapped residuals and an
  SNR-weighted truncated-quadratic cost.
- Hypothesis controller with budget, early stop from a generated table, the
  transaction-level batch rule, two best trackers and the prior rules.
- Least-squares refiner: three passes of 16 detections per cycle (SNR-weighted,
  then two Huber passes), 48-bit carry-select normal-equation accumulators, an
  LDLᵀ solve with pivot thresholding and fallback, the residual variance with
  its floor, the information matrix and vector, and the covariance.
- Twist fusion of vx, vy and yaw rate (plus vz and pitch rate in 3-D) from the
  sensors' information and lever arms, with dropout, fallback to the prior
  twist, the 15-word covariance and a mount-yaw monitor per radar that compares
  each radar with the twist of the others.
- Labeler at 16 detections per cycle against the refined velocity, with
  unfolding index and ground-relative radial velocity.

The LDLᵀ solves of the refiner and fusion run in a 41-bit floating-point
format with exactly defined rounding, so the reference model matches them bit
for bit. Mode (2-D or 3-D), sensor count, unfolding, early stop and budget are
register settings of the one build. The interface is specified in
[doc/interface.rst](doc/interface.rst) and the arithmetic in
[doc/microarchitecture.rst](doc/microarchitecture.rst). Software sees the
block through [sw/hem_regs.h](sw/hem_regs.h).

## Building and testing

CI runs the command below, through `.ci/run`, which also installs the packages
the tests use.

```
make lint elab mutants test coverage formal
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint/` |
| `make test` | reference-model self-tests, then every unit and top-level test of the ci group |
| `make elab` | synthesis lint of `hem_top`: no latch, loop, undriven or multiply driven net |
| `make mutants` | planted faults (deliberate test bugs, applied to copies) against their tests |
| `make coverage` | ci group in Verilator: line and branch figures and the verification plan's cover points |
| `make formal` | SymbiYosys proofs of `dv/formal/` |
| `make test-long` | long tests (random scenes, frame sequences, exhaustive DCU sweep) |
| `make robustness`, `make accuracy` | 500 generated scenes each through the RTL against the requirement figures (outside CI) |
| `make synth`, `make pnr` | synthesis and layout at ASAP7 (outside CI) |

Tests are listed in `dv/tests/lists/`. `SIM=verilator make test` runs the same
tests in Verilator. The tools behind each step, their versions and how to swap
one are in [tools/README.rst](tools/README.rst).

In a fresh clone with an empty HOME, `.ci/run` passed in 23 minutes on six
cores and in 33 minutes on two cores (both pinned with `taskset`, run at the
same time on one 8-core machine; the two-core run was of the commit before the
last, which removed an unused port). Coverage takes about 14 minutes of the
six-core run and the proofs about 6.

## Measured results

Every figure below was measured in this repository by the make target named
beside it. Targets are the figures of the requirements.

| measure | target | measured | make target |
|---|---|---|---|
| Frame latency, 6 sensors x 4,096 detections, 3-D, budget 256, read latency 64, first descriptor read to interrupt | 150,000 cycles | 127,419 cycles | `make test` (`top_latency`) |
| Top-level frames bit-identical with the reference model | all | 141 top-level and 73 unit tests of the ci group in the simulator and in Verilator, and the 42 tests of the long group in the simulator | `make test`, `make test-long` |
| Seed determinism under three bus timings | bit-identical | bit-identical | `make test` (`top_determinism`) |
| Ego speed error of 0.05 m/s or less, 500 scenes, 0.05 m/s noise, 40% movers | 99% of scenes | 100% (RTL, p99 error 0.0084 m/s), RTL identical to the model in all 500 | `make robustness` |
| Labels correct within 1 sigma or beyond 4 sigma of the stationary curve, same scenes | 98% | 100% of 373,940 (RTL) | `make robustness` |
| Refined sensor velocity against float64 least squares over the same inliers and weights, 500 scenes, 60 degrees of azimuth span or more (worst / 99th percentile) | 2 mm/s | vx 0.33 / 0.29, vy 0.35 / 0.29, vz 0.93 / 0.85 mm/s (RTL) | `make accuracy` |
| Fused twist against a float64 joint solve, same scenes (worst / 99th percentile) | 2 mm/s, 0.01 deg/s | vx 0.50 / 0.49, vy 0.57 / 0.49, vz 1.29 / 1.14 mm/s, yaw rate 0.005 / 0.002 deg/s (RTL) | `make accuracy` |
| Vehicle-frame cosines against float64 trigonometry | 4 LSB (test bound) | 1.34 LSB of Q1.17 worst case | `make test-long` (`dcu_exhaustive_seed3`) |
| Clock at the ASAP7 slow corner | 360 MHz (2,780 ps), about 10% worst slack before repair | met by 77 ps on the synthesis layout estimate; worst slack -145 ps before repair, total negative slack -20.2 ns | `make synth` |
| Cells and area | | 1,191,441 cells (182,618 registers), 223,350 µm² | `make synth` |
| Planted faults | 30, at most 2 waived | 37 rows; the 31 rows of the units in CI: 27 killed, 2 proved equivalent (M020, M037), 2 waived (M016, M021); the refiner and LDL engine rows, run by id: 4 killed, M033 and M038 not killed | `make mutants`, `make mutant-proofs` |
| Line and branch coverage of the ci group | 90% | 98.3% of lines, 98.9% of branches, 65 of 65 cover points | `make coverage` |
| Formal proofs | | 7 jobs proved (FIFO and store unbounded; DMA read and write, sampler, labeler and controller bounded, depths in the verification plan) | `make formal` |

The five worst path groups of `make synth` before repair, at the slow corner:

| path group | worst slack |
|---|---|
| scorer residual lane, direction times hypothesis velocity (stage 1) | -145 ps |
| refiner lane, low part of the right-hand term times the weight | -144 ps |
| fusion monitor average, shift by `ALPHA_SHIFT` | -117 ps |
| solver front residual lane (stage 1) | -108 ps |
| labeler residual lane (stage 1) | -104 ps |

## Known issues

- Timing: the aim of about 10% of the period as worst slack before repair is
  missed. After two rounds of fixes (18x18 splitting of the residual, weight
  and Cramer products, then one operand register per multiplier on the worst
  paths) the worst slack before repair is -145 ps and the clock is met by
  77 ps only on the synthesis layout estimate (`make synth`). No full-size
  layout has been run (`make pnr`), and no netlist has been simulated or proved
  equal to the RTL.
- The mount-yaw monitor compares each radar with the twist of the others, so a
  misaligned radar also shifts the others' predictions. With four radars (one
  front radar 1 degree off, a rear radar and two side radars) the rear radar's
  average reaches about 70% of the front's and would be flagged at a
  threshold just below the front's error. Two radars with a valid prior are
  separated fully, because the prior twist stands in for the open direction.
- A refinement whose inliers lie within about 2 degrees of one azimuth near the
  x axis can pass the vy pivot on rounding noise and give a large, finite vy
  correction. The sensor carries `DEGENERATE` for its azimuth span and its
  covariance shows the weak direction.
- The accuracy figures of vz rest on the 3-D scenes of the 500 (86 refined
  sensors, 23 fused twists), and fused vz keeps the smallest margin (1.29 of
  2 mm/s).
- The formal proofs of the DMA, sampler, labeler and controller are bounded.
  The DMA write proof (depth 18) does not reach a full 16-beat burst, so WLAST
  on a full burst is checked only in simulation.
- Two planted faults (M016, M021) are waived. Both change the reset value of
  a register that is rewritten before use; their bounded proofs hold, the
  unbounded ones did not close.
- The planted faults M033 (a default operand of the refiner's adder when no
  add is issued) and M038 (one more LDL register cleared at start) survive.
  Both are argued equivalent (the operand is multiplied by an exact zero, and
  the cleared register is always written before it is read) but neither is
  proved, and both waivers are taken, so the refiner's and the LDL engine's
  rows are not yet part of `make mutants`.
- The scenes of `top_supply_empty_batch` and `top_ref_low_consensus` reach
  their cover points with seeds chosen for the present model. A change of the
  scene generator or the arithmetic can move them off the points, which only
  the cover-point report of `make coverage` would show.
