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

``make test`` runs the model self-test and the ci group of every list in
``dv/tests/lists/``. ``make test-long`` runs the long group (30 more random
scenes and longer frame sequences). ``make robustness`` runs 500 generated
scenes through the model against the requirement figures.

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
   * - Latency target
     - ``top_latency`` (6 x 4,096 detections, 3-D, budget 256, read latency
       64)

Three further lists push at the limits. ``review_front.list`` holds
front-end cases such as a count of exactly 4,096, label arrays ending on a 4 KB
boundary and errors on the last beat or burst of a frame. ``review_fit.list``
holds fit-side cases such as saturating velocities, unfolding indices of 7 and
8, budgets of 1, 255 and 256 and accepted counts at m and m - 1.
``coverage.list`` sweeps the early-stop table and the saturated label fields.

Unit tests cover what is hard to reach from the top: the CORDIC and mount
rotation against float64 trigonometry (``dcu_*``), the sampler's draw sequence
and index histogram at an awkward accepted count (``hem_sampler_*``), the
solver against exact rational arithmetic (``hem_solver_*``), the scorer,
labeler, residual lane and controller (``hem_scorer_*``, ``hem_labeler_*``,
``hem_residual_*``, ``hem_hypctl_*``), the store and ingest (``store_*``,
``ingest_*``), the DMA with its own memory model (``dma_*``), the register file
(``regs_*``) and the leaf modules.

Cover points
------------

The following must each be reached by the ci group. They are read from the
coverage data of ``make coverage``, which is not yet part of CI.

* every label class, unfolding indices of both signs and the out-of-range
  index,
* early stop taken, budget exhausted, supply exhausted with a partial batch and
  with an empty batch,
* prior accepted and rejected, a winner from each tracker,
* a set dropped by a slot giving up, by the spread check and by the
  conditioning test,
* a random read colliding with a fit scan,
* both halves in every state, loading overlapping fitting,
* every failure code, every AXI error case, 16 reads outstanding,
* every illegal-configuration rule.

Not yet built
-------------

The refiner and fusion have not been built. When they land, these cases join
the top-level list: a list of exactly m and m + 1 detections in a noise-free
scene (variance floor), all sensors low-consensus with a valid prior (fusion
fallback to the prior twist), two centreline radars with the front one
mis-mounted by 1 degree (mount-yaw monitor against the twist without the
sensor), and the fixed-point accuracy target against the float64 solve
(``dv/model/float_ref.py``).
