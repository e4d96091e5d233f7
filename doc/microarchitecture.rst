Hronov-EME microarchitecture specification
==========================================

This document gives the arithmetic of every unit to the bit, so that a
transaction model written from it matches the RTL exactly. The ports, registers
and memory formats are in the Hronov-EME interface specification, whose register
and field names are used here. Pipelining is free as long as the results below
are produced, the throughput of the unit table is met, and the results never
depend on bus timing.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Unit
     - Job
     - Rate
   * - ``hem_regs``
     - APB4 slave, shadow and active copies, counters, interrupt
     - one access per two cycles
   * - ``hem_frame_ctrl``
     - START, per-sensor constants, frame sequencing, results, ego record
     - once per frame
   * - ``hem_dma`` (``hem_dma_rd``, ``hem_dma_wr``)
     - descriptor and list reads, label and ego-record writes
     - one read and one write beat per cycle
   * - ``hem_ingest``
     - record unpacking, gates, weights, spans, compaction index
     - one record per cycle, never stalls
   * - ``hem_dcu`` (``hem_cordic``, ``hem_mount``)
     - direction cosines in the vehicle frame, mount matrices
     - one detection per cycle, never stalls
   * - ``hem_store``
     - two halves of 16 banks, ownership, scan and random ports
     - 16 entries per cycle
   * - ``hem_sampler``
     - LFSR draws, compaction and sample fetch, spread check
     - one minimal set per 4 cycles on average
   * - ``hem_solver`` (``hem_recip``)
     - prior hypothesis, unfolding, Cramer solve, conditioning, envelope
     - one solution per 8 cycles or better
   * - ``hem_scorer``
     - residuals, wrap, MSAC cost and inlier counts
     - 16 detections times 4 hypotheses per cycle
   * - ``hem_hypctl``
     - batches, best hypotheses, early stop, budget, per-sensor sequencing
     - one decision per batch
   * - ``hem_labeler``
     - classification, unfolding, compensation, label packing
     - 16 detections per cycle, bounded by 4 labels per write beat

The refiner and the fusion unit have not been built. Their rules are given at
the end of this document. Until they land, each sensor is labeled against its
RANSAC winner and the twist fields of the ego record are zero.

Notation
--------

All quantities are integers. Products and sums are exact unless a rounding or
saturation is written. Shifts of signed values are arithmetic.

* ``rnd(x, s)`` is ``floor((x + 2^(s-1)) / 2^s)``, rounding half up.
* ``sat(x, w)`` clamps x to the signed w-bit range ``[-2^(w-1), 2^(w-1) - 1]``.
* ``floor(a / b)`` with b > 0 is the exact floor of the quotient, also for
  negative a.
* ``mul17(a, b)`` is ``sat(rnd(a * b, 17), 18)`` for Q1.17 operands.

Number formats
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 15 50

   * - Quantity
     - Width
     - Format
   * - Angle (azimuth, elevation, mount angles)
     - 16
     - binary angle, 2\ :sup:`16` per turn
   * - Cosine, sine, direction cosine, rotation entry
     - 18
     - signed Q1.17, range -1 to 1 - 2\ :sup:`-17`
   * - Doppler d
     - 16
     - signed, 2\ :sup:`-9` m/s
   * - Sensor velocity component, hypothesis
     - 20
     - signed, 2\ :sup:`-11` m/s
   * - Residual r
     - 24
     - signed, 2\ :sup:`-11` m/s
   * - SNR weight w
     - 8
     - unsigned, 1 to 255 for accepted records
   * - Cost accumulator
     - 48
     - unsigned, 2\ :sup:`-14` (m/s)\ :sup:`2` per unit weight
   * - Inlier count, accepted count A
     - 13
     - unsigned

Ingest
------

Record i of a list (i from 0 to ``COUNT`` - 1) is judged by four gates, in this
order. The first gate that fails decides which drop counter counts the record.

1. ``FLAGS`` bit 0 set: invalid.
2. ``RANGE`` below ``RANGE_MIN`` or above ``RANGE_MAX``: range.
3. ``SNR`` below ``SNR_MIN``: SNR.
4. The absolute value of the signed ``ELEVATION`` (32,768 for -32,768) above
   ``ELEV_MAX``: elevation.

A record that passes every gate is accepted. Accepted records get ordinals 0 to
A - 1 in input order, and the compaction index maps ordinal k to input index i.
The weight of an accepted record is ``min(255, 1 + ((SNR - SNR_MIN) >> 8))``,
and a gated record has weight 0.

When a read error hits a list, the records from the first error beat on are
discarded. They are neither gated nor counted, and the sensor is marked missing.

Spans
~~~~~

Ingest keeps two 64-bin histograms of the accepted records of a list, one of
azimuth and one of elevation. The bin of an angle a is bits 15:10 of
``a + 0x8000`` (modulo 2\ :sup:`16`), so bin 0 starts at -180 degrees and bin 32
at 0 degrees. With t = ``floor(A / 32)``, lo is the lowest bin whose cumulative
count from bin 0 exceeds t, and hi is the highest bin whose cumulative count
from bin 63 down exceeds t. The span is hi - lo, or 0 when A is 0 or hi is
below lo. Trimming t records at each end keeps a few stray detections (an
overhead sign over a flat guardrail scene) from hiding a degenerate geometry.

Direction cosines
-----------------

CORDIC
~~~~~~

``cordic(a)`` returns the Q1.17 cosine and sine of a 16-bit binary angle a.

1. Fold the angle. When bits 15:14 of a are 01 or 10, a' = a - 0x8000 (modulo
   2\ :sup:`16`) and neg = 1. Otherwise a' = a and neg = 0. a' read as signed
   lies in -90 to +90 degrees.
2. Start with z = a' * 2\ :sup:`8` (signed, 2\ :sup:`24` per turn),
   x = 1,273,502 and y = 0. x and y are signed with 21 fraction bits, and the
   start value of x is ``round(K * 2^21)`` with K the CORDIC gain of 18
   iterations, 0.6072529350.
3. For i = 0 to 17: when z >= 0, x' = x - (y >>> i), y' = y + (x >>> i) and
   z' = z - ATAN[i]. Otherwise x' = x + (y >>> i), y' = y - (x >>> i) and
   z' = z + ATAN[i].
4. c = ``sat(rnd(x, 4), 18)`` and s = ``sat(rnd(y, 4), 18)``. When neg is set,
   c = ``sat(-c, 18)`` and s = ``sat(-s, 18)``.

ATAN[i] is ``round(atan(2^-i) / (2 pi) * 2^24)``:

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - ATAN
     - 2097152
     - 1238021
     - 654136
     - 332050
     - 166669
     - 83416
     - 41718
     - 20860
     - 10430
   * - i
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
     - 17
   * - ATAN
     - 5215
     - 2608
     - 1304
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20

Sensor-frame direction
~~~~~~~~~~~~~~~~~~~~~~

With (ca, sa) = ``cordic(AZIMUTH)`` and (ce, se) = ``cordic(ELEVATION)``, the
direction in the sensor frame (x along the boresight, y left, z up) is

* ux\ :sub:`s` = ``mul17(ce, ca)``
* uy\ :sub:`s` = ``mul17(ce, sa)``
* uz\ :sub:`s` = se

Mount matrix
~~~~~~~~~~~~

At every accepted START the block computes one rotation R = Rz(yaw) Ry(pitch)
Rx(roll) per sensor from the active ``MOUNT_YAW``, ``MOUNT_PITCH`` and
``MOUNT_ROLL``. With (cy, sy), (cp, sp) and (cr, sr) from ``cordic``, and
t1 = ``mul17(sp, sr)``, t2 = ``mul17(sp, cr)``:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Entry
     - Value
   * - r00
     - ``mul17(cy, cp)``
   * - r01
     - ``sat(mul17(cy, t1) - mul17(sy, cr), 18)``
   * - r02
     - ``sat(mul17(cy, t2) + mul17(sy, sr), 18)``
   * - r10
     - ``mul17(sy, cp)``
   * - r11
     - ``sat(mul17(sy, t1) + mul17(cy, cr), 18)``
   * - r12
     - ``sat(mul17(sy, t2) - mul17(cy, sr), 18)``
   * - r20
     - ``sat(-sp, 18)``
   * - r21
     - ``mul17(cp, sr)``
   * - r22
     - ``mul17(cp, cr)``

Vehicle-frame direction
~~~~~~~~~~~~~~~~~~~~~~~

The stored direction of every record, gated or not, is
u\ :sub:`i` = ``sat(rnd(r_i0 ux_s + r_i1 uy_s + r_i2 uz_s, 17), 18)`` for rows
i = 0, 1, 2, with the three products summed exactly before the rounding.

Detection store
---------------

A store entry holds ux, uy, uz, the Doppler, the weight and the accepted bit
(79 bits, field positions in the shared include file). Entry i of a list sits in
bank i mod 16 at row i / 16. The compaction RAM holds ordinal k in word k / 2,
bits 11:0 for even k and bits 23:12 for odd k.

Each half moves through EMPTY, LOADING, READY, FITTING, LABELING and back to
EMPTY. The state READY is not in the architecture plan. It holds a loaded half
whose sensor the fit side has not yet taken, so that ingest can finish a list
while the previous sensor is still being fitted. Sensor s always uses half
s mod 2. Only the owner of a state is connected to a half. The fit side owns a
FITTING half (scan port, random-read port and compaction port) and the labeler
owns a LABELING half (its own scan port). A random read takes the whole half for
one cycle, so a scan request in that cycle is not accepted and is presented
again. Scan consumers rely only on valid bits.

Per-sensor constants
--------------------

At every accepted START, before the descriptor read, the frame controller
computes for every sensor s:

* P\ :sub:`s` = 8 ``VUNAMB``\ :sub:`s`, twice the unambiguous velocity in
  2\ :sup:`-11` m/s, and VU\ :sub:`s` = P\ :sub:`s` / 2,
* the wrap reciprocal ``floor(2^39 / P_s)`` (28 bits) when ``VUNAMB`` is at
  least 512, else 0.

The reciprocal is exact, so every consumer can take a quotient estimate from
it and correct the estimate by one step.

Prior-predicted sensor velocity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With V = ``PRIOR_SPEED``, W = ``PRIOR_YAW``, X = ``MOUNT_X``\ :sub:`s`,
Y = ``MOUNT_Y``\ :sub:`s` and the constant DEG2RAD = 73,204
(``round(pi / 180 * 2^22)``):

* vp\ :sub:`x` = ``sat(2 V - rnd(W * Y * DEG2RAD, 31), 20)``
* vp\ :sub:`y` = ``sat(rnd(W * X * DEG2RAD, 31), 20)``
* vp\ :sub:`z` = 0

Residual and wrap
-----------------

Every unit that judges a detection against a velocity v uses the same residual.
For an entry with direction u and Doppler d,

* p = ux vx + uy vy + uz vz (exact),
* r = 4 d + ``rnd(p, 17)``.

r fits in 24 bits and is not saturated. A stationary reflector seen by a sensor
moving with velocity v gives r near 0.

When ``UNFOLD`` is set, the residual is wrapped for sensor s:

* n = ``floor((r + VU_s) / P_s)``,
* r\ :sub:`w` = r - n P\ :sub:`s`, which lies in [-VU\ :sub:`s`, VU\ :sub:`s`),
* the unfolding index is k = -n, so that the unfolded Doppler is
  4 d + k P\ :sub:`s`.

The index is in range when -7 <= k <= 7. When ``UNFOLD`` is clear,
r\ :sub:`w` = r and k = 0.

Sampler
-------

LFSRs
~~~~~

Slot j (0, 1, 2) has its own 32-bit Galois LFSR. One step is
``s' = ((s << 1) mod 2^32) XOR (MASK_j if bit 31 of s else 0)``.

.. list-table::
   :header-rows: 1

   * - Slot
     - Polynomial
     - MASK
     - SALT
     - Zero replacement
   * - 0
     - x\ :sup:`32` + x\ :sup:`22` + x\ :sup:`2` + x + 1
     - 0x00400007
     - 0x6A09E667
     - 0x510E527F
   * - 1
     - x\ :sup:`32` + x\ :sup:`30` + x\ :sup:`26` + x\ :sup:`25` + 1
     - 0x46000001
     - 0xBB67AE85
     - 0x9B05688C
   * - 2
     - x\ :sup:`32` + x\ :sup:`7` + x\ :sup:`5` + x\ :sup:`3` + x\ :sup:`2` + x + 1
     - 0x000000AF
     - 0x3C6EF372
     - 0x1F83D9AB

All three polynomials are primitive. When the fit of sensor s starts, slot j is
loaded with ``SEED XOR SALT_j XOR ((s * 0x9E3779B9) mod 2^32)``, or with its zero
replacement when that value is 0. A candidate is taken after 16 steps of the
slot's LFSR, done in one cycle by a leap-forward matrix, and is the low bits of
the new state under the mask M = P2(A) - 1, where P2(A) is the smallest power of
two at or above A.

Drawing a set
~~~~~~~~~~~~~

Let m be 3 when the sensor is fitted in 3-D and 2 otherwise (see Effective
mode). When A < m, no set is drawn and the sampler sends the end-of-supply
marker at once. Otherwise it makes set attempts until 4 ``BUDGET`` attempts have
been made, then sends the end-of-supply marker. One attempt is:

1. For slot j = 0 to m - 1, take candidates from slot j until one is below A and
   differs from the indices already chosen by slots 0 to j - 1. A slot that has
   taken 16 candidates without success drops the attempt, and the slots after
   it take no candidate for this attempt.
2. Fetch the m entries through the compaction RAM and the store.
3. Spread check. For every pair of samples, the dot product of their directions
   (ux ux + uy uy, plus uz uz in 3-D) is formed exactly. The attempt is
   rejected when the absolute value of a dot product exceeds
   ``SPREAD_COS * 2^17``.
4. A surviving set is delivered to the solver with its ordinal o, counting
   delivered sets from 0.

The drawn indices depend only on the seed, the sensor index, A, m and the
budget. The sampler may run ahead of the solver by any amount.

Effective mode
--------------

A sensor is fitted in 3-D when ``FIT3D`` is set and its elevation span is at
least ``EL_SPAN_MIN``. Otherwise it is fitted in 2-D with vz fixed at 0 (the
prior has no vertical component). A 3-D sensor fitted in 2-D gets
``DEGENERATE`` and ``FALLBACK_2D``.

Solver
------

Prior hypothesis
~~~~~~~~~~~~~~~~

When ``PRIOR_VALID`` is set, the first hypothesis of every fit is vp, inside the
envelope. It is a set of its own for early stop.

Cramer solve
~~~~~~~~~~~~

A set gives the system u\ :sub:`j` . v = b\ :sub:`j` for j = 0 to m - 1, where
b\ :sub:`j` = -d'\ :sub:`j` and d'\ :sub:`j` is the sample Doppler in
2\ :sup:`-11` m/s after unfolding (4 d\ :sub:`j` when nothing is unfolded).

In 2-D, with the x and y cosines only:

* D = ux0 uy1 - uy0 ux1
* Nx = b0 uy1 - b1 uy0
* Ny = ux0 b1 - ux1 b0

In 3-D, D is the determinant of the 3x3 matrix of cosines and N\ :sub:`c` the
determinant with column c replaced by b, all exact.

The set is dropped when D is 0, or when ``|D| < COND_THR * 2^18`` in 2-D or
``|D| < COND_THR * 2^35`` in 3-D, so a ``COND_THR`` of 0 still drops a singular
set. Otherwise each component is
``sat(q, 20)``, where, after negating N and D together when D < 0,
q = ``floor((N * 2^18 + D) / (2 D))``. This is N 2\ :sup:`17` / D rounded half
up. vz is 0 in 2-D. The quotient must be exact. The intended form is a
reciprocal from ``hem_recip`` (table seed and two Newton steps) followed by a
remainder correction.

Unfolding before the solve
~~~~~~~~~~~~~~~~~~~~~~~~~~

A sample is unfolded against a reference velocity v\ :sub:`ref` by taking the
wrap of its residual r = 4 d + ``rnd(u . v_ref, 17)`` and setting
d' = 4 d - n P\ :sub:`s`.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Hypotheses from one set with ordinal o
   * - ``UNFOLD`` clear
     - one, nothing unfolded
   * - ``UNFOLD`` set, ``PRIOR_VALID`` set, o even
     - one, every sample unfolded against vp
   * - ``UNFOLD`` set, and ``PRIOR_VALID`` clear or o odd
     - 2 ``ALIAS_K`` + 1 trial hypotheses, for t = -K to +K in increasing order,
       every sample unfolded against the trial velocity
       (``sat(4 t ALIAS_STEP, 20)``, 0, 0)

D does not depend on the unfolding, so either every hypothesis of a set is
dropped or none is. The trials replace the common alias of the architecture
plan, because a side or corner radar at highway speed sees different aliases
across its field of view, and three samples rarely share one. Alternating
prior-based and trial sets keeps a usable hypothesis in the overall tracker when
a badly wrong prior is rejected.

Envelope
~~~~~~~~

When ``PRIOR_VALID`` is set, a hypothesis is tagged out of envelope when
``|v_c - vp_c| > 2 ENVELOPE`` for c = x or y, or z in 3-D. Without a valid prior
no hypothesis is tagged.

Order
~~~~~

Hypothesis h of a sensor is the h-th hypothesis in this order: the prior
hypothesis, then the hypotheses of delivered sets in ordinal order, each set's
trials in increasing t. Dropped sets give none. The order depends only on the
seed, the list and the configuration. After the sampler's end-of-supply marker
and the last hypothesis, the solver passes the marker on.

Scorer
------

For a batch of up to four hypotheses, the scorer goes over every accepted entry
of the half. Gated entries and rows past ``COUNT`` contribute nothing. For
hypothesis h and entry i with weight w, let r\ :sub:`w` and k come from the
residual and wrap of the entry against v\ :sub:`h`, and T4 = 4 ``T``.

* The entry is an inlier when ``|r_w| <= T4`` and k is in range.
* a = ``min(|r_w|, T4)``, or T4 when k is out of range.
* The cost adds ``w * floor(a^2 / 256)``.

Cost sums are 48 bits and inlier counts 13 bits. The sums do not depend on the
order of the entries.

Hypothesis controller
---------------------

Batches
~~~~~~~

Hypotheses are taken in order into batches. Batch b holds
``min(4, BUDGET - H)`` hypotheses, where H were scored in the batches before
it, and closes with fewer only at the end-of-supply marker. A batch with no
hypothesis is not scored. After batch b is scored:

* H\ :sub:`b` is the number of hypotheses in batches 0 to b,
* I\ :sub:`b` is the number of sets with a hypothesis in batches 0 to b, the
  prior counting as a set,
* the trackers hold the best over batches 0 to b.

The fit ends after batch b when H\ :sub:`b` = ``BUDGET`` or the supply has
ended. When ``EARLY_STOP`` is set and A > 0, batch b stops the fit early when
I\ :sub:`b` >= NREQ[m][R], where R = ``floor(64 c / A)`` and c is the inlier
count of the in-envelope best when ``PRIOR_VALID`` is set, else of the overall
best. After an early stop at b, batch b + 1 is still formed, scored and counted
if the budget and the supply allow, and no batch after it is scored. This rule
holds at transaction level, so the scored set never depends on pipeline
timing.

NREQ is a generated table with one column for m = 2 and one for m = 3:
NREQ[m][0] = 65,535. For R > 0, with p = (R / 64)\ :sup:`m` in float64,
NREQ = 1 when p >= 1, else ``ceil(log(0.01) / log(1 - p))`` clamped to
1 to 65,535. The table is generated by ``rtl/include/gen_es_table.py``.

Taking the ratio from the in-envelope best while the prior is valid keeps an
early stop from firing on a mover that holds most of the view before the static
world has been sampled.

Best hypotheses
~~~~~~~~~~~~~~~

Hypothesis a beats b when a has the lower cost, or the same cost and more
inliers, or the same cost and inliers and the lower index. Two trackers run
over the scored hypotheses, one over all (overall best) and one over those not
tagged out of envelope (in-envelope best).

When the fit ends:

* the prior is rejected when ``PRIOR_VALID`` is set and
  ``256 c_env < PRIOR_REJECT * A``, with c\ :sub:`env` the in-envelope best's
  inliers,
* the winner is the in-envelope best when ``PRIOR_VALID`` is set and the prior
  is not rejected, else the overall best,
* the sensor is low-consensus when no hypothesis was scored, or the winner has
  fewer than ``MIN_INLIERS`` inliers, or ``256 c_win < LOW_CONS * A``.

Labeling velocity
~~~~~~~~~~~~~~~~~

The labeler judges a sensor against the winner when the sensor is not
low-consensus. Otherwise it uses vp when ``PRIOR_VALID`` is set and the prior
was not rejected. Otherwise the sensor has no labeling velocity.

Missing sensors
~~~~~~~~~~~~~~~

A sensor whose half carries a failure code is not fitted. It gets
``SENSOR_MISSING`` and ``LOW_CONSENSUS``, plus ``READ_ERROR`` for a read
failure, and its read-outs, inliers and hypothesis count are zero. It writes no
labels.

Labeler
-------

For every record i of a sensor that is not missing, in input order:

.. list-table::
   :header-rows: 1
   :widths: 35 20 15 30

   * - Case
     - ``CLASS``
     - ``UNFOLD``
     - ``GROUND_VEL``
   * - gated
     - gated
     - 0
     - 0
   * - accepted, no labeling velocity
     - ambiguous
     - 0
     - 0
   * - accepted, k out of range
     - ambiguous
     - -8
     - g
   * - accepted, ``|r_w| <= 4 T``
     - stationary
     - k
     - g
   * - accepted, ``|r_w| > 4 T_MOVE``
     - moving
     - k
     - g
   * - accepted, otherwise
     - ambiguous
     - k
     - g

Here r\ :sub:`w` and k come from the residual and wrap against the labeling
velocity, and g = ``sat(rnd(r_w, 2), 16)`` is the ground-relative radial
velocity d + 2 v\ :sub:`u` k + u . v in 1/512 m/s. A stationary reflector has g
near 0.

Frame results
-------------

The frame controller collects each sensor's flags, winner inliers, hypothesis
count, sets scored (I at the end of the fit), winner velocity, spans and
accepted count for the read-out registers and the ego record. ``WRITE_ERROR``
is added to a sensor's flags when one of its label bursts gets an error
response. Every sensor flag is known before the ego record is written.

Unit hand-overs
---------------

Every unit port is listed in ``rtl/hem_top.v``. A velocity bundle holds vx in
bits 19:0, vy in bits 39:20 and vz in bits 59:40, and a batch holds slot h in
bits 60 h + 59 to 60 h. ``smp_set_index`` carries the drawn ordinals (values
below A), and ``sto_half_state`` holds half h in bits 3 h + 2 to 3 h. A pulse is
high for exactly one cycle. A valid-ready pair transfers when both are high, and the payload is
stable while valid is high and ready is low. The rules below are what the units
rely on from each other.

Registers and frame controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``reg_start`` pulses when an APB write to ``CTRL`` with ``pwdata`` bit 0 and
  ``pstrb`` bit 0 set completes. ``reg_cfg_legal`` is the legality of the
  shadow registers in the same cycle.
* ``frm_commit`` pulses for an accepted START. The active copies change at the
  end of that cycle, so every unit sees the new values from the next cycle on.
  The status bits that clear on an accepted START clear with it.
* ``frm_err_busy``, ``frm_err_config``, ``frm_done`` and ``frm_axi_err`` are
  pulses that the register file turns into counters, status bits and interrupt
  status. ``dma_err_*_inc`` are pulses counted by the register file.
* ``frm_busy``, ``frm_frame_count``, ``frm_frame_cycles``, ``frm_res_*`` and
  ``ing_drop_*`` are levels read by the register file.
* ``frm_setup_start`` pulses the cycle after ``frm_commit``. The DCU answers
  with ``dcu_setup_done`` once all six mount matrices are ready. The frame
  controller computes the wrap reciprocals in the same time, and pulses
  ``frm_desc_start`` when both are done. ``frm_wrap_recip`` is stable from then
  to the end of the frame.

DMA, ingest, DCU and store
~~~~~~~~~~~~~~~~~~~~~~~~~~

* After ``frm_desc_start`` the DMA reads the descriptor table. It pulses
  ``dma_desc_ar_done`` at the first read-address handshake of the frame and
  ``dma_desc_done`` when every descriptor beat is in.
* For each sensor s in order, the DMA waits for ``sto_load_ready`` and pulses
  ``dma_load_start`` with the sensor's number, count, failure code and label
  address. A failed descriptor (or a failed descriptor burst) gives a nonzero
  failure code and no reads. The records follow on ``dma_rec_valid``, at most
  one per cycle and never stalled, in input order. ``dma_load_end`` pulses after
  the last record, or one or more cycles after the start when nothing is read,
  and ``dma_load_rd_err`` is valid with it. After a read error the DMA passes no
  more records of that list. The next ``dma_load_start`` comes only after
  ``dma_load_end`` and a new ``sto_load_ready``.
* Ingest passes every record, gated or not, to the DCU with its input index.
  After ``dma_load_end`` it finishes the spans and then pulses ``ing_det_end``
  (with ``ing_det_valid`` low). ``ing_meta_*`` is valid from that cycle until
  the next ``dma_load_start``. The failure code in ``ing_meta_fail`` is the
  descriptor's, or the read failure code after ``dma_load_rd_err``. Compaction
  words are written whole, and the last one before ``ing_det_end``.
* The DCU has a fixed latency and passes ``ing_det_end`` through as
  ``dcu_ent_end`` behind the last entry.
* The store allocates half ``s mod 2`` to the LOADING state at
  ``dma_load_start``. ``sto_load_ready`` is high when that next half is EMPTY
  and no half is LOADING. At ``dcu_ent_end`` the store latches ``ing_meta_*``
  and the half becomes READY.

Fit side
~~~~~~~~

* ``sto_fit_ready`` is high when the half of the next sensor to fit is READY
  and no half is FITTING, and ``sto_fit_*`` shows that half's metadata while it is READY or FITTING.
  ``hyp_fit_take`` makes it FITTING. ``hyp_lab_start`` makes the FITTING half
  LABELING, and ``lab_done`` makes the LABELING half EMPTY.
* The fit scan port accepts a row request (``scr_scan_valid``,
  ``scr_scan_row``) when ``sto_fscan_ready`` is high. It is low exactly in the
  cycles with a random read. The 16 entries of an accepted row return with
  ``sto_fscan_valid`` two cycles later, in request order. Lanes past ``COUNT``
  hold stale data, so consumers mask them.
* Random reads (``smp_rd_*``) and compaction reads (``smp_cmp_*``) are always
  accepted and return two cycles later. The label scan port of the LABELING
  half behaves the same way.
* ``hyp_fit_start`` pulses with ``hyp_fit_sensor``, ``hyp_fit_accepted`` and
  ``hyp_fit_3d``, which stay stable until ``hyp_fit_stop``. The sampler reseeds
  and starts, and the solver sends the prior hypothesis first.
  ``slv_prior_vel`` is valid 16 cycles after ``hyp_fit_start`` until
  ``hyp_fit_stop``. At ``hyp_fit_stop`` the sampler and the solver drop all
  work and send nothing until the next start, and the sampler makes no new
  store request. ``hyp_lab_start`` follows ``hyp_fit_stop`` by at least four
  cycles.
* Sets (``smp_set_*``) and hypotheses (``slv_hyp_*``) are valid-ready
  transfers. The end-of-supply marker is one transfer with ``*_eos`` set and
  no payload.
* A batch (``hyp_batch_*``) is a valid-ready transfer with up to four
  velocities, filled from slot 0, and a slot mask. The scorer may take the next
  batch while it is still reducing the last. It returns one ``scr_res_valid``
  pulse per batch, in batch order, with zero in the slots outside the mask. A
  batch for a list of count 0 still returns a result.

Labeler and writes
~~~~~~~~~~~~~~~~~~

* ``hyp_res_valid`` pulses once per sensor, in sensor order, no later than the
  sensor's ``hyp_lab_start``.
* ``hyp_lab_start`` pulses only while ``lab_ready`` is high. The labeler scans
  the LABELING half, pulses ``lab_wr_start`` with the label address and count
  before its first beat, and hands over beats of four labels (label 4 j + q in
  bits 32 q + 31 to 32 q, padding zero) on ``lab_beat_valid`` and
  ``dma_lbl_ready``. A skipped sensor or a list of count 0 sends neither.
  ``lab_done`` pulses at least one cycle after the last beat handshake, or
  after the start when there is nothing to send.
* The DMA writes each sensor's labels in bursts of up to 16 beats that never
  cross 4 KB, with zero strobes for the unused labels of a last beat.
  ``dma_wr_idle`` is low from the cycle after ``lab_wr_start`` until the write
  response of that sensor's last burst.
* When every configured sensor has pulsed ``lab_done`` and ``dma_wr_idle`` is
  high, the frame controller pulses ``frm_ego_valid`` and holds
  ``frm_ego_data`` until ``dma_ego_done``. ``dma_bresp_err`` pulses for every
  error response, with the sensor of a label burst or ``dma_bresp_ego`` for
  the ego record.

Refiner
-------

The refiner has not been built. It will start from the winner and make three
passes over the FITTING half: a plain weighted pass and two Huber passes. Each
pass takes the entries with ``|r_w| <= 4 T`` against the previous estimate and
weights each by w times a Huber weight from a 64-entry table indexed by
``|r_w|`` scaled to ``HUBER``. It accumulates the weighted normal equations
(up to six matrix terms, three right-hand terms, the weighted residual square
sum and the weight sum) in 48-bit carry-select accumulators, and solves them
with an LDL\ :sup:`T` engine. Unknowns are ordered vx, vy, vz, so a pivot below
threshold fixes the trailing state at its fallback, removes it from the solve
and sets ``DEGENERATE``. The residual variance is the weighted residual sum
over n - m degrees of freedom, floored at ``NOISE_VAR``, so that an exact fit
through a minimal set never claims infinite information. The refiner hands
fusion the velocity, its information matrix and vector scaled by the inverse
residual variance, its covariance and the inlier count. The bit-level
definition will be added here with its RTL.

Fusion
------

Fusion has not been built. It will sum J\ :sub:`s`\ :sup:`T` N\ :sub:`s`
J\ :sub:`s` and J\ :sub:`s`\ :sup:`T` n\ :sub:`s` over the usable sensors, where
J\ :sub:`s` maps the twist (vx, vy and yaw rate in 2-D, plus vz and pitch rate
in 3-D) to the sensor velocity through the lever arm, and solve with the same
LDL\ :sup:`T` engine. A failed pivot fixes its state at the prior twist when the
prior is valid, else at zero, and sets ``DEGENERATE`` in the frame flags.
Missing and low-consensus sensors are left out.

The mount-yaw monitor compares each usable sensor's horizontal velocity with
the one predicted from the twist solved without that sensor's information,
with states that the other sensors cannot observe taken from the prior. The
error is averaged with weight 2\ :sup:`-ALPHA_SHIFT` only above ``MIN_SPEED``
and only when such a prediction exists, and is compared with ``MONITOR_THR``.
A twist that includes the sensor itself absorbs the sensor's own mount error,
so the monitor would read near zero and never flag a misaligned mount.

Differences from the architecture plan
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Change
     - Reason
   * - Store state READY between LOADING and FITTING
     - A loaded half can wait for the fit side without blocking ingest.
   * - Alias expansion by trial speeds instead of a common alias, and trial sets
       alternating with prior-based sets when the prior is valid
     - A common alias fails for side and corner radars at highway speed, and a
       rejected wrong prior would leave no usable hypothesis.
   * - Early-stop ratio from the in-envelope best while the prior is valid, and
       prior rejection decided at the end of the fit
     - An early stop on a mover's consensus would end the fit before the static
       world is sampled.
   * - Spans from trimmed histograms instead of minimum and maximum
     - A single stray detection would otherwise keep a flat scene in 3-D.
   * - Mount-yaw monitor against a twist without the sensor
     - The full twist absorbs the sensor's own error.
   * - Exact quotients (wrap, Cramer) with a correction step
     - The result no longer depends on the reciprocal's last bits, so the
       model can define it by its mathematics.
