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
one label per record in input order, the budget and the two-batch limit of the
controller, and FIFO safety.

Test groups
-----------

``make test`` runs the model self-tests and the ci group of every list in
``dv/tests/lists/``. ``make test-long`` runs the long group (30 more random
scenes and longer frame sequences). ``make robustness`` runs 500 generated
scenes through the RTL and the model against the ego-speed and label figures of
the requirements, and ``make accuracy`` runs 500 scenes with at least 60 degrees
of azimuth span through the RTL and compares each refined sensor velocity and
the fused twist with a float64 SciPy least-squares solve over the same final
inliers and weights, with cosines from float64 trigonometry of the same
quantized angles. Neither is part of CI.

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
       ``top_sequence``, unit test ``regs_seed2``
   * - Reset
     - ``top_reset`` (reset alone), ``top_reset_lists`` and
       ``top_reset_labels`` (reset in mid-traffic, then a clean frame), each
       with an APB access in the first cycle after reset
   * - Corner scenes
     - ``top_tunnel``, ``top_guardrail_sign``, ``top_all_degenerate``,
       ``top_seed0_6s``, ``top_truck``, ``top_truck_3d_es``,
       ``top_odometry_scale``, ``top_short_budget1`` to ``_5``,
       ``top_lists_0123``, ``top_all_gated``, ``top_standstill``,
       ``top_reversing``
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
   * - Latency target
     - ``top_latency`` (6 x 4,096 detections, 3-D, budget 256, read latency
       64)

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
rotation against float64 trigonometry (``dcu_*``), the sampler's draw sequence
and index histogram at an awkward accepted count (``hem_sampler_*``), the
solver against exact rational arithmetic (``hem_solver_*``), the scorer,
labeler, residual lane and controller (``hem_scorer_*``, ``hem_labeler_*``,
``hem_residual_*``, ``hem_hypctl_*``), the store and ingest (``store_*``,
``ingest_*``), the DMA with its own memory model (``dma_*``), the register file
(``regs_*``), the refiner with its LDL engine against the model's passes
(``hem_refiner_*``: 2-D and 3-D, unfolding, failing pivots, inliers at the
threshold, Huber knee and weights at their limits, lists of m and m + 1
inliers, a full half at full weight), the floating-point units and the LDL
engine against the model's operations (``hem_float_*``, ``hem_ldl_*``),
fusion and the monitor over frame sequences (``fusion_*``) and the leaf
modules, among them the shared normalizer of the adder and the fixed-point
conversion against a bit-by-bit shift (``hem_fnorm_*``). The unit testbenches share a clock, watchdog and store-scan stub
(``dv/unit/common/``).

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
``half_deg``.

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

In every frame of these tests every radar is predicted from the other
radars, so the prior is never used and the
``prior`` and ``no_prior`` variants differ in the fit only. The prior is
exercised by the centreline tests (``fus_misalign_front`` and the others with
two radars), the model self-test and the unit tests. ``fus_mon4_side_share`` turns the left side radar by 1 degree in scenes
where the twist of the other three radars carries more than the side radar's
own error into the front radar's prediction.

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

``make model-test`` also runs ``dv/model/monitor_float.py``. It takes the
refined sensors of every frame of these tests from the model and works the
monitor out again in float64. Every candidate average A(c, s) and every new
average must agree with the model's within 1.01 binary-angle units, the
chosen predictions must come from the same source, the suspect must be the
same unless the two smallest scores are within 2 units, and the read-outs of
a float64 chain of averages must agree within 2.5 units.

Cover points
------------

``make coverage`` runs the ci group in Verilator with line, branch and user
coverage, merges the data of every test and fails when a test fails or leaves
no data, when lines or branches of the RTL fall below 90 %, or when a cover
point of the plan is missing from the data or has no hit. It reads the data
from the test folder that the runner used (``build/tests``, or
``HEM_TEST_DIR`` when set) and writes the merged data, the figures, the
annotated sources, the figures of each file and the cover-point table to
``build/coverage/``.

Testbenches, checkers and the memory models of ``rtl/macros/`` are excluded
from the line and branch figures, each exclusion with its reason in
``dv/coverage/exclusions.vlt``. Everything else under ``rtl/`` counts,
including the constant tables that are generated into ``rtl/include/``. The
merged data keeps a unit's points once for its unit testbench and once for
the top level, so a line reached in only one of them counts once as hit and
once as missed, and the figure errs low.

Each cover point is a named ``cover property`` in a cover module bound to a
unit (``dv/checkers/hem_cover_*.sv``), written on the unit's port signals so
that it does not depend on the unit's internals. Where an event does not show
at one port, the cover module counts handshakes over the fit or the frame.
The cover modules are listed in ``dv/checkers/checkers.f``, so they are
bound in every top-level test. ``dv/coverage/cover_points.txt`` lists every
point of the plan and ``dv/coverage/cover_report.py`` prints its hit count
from the merged data.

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
   * - Both halves in every state, loading overlapping fitting
     - ``hem_cover_store``: ``sto_half_state``, each half in each of the five
       states, and one half LOADING while the other is FITTING, both ways.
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
       monitor hold, ``MOUNT_MISALIGNED`` set
     - ``hem_cover_fusion``: ``fus_status`` at ``fus_done`` (``TWIST_VALID``
       clear, or set with a held state), ``fus_misaligned``, and the
       monitor's ``fus_mon_update`` against the sensors usable in the frame.
       A hold is a usable sensor whose average was not updated.

Formal proofs
-------------

``make formal`` runs every SymbiYosys job in ``dv/formal/``, ``JOBS`` at a
time, each under a wall-clock limit (``FORMAL_TIMEOUT``, 1,800 s). A job
passes only when SymbiYosys reports PASS. A failed, undecided, timed-out or
erroring job fails the target. Each job wraps one unit in a proof module
(``*_prop.sv``) that assumes the hand-over rules of its neighbours from the
microarchitecture specification and asserts the unit's own. Every asserted
property is also a concurrent assertion in a bound checker, so it runs in
every simulation: in the unit's checker, or in ``hem_cover_proofs.sv`` for
the few that the unit checkers do not state.

.. list-table::
   :header-rows: 1
   :widths: 14 26 14 46

   * - Job
     - Properties
     - Size and depth
     - What the depth covers
   * - ``hem_fifo``
     - Level, full and empty against a reference queue, data order
     - WIDTH 3, DEPTH 4, unbounded
     - Every reachable state at this size. Other widths and depths are
       covered by simulation only.
   * - ``hem_store``
     - One half per role, writes only into the LOADING half, reads only by
       the owner, no read and write of a half in one cycle, sensor s in half
       s mod 2, ready flags, legal state steps
     - Unbounded, RAM read data free
     - Every reachable state of the ownership logic, for any sequence of
       loads, takes, label starts and frame starts that the neighbours'
       rules allow.
   * - ``hem_dma_rd``
     - Fixed ARID and attributes, address held until accepted, at most 16
       beats, no 4 KB crossing, at most 16 bursts outstanding, quiet in reset
     - Bounded, 30 cycles from reset
     - A frame start, the descriptor burst and list bursts. 16 bursts in
       flight are first reached at cycle 24, so the outstanding limit is
       exercised, and addresses and counts are free, so bursts start at any
       offset in a 4 KB page. Left out: anything after cycle 30, such as the
       end of a long list, the end of a frame and a second frame.
   * - ``hem_dma_wr``
     - Fixed AWID and attributes, address and data held until accepted, at
       most 16 beats, no 4 KB crossing, data only for an announced burst,
       WLAST on the last beat, quiet in reset
     - Bounded, 18 cycles from reset
     - A label job from its start through its first bursts, with a burst
       that meets its address early (cycle 6). Left out: a complete 16-beat
       burst, first reached at cycle 21. Depth 24 did not finish in 10
       minutes with either solver, so WLAST and the length of a full burst
       are checked only by the simulation checkers.
   * - ``hem_hypctl``
     - At most ``BUDGET`` hypotheses scored, at most two batches in flight,
       the fit ends within 24 cycles of the end-of-supply marker
     - ``BUDGET`` at most 6, bounded, 30 cycles from reset
     - One fit from the take to the stop. The end of a fit after the marker
       is first reached at cycle 24. The refiner inputs are left free, so the
       properties hold whatever the refiner does. Left out: a second
       sensor's fit, and budgets above 6, which only lengthen the same batch
       loop.
   * - ``hem_labeler``
     - Busy flag, one write start before the first beat with the job's
       fields, one beat per four records, lab_done after the last beat, a
       label gated exactly when its record was not accepted, zero padding
     - ``COUNT`` at most 12, bounded, 24 cycles from reset, residual results
       free
     - A whole job of up to three beats. A job of 10 records ends at cycle
       19. The residual results of the 16 lanes are free values, so every
       class decision is covered and the solver skips the multipliers.
       Left out: a job that follows another and counts above 12, which
       repeat the same beat loop.
   * - ``hem_sampler``
     - Indices distinct and below A, enough entries for a set, ordinals from
       0, at most 4 ``BUDGET`` sets and reads, nothing after the marker,
       nothing between fits
     - A at most 5, ``BUDGET`` at most 2, bounded, 26 cycles from reset,
       products free
     - The first set is delivered at cycle 19 and the marker after two sets
       at cycle 24. Every product of the sampler is a free value, so every
       spread decision is covered. Left out: a slot that gives up after 16
       candidates and a fit that uses all 4 ``BUDGET`` attempts, which need
       more cycles than the depth.

Each bounded depth was checked by running the same job in cover mode. The
cover statements of every proof module are reached within its depth, except
the full burst of ``hem_dma_wr``. An unbounded proof (``abc pdr``) did not
close for ``hem_labeler`` in 15 minutes or for ``hem_dma_wr`` in 10, so both
stay bounded.
