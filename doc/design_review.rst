Design review
=============

The architecture plan was reviewed before design work by reviewers who had only
the requirements and the plan. A second review of the plan worked further cases
through it. Each row below is a fault that was shown with a concrete case, the
fix in the specification, and the test or run that covers it. Test names
are those of the top-level test list (``dv/tests/lists/top.list``) and the unit
test lists, run by ``make test`` unless marked long.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A guardrail or tunnel list where every minimal set fails the spread
       check. The sampler runs dry and the controller waits for a full batch
       forever. The same hang follows when the supply ends with a partial batch.
     - serious (hang)
     - The sampler sends an end-of-supply marker. The controller closes a
       partial or empty batch at the marker, and a fit without hypotheses is
       low-consensus.
     - ``top_tunnel``, ``top_guardrail_sign`` and ``top_all_degenerate`` run to frame done and match the model.
   * - Seed 0 makes the XOR reseed of one slot all-zero, so that slot repeats
       one index forever.
     - serious (hang)
     - The reseed replaces a zero state with a fixed nonzero constant, and a
       slot gives up after 16 candidates.
     - ``top_seed0_6s`` (seed 0 at six sensors, so sensor 2 starts from a zero state), and the sampler unit tests ``hem_sampler_seed1`` to ``_seed3`` with seed 0 at every sensor index.
   * - A truck holds most of a side radar's view. The prior scores below the
       low-consensus threshold, is rejected, and the truck fit wins. A 1%
       odometry scale error at 30 m/s rejects the prior in a static scene.
     - serious (wrong fit)
     - The prior is judged by the best in-envelope inlier ratio against a
       separate, lower ``PRIOR_REJECT`` threshold, and while the prior stands an
       out-of-envelope hypothesis never wins.
     - ``top_truck`` and ``top_odometry_scale``. In both scenes the model keeps the prior and the winner at the true speed, and the RTL matches the model.
   * - Only an unambiguous velocity changes between frames, or the mounts keep
       their reset values after a reset. Stale unfolding reciprocals and mount
       matrices make aliased stationary returns look moving.
     - serious (wrong labels)
     - Mount matrices and wrap reciprocals are recomputed at every accepted
       START, and START is refused when unfolding is on with an unambiguous
       velocity below 1 m/s.
     - ``top_stale_constants`` (two frames that differ only in the unambiguous velocity), ``top_reset_lists`` and ``top_reset_labels`` (first frame after a reset), and ``top_illegal_config``.
   * - Highway speed with unfolding and no prior. Every forward stationary
       return carries the same fold, so no minimal set yields the true velocity.
     - serious (corner case fails)
     - Each set is expanded into trial hypotheses (see the second review, case
       2, for the final form).
     - ``top_highway_prior`` and ``top_highway_no_prior``.
   * - A list of exactly m detections gives a residual sum of 0 and an infinite
       inverse variance, so one noisy sensor dominates fusion.
     - serious (wrong twist)
     - The residual variance is taken over n - m degrees of freedom and floored
       at ``NOISE_VAR``, and a sensor below ``MIN_INLIERS`` is low-consensus and
       left out of fusion.
     - ``top_lists_0123`` (lists of 0 to 3 detections) for the low-consensus
       rule, ``refine_m_2d``, ``refine_m_3d``, ``refine_m1_2d`` and
       ``refine_m1_3d`` (lists of m and m + 1 detections), ``refine_noise_var_0``
       and ``refine_zero_variance`` for the floor. Because ``MIN_INLIERS`` is at
       least m + 1, a list of exactly m detections is low-consensus before
       refinement and enters no fusion.
   * - On a short list with early stop, whether batch b + 1 is scored depends on
       whether the hypothesis FIFO had filled, so the result depends on timing.
       Budget 1 with a prior scores four hypotheses.
     - serious (nondeterminism)
     - Batch b + 1 is always completed and counted, nothing after it starts
       before the decision on b, and each batch is capped at the remaining
       budget.
     - ``top_short_budget1`` to ``top_short_budget5`` (short lists, early stop on, random bus timing), the formal proof ``dv/formal/hem_hypctl.sby`` (at most two batches in flight, never more than the budget) and the controller unit tests.
   * - One LFSR step per candidate makes the candidate after a rejection the old
       one shifted by a bit, so indices cluster after rejections.
     - minor (biased draw)
     - Each candidate is taken after a 16-step leap-forward in one cycle.
     - The sampler unit tests compare the drawn index sequence with the model and print the chi-square of the index histogram at A = 3,072.
   * - Every sensor is low-consensus or missing with a valid prior at 30 m/s,
       and fusion falls back to zero speed.
     - minor
     - Fallback values come from the prior twist when it is valid, else zero,
       with the degenerate flag.
     - ``fus_low_consensus`` (every sensor low-consensus with a valid prior at
       30 m/s gives the prior twist) and the fusion unit tests.
   * - Distinct read IDs would let bursts return out of order, changing the
       accepted ordinals and the sampled sets with bus timing.
     - minor
     - One ARID for every read, ordinals in input order.
     - ``top_determinism`` (one scene under three bus timings, bit-identical images) and every ``+bus=random`` test.
   * - The multiplier and cycle budgets of the plan were too low.
     - minor (budget)
     - Budgets restated in the plan.
     - ``top_latency`` measures 125,012 cycles at full size, refiner,
       fusion and the mount-yaw monitor's pair solves included, against the
       150,000 of the requirements.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 3-D, early stop, valid prior, a truck holding 60% of the view and an
       odometry error inside the envelope. The early-stop ratio taken from the
       overall best (the truck) ends the fit after about 24 hypotheses, and in
       about a third of frames no all-static set was drawn. The prior is then
       rejected and the truck wins.
     - serious (wrong fit)
     - While the prior is valid the early-stop ratio comes from the in-envelope
       best, and the prior is judged only when the fit has ended.
     - ``top_truck_3d_es``.
   * - No prior, unfolding on, side radar at 40 m/s with v\ :sub:`u` of 15 m/s.
       Stationary returns span three aliases, three samples rarely share one,
       and the sensor ends low-consensus with every label ambiguous.
     - serious (wrong labels)
     - The common alias is replaced by 2 ``ALIAS_K`` + 1 trial speeds spaced
       less than 2 v\ :sub:`u` apart, and every sample is unfolded to the alias
       nearest its trial prediction.
     - ``top_side_alias`` (six sensors at 40 m/s with v\ :sub:`u` of 15 m/s and no prior). The model finds the true speed at every sensor and the RTL matches it.
   * - A flat guardrail scene with one overhead sign. The sign gives an
       elevation span above the threshold, the sensor stays in 3-D, nearly
       every set is ill-conditioned, and about half of the frames end
       low-consensus.
     - serious (wrong labels)
     - Spans are measured on 64-bin histograms with 1/32 of the accepted
       detections trimmed at each end.
     - ``top_guardrail_sign``. Every sensor falls back to 2-D with ``DEGENERATE`` and ``FALLBACK_2D``.
   * - Two centreline radars, the front one 1 degree off. Fusion fits vy and
       yaw rate exactly to both, the predicted front velocity equals the
       measured one, and the mount-yaw monitor reads about 0.
     - serious (missed flag)
     - Each sensor is compared with the twist solved without its own
       information. When the other sensors leave a state of the prediction
       open, the prior twist is the prediction, and without a prior the average
       is held. (Filling only the open state from the prior, the first form,
       let the rear sensor of this case see the front sensor's error, which the
       top-level test showed.) The rule was later replaced by the one of the
       review of the mount-yaw monitor rule below, which keeps this case.
     - ``fus_misalign_front`` and ``fus_misalign_half_deg`` (the front sensor is
       flagged, the rear never), ``fus_monitor_correct`` and
       ``fus_monitor_correct_long`` (correct mounts are never flagged).
   * - Unfolding on and a valid prior of 0 m/s at a true 40 m/s. Every sample is
       unfolded against the wrong prior, no hypothesis near the truth is formed,
       and the sensor is lost when the prior is rejected.
     - serious (lost sensor)
     - With a valid prior, sets alternate in draw order between unfolding
       against the prior and the trial expansion.
     - ``top_wrong_prior`` (prior of 0 m/s at 40 m/s). Every sensor gets ``PRIOR_REJECTED`` and a winner at the true speed.

Review of the refiner and fusion
--------------------------------

The bit-level rules of the refiner, the LDL engine, the solver number format and
fusion were reviewed before their RTL was tested, by a reviewer who had the
requirements, the plan and these sections only. The reviewer worked the cases
below with the reference implementation of the number format.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``NOISE_VAR`` of 0 and a noise-free sensor. The residual sum is 0, the
       information saturates, the pivots of the twist underflow and the twist
       reads 0 without a flag.
     - serious (wrong twist)
     - The variance is floored at 1 as well as at ``NOISE_VAR``.
     - ``refine_noise_var_0``, ``refine_zero_variance`` and the model's
       ``refiner_zero_noise_floor`` check.
   * - 3-D mode, every sensor fitted in 2-D, mount heights that differ. Pitch
       rate passes its pivot on the vx rows alone and the twist carries a noisy,
       unflagged pitch rate and a worse vx.
     - serious (wrong twist)
     - In 3-D mode vz and pitch rate are held when no sensor in the sum has
       vertical information, shown in ``TWIST_STATUS`` and flagged degenerate.
     - ``refine_vertical_pivot``, ``fus_tunnel_3d``, ``fus_tunnel_3d_6s`` and the
       fusion unit scenes with unequal mount heights.
   * - Two front-corner radars 1.6 m apart. Rounding each refined velocity to
       2\ :sup:`-11` m/s before fusion gives yaw-rate errors up to 0.019 deg/s
       against the float64 joint solve.
     - serious (accuracy target)
     - The information vector is built from the unrounded result of the last
       pass.
     - ``make accuracy`` (fused yaw rate, see the README's results).
   * - 3-D mode without a prior, where the leave-one-out solve has no vertical
       information. The vz pivot fails, so no prediction exists and the monitor
       never updates.
     - minor (missed flag)
     - Only failures of the states that enter the prediction count.
     - The fusion unit scenes without a prior in a 3-D tunnel.
   * - 20 inliers at one quantized azimuth near the x axis. The rounding of
       the products leaves a vy pivot just above 2\ :sup:`-10` of its diagonal,
       and vy gets a large, finite correction.
     - minor
     - No change. The case needs inliers within about 2 degrees of each other
       near the x axis, where the sensor is already flagged for its azimuth
       span and its covariance shows the weak direction.
     - Listed in the README's known issues.
   * - The sign of ``R_YAW_ERR`` was not stated, and software that adds it to
       ``MOUNT_YAW`` would double the error.
     - minor
     - The interface specification states that it estimates ``MOUNT_YAW`` minus
       the actual yaw.
     - ``fus_misalign_front`` compares the read-out with the model.
   * - The LDL engine text said that every skipped instruction costs a cycle,
       which contradicts its cycle table.
     - minor (documentation)
     - The text says that the inverse part of the program runs only on request.
     - Documentation only.
   * - The latency margin at the draw cap shrinks to a few percent if fusion
       forms every sensor's terms after the last sensor.
     - minor (budget)
     - Fusion forms each sensor's terms when its refinement ends.
     - ``top_latency``.

Review of the mount-yaw monitor rule
------------------------------------

The rule of the mount-yaw monitor was reviewed before its RTL was written, by
a reviewer who had the specification sections only and worked the cases below
with a float64 simulation of the rule.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Six radars, the rear right corner missing from the first frame and the
       rear left corner 1 degree off, and four radars with the right side radar
       missing and a prior. Under the first two-pass rule the rear radar's
       pass-1 share exceeded the turned radar's own error, so the rear radar
       became the suspect and was flagged at about 1.1 degrees.
     - serious (wrong flag)
     - The suspect is the sensor whose removal leaves the smallest largest
       candidate average of the other sensors, and each pair of sensors is
       solved once.
     - ``fus_mon6_missing_prior``, ``fus_mon6_missing_no_prior`` and
       ``fus_mon4_missing_prior``.
   * - Six radars, the front radar 1 degree and the rear left corner -0.7
       degree off. The correct rear right corner carried 85 % of the rear left
       corner's error and the rear radar 61 %, and both were flagged.
     - serious (wrong flag)
     - Sensors whose read-out already exceeds ``MONITOR_THR`` are left out of
       every prediction.
     - ``fus_mon6_two_off`` and ``fus_mon6_two_off_curve``.
   * - 3-D mode, four radars at one mount height, no prior, the front radar 1
       degree off. Pitch rate failed its pivot in the set of the side radars,
       so the rear radar kept its pass-1 value and was flagged.
     - serious (wrong flag)
     - Only vx, vy and yaw rate decide whether a solution predicts a sensor,
       and a failed pitch rate or vz keeps its fallback.
     - ``fus_mon4_level_3d``.
   * - "Largest magnitude taken as a 32-bit unsigned value" could be read as
       the raw bit pattern, and the two readings choose different suspects.
     - serious (ambiguous rule)
     - The magnitude is the absolute value formed as an unsigned number, so
       -2\ :sup:`31` counts as 2\ :sup:`31`.
     - The scoring case of the fusion unit testbench, the model self-test and
       the averages of both signs in the ``fus_mon4_*`` tests.
   * - Noise at start-up with four radars, no prior, 64 detections per radar,
       ``ALPHA_SHIFT`` 2 and the left side radar 0.5 degree off. A noisy
       correct radar became the suspect in the first frames and was flagged,
       about once in 48 runs.
     - serious (wrong flag, rare)
     - The suspect rule of the first row.
     - The noise sweep of ``make model-test``.
   * - Three usable radars without a prior. Every radar was flagged.
     - serious (wrong flags)
     - Without a valid prior and with fewer than four usable sensors the
       monitor leaves every average unchanged, because three sensors cannot
       tell which of them is misaligned.
     - ``fus_mon4_three_usable``.
   * - The specification said that a misaligned sensor's pass-1 error is its
       whole error while the others see only a share, but in some layouts the
       share reaches 1.2 to 2.7 times the error.
     - minor (wording)
     - The text says that the share depends on the layout and can exceed the
       misalignment.
     - Documentation only.
   * - The prior assumes no lateral velocity at the vehicle origin, so two
       radars with a prior and 0.1 m/s of true lateral velocity read about
       0.19 degree.
     - minor
     - Stated at ``PRIOR_SPEED`` and in the description of the monitor. The
       origin should be placed at the rear axle.
     - Documentation only.
   * - The interface did not say that an average changes only in frames with a
       valid prior or with at least four usable sensors.
     - minor (documentation)
     - Stated at ``R_YAW_ERR``.
     - ``fus_mon4_three_usable``.

Review of the twist filter specification
----------------------------------------

The twist filter's specification was reviewed by a reviewer who had no part in
it and worked from the requirements, the plan and its review, and the
specification sections alone. The review ran while the first RTL of the filter
was written, and the RTL was brought in line with every fix afterwards (the
unit and top-level tests named below check the fixed rules against the model). The reviewer worked F1 to F9
of the plan's review against the finished text, the mode changes (the filter
enabled and disabled at START with an update pending, a record waiting and
samples in the ring, 2-D and 3-D frames alternating, sensors dropping out, a
reset in mid-stream and the first cycle after it), the rules whose outcome
could depend on when a sample, START, ``fus_done`` or a write response
arrives, and the numbers (constants, Taylor polynomials, velocity sum, tick
range, gap and timeout, cycle budgets and ring limit, gate and
``REJECT_MAX``). The one-radar turn with a failed yaw pivot, the S pivots of
the update and the initialization were worked in float64, and the entries of
the anchor step's Jacobian were checked by hand against the model equations.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One front radar 3.7 m ahead, 2-D, no prior, a 0.2 rad/s turn with the
       yaw pivot failed, the filter uninitialized. It was initialized from the
       twist words, which hold yaw at its fallback, so vy started at
       0.739 m/s with a 4.7 mm/s deviation. The next updates, correct in
       themselves, gave NIS 516 and were rejected, and after ``REJECT_MAX``
       rejections the filter initialized from the same vy again.
     - serious (wrong twist)
     - The initialization is an update, without gate, of a prior state with
       the twist words as velocities, zero biases, roll and pitch from
       ``KF_ATT_INIT`` and the initial variances, so the gyro resolves the
       failed yaw rate as in every later update. Worked in float64 with a
       0.3 deg/s gyro bias, vy then starts at -19 mm/s with a 33 mm/s
       deviation, and the next frames' NIS is near 0.
     - ``kf_front_yaw_failed`` (one front radar, yaw pivot failed, no rejection), and the model self-test ``front_radar_init_in_turn`` (initialization inside the turn)
   * - The filter enabled at START k and disabled at START k + 1. Whether the
       sample at frame time k arrives before START k + 1 decides whether
       record k is written or measurement k is flushed, and with it the
       update count of every later record, although the ordering rules
       promised identical records.
     - serious (nondeterminism)
     - A disabling START while a measurement is queued is one of the ordering
       conditions, and the text says that which measurements complete before
       it depends on the stream's timing.
     - ``top_kf_disable_pending_timing``
   * - A repeated frame time while the first measurement still waits for its
       frame-time sample. Read as a conjunction, the lateness rule queued the
       second one for a second update at the same time.
     - minor (ambiguous rule)
     - A measurement is late when its frame time is not after the anchor, or
       not after the frame time of a queued measurement that is not late.
     - ``kf_repeated_frame_time`` (the frame time repeated while the first measurement at it waits)
   * - 2 kHz, a frame every 300 ms and 260 ms of radar data delay. Ring
       advances while nothing is queued put the anchor 4 ms after the next
       frame time with the stream in real time and 6 ms before it with the
       stream 10 ms late, so the measurement is late in one case and updated
       in the other, with every stated ordering condition met.
     - minor (nondeterminism beyond the ring limit)
     - No ring advance at all is an ordering condition, which the ring limit
       of the Limits table gives.
     - ``top_kf_ring_advance_before_start``
   * - The IMU stops right after the sample that became the time origin, and
       two measurements are applied by timeout. The second extrapolation used
       zero specific force, so vz fell by about 1 m/s in 100 ms.
     - minor (wrong state after a timeout)
     - The time-origin sample becomes the newest sample, and its fields are
       used by the extrapolation.
     - the model self-test ``timeout_from_origin_sample`` and ``kf_cycle_timeout_origin``
   * - 2 kHz with 250 ms between an update and the next frame time. At START
       the anchor catches up through about 500 samples, up to 750,000 cycles
       at the stated bound, and the input FIFO could fill in a case the
       ``s_imu_tready`` text did not name.
     - minor (port behaviour)
     - The current state steps every accepted sample before the next anchor
       step, so the catch-up never holds the stream off.
     - ``top_kf_catchup_tready``
   * - A disabling START or a time-base reset during a re-propagation, an IMU
       beat in the cycle of an enabling or disabling START, and a snapshot
       read in the cycle the filter becomes uninitialized had no stated
       outcome.
     - minor (missing outcome)
     - Contention rows: the update counts as completed once it has ended and
       its record is written, a beat in the START's cycle belongs to the
       setting before it, and the snapshot in that cycle holds the last state
       or zeros.
     - ``top_kf_flush_during_repropagation``, ``top_kf_beat_at_start`` and
       ``top_kf_snap_at_uninit``, and at the exact cycle
       ``kf_cycle_beat_enable``, ``kf_cycle_beat_disable``,
       ``kf_cycle_disable_update_end``, ``kf_cycle_snap_tb_reset`` and
       ``kf_cycle_snap_reject``
   * - Which samples near an initialization or an uninitializing rejection get
       an output beat depends on timing, and the text read as one beat for
       every sample while initialized.
     - minor (free order not stated)
     - The ordering rules list it as free.
     - ``top_kf_beats_around_init``
   * - ``KF_GAP`` at 2\ :sup:`31` or above. No step exceeds it, so an IMU
       reboot drops every sample for up to 2\ :sup:`31` ticks, or is
       integrated as one forward step of 1.3 10\ :sup:`9` ticks. ``KF_GAP``
       of 0 makes every sample a time-base reset.
     - minor (setting undoes F4)
     - A START with ``KF_EN`` set and ``KF_GAP`` 0 or at least 2\ :sup:`31` is
       refused as illegal.
     - ``top_kf_gap_illegal``
   * - A ``KF_TIMEOUT`` shorter than the anchor's catch-up at START (2 kHz,
       200 samples to the frame time and 100 after it). The timeout stepped
       the anchor through every ring sample past the frame time, extrapolated
       ``KF_GAP`` ticks further and set the anchor back to the frame time.
     - serious (corrupt state)
     - The timeout counts only the cycles in which no beat at or after the
       frame time has been taken from the stream, so it waits for the IMU and
       never for the engine. When it fires, the anchor steps only through the
       ring samples before the frame time and extrapolates from the newest of
       them.
     - ``top_kf_timeout_during_catchup``
   * - An initialization prior with zero velocity and ``KF_P0_VEL`` of
       1 (m/s)\ :sup:`2` (the first form of the fix above). At 40 m/s with a
       weak first frame (R = 5 10\ :sup:`-4` (m/s)\ :sup:`2`) vx started
       20 mm/s low, always toward zero.
     - minor (bias)
     - The prior's velocities are the ego record's velocity words with
       variance ``KF_P0_VEL``, so the pull is toward the fused twist.
       ``KF_P0_VEL`` keeps its reset value, because a much larger prior
       variance would be lost to cancellation in the covariance update.
     - every initialization of ``kf_basic_2d``, ``kf_basic_3d`` and ``top_kf_2d`` (prior from the twist words); no test measures the pull of a weak first frame

Plan review F1 to F9 against the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case of the plan's review was worked against the finished text. The
sections named are those of the Hronov-EME interface specification and the
Hronov-EME microarchitecture specification.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Case
     - Rule that fixes it
     - Covered by
   * - F1. Back-to-back frames with the filter busy, the IMU stopped or the
       output held off.
     - Interface, "Twist filter" and its "Measurements" (two-entry queue
       taken at START, a measurement that finds it full is dropped), "IMU and
       filter streams" (output beats dropped for a full FIFO), and
       microarchitecture, "Twist filter", "Sequencing and time" (the anchor
       steps toward a committed frame time as samples arrive). With the IMU
       stopped and ``KF_TIMEOUT`` at its reset value 0 the queue stays full
       and later measurements are dropped, so the test must expect that or set
       a timeout.
     - ``top_kf_busy_back_to_back``, ``top_kf_imu_stopped``,
       ``top_kf_out_held`` and ``top_kf_latency``
   * - F2. One front radar in a turn with the yaw pivot failed, and a 3-D
       frame with vz held.
     - Microarchitecture, "Twist filter", "Measurement rows" (rows from the
       refactored information, a failed state keeps its entries) and
       "Initialization" (an update of a prior state). Worked in float64: the
       vy row is vy + 0.0646 times the yaw rate in deg/s, the update leaves vy
       within 2 mm/s with a 0.3 deg/s gyro bias, and the initialization
       needed the first finding above. Interface, "Measurements" (pseudo
       row whenever vz is held or failed).
     - ``kf_front_yaw_failed``, ``kf_vz_held_3d`` and ``top_kf_2d``
   * - F3. Frame-time sample evicted before the ego record, eviction
       depending on bus timing.
     - Interface, "Measurements" (lateness decided at START, the anchor never
       passes a committed frame time), "Limits" (ring of 512 samples) and
       "Ordering". Beyond the ring limit see the fourth finding above.
     - ``top_kf_ring_near_full_timing``
   * - F4. IMU reboot, timestamp wrap, backward sample, late samples after a
       timeout.
     - Interface, "Times and samples" (time-base reset above ``KF_GAP``,
       modular comparison, drops), "Measurements" (timeout capped at
       ``KF_GAP``, later samples not after the frame time dropped) and
       "Legal configuration" (``KF_GAP`` range).
     - ``kf_time_restart``, ``kf_time_wrap``,
       ``kf_backward_repeated`` and ``top_kf_imu_stopped``
   * - F5. Cornering, braking and a grade with level gravity.
     - Microarchitecture, "Twist filter", "State and conventions", "State
       step" and "Anchor step" (roll and pitch in the state, gravity rotated
       into the vehicle frame).
     - ``make kf-accuracy`` (six generated drives through the RTL, no gate rejection in 3,570 updates) and ``kf_accuracy_short``
   * - F6. Noise settings changed at START, two IMU arrival timings.
     - Interface, "Measurements", Settings, and microarchitecture,
       "Sequencing and time", Settings (settings latched with the
       measurement, used from its frame time).
     - ``top_kf_settings_change_timing``
   * - F7. Write error on the filter record, address replaced meanwhile.
     - Interface, "Filter record and snapshot" and "Errors" (address captured
       at START, error only in filter status).
     - ``top_kf_rec_bresp_err``
   * - F8. Filter disabled while an update waits for samples.
     - Interface, "Measurements", Disabling, and "Contention" (flushed and
       counted, no record), with the ordering condition of the second finding
       above.
     - ``top_kf_disable_pending``
   * - F9. A frame re-run with the same frame time.
     - Interface, "Measurements" (late when not after the anchor or a queued
       frame time), with the third finding above.
     - ``kf_repeated_frame_time``

Review of the filter timeout and lateness rules
-----------------------------------------------

The interface and microarchitecture specifications gave two timeout rules. The
interface counted for the oldest measurement in the queue, and the
microarchitecture for the oldest one that is not late. Before the RTL was made
to follow either, a reviewer who had no part in the filter worked the cases
through both texts and the reference model: a late head waiting for the record
buffer with a second measurement behind it (its frame-time sample before, at
and after ``KF_TIMEOUT``), a head queued without a time origin, a flush by a
disabling START or a time-base reset after the timeout fired, reset in
mid-wait, the first measurement after a time-base reset, and the ordering
guarantee. The reviewer read the specifications and the model, not the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A late measurement M1 at the head waits for the record buffer because
       the memory has not taken the previous record. M2 behind it has its
       information in, and its frame-time sample arrives ``KF_TIMEOUT`` cycles
       later but before M1 leaves. The microarchitecture's rule fires M2's
       timeout, extrapolates and drops the real sample, although M2 cannot be
       processed before M1 leaves.
     - minor (data given up under backpressure, texts in conflict)
     - Only the head counts, when it is not late and was queued with a time
       origin. Both texts say so, with the cost: with the IMU really
       stopped, a measurement behind a waiting head times out later by at most
       that wait. The RTL and the model count for the head.
     - ``kf_cycle_timeout_rule``
   * - M0 is processed by timeout, so the anchor stands at its frame time
       with no sample after it. M1 is late with a frame time at or before
       M0's and waits for M0's record. The interface text let M1 count and
       fire, which extrapolates backward and sets ``TIMEOUT`` on a ``LATE``
       record.
     - minor (text)
     - The interface's timeout paragraph names the same conditions as the
       microarchitecture: not late, queued with a time origin.
     - ``kf_gaps_timeouts``
   * - A head queued without a time origin counted as not late in the
       microarchitecture's timeout and anchor rules. A timeout would
       extrapolate over ft - ta, which need not be positive, and move an anchor
       that such a measurement must leave alone.
     - minor (text)
     - The anchor, ring-advance and timeout rules of the microarchitecture
       name measurements that are not late and were queued with a time origin.
       The RTL and the model already left such measurements out.
     - ``kf_gaps_timeouts`` (initialization by timeout), ``kf_late_after_no_origin``
   * - M1 is queued without a time origin, with a frame time of an old time
       base far ahead. A sample is accepted, and START 2 commits a frame time
       at or before M1's. The interface text, and the RTL, judged M2 against
       M1, so M2 was late only while M1 still waited for the record buffer,
       which depends on the memory's timing.
     - serious (record depends on bus timing)
     - Lateness is judged against queued measurements that are not late and
       were queued with a time origin, in both texts. The RTL's lateness test
       leaves such measurements out, as the model does.
     - ``kf_late_after_no_origin``
   * - A timeout fires and its update is then rejected or finds the filter
       uninitialized. The ordering condition "no measurement is applied by
       timeout" did not cover it, although its record depends on when the
       samples arrived.
     - minor (text)
     - The condition reads "no timeout fires (``KF_TIMEOUTS`` does not
       change)".
     - ``kf_gaps_timeouts`` (rejection by timeout against the model)
   * - A beat at or after the frame time is taken in the cycle in which the
       count reaches ``KF_TIMEOUT``. Neither text said which wins.
     - minor (text)
     - Both texts state the outcome as free. Timeouts are outside the
       ordering guarantee.
     - none at that exact cycle
   * - The head counts while the record before it waits for the memory, and
       its sample arrives after ``KF_TIMEOUT`` but before that record leaves.
     - none
     - No change. The IMU was late by more than ``KF_TIMEOUT`` there, which
       is what the timeout measures.
     - not applicable
   * - A timeout fires and the measurement is flushed before its update by a
       disabling START or a time-base reset while the record buffer is full.
       The timeout mark stayed set in the RTL, so the next measurement's
       record carried ``TIMEOUT`` and was counted in ``KF_TIMEOUTS``.
     - minor (wrong flag and count)
     - The RTL drops the mark with the flushed measurement, as the model does.
     - ``kf_timeout_flushed``

Findings of the filter proof
----------------------------

The bounded proof of the filter's ring and anchor rules (``hem_kf_ring``) found
two faults of the RTL that the simulation tests had not reached. Each was
fixed in the RTL and the specification, and the proof was run again without
an assumption about the window.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A beat whose check ends in the cycle after a START's commit gives a
       time-base reset. The queue had compared the frame time with the old
       anchor, and the flush in the next cycle spared the new entry, so the
       measurement waited at a frame time the anchor had passed. With the
       ring full the stream stayed held off until a disabling START. Found by
       the bounded filter proof (``a_anchor_held`` at cycle 16).
     - serious (the filter stops taking samples)
     - A flush that lands while a START is judged makes the queue judge it
       again against the new origin and the flushed queue. The interface
       states the two legal orders as free.
     - ``make formal`` (``hem_kf_ring``, without an assumption about the
       window)
   * - A START is committed after a disabling START but before the sequencer
       has forgotten the time origin, for example while an update runs. It
       was judged against the old origin and waited for the anchor, and the
       next sample became a new origin past its frame time. Found by the
       bounded filter proof (``a_anchor_held`` at cycle 20).
     - serious (the filter stops taking samples)
     - Until the origin is forgotten, a START is judged as one without a time
       origin, as the interface states for any START after a disabling one.
     - ``make formal`` (``hem_kf_ring``, without an assumption about the
       window)

Review of the mount autocalibration specification
-------------------------------------------------

The mount autocalibration specification was reviewed by a reviewer who had no
part in it, before the calibration RTL was written. The review worked from the
requirements, the plan with its review C1 to C8, and the specification
sections alone, and no RTL was read. It worked C1 to C8 against the finished
text, the mode changes (calibration and correction switched at START, 2-D and
3-D frames alternating, the sensor count changed, a sensor missing or
low-consensus, a mount register rewritten, the clear bit, a reset in
mid-drive, a START during a step and at once after ``FRAME_DONE``, calibration
disabled with corrections learned), the rules whose outcome could depend on
bus or START timing, and the operations that meet on the same state (a clear
and a step, a record waiting while the next step or clear comes, a filter
record and a calibration record). The signs of H = [p]\ :sub:`x` G and
z = r + H c\ :sub:`used` were checked by hand against the plan's
linearization and are right: the columns of G are the derivatives of
R = Rz Ry Rx, and every entry of H in the step is the matching entry of the
cross product. RAD, BAM and DEG2RAD are the nearest 30-bit mantissas, and the
register reset encodings give the stated values. The gate lets a 3 degree yaw
error in at 10, 25 and 40 m/s (misfit 0.52, 1.31 and 2.09 m/s against 0.87,
2.18 and 3.49 m/s) and rejects a fit 20 degrees off. Forgetting is skipped for
k = 0, c stays within 16 bits for every ``STEP`` and ``LIMIT``, and a record of
at most 96 bytes at a 128-byte aligned address never crosses a 4 KB boundary.
The clears, the step and the record copy depend only on the STARTs. The cycle
budget was estimated, not counted. Six solves of up to 510 cycles and the
first sensor's pre-solve chain fit in 4,000 cycles only because the pre-solve
of each later sensor overlaps the solve before it. The observability cases
were worked in float64 with the reset values (front radar with a field of view
of 120 by 20 degrees, corner radar at 45 degrees, 20 frames per second,
straight driving, lane keeping with 0.03 m/s of lateral velocity at the sensor
and 0.3 g turns), and so were the proposed fixes. The format's rounding was
not emulated, so the ridge's pivot precision at large information was only
estimated by hand.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A front radar with a mount pitch of 0.05 degree or more never gets its
       yaw observed. The roll axis is the boresight, whose z component is
       -sin(pitch), so the horizontal rows see yaw minus sin(pitch) times
       roll, and the unexcited combination adds sin\ :sup:`2`\ (pitch) / ε to
       the yaw variance. At 20 m/s, straight, the yaw diagonal of
       (Λ + ε I)\ :sup:`-1` settles at 5.7 10\ :sup:`-8` rad\ :sup:`2` with
       pitch 0, 8.2 10\ :sup:`-7` at 0.05 degree and 2.7 10\ :sup:`-3` at
       -3 degrees, against ``CAL_VAR_THR`` of 1.2 10\ :sup:`-7`. A 1 degree yaw
       error is never corrected.
     - serious (never corrects)
     - Axis j is observed when it is not in F, its estimate's variance
       Q[j] = P[j][j] - ε (sum over k of P[j][k]\ :sup:`2`) is below
       ``CAL_VAR_THR``, and its resolution is high, ε P[j][j] <= 1/16. Q
       leaves out the ridge's own variance of the unexcited combinations,
       and the resolution test keeps out an axis that an unexcited
       combination holds in part (the corner radar of C2 has 1/2). Worked
       in float64 with the next two fixes, the pitched radar's yaw is
       observed from frame 8, and after frame 1,000 its c stays within
       0.05 degree of the error.
     - ``top_cal_pitched_yaw`` (front radar at a mount pitch of -3 degrees,
       3-D, 1 degree of yaw error) and ``make cal-accuracy``
   * - The ridge does not hold a weakly excited combination. The step's fixed
       point is Λ\ :sup:`-1` η, and ε only slows each step toward it, so a
       combination whose information is near or below ε walks to the noisy
       least-squares value. Front radar at pitch -3 degrees, 3-D, 20 m/s,
       lane keeping: the roll estimate ended 11 to 39 degrees from zero after
       4,000 frames and carried 4.7 to 7.3 degrees into the yaw estimate (four
       seeds). Corner radar, 3-D, lane keeping: pitch and roll estimates
       reached 94 to 356 degrees within 2,500 frames (eight seeds).
     - serious (wrong estimate read out, and a wrong correction once the
       observed test above is fixed)
     - Anchor the ridge at the correction: rhs[j] = eta[j] - sum over k of
       L[j][k] dhat[k] + ε (uc[j] - dhat[j]), with uc[j] =
       ``mul(fl(c_j, 0), RAD)`` of the sensor's current c, so that
       δ̂ = (Λ + ε I)\ :sup:`-1` (η + ε uc). Reset ``CAL_EPS`` to 128
       rad\ :sup:`-2` (0x00070001, a spread of about 5 degrees, the reset
       ``LIMIT``), because at ε = 1 the anchored estimate still scattered by
       up to 3.3 degrees in yaw in the pitched case. The specified reset value
       is 2,048 (see the findings of the model and the drives below).
     - ``cal_weak_combination_hold_seed1`` and ``_seed2`` (model self-test,
       lane keeping for 4,000 frames) and ``top_cal_corner_lane_keeping``
   * - The reset ``CAL_VAR_THR`` of 2\ :sup:`-23` rad\ :sup:`2` is below what
       the weight cap and ``FORGET`` of 8 can reach. Front radar, pitch 0,
       straight: the yaw variance settles at 2.3 10\ :sup:`-7` at 10 m/s, so
       yaw is never observed, and it is first observed after 488 frames at
       15 m/s. A front radar's pitch in 3-D settles at 7.4 10\ :sup:`-7` at
       30 m/s and is never observed. The C1 test at 10 m/s cannot converge.
     - serious (never corrects)
     - Reset ``CAL_VAR_THR`` to 2\ :sup:`-19` rad\ :sup:`2` (0x00ED0001,
       about (0.08 degree)\ :sup:`2`). With the present test, yaw is then observed after 34 frames at
       10 m/s and 168 frames at 5 m/s, and a front radar's pitch in 3-D after
       516 frames at 20 m/s. With all three fixes a 3 degree yaw error at
       10 m/s was corrected to within 0.05 degree in float64. The specified
       reset value is 2\ :sup:`-21` (see the findings of the model and the
       drives below).
     - ``top_cal_startup_yaw`` at 10 m/s, and ``make cal-accuracy``, which
       reports the first observed time of every axis
   * - C6 is not fixed. With ``LIMIT`` 0 every update of an observed axis
       whose estimate rounds to a nonzero binary angle is cut. An observed
       axis has a standard deviation of up to 3.6 binary-angle units, so a
       correctly mounted radar is cut and gets ``MOUNT_MISALIGNED`` in most
       frames (about nine in ten at the threshold variance).
     - minor (false ``MOUNT_MISALIGNED``)
     - The ``LIMIT`` flag does not follow the clamp. An update sets it when
       the magnitude m of δ̂\ :sub:`j` of an observed axis exceeds ``LIMIT``
       in radians and (m - ``LIMIT``)\ :sup:`2` > 16 Q[j], four standard
       deviations of the estimate, or when a c beyond ``LIMIT`` remains.
     - ``top_cal_limit_zero``
   * - A corner radar's pitch and roll are told apart only by lateral or
       vertical velocity at the sensor, and a front radar's roll only by
       lateral velocity. With 0.3 g turns 30 % of the time at 15 m/s, the
       corner radar's pitch and roll variances settle at
       2.3 10\ :sup:`-3` rad\ :sup:`2` with ``FORGET`` 8 and
       4.5 10\ :sup:`-5` with ``FORGET`` 15, far above any useful threshold.
       The text says that turns reveal roll, and the C2 test expects both
       axes to converge after a turn, which no drive can give.
     - minor (misleading text, test that cannot pass)
     - The interface's Estimate says that roll, and pitch and roll of a radar
       turned away from the car's axis, need several m/s of lateral velocity
       at the sensor held for minutes, and are not observed in ordinary
       driving. The C2 test checks that pitch and roll corrections stay
       unmoved through the turns.
     - ``top_cal_corner_roll`` (unmoved) and ``make cal-accuracy``, which
       lists the axes that each drive observes
   * - ``LIMIT`` lowered from 910 to 400 with c = 900 on yaw. At the next
       update c jumps by 500 units (2.7 degrees) although ``STEP`` is 4. On
       an axis that is not observed, c stays at 900 above the new limit with
       the ``LIMIT`` flag clear.
     - minor (rate limit broken, flag missing)
     - An observed axis takes n = c + clamp(clamp(t, -LIMIT, LIMIT) - c,
       -STEP, STEP), so c never moves by more than ``STEP`` and returns from
       above a lowered limit at ``STEP`` per update. An axis that is not
       observed keeps its c, because the correction must change only on
       observed axes. The ``LIMIT`` flag is set while the magnitude of c
       exceeds ``LIMIT``, so the frames that use such a c carry
       ``MOUNT_MISALIGNED``.
     - ``top_cal_limit_lowered``
   * - The next step waits until the record of the step before has been
       handed to the DMA, and nothing orders that record before the next
       frame's ego record. With write backpressure the DMA may take the
       record after that ego record, so at ``FRAME_DONE`` the step has not
       started, and a START at once waits for the handover and a whole step.
       The wait is then unbounded, against "under 4,000 cycles".
     - minor (budget not met)
     - A calibration record that is ready is taken ahead of every write burst
       that has not started, so it is handed over before the next frame's
       ego record and the step has started before that frame's
       ``FRAME_DONE``.
     - ``top_cal_back_to_back_wr_stall`` (START at once after every
       ``FRAME_DONE`` with the write channel held off, ``HOLD`` under 4,000
       cycles)
   * - Software told to read the read-outs after ``CAL_DONE`` can read the
       next step's values. With a START at once after ``FRAME_DONE``, the
       record of step n is handed over and step n + 1 starts before the write
       response of record n, which sets ``CAL_DONE``.
     - minor (inconsistent read-out)
     - The interface says that the read-outs hold a step's result only until
       the next step starts (``CAL_STATUS.BUSY``), and that software that
       restarts at once takes the calibration record instead.
     - ``top_cal_back_to_back`` (record against model, read-outs only while
       ``BUSY`` is clear)
   * - The ``R_YAW_ERR`` register text was not updated. It lists only a
       change of ``MOUNT_YAW`` as a clear, while Clearing also clears it by a
       change of ``MOUNT_PITCH`` or ``MOUNT_ROLL`` and by ``CAL_CLEAR`` with
       ``CAL_EN`` set. With corrections applied it estimates ``MOUNT_YAW``
       plus the yaw of ``CAL_CORR`` minus the actual yaw, so subtracting it
       from ``MOUNT_YAW`` alone no longer corrects the mount.
     - minor (contradiction)
     - Rewrite the ``R_YAW_ERR`` entry with both clears and with the yaw in
       use (``MOUNT_YAW`` plus the correction when the frame applies
       corrections).
     - ``top_cal_clear_monitor`` (``MOUNT_PITCH`` change and ``CAL_CLEAR``
       with ``CAL_EN`` set clear ``R_YAW_ERR``)
   * - ``CAL_EPS`` with M = 0 is legal and gives ε = 0. A combination that
       the drive has not excited then has a pivot at rounding level, and its
       estimate becomes the quotient of two rounding errors, saturating the
       read-outs.
     - minor (garbage estimate)
     - A START with ``CAL_EN`` set and M = 0 in ``CAL_EPS`` is refused as
       illegal.
     - ``regs_seed1`` and ``regs_seed2`` (refused START, ``CFG_ERR``) and
       ``top_cal_illegal`` (legality at the top level)

Plan review C1 to C8 against the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case of the plan's review was worked against the finished text. The
sections named are those of the Hronov-EME interface specification and the
Hronov-EME microarchitecture specification.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Case
     - Rule that fixes it
     - Covered by
   * - C1. A 3 degree yaw error at start-up, the gate in velocity.
     - Interface, "Mount autocalibration", "Estimate" (gate angle
       ``CAL_GATE`` times the predicted speed) and "Calibration
       configuration", and microarchitecture, "Mount autocalibration", "Step
       of a sensor" (gate on the misfit). At 10 m/s it also needs the third
       finding above.
     - ``top_cal_startup_yaw`` (10, 25 and 40 m/s), ``top_cal_wrong_fit_gated``
       (truck fit rejected and counted in ``CAL_REJECTS``) and
       ``make cal-accuracy``
   * - C2. Corner radar, straight driving, roll error passed to pitch.
     - Microarchitecture, "Step of a sensor" (ridge solve for the change),
       "LDL solve" (relative test off), and interface, "Estimate" (an
       unexcited combination stays near c), with the first two findings
       above applied (anchored ridge, observed test on the data variance).
       Turns do not separate pitch and roll of a corner radar (fifth
       finding), so the test checks that both corrections stay unmoved.
     - ``top_cal_corner_roll``, ``top_cal_corner_roll_long`` and
       ``make cal-accuracy`` (drive ``corner_roll``)
   * - C3. Weak lateral excitation, roll passing on noise.
     - Interface, "Estimate" (observed only below ``CAL_VAR_THR``) and
       "Correction", and microarchitecture, "Step of a sensor" and
       "Correction and read-outs" (c moves only on observed axes).
     - ``top_cal_weak_lateral`` (long straight drive, roll correction stays
       0)
   * - C4. One radar with the prior in a 0.3 g turn.
     - Interface, "Estimate" (prior refused at or above ``CAL_ALAT``) and
       the ``ALAT_REFUSED`` flag, and microarchitecture, "State and settings"
       (prior refusal).
     - ``top_cal_one_radar_turns``
   * - C5. The step inside the frame latency.
     - Interface, "Frame sequence", "Contention" (START while the step runs)
       and "Ordering", and microarchitecture, "Sequencing" and the
       "Calibration" hand-over (``cal_busy``, ``frm_setup_start``), with the
       seventh finding above applied (a ready calibration record goes ahead
       of every write burst that has not started).
     - ``top_cal_latency`` (calibration and correction on),
       ``top_cal_back_to_back`` and ``top_cal_back_to_back_wr_stall``
   * - C6. ``LIMIT`` of 0 flags every sensor.
     - Interface, "Correction" and the ``MOUNT_MISALIGNED`` flag, and
       microarchitecture, "Correction and read-outs", with the fourth finding
       above applied (the ``LIMIT`` flag marks an estimate beyond the limit
       by four standard deviations, not a cut).
     - ``top_cal_limit_zero``
   * - C7. Write error on the calibration record.
     - Interface, "Errors" (counted in ``CAL_WR_ERR``, ``CAL_STATUS.WR_ERR``,
       no frame flag) and "Calibration status and read-outs".
     - ``top_cal_rec_bresp_err``
   * - C8. No pivot threshold register in ``hem_ldl``.
     - Microarchitecture, "LDL solve" (relative test off for the calibration
       step) and the "Calibration" hand-over (``ldl_rel_off``), with the
       observed test of "Step of a sensor".
     - ``hem_ldl`` unit tests, whose systems include 2,611 with
       ``ldl_rel_off`` high (``hem_ldl_seed1`` to ``hem_ldl_seed6_long``),
       and ``top_cal_ridge_pivot``

Findings of the calibration model and drives
--------------------------------------------

The bit-accurate model's self-test and the closed-loop drives of
``make cal-accuracy`` (the frame model with its calibration step, six radars,
20 frames a second, 40% moving targets) found three more faults after the
review's fixes were applied. The reset values were changed for the first two.
The third is a setting of ``MONITOR_THR`` that the drives use and the
README recommends, and its remainder is a known issue.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Front radar at a mount pitch of -3 degrees, 3-D, straight at 20 m/s, a
       1 degree yaw error, corrections on, ``CAL_EPS`` 128. The correction
       stopped at 0.615 degree after 2,000 steps, and yaw was no longer
       observed from step 20. Once c turns the yaw in use, the boresight
       gains a y component and roll enters the vertical row. A combination
       whose information is near ε has a data variance of up to
       1 / (4 ε) along it, and its yaw share of sin\ :sup:`2` (pitch) lifted
       the yaw's Q above the threshold.
     - serious (partial correction)
     - Reset ``CAL_EPS`` to 2,048 (0x000B0001, a spread of about
       1.3 degrees around c). The yaw is then observed throughout and c
       reaches 1.000 degree, also with 0.03 m/s of lateral sway, and a
       3 degree yaw error at 10 m/s is corrected to within 0.01 degree on
       both a level and a pitched radar (model, linearized steps).
     - ``cal_pitched_yaw_corrected`` (model self-test) and
       ``top_cal_pitched_yaw``
   * - Six radars, 60 s with turns, ``CAL_VAR_THR`` 2\ :sup:`-19`. The
       pitch of a correctly mounted front or rear radar and the roll of a
       side radar were marked observed after about 20 s against vertical
       references that another radar's unobserved pitch or roll error
       biases, and correctly mounted radars took up to 0.54 degree of
       correction.
     - serious (wrong correction)
     - Reset ``CAL_VAR_THR`` to 2\ :sup:`-21` (0x00EB0001). No vertical axis
       is then observed in the drives below 40 m/s, and yaw is first
       observed after 0.35 to 8.4 s above 10 m/s.
     - ``make cal-accuracy`` (every drive), ``top_cal_startup_yaw``
   * - Two radars off in yaw in the same sense, ``MONITOR_THR`` at its reset
       value of about 1 degree. Both stay in the other radars' references
       until their read-outs exceed the threshold, so every radar's yaw
       drifted together by about 0.25 degree and correctly mounted radars
       took 0.25 to 0.5 degree of correction. A rotation common to every
       sensor is not observable from sensor references.
     - serious (wrong correction)
     - No rule change. With four radars or more the drives set
       ``MONITOR_THR`` to 27 (0.15 degree), and the README recommends it
       while calibration runs. A remainder of up to 0.132 degree on correctly
       mounted radars is a known issue (drive ``straight``, seed 2).
     - ``make cal-accuracy`` (drives ``straight`` and ``turns``)

Ground plane and vertical mount
-------------------------------

The ground plane and vertical-mount feature was specified before any of its
RTL or model was written. The plan's own review (G1 to G11 below) was fixed in
the plan, and each case was then worked again against the finished sections
of the Hronov-EME interface specification ("Ground plane and vertical mount",
"Ground record", "Ground configuration", "Ground status and read-outs") and
the Hronov-EME microarchitecture specification ("Ground plane", "Ground rows",
the ``hem_ground`` hand-over). The text was then reviewed by a reviewer who
had no part in it, against G1 to G11 and the mode changes, and the second
table gives the findings. The tests in the last column were written after the
review, from the specification, and pass on the RTL.

Plan review G1 to G11 against the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 10 34 28

   * - Failing case
     - Severity
     - Fix in the specification
     - Test that covers it
   * - G1. Six radars, ground and calibration on. The step starts after
       fusion and holds the float engine, and the last sensor's pass-2 job
       finds it busy, so the step runs without that plane or the road plane.
     - serious (wrong result, latency)
     - The jobs of a frame run in a fixed order on the engine: each sensor's
       pass jobs, the fused job, then the step. The step of a ground frame
       starts after the later of ``fus_done`` and ``gnd_fused_done``, and
       ``cal_busy`` covers the wait. A ground job cannot meet a step, and a
       bound checker asserts it (microarchitecture, "Sequencing and the
       shared engine").
     - ``top_gnd_g1_six_cal`` (six radars, two suspects, ground and
       calibration on, calibration read-outs, ``G_CAL`` and records
       after each step against the model), ``hem_cal_chk`` and
       ``hem_cal_engine_chk`` (no ground job beside a step, no step of a
       ground frame before its fused job), ``cal_ground_frames``
   * - G2. The ground record carries height averages that the step would
       update beside the ego record, so the record depends on write
       backpressure.
     - serious (nondeterminism)
     - The height averages are ground state, updated at the end of the fused
       job, which the record and the ego record wait for, whatever
       ``CAL_EN`` holds (interface, "Road plane, references and heights",
       "Ordering").
     - ``top_gnd_g2_determinism`` (fast, stall and random AXI timings,
       images and read-outs equal), and ``top_gnd_determinism_six`` in
       the long group
   * - G3. Four correct radars on a body 0.3 degree nose-up: every plane
       shows the tilt, and a comparison with a level road corrects every
       radar by it.
     - serious (wrong result)
     - Radars are compared only with the other non-suspect radars, a common
       tilt is stated as not observable and reported as the road plane's
       slopes, and the frame gate compares the road plane with its running
       mean (interface, "Geometry and signs", "Road plane, references and
       heights", "Limitations"). With R1 and R2 below applied, a mis-mounted
       radar is judged against the others' mean and keeps its own ground
       rows when it is marked suspect.
     - ``top_gnd_g3_loaded_pitched`` (loaded body, one radar of four off
       by 2 degrees), ``top_gnd_g3_loaded_30s`` in the long group, and
       the loaded-body drive of ``make ground-accuracy`` (mis-mounted
       radars within 0.037 degree, correct radars within 0.027 degree
       after 30 s)
   * - G4. Front radar pitched 2 degrees beside a 0.6 m guardrail: a fixed
       0.5 m gate around the nominal plane takes the rail and gives false
       roll.
     - serious (wrong result)
     - Pass 1 is seeded from the last valid plane with neither slope held,
       with the nominal plane after reset, a clear, ``SEED_HOLD`` invalid
       planes in a row (R3 below), a change of whether corrections are
       applied (R4 below) or a seed beyond ``GND_STRAY``. The gates are an angle times range with a
       floor, and both passes weight by a Huber weight of the height residual
       (microarchitecture, "Lanes", "Pass jobs").
     - ``top_gnd_g4_pitched_rail`` (front radar pitched 2 degrees beside
       a guardrail 2 m to the side, following its own seed after the
       first frame)
   * - G5. Height noise grows with range, so a fixed band either misses road
       returns far away or labels a guardrail far away as ground.
     - serious (target unreachable)
     - ``GROUND`` only inside the range window, the band an angle times range
       with a floor (interface, "Labels", microarchitecture, "Labeler").
     - ``make ground-accuracy`` (``GROUND`` correct for 98.49% of the
       returns with four and with six radars) and the label comparison
       of every ground top-level test
   * - G6. The ego record's write-error flag would depend on whether the
       ground record's response had arrived.
     - minor
     - The ego record waits for the ground record's write response, and an
       error sets bit 6 of ``FRAME_FLAGS`` (interface, "Errors").
     - ``top_gnd_g6_bresp`` and the ground-record tests of ``dma.list``
   * - G7. A 512 m window with 8-bit weights overflows the 48-bit sum of
       q dx dx.
     - minor
     - ``GND_RANGE_MAX`` above 8,192 (64 m) is refused at START, and the bound
       255 2\ :sup:`38` < 2\ :sup:`46` is given for every sum
       (microarchitecture, "Lanes").
     - ``top_gnd_g7_full_window`` (window 0 to 64 m, returns from 1 to
       70 m) and ``top_gnd_illegal`` (``GND_RANGE_MAX`` 8,193 refused)
   * - G8. The ``GROUND`` test in 16 label lanes needs multipliers that the
       budget did not count.
     - minor
     - The budget counts the lanes and the label test (microarchitecture,
       "Cycles"). Where the test runs is left to the design.
     - Counted in the RTL: 137 multipliers in ``hem_ground`` and a
       pipelined test per label lane. Synthesis of the whole block with
       them has not been run
   * - G9. Ground rows under the velocity rows' conditions never run at
       standstill or with fewer than four radars and no prior.
     - minor
     - Ground rows have their own conditions and gate (microarchitecture,
       "Ground rows").
     - ``top_gnd_standstill`` (four radars at standstill, calibration
       on), ``top_gnd_standstill_long`` in the long group, and the
       standstill drive of ``make ground-accuracy``
   * - G10. Taking the (a, b) block of the plane information as the slope
       weight overstates the pitch information about six times.
     - minor
     - The slope information has h eliminated (Maa, Mab, Mbb of "Pass jobs").
     - ``ground_selftest`` in ``make model-test`` (the slope information
       equals the inverse of the float64 slope covariance to 6.5e-16)
   * - G11. A change of ``MOUNT_Z`` or ``GROUND_Z`` leaves the height average
       offset for about 2\ :sup:`k` frames.
     - minor
     - A change of any mount register clears the sensor's ground state, and a
       change of ``GROUND_Z`` clears every height average (interface,
       "Clearing").
     - ``top_gnd_g11_mount`` (``MOUNT_Z`` raised, ``GROUND_Z`` changed
       and a ``CAL_CLEAR`` bit, each clearing what it must) and
       ``ground_clears``

Review of the ground specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The review worked the text against G1 to G11, the mode changes (ground and
calibration switched at START, 2-D frames and 2-D fallbacks, missing, failed
and empty lists, corrections switched on and off) and the rules whose outcome
could depend on bus or START timing. The numbers below come from the
specification's rules with its reset settings, worked by hand and in a short
float64 sketch of the passes and the fused job, not in the project's model.
The review found G1, G2, G5 to G8, G10 and G11, the signs a = φy and
b = -φx, the rows of G, the ownership of the GROUND half, the record order,
the register map and the latency estimate sound. Every finding is fixed in
the text.

.. list-table::
   :header-rows: 1
   :widths: 28 10 34 28

   * - Failing case
     - Severity
     - Fix in the specification
     - Test that covers it
   * - R1. A suspect gets no reference and no ground rows. Four radars at
       standstill, one pitched 2 degrees, ``GND_SUSPECT`` 0.2 degree: the
       pitched radar is marked in every frame and its c stays 0. Any error
       above about 0.27 degree among four radars is never corrected.
     - serious (never corrects)
     - Every sensor with a valid plane, a suspect included, gets a reference
       from the non-suspect planes without itself (at least two) and its own
       ground rows under ``GND_CAL_GATE``. Suspects stay out of every other
       reference and the road plane (interface, "Road plane, references and
       heights", "Vertical mount in the calibration", ``ROWS``;
       microarchitecture, "Fused job").
     - ``top_gnd_g1_six_cal`` (the suspects keep their references and
       ground rows), ``top_gnd_standstill``, and the drives of ``make
       ground-accuracy`` (six mis-mounted radars corrected within 0.037
       degree)
   * - R2. Suspects judged against the weighted mean of all remaining
       planes: a mis-pitched radar with four times the slope information of
       each other radar pulls the mean to 1.14 degrees, a correct radar is
       marked, and the correct radars are then driven toward the bad one.
     - serious (wrong correction)
     - Each plane is judged against the weighted mean of the other remaining
       planes (leave one out), so the bad radar deviates 2.0 degrees and a
       correct one 1.33, and the bad one is marked (microarchitecture,
       "Fused job"). The fused job's budget grows to under 2,000 cycles,
       still inside fusion's tail.
     - ``ground_selftest`` (a heavy mis-mounted plane, and braking seed
       5 frame 16, where the earlier rule marked a correct radar) and
       ``cal_engine_ground`` (fused jobs with suspects against the
       model)
   * - R3. A final plane that is not valid removed the seed, so one sparse
       frame (a truck alongside, a short list) brings back the nominal plane
       and the guardrail capture of G4, with 0.4 to 0.8 degree of false roll
       for three or four frames and the rail labeled ``GROUND``.
     - minor (wrong result for a few frames)
     - An invalid final plane keeps the seed, and the seed is dropped only
       after ``SEED_HOLD`` ground fits in a row without a valid plane (new
       field of ``GND_CTRL``, reset value 4), by a clear or by reset. A seed
       that fails the stray test is not used (interface, "Passes",
       "Clearing", microarchitecture, "Pass jobs", "Ground state and
       clears").
     - ``top_gnd_seed_hold`` (``SEED_HOLD`` 2: one miss keeps the seeds,
       two drop them) and ``ground_seeds``
   * - R4. The seed survived a START that switches corrections on or off.
       With c = 2 degrees learned and ``CORR_EN`` cleared, the road appears
       tilted 2 degrees against the seed, which still passes the stray test,
       and pass 1 meets the situation of R3.
     - minor (wrong result for a few frames)
     - A START after which the frame applies corrections while the previous
       frame did not, or the reverse, removes the seed of every sensor whose
       c is not zero (interface, "Clearing", microarchitecture, "Ground state
       and clears", ``cal_corr_apply`` in the ``hem_ground`` ports).
     - ``top_gnd_corr_toggle`` (``CORR_EN`` cleared and set again after
       corrections moved) and ``ground_clears``
   * - R5. The text said that every frame that is not a ground frame runs as
       with ``GND_EN`` clear, while the legality list refuses a START with
       ``GND_EN`` set and an illegal ground setting in 2-D mode too.
     - minor (contradiction)
     - The checks apply whenever ``GND_EN`` is set, in 2-D mode too, and the
       sentence speaks of accepted frames (interface, "Ground plane and
       vertical mount").
     - ``top_gnd_illegal`` (``GND_MIN_COUNT`` 3 in 2-D mode refused, and
       the same registers with one field legal run a frame)
   * - R6. The pass jobs need the relative pivot test on, a held mask in
       pass 2 and the inverse in pass 2 only, while the engine of release 1.2
       ties these for the calibration step. A pass-2 job whose pass 1 held b
       would solve b again and differ from the model in ``HELD_Y``, the plane
       and the ``GROUND`` bits.
     - minor (model and RTL differ)
     - The calibration hand-over states that the engine's ``hem_ldl`` takes
       n, the input mask, the inverse request and the relative test from each
       solve of a program, and that an engine fixing any of them per instance
       cannot run the pass jobs.
     - ``cal_engine_ground`` (a failed slope pivot in pass 1, held
       slopes into pass 2, counts below the minimum, against the model)
   * - Note. If the ground instructions of the step were skipped at one cycle
       each in frames without ground rows, the step of six sensors would grow
       from 3,499 cycles by about 420, close to its 4,000-cycle limit.
     - note
     - Outside a ground frame the engine does not fetch the step's ground
       instructions, and the budget test measures the step with and without
       ground rows (microarchitecture, "Cycles").
     - ``cal_engine_budget`` (3,499 cycles without ground rows,
       unchanged) and ``cal_engine_ground_budget`` (3,619 cycles with
       ground rows for six radars)

One more slip is in the lane multiplier count, which left out the stationary
residual, its wrap, the Huber index and the weight. With them the count is
about 84 multipliers in the lanes.

Review of the shared float program engine
-----------------------------------------

The design of the float program engine that the filter and the calibration
step share (see Float program engine in the microarchitecture specification)
was reviewed before its RTL was written, against the two engines of release
1.2 and the ground-plane part of the architecture.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A ground pass on the calibration's engine with 8 candidates on one lane
       line (dy = 1.80 m, spread 0.01 m). The slope pivot is about 3e-5 of
       its diagonal and the model fails it, so the plane is partial. With the
       relative pivot test tied off for the whole calibration instance, the
       pivot passes and the plane is fitted at a roll of some 40 degrees.
     - serious (wrong plane)
     - The relative test's switch is an input of each solve,
       ``fen_ldl_rel_off``, formed by the job module and held from the cycle
       after the ``LDL`` like n and the held mask. The filter ties it low and
       the calibration step sets it for its own solves.
     - The step's solves with the test off: ``cal_unit``,
       ``calibration_engine`` and ``cal_top``. A solve with the test on in
       the calibration's instance comes with the ground jobs and has no test
       yet.
   * - An input word of the calibration with its sign set and zero magnitude,
       read by ``CMP LT`` against zero. The old engine clears the sign of every
       zero operand, negated or not, so the compare is false. The design's
       text cleared it only for a negated operand, which makes the compare
       true.
     - minor (text)
     - ``ZERO_SIGN_CLEAR`` is defined as the old function: every operand a
       and b with zero magnitude gets sign 0 after its negation and magnitude
       bits. The RTL implements that function.
     - No test drives such a word. It is left to an equivalence check of the
       old engines against the new one.
   * - ``CIN MIN_SPEED`` with exponent -9, encoded 0xF7 in the calibration's
       8-bit immediate. Read as unsigned, it converts 1 m/s to 2\ :sup:`256`
       m/s and no sensor is ever updated.
     - minor (text)
     - The text states the rule: the immediate is signed, sign-extended or
       truncated to the 10 bits of the exponent, then added to the source's
       exponent for ``CIN``.
     - ``cal_engine_budget`` and ``cal_engine_random`` (calibration) and
       ``kf_engine_random`` (filter) against the generators' interpreters.

Review of the prior vote, the span grids and the pivot floor
------------------------------------------------------------

Three faults were found by running the block at its ports: a truck that
fills one radar's view won its fit and entered the twist although the other
radars agreed with a correct prior; a flat tunnel about 0 degrees of
elevation gave an elevation span of 1 and was fitted in 3-D; and a narrow
sector about the boresight handed fusion a vy solved on a lever of a few
hundredths. The specification was changed (the prior vote in Fusion, two
span grids in Spans, the pivot floor in LDL solve and Refiner) and the change
was reviewed before its RTL was written, with the requirements and the
changed text alone. The table gives the review's findings and the
specification's answer.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A side radar (yaw 90 degrees) without a prior and with a sector of
       +-2 degrees. The floor fails the vx pivot, which the relative test never
       fails as the first state, and vx is held at 0. The static returns then
       show residuals of 20 sin(az) m/s at 20 m/s and are labeled moving or
       ambiguous.
     - serious (wrong labels)
     - Without a prior the fallback of a state is the winner's component, so a
       held state keeps the value that the fit found.
     - Model self-test of the refiner fallback, and every top-level test with
       a held state against the model.
   * - Radars at yaw 0 and 45 degrees, 2-D, no prior, sectors of +-2 degrees,
       20 m/s in a curve of 5 deg/s. The floor holds the 45-degree radar's vy
       at 0, its vx absorbs the 0.297 m/s of true vy with a small
       covariance, and the fused yaw rate reads -15 to -18 deg/s for a truth
       of +5 deg/s. Zeroing the held row has the same fault under the
       relative test alone for sectors below +-1.55 degrees.
     - serious (wrong twist)
     - A held horizontal state keeps the information projected onto the
       active states, so the 45-degree radar hands fusion its boresight
       direction alone, whatever the held value.
     - ``top_narrow_corner_curve``, and the model self-test of the projected
       information.
   * - Six radars, a correct prior, trucks at 0.9 of the car's speed on both
       sides filling the four corner radars. Four radars reject the prior
       against two that keep it, and a simple majority solves the twist from
       the trucks (2.5 m/s for 25 m/s).
     - serious (wrong twist)
     - A radar whose best consensus of the whole fit agrees with the prior
       confirms it and counts twice. The reject group wins only when R > 2 K.
     - ``top_two_trucks_prior_vote``
   * - One radar, a correct prior, 95% truck. No other radar can outvote it,
       so the truck still gives the twist.
     - serious (not mended)
     - Stated as a limit of the vote in the specification and in the known
       issues. No rule of one radar can tell this case from a wrong prior.
     - Not covered.
   * - The radar left out of the twist keeps the truck's winner, so its truck
       returns are labeled stationary, its read-outs show the truck and its
       ground candidates are truck returns.
     - serious (wrong labels)
     - The radars left out by the vote are read and labeled again after the
       twist solve, against the velocity that the twist predicts for them,
       and in a ground frame their ground passes run again (Relabel passes in
       the microarchitecture specification). Their winners and read-outs
       still show the truck.
     - ``top_truck_prior_vote_3d`` checks that the twist stays on the truth,
       and ``top_relabel_truck_3d`` that the truck radar's labels follow the
       scene's stationary curve.
   * - Two radars, unfolding on, a prior of 0 m/s at a true 40 m/s, and a car
       following at the car's own speed filling 40% of the rear radar. The
       rear radar keeps the wrong prior, the vote is tied and the keep group
       wins with vx about 0.
     - minor (wrong twist)
     - A keeper confirms only when its overall best is in the envelope. The
       rear radar's static world is the better consensus, so it does not
       confirm, K = 0 and the front radar gives the twist.
     - ``top_wrong_prior_follower``
   * - The flat tunnel of +-2.5 degrees without a prior falls back to 2-D but
       the spread check rejects every 2-D set, so both radars are
       low-consensus and the twist is not valid.
     - minor (text)
     - The specification states that without a prior a sector narrower than
       the angle of ``SPREAD_COS`` has no hypothesis.
     - ``top_flat_tunnel_no_prior``

The tests written from the specification show two weaknesses of these rules.
Without a prior, the trace floor holds the vz of front radars whose road
returns span only a few degrees of elevation. A held vz stays at 0, because
at the winner's vz the fused vx of the first frame of a level ground drive is
0.30 m/s off. At 0 it is 0.057 m/s off (``top_gnd_level_vx_held_vz``, a
listed known failure). Where fusion holds the yaw rate of two narrow sectors
in a curve without a prior, the lever-arm velocity of the curve passes into
the fused vy (``top_narrow_corner_curve_vy``). The next section answers
both faults of the vote and of that curve.

Review of the relabel passes and the dependence test of fusion
--------------------------------------------------------------

Two faults were found by running the block at its ports. A radar that a
truck fills, and that the prior vote leaves out of the twist, still labeled
the truck stationary and its static returns moving, because each sensor is
labeled before fusion has seen the later sensors. Two narrow sectors in a
curve without a prior failed the yaw-rate pivot, and fusion solved vy as if
the held yaw rate of 0 were exact, so vy carried the lever-arm velocity of
the curve unflagged. The specification was changed (Relabel passes, Fusion,
Ground plane, Unit hand-overs, and the interface's frame sequence, labels,
errors and ego record) and the change was reviewed before its RTL was
written, with the requirements, the architecture plan and the changed text
alone. The table gives the review's findings and the specification's answer.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Fault (b)'s layout in 2-D without a prior, 15 m/s and 5 deg/s. The
       first text solved the twist a second time with vy and the yaw rate
       held. That solve still sums the corner radar's row, which measures vx
       + vy + 2.6 m times the yaw rate, into vx, so vx moves by 0.076 m/s
       (0.136 m/s when the corner radar carries three times the information)
       and is not flagged.
     - serious (wrong twist)
     - No second solve. A state that depends on the failed rate takes its
       fallback, and every other state keeps its value and covariance from
       the one solve, which the test has found independent of the held rate.
     - ``top_relabel_narrow_curve_2d``, ``top_relabel_narrow_curve_3d`` and
       ``top_relabel_narrow_curve_fast`` (vy held, VX within 0.05 m/s),
       ``top_narrow_corner_curve_vy``, and the fusion unit frames whose
       rates fail without a prior.
   * - Two narrow left corners (yaw 45 and 135 degrees) without a prior. vx
       and vy both depend on the failed yaw rate, and the first text held
       both, so ``VX`` read 0 at 15 m/s with ``TWIST_VALID`` set.
     - serious (wrong twist)
     - Only vy, vz and the pitch rate, whose zero fallback is the car's
       usual motion, are held by the test. A vx or yaw rate that depends on
       a failed rate keeps its solved value and sets ``TWIST_STATUS`` bit 21.
     - The dependence cases of the fusion model self-test (two left
       corners among them) and ``top_relabel_front_curve`` (bit 21).
   * - The half of a relabel pass was undefined. With "sensor s uses half s
       mod 2", O = {1, 3, 5} puts every relabel on half 1, and a ground frame
       takes about 152,500 cycles. With a fit pointer that alternates and
       loads by sensor, O = {1} hangs the frame.
     - serious (hang or latency)
     - The k-th load of a frame uses half k mod 2, relabel loads included,
       and the fit side takes the halves in load order, as the store's two
       pointers already do.
     - The store checker's assertion that halves are filled and taken in
       load order, in every top-level test, and ``top_relabel_latency_odd``
       (O = {1, 3, 5}, 132,216 cycles).
   * - With six usable sensors, one rejecting the prior and none confirming
       it, the twist comes from the one rejecting radar and five sensors are
       left out, not four. Five relabel loads after the twist solve would
       end about 22,000 cycles after the last refinement, near the latency
       target in a ground frame.
     - serious (latency)
     - The bound is five. Fusion gives O when it takes the last refinement,
       before the twist solve, and the DMA starts the loads then. Only the
       labels wait for the relabel velocities.
     - ``top_relabel_latency_five`` and ``top_relabel_gnd_latency_five``
       (140,503 and 144,409 cycles at most, with the refinement beside the
       next fit of the review below), and ``top_relabel_wrong_prior_five``.
   * - A read error in a relabel load contradicted the Errors table
       (``SENSOR_MISSING``, ``LOW_CONSENSUS``, no labels), ``R_SETS`` did not
       say when its ``READ_ERROR`` shows, and ``TWIST_STATUS`` claimed the
       labels were written again.
     - minor
     - A row of its own in the Errors table (``READ_ERROR`` only, when the
       read ends, first-pass labels and ground results stay), ``R_SETS`` and
       ``TWIST_STATUS`` bits 29:24 reworded.
     - ``top_relabel_rerr_first`` and ``top_relabel_rerr_last_beat``.
   * - Overlapping label arrays: the contention rule "the later sensor's
       labels remain" no longer held once a relabel of sensor 1 is written
       after sensor 3.
     - minor
     - The labels written last remain, and second passes come after every
       first pass in ascending sensor order.
     - Stated only. No test overlaps label arrays with a relabel pass.
   * - The ground record waited for write idle after the ``SENSOR_COUNT``-th
       ``lab_done``, so a fused job that ends early could send it ahead of a
       relabel pass's labels.
     - minor
     - It waits for the last ``lab_done`` of the frame, relabel passes
       included.
     - The ground checker's assertion that the record follows every label
       pass, and the ``ground_relabel_*`` unit tests.
   * - Stale text: ``hyp_lab_3d`` missing from the relabel hand-over, the
       fallback states of ``TWIST_STATUS`` without the held set, the
       interface's fallback sentence, fusion's cycle bound, an undefined
       ZERO, the filter hand-over.
     - text
     - Each sentence updated.
     - None needed.

Three points of the review were not shown as faults. A failed pitch rate
without a prior left vz carrying the lever-arm velocity of the pitch rate
where one sensor alone gives vertical information, so the dependence test
takes the pitch rate as well as the yaw rate. The relabel velocity does not
turn by a radar's own mount-yaw error, so a radar of O that is 2 degrees off
is judged about 0.7 m/s off at the edge of its view at 20 m/s. A rounding
that leaves the rate's diagonal at or below zero is guarded by the test's
first condition.

Review of the refinement beside the next fit and the relabel set
----------------------------------------------------------------

Three faults were found by running the block at its ports. Five relabel
passes took the frame past the latency target (151,297 cycles, 155,212 in a
ground frame). A low-consensus radar whose prior was kept was labeled against
the prior, which was off by the odometry's error, although the other radars
gave the twist. A radar whose mount yaw was a few degrees off was left out by
the vote and labeled again against the prediction for its configured mount,
which is off by the speed times the yaw error. The specification was changed
(Detection store, Refiner, Labeling velocity, Fusion with its Relabel set,
Relabel passes, Ground plane, Unit hand-overs, and the interface's frame
sequence, labels, ego record and flags), and the change was reviewed before
its RTL was written, with the requirements and the changed specification
alone. The table gives the review's findings and the specification's
answer.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Six radars with a correct prior at 15 m/s. A truck crossing at
       2.35 m/s, 85.5 degrees left of the heading, fills more than 7/8 of the
       front-left radar's view. Its fit (14.815, -2.347) m/s is outside the
       envelope, so the radar is left out, and it is the prediction turned
       by 9 degrees with the same magnitude, so the turned test keeps the
       radar's labels against the truck. With the truck at 75 % the radar
       is low-consensus, its first labels against the prior were right, and
       it is labeled again against the truck.
     - serious (wrong labels)
     - None in the block. A mover that crosses the heading at the speed
       times the angle gives the velocity of a turned mount, and no rule of
       one frame tells them apart. The mount-yaw monitor could, but its
       average takes many frames to form, so a rule on it would mislabel a
       misaligned radar for those frames after every reset or mount change.
       The specification states the limit, and the known issues list it.
     - ``top_relabel_crossing_turned``, a listed known failure.
   * - Two radars with a correct prior at 20 m/s. Radar 0 is filled by a
       truck alongside at 8 m/s and rejects the prior, radar 1 is
       low-consensus with the prior kept. K = 0 and R = 1, so the truck
       gives the twist, and radar 1 would be labeled again against it.
     - minor (wrong labels)
     - L is formed only when the twist comes from the keep group or at
       least one usable sensor confirms the prior.
     - The L cases of the fusion model self-test and
       ``top_relabel_low_unconfirmed``.
   * - After ``hyp_fit_release`` the store shows the next half's metadata.
       With the labels held up by write backpressure, the labels of sensor
       k could start with the count and label address of sensor k + 1.
     - minor (wrong labels)
     - The hypothesis controller keeps each half's metadata from its
       ``hyp_fit_take``. ``sto_fit_*`` is not defined after the release.
     - The hypothesis controller's checker in every top-level test, and the
       top-level tests with write stalls.
   * - The latency margin rests on one measured scene. Every random read
       stalls one scan cycle, so a scene whose minimal sets fail the spread
       check often has longer fits.
     - minor (latency)
     - Measured on a scene with many spread-check rejections and five
       relabel passes.
     - ``top_relabel_latency_draws``.
   * - With bits 29:24 holding S, a left-out radar whose view is turned shows
       in no field of the ego record.
     - minor (missing read-out)
     - ``TWIST_STATUS`` bits 7:2 hold O.
     - The vote cases of the fusion model self-test and the ``vote``
       expectations of the relabel tests.
   * - The verification plan still gave five half states, a cover point
       between ``fus_vote_valid`` and ``fus_relabel_valid``, which now pulse
       together, and a store rule that a GROUND half comes only from
       FITTING.
     - minor (plan)
     - The plan was changed with the store and the hypothesis controller.
     - The store checker and the coverage run.
   * - The text gave the vote pulse "a little over 1,000 cycles" after the
       last refinement, said 2,160 cycles per sensor where five of six
       refinements overlap, gave no latency figure for the relabel passes,
       kept "a sensor left out is labeled again" in the flags, and did not
       say what the refine scan port does without a REFINING half.
     - text
     - Corrected. The refiner requests rows only while its half is
       REFINING, and the store asserts it.
     - The store checker.

The measured latency of a ground frame with five relabel passes and fits near
the draw cap then exceeded the target by about 550 cycles, partly because the
second reads waited for the relabel set, which the first text formed after
the twist solve. The set is now known with the last refinement, every sensor
of it is read again, and a sensor whose view is turned is labeled again
against its own velocity, which for a usable sensor gives the labels of its
first pass again. This change was reviewed the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 10 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Six usable sensors, sensor 2 filled by a truck, so S = {2} is known
       at the last refinement. The text bounded ``fus_vote_valid`` only as
       "before its twist solve" and kept the old bound of 1,659 cycles for
       both pulses, so a design that formed S late would meet the text and
       lose the margin that the change is for.
     - minor (latency)
     - ``fus_vote_valid`` comes 3 cycles after the last refiner result, and
       only ``fus_relabel_valid`` has the bound of 1,659 cycles.
     - The fusion checker's bound on the vote pulse, and
       ``top_relabel_gnd_latency_draws``.
   * - The interface's Label section and frame sequence still formed the set
       after the twist solve, the Fusion hand-over repeated a sentence, a
       "then" pointed at the wrong sentence, and two sentences put the second
       reads after the solve or the monitor.
     - text
     - Corrected.
     - None needed.
