# Hronov-EME

Hronov-EME is a six-radar ego-motion estimator for the central radar processor
of an automated car. For every frame it reads up to 4,096 detections per radar
over a 128-bit AXI4 master, turns each detection into vehicle-frame direction
cosines, fits each radar's velocity with LFSR-sampled RANSAC, refines the fit by
reweighted least squares, labels every detection as stationary, moving,
ambiguous or gated, and fuses the radar fits into the vehicle twist with its
covariance. It writes the labels and an ego record back to memory, keeps a
mount-yaw monitor per radar, and raises a level interrupt at the end of each
frame. A twist Kalman filter beside the frame pipeline fuses an IMU stream
with every frame's twist, writes a filter record per frame and streams the
filtered twist per IMU sample. After every frame it can also estimate each
radar's mount error in yaw, pitch and roll while the car drives, and correct
the mount angles of the next frames with it. In 3-D frames it can also fit the
road plane seen by each radar's stationary near returns, mark road returns in
the labels, average each radar's mount height above the road, and give the
calibration each radar's pitch and roll against the other radars. Software
configures it over APB4. The block is written in Verilog-2005 for ASAP7 at
360 MHz.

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

   IMU stream (s_imu_*)   +--------------------------+  filter record to hem_dma
   ---------------------->| hem_kf                   |-------------------------->
   fusion information --->| sample ring, queue,      |  output stream (m_kf_*)
                          | sequencer, float engine  |-------------------------->
                          +--------------------------+

   refined fits,          +--------------------------+  calibration record to hem_dma
   fusion references ---->| hem_cal                  |-------------------------->
   DCU geometry           | per-radar estimate and   |  corrections to hem_dcu
                          | correction, float engine |-------------------------->
                          +------------^-------------+
                                       | plane and fused jobs, ground rows
                          +------------+-------------+  ground record to hem_dma
   store half in GROUND ->| hem_ground               |-------------------------->
   labeling velocity ---->| 2 passes x 4 entries,    |  plane and band to
                          | seeds, heights, road     |  hem_labeler (GROUND bit)
                          +--------------------------+-------------------------->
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
  gates, SNR weights, a compaction index and trimmed-histogram angular spans,
  each the smaller of two grids half a bin apart, so a narrow spread about a
  bin edge still reads as flat.
- Pipelined 22-iteration CORDIC and mount rotation giving Q1.17 vehicle-frame
  cosines within 1.4 LSB of float64, with mount matrices recomputed at every
  START.
- Ping-pong detection store of two halves of 16 `fakeram_256x128` banks and a
  `fakeram7_2048x39` compaction RAM each, with ownership states, a 16-wide
  fit scan port, a random-read port and a compaction port, and a 16-wide
  refine scan port of its own, so that the refinement of one radar runs
  beside the fit of the next.
- Sampler with three Galois LFSRs, 16-step leap-forward, mask-and-reject,
  duplicate rejection, a set cap and an angular-spread check.
- Minimal solver with exact 2x2 and 3x3 Cramer quotients, a conditioning test,
  the prior hypothesis, the envelope tag, prior-based unfolding and trial-speed
  alias expansion.
- Consensus scorer of 16 lanes times 4 hypotheses with wrapped residuals and an
  SNR-weighted truncated-quadratic cost.
- Hypothesis controller with budget, early stop from a generated table, the
  transaction-level batch rule, two best trackers, the prior rules and the
  prior's confirmation for the vote of fusion, in a fit side and a back side
  (refinement, results and labels) that work on the two store halves at
  once.
- Least-squares refiner: three passes of 16 detections per cycle (SNR-weighted,
  then two Huber passes), 48- and 50-bit carry-select normal-equation
  accumulators, an LDLᵀ solve with pivot thresholding against the pivot's
  diagonal and against the trace, fallback to the prior or the fit's own
  value, the residual variance with its floor, the information matrix and
  vector (a held horizontal state keeps the information projected onto the
  measured directions), and the covariance.
- Twist fusion of vx, vy and yaw rate (plus vz and pitch rate in 3-D) from the
  sensors' information and lever arms, with dropout, a vote that leaves out
  the radars that reject a prior which other radars confirm (a confirming
  radar counts twice), fallback to the prior twist, a hold without a prior of
  the states that take a share of a failed yaw rate's information, the
  15-word covariance and a mount-yaw monitor per radar. The monitor
  compares each radar with a twist solved without it, without the radar whose
  removal best explains the others, and without radars already flagged, so a
  misaligned radar does not leak into the others' read-outs.
- Labeler at 16 detections per cycle against the refined velocity, with
  unfolding index and ground-relative radial velocity.
- Relabel passes: each radar of the relabel set is read again from the last
  refinement on and labeled again against the velocity that the twist
  predicts for it, with its ground passes in a ground frame. The set holds
  the radars that the vote leaves out, so a truck that wins its fit is
  labeled moving there, and the low-consensus radars that were labeled
  against the prior, so their static world is judged against the twist. A
  radar whose own velocity is the prediction turned by up to about 10
  degrees, as a mount a few degrees off in yaw gives it, is labeled again
  against its own velocity.
- Twist filter (`hem_kf`): an AXI4-Stream IMU input with time checks
  (backward and repeated samples dropped, time-base reset beyond the gap
  limit), a 512-sample ring on two `fakeram_256x128`, a two-entry measurement
  queue, a 10-state filter (velocity, roll and pitch, accelerometer and gyro
  biases) with Euler prediction, rotated gravity and a drift-free fixed-point
  velocity sum, delayed radar updates at each frame's frame time along the
  directions that fusion observed, a vz pseudo-measurement, a gate with
  re-initialization, timeout extrapolation, a 4-beat filter record per frame
  after its ego record, and an AXI4-Stream output of the filtered twist per
  sample. The filter never holds up the frame, and it is disabled after reset.
- Mount autocalibration (`hem_cal`): after every frame with `CAL_EN`, each
  usable radar's fitted velocity is compared with the monitor's reference (a
  twist solved without it and without the suspect, or the prior), and a
  per-radar yaw, pitch and roll estimate in information form with forgetting
  is updated by a ridge solve anchored at the correction, on one float engine
  with a generated program and one `hem_ldl` (relative pivot test off) in
  under 4,000 cycles for six radars. An axis counts as observed only when the
  data decide its estimate. A correction per radar follows the estimate on
  observed axes by at most `STEP` within `LIMIT` and is added to the mount
  angles at the next START. An angle gate, a lateral-acceleration limit on
  prior references, clears by a mount register change or a clear bit, a
  one-beat-per-radar calibration record after the ego record, a `CAL_DONE`
  interrupt and read-outs and counters per radar complete it. The step runs
  beside the ego record, and a START that arrives during it waits only for
  its mount matrices. Calibration is disabled after reset, and while it is
  disabled it changes no other output.
- Ground plane and vertical mount (`hem_ground`): in 3-D frames with
  `GND_EN`, each radar fitted in 3-D takes its store half into a GROUND state
  after its refinement, and two passes at four entries per cycle collect the
  stationary returns inside a range window of up to 64 m whose height lies
  within a gate (an angle times range with a floor) of a reference plane: the
  radar's last valid plane, or the nominal plane from `MOUNT_Z` and
  `GROUND_Z`. Huber-weighted sums in 48-bit split accumulators go to the
  calibration's float engine, which solves each pass's plane (height and two
  slopes) with the pivot test and the variance floor. After the last sensor a
  fused job judges each plane against the others (suspects), forms each
  radar's reference slopes from at least two other radars, and gives the road
  plane under the vehicle with its covariance. Per-radar height averages,
  a frame gate against the road plane's running mean, a `GROUND` label bit
  (bit 2) for stationary returns within a band of their radar's plane, a
  ground record before the ego record, and read-outs and counters complete
  it. With calibration on, a radar's pitch and roll against the other radars
  enter its calibration update as ground rows with their own gate, also at
  standstill. Ground is disabled after reset, and while it is disabled (or in
  2-D) it changes no other output.

The LDLᵀ solves of the refiner and fusion, and every step of the twist
filter, of the calibration and of the ground jobs, run in a 41-bit
floating-point format with exactly defined rounding, so the reference model
matches them bit for bit. The filter and the calibration run their generated
programs on two instances of one float program engine (`hem_float_engine`,
with `hem_float_scoreboard` and `hem_float_regfile`), and `hem_kf_engine` and
`hem_cal_engine` hold only each job's program table, flags, fixed-point
sources and results. Mode (2-D or 3-D), sensor count, unfolding, early stop and budget are
register settings of the one build. The interface is specified in
[doc/interface.rst](doc/interface.rst) and the arithmetic in
[doc/microarchitecture.rst](doc/microarchitecture.rst). Software sees the
block through [sw/hem_regs.h](sw/hem_regs.h).

## Building and testing

CI runs the command below, through `.ci/run`, which also installs the packages
the tests use. The Python packages (numpy and scipy) go into a virtual
environment, `build/venv`, which `make venv` creates from the first `python3`
on PATH with that interpreter's own packages visible. Every make target and
script then runs under `build/venv/bin/python3`, so a distribution's
interpreter that refuses `pip install` works as well as a private one.

```
make lint elab mutants mutant-proofs test coverage formal
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint/` |
| `make test` | reference-model self-tests beside the short calibration and ground drives (`make cal-accuracy-short`, `make ground-accuracy-short`), then every unit and top-level test of the ci group |
| `make elab` | synthesis lint of `hem_top`: no latch, loop, undriven or multiply driven net, and no read whose index can pass the end of its vector |
| `make mutants` | planted faults (deliberate test bugs, applied to copies) against their tests |
| `make mutant-proofs` | equivalence proofs of the planted faults that no test can catch |
| `make coverage` | ci group in Verilator: line and branch figures, the verification plan's cover points, and the filter program's executed instructions per job |
| `make formal` | SymbiYosys proofs of `dv/formal/` |
| `make test-long` | long tests (random scenes, frame sequences, exhaustive DCU sweep) |
| `make robustness`, `make accuracy` | generated scenes through the RTL against the requirement figures (outside CI) |
| `make kf-accuracy` | generated drives through the twist filter's RTL against a float64 filter and the truth (outside CI) |
| `make cal-accuracy` | 18 generated radar drives with mount errors through the frame model and its calibration step, beside a float64 step, against the calibration targets (outside CI; four of them run in `make test`) |
| `make ground-accuracy` | generated road drives with four and six radars through the bit-accurate ground model, beside a float64 plane fit, against the ground-plane targets (outside CI; a short form runs in `make test`) |
| `make synth` | synthesis of the whole block at the ASAP7 slow corner (outside CI) |
| `make netlist-sim` | the netlist of `make synth` from unknown and random start states through reset, then one frame, two calibration frames and two filter frames beside an IMU stream against the model (outside CI) |
| `make pnr`, `make equiv` | layout of every unit, its report table, and equivalence of every routed netlist with its RTL (outside CI) |
| `make equiv-rtl` | equivalence of the RTL of `hem_kf`, `hem_cal`, `hem_regs` and `hem_fusion` with the synthesis of the same units at another revision (`BASE`, release 1.2 by default) (outside CI) |

Tests are listed in `dv/tests/lists/`. `SIM=verilator make test` runs the same
tests in Verilator. The tools behind each step, their versions and how to swap
one are in [tools/README.rst](tools/README.rst).

The coverage build compiles the generated model's per-cycle code at -O1 and
its one-time code at -O0 (`COVERAGE_MAKEFLAGS` in `dv/run_tests.py`), and each
Verilator build reuses the runtime objects of an earlier build with the same
compile commands. Against -O0 throughout, the filter unit tests run about seven
times faster and the top-level tests about three times, and the coverage data
of 28 tests of 11 testbenches were identical point for point and count for
count.

Sixteen tests run in `make test-long` only, because a shorter ci test keeps
their case: `kf_basic_2d` and `kf_basic_3d` (every other 2-D scene and
`kf_vz_held_3d` run the same drives), `kf_ring_full` (repeated by
`kf_cycles`), `top_kf_catchup_tready` (repeated by
`top_kf_timeout_during_catchup`), `top_kf_determinism_axi` and
`top_kf_determinism_imu` (replaced by `top_kf_determinism_short`),
`top_kf_ring_near_full_timing` (replaced by `top_kf_ring_near_full`),
`top_kf_settings_change_timing` (repeated by `kf_settings_change`), and the
eight half-degree mount-monitor tests (`fus_mon4_*_half_deg`,
`fus_mon6_*_half_deg`), whose one-degree test of the same layout, turned
radar, yaw rate and prior runs the same checks with the error and
`MONITOR_THR` doubled. In the coverage build the eight monitor tests reach no
line, branch or cover point that the ci group misses. The long group also
holds four 30 s ground drives and a six-radar ground determinism run
(`dv/tests/lists/ground_long.list`), and the ten sweeps of the relabel passes
and the dependence hold (240 truck, 200 curve and 240 turned-mount scenes,
one frame each, `dv/tests/lists/relabel.list`), 80 tests in all.

The test runner starts the longest tests first, from `dv/tests/durations.txt`
or the last run's times. In Verilator a worker passes over a test whose build
another worker is making, and in the simulator each worker keeps the
testbenches it has compiled for its later tests (see tools/README.rst). On
two cores the 58 ci tests of `top.list` take 60 s with the kept testbenches
and 143 s without them. The logs of all 334 tests of the coverage build were
byte-identical with and without the kept images, apart from the command line.

`.ci/run` was run once on this tree, in a fresh clone of commit c566b6b with
an empty HOME and only the system directories on PATH, so that the
distribution's `/usr/bin/python3` (3.13) ran everything, on all eight cores of
the machine. Every target passed in 39 minutes (2,366 s) for the make
targets: lint, elab, mutants (63 passed, 8 no-build), mutant-proofs (11
jobs), model-test with the short calibration and ground drives, test (441
tests, 439 passed and the 2 listed known failures, in 8 minutes), coverage
(425 tests in 21 minutes, 97.6% of lines, 98.4% of branches, 165 of 165
cover points, the filter program at 100% in every job and the calibration
step at 100%) and formal (13 jobs). The commits after c566b6b change
documents, and one model self-test that the two-core run below includes. `make test-long` passed all 80 tests of the long group on this
RTL in 6 minutes on four of the eight cores. A second `.ci/run` of a fresh
clone of commit f9df36a (the same RTL and tests, with one model self-test
refactored) on two cores (`taskset -c 6,7`) passed every target in 103
minutes (6,189 s), above the 95 minutes that a two-core run may take (see
the known issues).

## Release status

This tree is release 1.2 with the ground plane and vertical mount added, the
filter and the calibration on one shared float engine, and these rules of
the frame path: the prior vote of fusion, two span grids, the refiner's trace
floor with the projected information of a held state, the relabel passes
with their relabel set, the refinement beside the next fit and the hold of
the states that depend on a failed yaw rate. It is not a new
release, because the ground feature has not been signed off (see the known
issues).

The prior vote, the span grids and the trace floor each have directed tests
in the ci group (listed in the verification plan), and so do two rules of
the registers: `STATUS` shows a START's outcome from the access after the
`CTRL` write on, and `CAL_REJECTS` counts a rejection of the velocity rows
beside an update by ground rows. Every unit layout times the release of the
synchronized reset for recovery and removal, and every routed netlist is
proved equal to the RTL of this tree (see Layout).

The relabel passes, the relabel set and the dependence hold have the 49
top-level tests of `dv/tests/lists/relabel.list` (39 in the ci group, ten
generated sweeps in the long group) beside unit tests of the changed units,
and `top_narrow_corner_curve_vy` passes with the hold. One of them is a
listed known failure, `top_relabel_crossing_turned`: a mover that the
relabel set takes for a turned mount, a limit that the specification states
(see the known issues). Every frame of the latency tests, five relabel passes
in a ground frame with fits near the draw cap included, ends within the
requirement's 150,000 cycles. The three units whose sources the refinement
beside the next fit and the relabel set change (hem_store, hem_hypctl and
hem_fusion) were laid out again with every criterion met, and their routed
netlists are proved equal to their RTL (see Layout).

`make robustness` and `make accuracy` were run on the RTL of this tree, and
the RTL gave the model's read-outs and twist in every scene. In some 3-D
scenes of `make accuracy` without a prior the dependence test holds vy or vz,
and those held states are left out of the comparison with float64, as the
states held by a failed pivot are.

The ground plane runs at the top level, and every ground test of the ci and
long groups matches the reference model bit for bit, labels with the
`GROUND` bit, ground and ego records, burst order and read-outs included.
With ground disabled, or in 2-D frames, every test without ground passes
against the reference model, and the calibration step of a frame without
ground rows takes 3,499 cycles. `make ground-accuracy` meets every ground
target on the bit-accurate model except the plane accuracy against float64
in one drive whose road returns lie in a sector of +-2 degrees. The shared engine
gives the filter and the calibration the same records and cycle counts as
the two engines of release 1.2 in every test, but its equivalence with the
release 1.2 RTL is not proved (see the known issues).

Release 1.0 ran every feature of the requirements at the top level. Release
1.1 added the twist filter, and release 1.2 (commit 6477bbe) mount
autocalibration. Each release passed its ci group against the reference
model bit for bit, met every criterion in the layouts of the units it
changed with every routed netlist proved equal to its RTL, and ran its
synthesized block from reset through a frame against the model.

## Measured results

Targets are the figures of the requirements.

| measure | target | measured | make target |
|---|---|---|---|
| Frame latency, 6 sensors x 4,096 detections, 3-D, budget 256, read latency 64, first descriptor read to interrupt | 150,000 cycles | 125,012 cycles, 125,014 with the twist filter enabled and an IMU stream running, 125,016 at most with calibration and correction on, and 125,016 at most with the ground plane, its record, calibration and correction on. With radars labeled again in relabel passes: 132,216 for three, 136,528 for four, 140,503 to 140,932 for five, 133,913 at most for three in a ground frame, 144,405 to 144,827 for five in a ground frame, and 145,490 and 149,369 for five with fits near the draw cap (about 3,000 random reads a fit), without and with the ground plane | `make test` (`top_latency`, `top_kf_latency`, `top_cal_latency`, `top_gnd_latency`, `top_relabel_latency`, `top_relabel_latency_odd`, `top_relabel_latency_five`, `top_relabel_latency_prior_movers`, `top_relabel_latency_low_cons`, `top_relabel_latency_draws` and their `top_relabel_gnd_latency_*` forms) |
| Top-level frames, filter records and calibration records bit-identical with the reference model | all | 441 tests of the ci group in the simulator (439 and the 2 listed known failures), and all of them but the `+no_coverage` tests also in Verilator (coverage build); the long group (80 tests) as given in the CI section above | `make test`, `make test-long` |
| Seed determinism under three bus timings | bit-identical | bit-identical | `make test` (`top_determinism`) |
| Ego speed error of 0.05 m/s or less, 500 scenes, 0.05 m/s noise, 40% movers | 99% of scenes | 100% (RTL, p99 error 0.0084 m/s), RTL identical to the model in all 500 | `make robustness` |
| Labels correct within 1 sigma or beyond 4 sigma of the stationary curve, same scenes | 98% | 100% of 373,940 (RTL) | `make robustness` |
| Refined sensor velocity against float64 least squares over the same inliers and weights, 500 scenes plus 500 in 3-D mode, 60 degrees of azimuth span or more (worst / 99th percentile, fits) | 2 mm/s | vx 0.33 / 0.28, vy 0.35 / 0.28 (5,642 fits), vz 0.47 / 0.36 mm/s (2,915 fits) (RTL) | `make accuracy` |
| Fused twist against a float64 joint solve, same scenes (worst / 99th percentile, fits) | 2 mm/s, 0.01 deg/s | vx 0.65 / 0.49, vy 0.52 / 0.48 mm/s (987 fits), vz 1.68 / 0.79 mm/s (507 fits), yaw rate 0.003 / 0.001 deg/s (977 fits) (RTL). In 19 of the 1,000 scenes the dependence test holds vy or vz (12 vy, 16 vz), which are not compared | `make accuracy` |
| Vehicle-frame cosines against float64 trigonometry | 4 LSB (test bound) | 1.34 LSB of Q1.17 worst case | `make test-long` (`dcu_exhaustive_seed3`) |
| Clock at the ASAP7 slow corner | 360 MHz (2,780 ps), no negative slack | +341.8 ps worst slack before repair, total negative slack 0 (with calibration, the ground plane and the relabel passes) | `make synth` |
| Cells and area | | 1,758,750 cells (278,993 registers), 310,713 µm² (with calibration, the ground plane and the relabel passes) | `make synth` |
| Layout of every unit at WC and BC, 2,780 ps | every net routed, no DRC violation, no negative setup or hold slack | met by all 19 layouts (table below), with recovery and removal checked at every reset pin, each from module sources equal to this tree's (see Layout) | `make pnr` (each layout by `make pnr-unit`) |
| Routed netlists equal to their RTL | all | 19 of 19 proved, three against this tree's RTL and sixteen against the RTL of commits with the same module sources (see Layout) | `make equiv` (each netlist by `make equiv-unit`) |
| Synthesized netlist from unknown and random start states | every control and stream output known and low in reset, one frame matching the model | 8 of 8 runs passed on the netlist of `make synth` above (the block with calibration and the ground plane, ground disabled in every run): reset from unknown, three random and one two-state start, one frame, two calibration frames with correction and records on (the first step's correction applied at the second START), and two filter frames beside 40 IMU samples, each matching the model | `make netlist-sim` |
| Planted faults | 30, at most 2 waived | 71 rows in 21 units, each elaborated in synthesis first: 52 killed, 9 proved equivalent (M020, M037, M068 by eqy; M038, M054, M064, M065, M081 by SymbiYosys miters; M073 by a SymbiYosys property proof of the product RTL), 2 waived (M016, M021), 8 do not build and are no kill (M005, M023, M040, M041, M043, M044, M072, M086). All rows were run together on this tree's RTL (`.ci/run`). Every row of the shared float engine (M069 to M074) and of `hem_ground` (M081 to M090, of which M084 has left the table) is killed, proved or does not build | `make mutants`, `make mutant-proofs` |
| Line and branch coverage of the ci group | 90% | 97.6% of lines (9,229 of 9,459), 98.4% of branches (5,953 of 6,048), 165 of 165 cover points, from the 423 tests of the coverage build that gave data (the ci group less its `+no_coverage` tests and the two listed known failures), with the generated program tables of the filter, the calibration step and the ground jobs left out of the line figures and the first two measured by instruction instead (rows below). The ground jobs' instructions are not measured | `make coverage` |
| Formal proofs | | 13 jobs proved: FIFO, store, DMA write (with a calibration record offered freely), read side (calibration corrections tied off), hypothesis controller and frame controller (with the calibration step's busy free and the ground record's response) unbounded, the store with the GROUND state by abc pdr; DMA read, labeler and sampler bounded (depths 30, 24 and 26); filter ring, replay order and anchor hold at a ring of 4 and a queue of 2 with the engine free, bounded at 26 cycles from reset (`hem_kf_ring`); calibration correction rules at a START and at the end of a step (`hem_cal_corr`), the exact correction after a step (`hem_cal_value`), and no mount-matrix start while a calibration step runs or can start, frame controller with `hem_cal` (`hem_cal_start`), all three unbounded (k-induction of length 2) at six sensors with the calibration engine replaced by a free model | `make formal` |


The synthesis builds the netlist for 80% of the period (`SYNTH_AIM` in
`tools/tools.mk`) and reports every slack against the SDC's 2,780 ps, because
at the full period the synthesis trades all the slack of its own layout
estimate for area. The five worst path groups of `make synth` before repair,
at the slow corner:

| path group | worst slack |
|---|---|
| ground pass lane 1, residual of stage 8 from the pass's period register | +341.8 ps |
| filter engine multiplier, low partial product (stage 1) | +344.3 ps |
| scorer residual lane 12, hypothesis 2, z direction product (stage 1) | +385.3 ps |
| ground pass lane 0, low product of stage 14 | +393.8 ps |
| labeler ground test, z slope product of lane 3 (first ground stage) | +393.9 ps |

The ground pass lanes and the labeler's `GROUND` test each start a residual
or slope product from a registered operand. Fusion's worst path is at
+468.9 ps, and the hypothesis controller and the store have no endpoint among
the 5,005 that the report lists. The synthesis gives the same netlist for the
same RTL, but its results vary between nearly equal designs (+231.7, +343.3
and +354.4 ps on three commits of release 1.1), so read the figures as a
margin, not as an exact value. The whole-block run took 8.9 minutes of CPU
time on four threads and 10.1 GB, on the RTL of commit b42c017, which equals
this tree's. Run it alone on a machine of 24 GB, because beside other jobs it
can run out of memory.

### Twist filter

The filter's targets come from its specification, and `make kf-accuracy`
measures them on the RTL: it plays generated drives (speed changes, cornering
up to 0.3 g, braking at 0.5 g, a 6% grade, a 1 kHz IMU with white noise and
constant biases, radar frames at 20 Hz with frame times 30 to 100 ms before
START) through the filter's unit testbench and compares the records with the
reference model, a float64 filter of the same equations and the truth.

| measure | target | measured | make target |
|---|---|---|---|
| Filter records against the float64 filter, 60 s drive with a 30 s radar outage (597 records) | 2 mm/s per velocity, 0.01 deg/s per rate | vx 0.488, vy 0.486, vz 0.487 mm/s, yaw rate 0.492, pitch rate 0.493 mdeg/s worst | `make kf-accuracy` |
| RMS error against the truth, six 30 s drives with four corner radars (3,570 updates, no gate rejection), filter and radar twist | filter below the radar twist | vx 12.7 / 23.4 mm/s, vy 11.9 / 39.0 mm/s, yaw rate 0.118 / 0.778 deg/s | `make kf-accuracy` |
| RTL records and counters against the model, same drives | bit-identical | bit-identical in all 7 drives | `make kf-accuracy` |
| Anchor step | under 1,500 cycles | 840 cycles | `make test` (`kf_cycles`) |
| Update with 512 re-propagated samples | under 100,000 cycles | 67,266 cycles | `make test` (`kf_cycles`) |
| Frame latency with the filter enabled and an IMU stream running | 150,000 cycles | 125,014 cycles | `make test` (`top_kf_latency`) |
| Synthesis of `hem_kf` alone at the slow corner | no negative slack | +313.1 ps worst slack before repair, 166,806 cells, 26,772 µm² (RTL of release 1.2; this tree's cells and area are in the Layout section) | `make synth-unit UNIT=hem_kf` |
| Filter program instructions executed, per job (2,698 generated instructions, 2 that no legal sequence runs excluded) | 90% of each job's instructions | 100% in every job (2,696 of 2,696), and every instruction with a condition seen both run and skipped, over the 306 tests of the coverage build that contain the engine and are not listed known failures | `make coverage` |

The `make kf-accuracy` figures were measured on the RTL of release 1.1, in
which the filter had a float engine of its own. `make coverage` also
measures which instructions of the filter engine's generated program the
tests execute. A bound checker counts the executed and skipped instructions
per job in every test with the engine, and `dv/coverage/kf_program_report.py` writes
`build/coverage/kf_program.txt` with the figures per job and per program step.
The target fails when a job executes less than 90% of the instructions it can
reach, or when a test runs an instruction that the exclusion file says no
legal sequence can run (a held vy or yaw rate, which fusion never hands over).

### Mount autocalibration

The calibration's targets come from its specification. `make cal-accuracy`
measures them over generated drives (`dv/model/cal_drive.py`): radar frames at
20 Hz from the vehicle motion of the filter drives (speed changes, cornering up
to 0.3 g, braking, a 6% grade, body roll and pitch), with 48 to 96 detections
per radar and frame, 40% of them moving targets, and 0.05 m/s of Doppler noise.
The detections follow each radar's actual mount while the registers hold the
configured one, and one or two radars per drive are off by up to 3 degrees in
yaw and 1.5 degrees in pitch and roll, the others exactly. The lists are kept
this short so that the bit-accurate frame model runs a 60 s drive of six
radars in about 75 s (53 to 80 ms a frame on an idle core). The frame model
with its calibration step runs each drive in closed loop, and an independent
float64 step (`dv/model/cal_float.py`) runs beside it on the same per-frame
inputs. The 18 drives are 60 s with six to eight turns (six radars with and
without the prior, four radars, 2-D), 20 s straight above 10 m/s, one front
radar with the prior in turns, a corner radar with 1 degree of roll error, 60 s
of lane keeping, and start-up with 3 degrees of yaw error at 10, 25 and 40 m/s.
With four radars or more the drives set `MONITOR_THR` to 27 (0.15 degree), the
setting recommended while calibration runs. `make cal-accuracy-short` runs four
of the drives in about 100 s as part of `make test`. The RTL runs the same
drives at the top level in shorter form (`dv/tests/lists/cal_top.list`, and
`cal_long.list` in `make test-long`), frame by frame against the model. The
`make cal-accuracy` figures below were measured at commit 5573ac0, with the
frame model of release 1.2.

| measure | target | measured | make target |
|---|---|---|---|
| Observed axis of a misaligned radar after 60 s with turns | within 0.1 degree of the true error | 0.036 degree at most (21 observed axes, all yaw) | `make cal-accuracy` |
| Correction of a correctly mounted radar | within 0.05 degree | met in every drive but one: 0.126 and 0.132 degree on two radars of drive `straight`, seed 2 | `make cal-accuracy` |
| Yaw after 20 s straight above 10 m/s | within 0.1 degree | 0.036 degree at most | `make cal-accuracy` |
| An axis marked observed while its estimate is more than 0.3 degree off | never | never (0.166 degree at most) | `make cal-accuracy` |
| Ego speed error of 0.05 m/s or less over the last 30 s, correction on | 99% of frames | met in 5 of 9 drives, 88.5 to 96.7% in the other four | `make cal-accuracy` |
| The same with correction off | (comparison) | 31.3 to 92.8% | `make cal-accuracy` |
| Estimate of the bit-accurate step against the float64 step, per axis | 0.01 degree | 1.0e-5 degree at most, corrections and observed masks identical in every frame | `make cal-accuracy` |
| Start-up with 3 degrees of yaw error (C1 of the plan review) | converges | yaw first observed after 8.4 s at 10 m/s, 0.95 s at 25 m/s, 0.35 s at 40 m/s, each correction ending at 2.999 degrees, no gate rejection | `make cal-accuracy` |
| Step of six radars in 3-D | under 4,000 cycles | 3,499 cycles in the engine, 3,505 from `fus_done` to the end of the step | `make test` (`cal_engine_budget`, `cal_cycles`) |
| Frame latency with calibration and correction on | 150,000 cycles | 125,016 cycles at most | `make test` (`top_cal_latency`) |
| Synthesis of `hem_cal` alone at the slow corner | no negative slack | +365.4 ps worst slack before repair, 91,606 cells, 13,498 µm² (RTL of release 1.2; this tree's cells and area are in the Layout section) | `make synth-unit UNIT=hem_cal` |
| Layout of `hem_cal` at WC and BC, and its routed netlist against its RTL | every net routed, no DRC violation, no negative slack; equal | met (+496.4 ps WC setup, +15.4 ps BC hold, 242,397 cells); proved equal in 239 s | `make pnr-unit UNIT=hem_cal`, `make equiv-unit UNIT=hem_cal` |
| Calibration program instructions executed (2,077 generated instructions, none excluded) | 90% | 100% (2,077 of 2,077), 312 of them also seen skipped by a false condition, over the 282 tests of the coverage build that contain the engine and are not listed known failures | `make coverage` |
| RTL against the model | bit-identical | every calibration test of the ci and long groups: records, read-outs, counters, corrections, labels and ego records of every frame | `make test`, `make test-long` |

Pitch and roll are not marked observed in any of these drives below 40 m/s.
A corner radar's pitch and roll, and any radar's roll, need lateral or
vertical velocity at the radar that ordinary driving does not give, so their
corrections stay where they are (see the known issues).

### Ground plane and vertical mount

The ground plane's targets come from its specification. `make
ground-accuracy` runs generated road drives (150 to 400 road returns per
radar between 5 and 40 m, 0.2 degree elevation noise, 0.05 m/s Doppler noise,
40% movers, curbs, a guardrail and clutter, a loaded body, braking, a ramp,
standstill and a narrow sector of road returns) with four and with six radars
through the bit-accurate ground model, beside a float64 plane fit of the
same candidates and weights and against the scenes' truth. The RTL is not
run by this target. The top-level tests compare it with the same model frame
by frame, so on the frames they run it gives the model's figures. The `make
ground-accuracy` figures below were measured at commit 56ffbc8.

| measure | target | measured | make target |
|---|---|---|---|
| Road plane pitch and roll within 0.1 degree and height within 3 cm of the truth, four radars | 95% of 500 frames | 96.2% of 504 frames (all 19 misses in the narrow-sector drive) | `make ground-accuracy` |
| The same, six radars | 95% of 500 frames | 96.8% of 504 frames (all 16 misses in the narrow-sector drive) | `make ground-accuracy` |
| Planes against float64 of the same candidates and weights | 0.005 degree in slope, 2 mm in height | met by 1,997 of 2,011 planes (four radars) and 2,839 of 3,015 (six); the rest, all in the narrow-sector drive, up to 0.0095 and 0.052 degree | `make ground-accuracy` |
| `GROUND` bit correct for stationary returns in the window within 1 sigma of the road or beyond 4 sigma of the band | 98% | 98.49% of 639,856 (four radars) and of 960,064 (six) | `make ground-accuracy` |
| Pitch and roll errors up to 2 degrees on fewer than half of the radars, after 30 s with correction on | within 0.1 degree | six radars corrected, worst 0.037 degree | `make ground-accuracy` |
| Correctly mounted radars after 30 s | within 0.05 degree | worst 0.027 degree (14 radars) | `make ground-accuracy` |
| Height averages after 30 s | within 2 cm | worst 0.8 cm | `make ground-accuracy` |
| Frame latency with the ground plane, its record, calibration and correction on | 150,000 cycles | 125,016 cycles at most (125,012 without) | `make test` (`top_gnd_latency`) |
| Calibration step of six radars in 3-D with ground rows | under 5,000 cycles | 3,619 cycles (3,499 without ground rows) | `make test` (`cal_engine_ground_budget`, `cal_engine_budget`) |
| Fused job of six planes | under 2,000 cycles | 1,839 cycles at most | `make test` (`cal_engine_ground`) |
| RTL against the model | bit-identical | 28 ci and 4 long top-level ground tests, 11 ground unit tests and 3 calibration engine and unit tests with ground jobs | `make test`, `make test-long` |
| Seed determinism with ground on, three bus timings | bit-identical | bit-identical | `make test` (`top_gnd_g2_determinism`) |

A tilt common to every radar is not observable from the radars' planes, so it
is reported as the road plane's slopes, and a crowned road tilts the left
and right radars' planes apart. The specification states both as
limitations.

### Layout

The block is laid out unit by unit, because at 1.4 million cells it is far
larger than one layout run. `make pnr` synthesizes each unit on its own from a
file list that it writes under `build/units/`, then places and routes it with
the stock flow at ASAP7 (the router and its version are in
[tools/README.rst](tools/README.rst)). Every unit is laid out from the one
settings file `syn/config.mk` and the one constraint file `syn/hem_top.sdc`,
and timed at the WC and BC corners at 2,780 ps. The SDC puts a minimum and a
maximum delay on every port of a unit but the clock. A unit's reset input
(`rst_n`) is driven from the second flop of the reset synchronizer in
`hem_top`, so it gets the same delays as a data input, and its release is
checked for recovery and removal at every set and clear pin at WC and BC.
Synthesis and placement see the reset net before it is buffered, so the SDC
makes it a false path there, and `syn/reset_release.tcl` lifts that at the
start of the clock-tree step, whose repair and every later one then meet
recovery and removal. Only `hem_top` keeps the false path, on the chip reset
into its synchronizer. The final report of each layout lists any port or pin
left untimed. It also counts the set and clear pins that are not tied off,
and of those the pins that have a recovery and a removal check at each
corner, with the worst slack of each kind.
Because the SDC's 50 ps clock uncertainty also applies to hold, hold repair
is run once more after the clock tree without the flow's default cap on delay
cells (`syn/hold_repair.tcl`). `syn/layout_table.py` reads every layout's
reports into `build/layout.md`, and fails when a report section is missing or
cannot be read. It marks a layout as missed when a port is untimed or a set
or clear pin lacks either check.

`make pnr` redoes a layout only when the unit's sources, the include files
they reach, the SDC, the layout's hook scripts or the synthesis change. After a change of `syn/config.mk`, redo a unit with
`make pnr-unit UNIT=name`, or remove `build/pnr`. With `make -j2 pnr
PNR_THREADS=2` two layouts run at a time.

Fourteen units are laid out whole: hem_regs, hem_frame_ctrl, hem_dma,
hem_ingest, hem_dcu, hem_store (with its 32 `fakeram_256x128` and two
`fakeram7_2048x39` macros), hem_sampler, hem_solver, hem_hypctl, hem_fusion,
hem_labeler, hem_kf (with the two `fakeram_256x128` of its sample ring,
which the flow's macro placer places as it does the store's memories),
hem_cal and hem_ground. The register file, frame controller and DMA have thousands of
port bits, so their cores are 25% full at the start of placement, the others
40%. The scorer and the refiner are each more than 400,000 cells, so their
repeated submodules are laid out in their place, and each of the two is laid
out once more with 2 lanes instead of 16:

| module laid out | stands for |
|---|---|
| `hem_residual` (`TAG_W` = 1) | each of the 64 residual lanes of `hem_scorer`; the 16 lanes of hypothesis 0 carry a wider tag |
| `hem_scorer_lanes2` | the rest of `hem_scorer`: batch scan, row context, wrap constants, cosine copies, cost stages, cost trees and accumulators, with the per-lane parts for 2 of the 16 lanes; its 8 residual lanes include the 2 with the wider tag |
| `hem_refiner_lane` | each of the 16 lanes of `hem_refiner` |
| `hem_refiner_solve` | the LDLᵀ solve of `hem_refiner` |
| `hem_refiner_lanes2` | the rest of `hem_refiner`: control, Huber divider and the normal-equation sums, with 2 of its lanes and its solve |

`hem_scorer` and `hem_refiner` take the lane count as the parameter `LANES`
(16 in the product). For the two reduced entries, `make pnr` writes a wrapper
named after the entry that sets `LANES` to 2 (`syn/lane_wrapper.py`, into
`build/units/`), and synthesizes it with the module's own file list. With 2
lanes a row holds 2 entries, so the row address is 3 bits wider. The scorer's
cost trees and the refiner's lane sums keep their 16 inputs and get zero on
the inputs of the missing lanes, and synthesis removes the adders and
registers that carry only those zeros. The first tree level is therefore laid
out at one eighth of its size and each level above it as one register,
while the accumulators, which do not depend on the lane count, are laid out
whole. Set `PNR_REDUCED` to lay out other lane counts. At 16 lanes the
parameter changes nothing: `make synth-unit` gave netlists of `hem_scorer`
and `hem_refiner` byte for byte equal to those of the same sources with the
lane count written as a constant.

Cells and area of each unit from its own synthesis at the slow corner, before
layout (`make pnr`):

| unit | cells | area (µm²) |
|---|---:|---:|
| hem_regs | 24,278 | 3,825 |
| hem_frame_ctrl | 10,579 | 1,734 |
| hem_dma | 7,963 | 1,173 |
| hem_ingest | 18,017 | 2,950 |
| hem_dcu | 37,077 | 5,855 |
| hem_store | 19,069 | 53,828 |
| hem_sampler | 16,369 | 2,723 |
| hem_solver | 44,309 | 6,767 |
| hem_scorer | 422,290 | 58,672 |
| hem_hypctl | 9,754 | 1,483 |
| hem_refiner | 496,321 | 71,359 |
| hem_fusion | 107,266 | 15,841 |
| hem_labeler | 158,520 | 23,122 |
| hem_kf | 162,480 | 26,414 |
| hem_cal | 156,014 | 21,956 |
| hem_ground | 94,435 | 14,641 |

Figures of the layouts (`make pnr`). Cells are the standard cells and macros
of the routed layout without fill cells, and the area is theirs. Slacks are in
ps against the 2,780 ps clock. Reset pins are the set and clear pins that are
not tied off, each with a recovery and a removal check at both corners, and
the four columns after them are the worst slacks of those checks. DRC is the
router's count of violations after its last pass, and the commit is the one
each layout was run from.

| module | cells | area (µm²) | WC setup | WC hold | BC setup | BC hold | reset pins | WC recovery | WC removal | BC recovery | BC removal | DRC | unrouted | met | commit |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---|
| hem_regs | 47,275 | 5,527 | 590.4 | 93.7 | 843.8 | 17.1 | 4,944 | 885.3 | 147.4 | 1422.4 | 53.1 | 0 | 0 | yes | e63c50a |
| hem_frame_ctrl | 24,241 | 2,730 | 766.4 | 67.1 | 1010.9 | 15.6 | 2,964 | 1486.5 | 85.0 | 1706.9 | 34.8 | 0 | 0 | yes | bea0060 |
| hem_dma | 19,128 | 2,023 | 809.5 | 96.4 | 1015.0 | 17.9 | 472 | 1570.5 | 125.4 | 1747.9 | 50.4 | 0 | 0 | yes | e3fdf11 |
| hem_ingest | 27,345 | 3,679 | 992.8 | 90.8 | 1487.6 | 15.0 | 3,726 | 1293.1 | 180.3 | 1615.9 | 74.1 | 0 | 0 | yes | bea0060 |
| hem_dcu | 60,939 | 7,874 | 693.7 | 84.7 | 1338.7 | 15.5 | 113 | 1606.9 | 193.3 | 1781.4 | 78.6 | 0 | 0 | yes | e63c50a |
| hem_store | 65,041 | 57,764 | 401.8 | 89.1 | 892.1 | 16.1 | 39 | 520.7 | 402.0 | 1241.6 | 172.7 | 0 | 0 | yes | abcae16 |
| hem_sampler | 28,029 | 3,698 | 652.8 | 89.3 | 1332.7 | 16.9 | 581 | 1269.2 | 129.2 | 1605.4 | 52.2 | 0 | 0 | yes | e63c50a |
| hem_solver | 70,737 | 9,012 | 611.3 | 83.2 | 956.4 | 14.1 | 1,377 | 1496.5 | 168.5 | 1713.5 | 70.1 | 0 | 0 | yes | e63c50a |
| hem_hypctl | 20,226 | 2,307 | 639.4 | 74.5 | 1007.9 | 16.7 | 970 | 1172.9 | 74.8 | 1557.5 | 32.1 | 0 | 0 | yes | abcae16 |
| hem_fusion | 169,807 | 20,881 | 696.0 | 88.8 | 1335.2 | 14.5 | 4,864 | 874.2 | 211.1 | 1428.0 | 81.4 | 0 | 0 | yes | b42c017 |
| hem_labeler | 234,594 | 29,251 | 523.8 | 82.3 | 1245.1 | 10.4 | 327 | 1144.9 | 269.0 | 1549.6 | 108.5 | 0 | 0 | yes | e63c50a |
| hem_kf | 255,521 | 34,129 | 174.2 | 74.8 | 1108.2 | 14.8 | 4,909 | 1025.1 | 171.7 | 1488.6 | 60.9 | 0 | 0 | yes | 497453c |
| hem_cal | 242,397 | 28,914 | 496.4 | 82.6 | 803.3 | 15.4 | 9,690 | 824.4 | 230.0 | 1402.5 | 92.5 | 0 | 0 | yes | 497453c |
| hem_ground | 170,338 | 21,232 | 221.2 | 57.8 | 852.2 | 11.8 | 4,402 | 1012.5 | 181.2 | 1482.0 | 72.3 | 0 | 0 | yes | 522eb35 |
| hem_residual | 7,489 | 895 | 539.9 | 63.9 | 1246.0 | 16.9 | 15 | 1757.7 | 101.0 | 1836.7 | 47.2 | 0 | 0 | yes | e63c50a |
| hem_refiner_lane | 37,959 | 4,605 | 454.5 | 84.5 | 1223.2 | 13.9 | 32 | 1436.3 | 126.8 | 1683.8 | 54.2 | 0 | 0 | yes | e63c50a |
| hem_refiner_solve | 59,324 | 7,338 | 444.0 | 90.8 | 1216.0 | 15.5 | 392 | 1259.4 | 103.7 | 1601.8 | 35.9 | 0 | 0 | yes | a485363 |
| hem_scorer_lanes2 | 79,987 | 9,817 | 596.9 | 85.8 | 955.6 | 16.6 | 187 | 799.2 | 160.3 | 1383.3 | 63.1 | 0 | 0 | yes | e63c50a |
| hem_refiner_lanes2 | 151,782 | 19,113 | 615.1 | 78.5 | 1344.8 | 14.6 | 1,761 | 902.8 | 242.6 | 1425.2 | 102.4 | 0 | 0 | yes | 497453c |

Every layout was run with `make pnr-unit` on the eight-core machine, two or
three at a time with two threads each (`PNR_THREADS=2`), with the settings and
constraints of this tree. The layouts took 1 to about 15 minutes each,
hem_kf the longest. The rows of hem_store, hem_hypctl and hem_fusion come
from layouts of commits whose sources under `rtl/` equal this tree's. The
rows of hem_frame_ctrl, hem_dma, hem_ingest and hem_ground come from layouts
of the relabel passes and the dependence test, and the other twelve from
earlier layouts. For those sixteen no module source changed between the
layout's commit and this tree, and of the include files they read only
`rtl/include/hem_formats.vh` and `rtl/include/hem_states.vh` differ, by
`TWIST_STATUS` field positions that only `hem_fusion_seq` reads and a half
state that only the store and the hypothesis controller use.

Every layout above meets all criteria: every net routed, no router DRC
violation, no negative setup or hold slack at WC or BC, and a recovery and a
removal check on every set and clear pin with no negative slack. hem_kf has
the least setup margin (+174.2 ps at WC), then hem_ground (+221.2 ps), each
on a path from an input port whose timing the SDC's port budget sets.
Removal is met by hold buffers that the clock-tree hold repair places on the
reset tree.

`make equiv` proves each routed netlist equal to the RTL of its module with
the equivalence checker, one module at a time under a wall-clock budget of
1,800 s (`EQUIV_WALL`). Only a proved equivalence passes. A difference, an
undecided proof or a run out of time fails the target and is listed in
`build/equiv/summary.txt`. `make equiv-unit UNIT=name` proves one module.
The routed netlists of hem_store, hem_hypctl and hem_fusion were proved
equivalent with `make equiv-unit` against this tree's RTL (hem_fusion took
92 s, hem_store 15 s and hem_hypctl 9 s). Those of hem_frame_ctrl, hem_dma,
hem_ingest and hem_ground were proved equivalent against the RTL of commit
72927b4, and the twelve others against the RTL of commit 497453c, whose
module sources are this tree's. Each was proved
by its first proof with every x of the RTL left free, and the memories of the
store and the filter compared at their pins. On two threads under load,
hem_refiner_solve took 290 s, hem_refiner_lanes2 263 s, hem_kf 240 s and
hem_cal 239 s, the others less. The two reduced entries are proved against
the RTL with `LANES` = 2.

## Known issues

- The ground plane feature has not been signed off as a release. The whole
  block synthesizes with it at +341.8 ps (`make synth`), and every unit
  it changed is laid out with every criterion met and proved equal to its
  RTL (`make pnr`, `make equiv`, see Layout), and `make netlist-sim` passes
  on its netlist, but no netlist run has a ground frame, and no formal proof
  covers the ground job against the calibration step or the ego record after
  the ground record's response (the bound checkers assert both in
  simulation). The store ownership proof with the GROUND state is unbounded
  (`make formal`, `hem_store`).
- The ground lanes use 137 multipliers (33 per lane and five for the
  per-frame slopes) against the plan's estimate of about 84, mostly because
  the stationary test reuses the labeler's residual module, which splits the
  20-bit velocity into 18-bit parts.
- The calibration's speed target with ground on (99% of frames within
  0.05 m/s in the last 30 s with correction on, in every calibration drive)
  has not been measured: `make cal-accuracy` runs its drives without ground,
  and `make ground-accuracy` measures the mount angles and heights, not the
  ego speed.
- `.ci/run` exceeds the 95 minutes that a two-core run may take. On two
  cores (`taskset -c 6,7`, a fresh clone of commit f9df36a, empty HOME) it
  passed every target in 103 minutes (6,189 s), of which the test target
  took 22 minutes (441 tests) and the coverage target's 425 tests 66
  minutes. For its first ten minutes a netlist simulation ran on the other
  six cores. In the
  Verilator coverage build the filter and calibration unit and top-level
  tests run three to seven times slower on the shared `hem_float_engine`,
  whose register file holds one register and write process per word, than
  on the filter's own engine of release 1.2 with its five arrays
  (`kf_settings_change` 200 s of Verilator time against 37 s,
  `top_cal_pitched_yaw` 519 s against 193 s), and the ground plane brings
  45 ci tests. In the project simulator the same tests take about 14% longer.
  An array register file, or engine-heavy cases moved to the long group,
  could bring the run under the limit. Neither has been tried.
- No test measures the cycles of a ground pass. The frame latency with
  ground on is measured (`top_gnd_latency`), but the pass's own count
  (4 ceil(A / 16) + 22 cycles by the design) is checked by no test.
- No ground test runs with `UNFOLD` set, so the wrapped stationary test of a
  pass is checked only in the ground unit tests.
- In the ground model, a grade change ahead within the range window tilts the
  planes of the radars that see it. The suspect test marks them, which keeps
  them out of the road plane, so the frame gate (road plane against its
  running mean) passes, and since suspects keep their own ground rows the
  calibration takes the ramp as mount error: a correctly mounted front radar
  reaches 2.2 degrees of pitch estimate in 4 frames with a 6% grade change
  15 m ahead (`make model-test`, `ground_selftest`, check `ramp_rows`).
- The ground planes hold 0.005 degree of slope against a float64 fit of the
  same candidates and weights only where the candidates spread well along
  both axes. With road returns only in a sector of +-2 degrees about the
  boresight, the 2^-7 m coordinates leave up to 0.0095 degree (four radars,
  14 of 2,011 planes beyond the target) and 0.052 degree (six radars, 176 of
  3,015) on the ill-determined slope, and the road plane is outside 0.1
  degree in 19 and 16 of 504 frames, all in that drive (`make
  ground-accuracy`, drive `narrow`). The 95% road-plane target is still met
  over all drives.
- Mount autocalibration misses its speed target in four of the nine drives
  that measure it (`make cal-accuracy`): 96.7, 96.7, 88.5 and 95.5% of frames
  within 0.05 m/s, against 99%. In each, a corner radar has a pitch error
  (-1.11 or 1.43 degrees) that no drive observes, and its vertical error
  reaches vx through the fused pitch rate and the mount heights. With
  correction off the same drives give 31.3 to 92.8%. Neither the
  observed-variance threshold nor the ridge changes this, because the error
  is in an axis that the references cannot see.
- With two radars off in yaw in the same sense at start-up, both enter the
  other radars' references until the monitor flags them, and correctly mounted
  radars then keep up to 0.132 degree of yaw correction against the target of
  0.05 degree (`make cal-accuracy`, drive `straight`, seed 2). It remains
  with forgetting shifts of 7 and 6. At the reset `MONITOR_THR` of about
  1 degree the drift reaches 0.25 to 0.5 degree, so set `MONITOR_THR` to about
  0.15 degree while calibration runs with four radars or more. A rotation
  common to every radar cannot be observed from sensor references at all.
- The monitor screens the references for yaw errors only, so another radar's
  pitch or roll error still biases a radar's vertical reference. The reset
  `CAL_VAR_THR` keeps vertical axes unobserved in ordinary drives, which hides
  this. At 40 m/s correctly mounted radars have pitch or roll observed after
  about 12 s (within the targets in the drives run).
- In the calibration unit tests the calibration checker (`hem_cal_chk`)
  runs without its rule that no record request waits while a step runs
  (`a_rec_not_busy`), because the unit testbench holds records back past the
  next `fus_done`. The parameter `REC_TAKEN_BEFORE_NEXT_STEP` enables that
  rule in the top-level binding only. All other assertions, including those
  shared with the calibration proofs, run in both.
- The calibration proofs hold for any result of the float engine, so the
  estimate, the observed axes, the `LIMIT` flag, the counters and the record
  are checked in simulation only. In a cover run of `hem_cal_start`, a START
  held while a step runs was reached at cycle 182 from reset, and the setup
  after that step was not reached within the run (stopped after 40 minutes).
  The proof itself is unbounded.
- The saturation of `CAL_UPDATES`, `CAL_REJECTS` and the record's `UPDATES`
  field is not reached in any test.
- A `CAL_DONE` at the end of a step without a record and the write response
  of the previous record in the same cycle give one `cal_done` pulse. The
  interrupt bit loses nothing.
- The table of 30 references that the monitor keeps costs fusion about 20%
  of its area: `make synth-unit UNIT=hem_fusion` gave 96,268 cells in
  release 1.2 with the table and 80,359 in release 1.1 without it.
- The cover point `c_cal_start_held` is reached only by the calibration unit
  tests, because in the whole block the frame controller starts a held
  START's mount setup one cycle after `cal_busy` falls. `c_cal_start_waits_step`
  covers the held START in the whole block. `c_cal_step_waits_record` is also
  reached in the unit tests only, and `c_cal_clear_by_bit` by one top-level
  test (`top_cal_clear_monitor`).
- `top_cal_unobserved` loses the observed yaw by lowering `CAL_VAR_THR` from
  2^-6 to its reset value, and `top_cal_forget_lost` loses it through
  forgetting alone, with `FORGET` 1 and `CAL_VAR_THR` 2^-17 held in every
  frame while the car brakes from 15 m/s. No top-level test loses an axis
  through a change of mode.
- The filter and the calibration run on one shared float engine. Every
  filter and calibration test passes with the same records, and the engine
  tests give the same cycle counts as with the two engines of release 1.2,
  but neither the team's equivalence checker (`make equiv-rtl`, undecided
  after 1,000 to 1,800 s, with no relation found between the renamed
  registers) nor eqy (`make equiv-release`, out of memory on the
  destination-field partition) proved `hem_kf` or `hem_cal` equal to their
  release 1.2 RTL. `hem_regs` and `hem_fusion` differ from release 1.2 on
  purpose (the STATUS fold in the register file, and the prior vote, the
  relabel velocities and the hold of a failed yaw rate's states in fusion),
  so no equivalence with release 1.2 applies to them. `make equiv-rtl` and
  `make equiv-release` were not run on this tree.
- The filter's formal proof (`hem_kf_ring`) is bounded at 26 cycles from
  reset, at a ring of 4 samples with the float engine free. It reaches the
  first ring write and an anchor held at a frame time, but no anchor step, no
  full ring and no timeout, so the replay-order and anchor-step properties hold
  there only because nothing triggers them. Unbounded proofs by k-induction
  and abc pdr did not close within 10 minutes. The same properties run in
  every filter simulation (`hem_kf_inv`). No directed test aims at a
  time-base reset while a START is judged, or at a START before a disabling
  START has cleared the time origin, two windows in which the stream must
  not be held off.
- The simulation checker's rule that the anchor never passes a queued frame
  time (`a_anchor_held`) leaves out the cycle of a ring flush, because a
  time-base reset takes the new origin in that cycle and the queue drops its
  flushed entries in the next.
- A filter record is written as one 4-beat burst between the frame's bursts,
  so it can delay the later label bursts and the ego record of a running frame
  by a few cycles. The latency target holds (`top_kf_latency` and
  `top_latency` take 125,014 and 125,012 cycles).
- The unit tests of `kf_cycle.list` aim an IMU beat at the cycle of an
  enabling or disabling START, a disabling START at an update's end, a
  snapshot read at the cycle the filter becomes uninitialized, and a timeout
  right after the time-origin sample, at offsets of -3 to +3 cycles, each on
  one seed with fixed timing. Where the specification leaves the outcome free
  they accept either outcome and check only that counters, records and beats
  agree with it. No test measures the pull of a weak first frame toward its
  prior.
- The filter's timeout counts only for the measurement at the head of the
  queue. A measurement behind a late head that waits for the record buffer
  therefore times out later, by at most that wait, when the IMU has really
  stopped (see the design review of the timeout rules).
- The number of output beats near an initialization or an uninitializing
  rejection is free in the specification, so the tests check every beat that
  arrives but not how many arrive there.
- Fused vz has the least margin of the `make accuracy` figures: worst
  1.68 mm/s against 2 mm/s, 99th percentile 0.79 mm/s, over 507 fused 3-D
  twists. Where the elevation spread leaves vz and pitch rate barely
  observable, fusion carries each sensor's own vz error many times over to the
  vehicle origin. In 3-D seeds 50192 and 50290 of that target, three sensors
  at x = 3.45 to 3.70 m multiply it about 15 times, and the two frames give
  1.39 and 1.16 mm/s with the refiner's right-hand sums on a residual in
  2^-13 m/s and terms in 2^-16 m/s. The error grows with the lever arm and as
  the elevation spread shrinks, so a mounting further from the vehicle origin
  or a flatter scene than the generated ones can exceed the target.
- With two misaligned radars, the second one stays in the correct radars'
  predictions until its own read-out exceeds `MONITOR_THR`. In
  `fus_mon6_two_off` the correct rear radars read up to about half of the
  second radar's error before that frame, so a `MONITOR_THR` below that share
  would flag a correct radar. Where the prior stands in for the prediction, it
  assumes no lateral velocity at the vehicle origin.
- In the four- and six-radar monitor tests every radar is predicted from the
  other radars, so their `prior` and `no_prior` variants differ only in the
  fit. The prior fallback of the monitor runs in the two-radar tests, the
  fusion unit tests and the model self-test.
- The prior vote of fusion keeps a radar filled by a mover out of the twist
  only where other radars confirm the prior. With one usable radar, or where
  no radar confirms the prior, no rule can tell a mover from a wrong prior,
  so a truck that fills the view of the radars that reject the prior gives
  the twist and their labels. A radar of the relabel set is labeled again
  against the velocity that the twist predicts for it, and in a ground frame
  its ground passes run again, but its own winner and refined read-outs show
  its own fit. Its labels are written twice, so memory holds the final labels
  only from `FRAME_DONE` on, and a read error in the second read of its list
  leaves the labels and ground results of its first pass and sets
  `READ_ERROR`, also for a radar whose view is turned and whose second pass
  would have given the same labels. The `top_relabel_*` tests of
  `dv/tests/lists/relabel.list` check the labels against the scene's
  stationary curve, and `top_relabel_truck_ground` the truck radar's plane
  and `GROUND` bits.
- A radar whose own velocity is the twist's prediction turned by up to about
  10 degrees, with about the same magnitude, is taken for a radar whose
  mount yaw is off and is labeled against its own velocity. A mover that
  fills the view and crosses the heading at about the speed times that angle
  gives the same velocity, so such a radar keeps its labels against the
  mover: a truck crossing at 2.35 m/s, 85.5 degrees left of the heading,
  that fills the front-left radar at 15 m/s leaves 7 of its 194 judged labels
  right (`top_relabel_crossing_turned`, a listed known failure). The
  mount-yaw monitor's average could tell the two apart, but it takes many
  frames to form after a reset or a mount change, and a rule on it would
  mislabel a misaligned radar for those frames. A turned radar beyond about
  10 degrees is labeled against the prediction for its configured mount and
  mislabeled at speed.
- A low-consensus radar is labeled again against the twist only when the
  twist comes from the radars that keep the prior or at least one radar
  confirms it. Beside a twist from radars that reject a prior that no radar
  confirms, which may be a mover's, it keeps its labels against the prior.
- The latency margin is smallest with five relabel passes in a ground frame
  whose fits draw near the cap of 4 `BUDGET` sets (about 3,000 random reads a
  fit, `SPREAD_COS` for 16.5 degrees): 149,369 cycles against 150,000
  (`top_relabel_gnd_latency_draws`). The five second reads are bound by the
  read data (4,163 cycles each at 4,096 records), and the last pass's ground
  passes, labels and the fused job follow them. Labeling the last configured
  radar once, when it is in the relabel set, would save one read in that
  case, and it has not been tried.
- In one of 60 generated 3-D truck scenes (`make relabel-sweep`, seed 11016,
  a listed known failure) the fused pitch rate, resting on the noisy
  vertical components of elevations within 5 degrees, passes 0.025 m/s into
  vx through the mount heights, and `VX` is 0.0246 m/s from the truth against
  the test's 0.02 m/s. Every radar's refined vx is within 0.009 m/s.
- The refiner's trace floor also holds vz where the elevations of a radar's
  inliers lie within a few degrees, as the road returns of a front radar do.
  Without a prior vz is then held at 0, and in the first frame of a level
  ground drive with four radars (`top_gnd_level_vx_held_vz`, a listed known
  failure) the fused vx is 0.057 m/s below the truth, against 0.001 m/s with
  vz solved and the test's bound of 0.05 m/s. Later frames of the drive are
  within 0.005 m/s.
- Where no radar pair measures the yaw rate (two narrow sectors in a curve,
  as in `top_narrow_corner_curve_vy`), its pivot fails in fusion. Without a
  prior, fusion then holds at 0 each of vy, vz and pitch rate that takes
  more than 2^-4 of the failed rate's information, and does the same for a
  failed pitch rate. Such a state reads 0 whatever its true value, and it
  shows in `TWIST_STATUS` and the frame's `DEGENERATE` flag instead of
  carrying the lever-arm velocity of the curve (`top_narrow_corner_curve_vy`
  and the `top_relabel_narrow_curve_*` tests read vy held with bit 17). A vx
  or yaw rate that depends on a failed rate keeps its solved value, which
  can carry that lever-arm velocity, and sets bit 21. With a prior the yaw
  rate holds `PRIOR_YAW`, and the other states are solved against it, so an
  error of the odometry's yaw rate passes into them through the lever arms.
- Record order and completeness on the read side (DMA read to ingest, DCU and
  store) are proved for lists of at most 8 records and one or two sensors a
  frame, and of each entry only the index, the Doppler field and the accepted
  bit. Longer lists, more sensors and the other entry fields are checked in
  simulation only. A cover run of the read-side proof to depth 60 reaches
  none of its list-end cover points, first reads or second reads, so that
  proof does not show a list end reachable within it (simulation reaches
  both). Ordering and one label per detection are proved to 24
  cycles and sampler distinctness to 26 cycles only. The progress proofs bound
  the hypothesis controller's and frame controller's own cycles, not the time
  of their neighbours, so a hang in another unit is caught by the testbench
  watchdog only.
- The sampler tags its queued sets with one generation bit and relies on every
  fit lasting at least 17 cycles, which the controller proof shows. The rule
  is asserted at the controller, not in the sampler checker.
- Two planted faults (M016, M021) are waived. Both change the reset value of
  a register that is rewritten before use. Their bounded proofs hold, and the
  unbounded ones did not close. M038 is proved equivalent by a SymbiYosys
  miter (k-induction), not by eqy, because its mutated register does differ
  from the product's and only invariants over a whole run show that the
  difference never reaches an output, which eqy's matching of register pairs
  cannot express. The miter names internal signals of the LDL engine, so a
  redesign of it fails the miter until it is updated.
- Eight planted faults do not build as designs: six invert an asynchronous
  reset test (M005, M023, M040, M041, M043, M044), and M072 and M086 never
  end a loop. The synthesis elaboration that the runner runs in every copy
  refuses them, so they stay in the table as no-build rows and count as no
  kill. The draw script leaves out the test of an asynchronous reset.
- The equivalence proof of planted fault M068 needs about 7 GB of memory in
  `make mutant-proofs`.
- The mutant runner follows a moved line by its text. The original text of
  M015, M028, M029 and M031 stands on two or three lines of its file, and the
  runner takes the nearest, so such a row could move to another statement
  after a large edit. It follows a line only within its own file, so a line
  that moves to another file shows as stale until its row is edited.
- `make netlist-sim` runs at zero delay without SDF and runs short scenes:
  one frame, two calibration frames with a yaw step, and two filter frames
  beside 40 IMU samples with one update and no gate test, late measurement or
  timeout. RAM words stay unknown in the random-cell runs, and test flows that
  aim an access at an internal pulse, or check the calibration step by its
  internal busy signal, cannot run on a netlist.
- There is no layout of the whole block, nor of the scorer or refiner at 16
  lanes. Each unit is laid out alone with the block SDC's port budgets of 30%
  of the period, so the paths between units are not timed as they run in
  `hem_top`.
- The scenes of `top_supply_empty_batch` and `top_ref_low_consensus` reach
  their cover points with seeds chosen for the present model. A change of the
  scene generator or the arithmetic can move them off the points, which only
  the cover-point report of `make coverage` would show.
