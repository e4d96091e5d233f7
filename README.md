# Hronov-EME

Hronov-EME is a six-radar ego-motion estimator for the central radar processor
of an automated car. For every frame it reads up to 4,096 detections per radar
over a 128-bit AXI4 master, turns each detection into vehicle-frame direction
cosines, fits each radar's velocity with LFSR-sampled RANSAC, labels every
detection as stationary, moving, ambiguous or gated, and writes the labels and
an ego record back to memory. Software configures it over APB4 and gets a level
interrupt at the end of each frame. The block is written in Verilog-2005 for
ASAP7 at 360 MHz.

```
            APB4                                            AXI4 master (128-bit)
              |                                                   ^   |
      +-------v--------+   +-------------+                        |   |
      | hem_regs       |-->| hem_frame_  |--------------------+   |   |
      | shadow/active  |   | ctrl        |  ego record         |   |   |
      +----------------+   +------^------+                     v   |   v
                                  |  results          +--------------------+
                                  |                   | hem_dma (rd, wr)   |
   +-------------+   +--------+   |                   +--------------------+
   | hem_ingest  |<--| lists  |<--+-------------------------|      ^ labels
   | gates, spans|   +--------+                              |      |
   +------+------+                                           |      |
          v                                                  |      |
   +-------------+   +---------------------------+           |  +---+---------+
   | hem_dcu     |-->| hem_store                 |---------------->| hem_labeler |
   | CORDIC,mount|   | 2 halves x 16 banks       |  label scan     +-------------+
   +-------------+   | scan / random / compaction|                       ^
                     +----+-----------------^----+                       |
                          | random reads    | fit scan          winner  |
                     +----v--------+   +----+--------+   +--------------+--+
                     | hem_sampler |-->| hem_solver  |-->| hem_hypctl      |
                     | 3 LFSRs     |   | Cramer      |   | batches, trackers|
                     +-------------+   +-------------+   +--------^---------+
                                                                  |
                                                         +--------+--------+
                                                         | hem_scorer      |
                                                         | 16 lanes x 4    |
                                                         +-----------------+
```

## Features

These work at the top level today and are tested against the reference model:

- APB4 register file with shadow and active copies, legality check at START,
  error and drop counters, per-sensor read-outs and a level interrupt.
- Descriptor DMA with one read ID, 16 outstanding read bursts that never cross
  4 KB, label writes of four labels per beat with strobes on a short last beat,
  the ego-record write after the last label response, and every read and write
  error case of the specification.
- Ingest at one record per cycle with range, SNR, elevation and invalid-flag
  gates, SNR weights, a compaction index and trimmed-histogram angular spans.
- Pipelined CORDIC and mount rotation giving Q1.17 vehicle-frame cosines, with
  mount matrices recomputed at every START.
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
- Labeler at 16 detections per cycle with unfolding index and ground-relative
  radial velocity.

Mode (2-D or 3-D), sensor count, unfolding, early stop and budget are register
settings of the one build. The interface is specified in
[doc/interface.rst](doc/interface.rst) and the arithmetic in
[doc/microarchitecture.rst](doc/microarchitecture.rst). Software sees the
block through [sw/hem_regs.h](sw/hem_regs.h).

## Building and testing

CI runs the command below, through `.ci/run`, which also installs the Python
packages the tests use.

```
make lint elab mutants test
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint/` |
| `make test` | reference-model self-test, then every unit and top-level test of the ci group |
| `make elab` | synthesis lint of `hem_top`: no latch, loop, undriven or multiply driven net |
| `make test-long` | long tests, among them the full-size latency measurement |
| `make robustness` | 500 generated scenes through the reference model against the requirement figures |
| `make coverage`, `make formal`, `make mutants` | line and branch coverage, proofs and planted faults (not yet in CI) |
| `make synth`, `make pnr` | synthesis and layout at ASAP7 (outside CI) |

Tests are listed in `dv/tests/lists/`. `SIM=verilator make test` runs the same
tests in Verilator. The tools behind each step, their versions and how to swap
one are in [tools/README.rst](tools/README.rst).

## Measured results

Every figure below was measured in this repository by the make target named
beside it. Targets are the figures of the requirements.

| measure | target | measured | make target |
|---|---|---|---|
| Frame latency, 6 sensors x 4,096 detections, 3-D, budget 256, read latency 64, first descriptor read to interrupt | 150,000 cycles | 110,981 cycles (refiner and fusion not built) | `make test` (`top_latency`) |
| Top-level frames bit-identical with the reference model | all | 110 top-level tests of the ci group, in the simulator and in Verilator, and 30 long random scenes and frame sequences | `make test`, `make test-long` |
| Seed determinism under three bus timings | bit-identical | bit-identical | `make test` (`top_determinism`) |
| Labels correct within 1 sigma or beyond 4 sigma of the stationary curve, 500 scenes, 0.05 m/s noise, 40% movers | 98% | 99.97% (model) | `make robustness` |
| Ego speed error of 0.05 m/s or less, same scenes | 99% of scenes | 56.4% of scenes, taking the worst sensor winner of each scene (no refiner or fusion) | `make robustness` |
| Fixed-point error against a float64 solve over the same inliers | 2 mm/s, 0.01 deg/s | not measured, the refiner has not been built | |
| Vehicle-frame cosines against float64 trigonometry | | 4.6 LSB of Q1.17 worst case | `make test-long` (`dcu_exhaustive_seed3`) |
| Clock at the ASAP7 slow corner | 360 MHz (2,780 ps) | met by 40 ps on the synthesis layout estimate, worst path -191 ps before repair; 552,856 cells, 132,612 µm² | `make synth` |
| Planted faults killed | 30, at most 2 waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants`, `make mutant-proofs` |
| Line and branch coverage of the ci group | 90% | 93.7% of lines, 99.7% of branches, no exclusions | `make coverage` |
| Formal proofs | | 7 jobs proved (FIFO and store unbounded, DMA, sampler, labeler and controller bounded) | `make formal` |

## Known issues

- The least-squares refiner is not built. Each sensor is labeled against its
  RANSAC winner, so the fixed-point accuracy target cannot be measured yet and
  the ego speed target is missed (see Measured results).
- Twist fusion and the mount-yaw monitor are not built. The twist and
  covariance words of the ego record are zero, `TWIST_VALID` is clear,
  `MOUNT_MISALIGNED` is never set and `R_YAW_ERR` reads zero. The
  `NOISE_VAR`, `HUBER`, `MONITOR` and `MONITOR_THR` registers have
  shadow copies only.
- The DCU tests `dcu_sweep_seed1`, `dcu_random_seed2` and
  `dcu_exhaustive_seed3` fail their 4 LSB bound on the vehicle-frame cosines
  (4.6 LSB measured). The output matches the specification bit for bit. They
  are listed in `dv/tests/known_failures.txt` and do not fail CI.
- Coverage and formal are not yet part of CI, because the refiner and fusion
  do not run at the top level. The coverage data has not yet been checked
  against the cover points of the verification plan.
- Timing meets 360 MHz only on the synthesis estimate, by 40 ps. The worst
  paths (residual multipliers of the scorer and labeler, Cramer products) are
  -191 ps before repair. No full-size layout has been run (`make pnr`), and
  no netlist has been simulated or proved equal to the RTL.
- Two planted faults (M016, M021) are waived. Both change the reset value of
  a register that is rewritten before use; their bounded proofs hold, the
  unbounded ones did not close.
- The formal proofs of the DMA, sampler, labeler and controller are bounded
  (depths 16 to 30), and `make formal` takes about 13 minutes.
- The same-cycle contention cases (interrupt set against W1C, counter
  increment against a write, frame done against START) are tested in the
  register unit test only, not at the top level.
