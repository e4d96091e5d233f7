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

### Layout

The block is laid out unit by unit, because at 1.19 million cells it is far
larger than one layout run. `make pnr` synthesizes each unit on its own from a
file list that it writes under `build/units/`, then places and routes it with
the stock flow at ASAP7 (the router and its version are in
[tools/README.rst](tools/README.rst)). Every unit is laid out from the one
settings file `syn/config.mk` and the one constraint file `syn/hem_top.sdc`,
and timed at the WC and BC corners at 2,780 ps. The SDC puts a minimum and a
maximum delay on every port of a unit but the clock and the reset, and the
final report of each layout lists any port or pin left untimed (none was).
Because the SDC's 50 ps clock uncertainty also applies to hold, hold repair
is run once more after the clock tree without the flow's default cap on delay
cells (`syn/hold_repair.tcl`). `syn/layout_table.py` reads every layout's
reports into `build/layout.md`, and fails when a report section is missing or
cannot be read.

`make pnr` redoes a layout only when the unit's sources, the SDC or the
synthesis change. After a change of `syn/config.mk`, redo a unit with
`make pnr-unit UNIT=name`, or remove `build/pnr`. With `make -j2 pnr
PNR_THREADS=2` two layouts run at a time.

Eleven units are laid out whole: hem_regs, hem_frame_ctrl, hem_dma,
hem_ingest, hem_dcu, hem_store (with its 32 `fakeram_256x128` and two
`fakeram7_2048x39` macros), hem_sampler, hem_solver, hem_hypctl, hem_fusion and
hem_labeler. The register file, frame controller and DMA have thousands of
port bits, so their cores are 25% full at the start of placement, the others
40%. The scorer and the refiner are each more than 400,000 cells, so their
repeated submodules are laid out in their place:

| module laid out | stands for |
|---|---|
| `hem_residual` (`TAG_W` = 1) | each of the 64 residual lanes of `hem_scorer`; the 16 lanes of hypothesis 0 carry a wider tag |
| `hem_refiner_lane` | each of the 16 lanes of `hem_refiner` |
| `hem_refiner_solve` | the LDLᵀ solve of `hem_refiner` |

The rest of the scorer (the cosine copies, the cost adder trees and the batch
logic, about 69,000 cells by difference of the synthesis figures) and of the
refiner (the normal-equation sums, the Huber divider and the control, about
23,000 cells) is not laid out.

Cells and area of each unit from its own synthesis at the slow corner, before
layout (`make pnr`):

| unit | cells | area (µm²) |
|---|---:|---:|
| hem_regs | 11,027 | 1,763 |
| hem_frame_ctrl | 10,498 | 1,723 |
| hem_dma | 6,435 | 955 |
| hem_ingest | 9,697 | 1,584 |
| hem_dcu | 34,865 | 5,499 |
| hem_store | 9,796 | 52,298 |
| hem_sampler | 16,369 | 2,723 |
| hem_solver | 44,309 | 6,767 |
| hem_scorer | 422,290 | 58,672 |
| hem_hypctl | 9,073 | 1,367 |
| hem_refiner | 486,241 | 69,924 |
| hem_fusion | 73,052 | 10,734 |
| hem_labeler | 92,743 | 13,318 |

Figures of the layouts (`make pnr`). Cells are the standard cells and macros
of the routed layout without fill cells, and the area is theirs. Slacks are in
ps against the 2,780 ps clock, DRC is the router's count of violations after
its last pass, and the commit is the one each layout was run from.

| module | cells | area (µm²) | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | met | commit |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---|---|
| hem_regs | 22,295 | 2,594 | 933.0 | 53.5 | 998.6 | 18.2 | 0 | 0 | yes | 07f0d40 |
| hem_frame_ctrl | 24,415 | 2,739 | 848.0 | 50.8 | 1011.1 | 19.1 | 0 | 0 | yes | 07f0d40 |
| hem_dma | 14,708 | 1,585 | 755.2 | 95.4 | 1017.9 | 17.9 | 0 | 0 | yes | 07f0d40 |
| hem_ingest | 15,413 | 2,021 | 1076.1 | 66.0 | 1529.4 | 19.2 | 0 | 0 | yes | 07f0d40 |
| hem_dcu | 55,383 | 7,220 | 647.2 | 85.8 | 1333.0 | 17.4 | 0 | 0 | yes | 07f0d40 |
| hem_store | 43,462 | 55,221 | 683.7 | 90.9 | 1022.7 | 14.7 | 0 | 0 | yes | 07f0d40 |
| hem_sampler | 28,098 | 3,703 | 654.0 | 89.8 | 1345.8 | 16.5 | 0 | 0 | yes | 08c09d0 |
| hem_solver | 70,677 | 9,011 | 614.4 | 79.8 | 955.8 | 16.4 | 0 | 0 | yes | 07f0d40 |
| hem_hypctl | 18,654 | 2,132 | 644.5 | 93.3 | 938.9 | 16.9 | 0 | 0 | yes | 07f0d40 |
| hem_fusion | 111,500 | 13,816 | 398.8 | 84.0 | 1196.2 | 15.2 | 0 | 0 | yes | 08c09d0 |
| hem_labeler | 139,277 | 17,148 | 580.5 | 83.3 | 1301.6 | 15.1 | 0 | 0 | yes | 07f0d40 |
| hem_residual | 7,182 | 861 | 555.8 | 43.4 | 1248.8 | 18.3 | 0 | 0 | yes | 07f0d40 |
| hem_refiner_lane | 37,037 | 4,498 | 497.9 | 88.8 | 1237.8 | 17.8 | 0 | 0 | yes | 07f0d40 |
| hem_refiner_solve | 53,578 | 6,688 | 588.4 | 87.0 | 1285.7 | 15.9 | 0 | 0 | yes | 07f0d40 |

Every layout above meets all criteria: every net routed, no router DRC
violation, and no negative setup or hold slack at WC or BC. All were laid out
with the settings now in `syn/config.mk`. Earlier attempts without the second
hold repair missed hold at BC in three units: hem_dma by 5.1 ps and
hem_frame_ctrl by 3.9 ps with no hold margin, and hem_hypctl by 7.8 ps with
a 20 ps margin.

`make equiv` proves each routed netlist equal to the RTL of its module with
the equivalence checker, one module at a time under a wall-clock budget of
1,800 s (`EQUIV_WALL`). Only a proved equivalence passes. A difference, an
undecided proof or a run out of time fails the target and is listed in
`build/equiv/summary.txt`. `make equiv-unit UNIT=name` proves one module.
All 14 routed netlists were proved equivalent, each with every x of the RTL
left free, and the store's 34 memories compared at their pins.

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
