Verification plan
=================

Hronov-EME is verified against one transaction-level reference model, written in
Python from the interface and microarchitecture specifications without reading
the RTL. The model (``dv/model/``) takes the registers and the memory image of a
frame and gives every byte the block writes (labels and ego record), the
read-out registers, and a per-sensor trail of the fit (hypotheses, batch
results, winner, flags). Where the model and the RTL disagree, the specification
decides which one is fixed.

The top-level testbench (``dv/tb/``) is module-based SystemVerilog. It contains
an APB4 master, an AXI4 memory slave with random latency, backpressure on every
channel and error injection at chosen bursts, and a scene loader. A preparation
script (``dv/tests/prep_frame.py``) generates a scene with the seeded scene
generator (``dv/model/scenes.py``), runs the model, and writes the memory image,
the register writes and the expected results into the test folder. The
testbench runs the frame, compares every written byte and every read-out with
the model, reports the first mismatching field by name, and fails on any write
outside the expected bytes. Every testbench runs in the simulator and in
Verilator, with assertions on and a cycle watchdog.

Bound checkers (``dv/checkers/``) carry the invariants as concurrent
assertions in every top-level and unit test: handshake stability and AXI burst
rules, exclusive ownership of the store halves, sampler distinctness and range,
one label per record in input order, the budget, the two-batch limit and the
fit bound of the controller, the setup and end-of-frame bounds of the frame
controller, and FIFO safety. Every top-level test also checks that the records
of each list are written to the store in list order, each once, from the read
data on.

Test groups
-----------

``make test`` runs the model self-tests and the ci group of every list in
``dv/tests/lists/``. ``make test-long`` runs the long group (30 more random
scenes, longer frame sequences, and filter and mount-monitor tests whose
scenes a ci test repeats). The tests below run in the long group only, and the
list files give the same reasons:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Long test
     - What keeps its case in the ci group
   * - ``kf_basic_2d``, ``kf_basic_3d``
     - Every other 2-D scene of ``kf_unit.list`` runs a 2-D drive of the same
       kind, and ``kf_vz_held_3d`` runs full 3-D frames between its held ones
   * - ``kf_ring_full``
     - ``kf_cycles`` holds the anchor at a full ring in the same way, on a
       shorter drive
   * - ``top_kf_catchup_tready``
     - ``top_kf_timeout_during_catchup`` runs the same catch-up with the same
       hold-off check, with ``KF_TIMEOUT`` set
   * - ``top_kf_determinism_axi``, ``top_kf_determinism_imu``
     - ``top_kf_determinism_short`` runs one short sequence under two AXI and
       two IMU arrival timings
   * - ``top_kf_ring_near_full_timing``
     - ``top_kf_ring_near_full`` runs the same scene under one of its three
       AXI timings
   * - ``top_kf_settings_change_timing``
     - ``kf_settings_change`` changes the same settings under two IMU arrival
       timings
   * - ``fus_mon4_straight_prior_half_deg``,
       ``fus_mon4_straight_no_prior_half_deg``,
       ``fus_mon4_curve_prior_half_deg``, ``fus_mon4_curve_no_prior_half_deg``,
       ``fus_mon6_straight_prior_half_deg``,
       ``fus_mon6_straight_no_prior_half_deg``,
       ``fus_mon6_curve_prior_half_deg``, ``fus_mon6_curve_no_prior_half_deg``
     - The ``1deg`` test of the same name (``fus_mon4_straight_prior_1deg``
       for ``fus_mon4_straight_prior_half_deg``, and so on) runs the same
       layout, turned radar, yaw rate and prior setting for ten frames, with
       the error and ``MONITOR_THR`` doubled, and checks the same flags,
       suspects and read-outs. As with ``fus_misalign_half_deg``, the
       0.5 degree error runs in the long group only.
   * - ``top_relabel_truck_sweep_1`` to ``_4``,
       ``top_relabel_turned_sweep_1`` to ``_4``, ``top_relabel_curve_sweep_1``
       and ``_2``
     - The directed truck, turned-mount and curve tests of ``relabel.list``
       run the same scene kinds, and ``make relabel-sweep`` counts the
       expectations of every sweep scene on the model (see Relabel passes
       and the dependence hold)

In the coverage build, the data of each test of the first four rows showed no
line, branch or cover point that the ci tests miss. The tests of the next
three rows are marked ``+no_coverage`` and were not compared in this way. The
``half_deg`` tests of the eighth row were compared with the merged data of
``make coverage`` without them, and they hit no line, branch or cover point
that it misses. The sweep tests of the last row are marked ``+no_coverage``
and were not compared.

The runner starts the longest tests first, so that no long test is left to
run alone at the end of a run. It takes each test's time from the last run in
the same test folder (``build/tests/durations.txt``, which it writes after
every run) and otherwise from ``dv/tests/durations.txt``, and a test with no
time at all starts before the others. In Verilator a worker takes the next
test whose build is ready or not yet started, so that one worker compiles a
testbench while the other runs tests. In the simulator each worker keeps the
compiled image of every testbench it has run, in a folder of its own under
``build/tests/_sim/``, and the simulator compiles a testbench again when a
source or include file has changed. A run of one test keeps nothing.

``make robustness`` runs 500 generated
scenes through the RTL and the model against the ego-speed and label figures of
the requirements, and ``make accuracy`` runs 500 scenes with at least 60 degrees
of azimuth span through the RTL and compares each refined sensor velocity and
the fused twist with a float64 SciPy least-squares solve over the same final
inliers and weights, with cosines from float64 trigonometry of the same
quantized angles. Neither is part of CI.

Few of the generated scenes are in 3-D mode, so ``make accuracy`` then runs
500 more scenes of the same kinds, all generated in 3-D mode and chosen by the
same span rule. A figure (refined vx, vy and vz, fused vx, vy, vz and yaw rate)
passes when its worst error and its 99th percentile are within the
requirement, 2 mm/s for a velocity component and 0.01 deg/s for the yaw rate,
and when it rests on at least 500 compared fits. A component that a sensor or
the twist holds at its fallback is not compared. Pitch rate has no
requirement and is printed without a verdict.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Tests
   * - Main path, 1 to 6 sensors in 2-D
     - ``top_static_1s``, ``top_static_2s``, ``top_static_3s``,
       ``top_static_6s``, ``top_movers_6s``, ``top_random_111`` to ``_116``
   * - 3-D mode and unfolding
     - ``top_3d``, ``top_unfold``, ``top_highway_prior``,
       ``top_highway_no_prior``, ``top_side_alias``, ``top_wrong_prior``
   * - Bus timing and seed determinism
     - ``top_backpressure``, ``top_slow_memory``, ``top_determinism`` (one
       scene under three bus timings, bit-identical images required)
   * - DMA errors and descriptor checks
     - ``top_err_desc``, ``top_err_list_first``, ``top_err_list_mid``,
       ``top_err_list_beat``, ``top_err_label``, ``top_err_ego``,
       ``top_err_mixed``, ``top_desc_errors_a``, ``top_desc_errors_b``,
       ``top_count0``
   * - Registers and contention
     - ``top_busy_start``, ``top_shadow_write``, ``top_illegal_config``,
       ``top_ignored_bits``, ``top_label_overlap``, ``top_stale_constants``,
       ``top_sequence``, ``top_status_timing`` (STATUS read after each idle
       gap of 0 to 3 cycles behind the ``CTRL`` write), unit tests
       ``regs_seed2`` and ``regs_seed1``
   * - Reset
     - ``top_reset`` (reset alone), ``top_reset_lists`` and
       ``top_reset_labels`` (reset in mid-traffic, then a clean frame), each
       with an APB access in the first cycle after reset
   * - Corner scenes
     - ``top_tunnel``, ``top_guardrail_sign``, ``top_all_degenerate``,
       ``top_seed0_6s``, ``top_truck``, ``top_truck_3d_es``,
       ``top_odometry_scale``, ``top_short_budget1`` to ``_5``,
       ``top_lists_0123``, ``top_all_gated``, ``top_standstill``,
       ``top_reversing``, ``top_flat_tunnel_prior``,
       ``top_flat_tunnel_no_prior``, ``top_tunnel_sector_vy``,
       ``top_narrow_corner_curve`` and ``top_narrow_corner_curve_vy`` (span
       grids, trace floor and projected information), and
       ``top_truck_prior_vote_3d``, ``top_truck_prior_vote_2d``,
       ``top_two_trucks_prior_vote``, ``top_wrong_prior_follower`` and
       ``top_wrong_prior_twist`` (the prior vote, each with the model's twist
       checked against the truth)
   * - Refiner
     - ``refine.list``: lists of m and m + 1 detections in 2-D and 3-D, a
       vertical pivot that fails, a winner off by half the threshold, ``HUBER``
       and ``NOISE_VAR`` at their limits, unfolding in 3-D, three frames and a
       tight inlier threshold
   * - Fusion and contention
     - ``fusion.list``: every sensor low-consensus with a prior, each sensor in
       turn missing or hit by a read error, one sensor alone, 3-D tunnels and a
       flat 3-D road, the truck, standstill, reversing, highway with and
       without prior, and the same-cycle contention of interrupt set against
       W1C, counter increment against a write and frame done against START
   * - Mount-yaw monitor
     - ``fus_misalign_front`` and ``fus_misalign_half_deg`` (front and rear
       centreline radars, the front one mis-mounted by 1 and 0.5 degree, only
       it is flagged, in the frame the averaging implies),
       ``fus_monitor_correct`` and ``fus_monitor_correct_long`` (correct mounts
       over long sequences), and ``fus_mon4_*`` and ``fus_mon6_*`` (four and six
       radars with one or two of them mis-mounted, described below)
   * - Relabel passes and the dependence hold
     - ``relabel.list``, described in Relabel passes and the dependence hold
   * - Latency target
     - ``top_latency`` (6 x 4,096 detections, 3-D, budget 256, read latency
       64), the same frame with the ground plane, the calibration or the
       filter (``top_gnd_latency``, ``top_cal_latency``, ``top_kf_latency``),
       with relabel passes ``top_relabel_latency``,
       ``top_relabel_latency_odd``, ``top_relabel_latency_five``,
       ``top_relabel_latency_prior_movers``,
       ``top_relabel_latency_low_cons`` and ``top_relabel_latency_draws``,
       and with relabel passes, the ground plane and the calibration
       ``top_relabel_gnd_latency_odd``, ``top_relabel_gnd_latency_five``,
       ``top_relabel_gnd_latency_prior_movers``,
       ``top_relabel_gnd_latency_low_cons`` and
       ``top_relabel_gnd_latency_draws``

A latency test fails when a frame takes more than the requirement's 150,000
cycles from the first descriptor read to the interrupt. In the simulator
(``make test``) the frames below take these cycles, with one figure for each
frame of a two-frame test:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Test
     - Cycles
   * - ``top_latency``
     - 125,012
   * - ``top_gnd_latency``
     - 125,012 and 125,016
   * - ``top_cal_latency``
     - 125,016 and 125,010
   * - ``top_kf_latency``
     - 125,014
   * - ``top_relabel_latency``
     - 136,528
   * - ``top_relabel_latency_odd``
     - 132,216
   * - ``top_relabel_latency_five``
     - 140,503
   * - ``top_relabel_latency_prior_movers``
     - 140,784
   * - ``top_relabel_latency_low_cons``
     - 140,932
   * - ``top_relabel_gnd_latency_odd``
     - 133,908 and 133,913
   * - ``top_relabel_gnd_latency_five``
     - 144,405 and 144,409
   * - ``top_relabel_gnd_latency_prior_movers``
     - 144,697 and 144,685
   * - ``top_relabel_gnd_latency_low_cons``
     - 144,827 and 144,822
   * - ``top_relabel_latency_draws``
     - 145,490
   * - ``top_relabel_gnd_latency_draws``
     - 149,367 and 149,369

Three further lists push at the limits. ``review_front.list`` holds
front-end cases such as a count of exactly 4,096, label arrays ending on a 4 KB
boundary and errors on the last beat or burst of a frame. ``review_fit.list``
holds fit-side cases such as saturating velocities, unfolding indices of 7 and
8, budgets of 1, 255 and 256 and accepted counts at m and m - 1.
``coverage.list`` sweeps the early-stop table and the saturated label fields.
``cover.list`` holds the scenes that reach two cover points no other test
reaches: a supply that ends on a multiple of four hypotheses below the budget,
and a sensor that becomes low-consensus in its last refinement pass.

Unit tests cover what is hard to reach from the top: the CORDIC and mount
rotation against float64 trigonometry, with and without calibration
corrections, and the calibration geometry (``dcu_*``), the sampler's draw
sequence and index histogram at an awkward accepted count (``hem_sampler_*``),
the solver against exact rational arithmetic (``hem_solver_*``), the scorer,
labeler, residual lane and controller (``hem_scorer_*``, ``hem_labeler_*``,
with a final plane, band and window per job and the ``GROUND`` bit computed
in the preparation script from the rule of the microarchitecture
specification, ``hem_residual_*``, ``hem_hypctl_*``, described below), the store and ingest (``store_*``,
``ingest_*``, with the record's range checked at the ingest output against the
preparation script and through the DCU and the store in whole 95-bit entries,
every half released to REFINING, some without a fit or a refinement as for
a missing sensor or a relabel pass, and refine scans of one half beside the
scorer's scans and the random reads of the other half, with both answers
compared with the loaded list, and ground frames that hand halves from
REFINING to the GROUND state and scan them on the ground scan port,
``store_seed6_ground``), the DMA with its own memory model, calibration records
and ground records with write errors between the last label response and the
ego record, and the second reads of the sensors of the vote set with read
errors in the second read only (``dma_*``, ``dma_gnd_*``), ingest's relabel
loads, which must give the first load's results and count no drop
(``ingest_*``), the register file and frame controller with the calibration
registers, the hold of a START for a calibration step, the ground
registers with their reset values, legality rules, clear masks, counters and
read-outs, ground frames whose ego record waits for the fused job and the
ground record's response, and frames whose ego record waits for the relabel
passes and takes ``READ_ERROR`` from a second read (``regs_*``), the
refiner with its LDL engine against the model's passes (``hem_refiner_*``:
2-D and 3-D, unfolding, failing pivots, inliers at the threshold, Huber knee
and weights at their limits, lists of m and m + 1 inliers, a full half at full
weight), the floating-point units and the LDL
engine against the model's operations (``hem_float_*``, ``hem_ldl_*``),
fusion and the monitor over frame sequences (``fusion_seed1``,
``fusion_seed2``), whose frames hold every kind of sensor of the relabel set
on each side of the turned test: sensors left out by the vote whose view is
turned, which are labeled again against their own refined velocity, sensors
left out behind a truck or reversed, low-consensus sensors labeled against
their own best hypothesis or against the prediction, missing and rejecting
sensors that are not in the set, and turns and magnitudes just inside and
outside the test's bounds at several ``INLIER_THR`` values. Their frames and
``fusion_relabel_unconfirmed`` also hold low-consensus sensors beside a
twist from the reject group that no sensor confirms, which the relabel set
leaves out. The testbench checks that ``fus_vote_valid`` comes exactly 3
cycles after the last ``ref_done`` and ``fus_relabel_valid`` after it and
before ``fus_done``, and it compares ``TWIST_STATUS`` bits 7:2 with the
model's set O and bits 29:24 with S. In ``fusion_seed1`` and ``fusion_seed2`` the relabel velocities come
at most 1,659 and 1,526 cycles and ``fus_done`` at most 13,755 and 13,397
cycles after the last ``ref_done`` with the simulator of ``make test``. The
figures depend on the random gaps between the refiner results, which the
Verilator build of ``make coverage`` draws differently (1,655 and 1,699
cycles to the relabel velocities). The fusion checker asserts the same
cycle of the vote pulse, that S is exactly O with L, and that a sensor
outside S has a zero relabel velocity and a turned one the bundle that
fusion received. The leaf
modules, among them the shared normalizer of the adder and the fixed-point
conversion against a bit-by-bit shift (``hem_fnorm_*``). The unit testbenches share a clock, watchdog and store-scan stub
(``dv/unit/common/``).

The controller's testbench (``dv/unit/hypctl/hem_hypctl_tb.sv``) models the
store with two halves. A half is offered READY only while no half is FITTING
and fewer than two are in use, FITTING from its take to its
``hyp_fit_release`` and REFINING from then until the labeler model takes it.
The labeler model takes it in the cycle of ``hyp_lab_start`` or, as the
ground unit does, up to 60 cycles later while ``gnd_ready`` is low. Every
release must find a FITTING half and no REFINING half, and after it the
store drives random values on ``sto_fit_*``, so the fields of a half's
refinement, result and labels must come from the controller's own copy. The
refiner model answers within 80 cycles, or in one start of three after 100 to
1,500 cycles, so that the next fit runs beside the refinement, and the test
fails when no cycle of the run has a fit beside a refinement. The fusion
model pulses ``fus_vote_valid`` 3 cycles after the ``ref_done`` of the
frame's last sensor. Only then does the store model offer the frame's
relabel halves, some with a read error. ``fus_relabel_valid`` follows the
vote by 2 to 9 cycles in half of the frames and by 300 to 2,000 cycles in
the others, so that relabel halves are taken before their velocities arrive
and their labels wait for them. The test fails when no relabel half of the
run is taken before its velocities. The expected results, labeling
velocities and overall best hypotheses come from
``dv/unit/hypctl/hypctl_prep.py``, which follows the rules of the
microarchitecture specification.

Netlist simulation
------------------

``make netlist-sim`` simulates the netlist of ``make synth``
(``build/synth/hem_top.v``) with the standard-cell models of the ASAP7 PDK (the
RVT models and the empty models of the physical cells) and the RAM models of
``rtl/macros/``, with zero delay and the cells' timing checks off. It is not
part of CI. The bound checkers are left out, because they look at RTL
internals that a netlist does not have. For the same reason the top-level
testbench is compiled with ``HEM_NETLIST``, which removes its probes of
internal pulses, so the flows that aim an access at such a pulse cannot run on
a netlist.

.. list-table::
   :header-rows: 1
   :widths: 18 37 45

   * - Run
     - Start state
     - Check
   * - ``reset_unknown``
     - Every flip-flop and RAM word unknown
     - Reset testbench
   * - ``reset_random_1`` to ``_3``
     - Every flip-flop at a random value drawn from the seed (1, 2, 3), RAM
       words unknown, gates four-state
     - Reset testbench
   * - ``reset_two_state_1``
     - The whole netlist in two states from random values (seed 1), RAM
       words included
     - Reset testbench
   * - ``frame``
     - Every flip-flop and RAM word unknown
     - One 2-D frame of one sensor with 32 detections and fast bus timing, in
       the top-level testbench against the model (``NETLIST_FRAME``)
   * - ``cal_frame``
     - Every flip-flop and RAM word unknown
     - The calibration registers at their reset values, then two 2-D frames
       of a four-radar drive with 24 detections per radar, calibration,
       correction and records on, and fast bus timing, in the top-level
       testbench against the model (``NETLIST_CAL_FRAME``)
   * - ``kf_frame``
     - Every flip-flop and RAM word unknown
     - Two 2-D frames of one sensor with 16 detections beside an IMU stream
       of 40 samples, the filter enabled, in the top-level testbench against
       the model (``NETLIST_KF_FRAME``)

The reset testbench (``dv/tb/hem_reset_tb.sv``) holds ``rst_n`` low for four
cycles and releases it. For the next 400 cycles it checks in every cycle that
``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_rready``,
``m_axi_bready``, ``pready``, ``pslverr`` and ``irq`` are neither X nor Z, and
that the three valid outputs and ``irq`` stay low, because no START is
written. Every 32 cycles it reads ``ID`` and checks the value and ``pslverr``.
In the two-state run every net of the netlist holds 0 or 1, so there the X
and Z checks say little and the low outputs and the ``ID`` reads carry the
check. In two runs of ``make netlist-sim`` on the netlist of the block with
calibration while other work shared the machine, this run took 17 and 12
minutes, the calibration run 275 and 320 s, the filter run 77 s (second run
only) and the other runs under a minute each. The whole target took 20
minutes in the second run. The seeds of each kind are therefore set apart
(``NETLIST_SEEDS``, ``NETLIST_TWO_STATE_SEEDS``).

The calibration run and the filter run take the plusargs of the CI tests
``top_cal_cold_corrected`` (``cal_top.list``) and ``top_kf_short_stream``
(``kf_top.list``), so ``make test`` runs the same two scenes on the RTL in the
simulator and in Verilator. The calibration run uses the ``cold_drive`` flow
of ``dv/tests/prep_cal.py``.
After the first reset it reads ``CAL_STATUS``, every calibration setting and
counter and the read-outs of all six sensors at their reset values. The drive
then runs at 25 m/s with a yaw error of 3 degrees on sensor 0. ``CAL_VAR_THR``
is set to 0x00FA0001 so that the first update already marks yaw observed, and
``STEP`` to 256, so the first step moves the correction of sensor 0 to 256 LSB
and the second START applies it to that frame's fits, labels and twist. After
each frame the testbench compares the interrupt status, the labels and the
ego record, the bursts, every read-out (the calibration read-outs included)
and the calibration records, in write order, with the model. The preparation
refuses the scene unless sensor 0 is updated in both frames and its
correction has moved after the first.

While a step runs, the testbench allows only the relabel loads of the step's
own frame on the read channel, because they run beside fusion's tail and the
step's wait for the fused job. A read burst requested while ``cal_busy`` is
high fails when a START has been accepted since the step began
(``frm_commit``), when the frame's ego record address (the ``EGO_ADDR`` taken
at its START) or ``frm_done`` has been seen, or when ``fus_vote_out`` of the
frame is zero. This check and the step-length bound watch ``cal_busy`` and
other signals inside the block, so they do not run on a netlist.

The filter run uses the ``short`` flow of ``dv/tests/prep_kf.py``. The drive
runs at 15 m/s with the IMU at 400 Hz and a gap of 0 to 20 cycles after each
beat. The first START enables the filter after the first 24 samples, which are
discarded. Its record shows the filter still uninitialized (``UNINIT``). The
second START comes 20 ms later with the samples up to it released, so its
measurement initializes the filter at once (``INIT`` and ``APPLIED``, one
count of ``KF_UPDATES``) and its record carries the twist. The last 8 samples
follow. At most the 16 samples sent after the enabling START are in the ring,
so the re-propagation after the update is over within 175 cycles for each. The
testbench therefore waits 3,800 cycles after the second record's write
response instead of the 100,000 of the longer filter tests. It then compares
both records with the model, every output beat with the model's beat of its
sample (8 of them), the counters, ``KF_STATUS``, the filter bits of
``IRQ_STATUS`` and the snapshot, and after each frame the labels, ego record,
bursts and read-outs as in the frame run. No command of the flow waits for or
aims at an internal pulse.

A missing netlist or cell model, or a run that does not print its pass line
within ``NETLIST_WALL`` seconds, fails the target.

Relabel passes and the dependence hold
--------------------------------------

The tests of ``dv/tests/lists/relabel.list`` cover the relabel passes and the
hold of vy, vz and pitch rate when they depend on a failed yaw or pitch rate
without a prior. A relabel pass reads the list of a sensor of the relabel set
S a second time and labels it again. S is the union of two sets, which the
microarchitecture specification defines (Fusion, Relabel set):

* O, the usable sensors that the prior vote leaves out of the twist
  (``TWIST_STATUS`` bits 7:2),
* L, the sensors that are neither missing nor usable, keep the prior and
  were therefore labeled against it in their first pass, when at least one
  sensor entered the twist and the twist comes from the keep group or a
  usable sensor confirms the prior.

``TWIST_STATUS`` bits 29:24 hold S. A sensor of S is labeled again against
the velocity that the twist predicts for it, or against its own velocity when
its view is the prediction turned by a few degrees, as the view of a radar
whose mount yaw is off. A usable sensor with a turned view therefore gets the
labels of its first pass again.

As in every frame test, each frame's labels, ego record, burst order and
read-outs must match the model bit for bit. The expected burst order has the
second reads of the sensors of S after every first read and their second label
writes after every first label burst, both in ascending sensor order, and no
second label write after a read error in the second read. S is taken from
the model's ego record.

The preparation script also checks on the model that each scene shows what its
test claims, and the test fails otherwise. The checks are named in the
``+expect`` option, with the sensors of a check joined by ``+``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Holds when
   * - ``out:MASK``
     - ``TWIST_STATUS`` bits 29:24 (S) equal the mask
   * - ``vote:MASK``, ``left_out:MASK``
     - ``TWIST_STATUS`` bits 7:2 (O) equal the mask
   * - ``twist:SENSORS``
     - The sensors of the twist are exactly these
   * - ``vote_counts:R:K``
     - R usable sensors reject the prior and K usable sensors confirm it
   * - ``rejected:SENSORS``, ``prior_kept:SENSORS``
     - The sensors have ``PRIOR_REJECTED`` set, or clear
   * - ``usable:SENSORS``, ``low_consensus:SENSORS``
     - The sensors have ``LOW_CONSENSUS`` clear, or set
   * - ``relabel_own:SENSORS``, ``relabel_twist:SENSORS``
     - The sensors are labeled again against their own velocity, or against
       the twist's prediction
   * - ``same:SENSORS``
     - The sensors have a relabel pass whose labels equal those of their
       first pass
   * - ``first:SENSORS``
     - The sensors have no relabel pass and keep the labels of their first
       pass
   * - ``kept:SENSORS``
     - After a read error in the second read, the sensors keep the labels of
       their first pass
   * - ``truth:SENSORS``
     - At least 98 % of the judged labels of each sensor are right. A return
       whose measured Doppler lies within one noise sigma of the true
       stationary curve is right when labeled stationary, and one beyond four
       sigma is right when labeled moving or ambiguous. Returns in between and
       gated records are not judged. With unfolding on, the distance is taken
       modulo the Doppler period
   * - ``draws:N``
     - Every fit draws at least N set attempts up to its last scored set
   * - ``vy:T``
     - vy is held (``TWIST_STATUS`` bit 17) or within T m/s of the truth
   * - ``yaw_prior``
     - The yaw rate is held (bit 19) at ``PRIOR_YAW``
   * - ``vx_truth``
     - The twist is valid and ``VX`` is within 0.05 m/s of the truth

With ``+twist_tol`` and ``+twist_sensors`` the preparation also fails when the
model's ``VX`` is further from the truth or the twist holds another number of
sensors. The checks of ``+expect_sim`` are judged on the model in the same
way, but the simulation reports them only after it has compared the block with
the model, so that a scene which breaks them is still compared word for word.

Ambiguous counts as right beyond four sigma because, with the fit settings at
their reset values and 0.05 m/s of noise, the stationary threshold lies at five
sigma and the moving threshold at ten. In five truck scenes, labels formed
against the truck radar's true velocity left up to 2.1 % of its returns beyond
four sigma outside the moving class, so a check of the moving class alone could
not reach 98 %.

The truck scenes use the corner layout of six radars at (3.7, 0, 0.55 m, 0
degrees), (3.4, 0.8, 0.5, 45), (3.4, -0.8, 0.5, -45), (-0.9, 0.85, 0.6, 135),
(-0.9, -0.85, 0.6, -135) and (-1.0, 0, 0.7, 180), with ``FIT3D``,
``EARLY_STOP`` and ``PRIOR_VALID``, a budget of 256, the other fit settings at
their reset values, 200 records per radar within 60 degrees of azimuth and 5
degrees of elevation, and 0.05 m/s of Doppler noise. The car drives straight
at 20 to 30 m/s, and ``PRIOR_SPEED`` holds the true speed. The truck radar
sees 95 % truck at 0.9 of the car's speed, and the other radars a static
world with 10 % movers. The turned-mount scenes use the same layout and
settings without the truck, at the speed of the test, and one radar's true
mount yaw differs from its ``MOUNT_YAW`` by the angle of the test.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``top_relabel_truck_3d``, ``top_relabel_truck_2d``
     - A truck on radar 2: ``VX`` within 0.02 m/s of the truth, five sensors
       in the twist, S = {2}, ``PRIOR_REJECTED`` on radar 2 and its labels
       right (``truth:2``)
   * - ``top_relabel_truck_front``
     - The truck on radar 0, the first sensor of the frame
   * - ``top_relabel_two_trucks``, ``top_relabel_four_corners``
     - Trucks on radars 1 and 2 (S = {1, 2}, 3-D) and on the four corner
       radars (S = {1, 2, 3, 4}, 2-D, twist from the front and rear radars)
   * - ``top_relabel_truck_60_off``
     - 60 % truck and a prior 0.5 m/s above the truth: the prior is not
       rejected, S is empty and six sensors enter the twist
   * - ``top_relabel_truck_80_off``
     - 80 % truck and a prior 0.5 m/s below the truth, 2-D. The static world
       holds only 20 % of radar 2's records, below ``LOW_CONS`` (77/256), so
       the radar is low-consensus, keeps the prior and is labeled against it
       in its first pass. Five sensors enter the twist with ``VX`` within
       0.02 m/s, and radar 2 forms L (S = {2}) and is labeled again against
       the twist's prediction, its labels right
   * - ``top_relabel_truck_80_off_3d``
     - The same in 3-D with the prior 0.5 m/s above the truth
   * - ``top_relabel_turned_3d``
     - Radar 1 at 51 degrees with ``MOUNT_YAW`` at 45, 35 m/s. It rejects the
       prior, stays usable and is left out by the vote (O = S = {1}), five
       sensors enter the twist with ``VX`` within 0.02 m/s, and it is labeled
       again against its own velocity with the labels of its first pass,
       which are right
   * - ``top_relabel_turned_2d``
     - The same checks in 2-D at 38 m/s with radar 3 turned by 6.5 degrees
       (O = S = {3})
   * - ``top_relabel_turned_low_consensus``
     - Radar 1 turned by 5 degrees in 2-D at 30 m/s, low-consensus with the
       prior kept, as about half the seeds of this scene leave it. It forms
       L (S = {1}) and is labeled again against the overall best hypothesis
       of its own fit, its labels right
   * - ``top_relabel_truck_ground``
     - Two ground frames of a level road drive with the six-radar layout and
       the prior at the true speed, with a vehicle alongside that fills 90 %
       of the left side radar's list at 0.9 of the car's speed. The radar must
       be the only sensor of S, its labels right against the truth, at least
       20 of its road returns and none of its vehicle returns marked
       ``GROUND``, and its plane valid with a height within 0.05 m of the
       true road. The second frame starts from the seed of the first
   * - ``top_relabel_wrong_prior_follower``
     - Two radars (front and rear) at 40 m/s with the prior at 0 and a
       vehicle at the car's own speed in 40 % of the rear radar's view. The
       rear radar keeps the wrong prior without confirming it and is left out
       with the keep group (S = {1}), and its labels are right against the
       twist
   * - ``top_relabel_wrong_prior_five``
     - Six radars at 25 m/s with the prior at 0 and a vehicle at the car's
       own speed beside five of them, so that one radar rejects the prior and
       none confirms it. The twist comes from that radar, and the other five
       are labeled again (S = {0, 1, 2, 3, 5})
   * - ``top_relabel_low_unconfirmed``
     - A side radar (0) and the front radar (1) at 20 m/s with the prior at
       the true speed. A truck at 8 m/s fills 95 % of the side radar, which
       rejects the prior and gives the twist alone, and traffic fills 75 % of
       the front radar, which is low-consensus and keeps the prior (R = 1,
       K = 0). No sensor confirms the prior, so O, L and S are empty and the
       front radar keeps its first labels, which are right
   * - ``top_relabel_crossing_turned``
     - A truck crossing at 2.35 m/s, 85.5 degrees left of the heading, fills
       95 % of the front left radar (1) at 15 m/s. Its fit is the prediction
       turned by about 9 degrees, so the radar, left out by the vote
       (O = S = {1}, R = 1, K = 5), is labeled again against its own
       velocity with the labels of its first pass. The simulation compares
       the block with the model and then fails on the truth of those labels
       (7 of 194 right), a limit that the microarchitecture specification
       states (Fusion, Relabel set). A listed known failure
   * - ``top_relabel_rerr_first``, ``top_relabel_rerr_last_beat``
     - A read error on the first burst, and on one beat of the last burst,
       of a second read: ``READ_ERROR`` and ``ERR_RRESP``, no second label
       write, and the labels of the first pass in memory
   * - ``top_relabel_werr``
     - A write error on a burst of a second label write: ``WRITE_ERROR`` and
       ``ERR_BRESP``
   * - ``top_relabel_reset_relist``, ``top_relabel_reset_relabel``
     - Reset in the second read and in the second label writes, with an APB
       read in the first cycle after reset and random initial values, then a
       clean frame
   * - ``top_relabel_busy``
     - A START in the second read and another in the second label writes,
       both ignored and counted (``ERR_BUSY`` 2)
   * - ``top_relabel_determinism``
     - The four-corner scene under the fast, stall and lat64 timings, each
       run against the model and equal to the first
   * - ``top_relabel_latency``, ``top_relabel_latency_odd``,
       ``top_relabel_latency_five``
     - 6 x 4,096 detections, 3-D, budget 256 without early stop, read latency
       64, with trucks on the four corner radars (S = {1, 2, 3, 4}), trucks
       on radars 1, 3 and 5 (S = {1, 3, 5}) and a wrong prior kept by five
       radars (S = {0, 1, 2, 3, 5}), against the requirement's 150,000 cycles
   * - ``top_relabel_latency_prior_movers``
     - The same frame at 20 m/s with every fit register and ``SEED`` at
       reset and no outliers. Movers at the velocity that a prior 2.5 m/s
       above the true speed predicts fill 35 % of radars 0 to 4, which keep
       the prior without confirming it, while the rear radar rejects it and
       gives the twist alone (R = 1, K = 0) with ``VX`` within 0.002 m/s.
       S = {0, 1, 2, 3, 4}
   * - ``top_relabel_latency_low_cons``
     - A truck fills 80 % of radars 0 to 4, which are low-consensus and keep
       the prior at the true speed. The rear radar confirms it and gives the
       twist (R = 0, K = 1) with ``VX`` within 0.005 m/s, and the five radars
       form L (S = {0, 1, 2, 3, 4})
   * - ``top_relabel_latency_draws``
     - The frame of ``top_relabel_latency_five`` with ``SPREAD_COS`` at 16.5
       degrees, which rejects about 60 % of the minimal sets. Every fit draws
       at least 950 of its 4 ``BUDGET`` set attempts up to its last scored set
       (972 to 1,024 in the model, with 2,916 to 3,072 random reads) and still
       scores 250 to 256 hypotheses (O = S = {0, 1, 2, 3, 5})
   * - ``top_relabel_gnd_latency_odd``, ``top_relabel_gnd_latency_five``,
       ``top_relabel_gnd_latency_prior_movers``,
       ``top_relabel_gnd_latency_low_cons``, ``top_relabel_gnd_latency_draws``
     - The frames of the tests without ``gnd_`` with the ground plane on and
       the calibration with correction on, the second frame STARTed at once
       after ``FRAME_DONE``, as ``top_gnd_latency`` runs them
   * - ``top_relabel_narrow_curve_2d``, ``top_relabel_narrow_curve_3d``,
       ``top_relabel_narrow_curve_fast``
     - Two radars (front and front left corner) within 2 degrees of azimuth
       and 0.25 degree (sigma) of elevation, 120 records each, 5 % movers, a
       budget of 64, ``SPREAD_COS`` of 0.5 degree, no prior, 15 to 25 m/s in
       a curve of 4 to 8 degrees per second: vy held or within 0.1 m/s of the
       truth, and ``VX`` within 0.05 m/s
   * - ``top_relabel_narrow_curve_prior``
     - The same with the prior: the yaw rate held at ``PRIOR_YAW`` and vy
       within 0.05 m/s
   * - ``top_relabel_front_curve``
     - The front radar alone in a curve without a prior: vy held or within
       0.1 m/s, and the model's ``TWIST_STATUS`` with bit 21 for the kept vx
   * - ``top_narrow_corner_curve_vy``
     - In ``top.list``. The scene of ``top_narrow_corner_curve`` with vy held
       or within 0.05 m/s of 0

The latency figures of these tests are given with the other latency tests in
Test groups.

``make relabel-sweep`` (``dv/tests/relabel_sweep.py``) runs 680 generated
scenes through the model and counts, for each class of scenes and each
expectation, the scenes that break it. A figure passes when no scene breaks
it. The expected S of a scene follows the rule of the relabel set, applied to
the model's flags, twist and fits. The long-group tests
``top_relabel_truck_sweep_1`` to ``_4``, ``top_relabel_turned_sweep_1`` to
``_4`` and ``top_relabel_curve_sweep_1`` and ``_2`` run the same scenes
through the block, one frame each from reset, and compare every frame with
the model.

.. list-table::
   :header-rows: 1
   :widths: 24 32 44

   * - Class
     - Scenes
     - Expectations
   * - ``truck_exact_2d``, ``truck_exact_3d``
     - 60 each, 90 % to 100 % truck on radar 2, exact prior
     - ``VX`` within 0.02 m/s, five sensors in the twist, S = {2},
       ``PRIOR_REJECTED`` on radar 2, its labels right
   * - ``truck_60_off``, ``truck_80_off``
     - 60 each, half of them 2-D, 60 % or 80 % truck, prior up to 0.5 m/s off
     - ``VX`` within 0.02 m/s, S by the rule, radar 2's labels right
   * - ``turned_2d``, ``turned_3d``
     - 120 each, one radar 2 to 8 degrees off its ``MOUNT_YAW`` either way,
       20 to 40 m/s, prior at the true speed
     - S by the rule. A turned radar in S is labeled again against its own
       velocity, one left out by the vote gets the labels of its first pass
       again, and one out of the twist has its labels right
   * - ``curve_2d``, ``curve_3d``
     - 100 each, the narrow curve scenes above
     - vy held or within 0.1 m/s of the truth

On the model 29 figures pass, none fails, and one is a listed known failure.
In ``truck_exact_3d`` one scene of 60 (seed 11016) has ``VX`` 0.0246 m/s from
the truth. With elevations within 5 degrees the fused pitch rate rests on
noisy vertical components and passes about 0.025 m/s into vx through the
mount heights, while every radar's refined vx is within 0.009 m/s. The checks
of a turned radar depend on its role, and the turned classes hold these
scenes of each role, none of which breaks a check:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Class
     - Turned radar left out by the vote
     - Turned radar low-consensus with the prior kept
   * - ``turned_2d``
     - 35
     - 28
   * - ``turned_3d``
     - 72
     - 3

In the other scenes the turned radar is in the twist, where only S is
checked. A model without the relabel passes and the hold breaks the S and
label checks in every scene of the exact classes and the vy check in every
curve scene, so the sweep tells the behaviours apart.

The tests below were run in the simulator against an RTL in which each
refinement follows its fit without overlapping the next one and the relabel
set is O alone, with the expectations of the model of this tree. Every one of
them fails there except ``top_relabel_low_unconfirmed``:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Result on the earlier RTL
   * - ``top_relabel_truck_80_off``
     - Label 0 of sensor 2 has ``GROUND_VEL`` 1373 where 1401 is expected,
       and the second read (read burst 81) never comes
   * - ``top_relabel_truck_80_off_3d``
     - Label 0 of sensor 2 has ``GROUND_VEL`` 6427 where 6260 is expected,
       and read burst 81 never comes
   * - ``top_relabel_turned_3d``
     - Label 0 of sensor 1 has ``CLASS`` 1 where 0 is expected
   * - ``top_relabel_turned_2d``
     - Label 0 of sensor 3 has ``GROUND_VEL`` -32 where -14 is expected
   * - ``top_relabel_turned_low_consensus``
     - Label 0 of sensor 1 has ``CLASS`` 1 where 0 is expected, and read
       burst 81 never comes
   * - ``top_relabel_turned_sweep_1`` to ``_4``
     - A mismatch in 138 of the 240 scenes, exactly those whose turned radar
       is out of the twist
   * - ``top_relabel_crossing_turned``
     - 201 words wrong
   * - ``top_relabel_latency_five``, ``top_relabel_gnd_latency_five``
     - 151,297 and 155,212 cycles
   * - ``top_relabel_latency_prior_movers``,
       ``top_relabel_gnd_latency_prior_movers``
     - 151,591 cycles, and 155,493 and 155,496 cycles
   * - ``top_relabel_latency_low_cons``,
       ``top_relabel_gnd_latency_low_cons``
     - Label 0 of sensor 0 has ``GROUND_VEL`` 7932 where 7933 is expected,
       and read burst 1543 never comes, in 119,608 cycles, and in 123,519 and
       123,510 cycles with the ground plane
   * - ``top_relabel_latency_draws``, ``top_relabel_gnd_latency_draws``
     - 156,286 cycles and a mismatch in ego word 7 (``TWIST_STATUS``), and
       160,168 and 160,165 cycles with the ground plane
   * - ``top_relabel_low_unconfirmed``
     - Passes, because that RTL forms no L. A model that forms L beside a
       twist from the reject group that no sensor confirms gives S = {1}
       and 80.2 % of the front radar's labels right, so the test fails
       against it

Against the RTL of the specification before the relabel passes and the hold,
every other ci test of this section failed in the simulator, with a label,
``VY`` or ``TWIST_STATUS`` mismatch, an armed error response that was never
sent or a second read that never came, except ``top_relabel_truck_60_off``
and ``top_relabel_narrow_curve_prior``, where those rules do not act.

Mount-yaw monitor sequences
---------------------------

The ``fus_mon4_*`` and ``fus_mon6_*`` tests run a frame sequence through the
whole block, a new scene in every frame, with radars in 2-D at 30 m/s, 96
detections per radar and a budget of 64 hypotheses. Every frame's memory image
and read-outs must match the model bit for bit. The four-radar layout has a
front radar (sensor 0), a rear radar (1) and a left and a right side radar (2
and 3). The six-radar layout has a front radar (0), the front left and front
right corners (1 and 2), the rear left and rear right corners (3 and 4) and a
rear radar (5).

In the single-error tests one radar is turned from its ``MOUNT_YAW`` by 1 or
0.5 degree, ``ALPHA_SHIFT`` is 2 and ``MONITOR_THR`` is half of the error (91
or 45 binary-angle units). A constant error reads above that threshold from
frame 3 and the average holds 94 % of it after frame 10. The tests therefore
check from frame 4 of 10 that the turned radar is flagged and that every other
radar's ``R_YAW_ERR`` is below a quarter of the turned radar's. In every frame
the turned radar must be the model's suspect and no correct radar may be
flagged. A name ends in ``prior`` (``PRIOR_VALID`` set,
the prior equal to the true twist) or ``no_prior``, and in ``1deg`` or
``half_deg``. The ``1deg`` tests run in the ci group and the ``half_deg``
tests in the long group.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Tests
     - Layout
     - Turned radar
     - Yaw rate
   * - ``fus_mon4_straight_*``
     - four radars
     - front (0)
     - 0
   * - ``fus_mon4_curve_*``
     - four radars
     - left side (2)
     - 3 deg/s
   * - ``fus_mon6_straight_*``
     - six radars
     - front (0)
     - 0
   * - ``fus_mon6_curve_*``
     - six radars
     - rear left (3)
     - 3 deg/s

In every frame of these tests every radar is predicted from the other radars,
so the prior is never used and the ``prior`` and ``no_prior`` variants differ
in the fit only. The prior is exercised by the centreline tests
(``fus_misalign_front`` and the others with two radars), the model self-test
and the unit tests. ``fus_mon4_side_share`` turns the left side radar by 1
degree in scenes where the twist of the other three radars carries more than
the side radar's own error into the front radar's prediction.

Two radars are turned in ``fus_mon6_two_off`` (front 1 degree, rear right
-0.7 degree, with prior, straight) and ``fus_mon6_two_off_curve`` (front 1
degree, rear left -0.7 degree, without prior, 3 deg/s), each over 12 frames
with ``MONITOR_THR`` 91. Until the corner's read-out passes ``MONITOR_THR``,
the tests check that the corner is in the prediction set of every correct
radar. From the next frame on, both turned radars must be flagged or the
suspect, and no prediction set of a correct radar or of the other turned
radar may hold them. The front radar must be flagged from frame 4 and no
correct radar in any frame. In the last three frames the corner must read
within 15 % of its own error (127) and every correct radar below a quarter of
the corner. The model gives the following ``R_YAW_ERR`` values (binary-angle
units, 182 to the degree), as the preparation of the two tests prints them in
``make test``. The corner passes ``MONITOR_THR`` at frame 5 in both tests, so
the largest share of its error on a correct radar is reached there.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Radar
     - ``fus_mon6_two_off`` frame 5
     - frame 12
     - ``fus_mon6_two_off_curve`` frame 5
     - frame 12
   * - front, error -182
     - -138
     - -177
     - -139
     - -177
   * - front left
     - -5
     - -4
     - -2
     - -1
   * - front right
     - -5
     - 3
     - -11
     - -1
   * - rear left
     - -52
     - -3
     - 97 (error 127)
     - 122 (error 127)
   * - rear right
     - 98 (error 127)
     - 123 (error 127)
     - -59
     - -11
   * - rear
     - -47
     - -9
     - -56
     - -5

Until the corner is flagged, the correct rear radars carry up to about half of
its error with the opposite sign, so a ``MONITOR_THR`` below that share would
flag them.

Five more tests take the cases of the review of the monitor rule, each from a
cold start. In ``fus_mon6_missing_prior`` and ``fus_mon6_missing_no_prior``
the rear right corner (4) is missing from frame 1 on, because ``ENABLE`` is
clear in its descriptor, and the rear left corner (3) is turned by 1 degree.
``fus_mon4_missing_prior`` has the right side radar (3) missing and the left
side radar (2) turned by 1 degree, with the prior. ``fus_mon4_level_3d`` runs
the four radars with ``FIT3D`` set, every ``MOUNT_Z`` at 0.5 m, an elevation
spread of 10 degrees, no prior and the front radar turned by 1 degree. The two
side radars share one X position, so their set fails the pitch-rate pivot. In
every frame whose suspect is the front radar, the test checks that the rear
radar is predicted from the two side radars with the pitch-rate pivot failed.
These four tests make the checks of the single-error tests, and the missing
radar must not be usable and must read 0 in every frame. In the model the
turned radar reads -123 to -174 from frame 4 on, and no correct radar reads
more than 8 in any frame.

``fus_mon4_three_usable`` has the right side radar missing and the front radar
turned by 1 degree, so three radars are usable. ``PRIOR_VALID`` is clear in
frames 1 to 5 and set in frames 6 to 10. Without the prior every average must
keep its value, and every ``R_YAW_ERR`` must read 0 as after reset. With the
prior the average of every usable radar must change in every frame. No correct
radar may be flagged in any frame.

Run on their own by ``dv/run_tests.py`` at two jobs, as ``make test`` runs
them, the five tests take 23 s of wall time (10 frames each, 96 detections per
radar).

``make model-test`` also runs ``dv/model/monitor_float.py``. It takes the
refined sensors of every frame of these tests from the model and works the
monitor out again in float64. Every candidate average A(c, s) and every new
average must agree with the model's within 1.01 binary-angle units, the
chosen predictions must come from the same source, the suspect must be the
same unless the two smallest scores are within 2 units, and the read-outs of
a float64 chain of averages must agree within 2.5 units.

The noise sweep ``dv/model/monitor_sweep.py``, also run by ``make model-test``,
runs the model alone over 40 seeds of the four- and the six-radar layout, 8
frames each, with 64 detections per radar, 0.05 m/s Doppler noise,
``ALPHA_SHIFT`` 2, no prior and one radar turned by 0.5 degree (the left side
radar of four, the rear left corner of six). ``MONITOR_THR`` is 45, half of the
error, and the sweep fails when a correct radar is flagged in any frame. In
``make model-test`` it takes about 30 s, no correct radar was flagged and the
turned radar was flagged within 8 frames in each of the 80 runs.

Twist filter
------------

The filter has its own transaction model (``dv/model/kf.py``). It takes an
ordered list of events (IMU beats as they transfer, accepted STARTs with the
new active filter settings, the frame's twist hand-over, the ego record's write
response, a timeout and the record write responses) and gives the filter
records in write order, the counters, ``KF_STATUS``, the interrupt pulses and,
for every accepted sample and every update count, the output beat that sample
gets with that count. The twist hand-over of a frame comes from the frame
model (``dv/model/hem_model.py``), whose fusion result carries the twist
solve's information matrix and vector, its held mask and its failed pivots.
The drive generator (``dv/model/drive.py``) gives the IMU samples of a
generated drive (truth, biases and noise, timestamp faults) and the truth at
any time. ``make model-test`` runs the model's self-test
(``dv/model/kf_selftest.py``), and ``make kf-accuracy`` compares the model
with a float64 filter and with the truth of generated drives.

The top-level testbench drives the IMU stream from ``dv/tb/hem_imu_bfm.sv``
and takes the output stream in ``dv/tb/hem_kf_sink.sv``. The source sends
beats from a file in order, with a random gap after every beat, only up to the
beat that the script has released, so a test can stop and restart the stream
and hold a beat back until a START has been written. It can also release
beats at the next reset, so a beat is offered in the first cycle after it.
The sink takes every beat and records it, with random backpressure and long
hold-offs of ``m_kf_tready``. Both check the stream handshake (payload stable
while waiting) and that the block keeps ``s_imu_tready`` and ``m_kf_tvalid``
low in reset. The testbench collects every write burst into the filter
record region in write order, excludes that region from the frame's image and
burst checks, and counts the record write responses. An error response can be
armed at a chosen record's address. With the source idle and the filter
disabled, every other test runs as before.

``dv/tests/prep_kf.py`` builds a test from a drive and a sequence of frames.
Each frame's scene comes from the scene generator with one or two radars and
short lists, with the truth's speed and yaw rate at the frame time (and vz and
pitch rate in 3-D). The frame model gives the frame's written image, read-outs
and twist hand-over, and the filter model runs on the events in their nominal
order. The script writes the filter registers before each START, releases the
IMU beats that arrive before it, and waits for a free queue entry where the
test needs a deterministic queue. After the last frame the testbench waits
for the queue to empty and for every record's write response. It then
compares every record word with the model's and reports the first mismatching
field by name, checks every received output beat against the model's beat of
the same sample for the beat's own ``UPDATES`` field, and reads the counters,
``KF_STATUS``, the filter bits of ``IRQ_STATUS`` and the snapshot of the quiet
current state. Because the records do not depend on the interleaving within
the ordering conditions of the interface specification, the nominal order is
enough. Where a test leaves those conditions, it holds the stream so that the
outcome is fixed, or names what it leaves unchecked. Every frame's labels, ego
record, bursts and read-outs are checked as in the other top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test (``kf_top.list``)
     - Checks
   * - ``top_kf_2d``, ``top_kf_3d``
     - Six frames beside the stream, one front radar in 2-D (yaw pivot
       failed, vz held) and two radars in 3-D, with a repeated frame time and
       a frame time before the anchor (both late)
   * - ``top_kf_determinism_axi``, ``top_kf_determinism_imu``
     - One sequence under three AXI timings, and under three IMU arrival
       timings, each run against the same model records
   * - ``top_kf_busy_back_to_back``
     - Four STARTs back to back while the anchor catches up through a backlog
       and the frame-time samples are held back: two measurements queue, two
       are dropped, and every frame stays within 150,000 cycles
   * - ``top_kf_imu_stopped``
     - IMU stopped with ``KF_TIMEOUT`` 0 (the queue fills, the third
       measurement is dropped) and with a timeout (two extrapolated updates,
       the samples that arrive later before the frame time dropped)
   * - ``top_kf_out_held``
     - ``m_kf_tready`` low for 400,000 cycles: beats dropped and counted,
       records unchanged
   * - ``top_kf_ring_near_full_timing``
     - 2 kHz, a frame every 200 ms with 40 ms of data delay (about 480
       samples in the ring), under three AXI timings
   * - ``top_kf_settings_change_timing``
     - Noise settings and gate changed at two STARTs, under two IMU timings
   * - ``top_kf_rec_bresp_err``
     - Write error on the third record, ``KF_REC_ADDR`` rewritten after each
       START: ``KF_WR_ERR``, ``KF_STATUS.WR_ERR``, ``FILTER_ERR``, no
       ``AXI_ERR`` or ``ERR_BRESP``, records at the captured addresses
   * - ``top_kf_disable_pending``, ``top_kf_disable_pending_timing``
     - A disabling START while a measurement waits (flushed, no record), and
       the same with the frame-time sample before or after the START
   * - ``top_kf_flush_during_repropagation``
     - A disabling START aimed into the re-propagation of 300 samples: the
       update's record is written
   * - ``top_kf_gap_illegal``
     - ``KF_GAP`` of 0, 2\ :sup:`31` and 2\ :sup:`32` - 1 and a misaligned
       ``KF_REC_ADDR`` refuse START, 2\ :sup:`31` - 1 and 0 with the filter
       disabled do not
   * - ``top_kf_beat_at_start``
     - Beats back to back across the enabling and the disabling START.
       ``KF_SAMPLES`` and ``KF_DROP_SAMPLE`` depend on the beat of the START
       cycle and are not compared
   * - ``top_kf_beats_around_init``, ``top_kf_snap_at_uninit``
     - A small gate with ``REJECT_MAX`` 1, so the filter is uninitialized and
       initialized again in turn: every beat near those changes, and the
       snapshot words read zero after each rejection once it is processed
   * - ``top_kf_catchup_tready``
     - A catch-up through 320 samples with a new sample every 2,000 cycles:
       no beat is held off longer than 1,500 cycles in the first 150,000
   * - ``top_kf_timeout_during_catchup``
     - The same with ``KF_TIMEOUT`` 20,000 cycles: no timeout
   * - ``top_kf_ring_advance_before_start``
     - 700 ms without a START at 1 kHz: ring advances, then a frame time
       before the anchor (late) and one after it
   * - ``top_kf_reset_mid_stream``, ``top_kf_first_cycle``
     - Reset with both streams, a measurement and a frame in flight, then
       reset values and a clean sequence; an APB access and an IMU beat in
       the first cycle after reset, the beat discarded
   * - ``top_kf_latency``
     - ``top_latency``'s frame (6 x 4,096 detections, 3-D, budget 256, read
       latency 64) with the filter enabled and a 1 kHz stream running, against
       the requirement's 150,000 cycles
   * - ``top_kf_short_stream``
     - Two frames of one radar with 16 detections beside 40 samples: the
       second frame's update, its record, the beats of its re-propagation and
       the snapshot. ``make netlist-sim`` runs the same scene on the netlist

The exact-cycle cases of the review (a beat in the cycle in which the active
copies change, and a snapshot read in the cycle in which the filter becomes
uninitialized) cannot be aimed from the block's ports, and the plan review's
cases F2, F4, F5 and F9 need drives and faults that a scene from the scene
generator cannot match (a lateral velocity, a grade). These are unit tests of
the filter, named in the design review's tables and below.

Filter unit tests
~~~~~~~~~~~~~~~~~

The filter's unit testbench (``dv/unit/kf/hem_kf_tb.sv``) drives ``hem_kf``
alone. An IMU source sends beats with random gaps, a sink takes the output
stream with random backpressure, a frame driver pulses ``frm_commit`` with the
filter settings and then ``fus_done`` with the frame's twist hand-over and
``dma_ego_done``, and a record responder takes the filter records with a
random delay and answers with chosen write errors. ``dv/unit/kf/kf_vectors.py``
builds each scene from a generated drive, runs the model, and refuses a scene
whose model run does not exercise its case (for example no flush in
``kf_disable_pending``). Before each START, hand-over, ego-record pulse or
timeout, the frame driver waits until the filter has judged the beats that the
model had judged by then, so the events reach the filter in the model's order.
The testbench compares every record word, every output beat with the model's
beat for its own ``UPDATES`` field, the snapshot, the counters, ``KF_STATUS``
and the interrupt pulses, and names the first mismatching field. A snapshot
taken while the current state stands at the frame time of a timeout update,
with no sample after it, is compared with that frame's record words. The
scenes of ``dv/unit/kf/kf_gaps.py`` (``dv/tests/lists/kf_gaps.list``, names
beginning with ``kf_gaps_``) reach the steps of the filter program and of the
sequencer that the generated drives seldom reach. They build the twist
hand-over of chosen radar subsets and information shapes with the fusion
model, so that every held and failed set that fusion can hand over is reached.
Two instructions of the filter program clear the row entry of a held vy or
yaw rate. No legal sequence executes them, because fusion holds vz and pitch
rate together or nothing, and ``dv/coverage/kf_program_exclusions.txt`` lists
them with that reason.
The scenes of ``dv/unit/kf/kf_late.py`` (``dv/tests/lists/kf_late.list``)
check the lateness, timeout and anchor rules around a measurement that waits
at the head of the queue. For them the record responder can stop taking
records from a point that the model also marks, so that a finished record
stays in the filter's record buffer, and the frame driver can wait until
``KF_STATUS`` shows the model's word at points where the specification fixes
it (the anchor held at a frame time, the queue and the ring count).
The tests of ``dv/tests/lists/kf_unit.list``, ``kf_gaps.list`` and
``kf_late.list`` are:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``kf_basic_2d``, ``kf_basic_3d``
     - Generated drives of a few seconds in 2-D and 3-D
   * - ``kf_backpressure``
     - Output held off for long stretches: beats dropped and counted
   * - ``kf_imu_stopped``
     - IMU stopped with a measurement pending: timeout extrapolation
   * - ``kf_ring_full``, ``kf_ring_advance``
     - Anchor held at a committed frame time with a full ring (``tready``
       falls, no sample lost), and no measurement for more than 512 samples
   * - ``kf_time_restart``, ``kf_time_wrap``, ``kf_backward_repeated``
     - Timestamp restart (time-base reset), wrap, backward and repeated
       samples
   * - ``kf_front_yaw_failed``, ``kf_vz_held_3d``
     - One front radar with its yaw pivot failed in a turn, and 3-D frames
       with vz held (pseudo-measurement)
   * - ``kf_settings_change``
     - Noise settings and gate changed between frames under two IMU arrival
       timings, records identical
   * - ``kf_record_wr_err``, ``kf_disable_pending``, ``kf_repeated_frame_time``,
       ``kf_queue_full``, ``kf_gate_reinit``
     - Record write errors, a disabling START with an update pending, a frame
       time repeated while the first measurement at it waits, a third
       measurement while two wait, and ``REJECT_MAX`` rejections followed by
       a re-initialization
   * - ``kf_reset_mid_stream``
     - Reset in mid-stream and an IMU beat in the first cycle after it
   * - ``kf_cycles``
     - Engine cycles of an anchor step (under 1,500) and of an update with
       512 re-propagated samples (under 100,000), from ``eng_start`` to
       ``eng_done`` of the hand-over to the engine
   * - ``kf_gaps_reinit``
     - A rejection with ``REJECT_MAX`` 0 (read as 1), a frame without a
       usable radar while uninitialized (not applied) and while initialized
       (pseudo row alone), the re-initialization and its first update, two
       rejections with ``REJECT_MAX`` 2, and a disabling START that clears
       the re-initialization mark
   * - ``kf_gaps_held_2d``, ``kf_gaps_held_3d``
     - Updates with every held and failed set of 2-D and 3-D frames: one,
       two or four radars, no radar, radars that see only along x (vy
       fails), radars that cannot tell vz from vx (vz fails in 3-D) and
       radars fitted in 2-D in a 3-D frame (vz and pitch rate held).
       Initializations from several of them, each followed by its first
       update, after a disabling START
   * - ``kf_gaps_timeouts``
     - An initialization by timeout, an extrapolation cut at ``KF_GAP``
       followed by a time-base reset when the stream resumes, and a rejected
       update by timeout whose earlier samples arrive afterwards and are
       dropped
   * - ``kf_gaps_time_base``
     - Forward and backward steps of exactly ``KF_GAP`` (accepted and
       dropped) and of one tick more (time-base resets), a reset that flushes
       a queued measurement, a reset that clears the re-initialization mark,
       and a frame time inside a 100,000-tick sample interval
   * - ``kf_gaps_partial``
     - 3-D frame times one tick after, one tick before and inside a sample
       interval, so that the frame-time sample stays in the ring, with noise
       settings and ``KF_TICK`` changed between frames
   * - ``kf_late_after_no_origin``
     - A measurement queued without a time origin, with a frame time of an
       old time base, and a START after the first sample with an earlier
       frame time. In one phase the first measurement still waits for the
       held record buffer at that START, in the other it has gone. Neither
       phase has a late measurement, and the records and counters are the
       same
   * - ``kf_timeout_flushed``
     - A timeout that fires and extrapolates while the record buffer is held,
       after which the measurement is flushed before its update, by a
       disabling START in one phase and by a time-base reset in the other. No
       later record carries ``TIMEOUT`` and ``KF_TIMEOUTS`` stays 0
   * - ``kf_anchor_behind_late_head``
     - A late measurement waits at the head for the held record buffer while
       the one behind it holds the anchor at its frame time and the ring
       fills to 512 (``KF_STATUS`` shows ``HOLD``, two queued and 512). The
       ring advances only after the release

The tests of ``dv/tests/lists/kf_cycle.list`` aim one event at a chosen cycle
of another. Their scenes come from ``dv/unit/kf/kf_cycle.py``, and the
testbench runs them with fixed timing: each beat is offered 300 cycles after
the one before, each frame event as soon as the filter has judged what the
model had judged, each record is taken two cycles after it is offered, and
the output stream is always ready. A test runs one phase for each offset, with
a reset between phases, and every phase compares the records, the beats, the
counters, ``KF_STATUS`` and the interrupt pulses with the model. The offset is
the cycle of the aimed event less the cycle of the reference event, both
counted where ``frm_commit``, ``fus_done``, the beat's handshake or
``reg_kf_snap_req`` is sampled. The offsets are -3 to +3 unless the table
gives others.

When the reference event comes from the filter (a record offered, or the
filter becoming uninitialized), a first phase without the aimed event finds its
cycle from the ports: the first cycle of ``kf_rec_valid``, or the last cycle
with ``KF_STATUS.INIT`` set. The later phases replay the same stimulus from
reset, aim at that cycle plus the offset, and check that the reference event
falls in the same cycle again. Where the specification leaves an offset's
outcome open, the model runs both orders of the two events. The testbench takes
the order that the named counter shows once it changes after the aim, or at the
end of the phase, and checks everything against that order.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Aimed event and reference
     - Expected outcome
   * - ``kf_cycle_beat_enable``
     - IMU beat around the ``frm_commit`` of the START that enables the filter
     - Up to offset 0 the beat is discarded, from +1 it is the time origin
   * - ``kf_cycle_beat_disable``
     - IMU beat around the ``frm_commit`` of a START that disables the
       initialized filter, the queue empty
     - From offset 0 the beat is flushed or discarded. Before it, the beat
       is judged or flushed with the input FIFO (either, by ``KF_SAMPLES``)
   * - ``kf_cycle_disable_update_end``
     - Disabling START around the first cycle of ``kf_rec_valid`` for an
       update whose ego record came first, offsets -6 to +3
     - From offset 0 the record is written and the update counted. Before
       it, either that or the measurement flushed (by ``KF_UPDATES``)
   * - ``kf_cycle_snap_tb_reset``, ``kf_cycle_snap_reject``
     - ``KF_SNAP_TIME`` read around the last cycle with ``KF_STATUS.INIT``
       set, the filter uninitialized by a time-base reset, or by a rejection
       with ``REJECT_MAX`` 1
     - Before it the last state (matched with the model's beat), at it the
       last state or zeros, after it zeros
   * - ``kf_cycle_timeout_origin``
     - The first beat after the time-origin sample, at or after the frame
       time, around ``fus_done`` plus ``KF_TIMEOUT`` (3,000 cycles)
     - Up to -1 the beat is the frame-time sample and no timeout happens.
       From +1 the timeout extrapolates from the time-origin sample (``INIT``,
       ``APPLIED``, ``TIMEOUT``). At 0 either (by ``KF_TIMEOUTS``)
   * - ``kf_cycle_timeout_rule``
     - A late measurement at the head of the queue waits for the record
       buffer, its consumer held off, while the measurement behind it has its
       information and no sample at or after its frame time for
       ``KF_TIMEOUT`` (4,000 cycles) plus 500 cycles. The IMU resumes 300
       cycles after the consumer is released
     - The measurement behind times out while the consumer holds (``TIMEOUT``
       in its record, ``KF_TIMEOUTS`` 1, the beats up to its frame time
       dropped)

In the simulator and in Verilator (``make test``, ``SIM=verilator``) the free
offsets came out the same way. A beat taken one cycle before a disabling START
was flushed with the input FIFO, and one taken two or three cycles before it
was judged. A disabling START four or more cycles before the record was
offered flushed the measurement, and one three cycles before or later let its
record be written. The beat in the cycle in which the timeout would be reached
(offset 0) stopped the timeout. ``kf_cycle_snap_tb_reset`` and
``kf_cycle_snap_reject`` fail at offset +1 and are listed as known failures:
a read in the first cycle with ``KF_STATUS.INIT`` clear latches the last state
instead of zeros, and zeros follow one cycle later. ``kf_cycle_timeout_rule``
fails as well and is listed: the filter's timeout count follows the head of
the queue, so the measurement behind the late one starts counting only after
the release, and the beat at its frame time arrives first. Its record then
lacks ``TIMEOUT`` and ``KF_TIMEOUTS`` stays 0.

The engine's own testbench (``dv/unit/kf_engine/``, ``kf_engine.list``) runs
random job sequences (``kf_engine_random``) and the 512-step update
(``kf_engine_budget``) on ``hem_kf_engine`` alone against the generator's
interpreter of the same program. It checks that the engine executes its
program, while the arithmetic of the program is checked against the reference
model by the tests above and by ``gen_kf_program.py --check`` in
``make model-test``.

The list scheduler of the generator orders the program so that an
accumulation never waits for its operand, so the engine's hold of such an
instruction is never used by the shipped program. ``kf_engine_in_order``
(``kf_engine_order.list``) runs 600 random jobs on the same engine built with
the program in written order, where most operations follow the ones they
read and wait for them. Its prep writes that program to
``build/kf_engine_in_order/``, ahead of ``rtl/include`` on the include path,
and the expected words come from the interpreter of the same program. The
anchor cycle limit is not checked in this order, and the test stays out of
the coverage build because the second program table would count as RTL lines.

The filter and the calibration step run on one shared engine,
``hem_float_engine`` (see Float program engine in the microarchitecture
specification). In the project simulator ``kf_engine_budget``,
``kf_engine_random``, ``cal_engine_budget`` and ``cal_engine_random`` print the
same cycle counts for every job and step on the shared engine as on the two
engines of release 1.2 (63,227 cycles for the update, copy, 512 current steps
and output of the budget test, and 3,499 for the longest calibration step).
The ci tests of ``kf_unit.list``, ``kf_engine.list``, ``kf_cycle.list``,
``kf_gaps.list``, ``kf_late.list``, ``cal_unit.list`` and
``calibration_engine.list``, run in Verilator with ``dv/run_tests.py --sim
verilator --coverage``, execute every filter job at 100% of the instructions
it reaches (34 tests, all 25 conditional instructions seen both ways) and all
2,077 calibration instructions in 1,175 steps (the nine calibration unit
tests). ``make coverage`` in ``.ci/run`` on commit b88e187 measures the filter
program at 100% in every job and the calibration step at 100%.

``kf_accuracy_short`` (``dv/tests/lists/kf_drive.list``) plays a 6 s drive
with a 2 s radar outage through ``dv/unit/kf/hem_kf_drive_tb.sv`` and requires
the RTL records and counters to equal the model's. ``make kf-accuracy`` plays
the long drives the same way (a 60 s drive with a 30 s radar outage and six
30 s drives) and then compares the records with the float64 filter and the
truth.

Mount autocalibration
---------------------

The calibration has its own bit-accurate model (``dv/model/cal.py``). A unit
after reset is ``new_unit()``. Each accepted START goes through ``start()``
with the frame's active settings and clear mask, which gives the correction in
use, ``cal_corr_apply`` and ``cal_misaligned``, and ``step()`` takes the
frame's per-sensor inputs in the encodings of the hand-overs and gives the
read-outs, the corrections and the record beats after the step.

Calibration unit tests
~~~~~~~~~~~~~~~~~~~~~~

The unit testbench (``dv/unit/cal/hem_cal_tb.sv``) drives ``hem_cal`` alone
through the ports of its port table. A frame driver plays the frame
controller, the DCU, the refiner and fusion. It changes the active copies and
``reg_cal_clear`` at the frame's START, pulses ``frm_setup_start`` once no step
runs, gives ``dcu_cal_geom`` some cycles later, pulses ``ref_done`` for every
configured sensor with random gaps, and then ``fus_done`` with the references,
which it holds until the next frame's first ``ref_done``. It scrambles the
refiner, fusion and DCU outputs outside their valid windows. The ego record's
``dma_ego_done`` follows ``fus_done`` after a random delay, mostly while the
step still runs. The next frame's START then comes during the step, so the
active copies change while the step runs and the frame's ``frm_setup_start``
waits for ``cal_busy`` to fall. A record responder holds off
``dma_cal_rec_ready`` for the frame's chosen stretch and answers each record
in write order, with a chosen write error. A stretch of up to 6,000 cycles
lets a later step start while the record before it waits. The DMA's priority
for calibration records keeps that from happening in the whole block, but the
unit must still wait for the handover.

``dv/unit/cal/cal_vectors.py`` draws the frames of a scene from its seed and
runs the model frame by frame. Each sensor gets random mount angles, a true
mount error of up to 3 degrees in yaw and 2 degrees in pitch and roll, and a
reference velocity of 0.5 to 38 m/s. Its fitted velocity is the reference
turned by the true error less the correction in use, with noise, or by a
further 12 to 40 degrees of yaw for a wrong fit. The geometry is the model's
DCU geometry of the angles in use. The information matrix is a random positive
one, some below and most above the weight cap, and now and then with the
largest weight on the vertical row. The usable bit, the kind of reference, the
vertical bit and every setting are drawn per frame: ``CAL_EN``, ``CORR_EN``,
``REC_EN``, ``FORGET``, 2-D and 3-D, the sensor count, ``PRIOR_VALID`` with
lateral accelerations above and below ``CAL_ALAT``, ``STEP`` and ``LIMIT``
(with ``LIMIT`` 0 and lowered limits), ``CAL_SIGMA`` (0 among them),
``CAL_GATE``, ``CAL_EPS`` (1/4 to 2,048), ``CAL_VAR_THR`` and clears by
``CAL_CLEAR`` or by a changed mount angle. The script refuses a scene whose
model run does not reach its case.

After every ``frm_setup_start`` the testbench compares ``cal_corr``,
``cal_corr_apply``, ``cal_misaligned`` and every read-out word with the model.
At the fall of ``cal_busy`` it compares the read-outs, ``cal_corr``, ``a`` and
the misaligned bits again, and then the pulses of the step (one
``cal_steps_inc``, and one ``cal_done`` without ``REC_EN``). It checks that
``cal_busy`` rises in the cycle after ``fus_done`` of a frame with ``CAL_EN``
and stays low without it. It compares the address, the beat count and every
beat of each record at its handshake, and ``cal_done`` and ``cal_wr_err`` with
each write response. In every cycle it checks ``CAL_STATUS.WR_ERR`` against
the last response, ``BUSY`` against ``cal_busy`` and ``HOLD`` at zero, that
``cal_misaligned`` changes only after ``frm_setup_start``, and that
``cal_corr``, ``a`` and the read-outs change only then or in a step. An
assertion checks that the testbench never pulses ``frm_setup_start`` while a
step runs. A step that starts with no record waiting is timed from the rise to
the fall of ``cal_busy``, and a step of six sensors in 3-D must take under
4,000 cycles. A reset in the step checks that every output is zero, and the
model then starts from reset. A mismatch names the frame, the place and the
field. ``cal_words_in_step`` also compares every read-out word in every cycle
of the step with its value before and after its sensor's update.

The unit tests carry the bound checkers ``hem_ldl_chk``, ``hem_cal_chk``,
``hem_cal_engine_chk``, ``hem_cover_cal`` and ``hem_cover_cal_program``.
``hem_cal_chk`` is bound to ``hem_cal`` by its own binding file, with the
parameter ``REC_TAKEN_BEFORE_NEXT_STEP`` set for the top-level tests
(``dv/checkers/hem_cal_chk_bind.sv``) and clear for the unit tests
(``dv/unit/cal/hem_cal_chk_bind.sv``). The parameter states that the DMA takes
every calibration record before the next ``fus_done``, as the whole block's
DMA does, and it enables ``a_rec_not_busy`` (no record request while a step
runs). With the long hold-offs above that assertion fails in every scene but
``cal_cycles``, so the unit binding leaves it out. The other assertions run in
both bindings. ``a_rec_beats`` compares the beat count with the sensor count
of the step that ended last, which is the step that made the record even when
the next step has already started, and ``a_rec_step_waits`` checks that a
step with a record request still pending stays in its wait state.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test (``cal_unit.list``)
     - Case
   * - ``cal_random``
     - 200 frames with every setting drawn at random
   * - ``cal_modes``
     - 200 frames with more clears and mount changes, and in turn every nine
       frames a lowered ``LIMIT``, ``LIMIT`` 0, a ``CAL_CLEAR`` bit and a
       changed pitch. ``CAL_EN`` is clear in one frame of five
   * - ``cal_clamp``
     - 150 frames with ``CORR_EN`` always set, ``LIMIT`` below 0x30 and large
       steps, so updates set the ``LIMIT`` flag and ``MOUNT_MISALIGNED``
   * - ``cal_observe``
     - 60 frames of 3-D references with the vertical bit, then 60 frames in
       2-D with strong forgetting, so axes become observed and lose it again
   * - ``cal_prior``
     - 150 frames of mostly prior references in and out of turns, refused and
       taken
   * - ``cal_backpressure``
     - 100 frames with long record hold-offs and many write errors, so steps
       wait for the record of the step before
   * - ``cal_reset``
     - 100 frames with resets within the first 120 cycles of a step, from a
       random start state
   * - ``cal_cycles``
     - 40 frames of six sensors in 3-D, every one a candidate with three
       rows, for the step time
   * - ``cal_words_in_step``
     - ``cal_random``'s scene on another seed, with every read-out word
       checked in every cycle of the step

All nine tests ran in the simulator and in Verilator (``dv/run_tests.py`` with
``--only`` for each, as ``make test`` runs them) and passed in both. The
longest step of six sensors in 3-D took 3,505 cycles from the rise to the fall
of ``cal_busy`` (``cal_modes``, ``cal_clamp`` and three more, the ``longest``
line of the test log). ``cal_words_in_step`` checks that every read-out word
of a sensor changes in one cycle. A ``CAL_FLAGS`` whose ``LIMIT`` bit were
written three cycles after its other bits would hold a value that is neither
the one before nor the one after the update (``0x11`` between ``0x17`` and
``0x19``, for example), which is the mix that the contention rules of the
interface specification exclude.

Ground jobs on the calibration engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine testbench (``dv/unit/cal_engine/hem_cal_engine_tb.sv``) also runs
the ground jobs and the step of a ground frame. With ``+ground``,
``cal_engine_vectors.py`` draws drives of ground frames. Each frame runs the
pass-1 job of every sensor, the pass-2 job of every sensor whose pass 1 gave a
plane (with the held slopes of pass 1 as its mask, and new sums in one job of
five), the fused job over the valid planes, and then a calibration step with
the ground rows that the fused job left, in three frames of four as if the
frame gate passed. The sums come from weighted points near a random plane, on
a line (a failed slope pivot) or at one point, with counts below and above
``GND_MIN_COUNT``. The expected words and flags of the pass jobs come from
``plane_job`` of the ground model, those of the fused job from its
``fused_job`` and ``road_words``, and those of the step from the calibration
model with ground rows. The first drive starts with frames of no, one and two valid
planes, and the script refuses vectors that miss any of: a count below the
minimum, a failed slope pivot in pass 1, held slopes into pass 2, a fused job
with a suspect, without a valid plane and with a plane without a reference,
and ground rows used and gated. ``hem_cal_engine_chk`` checks that a ground job
and a step are never in the engine together.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test (``calibration_engine.list``, unit group)
     - Case
   * - ``cal_engine_ground``
     - 6 drives of 4 ground frames, 283 jobs and 24 steps with ground rows
   * - ``cal_engine_ground_budget``
     - 2 drives of 3 frames with six planes and six sensors in 3-D, for the
       cycles of the jobs and of the step with ground rows

Both passed in the project simulator. The longest pass-1 job took 334 cycles,
pass-2 job 718, fused job 1,839 and step with ground rows 3,619 (the summary
lines of the test log). The nine calibration unit tests and the three engine
tests of ``make test`` passed unchanged in the project simulator, with the
step of six sensors in 3-D at 3,499 cycles from ``eng_start`` to ``eng_done``
and 3,505 from the rise to the fall of ``cal_busy``, as before.

``cal_ground_frames`` (``cal_unit.list``, unit group) runs ``cal_random``'s
scene on another seed with ``+ground_frames``: ``gnd_active`` is high in every
frame, and a ground agent offers the pass jobs of every sensor (with counts
below and above the minimum and random sums) and then the fused job through
``gnd_job_valid`` and ``cal_gjob_ready``, and pulses ``gnd_fused_done`` a few
cycles after ``cal_gjob_done``, in one frame of four after ``fus_done``. The
frame driver waits for the agent before the next START. ``gnd_cal_rows`` stays
zero, so the step of a ground frame runs the table with ground rows, none of
which is taken, and every read-out, correction and record must equal the
model's as in ``cal_random``. The agent checks ``cal_gjob_valid`` of every
pass job against its count test, and ``hem_cal_chk`` checks that no job is
taken during a step (``a_gjob_ready``, ``a_gjob_not_in_step``,
``a_step_not_in_gjob``) and that the step of a ground frame starts only after
its fused job (``a_step_after_fused``). The step limit is not checked in this
test, because the step also waits for the fused job. It passed in the project
simulator with 2,354 jobs over 200 frames, 52 of them with the fused job after
``fus_done``. The values of the ground rows, ``G_CAL`` and flag bits 9:8 are
checked only at the engine (``cal_engine_ground``), not through ``hem_cal``.
``hem_cal_chk`` also checks that ``G_CAL`` moves only with a written ground
bit, by one and saturating (``a_gcal_step``). No unit test writes a ground
bit through ``hem_cal``, so that assertion is exercised only by the
top-level tests with ground rows.

Ground plane checker
--------------------

``hem_ground`` carries the bound checker ``hem_ground_chk``
(``dv/checkers/hem_ground_chk.sv``), which also binds
``hem_ground_lane_chk`` to every lane. It asserts that:

* every candidate's dx, dy and dz lie within 8,192 of zero, and every pass sum
  within 2\ :sup:`46` of zero with S0, Sxx, Syy and Szz not negative, which
  are the bounds that keep the 48-bit accumulators exact at the window limits,
* one pass runs at a time and never beside a pass job, a sensor makes at most
  two passes, and pass 2 and its job follow a pass-1 job that gave a plane,
* a pass starts only once the knee reciprocal of the frame is ready,
* an offered job and an offered record hold their fields until they are
  taken, a pass job carries the count and sums of its pass, and a fused job
  carries none,
* in a ground frame ``gnd_lab_start`` comes while ``lab_ready`` is high,
  after the sensor's last pass job and with no pass or pass job running. The
  fused job may be offered in the same cycle,
* ``gnd_half_take`` pulses for a sensor with a ground fit in a ground frame,
  the cycle after its hand-over, and for no other sensor,
* a relabel pass (``hyp_lab_relabel``) is handed over only after every
  configured sensor and ``fus_vote_valid``, for a sensor of ``fus_vote_out``,
  in ascending order,
* the fused job is offered only after the last configured sensor, the vote and
  every relabel pass, with no pass or pass job of a sensor still to come,
* the seeds change only in the two cycles of the START's clears and in the
  cycle in which the fused job is first offered,
* the ground record is offered only after the ``lab_done`` of every
  configured sensor and every relabel pass of the frame,
* no pass or job runs at ``frm_setup_start``.

The cover module ``hem_cover_ground`` (``dv/checkers/hem_cover_ground.sv``)
names a point for every rule of the unit: a sensor with and without a ground
fit, pass jobs with and without a plane and with held slopes, the seed used,
replaced by the nominal plane, refused as stray and removed after
``SEED_HOLD`` misses, the three clears, the frame gate passed and failed, a
road plane that is not valid or holds a slope, suspects, references and
ground rows, and the record with a hold-off and an error response. For the
relabel passes it names a pass with and without a ground fit, a pass 1 against
the seed of the frame start, a final plane lost and one gained against the
first pass, the fused job waiting for the vote and for the relabel passes, and
the record waiting for their labels. The lane points
(``hem_cover_ground_lane``) cover a candidate, each reason to refuse one, the
Huber weight below 1 and at its last index, and the gate floor. The lane
points, the stray seed, the seed removal, the clear by a change of the
correction use and the relabel points other than the half take read signals
inside the unit, because no port shows them.
Both files enter ``dv/checkers/checkers.f`` when the top level instantiates
``hem_ground``. The points are listed in ``dv/coverage/cover_points.txt`` for
the ground unit tests (``dv/tests/lists/ground_unit.list``), whose file list
binds both modules.

Ground plane model and tests
----------------------------

The ground unit has its own bit-accurate model (``dv/model/ground.py``). Its
``run_frame`` runs the frame model and, in a ground frame, adds the passes, the
plane and fused jobs, the ``GROUND`` label bits, the ground rows of the
calibration step and the ground record. Outside a ground frame it applies only
the ground clears and read-out clears of the START. The ground state (seeds,
miss counts, height averages, running means and counters) is carried from frame
to frame like the monitor and calibration states. ``ground_float.py`` is the
float64 reference, and ``ground_scenes.py`` generates road drives with curbs, a
guardrail, clutter, movers, body attitude and mount errors, with their truth.

Ground top-level tests
~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/prep_ground.py`` prepares the ground tests of
``dv/tests/lists/ground_top.list`` (ci group) and ``ground_long.list`` (long
group). Each frame of a road drive is run through the ground model, with the
calibration registers when the test calibrates, and the testbench compares:

* every label, with the ``GROUND`` bit, and every word of the ground record
  (reported as ground record beat and word) and of the ego record,
* the burst order, with the ground record as one burst of 2 + ``SENSOR_COUNT``
  beats after the last label burst, and the ego record address issued only
  after the ground record's write response,
* every frame read-out, every calibration read-out and the calibration
  records in write order,
* every ground read-out: ``GND_STATUS``, the three counters, the eight words
  of each sensor and the ten road words.

Expected values come from the model only. A test also checks on the model
that its scene exercises the case it is named after (for example that a
sensor had ground rows or was marked suspect) and stops otherwise. The ground
record slot changes from frame to frame, so the captured address is checked
too.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``top_gnd_3d_6s``, ``top_gnd_3d_4s``
     - Ground on in 3-D with six radars on a level road and with four radars
       under a loaded body, three frames each, with valid road planes and
       ``GROUND`` labels in every frame
   * - ``top_gnd_2d``
     - ``GND_EN`` and ``GREC_EN`` set with ``FIT3D`` clear: no ground work,
       label bit 2 clear, no ground record, ground read-outs zero
   * - ``top_gnd_sensor_2d``
     - One radar's list flat in elevation, so its fit falls back to 2-D in a
       ground frame: no ground fit for it (``G_FLAGS`` zero), planes for the
       others
   * - ``top_gnd_lists``
     - A descriptor in error, an empty list, a list read error and every list
       empty in ground frames, then the lists back
   * - ``top_gnd_toggle``
     - ``GND_CTRL`` bits 1:0 of 3, 3, 0, 1, 2 and 3 at successive STARTs on a
       drive with a pitched radar: the seeds and averages kept through frames
       that are not ground frames, records only with both bits set
   * - ``top_gnd_cal_on``, ``top_gnd_cal_off``
     - Calibration on (``CAL_CTRL`` 7, a radar off by 2 degrees in roll, with
       ground rows) and off (6) in ground frames
   * - ``top_gnd_no_road``
     - A drive without road returns: no valid plane, no road plane
   * - ``top_gnd_standstill``
     - Four radars at standstill with the calibration on
   * - ``top_gnd_g1_six_cal``
     - Six radars, two of them mis-mounted and marked suspect, ground and
       calibration on: the suspects keep their references and ground rows,
       and the calibration read-outs, ``G_CAL`` and the records after each
       step match
   * - ``top_gnd_g2_determinism``
     - One drive from reset under the fast, stall and random AXI timings: each
       run against the model, and the written image and read-outs of every run
       equal to the first
   * - ``top_gnd_g3_loaded_pitched``
     - A loaded body (pitch -0.3 degree) and one radar of four off by 2 degrees
       in pitch, four frames with ground rows for it. Its convergence is a
       figure of ``make ground-accuracy``
   * - ``top_gnd_g4_pitched_rail``
     - A front radar pitched by 2 degrees beside a guardrail 2 m to the side,
       which follows its own road from its seed after the first frame
   * - ``top_gnd_g6_bresp``
     - A write error on the ground record: ``FRAME_FLAGS`` bit 6 in the ego
       record written after it, ``ERR_BRESP``, ``GND_WR_ERR``,
       ``GND_STATUS.WR_ERR``, ``AXI_ERR``, and the status cleared at the next
       START. Writes clear ``GND_WR_ERR`` and ``GND_FRAMES``
   * - ``top_gnd_g7_full_window``
     - ``GND_RANGE_MIN`` 0 and ``GND_RANGE_MAX`` 8,192 (64 m) with road returns
       from 1 m to 70 m
   * - ``top_gnd_g11_mount``
     - ``HEIGHT_SHIFT`` 1, then ``MOUNT_Z`` of a sensor raised by 5 cm,
       ``GROUND_Z`` set to -2 cm and a ``CAL_CLEAR`` bit: the seed, miss
       count and height average of the sensor, and every height average at
       the ``GROUND_Z`` change, cleared
   * - ``top_gnd_reset_mid``
     - Reset while ``GND_STATUS.BUSY`` is set, with an APB read in the first
       cycle after reset and random initial values, then the ground reset
       values and clean frames from the nominal planes
   * - ``top_gnd_illegal``
     - Each illegal ground setting (record address bit 4 or 6 with
       ``GREC_EN``, ``GND_RANGE_MAX`` 8,193, ``GND_MIN_COUNT`` 3 and 0, and
       ``GND_MIN_COUNT`` 3 in 2-D) refuses the START, and the same registers
       with one field made legal run a frame
   * - ``top_gnd_regs``
     - Reset values and implemented bits of the ground configuration, byte
       strobes, ``PSLVERR`` on writes to the read-outs and at unmapped
       addresses, and a frame with ``GND_FRAME_GATE`` 0 that counts in
       ``GND_GATED`` and sets ``GND_STATUS.GATED``, cleared by a write and by
       the next frame
   * - ``top_gnd_seed_hold``
     - ``SEED_HOLD`` 2 with frames whose ``GND_MIN_COUNT`` 4,095 leaves no
       valid plane: one miss keeps the seeds, two in a row drop them
   * - ``top_gnd_corr_toggle``
     - ``CORR_EN`` cleared and set again after corrections have moved: the
       seeds of the corrected sensors return to the nominal plane
   * - ``top_gnd_braking_gated``
     - Hard braking moves the road plane out of the frame gate, and the step of
       that frame has no ground rows
   * - ``top_gnd_ramp``
     - A grade change 15 m ahead, with the calibration on
   * - ``top_gnd_cal_gate``
     - ``GND_CAL_GATE`` 1: ground rows rejected and counted in ``G_CAL`` bits
       31:16 and ``CAL_FLAGS`` bit 9
   * - ``top_gnd_cal_vel_gated``
     - Radar 1 turned 6 degrees in yaw with ``CAL_GATE`` 0x0100: its velocity
       rows are rejected while its ground rows update it, and ``CAL_UPDATES``
       and ``CAL_REJECTS`` both count the step
   * - ``top_gnd_level_vx_held_vz``
     - Level drive without a prior whose front radars hold vz by the trace
       floor, with the fused vx checked against the truth (a listed known
       failure)
   * - ``top_gnd_busy``
     - A START while ``GND_STATUS.BUSY`` is set is ignored and counted
   * - ``top_gnd_at_once``
     - STARTs at once after ``FRAME_DONE`` of a ground frame while its
       calibration step runs
   * - ``top_gnd_latency``
     - ``top_latency``'s frame with the ground plane on and the calibration
       with correction on, the second frame STARTed at once after
       ``FRAME_DONE`` into the same memory and ground record slot, against the
       requirement's 150,000 cycles

The long group adds ``top_gnd_determinism_six`` (six radars with the
calibration under the three AXI timings), ``top_gnd_pitched_30s`` and
``top_gnd_g3_loaded_30s`` (30 s drives, every 15th or 20th frame, with the
correction on) and ``top_gnd_standstill_long``.

Ground plane accuracy
~~~~~~~~~~~~~~~~~~~~~

``make ground-accuracy`` (``dv/model/ground_accuracy.py``) runs generated
drives of ``ground_scenes.py`` through the bit-accurate model, with four and
with six radars, and measures these targets:

* the road plane's pitch and roll within 0.1 degree and its height within
  3 cm of the truth in at least 95 % of 500 frames of each layout,
* every valid final plane within 0.005 degree and 2 mm of a float64 fit of the
  same candidates and weights,
* the ``GROUND`` bit correct for at least 98 % of the stationary returns in the
  window that lie within 1 σz of the road (bit set) or beyond 4 σz from it
  (bit clear). σz is the height noise of a return, its range times the
  scenes' elevation noise of 0.2 degree,
* with the calibration and correction on, pitch and roll errors of up to
  2 degrees on fewer than half of the radars corrected within 0.1 degree after
  30 s, the correct radars' pitch and roll corrections within 0.05 degree,
  and the height averages within 2 cm of the true height errors.

The road frames come from eight drives per layout with the calibration off:
level, pitched, loaded, roll errors, braking, standstill and a narrow sector
of road returns, with a loaded body and a pitched radar as the eighth drive
for four radars and a second pitched drive for six. The calibration figures come from four 30 s drives at 20 frames a second:
drawn errors with four and with six radars, the loaded body with one radar off
by 2 degrees in pitch (review case G3), and six radars at standstill.
``make ground-accuracy-short`` runs two drives of 30 frames per layout for the
first three targets, takes about 30 s on one core, and is part of
``make test``. A figure that misses its target is listed in
``dv/tests/known_failures.txt`` as ``ground_accuracy:NAME``. The RTL is not
run by these targets. The top-level tests compare it bit for bit with the
same model, frame by frame, so on the frames they run the RTL gives the
model's figures.

The figures below were measured by ``make ground-accuracy`` (bit-accurate
model, 504 road frames a layout in eight drives, four 30 s calibration drives).

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Figure
     - Target
     - Result
   * - Road plane, four radars
     - 95 %
     - 96.2 % of 504 frames. All 19 frames outside are in the narrow-sector
       drive (worst 0.25 degree)
   * - Road plane, six radars
     - 95 %
     - 96.8 % of 504 frames, all 16 outside in the narrow-sector drive (worst
       0.20 degree)
   * - Planes against float64, four radars
     - every plane
     - 1,997 of 2,011. The 14 beyond (worst 0.0095 degree) are in the
       narrow-sector drive, a known issue
   * - Planes against float64, six radars
     - every plane
     - 2,839 of 3,015. The 176 beyond (worst 0.052 degree) are in the
       narrow-sector drive, a known issue
   * - ``GROUND`` bits, four and six radars
     - 98 %
     - 98.49 % of 639,856 and 98.49 % of 960,064 returns
   * - Mis-mounted radars after 30 s (drawn errors, loaded body,
       standstill)
     - 0.1 degree
     - Six radars corrected, worst 0.037 degree (roll, four radars with
       drawn errors)
   * - Correct radars after 30 s
     - 0.05 degree
     - Worst correction 0.027 degree in 14 radars
   * - Height averages after 30 s
     - 2 cm
     - Worst 0.8 cm

The narrow-sector drive puts every road return within 2 degrees of the
radar's boresight, so one slope of each plane is determined by the 2\ :sup:`-7`
m coordinates of a thin strip. It is listed in ``dv/tests/known_failures.txt``
with its figures.

What is not tested:

* The frame model's wrapping and unfolding index in the stationary test of a
  pass (no ground test sets ``UNFOLD``).
* Crowned roads and low curbs inside the band, which the specification lists
  as limitations, are not measured apart from the ``GROUND`` figure. A grade
  change ahead runs in ``top_gnd_ramp`` for three frames, and no figure
  measures the mount correction it causes (a known issue of the model's
  self-test, ``ramp_rows``).
* The cycle counts of the passes and jobs at the top level, ``CAL_STATUS.BUSY``
  while the step waits for the fused job, and a read of the road read-outs in
  the cycle in which the fused job ends.
* The ci ground tests have run in the project simulator and in Verilator,
  the long ones in the project simulator only. None has run on the netlist,
  and their line, branch and cover points have not been collected.

Cover points
------------

``make coverage`` runs the ci group in Verilator with line, branch and user
coverage, except the tests marked ``+no_coverage`` in their list: the filter
tests that repeat a scene under other bus or IMU timings, ``top_kf_latency``,
``kf_accuracy_short`` and ``kf_engine_in_order``, which builds a second program
table. They repeat scenes of the other filter tests, run the full-size frame or
run another program, and they still run in ``make test``. Whether they would reach lines that the other tests miss was
not measured. The target merges the data of every test and fails
when a test fails or leaves
no data, when lines or branches of the RTL fall below 90 %, or when a cover
point of the plan is missing from the data or has no hit. It reads the data
from the test folder that the runner used (``build/tests``, or
``HEM_TEST_DIR`` when set) and writes the merged data, the figures, the
annotated sources, the figures of each file, the cover-point table with the
tests that hit each point, and the filter program report to
``build/coverage/``. For a diagnostic run you can set ``COVERAGE_ONLY`` to a
list of test names and ``COVER_MODULES`` to the cover modules to report. Such
a run fails on the figures of the RTL that its tests do not reach.

Testbenches, checkers and the memory models of ``rtl/macros/`` are excluded
from the line and branch figures, each exclusion with its reason in
``dv/coverage/exclusions.vlt``. Everything else under ``rtl/`` counts,
including the constant tables that are generated into ``rtl/include/``, except
the filter's program table (``hem_kf_program.vh``), which the coverage target
takes out of the merged data. Its 32,760 line points for 2,698 instructions
outweigh the rest of the RTL, and a fetch marks the lines of an instruction
that a jump then discards. The program is measured by instruction instead (see
Filter program coverage below). The merged data keeps a unit's points once for
its unit testbench and once for the top level, so a line reached in only one
of them counts once as hit and once as missed, and the figure errs low.

Each cover point is a named ``cover property`` in a cover module bound to a
unit (``dv/checkers/hem_cover_*.sv``), written on the unit's port signals so
that it does not depend on the unit's internals. Where an event does not show
at one port, the cover module counts handshakes over the fit or the frame.
The cover modules are listed in ``dv/checkers/checkers.f``, so they are
bound in every top-level test. The filter's cover modules are also listed in
``dv/unit/kf/kf_rtl.f``, so they are bound in the filter unit and drive
tests, and ``hem_cover_cal`` in ``dv/unit/cal/cal.f`` for the calibration unit
tests. ``dv/coverage/cover_points.txt`` lists every point of the plan and
``dv/coverage/cover_report.py`` prints its hit count from the merged data.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Plan item
     - Cover points and how they are read
   * - Every label class, unfolding indices of both signs and the
       out-of-range index
     - ``hem_cover_labeler``: the class and ``UNFOLD`` field of every label
       handed to the DMA, padding lanes past ``COUNT`` left out.
   * - Early stop, budget exhausted, supply exhausted with a partial batch
       and with an empty batch
     - ``hem_cover_hypctl``: hypotheses taken from the solver and sent in
       batches are counted over a fit. An early stop is a ``hyp_fit_stop``
       before the end-of-supply marker with fewer than ``BUDGET`` hypotheses
       sent. Batches fill in fours from the start of the fit, so at the
       marker a count taken that is not a multiple of four leaves a partial
       batch, and a multiple of four leaves an empty one.
   * - Prior accepted and rejected, a winner from each tracker
     - ``hem_cover_hypctl``: ``hyp_res_flags`` of a fitted sensor. The winner
       is the in-envelope best exactly when the prior is valid and accepted,
       and the overall best when it is rejected or not valid.
   * - A fit beside a refinement, and a fit that ends before the refinement
       of the sensor before it, so that its release waits
     - ``hem_cover_hypctl``: ``hyp_fit_start`` to ``hyp_fit_stop`` overlapping
       ``hyp_ref_start`` to ``ref_done`` of a refined sensor, and
       ``hyp_fit_stop`` inside that window.
   * - A relabel pass labeled, a relabel pass skipped after a read error,
       the vote before the last sensor's first labels start, and a relabel
       half taken before the relabel velocities arrive
     - ``hem_cover_hypctl``: ``hyp_lab_start`` with ``hyp_lab_relabel`` and
       ``hyp_lab_skip``, and ``fus_vote_valid`` between a ``hyp_ref_start``
       and the ``hyp_lab_start`` of the same half. The relabel flag of a half
       is set at its take, so that half is still labeled as a first pass.
       A ``hyp_fit_take`` after ``fus_vote_valid`` and before
       ``fus_relabel_valid`` of the frame takes a relabel half whose labels
       must wait for the velocities.
   * - A set dropped by a slot giving up, by the spread check and by the
       conditioning test
     - ``hem_cover_sampler`` counts random reads, m per attempt that passes
       its slots, against 4 ``BUDGET`` attempts and the sets delivered, at an
       end-of-supply marker of a fit that was not stopped.
       ``hem_cover_solver`` counts sets taken against sets that gave a
       hypothesis, the prior left out.
   * - A random read colliding with a fit scan
     - ``hem_cover_store``: ``smp_rd_valid`` and ``scr_scan_valid`` in one
       cycle.
   * - Both halves in every state, loading overlapping fitting, refining
       overlapping fitting
     - ``hem_cover_store``: ``sto_half_state``, each half EMPTY, LOADING,
       READY, FITTING, REFINING and LABELING, one half LOADING while the
       other is FITTING, both ways, and one half FITTING while the other is
       REFINING (``c_refine_during_fit``).
       The GROUND points (each half in GROUND, GROUND beside FITTING,
       REFINING and LABELING, a ground scan of the GROUND half and one while
       no half is GROUND) and a refine scan in the cycle of a fit scan and a
       random read (``c_refine_scan_during_read``) are in the checker but not
       in the plan.
   * - Every failure code
     - ``hem_cover_store``: ``ing_meta_fail`` at ``dcu_ent_end`` (none,
       descriptor, read).
   * - Every AXI error case, 16 reads outstanding
     - ``hem_cover_dma``: an error response on the descriptor burst, on the
       first and a later burst of a list, on the last beat of a burst, a list
       burst drained after an error, a list ending with its read error, a
       write error on a label burst and on the ego record, and 16 read bursts
       in flight.
   * - Every illegal-configuration rule
     - ``hem_cover_regs`` follows the shadow registers from the APB writes and
       covers a refused START that breaks exactly one rule, for each of the
       twelve rules, and a legal START. An assertion checks that
       ``reg_cfg_legal`` agrees with the rules at every START.
   * - Refiner: a pivot failure in a pass, a sensor low-consensus after
       refinement, a usable sensor
     - ``hem_cover_refiner``: ``ref_done`` with ``ref_usable``, with
       ``LOW_CONSENSUS`` in ``ref_flags``, with a held state in ``ref_fixed``,
       and without refinement. ``hem_cover_refiner_solve``: a pass of the
       solve with a held state.
   * - Fusion: no usable sensor, a failed twist pivot, a monitor update, a
       monitor hold, ``MOUNT_MISALIGNED`` set, and each branch of the
       relabel set
     - ``hem_cover_fusion``: ``fus_status`` at ``fus_done`` (``TWIST_VALID``
       clear, or set with a held state), ``fus_misaligned``, and the
       monitor's ``fus_mon_moved`` against the sensors usable in the frame.
       A hold is a usable sensor whose average was not stepped by an error.
       At ``fus_relabel_valid``: a sensor of O labeled again against its
       own velocity and one against the prediction, and a sensor of L
       against its own velocity and one against the prediction. At
       ``fus_vote_valid``: a low-consensus sensor beside a reject-group
       twist that no sensor confirms, so that L is empty.
   * - Filter time rules: a sample accepted, a backward and a repeated sample
       dropped, a sample dropped behind the anchor, a time-base reset on a
       step beyond ``KF_GAP`` of either sign, a time-base reset with a
       measurement queued
     - ``hem_cover_kf_in`` follows the previous accepted sample from the
       verdicts of ``hem_kf_in`` (``kf_in_done`` with ``kf_in_accept``,
       ``kf_in_drop`` or ``kf_in_tb_reset``) and reads the step of the judged
       sample from it and from ``kf_in_anc_time``. ``hem_cover_kf``: a
       time-base reset verdict while ``kf_q_count`` is not zero.
   * - Filter measurements and ring: a late measurement at START, the anchor
       held at a frame time, a measurement dropped for a full queue, a ring
       advance without a measurement, ``s_imu_tready`` held low by a full ring
       at a held anchor
     - ``hem_cover_kf``: the ``KF_LATE``, ``KF_MEAS_DROP`` and
       ``KF_RING_ADV`` pulses of ``kf_cnt_inc``, ``kf_seq_hold`` with the
       anchor time equal to the queued frame time, and a waiting beat with
       ``kf_ring_full`` and ``kf_seq_hold``.
   * - Filter gate: a rejection, the ``REJECT_MAX``-th rejection that makes
       the filter uninitialized, a re-initialization after it
     - ``hem_cover_kf``: the ``KF_REJECT`` pulse, and the flags word of a
       filter record as the DMA takes it (``REJECTED`` with ``UNINIT``,
       ``INIT`` with ``REINIT``).
   * - Calibration: a gate rejection, a clamp at the limit, an axis becoming
       observed and unobserved again, a prior reference refused for lateral
       acceleration, a step of six sensors in 3-D
     - ``hem_cover_cal`` keeps the read-outs at ``fus_done`` and compares
       them with those at the fall of ``cal_busy``. A sensor whose
       ``CAL_REJECTS`` changed was rejected. A sensor whose ``CAL_UPDATES``
       changed was updated, with the ``LIMIT`` flag set for a clamp, and
       with an ``OBS_*`` bit gained or lost. ``ALAT_REFUSED`` of a sensor
       below the frame's ``SENSOR_COUNT`` is the refusal.
   * - Calibration clears and waits: a clear of a sensor with a state, a
       clear by a changed mount angle and by the ``CAL_CLEAR`` bit alone, a
       START held by a step, a step that waits for the record before it, a
       record write error
     - ``hem_cover_cal``: ``frm_setup_start`` with a ``reg_cal_clear`` bit of
       a sensor whose read-outs are not zero, ``frm_setup_start`` in a cycle
       after one with ``cal_busy`` high (``c_cal_start_held``), ``fus_done``
       while a record waits, and ``cal_wr_err``. ``hem_cover_cal_clear``,
       bound to ``hem_top``: in the cycle after ``frm_commit``, a
       ``reg_cal_clear`` bit of a sensor whose active mount angles changed in
       that START, or did not change. ``hem_cover_cal_hold``, bound to
       ``hem_frame_ctrl``: a ``frm_commit`` with ``cal_busy`` high, then
       ``frm_cal_hold`` and a cycle with ``cal_busy`` low, up to the
       ``frm_setup_start`` of that START (``c_cal_start_waits_step``).

In the coverage build of the 54 filter tests (``make coverage`` with
``COVERAGE_ONLY`` and ``COVER_MODULES``), all 15 filter points were hit. A
forward time-base reset and a reset with a measurement queued come only from
``kf_gaps_time_base``, ``kf_gaps_timeouts`` and ``kf_timeout_flushed``, a
repeated sample only from ``kf_backward_repeated``, and a stream held off by
a full ring only from ``kf_ring_full`` and ``kf_cycles``. That run failed the
target on the line figure alone (88.1% of the lines compiled into these
tests), as a restricted run does.

``c_cal_start_held`` cannot be hit in the whole block. The frame controller
registers ``frm_setup_start`` from a cycle in which ``cal_busy`` is low (see
the calibration hand-overs of the microarchitecture specification, asserted
by ``a_setup_cause`` of ``hem_frame_ctrl_chk``), so ``cal_busy`` is never
high in the cycle before a setup. The unit testbench pulses
``frm_setup_start`` in the cycle in which ``cal_busy`` falls, and only the
unit tests reach the point. ``c_cal_start_waits_step`` covers the held START
in the whole block instead. ``c_cal_step_waits_record`` needs a record that
the DMA has not taken by the next ``fus_done``. The DMA takes a valid record
ahead of every write burst that has not started, and no top-level test
reached the point, but it was not shown to be unreachable there.

``make coverage`` with ``COVERAGE_ONLY`` set to the 37 ci tests of
``cal_top.list`` and ``cal_unit.list`` and ``COVER_MODULES`` set to
``hem_cover_cal``, ``hem_cover_cal_clear`` and ``hem_cover_cal_hold`` ran 35
of them (``top_cal_determinism_short`` and ``top_cal_latency`` are marked
``+no_coverage``). All 35 passed and all 13 calibration points were hit. The
target failed on the filter program report alone, because these tests run no
filter job. The table gives the hits of each point in the merged data and the
tests whose own data hit it, the nine unit tests of ``cal_unit.list`` named
as one group.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Point
     - Hits
     - Tests
   * - ``c_cal_gate_reject``
     - 134
     - ``top_cal_wrong_fit_gated``, and eight unit tests (all but
       ``cal_cycles``)
   * - ``c_cal_clamp_limit``
     - 190
     - ``top_cal_limit``, ``top_cal_limit_lowered``, the unit tests
   * - ``c_cal_axis_observed``
     - 510
     - ``top_cal_limit``, ``top_cal_limit_lowered``, ``top_cal_limit_zero``,
       ``top_cal_pitched_yaw``, ``top_cal_startup_yaw``,
       ``top_cal_unobserved``, the unit tests
   * - ``c_cal_axis_unobserved``
     - 276
     - ``top_cal_unobserved``, the unit tests
   * - ``c_cal_prior_refused``
     - 96
     - ``top_cal_one_radar_turns``, seven unit tests (not ``cal_observe``
       and ``cal_cycles``)
   * - ``c_cal_full_step``
     - 301
     - 11 top-level tests of six sensors in 3-D, the unit tests
   * - ``c_cal_clear_state``
     - 223
     - ``top_cal_clear_monitor``, the unit tests
   * - ``c_cal_start_held``
     - 824
     - the unit tests only
   * - ``c_cal_step_waits_record``
     - 65
     - eight unit tests (not ``cal_cycles``) only
   * - ``c_cal_record_wr_err``
     - 65
     - ``top_cal_rec_bresp_err``, the unit tests
   * - ``c_cal_clear_by_mount``
     - 38
     - 25 top-level tests, 20 of them once, ``top_cal_clear_monitor`` four
       times
   * - ``c_cal_clear_by_bit``
     - 2
     - ``top_cal_clear_monitor``
   * - ``c_cal_start_waits_step``
     - 17
     - ``top_cal_back_to_back``, ``top_cal_back_to_back_wr_stall``,
       ``top_cal_step_end``, ``top_cal_with_filter``

``top_cal_unobserved`` is the top-level test that reaches
``c_cal_axis_unobserved``. Its flow observes the yaw of every sensor under a
``CAL_VAR_THR`` of 2\ :sup:`-6`, and from the sixth frame on (``+at=5``) it runs with
``FORGET`` 1 and the reset threshold, so the next update finds the yaw of
each updated sensor no longer observed. The lower threshold drops the yaw,
because in the model the same drive with ``FORGET`` 1 alone
(``+var_thr=0x00FA0001``) kept it observed, since every update excites the
yaw. The preparation refuses a scene in which no update loses an observed
axis. The test passed in the simulator and
in this Verilator run. In the merged data of the run every line of the six
``hem_cal*.v`` files was hit, and three branches of ``hem_cal.v`` and two of
``hem_cal_state.v`` were not. They were not analysed, because the tests are
written from the specifications without reading the RTL. The whole ``make
coverage`` was not run.

``top_cal_forget_lost`` loses an axis through forgetting alone. Every frame
runs with the same calibration settings, ``FORGET`` 1 and a ``CAL_VAR_THR`` of
2\ :sup:`-17`, and only the drive's own registers and the record address
change from frame to frame. The drive is every tenth frame of the first 2.5 s
of ``turns_four`` (seed 650, six frames), in which the car brakes from 15 m/s
to 9 m/s. The yaw information that an update adds grows with the square of
the speed. In the model each sensor has its yaw observed from its first or
second update at 15 m/s and loses it in the fifth or sixth frame, at 11.6 or
9.1 m/s, because forgetting halves the information of the earlier updates and
the slower ones do not replace it. The preparation requires such a loss, and
it runs the same frames through the model with ``FORGET`` 0, where it
requires that no update loses an observed axis and that each lost axis is
still observed in the frame of its loss. The testbench compares every
read-out, ``CAL_FLAGS`` among them, and every record with the model after
each frame, so the observed mask is checked before and after the loss. The
test passed in the simulator and in Verilator (``dv/run_tests.py --only
top_cal_forget_lost``, with ``--sim verilator --coverage`` for the second). In
its own coverage data ``dv/coverage/cover_report.py`` found
``c_cal_axis_observed`` and ``c_cal_axis_unobserved`` hit twice each. It was
added after the coverage run of the table above and is not counted there.

Ground unit tests
~~~~~~~~~~~~~~~~~

The unit testbench (``dv/unit/ground/hem_ground_tb.sv``) drives ``hem_ground``
alone through the ports of its port table. A frame driver plays the register
file, the frame controller and the hypothesis controller. It pulses
``frm_commit`` and ``frm_setup_start`` with the frame's active copies and
clears, drives ``cal_corr`` and ``cal_corr_apply`` only in the cycle after
``frm_setup_start`` and scrambles them afterwards, gives ``frm_wrap_recip`` 1
to 61 cycles later, and then hands over every configured sensor with
``hyp_lab_start`` while ``gnd_ready`` is high, scrambling the fields after the
pulse. A store model answers the ground scan port two cycles after each
request from the held sensor's list, with stale entries past ``COUNT``, and
only while a half is GROUND. An engine model takes each job, compares it with
the model and answers after a random latency with the model's results,
scrambling its result fields while the job runs. A labeler model takes each
hand-over and answers ``lab_done`` after a random latency, and a DMA model
drives ``dma_wr_idle`` after the label writes, takes the ground record with
random back-pressure and answers with the frame's chosen write response.
The driver pulses ``fus_vote_valid`` with O in every frame, at a random time
from the hand-over of sensor ``SENSOR_COUNT`` - 2 to 3,000 cycles later, so
the vote comes before or after the last sensor's ground passes, and keeps
``fus_vote_out`` random before the pulse. After the vote and a random wait of
up to 1,200 cycles it hands over each relabel pass with ``hyp_lab_relabel`` set, the sensor's count
and label address, and the relabel velocity.

``dv/unit/ground/ground_prep.py`` draws a six-radar car with mount heights,
pitch and roll errors and a body attitude, and for each sensor a list of road
returns with clutter above the road, movers, rejected entries and ranges
outside the window, over a wide sector, near the radar or along one line so
that a slope is held. It draws the ground settings, the sensor count, 2-D or
3-D per sensor, missing sensors, sensors without a labeling velocity, clears by
a changed mount register, ``CAL_CLEAR``, ``GROUND_Z`` and a toggled
correction flag, and runs the ground model frame by frame from reset. The
scenes are ``random``, ``seeds`` (a fixed configuration over 14 frames, so
seeds, stray seeds and miss counts act through the next frames' pass-1 sums),
``fused`` (six radars with most planes valid, so suspects, references, held
road slopes and both outcomes of the frame gate occur), ``clears``,
``noground`` (every second frame has ``GND_EN`` clear or is 2-D),
``reset`` (a reset in the middle of a pass, with the next START in the first
cycle after it), ``backpressure`` (engine and labeler latencies up to 600
cycles and 80 % back-pressure) and ``full`` (lists of 4,081 to 4,096 entries
at full weight from 60 to 64 m with gates that pass every entry, so n reaches
4,096 and the largest sum about 2\ :sup:`45`).

With ``+relabel=1`` the prep also draws the set O that the vote leaves out. In four frames of five it holds one to five of
the sensors that are not missing and have a labeling velocity, and it is empty
otherwise. Each sensor of O gets a relabel velocity near the true one, scaled
down from it, or random, and a read error in its relabel load in 15 % of the
passes. In 30 % of them the sensor's first labeling velocity is scaled down
instead, as for a radar that a vehicle alongside fills, and the relabel
velocity is near the true one. The prep fits each relabel pass with a ground
fit against the seed of the frame start, lets it replace the sensor's results,
and then updates every seed and miss count once from the final planes. Without
the option O is empty. The option draws from a stream of its own, so the other
draws of a scene are the same with it, apart from the first labeling
velocities that it scales down.

The testbench compares, for every job at its handshake, the kind, the sensor,
n, the enough flag, the held mask and each of the ten sums, and for the fused
job the plane set and the held slopes of each plane in it. It checks the job
fields stable while a job waits, ``GND_STATUS.BUSY`` while a job runs, and
that the labels of a sensor start only after its last pass job. It compares
each hand-over's fields, the ground valid bit, and for a valid plane the plane,
the band and the window, and checks them stable to ``lab_done``. At each
hand-over it also compares the sensor's ``G_HEIGHT`` to ``G_VAR`` and
``G_FLAGS`` bits 4:0, which are written when the passes end. A relabel
pass is compared in the same way, with the read-outs of its own passes, or of
the first pass when it has no ground fit. It checks
``gnd_half_take`` in every cycle, that ``gnd_ready`` is low exactly while the
unit holds a sensor, that no scan request comes while no half is GROUND, and
``gnd_active`` and ``gnd_rec_en`` in every cycle. At ``gnd_fused_done`` and at
the end of each frame it compares every read-out word, the road words,
``GND_STATUS`` and ``gnd_cal_rows`` with the model, and it counts the
increments of ``GND_FRAMES``, ``GND_GATED`` and ``GND_WR_ERR``. It compares the
address, the beat count and every beat of the ground record at its handshake,
and checks that the record waits for ``gnd_fused_done`` and for
``dma_wr_idle`` after the last ``lab_done``, that of the last relabel pass
included. It checks that the fused job is taken only after the vote and every
hand-over of the frame. In the cycle after each
``frm_commit`` it checks the cleared read-outs with the height errors and
means kept. Outside a ground frame it checks in every cycle that the hand-over
passes through unregistered, with no job, scan, half take, fused job or
record, and the next ground frames show that the seeds were kept. In and just
after a reset every output is checked at zero. The tests carry
``hem_ground_chk`` and ``hem_cover_ground``. In a coverage run of the 18
tests of ``ground_unit.list`` (``dv/run_tests.py --sim verilator --coverage``)
every point of ``hem_cover_ground`` is hit. ``GND_STATUS.BUSY`` is checked
only once a pass of the frame has scanned, because the interface gives it from
the first ground pass, and a frame without one may keep it low during its fused
job.

The fused job's own arithmetic and the plane jobs run on the engine, so this
testbench checks the unit's use of their results, not the results. The held
slopes of a sensor outside the fused job's plane set are not compared,
because the port table does not say what they hold.

Filter program coverage
~~~~~~~~~~~~~~~~~~~~~~~

The filter runs the generated program of ``hem_kf_program.vh`` on the shared
float program engine, so the lines of ``hem_kf_engine.v`` and
``hem_float_engine.v`` tell little about which of the filter's operations a
test exercised. The bound checker ``dv/checkers/hem_cover_kf_program.sv``,
bound to ``hem_kf_engine``, follows the fetch of its engine instance
(``u_engine``) to know the address of the instruction at issue. The
instruction register is loaded from ``fen_fetch_pc`` when ``fen_busy`` is set
and either ``fen_advance`` is set or no instruction is valid, and a jump or a
new job drops the instruction fetched behind it. For every job code and
address the checker counts the instructions executed (``fen_execute``) and
those skipped by their condition (``fen_run`` with ``fen_cond_ok`` low), and
an assertion checks at every decided instruction that the tracked address
holds the instruction at issue. At the end of the simulation the checker
writes ``kf_program.cnt`` into the test's run folder, in the simulator and in
Verilator alike, with a signature of the compiled table. The report leaves
out the counts of a test that compiles another table, such as
``kf_engine_in_order``.

``dv/coverage/kf_program_report.py`` merges the count files of a set of test
folders. It lists the program with ``gen_kf_program.py --listing-out``
(address, job section, program step, the jobs whose entry reaches the address,
condition and instruction), checks the listing against the committed table
instruction by instruction, and reports the following:

* for each job code, over the addresses its entry reaches, the share executed
  and the share skipped at least once,
* for each program step, the same shares over all jobs,
* the instructions that no job executed, by step, and the conditional
  instructions seen with one outcome only,
* the same job table and lists for the tests that run the whole filter,
  without the engine's own testbench, whose job sequences come from the
  generator's interpreter rather than from the filter's sequencer.

``make coverage`` runs the report over every ci test of the coverage build
whose sources hold ``hem_kf_engine.v`` (the filter unit, engine and top-level
tests) and fails when a job executes less than 90% of the addresses it
reaches, or when such a test leaves no count file and is not a known failure.
An instruction that no legal sequence of jobs can run is left out in
``dv/coverage/kf_program_exclusions.txt``, with its reason, and the report
fails when a test through the filter's sequencer executes it. The file lists
the two instructions that clear the row entry of a held vy or yaw rate (see
Filter unit tests), which the engine's testbench executes with its random
held masks. The report runs on any test folder as well, for example
after ``make test``::

   python3 dv/coverage/kf_program_report.py build/tests --out build/kf_program

``make coverage`` with ``COVERAGE_ONLY`` set to the 54 filter tests of the
coverage build (the ci tests named ``kf_*`` and ``top_kf_*`` without
``+no_coverage``) measured every job at 100% of the instructions its entry
reaches, the two excluded ones left out, both with and without the engine's
testbench. Each of the 25 conditional instructions that count was seen
executed and skipped.

Without the scenes of ``kf_gaps.list``, ``kf_cycle.list`` and
``kf_late.list``, and on the filter RTL before its split into
``hem_kf_scoreboard``, ``hem_kf_rec`` and ``hem_kf_timeout``, the 45 other ci
filter tests in the simulator (``dv/run_tests.py --sim primary`` with
``--only`` for each, then the report on ``build/tests``) left five instructions
unexecuted through the sequencer: the two excluded ones, the two of the
initialization test that mark a measurement of an uninitialized filter as not
applied, and the one that reads a ``REJECT_MAX`` of 0 as 1. In the 38 tests
that ran in both simulators, the simulator and Verilator executed and skipped
the same instructions in the same jobs. The counts themselves were identical
in 30 tests and differed in eight (``kf_queue_full`` ran 2,430 current-state
steps in Verilator and 2,453 in the simulator, for example), which was not
analysed further.

Calibration program coverage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The calibration engine runs the generated program of ``hem_cal_program.vh``,
one straight program for the six sensors in which conditions skip what a
sensor does not do. ``dv/checkers/hem_cover_cal_program.sv`` follows the
engine's fetch in the way the filter's checker does, counts for every address
the instructions executed and those skipped by their condition, asserts at
every decided instruction that the tracked address holds the instruction at
issue, and writes ``cal_program.cnt`` into the test's run folder with a
signature of the table. ``dv/coverage/cal_program_report.py`` lists the
program with ``gen_cal_program.py --listing-out``, checks the listing against
the table, merges the count files and reports the executed and skipped shares
of every sensor block and program step, the instructions never executed and
the conditional instructions seen with one outcome only, for all tests and for
those through ``hem_cal``. It fails when fewer than 90% of the instructions
outside ``dv/coverage/cal_program_exclusions.txt`` (empty today) are executed,
or when a test with the checker leaves no count file and is not a known
failure. A test that builds the engine without the checker, such as the
engine's own testbench, is named in the report and not counted. ``make
coverage`` runs the report after the filter's and takes the table out of the
merged line data, as it does the filter's.

Over the nine calibration unit tests, in the simulator and in Verilator
(``dv/run_tests.py`` with ``--only`` for each, then the report on
``build/tests``), all 2,077 instructions were executed in 1,175 steps, and 312
of the 313 conditional instructions were seen executed and skipped. The one
seen executed only is the result of sensor 0, whose condition is that the
sensor is configured, and ``SENSOR_COUNT`` is never 0 in a legal START. The
same tests in Verilator gave the same steps and shares. The
instruction that takes the vertical weight as the largest was executed only
after the generator gave some information matrices the largest weight on
their vertical row.

Formal proofs
-------------

``make formal`` runs every SymbiYosys job in ``dv/formal/``, ``JOBS`` at a
time, each under a wall-clock limit (``FORMAL_TIMEOUT``, 900 s). A job passes
only when SymbiYosys reports PASS. A failed, undecided, timed-out or erroring
job fails the target. For every job that passes, the target prints whether the
proof is bounded, with its depth, or unbounded, with its engine. Each job wraps
one unit in a proof module (``*_prop.sv``) that assumes the hand-over rules of
its neighbours from the microarchitecture specification and asserts the unit's
own. Every asserted property is also a concurrent assertion in a bound checker,
so it runs in every simulation: in the unit's checker, or in
``hem_cover_proofs.sv`` for the few that the unit checkers do not state. The
read-side proof spans four units, so its checker (``hem_readside_chk``) is
bound to ``hem_top`` and runs in every top-level test, not in the unit tests.
The rules that a proof assumes of a neighbour are asserted in the checkers as
well, so a simulation fails when a real neighbour breaks them.

The proofs by k-induction (``smtbmc`` in ``prove`` mode) carry invariants that
tie the proof module's counters to the unit's registers, for example the queue
pointers to the queue level, the lengths of the bursts still to be written
to the writer's burst queue, or the index of every record in the DCU pipeline
to the number of entries written and the valid stages ahead of it. The
invariants are proved with the properties and are concurrent assertions in
simulation too, except those of the read-side proof, which name registers of
four units and stay in its proof module. Its checker carries the properties
and the assumptions. For the hypothesis controller
and the frame controller, the properties, the invariants and the counters they
use are one module (``hem_hypctl_inv``, ``hem_frame_ctrl_inv``), which the
proof module instantiates and the checker file binds to the unit. The DMA
write checker (``hem_dma_wr_chk``) compares the length of every burst still to
be written with the burst queue, where the proof follows one burst.

The calibration proofs replace the float engine by a free model, as the filter
proof does, so that they hold for any estimate the engine could produce.
``hem_cal_corr`` proves the rules of a move and of a clear on ``hem_cal``, and
``hem_cal_value`` the exact value of every move. Both assume the frame
controller's rule for ``frm_setup_start``. ``hem_cal_start`` joins the frame
controller's proof module and ``hem_cal`` and proves that rule, so the
assumption is discharged. The first two share one proof module
(``hem_cal_prop``) whose parameter selects the properties. Their invariants
name registers of ``hem_cal``, ``hem_cal_state`` and the free model, so they
stay in the proof module, as those of the read-side proof do. Their properties
are concurrent assertions of ``hem_cal_chk``, which is bound in the top-level
and the calibration unit tests (see Calibration unit tests).

Property classes
~~~~~~~~~~~~~~~~

The table maps each class of property that the requirements name to the proofs
and the concurrent assertions that cover it. A bounded proof holds for every
input sequence up to its depth in cycles from reset. An unbounded proof holds
for every reachable state at the sizes given.

.. list-table::
   :header-rows: 1
   :widths: 16 36 30 18

   * - Class
     - Proofs and what they prove
     - Concurrent assertions
     - Reach
   * - Ordering and one label per detection
     - ``hem_readside``: from the AXI read data through the DMA, ingest and
       the DCU, the k-th entry written to the store is record k of the list,
       each record is written once and only after its beat, and a freely
       chosen record keeps its Doppler field, its ``RANGE`` (entry bits
       94:79) and the gate decision of the specification. Compaction words are written in order, and when that
       record is accepted, its input index stands in word j / 2 (low half
       for even j), where its ordinal j is the number of accepted records
       before it.
       ``hem_labeler``: one write start per job, before the first beat and
       with the job's sensor, address and count, one beat per four records,
       the label of a freely chosen record i in lane i mod 4 of beat i / 4
       and gated exactly when the record was not accepted, zero padding.
       The 16 road band tests of the labeler are cut to free values.
       ``hem_store``: load k of a frame (relabel loads included) is written
       into half k mod 2, the fit side takes the halves in load order, a
       release makes the half of the last take REFINING, and the halves are
       labeled in take order.
     - ``hem_readside_chk`` (``a_wr_order``, ``a_wr_record``,
       ``a_cmp_order``, ``a_cmp_record``),
       ``hem_labeler_chk`` (``a_wr_start_job``, ``a_beat_after_start``,
       ``a_beats_max``, ``a_done_count``, ``a_pad_zero``),
       ``hem_proof_labeler_chk`` (``a_gated_class``),
       ``hem_store_chk`` (``a_fill_parity``, ``a_fit_half_order``,
       ``a_fit_order``, ``a_release_half_order``, ``a_lab_half_order``)
     - Read side unbounded, lists of at most 8 records. Labeler bounded, 24
       cycles, ``COUNT`` at most 12. Store unbounded.
   * - Exclusive ownership of the store halves
     - ``hem_store``: one half per role, at most one half in each of
       LOADING, FITTING, REFINING, GROUND and LABELING, writes only into the
       LOADING half (never into a FITTING, REFINING, GROUND or LABELING
       half), reads only by the owner, the refine scan port only into the
       REFINING half and every refine request reaching it, the ground scan
       port only into the GROUND half and every ground request while a half
       is GROUND reaching it, no read and write of one half in a cycle, every
       accepted fit and refine scan request answered on its own port two
       cycles later, legal state steps, ready flags. A half goes from
       FITTING only to REFINING, from REFINING to GROUND or LABELING, and
       from GROUND only to LABELING. Ground scan requests are left free, so
       they may come in any state.
     - ``hem_store_chk`` (``a_one_loading``, ``a_one_fitting``,
       ``a_one_refining``, ``a_one_labeling``, ``a_one_ground``,
       ``a_write_owner``, ``a_fit_owner``, ``a_ref_owner``, ``a_lab_owner``,
       ``a_gnd_owner``, ``a_ref_scan_kept``, ``a_ground_scan_kept``,
       ``a_one_port``, ``a_legal_step``),
       ``hem_proof_store_chk`` (``a_state_code``)
     - Unbounded, RAM read data free.
   * - Sampler distinctness and range
     - ``hem_sampler``: the indices of a set are distinct and below A, a set
       only when A holds one, ordinals from 0, at most 4 ``BUDGET`` sets and
       reads, nothing after the marker or between fits.
     - ``hem_sampler_chk`` (``a_index_range``, ``a_index_distinct``,
       ``a_ordinal``, ``a_reads_max``, ``a_nothing_after_marker``),
       ``hem_proof_sampler_chk`` (``a_sets_max``, ``a_enough``)
     - Bounded, 26 cycles, A at most 5, ``BUDGET`` at most 2.
   * - Nothing lost or duplicated
     - ``hem_readside``: list beats arrive only while a list is loaded, and
       at the end of a list every record before the first error beat has
       been written, ceil(A / 2) compaction words have been written and A is
       published, where A counts the accepted records by the specification's
       gates, for the first loads and the relabel loads alike. ``hem_fifo``: level, flags and data order against a reference
       queue.
       ``hem_dma_wr``: every write beat within an announced burst, WLAST on
       the last beat of each burst, idle only when every burst is written
       and answered, at most 16 bursts unanswered, one ego done for the ego
       record, each filter, calibration and ground record one burst of its
       own length whose response reaches its owner only, a ground record
       error also reaching the frame as a ground error. ``hem_store``: every entry and compaction write reaches the
       LOADING half. ``hem_labeler``: one beat per four records, lab_done
       after the last. ``hem_hypctl``: never more than ``BUDGET`` hypotheses
       scored, at most two batches in flight, no fit, refinement or result
       for a half taken after the vote, and ``hyp_fit_release`` only while
       the back side holds no half. The back side holds a half from its
       release until ``gnd_ready`` is high in a cycle after the half's
       ``hyp_lab_start``, so at most one half is REFINING. The vote, the
       relabel velocities and the refiner, ground unit and labeler inputs are
       left free. ``hem_dma_rd``: at most 16
       read bursts outstanding, first loads in sensor order, and relabel
       loads only after the vote and the last first load, one for each
       sensor of the vote set in ascending order.
     - ``hem_readside_chk`` (``a_beat_in_list``, ``a_end_complete``),
       ``hem_fifo_chk`` (``a_level_max``, ``a_full_flag``, ``a_empty_flag``,
       ``a_order``), ``hem_dma_chk`` (``a_w_announced``, ``a_wlast``,
       ``a_read_outst``, ``a_first_order``, ``a_relabel_order``,
       ``a_relabel_same``), ``hem_dma_wr_chk`` (``a_idle``, ``a_outstanding``,
       ``a_ego_done``, ``a_lengths_queued``), ``hem_store_chk``
       (``a_write_kept``), ``hem_labeler_chk`` (``a_beats_max``,
       ``a_done_count``), ``hem_hypctl_inv`` (``a_budget_batched``,
       ``a_in_flight``), ``hem_hypctl_chk`` (``a_budget``,
       ``a_two_in_flight``, ``a_relabel_no_fit``, ``a_take_once``,
       ``a_release_taken``, ``a_release_refining``, and ``a_lab_half``,
       ``a_ref_half`` and ``a_result_half``, which compare every field of a
       half's refinement, result and labels with the store's metadata at
       its take)
     - FIFO, DMA write, read side, store and controller unbounded. Labeler
       bounded, 24 cycles. DMA read bounded, 30 cycles.
   * - Progress within a bound
     - ``hem_hypctl``: a fit ends within 48 + 6 ``BUDGET`` cycles of the
       controller's own, and within 81 of them after the end-of-supply
       marker, and lasts at least 17 cycles. ``hem_frame_ctrl``: the ego record follows the last hand-over
       of the frame in the next cycle (in a ground frame the fused job and,
       with ``GREC_EN``, the ground record's response are hand-overs too), the frame ends within 3 cycles of that
       hand-over apart from the ego write, and the descriptor read starts no
       later than the cycle after both the DCU setup and 169 cycles from the
       setup start.
     - ``hem_hypctl_inv`` (``a_fit_work``, ``a_finish``, ``a_fit_length``),
       ``hem_frame_ctrl_inv`` (``a_ego_prompt``, ``a_ego_cause``, ``a_end``,
       ``a_setup``)
     - Both unbounded, the controller at ``BUDGET`` up to 16.
   * - Twist filter streams, ring and queue
     - ``hem_kf_ring``: every sample the input judges accepted is written
       to the ring exactly once and with its own data unless a flush drops
       it, no write lands on a sample the anchor has not passed, every ring
       read returns the sample stored at its pointer, the anchor steps with
       the oldest stored sample and passes it with a whole step, the current
       state steps with the sample at its pointer, the pointers keep the
       anchor behind the current state and the current state behind the
       writes, stored samples and the current state's replay are in time
       order, every anchor step goes forward in time, and the anchor never
       passes the earliest frame time it is held at.
     - ``hem_kf_inv`` (``a_accept_taken``, ``a_write_accepted``,
       ``a_ring_no_overrun``, ``a_ring_entries``, ``a_ring_pointers``,
       ``a_ring_anc_behind_cur``, ``a_ring_cur_behind_wr``,
       ``a_ring_read_live``, ``a_ring_read_data``, ``a_anchor_sample``,
       ``a_anchor_step_passes``, ``a_current_sample``,
       ``a_ring_time_order``, ``a_replay_time_order``, ``a_anchor_forward``,
       ``a_anchor_held``), ``hem_kf_chk`` (``a_imu_ready_reset``,
       ``a_out_valid_reset``, ``a_out_stable``, ``a_rec_stable``,
       ``a_imu_source_stable``, ``a_queue_count``,
       ``a_current_before_anchor``, ``a_extrap_span``,
       ``a_engine_start_idle``)
     - Ring proof bounded, 26 cycles from reset, ring of 4 samples and
       queue of 2, without an anchor step (see Jobs). Everything also in
       simulation, in every top-level test and every filter unit test.
   * - Twist filter engine jobs
     - None.
     - ``hem_kf_engine_chk`` (``a_start_idle``, ``a_busy_after_start``,
       ``a_done_once``, ``a_done_quiet``, ``a_run_bound``, ``a_operand_a``,
       ``a_operand_b``, ``a_destination``, ``a_solve_inputs``,
       ``a_solve_results``, ``a_result_expected``, ``a_results_differ``,
       ``a_recip_ready``)
     - Simulation only, in every top-level test.
   * - Calibration correction and mount-matrix start
     - ``hem_cal_corr``: ``cal_corr`` changes only in the cycle after
       ``frm_setup_start`` and in the cycle in which ``cal_busy`` falls, and
       ``cal_corr_apply`` only after ``frm_setup_start``. At a setup the
       correction of every sensor keeps its value, or becomes zero when the
       START's ``reg_cal_clear`` bit of that sensor is set. At the end of a
       step an axis moves only when ``CORR_EN`` of the step is set and the
       sensor's update observed that axis (its O bit and ``UPDATED`` set in
       ``CAL_FLAGS``), by at most ``STEP``, and it ends within ``LIMIT`` or
       nearer to zero than before, which a correction above a lowered
       ``LIMIT`` does. ``hem_cal_value``: at the end of a step every axis of
       every sensor holds c + d, where d is the difference between the
       engine's target clamped to ``LIMIT`` and c, cut at ``STEP``, when the
       step's ``CORR_EN`` is set and the sensor's result was an update that
       observed the axis, and c otherwise. ``hem_cal_start``:
       ``frm_setup_start`` never comes while ``cal_busy`` is high, outside
       the idle step state, or in the cycle of ``fus_done``, the only cycle
       from which a step starts, and ``cal_busy`` is high exactly while the
       step state is not idle.
     - ``hem_cal_chk`` (``a_corr_moment``, ``a_corr_setup``,
       ``a_step_size``, ``a_corr_value``, ``a_setup_idle``,
       ``a_setup_no_step``, ``a_busy_state``)
     - All three unbounded, six sensors, engine free. In every top-level
       and calibration unit test.

A cycle of the controller's own is a cycle of the fit in which no batch waits
at the scorer or for its result, and in which the controller does not wait
for a hypothesis while fewer than ``BUDGET`` have been taken and the marker has
not come. The bound therefore holds whatever time the solver and the scorer
take. It follows from the counting in the proof: at most 16 cycles of prior
wait, 14 per batch decision, one per hypothesis taken and one per hypothesis
batched, one per batch sent and two for the stop, with at most
ceil(``BUDGET`` / 4) batches. The last hand-over of a frame is the latest of
the descriptor table read (``dma_desc_done``), fusion done, the vote, the
last ``lab_done`` (one for each sensor and one for each sensor of the vote
set) and ``dma_wr_idle`` high.

The progress proofs, the DMA write proof, the read-side proof and the
sampler proof assume the following of the neighbours. Each assumption is a
concurrent assertion in simulation.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Proof
     - Assumed of the neighbours
     - Asserted in
   * - ``hem_hypctl``
     - The solver offers hypotheses only during a fit, holds each until it is
       taken, sends one end-of-supply marker and nothing after it. The scorer
       returns one result per batch in batch order after any delay and may
       hold its ready low. ``BUDGET`` and the configuration stay stable.
     - ``hem_hypctl_chk`` (``a_solver_in_fit``, ``a_result_order``,
       ``a_budget_stable``), ``hem_solver_chk`` (``a_hyp_stable``),
       ``hem_scorer_chk`` (``a_result_order``)
   * - ``hem_frame_ctrl``
     - A START is judged by the busy flag of its access cycle and never
       follows another in the next cycle. ``SENSOR_COUNT`` is 1 to 6 and
       changes only with an accepted START. The DCU pulses its setup done
       once in the setup. Descriptor done and fusion done come once per
       frame and ``lab_done`` at most ``SENSOR_COUNT`` times, all after the
       descriptor start, and ego done once after the ego record, none of
       them in the cycle of ``frm_commit``. The vote comes once per frame
       after the descriptor start and before fusion done, naming configured
       sensors only, and after it ``lab_done`` comes at most once more for
       each sensor it names. The ends of the loads and their read errors are
       free. ``cal_busy`` is free, and the
       proof asserts that the setup starts in the cycle after the commit when
       ``cal_busy`` is low, and otherwise in the cycle after ``cal_busy``
       falls.
     - ``hem_frame_ctrl_chk`` (``a_start_judged``, ``a_start_busy_pulse``,
       ``a_count_stable``, ``a_dcu_once``, ``a_desc_done_once``,
       ``a_fus_done_once``, ``a_vote_once``, ``a_lab_done_count``,
       ``a_ego_done_once``)
   * - ``hem_dma_wr``
     - Memory answers a burst only after its address and its last beat. The
       labeler starts one job at a time, with a count of 1 to 4,096 and a
       16-byte aligned address, and hands over ceil(count / 4) beats, each
       held until taken. The frame controller asks for the ego record only
       when the writer is idle and no label job runs, with a 128-byte
       aligned address held until the record is done. The filter offers a
       64-byte aligned record and the calibration unit a 128-byte aligned
       record of 1 to 6 beats, each held with its payload until taken.
     - ``hem_dma_wr_chk`` (``a_bresp_after_write``, ``a_label_start``,
       ``a_label_beats``, ``a_label_held``, ``a_ego_request``,
       ``a_ego_held``, ``a_kf_held``, ``a_kf_aligned``, ``a_cal_held``,
       ``a_cal_shape``),
       ``hem_dma_chk`` (``a_ego_when_idle``, ``a_label_stable``)
   * - ``hem_store``
     - A load starts only while the store is ready, and its entries and end
       come while it is open. The hypothesis controller takes a READY half
       when the store shows one and releases the FITTING half only while no
       half is REFINING. The ground unit takes the REFINING half while no
       half is GROUND, and a label start finds a GROUND or REFINING half
       while the labeler is free. Fit-side requests come only while a half
       is FITTING, refine requests only while a half is REFINING and label
       scans only while a half is LABELING. A frame is committed only when
       every sensor of the last one has been labeled.
     - ``hem_store_chk`` (``a_load_start_ready``, ``a_dcu_into_loading``,
       ``a_take_ready``, ``a_release_fitting``, ``a_ground_take_refining``,
       ``a_lab_start_owned``, ``a_lab_done_labeling``,
       ``a_fit_requests_owned``, ``a_ref_requests_owned``,
       ``a_lab_requests_owned``, ``a_empty_at_commit``)
   * - ``hem_readside``
     - Memory returns read data only for beats it was asked for, with any
       latency, any ``RRESP`` and any ``RLAST``. A frame is committed only
       when every list of the last one has reached the store and both halves
       are EMPTY, and its descriptor read starts after the commit.
       ``SENSOR_COUNT``, ``DESC_ADDR`` and the four gate limits change only
       with a commit. The fit side takes, labels and frees halves at any
       time, since the store ignores a hand-over that the half states do not
       allow, and releases the FITTING half only while no half is REFINING.
       The vote comes once per frame at any time after the descriptor
       start, naming configured sensors only, and a frame's lists are one
       for each sensor and one for each sensor of the vote set.
     - ``hem_readside_chk`` (``a_beat_requested``, ``a_commit_after_lists``,
       ``a_desc_after_commit``, ``a_settings_held``), ``hem_dma_chk``
       (``a_vote_once``)
   * - ``hem_kf_ring``
     - A START is committed at least four cycles after the last one, and the
       filter's active settings (``KF_EN``, ``KF_FRAME_TIME``, ``KF_GAP``,
       ``KF_TIMEOUT``) change only at the end of a commit cycle. The engine
       answers each job with one ``eng_done`` after any delay.
     - ``hem_kf_chk`` (``a_commit_spacing``, ``a_settings_held``),
       ``hem_kf_engine_chk`` (``a_busy_after_start``, ``a_done_once``)
   * - ``hem_sampler``
     - A fit lasts at least 17 cycles, which ``hem_hypctl`` proves. Without
       this rule the sampler fails ``a_ordinal`` at cycle 27: its output
       queue tags sets with one generation bit, so a stale set of the fit
       before last is delivered as current when a fit of one cycle lies in
       between.
     - ``hem_hypctl_inv`` (``a_fit_length``)
   * - ``hem_cal_corr``
     - The frame controller pulses ``frm_setup_start`` only while ``cal_busy``
       is low and not in the cycle of ``fus_done``, which ``hem_cal_start``
       proves. The engine answers a start with one result per configured
       sensor in ascending order while it runs, and with one ``eng_done`` in
       a later cycle than the last result, each after any delay. Every field
       of a result is free. The settings, the clears, ``fus_done``, the
       refiner results and the DMA handshake are free.
     - ``hem_cal_chk`` (``a_setup_idle``, ``a_setup_no_step``),
       ``hem_cal_engine_chk`` (``a_done_once``, ``a_result_order``,
       ``a_result_count``)
   * - ``hem_cal_value``
     - As for ``hem_cal_corr``
     - As for ``hem_cal_corr``
   * - ``hem_cal_start``
     - The assumptions of ``hem_frame_ctrl`` and the engine rules of
       ``hem_cal_corr``. ``cal_busy`` comes from ``hem_cal``, and
       ``fus_done``, ``dma_ego_done`` and ``SENSOR_COUNT`` reach both units.
     - As for ``hem_frame_ctrl`` and ``hem_cal_corr``

Jobs
~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Job
     - Size and reach
     - What the reach covers
   * - ``hem_fifo``
     - WIDTH 3, DEPTH 4, unbounded (abc pdr)
     - Every reachable state at this size. Other widths and depths are
       covered by simulation only.
   * - ``hem_store``
     - Unbounded (abc pdr), RAM read data free
     - Every reachable state of the ownership logic, for any sequence of
       loads, takes, releases, ground takes, label starts, scans and frame
       starts that the neighbours' rules allow.
   * - ``hem_readside``
     - ``SENSOR_COUNT`` 1 or 2, ``COUNT`` at most 8, unbounded (k-induction
       of length 2), direction-cosine arithmetic left out
     - Every reachable state of the DMA read side, ingest, the DCU pipeline
       and the store's write side, for any memory timing, read errors on any
       beat, any list address (so bursts split at any 4 KB offset), any gate
       settings and record fields, any number of frames and any fit-side
       timing, with the store's read ports idle. A descriptor
       with a larger count is allowed only where it is refused. The mount
       setup is not run (``frm_setup_start`` held low), and the CORDIC data,
       the rotation, the span histograms, the weights and the RAM contents
       drop out of the model because no property reads them. The vote may
       come at any time in the frame, before or after the last first load,
       and name any configured sensors. Of each entry
       the proof checks the index, the Doppler field and the accepted bit,
       not the direction or the weight. The invariants name the units'
       internal registers and state codes, so they must follow a change of
       that logic. In cover mode (``smtbmc yices``, 46 minutes on a busy
       machine) the watched record is written at cycle 50, a list of at
       least three records ends at cycle 118, a list cut by a read error
       ends at cycle 117, and the second list of a frame is written from
       cycle 156. Most of a list's time is the span search of ingest (about
       70 cycles) and the DCU latency (33).
   * - ``hem_dma_rd``
     - Bounded, 30 cycles from reset
     - A frame start, the descriptor burst and list bursts. 16 bursts in
       flight are first reached at cycle 24, so the outstanding limit is
       exercised, and addresses and counts are free, so bursts start at any
       offset in a 4 KB page. In cover mode a second relabel load starts at
       cycle 19. Left out: anything after cycle 30, such as the
       end of a long list, the end of a frame and a second frame.
   * - ``hem_dma_wr``
     - Unbounded (k-induction of length 3)
     - Every reachable state, full 16-beat bursts and their write responses
       included. The proof picks a burst freely when its address is taken
       and follows it to its last beat, so every burst is checked against
       its own length. In cover mode a full burst ends at cycle 21 and is
       answered at cycle 22.
   * - ``hem_hypctl``
     - ``BUDGET`` at most 16, unbounded (k-induction of length 2), early-stop
       ratio and set count free
     - Every reachable state at these budgets, for any solver and scorer
       timing that their rules allow, and for every early-stop decision.
       The refiner, ground unit, labeler and fusion inputs are left free, so
       the properties hold whatever those units do. The same job with
       ``BUDGET`` up to 256 also passes but takes about 8 minutes, so CI runs
       it at 16, where four full batches are in play. In cover mode a fit ends after the marker and after the
       budget at cycle 24.
   * - ``hem_labeler``
     - ``COUNT`` at most 12, bounded, 24 cycles from reset, residual results
       free
     - A whole job of up to three beats. A job of 10 records ends at cycle
       19. The residual results of the 16 lanes are free values, so every
       class decision is covered and the solver skips the multipliers.
       Left out: a job that follows another and counts above 12, which
       repeat the same beat loop.
   * - ``hem_sampler``
     - A at most 5, ``BUDGET`` at most 2, bounded, 26 cycles from reset,
       products free
     - The first set is delivered at cycle 19 and the marker after two sets
       at cycle 24. Every product of the sampler is a free value, so every
       spread decision is covered. Left out: a slot that gives up after 16
       candidates and a fit that uses all 4 ``BUDGET`` attempts, which need
       more cycles than the depth.
   * - ``hem_frame_ctrl``
     - Unbounded (k-induction of length 2), ``SENSOR_COUNT`` 1 to 6
     - Every reachable state of the frame sequence and the reciprocal
       divider, for any timing of the neighbours that their rules allow.
       Result and read-out registers are outside the properties. In cover
       mode the descriptor read that waits for the reciprocals starts at
       cycle 174, a frame of two sensors ends at cycle 180, and one of two
       sensors with two relabel passes at cycle 182.
   * - ``hem_kf_ring``
     - ``hem_kf`` with ``RING_ADDR_W`` 2 (4 samples) and the queue of 2,
       bounded, 26 cycles from reset, engine free
     - The float engine (``hem_kf_engine``) is replaced by a free model
       (``hem_kf_engine_free.sv``) that raises ``eng_done`` any number of
       cycles after ``eng_start`` and drives ``eng_initialized``, the state
       words, the record words and the flags with free values every cycle,
       so the properties hold whatever the engine computes. IMU beats,
       their timing, the stream's backpressure, ``fus_done``, the ego and
       record hand-overs and every setting are free within the
       assumptions. The ring RAM is the real flop array. Of each sample the
       proof checks bits 39:0 (the timestamp and the low byte of ``FX``),
       since all 128 bits move on the same buses. In cover mode
       (``smtbmc yices``, 62 s) the first ring write and an anchor standing
       at a held frame time are reached at cycle 14, while an anchor step
       and a second read of the current state's replay are not reached
       within 26 cycles. So ``a_anchor_sample``, ``a_anchor_step_passes``,
       ``a_anchor_forward`` and ``a_replay_time_order`` hold in this proof
       only because nothing triggers them, and a full ring, a parked
       sample, a re-propagation and a timeout lie beyond its depth. Those
       properties are checked in simulation only.
   * - ``hem_cal_corr``
     - ``hem_cal`` at six sensors, unbounded (k-induction of length 2),
       engine free
     - The float engine (``hem_cal_engine``) is replaced by a free model
       (``hem_cal_engine_free.sv``) that gives every field of a result a free
       value (updated, gated, the observed axes, the axes beyond ``LIMIT``
       and the three target angles) and raises the results and ``eng_done``
       after any delays within the engine's rules. The job covers every
       reachable state of ``hem_cal`` and ``hem_cal_state`` for any
       settings, clears, STARTs and fusion timing that the frame
       controller's rule allows. Its invariants tie the step state, the
       model's result count and the four stages of ``hem_cal_state`` to the
       correction at the start of the step: a sensor keeps that correction
       until its result is written, and every stage holds a change within
       the rules. They name internal registers and must follow a change of
       that logic. ``hem_cal_state`` is read by ``read_verilog``, because
       ``read_slang`` gives the variables of its static clamp function one
       driver shared by three processes, and ``hem_cal_stages.ys`` connects
       the proof's stage wires to its registers after flattening. In cover
       mode (``smtbmc bitwuzla``) a step that moves a correction ends at
       cycle 11 and a setup clears a correction at cycle 12. Five one-line
       faults planted in copies of the RTL (``CORR_EN`` left out of the
       move, ``STEP`` taken one too large, the target not clamped to
       ``LIMIT``, ``cal_corr`` copied in every cycle of the step, the clear
       left out of ``cal_corr``) each failed a bounded run of the job's
       properties, without its invariants, at cycle 11 or 12.
   * - ``hem_cal_value``
     - ``hem_cal`` at six sensors, one sensor followed, unbounded
       (k-induction of length 2), engine free
     - The same proof module and free engine as ``hem_cal_corr``. The proof
       follows one sensor, chosen freely and held constant, and records the
       result the engine hands over for it in each step. Every sensor passes
       the same stages, so the property holds for each of them. The
       invariants tie the stage that holds the followed sensor to its result
       and to the exact value of its move. A move cut at ``STEP`` - 1
       instead of ``STEP``, planted in a copy of ``hem_cal_state``, keeps to
       the rules of ``hem_cal_corr``, which still passes, and leaves this job
       unproved. The same job with all six sensors recorded at once also
       passed, in 417 s beside another proof.
   * - ``hem_cal_start``
     - ``hem_frame_ctrl`` and ``hem_cal`` at six sensors, ``SENSOR_COUNT`` 1
       to 6, unbounded (k-induction of length 2), engine free
     - The frame controller's proof module (``hem_frame_ctrl_prop`` with
       ``hem_frame_ctrl_inv``) and ``hem_cal`` with the free engine. The
       frame controller's own properties and invariants are proved again,
       with ``cal_busy`` from the step instead of a free input. No engine
       result reaches ``cal_busy``, so the free results leave nothing out.
       The job covers every reachable state of both units for any timing of
       the neighbours that their rules allow. Two planted faults (the setup
       not held for ``cal_busy`` in the frame controller, and ``cal_busy``
       not raised at the start of a step) each left the job unproved. In
       cover mode (``smtbmc bitwuzla``, on an earlier form of the job with
       the same units and assumptions) the descriptor start after the
       reciprocals is reached at cycle 174, the end of a frame at 180 and a
       START held while the step runs at 182. The run was stopped after 40
       minutes at cycle 182, before the setup that follows the step.

Each bounded depth was checked by running the same job in cover mode. The
cover statements of every bounded proof module are reached within its depth.
An unbounded proof (abc pdr) did not close for ``hem_labeler`` in 15 minutes,
so it stays bounded. For ``hem_readside`` abc pdr was stopped undecided after
a few minutes, so it is proved by k-induction with invariants. Four one-line
faults planted in copies of the RTL (the detection index taken one ingest
stage early, records passed after a read error, the last odd compaction word
dropped, the entry index taken one DCU stage early) each left
``hem_readside`` unproved.

Run two at a time on a shared machine, the eight jobs before ``hem_readside``
took one to two minutes in all. The longest are ``hem_hypctl`` and
``hem_sampler`` at 30 to 60 s each, and the others take 40 s or less, so with
more jobs at a time the target takes about as long as its longest job.
One at a time (``JOBS=1``) the nine jobs took 4.5 minutes, ``hem_readside``
33 s of it (its base case and induction run side by side, about 30 s of
processor time). On a busier machine the same run took 13 minutes, with
``hem_readside`` at 88 s and ``hem_hypctl`` at 292 s. With ``hem_kf_ring`` the ten jobs
passed in ``make formal JOBS=2`` in about 6 minutes. ``hem_kf_ring`` took
288 s there beside the other jobs and 129 s run alone, and its time grows
steeply with the depth (47 s at 22 cycles, about 290 s at 28).

With the three calibration jobs the thirteen jobs passed in ``make formal
JOBS=2`` in 4 minutes 38 seconds. There ``hem_cal_value`` took 220 s,
``hem_cal_corr`` 125 s and ``hem_cal_start`` 2 s, each beside another job.
Run alone, ``hem_cal_value`` took 207 s. Almost all of their time is the
induction step. The proof follows one sensor, because one job with the
exact-value invariants of all six sensors and the rule invariants together
did not finish its induction step in 10 minutes.

Gaps
~~~~

* The read-side order proof holds for lists of at most 8 records and one or
  two sensors a frame. Longer lists, more sensors, the direction cosines and
  the weights of the entries are checked in simulation only
  (``hem_readside_chk`` with every index, ``hem_dcu_chk`` and the comparison
  with the model). No proof shows that a list ends at all, so a list that
  hangs is caught by the simulation watchdog. The DMA read proof covers the
  bus rules and the outstanding limit up to cycle 30.
* Ordering and one label per detection are proved to 24 cycles and 12
  records only, and sampler distinctness to 26 cycles at A of at most 5,
  because neither proof closed unbounded.
* The filter proof (``hem_kf_ring``) is bounded at 26 cycles from reset, at
  a ring of 4 samples, so it covers the time origin, the first accepted
  samples and the current state's first step only, and no anchor step. A full ring, a parked sample, a ring advance, a
  re-propagation after an update and a timeout are checked in simulation
  only (``hem_kf_inv`` and ``hem_kf_chk`` in the filter unit tests and
  every top-level test). An unbounded proof by k-induction of length 3 and
  6, with 65 invariant assertions that tie the proof's ring model to the
  ring, input, sequencer and queue registers, was stopped undecided after
  10 minutes, and abc pdr on an earlier form of the job after 6 minutes,
  so the job stays bounded and the invariants are not part of it.
* The first form of the filter proof found two windows in which the RTL
  broke the anchor rule: a time-base reset judged in the cycle after a
  START's commit (``a_anchor_held`` failed at cycle 16) and a START committed
  before a disabling START had cleared the time origin (cycle 20). Both are
  fixed in the RTL, and the proof runs without an assumption about them.
  Only the bounded proof and the unit tests with random IMU timing reach
  them. No directed test aims at either window.
* The calibration proofs hold for any engine result, so they say nothing
  about the estimate, the observed axes, the ``LIMIT`` flag, the counters or
  the record, which are compared with the model in the unit and top-level
  tests only. The engine's own rules (one result per configured sensor in
  ascending order, then one done) are assumed and are checked by
  ``hem_cal_engine_chk`` in simulation only. In the unit tests
  ``hem_cal_chk`` runs without ``a_rec_not_busy``, because the unit
  testbench holds records back past the next ``fus_done`` (see Calibration
  unit tests).
* The progress bounds count only the unit's own cycles. No proof bounds the
  time that the solver takes to supply hypotheses, the time of the scorer,
  or the time of the DCU setup, the list loads, the label writes, fusion and
  the ego write within a frame. A hang in one of those units is caught by
  the simulation watchdog only.

Equivalence with an earlier revision
------------------------------------

A change that must keep the behaviour of a unit, such as a module split into
files or two engines merged into one, is proved at the unit's ports with
``make equiv-rtl``. The target unpacks the revision named by ``BASE``
(``6477bbe``, release 1.2, by default) under ``build/base``, synthesizes each
unit there with that revision's own Makefile on ``BASE_THREADS`` threads (3),
and proves the netlist equal to a reference written from the RTL of your
working tree. It runs ``hem_kf``, ``hem_cal``, ``hem_regs`` and
``hem_fusion`` in turn (``EQUIV_RTL_UNITS``), or one unit with
``UNIT=name``, and gathers the verdicts in
``build/equiv-rtl/COMMIT/summary.txt``. A synthesis of the base is reused
until its sources change.

The proof is the one of ``make equiv-unit``. Registers are matched freely, not
one to one, so a register that moved into a submodule or was renamed needs no
map, and every power-up state of the netlist must act as some state of the
RTL. Every x of the reference is left free first, and taken as don't care
only where that proof finds a difference. Memories are compared at their
pins. Each proof runs under ``EQUIV_WALL`` (1,800 s) on ``EQUIV_THREADS``
threads (2). Only a proved equivalence passes. A difference, an undecided
proof or a run out of time fails the target.

Where the proof from every power-up state does not close, you can limit it to
the states after reset with ``EQUIV_RESET=rst_n=0``. The reset is then held
for two clocks before the designs are compared, registers that it leaves unset
may take any value after it, and the result line names the reset. Such a
proof says nothing about a netlist that runs without a reset.

Results against release 1.2
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The four units were run against release 1.2 on the RTL of commit 11314f8,
in which the register file and fusion are split into more files and the
filter and calibration engines are job modules on the shared float engine.
Runs of the release RTL against its own netlists check the flow (for
``hem_kf`` and ``hem_fusion`` by the equivalence script of the tools folder,
called with the release's file lists). In this tree ``hem_regs`` and
``hem_fusion`` differ from release 1.2 on purpose (the STATUS fold, the prior
vote, the relabel velocities and the hold of a failed yaw rate's states), so
their results below do not describe this tree, and ``make equiv-rtl`` was
not run on it. The times are wall-clock times on the development machine while
other work loaded it well past its cores. The base synthesis took 40 s (``hem_kf``), 49 s
(``hem_cal``), 8 s (``hem_regs``) and 46 s (``hem_fusion``) on three threads.

.. list-table::
   :header-rows: 1
   :widths: 14 20 22 44

   * - Unit
     - Release 1.2 netlist
     - Release 1.2 RTL
     - Changed RTL
   * - ``hem_regs``
     - 19,779 cells, 4,199 registers
     - equivalent, 16 s
     - equivalent, 29 s after the split and 38 s with both changes
   * - ``hem_fusion``
     - 96,268 cells, 19,426 registers
     - equivalent, 97 s
     - undecided: 1,338 s, then 1,800 s after reset, then 1,794 s after
       reset with unset registers free
   * - ``hem_kf``
     - 166,806 cells, 28,743 registers
     - equivalent, 187 s
     - undecided: 1,800 s, then 1,533 s after reset with unset registers free
   * - ``hem_cal``
     - 91,606 cells, 15,703 registers
     - equivalent, 204 s
     - undecided: 1,006 s, then 1,597 s after reset with unset registers free

Only ``hem_regs`` is proved equal to release 1.2. The other three proofs did
not close, and an undecided proof is not a pass. In each first run the checker
found no relation between the registers of the two designs: 441 register bits
of the reference had no partner in ``hem_fusion``, 13,478 in ``hem_kf`` and
21,905 in ``hem_cal``. The shared engine renamed every register of the two
engines and moved it into a new level of hierarchy, so the synthesis stages of
the release, which guide the search, name none of the new registers. That is
the likely cause for the filter and the calibration. The fusion split kept
the register names and moved the sequencer into ``hem_fusion_seq``, as the
register file split moved its registers, and only the register file closed,
so the cause there is not known. Each first run ended with the checker's
advice to name the reset. The retry of ``hem_fusion`` with a reset alone ran
out of its budget and advised letting the registers that the reset leaves
unset take any value after it, which ``EQUIV_RESET`` does. The last run of each unit did this and ran
out of its budget with no relation found (36,430 register bits without a
partner in ``hem_kf``). For these three units the equivalence with release
1.2 is not proved, and no difference was found either.

RTL against release 1.2
~~~~~~~~~~~~~~~~~~~~~~~

Because the netlist proofs of ``hem_fusion``, ``hem_kf`` and ``hem_cal``
stayed undecided, the open equivalence checker eqy stands in for the step with
``make equiv-release``. It proves the RTL of your working tree against the
RTL of release 1.2, so no synthesis is involved. The target unpacks the
release's ``rtl`` folder under ``build/equiv-release/base`` and runs each job
in ``dv/equiv`` in turn under ``EQUIV_WALL`` on ``EQUIV_THREADS`` threads.
Every proof process is limited to ``EQUIV_RELEASE_MEM`` (8,000,000 KiB of
address space), so a partition that outgrows the machine fails alone. The
verdicts go to ``build/equiv-release/summary.txt``. Only a job that ends with
eqy's pass passes, and an unknown or failed partition fails the target.

Each job compares one module, flattened on both sides. The arithmetic units,
the solver and the operand and constant tables are unchanged files, so they
are black boxes and the proof covers the logic around them.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Job
     - Release 1.2
     - Working tree
   * - ``fusion.eqy``
     - ``hem_fusion``
     - ``hem_fusion`` and ``hem_fusion_seq``
   * - ``kf_engine.eqy``
     - ``hem_kf_engine`` with its scoreboard and register file
     - ``hem_kf_engine`` on ``hem_float_engine`` with its scoreboard and
       register file
   * - ``cal_engine.eqy``
     - ``hem_cal_engine`` with its scoreboard and register file
     - ``hem_cal_engine`` on ``hem_float_engine`` with its scoreboard and
       register file

Registers are paired by name. The sequencer registers of ``hem_fusion_seq``
are renamed to their release names. For the two engines, a name found on both
sides is paired first, then ``kfe_``/``cle_`` with ``u_engine.fen_``, the
scoreboard's ``kfs_``/``cls_`` with ``fsb_``, and each register file word with
``frf_value`` of the same index. The release's filter register file has five
banks of 64 words, and ``dv/equiv/regfile_names.py`` gives word ``i`` of bank
``b`` the name of flat word ``64b + i``. Names of instance ports that only
alias an outer net are hidden (``dv/equiv/hide.ys``), because eqy rejects a
net that is paired under two names.

The runs below are of the RTL of commit cd9d917. ``make equiv-release`` was
not run on this tree, in which ``fusion.eqy`` cannot pass, because fusion
differs from release 1.2 on purpose. The times are wall-clock times on the
development machine, shared with other work, with one thread for
``fusion.eqy`` and ``cal_engine.eqy`` and two for ``kf_engine.eqy``. The
fusion job ran through the target, the two engine jobs outside it with the
target's eqy command and memory limit.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Job
     - Result
     - Partitions
   * - ``fusion.eqy``
     - equivalent, 72 s
     - all 347 proved
   * - ``kf_engine.eqy``
     - not proved, 456 s
     - 711 of 1,481 proved and ``kfe_ex_b`` unknown, then the partition of
       ``kfe_dst`` ran out of its memory limit and eqy stopped
   * - ``cal_engine.eqy``
     - not proved, 352 s
     - 7 of 1,204 proved, then the partition of ``cle_dst`` ran out of its
       memory limit and eqy stopped

At that commit ``hem_fusion`` is proved equal to release 1.2 at the RTL,
with ``hem_fusion_engine``, ``hem_fusion_pairs``, ``hem_fusion_monitor``,
``hem_fusion_ref`` and ``hem_ldl`` as black boxes, files that are the
release's own at that commit.

The two engine proofs did not close, and they count as failed. The partition
of the instruction's destination field (``kfe_dst``, ``cle_dst``) does not fit
in memory. Without the limit, the filter's grew to 17.8 million variables in
its second induction step and was stopped by the system above 13 GB, and the
calibration's grew to 14.1 million and was stopped at 10.5 GB to spare the
shared machine. Under the limit both end with an out-of-memory
error. In the filter job the partition of the operand register ``kfe_ex_b``
also stayed unknown after 5 induction steps. Its release side holds the 25
register file words that the solver reads (``kfe_ldl_words``) and one unnamed
register, the new side one unnamed register, and none of them is paired, so
induction cannot relate them. None of the partitions that ran was found
different, but most partitions of the engine jobs never ran. For ``hem_kf``
and ``hem_cal`` the equivalence with release 1.2 therefore remains unproved
by both tools. A proof would need smaller partitions for the decode logic and
a pairing for the solver's words.

Planted faults
--------------

The planted faults test the testbenches, not the design. Each row of the
mutant table (``dv/mutants/mutants.tsv``) is a deliberate one-line test bug,
given as the old text of an RTL line, its new text and the test that must
catch it. A row is applied only to a copy of the tree (``build/mutants/ID/``)
and never to the product RTL. The lines are drawn with ``shuf`` by
``dv/mutants/draw.py``, half in control logic and half in data logic, and
each draw is committed before its first run. Rows are only added, and a row
leaves the table only when its mutant does not build or its line is gone.

``make mutants`` runs every row of the units listed in
``dv/mutants/units.txt`` against its test, ``JOBS`` at a time. Each copy is
first elaborated with the synthesis lint of ``make elab``. A copy that the
lint refuses is a build error and is not simulated, so a fault that only the
simulator accepts is never counted as killed or survived. A row is killed
only when its test fails in simulation, by a wrong result, a checker
assertion or the testbench's cycle watchdog. A build error or a wall-clock
time-out is never a kill. The target fails unless every row that builds is
either killed, proved equivalent to the product RTL
(``dv/mutants/proved.txt``) or waived with a reason
(``dv/mutants/waivers.txt``, at most two waivers). ``make mutant-proofs``
runs every proof job named in ``proved.txt`` and fails unless each one
passes. How each proof works is described in Mutant proofs.

A row whose mutant does not build as a design can keep its place in the table
with the status ``no-build`` and the reason in its note column. The runner
plants and elaborates such a row, reports it as no-build and never simulates
it. It is neither a kill nor a survivor, and the target fails when a no-build
row elaborates after all.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Outcome
     - Rows
     - Rows by id
   * - Killed by its test
     - 52
     - M001 to M004, M006 to M010, M013, M015, M017 to M019, M022,
       M024 to M036, M039, M042, M045, M049, M051, M055,
       M056, M058, M060, M062, M063, M066, M067, M069 to M071, M074, M082,
       M083, M085, M087 to M090
   * - Proved equivalent
     - 9
     - M020, M037 and M068 with eqy, M038, M054, M064, M065 and M081
       with SymbiYosys miters, M073 with a SymbiYosys property proof
   * - Waived
     - 2
     - M016 and M021, reset values whose bounded miters hold but whose
       unbounded proofs did not close
   * - Does not build (no-build)
     - 8
     - M005, M023, M040, M041, M043 and M044 (inverted asynchronous reset),
       M072 and M086 (endless loop)
   * - Total
     - 71
     - every row of the table, in 21 of the 23 units of ``units.txt``
       (``hem_cordic`` and ``hem_mount`` have no row)

Every row was run by ``make mutants``, and every proof job by ``make
mutant-proofs``, in ``.ci/run`` on commit b88e187, and both targets passed.
With ``JOBS=2`` the proof jobs took 5 minutes 33 seconds at commit f3a6668,
M068 107 s of it, and the synthesis lint of each copy takes 1 to 3 s.

Rows that do not build
~~~~~~~~~~~~~~~~~~~~~~

Six rows invert the test of an asynchronous reset (``if (!(!rst_n))``),
which leaves no flip-flop that synthesis can build. The lint finds latches in
M005, M041, M043 and M044, and a register fed from itself under its
asynchronous control in M023 and M040. The simulator does run these copies,
so only the elaboration keeps them from counting as killed. The draw script
leaves out every ``if (!name)`` line whose ``name`` is on a ``negedge`` in the
same file, because inverting the test of an asynchronous reset never builds,
and the six rows keep their places because rows are only added. M072 counts
a generate loop down from 0 and M086 never advances a loop counter, so
neither loop ends and the lint refuses both.

Rows by unit
~~~~~~~~~~~~

The filter's rows (unit ``hem_kf``) run against ``kf_basic_2d``. M042 is
killed by a ``hem_kf_chk`` assertion and M045 by a wrong result, and M043 and
M044 do not build. M044, the inverted reset test of the pending bits, stands
in ``hem_float_scoreboard.v``.

The register file's rows stand in ``hem_regs_frame.v`` (M001) and
``hem_regs.v`` (M002), and the fusion rows M035 to M037 and M041 in
``hem_fusion_monitor.v`` and ``hem_fusion_store.v``. M037 is proved equal by
eqy, and M041 does not build.

The calibration unit's rows (unit ``hem_cal``) run against ``cal_random``
(M049 to M058) and ``cal_modes`` (M060 to M068). M049, M051, M055, M058, M060
and M063 are killed by wrong results, M056, M062 and M066 by wrong results
or ``hem_cal_engine_chk`` assertions, and M067 by the cycle watchdog. M067
inverts the condition ``cal_step_end && cal_cfg_rec_en`` of an ``if`` in
``hem_cal.v``, so the ``cal_busy`` of the first step of ``cal_modes`` never
falls. M054 changes the reset value of a stage of the ``LIMIT`` test in
``hem_cal_state``, and its miter proves by k-induction that no other signal
of the unit can differ.

M064 and M065 change the reset values of the ``CAL_VAR_THR`` and
``PRIOR_SPEED`` settings that ``hem_cal`` captures at every
``frm_setup_start``. No test reads the reset values, because a step starts
only when the captured ``CAL_EN`` is set, which only a setup can do. Their
miters (see Mutant proofs) prove by k-induction of depth 1 that every other
signal of the unit and the setting while the engine runs are equal in both
copies. The induction closes with two invariants that the miter proves as
well: until the first setup after reset ``cal_cfg_en`` is 0 and ``cal_state``
is idle, and from that setup on both copies hold the same setting. The only
assumption is reset in the first cycle.

M068 widens the zero padding at the top of the concatenation that places the
3 x 3 system in the solve matrix of ``hem_cal_engine``. The assignment drops
the bits above the matrix's width, so ``cal_modes`` and ``cal_engine_ground``,
whose ground jobs run solves in both regions, pass with the fault.
``m068.eqy`` proves the copies equal with the shared engine and
``hem_cal_operands`` as black boxes (see Mutant proofs). Its partition of the
program fetch is proved with ``abc pdr``, because under the ``sat`` strategy
it runs out of memory with the ground program.

The shared float engine's rows (unit ``hem_float``) run against
``kf_engine_random``. M069 and M074 are killed by ``hem_kf_engine_chk``
assertions, M071 by a wrong flag result, and M070 by
``cal_engine_random_init``. M072 does not build, and M073 is proved.

``hem_cal_engine_chk`` counts the issued float results that are not yet
written back. Its assertions ``a_write_back_issued`` and
``a_write_back_done`` fail on a write-back with none in flight and on a step
that ends with results in flight. They catch a read stage that replays an
issued instruction, whose second write of its destination mostly carries the
same value and changes no result that the unit and engine tests compare.

M070 sets the execute stage's valid bit at reset, so the engine executes the
power-up contents of its execute registers once after reset. In four-state
simulation those registers are x and no unit starts, so the other listed
tests pass with the fault. ``cal_engine_random_init`` runs the calibration
engine from a random two-state power-up of the engine. There the spurious
operation writes a result back with none in flight, and
``a_write_back_issued`` fails. A run of the filter engine's testbench from
the same kind of start (seed 5, 200 jobs, not listed) passes with the fault,
because ``hem_kf_engine_chk`` does not count the results in flight.
``cal_engine_random_init`` passes on the product RTL in the project simulator
and in Verilator.

M073 resets the solve's failed set to ones. The calibration engine clears the
set at the start of every job, and the filter's program never reads those
five flags, which ``m073.sby`` proves by k-induction (see Mutant proofs). The
row is listed in ``proved.txt``.

The refiner's rows run against ``hem_refiner_all_seed5``. M033 changes the
pass-3 point of a held state in the refiner solve. The information of a pair
of an active and a held horizontal state is not zero, so that point reaches
the information vector, and the test kills the row by a wrong information
vector. The text of M031 stands on two lines of ``hem_refiner_solve.v``, and
the runner takes the store of the ``SOL_SCALE`` results, as drawn.

M038 changes the LDL engine, and its miter replaces the float units by
models. Two lemma jobs prove what the models take from the units: their
latencies, the zero product and results that depend only on the operands of
their own job. The miter has ``ldl_floor`` and ``ldl_rel_off`` as free
inputs. Without its L[1][0] invariant it fails its induction, so the job is
not vacuous.

M009 is killed by ``ingest_seed2_streaming``, a test of the ci group, and by
``ingest_seed3_bubbles``, each by a nonzero span of the empty list 1.
``ingest_seed1`` does not kill it, because it starts with a narrow list about
a bin edge of one grid, followed by its two empty lists, so the stale span
that the fault lets through is zero on one grid and the smaller span is zero.

The ground unit's rows (M081 to M090, unit ``hem_ground``) were drawn over the
six ``hem_ground`` files against ``ground_random``, five in control logic and
five in data logic, with ids from M081 up (``--first 81``).

.. list-table::
   :header-rows: 1
   :widths: 10 30 40 20

   * - Row
     - Line
     - Fault
     - Outcome
   * - M081
     - ``hem_ground_sums.v`` 79
     - reset value of ``sum_valid`` 1
     - proved equivalent (``m081.sby``)
   * - M082
     - ``hem_ground.v`` 828
     - ``gnd_job_enough`` AND made OR
     - killed by ``hem_ground_chk`` (fused job with pass fields)
   * - M083
     - ``hem_ground_pass.v`` 166
     - ``if (buf_feeding)`` inverted
     - killed (wrong job count)
   * - M085
     - ``hem_ground_state.v`` 335
     - ``if (fin_planes[s])`` inverted
     - killed (wrong ``G_HEIGHT_ERR``)
   * - M086
     - ``hem_ground_lane.v`` 446
     - loop counter not advanced
     - no-build (endless loop)
   * - M087
     - ``hem_ground_pass.v`` 168
     - row count up instead of down
     - killed (cycle watchdog)
   * - M088
     - ``hem_ground_state.v`` 294
     - reset value of ``sta_mean_y`` all ones
     - killed (road words in reset)
   * - M089
     - ``hem_ground.v`` 737
     - low bits of the frame gate set to ones
     - killed by ``ground_gate_edge`` (wrong ``G_FLAGS``)
   * - M090
     - ``hem_ground_out.v`` 226
     - the record's count of labelled sensors falls instead of rising
     - killed (cycle watchdog)

M089 widens the frame gate by 127 in units of 2^-24, so a frame is passed
in error only when the road's step from its running means lies just above the
gate. The other tests of ``ground_unit.list`` pass with the fault.
``ground_gate_edge`` (prep ``ground_gate_prep.py``) runs each frame of the
model on a copy first, reads the step and sets ``GND_FRAME_GATE`` to the
largest gate under it, which it finds in frames 11, 12 and 15 of its 16. The
test passes on the product RTL and kills M089 in frame 11.

The relabel passes and the dependence test change lines near the rows of
``hem_frame_ctrl``, ``hem_dma``, ``hem_ingest``, ``hem_hypctl``,
``hem_fusion`` and ``hem_ground``. The runner follows each row's text, and
``make mutants`` and ``make mutant-proofs`` on this tree (``.ci/run``) give
52 killed, 9 proved equivalent, 2 waived and 8 no-build, with every proof
passing. No row was drawn on the new lines.
