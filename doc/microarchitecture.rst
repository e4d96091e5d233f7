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
   * - ``hem_regs`` (``hem_regs_frame``, ``hem_regs_sensor``,
       ``hem_regs_status``, ``hem_regs_readout``, ``hem_regs_kf``,
       ``hem_regs_cal``)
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
   * - ``hem_refiner`` (``hem_ldl``)
     - three weighted least-squares passes, variance, information, covariance
     - 16 detections per cycle per pass
   * - ``hem_fusion`` (``hem_fusion_seq``, ``hem_fusion_engine``,
       ``hem_fusion_pairs``, ``hem_fusion_monitor``, ``hem_fusion_ref``,
       ``hem_fusion_depend``, ``hem_ldl``)
     - twist solve, covariance, prior vote, relabel velocities, mount-yaw
       monitor
     - once per frame, sequential
   * - ``hem_kf`` (``hem_kf_in``, ``hem_kf_ring``, ``hem_kf_queue``,
       ``hem_kf_seq``, ``hem_kf_timeout``, ``hem_kf_rec``, ``hem_kf_out``,
       ``hem_kf_engine``, ``hem_float_engine``)
     - IMU stream, time checks, sample ring, measurement queue, twist filter,
       output stream, filter record
     - one IMU sample per cycle into the input FIFO, one job at a time
   * - ``hem_cal`` (``hem_cal_state``, ``hem_cal_engine``, ``hem_float_engine``)
     - mount autocalibration step, per-sensor state, correction, calibration
       record, and the ground unit's plane and fused jobs
     - once per frame, sequential, under 4,000 cycles (5,000 with ground rows)
   * - ``hem_ground``
     - ground candidates and sums, pass sequencing, seeds, height averages,
       road-plane running means, frame gate, ground record
     - four entries per cycle per pass
   * - ``hem_labeler``
     - classification, unfolding, compensation, label packing
     - 16 detections per cycle, bounded by 4 labels per write beat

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
   * - Direction cosine (stored)
     - 18
     - signed Q1.17, range -1 to 1 - 2\ :sup:`-17`
   * - CORDIC cosine and sine, sensor-frame direction, rotation entry
     - 20
     - signed Q2.18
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
   * - Range ρ (stored)
     - 16
     - unsigned, 2\ :sup:`-7` m
   * - Ground coordinate dx, dy, dz, height residual e
     - 15, 20
     - signed, 2\ :sup:`-7` m
   * - Plane height hq, slopes aq and bq (fixed point)
     - 18
     - signed, 2\ :sup:`-7` m and Q1.17
   * - Ground sums S0 to Szz
     - 48
     - signed, weight times 2\ :sup:`-7` m or 2\ :sup:`-14` m\ :sup:`2`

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

Ingest keeps histograms of 64 bins of the azimuth and of the elevation of the
accepted records of a list, each on two grids. On grid 0 the bin of an angle a
is bits 15:10 of ``a + 0x8000`` (modulo 2\ :sup:`16`), so bin 0 starts at -180
degrees and bin 32 at 0 degrees. Grid 1 is shifted by half a bin: its bin is
bits 15:10 of ``a + 0x8200``, so every bin edge of one grid lies in the middle
of a bin of the other. On each grid, with t = ``floor(A / 32)``, lo is the
lowest bin whose cumulative count from bin 0 exceeds t, and hi is the highest
bin whose cumulative count from bin 63 down exceeds t. The grid's span is
hi - lo, or 0 when A is 0 or hi is below lo. The span of the angle is the
smaller of the spans of its two grids. Trimming t records at each end keeps a
few stray detections (an overhead sign over a flat guardrail scene) from hiding
a degenerate geometry.

Records that lie within half a bin (512 binary-angle units, about 2.8 degrees)
of each other give a span of 0 wherever they lie, because one of the two grids
has no edge between them. On one grid alone, a spread of a fraction of a
degree about a bin edge, such as a flat scene about 0 degrees of elevation or a
narrow sector about the boresight, would give a span of 1.

Direction cosines
-----------------

A record's direction comes from a CORDIC pass on its azimuth and one on its
elevation, and is turned into the vehicle frame by the mount matrix of its
sensor. The intermediate values are held in Q2.18 (signed, 20 bits with 18
fraction bits), which holds 1.0 exactly. Only the stored direction is Q1.17.

CORDIC
~~~~~~

``cordic(a)`` returns the cosine C and the sine S of a 16-bit binary angle a as
signed integers with 26 fraction bits.

1. Fold the angle. When bits 15:14 of a are 01 or 10, a' = a - 0x8000 (modulo
   2\ :sup:`16`) and neg = 1. Otherwise a' = a and neg = 0. a' read as signed
   lies in -90 to +90 degrees.
2. Start with z = a' * 2\ :sup:`12` (signed, 2\ :sup:`28` per turn),
   x = 40,752,055 and y = 0. x and y are signed with 26 fraction bits, and the
   start value of x is ``round(K * 2^26)`` with K the CORDIC gain of 22
   iterations, the product of ``1 / sqrt(1 + 2^(-2 i))`` for i = 0 to 21
   (0.6072529350).
3. For i = 0 to 21: when z >= 0, x' = x - (y >>> i), y' = y + (x >>> i) and
   z' = z - ATAN[i]. Otherwise x' = x + (y >>> i), y' = y - (x >>> i) and
   z' = z + ATAN[i].
4. C = x and S = y when neg is clear, and C = -x and S = -y when it is set.

ATAN[i] is ``round(atan(2^-i) / (2 pi) * 2^28)``:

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
     - 9
     - 10
   * - ATAN
     - 33554432
     - 19808338
     - 10466182
     - 5312797
     - 2666708
     - 1334654
     - 667490
     - 333765
     - 166885
     - 83443
     - 41722
   * - i
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
     - 17
     - 18
     - 19
     - 20
     - 21
   * - ATAN
     - 20861
     - 10430
     - 5215
     - 2608
     - 1304
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20

Over all 65,536 angles, C and S lie within 2\ :sup:`26` + 4 of zero. The
CORDIC is not exactly odd or even in its angle, so every angle must be formed
exactly as written below (r - p is not replaced by p - r).

``trig(a)`` is the pair c = ``rnd(C, 8)`` and s = ``rnd(S, 8)`` in Q2.18, with
(C, S) = ``cordic(a)``.

Sensor-frame direction
~~~~~~~~~~~~~~~~~~~~~~

With (ca, sa) = ``trig(AZIMUTH)`` and (ce, se) = ``trig(ELEVATION)``, the
direction in the sensor frame (x along the boresight, y left, z up) is, in
Q2.18,

* ux\ :sub:`s` = ``rnd(ce * ca, 18)``
* uy\ :sub:`s` = ``rnd(ce * sa, 18)``
* uz\ :sub:`s` = se

Mount matrix
~~~~~~~~~~~~

At every accepted START the block computes one rotation R = Rz(yaw) Ry(pitch)
Rx(roll) per sensor from the angles in use (y, p and r below). They are the
active ``MOUNT_YAW``, ``MOUNT_PITCH`` and ``MOUNT_ROLL``, each plus the
sensor's calibration correction modulo 2\ :sup:`16` when the frame applies
corrections (see Mount autocalibration). Every product of a cosine and a sine is
expanded into cosines and sines of angle sums, so that an entry is an exact sum
of CORDIC results, rounded once. Angle sums are taken modulo 2\ :sup:`16`, and
C(a) and S(a) are the results of ``cordic(a)``. Entry r\ :sub:`ij` (row i,
column j) is ``rnd(A_ij, 10)`` in Q2.18, with A\ :sub:`ij` in units of
2\ :sup:`-28`:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Entry
     - A
   * - r00
     - 2 C(y+p) + 2 C(y-p)
   * - r01
     - C(y+p-r) + C(y-p+r) - C(y+p+r) - C(y-p-r) - 2 S(y+r) - 2 S(y-r)
   * - r02
     - S(y+p+r) + S(y+p-r) - S(y-p+r) - S(y-p-r) + 2 C(y-r) - 2 C(y+r)
   * - r10
     - 2 S(y+p) + 2 S(y-p)
   * - r11
     - S(y+p-r) + S(y-p+r) - S(y+p+r) - S(y-p-r) + 2 C(y+r) + 2 C(y-r)
   * - r12
     - C(y-p+r) + C(y-p-r) - C(y+p+r) - C(y+p-r) + 2 S(y-r) - 2 S(y+r)
   * - r20
     - -4 S(p)
   * - r21
     - 2 S(r+p) + 2 S(r-p)
   * - r22
     - 2 C(r+p) + 2 C(r-p)

The eleven angles p, y+p, y-p, r+p, r-p, y+r, y-r, y+p+r, y+p-r, y-p+r and
y-p-r each take one CORDIC pass, which gives both C and S. A twelfth pass on y
gives ``trig(y)`` for the calibration step. Every entry lies
within 2\ :sup:`18` + 1 of zero.

Vehicle-frame direction
~~~~~~~~~~~~~~~~~~~~~~~

The stored direction of every record, gated or not, is
u\ :sub:`i` = ``sat(rnd(r_i0 ux_s + r_i1 uy_s + r_i2 uz_s, 19), 18)`` in Q1.17
for rows i = 0, 1, 2, with the three products summed exactly before the
rounding.

Detection store
---------------

A store entry holds ux, uy, uz, the Doppler, the weight, the accepted bit and
the record's ``RANGE`` (95 bits, range in bits 94:79, field positions in the
shared include file). Ingest passes the range through the DCU beside the
direction, for gated records too. Entry i of a list sits in
bank i mod 16 at row i / 16. The compaction RAM holds ordinal k in word k / 2,
bits 11:0 for even k and bits 23:12 for odd k.

Each half moves through EMPTY, LOADING, READY, FITTING, REFINING, GROUND
(only for a sensor with a ground fit, see Ground plane), LABELING and back to
EMPTY. The states READY and REFINING are not in the architecture plan. READY
holds a loaded half whose sensor the fit side has not yet taken, so that
ingest can finish a list while the previous sensor is still being fitted.
REFINING holds a half whose fit has ended, while the refiner reads it, so
that the fit of the next sensor runs beside the refinement of the one before
instead of after it. At 4,096 records a refinement takes about 2,160
cycles, and five of the six refinements of a frame now overlap a fit, about
10,800 cycles a frame. The k-th load of a frame (k from 0, the loads of relabel
passes included) uses half k mod 2, and the fit side takes the halves in load
order, so sensor s of the first pass uses half s mod 2. Every half that the
fit side takes passes through REFINING, the halves of missing sensors and of
relabel passes included, although the refiner reads only the halves of
refined sensors. At most one half is FITTING and at most one is REFINING.

Only the owner of a state is connected to a half. The fit side owns a FITTING
half (fit scan port, random-read port and compaction port), the refiner owns
a REFINING half (refine scan port), the ground unit owns a GROUND half (ground
scan port) and the labeler owns a LABELING half (label scan port). A random
read takes the whole half for one cycle, so a fit scan request in that cycle
is not accepted and is presented again. Random reads touch only the FITTING
half, so the other scan ports accept every request. Scan consumers rely only
on valid bits.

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

The refiner's right-hand sums also take a fine residual with two more fraction
bits, in 2\ :sup:`-13` m/s. It is wrapped with the same n, so the wrap, the
index and every decision still come from r:

* r\ :sub:`f` = 16 d + ``rnd(p, 15)``,
* r\ :sub:`fw` = r\ :sub:`f` - 4 n P\ :sub:`s` (r\ :sub:`f` when ``UNFOLD`` is
  clear).

With b = ``floor((p + 2^16) / 2^14) mod 8`` (bits 16 to 14 of
p + 2\ :sup:`16`), r\ :sub:`f` - 4 r = ``floor((b - 3) / 2)``, which lies in
[-2, 2]. Therefore r\ :sub:`fw` = 4 r\ :sub:`w` + ``floor((b - 3) / 2)``. It
fits in 26 bits, and in 19 bits for an inlier of the refiner.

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
``DEGENERATE`` and ``FALLBACK_2D``. Note that the spread check rejects every
minimal set of a sector narrower than the angle of ``SPREAD_COS``, so without
a valid prior such a sensor has no hypothesis and is low-consensus.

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
  fewer than ``MIN_INLIERS`` inliers, or ``256 c_win < LOW_CONS * A``,
* the sensor confirms the prior when ``PRIOR_VALID`` is set, the prior is not
  rejected and the overall best is not tagged out of envelope, so that the
  best consensus of the whole fit agrees with the prior.

Labeling velocity
~~~~~~~~~~~~~~~~~

The labeler judges a sensor against its refined velocity when the sensor was
refined and is not low-consensus after refinement (see Refiner). Otherwise it
uses vp when ``PRIOR_VALID`` is set and the prior was not rejected. Otherwise
the sensor has no labeling velocity. These are the velocities of the first
pass. A sensor of the relabel set of Fusion is labeled a second time against
its relabel velocity (see Relabel passes).

Missing sensors
~~~~~~~~~~~~~~~

A sensor whose half carries a failure code is not fitted. It gets
``SENSOR_MISSING`` and ``LOW_CONSENSUS``, plus ``READ_ERROR`` for a read
failure, and its read-outs, inliers and hypothesis count are zero. It writes no
labels.

Floating-point arithmetic
-------------------------

The refiner and fusion solve their small systems in a floating-point format of
their own. A value is (s, m, e) with sign s, a 30-bit magnitude m and a signed
10-bit exponent e, and stands for (-1)\ :sup:`s` m 2\ :sup:`e`. A nonzero value is
normalized, 2\ :sup:`29` <= m < 2\ :sup:`30`. Zero is (0, 0, 0) and is the only
value with m = 0. A value travels as 41 bits: s in bit 40, e in bits 39:30 (two's
complement) and m in bits 29:0.

Every operation below is defined on the exact integers, so the result does not
depend on how the hardware reaches it.

* ``norm(s, M, E)`` for an integer M >= 0 and any integer E. When M = 0 the
  result is zero. Otherwise, with L the bit length of M:

  - when L > 30, k = L - 30, M' = ``floor((M + 2^(k-1)) / 2^k)`` and E' = E + k.
    When M' = 2\ :sup:`30`, M' = 2\ :sup:`29` and E' = E' + 1.
  - when L <= 30, M' = M 2\ :sup:`30-L` and E' = E - (30 - L).
  - when E' > 511 the result is (s, 2\ :sup:`30` - 1, 511). When E' < -512 the
    result is zero. Otherwise it is (s, M', E').

* ``fl(X, E)`` for a signed integer X is ``norm(X < 0, |X|, E)``, the value
  X 2\ :sup:`E`.
* ``neg(a)`` flips the sign of a nonzero a and leaves zero unchanged.
* ``mul(a, b)`` is zero when a or b is zero, else
  ``norm(sa xor sb, ma mb, ea + eb)``.
* ``add(a, b)`` is b when a is zero and a when b is zero. Otherwise let p = a
  and q = b when ea >= eb, else p = b and q = a, and let
  mq' = ``floor(mq / 2^(ep - eq))`` (zero when ep - eq >= 30). When sp = sq the
  result is ``norm(sp, mp + mq', ep)``. Otherwise, with D = mp - mq', it is
  ``norm(sp, D, ep)`` for D > 0, ``norm(sq, -D, ep)`` for D < 0 and zero for
  D = 0. The smaller operand is truncated before the add, which is what a
  simple aligner does.
* ``sub(a, b)`` is ``add(a, neg(b))``.
* ``recip(a)`` for a nonzero a is ``norm(sa, floor(2^59 / ma), -59 - ea)``.
  The quotient lies in (2\ :sup:`29`, 2\ :sup:`30`].
* ``tofix(a, F, W)`` turns a into a signed W-bit integer in units of
  2\ :sup:`F`. It is 0 for zero. Otherwise, with h = ea - F, X = ma 2\ :sup:`h`
  when h >= 0, X = ``floor((ma + 2^(-h-1)) / 2^(-h))`` when -30 <= h < 0 and
  X = 0 when h < -30. The result is ``sat(-X, W)`` when sa is set, else
  ``sat(X, W)``.
* Comparisons (``<``, ``<=``, ``>``) compare the exact values.

A sum written as a sum over an index is formed from zero in ascending index
order, c = ``add(c, term)``. Because adding zero and multiplying by one
(``(0, 2^29, -29)``) are exact, the hardware may skip terms that are known to be
zero or products with a factor known to be one.

The constants are ONE = (0, 2\ :sup:`29`, -29), DEG2RAD = (0, 599,690,565, -35)
(pi / 180) and BAM = (0, 683,565,276, -16) (2\ :sup:`16` / (2 pi), binary-angle
units per radian).

Floating-point units
~~~~~~~~~~~~~~~~~~~~

Five units implement the operations. Each one takes an operation when its
``in_valid`` is high and returns the result with ``out_valid``. Use the latency
localparams of ``hem_params.vh`` or the valid outputs, never a count of your own.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Unit
     - Operation
     - Timing
   * - ``hem_fmul``
     - ``mul(a, b)``
     - ``HEM_FMUL_LAT`` (4) cycles, one operation a cycle
   * - ``hem_fadd``
     - ``add(a, b)``, or ``sub(a, b)`` with ``in_subtract`` set
     - ``HEM_FADD_LAT`` (4) cycles, one operation a cycle
   * - ``hem_fconv_in``
     - ``fl(X, E)`` for a signed X of ``IN_W`` bits
     - ``HEM_FCONV_LAT`` (3) cycles, one operation a cycle
   * - ``hem_fconv_out``
     - ``tofix(a, F, OUT_W)``
     - ``HEM_FCONV_LAT`` (3) cycles, one operation a cycle
   * - ``hem_frecip``
     - ``recip(a)``
     - 33 cycles, a new operation only while ``in_ready`` is high

``hem_frecip`` is a restoring divider that forms one quotient bit of
2\ :sup:`59` / m a cycle. For a zero operand it returns the largest value
(0, 2\ :sup:`30` - 1, 511).

``hem_fadd`` and ``hem_fconv_in`` normalize through the shared ``hem_fnorm``.
It counts the leading zeros of the magnitude, shifts the magnitude left by the
count and lowers each exponent it is given by the count, with one pipeline
register inside. The shift is split at that register: ``hem_fconv_in`` shifts
by whole bytes ahead of it and by the remaining bits after it, while
``hem_fadd`` shifts entirely after it.

LDL solve
---------

``hem_ldl`` solves A x = b for a symmetric n x n matrix A (n up to 5, given as
its upper triangle), with a fallback vector f and an input mask H0 of states that
are held at their fallback from the outset. The steps below are executed in this
order, and every arithmetic step is one of the operations above. A holds A[j][k]
for j <= k, and A[k][j] means A[j][k].

1. Factor. The active list starts as the states 0 to n - 1 that are not in H0,
   in ascending order. For each active state k in ascending order:

   .. code-block:: text

      for each active j < k, ascending:
          c = A[j][k]
          for each active i < j, ascending:
              c = sub(c, mul(W[k][i], L[j][i]))
          W[k][j] = c
          L[k][j] = mul(c, R[j])
      d = A[k][k]
      for each active j < k, ascending:
          d = sub(d, mul(W[k][j], L[k][j]))

   The pivot of state k fails when d <= 0, or d < A[k][k] 2\ :sup:`-10`, or
   d < TF, each an exact comparison. TF is a floor given with the solve, never
   negative. Only the refiner gives a floor above zero (see Refiner). With the
   relative test off, which only the calibration step uses, the second test
   is left out. A failed state leaves the active list and joins the failed
   set F. Otherwise D[k] = d and R[k] = ``recip(d)``.

2. Held right-hand side. The held set is H = H0 + F. For each active k in
   ascending order, c = b[k], then for each held h in ascending order
   c = ``sub(c, mul(A[k][h], f[h]))``, and b'[k] = c.

3. Forward, scale and back substitution:

   .. code-block:: text

      for each active k, ascending:
          z = b'[k]
          for each active j < k, ascending: z = sub(z, mul(L[k][j], Z[j]))
          Z[k] = z
      for each active k: Y[k] = mul(Z[k], R[k])
      for each active k, descending:
          x = Y[k]
          for each active j > k, ascending: x = sub(x, mul(L[j][k], X[j]))
          X[k] = x

   The solution is x[k] = X[k] for an active k and x[h] = f[h] for a held h.

4. Inverse, when it is requested. For each active column c in ascending order,
   step 3 is run with b'[k] = ONE for k = c and zero otherwise, and P[i][c] is the
   resulting X[i] for every active i <= c. P is the upper triangle of the
   inverse. Every entry with a held row or column is zero.

The engine reports x, the failed set F and, when requested, P. A state at or
above n reads as zero in x and P and is never in F. A pivot failure is the
engine's signal of a direction without usable information. The relative test
compares the pivot with its own diagonal, so it does not depend on the units
of the state. It cannot see a direction that is weak but uncorrelated with
the states before it, because the pivot then stays near its own diagonal. The
floor compares the pivot with the information of the whole solve, which is
meaningful only where every state has the same unit.

Engine
~~~~~~

``hem_ldl`` runs a fixed program of 463 instructions with one ``hem_fmul``, one
``hem_fadd`` and one ``hem_frecip``. An instruction is a copy, a multiply, a
subtract, a reciprocal or a pivot test, and names up to three states, each
with a condition (active or held). The engine skips an instruction whose
conditions fail, so the same program serves every n, input mask and set of
failed pivots, and a skipped instruction costs one cycle. The instructions that
form the inverse are not fetched when no inverse is requested. The program is
generated by ``rtl/include/gen_ldl_program.py``, whose ``--check`` option runs
it against the reference model.

The engine issues at most one instruction a cycle, in program order, and holds
an instruction while one of its operands or its destination is still in
flight. Because only the order of each sum matters, the program issues the
products of a sum ahead of the subtractions that take them, and with the
inverse it substitutes the solution and all five unit columns together. A
pivot test takes three cycles and the reciprocal of the pivot overlaps the
next row of the factor. The registers of the solution and of the inverse
columns are cleared at ``in_start``, which gives the zeros of held and absent
states.

Every unit has a fixed latency, so the cycle count of a run depends only on n,
the input mask, the failed pivots and the inverse request, never on the values.
The table gives the most cycles from ``in_start`` to ``out_done`` seen over the
12,911 systems of the ``hem_ldl_*`` tests, 2,611 of them with the relative test off.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - n
     - Without inverse
     - With inverse
   * - 2
     - 242
     - 465
   * - 3
     - 306
     - 510
   * - 4
     - 384
     - 558
   * - 5
     - 498
     - 630

Float program engine
--------------------

The twist filter and the calibration step run their float arithmetic as
generated programs on one engine, ``hem_float_engine``. Each job has a thin
module of its own, ``hem_kf_engine`` and ``hem_cal_engine``, that holds the
job's program table, the fixed-point sources of its conversions, its flag
layout and its results, and instantiates the engine with the parameters of its
program. The engine holds fetch and issue, the scoreboard and program flags
(``hem_float_scoreboard``), the register file (``hem_float_regfile``), the
read and execute stages, one ``hem_fmul``, one ``hem_fadd``, one
``hem_frecip``, ``hem_fconv_in``, ``hem_fconv_out``, the write-back and one
``hem_ldl``.

Program and issue
~~~~~~~~~~~~~~~~~

The engine drives ``fen_fetch_pc`` and the job module returns the table's word
at that address on ``fen_fetch_inst`` in the same cycle, from the fetch
function of its generated include. The engine loads the word into its
instruction register, so the table stays a constant function and the fetch
costs no extra stage. A job starts at ``fen_start`` from the address
``fen_entry``, which the filter takes from its job table and the calibration
sets to 0. An instruction holds, from the most significant bit down, the
operation, the destination, operands a and b, the negation bits of a and b,
the magnitude bit of a (only when ``ABS_EN`` is set), the condition enable and
inversion, the condition flag and the immediate.

The engine issues at most one instruction a cycle, in program order. An
instruction whose condition flag is pending waits. One whose condition fails is
skipped in one cycle. Any other instruction issues once it is ready:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Ready when
   * - ``MUL``, ``ADD``
     - a, b and the destination are not in flight
   * - ``RECIP``
     - a and the destination are not in flight, and the reciprocal unit is
       free and ready
   * - ``COPY``
     - a and the destination are not in flight
   * - ``CIN``
     - the destination is not in flight
   * - ``COUT``
     - a is not in flight
   * - ``CMP``
     - a and b are not in flight and the destination flag is not pending
   * - ``FLAG``
     - neither source flag nor the destination flag is pending
   * - ``LDL``
     - the solve is idle and ready, and no word of the solve's region is in
       flight
   * - ``END``
     - nothing is in flight in the engine and ``fen_job_quiet`` is high
   * - ``JUMP`` (with ``JUMP_EN``), a job's own operation
     - always

The job module ANDs a hold of its own into every operation through
``fen_job_ready``, computed from the issue fields that the engine exports
(``fen_op``, ``fen_dst``, ``fen_src_a``, ``fen_src_b``, ``fen_imm`` and
``fen_wait_a``). An operation code that the engine does not know is the job's
own. It issues when ``fen_job_ready`` is high, and it enters the read and
execute stages when ``fen_job_read`` is high. ``JUMP`` loads the fetch address
from the immediate. ``END`` ends the job, and ``fen_done`` is high for one
cycle after it.

An issued instruction passes a read stage and an execute stage. The read stage
reads a and b from the register file or from the read-only sources, and the
job's fixed-point source of a ``CIN`` (selected by ``fen_rd_a``). The execute
stage negates a and b (and takes the magnitude of a), forms the exponent of a
conversion, compares, and starts a unit. The exponent is the immediate read as
a signed ``IMM_W``-bit value and sign-extended or truncated to the 10 bits of
the float exponent, plus, for ``CIN``, the exponent that the job gives with its
fixed-point source. The low two bits of the immediate select the compare mode. Each unit
carries its destination beside the operation, and its result is written back
on a port of its own:

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Port
     - Result
     - Written
   * - 0
     - ``COPY``
     - at the end of the execute stage
   * - 1
     - ``hem_fmul``
     - ``HEM_FMUL_LAT`` cycles later
   * - 2
     - ``hem_fadd``
     - ``HEM_FADD_LAT`` cycles later
   * - 3
     - ``hem_fconv_in``
     - ``HEM_FCONV_LAT`` cycles later
   * - 4
     - ``hem_frecip``
     - when the unit is done

Two ports never write one register in a cycle, because an instruction waits
while its destination is in flight. ``hem_fconv_out`` gives its result with
its destination (the low ``COUT_TAG_W`` bits) to the job module, which decides
where it goes. It takes every ``COUT`` and every job operation that the job
marks with ``fen_ex_convert``. The tag pipelines follow the latencies of
``hem_params.vh``, the include that also sets the units, so a unit with another
latency changes the engine and its scoreboard together.

Every unit has a fixed latency and the issue rules depend only on the program,
the flags and the units in flight, so a job's cycle count depends on its
conditions and never on the values.

Registers and sources
~~~~~~~~~~~~~~~~~~~~~

``hem_float_regfile`` keeps ``REG_COUNT`` words in flip-flops at addresses 0
up. The words below ``CLEAR_WORDS`` are set to zero at reset and, in groups of
``CLEAR_GROUP`` words, when ``fen_clear_valid`` is high with the group's bit of
``fen_clear`` set. The other words have no reset. A read of an address at or
above ``REG_COUNT`` gives zero. The top quarter of the address space (both top
address bits set) reads the job's ``fen_high`` vector instead, which holds the
solve's results, the job's inputs and its constants.

A register is in flight from the issue of the instruction that writes it to
its write-back. A source in ``LDL_SRC_BASE`` to ``LDL_SRC_BASE`` +
``LDL_SRC_COUNT`` - 1 (the solve's x and P) is in flight while the solve runs.

Flags
~~~~~

The engine keeps ``PROGRAM_FLAGS`` program flags and a pending bit for each. A
``FLAG`` writes its flag at issue, from two flags, each optionally inverted,
combined by AND or OR (and XOR when ``FLAG_XOR`` is set), and optionally
inverted again. A ``CMP`` marks its flag pending at issue and writes it in the
execute stage. The job module forms the whole flag vector ``fen_flag``
(2\ :sup:`FLAG_W` flags) and its pending vector ``fen_flag_pending``, with the
program flags at the bottom and, above them, its inputs, the solve's failed
set, the constant TRUE and its settings. A condition, a ``FLAG`` operand and
the filter's held mask read this vector.

Solve
~~~~~

The solve reads one region of ``REGION_WORDS`` words of the register file. With
``REGIONS`` of 2, bit 0 of the immediate of the ``LDL`` chooses the region at
``REGION_BASE`` or the one after it, so the job can write the next system while
a solve runs. An ``LDL`` waits until no word of its region is in flight. It
starts ``hem_ldl`` in the next cycle. Until the solve is done the engine holds
every instruction that writes a word of that region or reads one of the solve's
sources, and the job marks the failed flags pending with ``fen_ldl_run``. The
engine passes the regions (``fen_region_words``) and the immediate of the
``LDL`` (``fen_ldl_imm``) to the job module, which forms n, the held mask, the
inverse request, the relative pivot test's switch, the matrix, the right-hand
side and the fallback values from them, so one instance can run solves with and
without the relative test. The failed set is taken at the end of the solve
(``fen_ldl_failed``), and is cleared at the start of a job when
``LDL_FAILED_CLEAR`` is set.

Parameters and ports
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Parameter
     - Meaning
     - Filter
     - Calibration
   * - ``PC_W``, ``OP_W``, ``ADDR_W``, ``FLAG_W``, ``IMM_W``
     - field widths of the program
     - 12, 4, 9, 6, 12
     - 13, 4, 9, 8, 8
   * - ``ABS_EN``
     - the instruction has the magnitude bit of a
     - 0
     - 1
   * - ``OP_END`` to ``OP_LDL``, ``OP_JUMP``
     - operation codes of the engine's operations
     - from ``hem_kf_program.vh``
     - from ``hem_cal_program.vh``
   * - ``JUMP_EN``
     - ``JUMP`` is an operation of the program
     - 1
     - 0
   * - ``CMP_LT``, ``CMP_LE``, ``FOP_AND``, ``FOP_OR``
     - compare modes and flag operations
     - 0, 1, 0, 1
     - 0, 1, 0, 1
   * - ``FLAG_XOR``
     - flag operations other than AND and OR are XOR (else AND)
     - 1
     - 0
   * - ``FLAG_DST_W``
     - low destination bits that name a flag at issue
     - 6
     - 9
   * - ``EQ_BITWISE``
     - an equal compare compares all 41 bits (else the sign and the ordered
       value, so every zero of one sign is equal)
     - 0
     - 1
   * - ``ZERO_SIGN_CLEAR``
     - every operand a and b with zero magnitude gets sign 0 after its
       negation and magnitude bits (else negation flips the sign of a nonzero
       magnitude only, and a zero keeps its sign)
     - 0
     - 1
   * - ``REG_COUNT``
     - registers
     - 320
     - 256
   * - ``CLEAR_WORDS``, ``CLEAR_GROUP``, ``CLEARS``
     - words with reset and clear, words a clear bit, clear bits
     - 0, 1, 1
     - 72, 12, 6
   * - ``PROGRAM_FLAGS``
     - program flags
     - 32
     - 128
   * - ``REGION_BASE``, ``REGION_WORDS``, ``REGIONS``
     - solve regions
     - 0, 25, 1
     - 72, 9, 2
   * - ``LDL_SRC_BASE``, ``LDL_SRC_COUNT``
     - sources that hold the solve's results
     - 384, 20
     - 438, 9
   * - ``LDL_FAILED_CLEAR``
     - the failed set is cleared at the start of a job
     - 0
     - 1
   * - ``FIX_W``
     - width of a conversion's fixed-point source
     - 48
     - 48
   * - ``COUT_W``, ``COUT_TAG_W``
     - width of a conversion out and of its destination tag
     - 48, 8
     - 40, 3

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``fen_start``, ``fen_entry``
     - in
     - start a job at an address, taken when the engine is idle
   * - ``fen_fetch_pc``, ``fen_fetch_inst``
     - out, in
     - fetch address and the table's word at it
   * - ``fen_clear_valid``, ``fen_clear``
     - in
     - clear groups of register words
   * - ``fen_flag``, ``fen_flag_pending``
     - in
     - flag vector and its pending bits
   * - ``fen_job_ready``, ``fen_job_read``, ``fen_job_quiet``
     - in
     - the job's hold of the instruction at issue, its operation passes the
       read stage, nothing of the job is in flight
   * - ``fen_ex_convert``
     - in
     - the job's operation in the execute stage starts a conversion out
   * - ``fen_high``
     - in
     - the read-only sources of the top quarter
   * - ``fen_fix_value``, ``fen_fix_exp``
     - in
     - fixed-point source of the read stage's ``CIN`` and its exponent
   * - ``fen_ldl_n``, ``fen_ldl_held``, ``fen_ldl_inverse``,
       ``fen_ldl_rel_off``, ``fen_ldl_matrix``, ``fen_ldl_rhs``,
       ``fen_ldl_fallback``
     - in
     - the solve's inputs, held from the cycle after the ``LDL``
   * - ``fen_busy``, ``fen_done``
     - out
     - a job runs, and the job ended
   * - ``fen_execute``, ``fen_op``, ``fen_dst``, ``fen_src_a``,
       ``fen_src_b``, ``fen_imm``, ``fen_wait_a``
     - out
     - the instruction at issue, whether it issues, and whether a is in flight
   * - ``fen_rd_valid``, ``fen_rd_a``
     - out
     - the read stage and its operand a
   * - ``fen_ex_valid``, ``fen_ex_op``, ``fen_ex_dst``
     - out
     - the execute stage
   * - ``fen_cout_valid``, ``fen_cout_value``, ``fen_cout_tag``
     - out
     - result of a conversion out and its destination
   * - ``fen_flag_reg``, ``fen_flag_busy``
     - out
     - program flags and their pending bits
   * - ``fen_ldl_run``, ``fen_ldl_imm``, ``fen_ldl_failed``
     - out
     - the solve runs, the immediate of its ``LDL``, its failed set
   * - ``fen_ldl_x``, ``fen_ldl_p``, ``fen_region_words``
     - out
     - the solve's results and the solve regions

Job modules
~~~~~~~~~~~

``hem_kf_engine`` and ``hem_cal_engine`` keep their ports, so ``hem_kf``,
``hem_cal`` and the free engine models of the formal harnesses see no change.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Part
     - ``hem_kf_engine``
     - ``hem_cal_engine``
   * - program
     - ``hem_kf_fetch``, entry of the job from ``hem_kf_entry``, constants
     - ``hem_cal_fetch`` from address 0, ``hem_ground_fetch`` for the ground
       jobs and ``hem_ground_step_fetch`` for the step of a ground frame,
       constants
   * - fixed-point sources
     - ``hem_kf_operands``, taken at the start
     - ``hem_cal_operands``, live inputs, with the sums, settings and
       positions of the ground jobs
   * - own operations
     - ``ACC``, ``VMOV``, ``VOUT`` with the six velocity sums of
       ``hem_kf_words``, and the holds of ``CIN`` on a sum in flight
     - ``RES``, the hand-over of a sensor's result, and the hold of ``COUT``
       on its angle word
   * - conversions out
     - velocity sums and result words (``hem_kf_words``)
     - three binary angles of the estimate, and the words of a ground job
   * - flags
     - measurement masks, failed set, TRUE, twist valid
     - input flags of every sensor, failed set, TRUE, forget, prior, apply,
       and the ground inputs (job mask, job sensor, planes, held slopes,
       counts of planes, rows of the step)
   * - solve
     - n, inverse request and held mask (five flags from operand a) of the
       ``LDL``, one region of A, b and fallback, relative pivot test on
     - n = 3, the 3 x 3 system of the region placed in the solve's upper
       triangle. The immediate of the ``LDL`` selects the step's solve (the
       inverse, no mask, relative pivot test off) or a ground solve (relative
       pivot test on, the job's mask in pass 2, the inverse when asked)
   * - extra hold
     - ``LDL`` waits for every pending program flag
     - ``RES`` waits for the angle words and every pending program flag
   * - results
     - record and current words, flags, initialized
     - ``eng_res_*`` and ``eng_gjob_*``

Cycle behaviour
~~~~~~~~~~~~~~~

The shared engine has the stages, holds and latencies of the filter and
calibration engines of release 1.2, and every register of those engines
keeps its next-state function, so every job takes the same cycles and gives
the same bits. The parameters ``FLAG_XOR``, ``FLAG_DST_W``, ``EQ_BITWISE``
and ``ZERO_SIGN_CLEAR`` keep the two engines' differences in encodings that
their programs do not use and in operands that are not values of the float
format (a zero with its sign or exponent set), so that the shared engine and
the engines of release 1.2 agree in every state.

Refiner
-------

The refiner improves the winner of each fitted sensor by weighted least squares
over its inliers. It runs three passes over the REFINING half, scanning one row
of 16 entries per cycle through the refine scan port. Pass 1 weights every inlier by its
SNR weight. Passes 2 and 3 also apply a Huber weight. Each pass judges the entries
against the estimate of the pass before (the winner for pass 1), accumulates the
normal equations of the correction to that estimate, and solves them with
``hem_ldl``. The result of pass 3 is the refined sensor velocity.

Which sensors are refined
~~~~~~~~~~~~~~~~~~~~~~~~~

A sensor is refined when it is not missing and is not low-consensus after the
fit (so it has a winner). Any other sensor is passed through without a scan. Its
refiner outputs are zero and it is not usable for fusion.

The states are vx and vy (m = 2) when the sensor's effective mode is 2-D, and vx,
vy and vz (m = 3) in 3-D. In 2-D the velocity's vz is 0. The fallback of a state
is its component of vp when ``PRIOR_VALID`` is set (vp has vz = 0), else its
component of the winner for vx and vy and 0 for vz. A held horizontal state
without a prior therefore keeps the value that the fit found, and the labels of
a sector that leaves it unmeasured stay consistent with the data. A held vz
stays at 0, because the vz of a minimal set is its least determined component,
while the car's own vertical velocity is close to 0.

Accumulation
~~~~~~~~~~~~

Pass p (1 to 3) starts from the estimate v\ :sup:`p-1` (v\ :sup:`0` is the
winner) and a held set H\ :sub:`p` (empty for pass 1). Every entry i below
``COUNT`` that is accepted is judged with the residual and wrap of
"Residual and wrap" against v\ :sup:`p-1`. It is an inlier of the pass when
``|r_w| <= 4 T`` and, when ``UNFOLD`` is set, its unfolding index k is in range.
For an inlier with weight w, direction u, a = ``|r_w|`` and the fine residual
r\ :sub:`fw` of the same entry:

* h = 256 in pass 1. In passes 2 and 3, h = HW[j] with
  j = ``min(63, floor(a * KH / 2^22))`` and KH = ``floor(2^24 / max(1, HUBER))``.
  j counts a in sixteenths of the knee 4 ``HUBER``.
* q = w h (at most 65,280).
* For every pair of states j <= l: N\ :sub:`jl` += q ``mul17(u_j, u_l)``.
* For every state j: g\ :sub:`j` += q ``rnd(u_j * r_fw, 14)``, in
  2\ :sup:`-16` m/s per unit of q. The product u\ :sub:`j` r\ :sub:`fw` has an
  18-bit and a 19-bit factor, so it takes two 18x18 parts, split at bit 17 of
  r\ :sub:`fw`. The rounded term has 22 bits, so its product with q takes two
  18x18 parts too.
* S += ``rnd(q * a^2, 12)``.
* n += 1.

HW[j] is 256 for j <= 16 and ``floor((8192 + j) / (2 j))``, the rounded
4096 / j, for j from 17 to 63. It is the Huber weight ``min(1, 4 HUBER / a)``
in 1/256, which stays at its value for four knees when a is larger. The table
is generated into ``rtl/include/hem_huber_table.vh``.

The sums are exact. N\ :sub:`jl` fits in a 48-bit signed accumulator,
g\ :sub:`j` in a 50-bit signed accumulator and S in a 48-bit unsigned
accumulator for every legal setting. The order of the entries does not matter.
The right-hand term keeps 2\ :sup:`-16` m/s because its rounding enters g
unscaled by the direction, and it takes the fine residual for the same reason.
With r\ :sub:`w` and the term rounded to 2\ :sup:`-14` m/s, three radars
3.5 m ahead of the vehicle origin with a small elevation spread carried these
roundings into up to 4.3 mm/s of fused vz (``make accuracy``). The inlier
test, the Huber index and S keep r\ :sub:`w`, the residual that the scorer and
the labeler judge by.

Solve
~~~~~

After the scan of pass p:

* Nf\ :sub:`jl` = ``fl(N_jl, -17)``, the normal matrix in units of weight.
* b\ :sub:`j` = ``fl(-floor(g_j / 4), -14)``, so the solve takes the sum cut
  to 2\ :sup:`-14` m/s. The solution of Nf x = b is the correction to
  v\ :sup:`p-1` in m/s.
* the fallback of the correction is f\ :sub:`j` = ``fl(fb_j - v_j^(p-1), -11)``
  with fb\ :sub:`j` the state's fallback.
* the floor is TF = ``fl(N_00 + N_11 + N_22, -27)``, the trace of Nf times
  2\ :sup:`-10`, with N\ :sub:`22` only in 3-D. The sum is exact.
* ``hem_ldl`` solves with n = m, the input mask H\ :sub:`p`, this fallback and
  this floor, and reports x and the failed set F\ :sub:`p`.

The floor holds a velocity direction that carries less than 2\ :sup:`-10` of
the information of the whole solve, even where it is uncorrelated with the
states before it. A sector of about +-3 degrees about the x axis gives the vy
pivot about that share, so vy is held at its fallback and carries no
information to fusion, where the relative test alone would solve vy on a
lever of a few hundredths. The same holds for vx of a sector about the y
axis. Wider sectors leave every pivot far above the floor.

The new estimate is v\ :sub:`j`\ :sup:`p` = ``sat(v_j^(p-1) + tofix(x_j, -11, 21), 20)``
for an active state and fb\ :sub:`j` for a held one. The held set of the next pass
is H\ :sub:`p` + F\ :sub:`p`, so a state that failed once stays at its fallback.
A pivot failure in any pass sets ``DEGENERATE``.

Outputs
~~~~~~~

After pass 3, with n, S and Nf from pass 3, v = v\ :sup:`3` and the held set
H\ :sub:`3` + F\ :sub:`3`:

* The sensor is low-consensus when n < ``MIN_INLIERS``. It is usable for fusion
  when it was refined and is not low-consensus.
* The residual variance is V = ``min(2^32 - 1, max(1, NOISE_VAR, Q))`` with
  Q = ``floor(S / (n - m))`` when n > m and Q = 0 otherwise. V is in
  (1/512 m/s)\ :sup:`2` for a detection of SNR weight 1 with Huber weight 1. An
  exact fit through m detections therefore gets the floor, never an infinite
  information. The floor of 1 applies when ``NOISE_VAR`` is 0, because a zero
  variance would saturate the information and zero the twist.
* sv = ``fl(V, -10)`` is the variance per unit of q.
* The information matrix, with r = ``recip(sv)``, A the states active in
  pass 3 (in neither H\ :sub:`3` nor F\ :sub:`3`) and G the held states of
  pass 3 other than vz:

  * I\ :sub:`jl` = ``mul(Nf_jl, r)`` for j and l in A, and for j in G and l in
    A,
  * I\ :sub:`hk` = ``mul(Q_hk, r)`` for h and k in G, where
    Q\ :sub:`hk` = sum over j in A of ``mul(Nf_hj, T_jk)`` and
    T\ :sub:`jk` = sum over l in A of ``mul(P_jl, Nf_lk)``, each sum in
    ascending state order starting from its first term, P the inverse of
    pass 3 with P\ :sub:`jl` = P\ :sub:`lj`, and Q\ :sub:`hk` = 0 when A is
    empty,
  * zero in the row and column of a held vz, and of vz in 2-D.

  It is kept as its upper triangle in the order xx, xy, xz, yy, yz, zz. A held
  horizontal state keeps the information of the combinations that the active
  states measure (Nf projected onto them), so a narrow sector about 45 degrees
  whose vy is held hands fusion the information of its boresight direction
  alone, which does not depend on the held value. Zeroing the held row would
  instead hand over vx solved as if the held vy were exact. A held vz keeps
  zero information, so the vertical-information rule of fusion still holds vz
  and pitch rate in a flat frame.
* The information vector is iv\ :sub:`j` = sum over l of ``mul(I_jl, y_l)``, l
  from x to z, with I\ :sub:`jl` = I\ :sub:`lj`. y\ :sub:`l` is the unrounded
  result of pass 3, ``add(fl(v_l^(2), -11), x_l)`` with v\ :sup:`2` the estimate
  that pass 3 starts from and x the correction of pass 3, for a state that is
  active in pass 3 (in neither H\ :sub:`3` nor F\ :sub:`3`), and
  ``fl(v_l, -11)`` otherwise. Rounding the velocity to 2\ :sup:`-11` m/s first
  would cost up to 0.01 deg/s of yaw rate on a short lever arm.
* The covariance is C\ :sub:`jl` = ``mul(P_jl, sv)`` with P the inverse from
  ``hem_ldl`` (requested in pass 3), zero in held rows and columns. Its read-out
  words are ``tofix(C_jl, -24, 32)``.

A sensor that is not refined has v = 0, n = 0, V = 0, and zero information and
covariance.

Fusion
------

Fusion combines the refined sensors into the vehicle twist by a joint weighted
least-squares solve. Because every sensor hands over its full information, the
result is the same as one solve over all inliers of all sensors. Fusion runs
once per frame, after the refiner's result of the last configured sensor, with
one multiplier, one adder, one reciprocal, the two format converters and one
``hem_ldl`` shared by all of its steps.

Twist and lever arms
~~~~~~~~~~~~~~~~~~~~

The twist has five states in this order: vx, vy, vz (m/s), yaw rate and pitch
rate (deg/s). Yaw rate turns about z (counter-clockwise seen from above) and
pitch rate about y. In 2-D mode vz and pitch rate are held at 0 from the outset.
The velocity of sensor s is J\ :sub:`s` times the twist, with X, Y and Z its
mount position (``fl(MOUNT_X, -10)`` and so on) and D = DEG2RAD:

.. list-table::
   :header-rows: 1

   * - Row
     - vx
     - vy
     - vz
     - yaw rate
     - pitch rate
   * - sensor vx
     - ONE
     - 0
     - 0
     - ``neg(mul(Y, D))``
     - ``mul(Z, D)``
   * - sensor vy
     - 0
     - ONE
     - 0
     - ``mul(X, D)``
     - 0
   * - sensor vz
     - 0
     - 0
     - ONE
     - 0
     - ``neg(mul(X, D))``

Accumulation
~~~~~~~~~~~~

For each usable sensor s, with its information matrix I (3 x 3, symmetric) and
vector iv from the refiner:

* T\ :sub:`iq` = sum over j of ``mul(I_ij, J_jq)``, j from 0 to 2,
* C\ :sub:`s,pq` = sum over i of ``mul(J_ip, T_iq)`` for p <= q, i from 0 to 2,
* e\ :sub:`s,p` = sum over i of ``mul(J_ip, iv_i)``.

The usable sensors of the frame form two groups. A sensor is in the keep
group when its ``PRIOR_REJECTED`` flag is clear, which holds for every sensor
when ``PRIOR_VALID`` is clear, and in the reject group otherwise. With R the
number of usable sensors in the reject group and K the number of usable sensors
that confirm the prior (see Best hypotheses), the twist is solved from the
reject group when R > 2 K, else from the keep group. These are the sensors of
the twist. The fused information is A = sum over the sensors of the twist of
C\ :sub:`s` and b = sum of e\ :sub:`s`, in ascending sensor order.
C\ :sub:`s` and e\ :sub:`s` are formed when the sensor's refinement ends, so
that only the last sensor's terms, the solves and the monitor follow the last
refinement. Missing, low-consensus and unrefined sensors add nothing. A sensor
fitted in 2-D has a zero vz row and column, so it adds no vertical
information.

A sensor that confirms the prior counts twice, because its own best consensus
agrees with the prior independently of the envelope, while a radar that
rejects it may be filled by a mover. A truck alongside that fills one radar's
view, or two trucks that fill the four corner radars of a six-radar layout, is
therefore left out while the front and rear radars confirm the prior, and a
wrong prior that most radars reject is still overruled. A radar that keeps a
wrong prior because a vehicle holds part of its view at the car's own speed
does not confirm it when its static world is the better consensus, so it
cannot outvote the others, and it is left out with the keep group. Because one
group is always left out whole, fusion can keep one sum per group and take one
of them, and the result equals the ascending sum over the sensors of the twist.
The monitor and the calibration references take every usable sensor, whichever
group it is in.

The usable sensors of the group that does not give the twist are left out by
the vote. They form the set O, which is empty when ``PRIOR_VALID`` is clear. A
sensor of O keeps its own winner, refined velocity, flags and read-outs, and
its labels and ground candidates are formed again after the twist solve (see
Relabel set). A truck that wins one
radar's fit while the other radars confirm the prior is therefore labeled
moving on that radar, and so is a vehicle at the car's own speed on a radar
that keeps a wrong prior which the other radars reject. With a single usable
sensor, or when no sensor confirms the prior, a mover that fills the view of
the reject group still gives the twist and the labels of those sensors,
because no rule can then tell a mover from a wrong prior.

Solve
~~~~~

The fallback twist ft is (``fl(PRIOR_SPEED, -10)``, 0, 0,
``fl(PRIOR_YAW, -10)``, 0) when ``PRIOR_VALID`` is set, else zero. The input
mask holds vz and pitch rate in 2-D mode. In 3-D mode it holds them when none of
the sensors of the twist has vertical information (a nonzero zz entry of its
information matrix). Without that rule, mount heights that differ between
sensors would let pitch rate pass its pivot on the vx rows alone and give a
noisy pitch rate in a tunnel frame. ``hem_ldl`` solves A x = b with n = 5, this
fallback, this input mask and the inverse requested. A failed pivot leaves its
state at the fallback. With no usable sensor every pivot fails and the twist is
the fallback twist.

Without a prior the yaw rate falls back to 0, which no measurement supports,
while a zero vy, vz or pitch rate is the car's usual motion at the vehicle
origin. A state that the sensors measure only together with a held rate
would then take the whole combination: two narrow sectors in a curve measure
vy plus a lever arm times the yaw rate, and vy would carry the lever-arm
velocity of the curve, as vz carries that of a pitch rate when one sensor
alone gives vertical information. When ``PRIOR_VALID`` is clear, fusion
therefore finds the states that depend on a failed rate. For each rate k of
the yaw rate (state 3) and the pitch rate (state 4) that is in the failed set
F of the twist solve, in that order, with P the inverse of the solve and a
the list of active states (in neither H0 nor F) in ascending order:

.. code-block:: text

   c = mul(A[k][k], (0, 2^29, -33))           # 2^-4 of the rate's information
   for each i in a:
       z = (0, 0, 0)
       for each j in a:
           z = add(z, mul(P[i][j], A[j][k]))
       if A[k][k] > 0 and mul(mul(z, z), A[i][i]) > c:
           if i is vy, vz or pitch rate:  C = C + {i}
           else:                          E = E + {i}

P[i][j] with i > j means P[j][i], and A[j][k] with j > k means A[k][j]. The
value z is the change of state i per unit change of the held rate, with its
sign reversed, and the test compares the share of the rate's information
that state i takes with 2\ :sup:`-4`. A state of C takes its fallback (zero)
and zero covariance rows and columns. Every other state keeps its value and
covariance from the twist solve, which the test has just found independent of
the held rates, so no second solve is needed. vx and the yaw rate are never
held this way, because their zero fallback would be further from the truth
than the combination: a state of E keeps its solved value, and
``TWIST_STATUS`` bit 21 reports that E is not empty. With a prior the yaw
rate holds ``PRIOR_YAW``, an odometry value, and the other states are solved
against it. The monitor needs no such rule: a pair solve predicts a sensor
only when vx, vy and the yaw rate pass their pivots, the vertical bit of a
reference needs vz and the pitch rate solved, and the few hundredths of a
metre per second that a failed pitch rate can leave in vx through the mount
height turn a prediction by far less than ``MONITOR_THR``. The refiner keeps
its own rule: its held vz has the car's vertical velocity of about 0 as
fallback. The twist filter receives A, b, H0 and F of the twist solve, whose
rows measure the combinations themselves.

Relabel set
~~~~~~~~~~~

Fusion decides which sensors are labeled a second time (see Relabel passes)
once it has the result of sensor ``SENSOR_COUNT`` - 1, and against which
velocity after the twist solve. The relabel set S holds:

* every sensor of O,
* when at least one sensor entered the twist, and the twist comes from the
  keep group or at least one usable sensor confirms the prior (K > 0), every
  sensor below ``SENSOR_COUNT`` that is not usable and whose fit scored at
  least one hypothesis, with ``PRIOR_VALID`` set and its ``PRIOR_REJECTED``
  clear. Such a sensor was labeled against vp in its first pass (see Labeling
  velocity). These sensors form the set L. A twist from the reject group that
  no sensor confirms may be a mover's, so L is then empty and these sensors
  keep their first labels.

A low-consensus radar, such as one that a truck fills while the prior is a
little off, is then judged against the twist that the other radars give
rather than against the odometry. S depends only on the results of the fits
and refinements (usable, ``PRIOR_REJECTED``, the confirmation of the prior
and whether a hypothesis was scored) and on the vote, and is empty when
``PRIOR_VALID`` is clear.

For a sensor s of S, p is the velocity that the twist predicts for it,
p\ :sub:`r` = sum over q of ``mul(J_rq, x_q)`` for the rows r = 0 (vx), 1
(vy) and, in 3-D mode, 2 (vz) of J\ :sub:`s`, with x the twist including its
fallback values, and p\ :sub:`2` = 0 in 2-D mode. w is the sensor's own
velocity: its ``ref_vel`` when s is usable, else the overall best hypothesis
of its fit (``hyp_ref_best_vel``), each component read as ``fl(w_r, -11)``.
With t = ``fl(T, -9)`` (``INLIER_THR`` in m/s), fusion forms

.. code-block:: text

   d = add(mul(w0, p0), mul(w1, p1))
   c = sub(mul(p0, w1), mul(p1, w0))
   a = add(mul(w0, w0), mul(w1, w1))
   b = add(mul(p0, p0), mul(p1, p1))
   e = sub(a, b)
   turned = d > 0
            and mul(c, c) <= mul(mul(a, b), (0, 2^29, -34))
            and mul(e, e) <= mul(mul(t, t), add(a, b))

The view of s is turned when its own horizontal velocity is the predicted one
turned by at most about 10 degrees (the squared sine of the angle at most
2\ :sup:`-5`) and the two magnitudes differ by at most about t / 1.4 (the
bound lies between t / 1.4 and t, and is t / 1.4 for nearly equal
magnitudes). A mount whose
yaw is a few degrees off turns the sensor's whole view and its own fit with
it, so its own velocity judges its returns correctly, while the prediction for
the configured mount is off by about the speed times the yaw error. A vehicle
alongside, or one at the car's own speed, gives a velocity whose magnitude
differs from the prediction by about the vehicle's speed, so it is not taken
for a turn. A mover that crosses the heading at about the speed times the
angle, and fills the view, gives the same velocity as a turned mount and is
taken for one: no rule of a single frame tells the two apart, and the
monitor's average, which could, takes many frames to form after a reset or
a mount change.

A sensor of S is labeled again against w when its view is turned, else
against p. For a usable sensor w is its refined velocity, the labeling
velocity of its first pass, so a sensor of O whose view is turned gets the
labels and ground results of its first pass again. Its list is still read a
second time, because S is known before the twist.

The relabel velocity of a sensor of S is the bundle of ``tofix(v_r, -11,
20)`` for r = 0 to 2 of the velocity v it is labeled against, with vz = 0 in
2-D mode. When v is w, the bundle is the one fusion received. Fusion pulses
``fus_vote_valid`` with S once it has taken the result of sensor
``SENSOR_COUNT`` - 1, before the twist solve, so that the second reads start
beside the solve, and ``fus_relabel_valid`` with the relabel velocities after
the twist solve and the dependence test, before the monitor starts, in every
frame. ``TWIST_STATUS`` bits 7:2 hold O, so that the vote's outcome is read
directly, and bits 29:24 hold S.

The ego record takes ``VX`` = ``tofix(x_0, -10, 32)``, ``VY``, ``VZ``,
``YAW_RATE`` and ``PITCH_RATE`` the same way, and the covariance word of (i, j)
= ``tofix(P_ij, -24, 32)``. ``TWIST_VALID`` is set when at least one sensor entered
the twist, and ``TWIST_STATUS`` bits 14:12 count the sensors of the twist. The
states whose pivot failed, the states of C, and in 3-D mode vz and pitch rate
when they were held for lack of vertical information, show in
``TWIST_STATUS`` bits 20:16 and set the frame's ``DEGENERATE`` flag.
``TWIST_STATUS`` bit 21 is set when E is not empty.

Mount-yaw monitor
~~~~~~~~~~~~~~~~~

A misaligned mount turns a sensor's fitted velocity by its yaw error. A twist
that includes the sensor absorbs part of that turn, and a twist solved from
several sensors carries part of every one of their errors into the velocity
it predicts for another sensor. That share depends on the layout, and it can
exceed the misalignment itself where the other sensors predict a sensor by
extrapolating along the car. The monitor therefore compares each usable
sensor with a twist from which the sensor itself, one suspect and the sensors
already flagged are left out, and it chooses as the suspect the sensor whose
removal leaves every other sensor's average smallest. Every average Y\
:sub:`s` is written once per frame, and every step below reads the averages
and read-outs as they stood at the start of the monitor.

Sets. U is the set of usable sensors of the frame. F is the set of sensors in U
whose read-out ``sat(rnd(Y_s, 16), 16)`` has a magnitude above ``MONITOR_THR``
at the start of the monitor (the test of ``MOUNT_MISALIGNED``). When
``PRIOR_VALID`` is clear and U holds fewer than four sensors, the monitor
leaves every average unchanged and makes no solve, because three sensors
without a prior cannot tell which of them is misaligned.

Prediction from a set of sensors. For a set S of usable sensors, A\ :sub:`S`
= sum of C\ :sub:`t` and b\ :sub:`S` = sum of e\ :sub:`t` over t in S,
ascending. ``hem_ldl`` solves A\ :sub:`S` x = b\ :sub:`S` with the fallback
twist ft, without the inverse, and with the input mask formed as for the twist
from the sensors in S. The solution x\ :sub:`S` predicts a sensor when none of
vx, vy and yaw rate failed its pivot. A vz or pitch rate whose pivot failed
keeps its fallback value and does not stop the prediction. With S empty every
pivot fails.

Error of a sensor s against a twist t:

1. The predicted velocity is p\ :sub:`x` = sum over q of ``mul(J_xq, t_q)`` and
   p\ :sub:`y` likewise, and the measured one is m\ :sub:`x` =
   ``fl(vx_s, -11)`` and m\ :sub:`y` from the refined velocity.
2. An error exists only when ``add(mul(px, px), mul(py, py))`` >
   ``mul(ms, ms)`` with ms = ``fl(MIN_SPEED, -9)``, and
   dot = ``add(mul(px, mx), mul(py, my))`` > 0.
3. cross = ``sub(mul(px, my), mul(py, mx))`` and the error is
   e = ``tofix(mul(mul(cross, recip(dot)), BAM), 0, 16)``, a binary angle,
   positive when the measured velocity is turned counter-clockwise from the
   prediction. A sensor mounted counter-clockwise of its ``MOUNT_YAW`` sees the
   world turned clockwise, so e is ``MOUNT_YAW`` minus the actual yaw. It uses
   the tangent of the angle, which differs from the angle by 0.01 % at
   1 degree.
4. The stepped average of Y with error e is
   Y + ``floor((e * 2^16 - Y) / 2^k)`` with k = ``ALPHA_SHIFT``. Y\ :sub:`s` is
   32 bits, signed, in 2\ :sup:`-16` binary-angle units.

Candidate average. For sensors s and c of U (c may be s), the prediction of s
with c left out is the first of these that exists:

1. x\ :sub:`S` with S = U minus s, c and the sensors of F, when it predicts s,
2. ft, when ``PRIOR_VALID`` is set.

The candidate average A(c, s) is the stepped Y\ :sub:`s` when that prediction
exists and gives an error, and Y\ :sub:`s` otherwise. The set S of A(c, s) is
the same as that of A(s, c), so an implementation may solve it once for both.

Suspect. The score of a sensor c of U is the largest magnitude of A(c, s)
over the sensors s of U other than c, and 0 when there is none. A magnitude
is the absolute value of the 32-bit signed average formed as a 32-bit
unsigned number, so that -2\ :sup:`31` counts as 2\ :sup:`31`. The suspect w
is the sensor of U with the smallest score, the lowest sensor number on a tie.

Update. Y\ :sub:`s` becomes A(w, s) for every sensor s of U other than w, and
Y\ :sub:`w` becomes A(w, w). The averages of sensors outside U are held.

With one misaligned sensor and all sensors of a four- or six-radar layout
usable, leaving it out removes its error from every other prediction, so it
gives the smallest score from the first frame on, and no other read-out
carries its error. A second misaligned sensor stays in the correct sensors'
predictions, and their read-outs carry a share of its error, until its own
read-out exceeds ``MONITOR_THR``. From then on both misaligned sensors are in
F or are the suspect, so they are left out of every correct sensor's
prediction and each is compared with a twist free of both errors. The prior stands in
whenever the chosen sensors leave vx, vy or yaw rate open, and it assumes no
lateral velocity at the vehicle origin, so a read-out formed against it
carries the angle of any lateral velocity that remains there. A monitor with
up to six usable sensors makes at most 15 pair solves and one solve for the
suspect.

The prediction used for the update of Y\ :sub:`s` is also the calibration
reference of s (see Mount autocalibration).

After the monitor step, ``R_YAW_ERR`` of sensor s reads ``sat(rnd(Y_s, 16), 16)``
and ``MOUNT_MISALIGNED`` is set in the frame's flags of every configured sensor
whose read-out has a magnitude above ``MONITOR_THR``.

Y\ :sub:`s` is cleared by reset and by an accepted START that changes the active
``MOUNT_YAW`` of sensor s, because the average no longer describes the new mount.
When ``CAL_EN`` is set in the new active copy, a START that changes
``MOUNT_PITCH`` or ``MOUNT_ROLL`` of sensor s or has its ``CAL_CLEAR`` bit set
clears it too. Nothing else clears it. The average persists over frames in which the sensor is
not usable.

``hem_fusion`` solves each pair of usable sensors once, the lower sensor
number first, and predicts both sensors of the pair from that solution, so six
usable sensors take 15 pair solves and one for the suspect. The sum of the next
pair is formed in the second bank while the current pair is solved. The pair
order, the flagged and member masks and the suspect's own set are kept in
``hem_fusion_pairs``, which the frame sequencer ``hem_fusion_seq`` steps. The error
of every candidate is kept until the suspect is known, and with it the
calibration reference that its solve gave (p with the vz row, the kind and the
vertical bit), so the references of A(w, s) are handed over without solving
again. ``hem_fusion_ref`` keeps them, and each sensor's hand-over register
takes the reference without the suspect in the cycle that writes its average.
The vz row costs one multiply and one add in the program of each candidate.
Each candidate average
passes a pipeline of five stages (difference, shift, sum, magnitude, score),
and the shift has its own stage because the variable shift and the add do not
fit in one cycle. After the last pair the scores are scanned in ascending
sensor order, one sensor a cycle. The suspect's own set is then summed and
solved, and the averages are written one sensor a cycle from the kept errors.
With six usable sensors in 3-D, fusion ends at most 13,755 cycles after the
last refiner result (``make test``, ``fusion_seed1`` and ``fusion_seed2``,
with five sensors left out by the vote). ``fus_vote_valid`` comes 3 cycles
after the last refiner result. The dependence test takes 76 cycles per failed
rate, and the relabel velocities follow it at 93 cycles per sensor of S, so
that ``fus_relabel_valid`` comes at most 1,659 cycles after the last refiner
result in the same tests.

Ground plane
------------

``hem_ground`` fits a plane to the road returns of every sensor with a ground
fit, in two passes over its half, and hands the sums of each pass to the float
engine of ``hem_cal`` as a job. After the last configured sensor, a fused job
on the same engine combines the planes. The integer state (seeds, height
averages, running means, counters) is kept in ``hem_ground``, and the float
results of the jobs in the engine's register file. Every arithmetic step of a
job is one of the operations of "Floating-point arithmetic" or the LDL solve,
in exactly the order given. A sum over sensors is formed from zero in
ascending sensor order.

Activity
~~~~~~~~

A frame is a ground frame when its active copy has ``GND_EN`` and ``FIT3D``
set. In a ground frame, sensor s has a ground fit (``RUN``) when it is below
``SENSOR_COUNT``, not missing, fitted in 3-D (see Effective mode) and has a
labeling velocity. Its half then goes from REFINING to GROUND after its
refinement and to LABELING after its pass-2 job. A half of any other sensor
goes from REFINING to LABELING. The ground unit takes the sensors in
order, one at a time, so at most one half is in GROUND.

Settings enter as integers: A1, F1 (``GND_GATE1`` angle and floor), A2, F2
(``GND_GATE2``), AB, FB (``GND_BAND``), HK = ``GND_HUBER``, NMIN =
``GND_MIN_COUNT``, AS, FS (``GND_STRAY``), and the window LO =
``GND_RANGE_MIN``, HI = ``GND_RANGE_MAX``. The slope of an angle field A is
``slope(A)`` = ``rnd(A * 51472, 12)``, its angle in radians in Q1.17
(51,472 is ``round(pi * 2^14)``).

Lanes
~~~~~

A pass scans the rows of the half below ``COUNT`` through the ground scan
port and judges four entries a cycle, so a row is held for four cycles. A pass
has a reference plane (hr, ar, br), with hr signed in 2\ :sup:`-7` m and ar,
br signed Q1.17, all 18 bits, and a gate (A, F). For entry i with direction
u, weight w, range ρ (``RANGE``, 2\ :sup:`-7` m):

* dx = ``rnd(rho * ux, 17)``, dy = ``rnd(rho * uy, 17)`` and
  dz = ``rnd(rho * uz, 17)``, signed, 2\ :sup:`-7` m,
* e = dz - hr - ``rnd(ar * dx + br * dy, 17)``, the height residual, with the
  two products summed exactly before the rounding,
* tol = ``max(F, rnd(slope(A) * rho, 17))``.

The entry is a candidate when it is accepted, i < ``COUNT``, the residual and
wrap of "Residual and wrap" against the labeling velocity give k in range and
``|r_w| <= 4 T``, LO <= ρ <= HI, and ``|e| <= tol``. A candidate takes

* j = ``min(63, floor(|e| * KG / 2^20))`` with KG = ``floor(2^24 / max(1, HK))``,
  so j counts ``|e|`` in sixteenths of the knee,
* q = ``floor((w * HW[j] + 255) / 256)``, from 1 to 255, with HW the Huber
  table of the refiner (``rtl/include/hem_huber_table.vh``),

and adds to the eleven sums of the pass: n += 1, S0 += q, Sx += q dx,
Sy += q dy, Sz += q dz, Sxx += q dx dx, Sxy += q dx dy, Syy += q dy dy,
Sxz += q dx dz, Syz += q dy dz and Szz += q dz dz. The sums are exact and do
not depend on the order of the entries.

Bound. HI is at most 8,192 and every cosine is below 1 in magnitude, so
``|dx|``, ``|dy|`` and ``|dz|`` are at most 8,192 = 2\ :sup:`13` inside the
window. With q <= 255 and n <= 4,096 = 2\ :sup:`12`, every product sum is at
most 255 2\ :sup:`38` < 2\ :sup:`46` in magnitude, so the ten sums S0 to Szz
fit 48-bit signed accumulators with two bits to spare, and n fits 13 bits.
Outside the window dx, dy and dz are not used. A window above 64 m (a
``GND_RANGE_MAX`` above 8,192) is refused at START, because at 512 m and with
the same weights Σ q dx dx would reach 2\ :sup:`52`.

Pass references. The nominal plane of sensor s is (hn, 0, 0) with
hn = ``rnd(GROUND_Z - MOUNT_Z_s, 3)``. Pass 1 uses the sensor's seed
(hs, as, bs), as it stood at the start of the frame, when it has one and ``|as| <= slope(AS)``,
``|bs| <= slope(AS)`` and ``|hs - hn| <= FS``, with the gate (A1, F1).
Otherwise it uses the nominal plane and sets ``SEED_NOMINAL``. Pass 2 uses
the fixed-point plane of pass 1 with the gate (A2, F2).

Pass jobs
~~~~~~~~~

After the scan of pass p the unit starts the job of the pass with its sums.
When n < NMIN the pass gives no plane and the job does nothing else. After a
pass 1 without a plane, pass 2 is not scanned, and the final plane is not
valid. Otherwise:

1. Convert the sums: A00 = ``fl(S0, 0)``, A01 = ``fl(Sx, -7)``,
   A02 = ``fl(Sy, -7)``, A11 = ``fl(Sxx, -14)``, A12 = ``fl(Sxy, -14)``,
   A22 = ``fl(Syy, -14)``, c0 = ``fl(Sz, -7)``, c1 = ``fl(Sxz, -14)``,
   c2 = ``fl(Syz, -14)`` and zz = ``fl(Szz, -14)``. The plane is then in
   metres.
2. Solve with ``hem_ldl``: n = 3, states 0 h, 1 a, 2 b, the upper triangle A,
   right-hand side c, fallback 0, relative test on, input mask H0 (empty for
   pass 1, the held slopes of pass 1 for pass 2), and the inverse requested in
   pass 2 only. The plane is θ = x, and the held slopes are H = H0 + F. The
   pivot of h never fails, because its pivot is A00 > 0.
3. The fixed-point plane is hq = ``tofix(theta_0, -7, 18)``,
   aq = ``tofix(theta_1, -17, 18)`` and bq = ``tofix(theta_2, -17, 18)``.

Pass 2 then forms the final plane's outputs. Active states are h and the
slopes not in H.

.. code-block:: text

   # weighted residual sum at the solution
   R = zz
   for each active j, ascending: R = sub(R, mul(theta[j], c[j]))

   # variance per unit weight, floored
   nv = fl(max(1, GND_NOISE), -14)
   V = mul(R, recip(fl(n - 3, 0)))
   if not (V > nv): V = nv

   # information, zero in held rows and columns
   iv = recip(V)
   for active j <= k: I[j][k] = mul(A[j][k], iv)

   # slope information with h eliminated
   r0 = recip(I[0][0])
   ta = mul(I[0][1], r0);  tb = mul(I[0][2], r0)
   Maa = sub(I[1][1], mul(ta, I[0][1]))
   Mab = sub(I[1][2], mul(ta, I[0][2]))
   Mbb = sub(I[2][2], mul(tb, I[0][2]))

   # information of the height at the radar
   om = recip(mul(P[0][0], V))

   # height error against the configured height
   eh = tofix(neg(add(theta[0], fl(MOUNT_Z - GROUND_Z, -10))), -10, 16)

I[j][k] with j > k means I[k][j], and held entries are zero, so a held slope
gives zero rows and columns of M exactly. P is the inverse from ``hem_ldl``.
The read-outs are ``G_HEIGHT`` = ``tofix(theta_0, -16, 24)``,
``G_SLOPE_X`` = ``tofix(theta_1, -24, 32)``, ``G_SLOPE_Y`` =
``tofix(theta_2, -24, 32)`` and ``G_VAR`` = ``min(2^32 - 1, tofix(V, -14, 40))``.
``HELD_X`` and ``HELD_Y`` are states 1 and 2 of H.

Seed. At the start of the fused job, for every sensor with a ground fit in
the frame, its final plane (of its relabel pass, when it had one) updates the
seed and the miss count. A valid final plane with H empty becomes the seed
(hq, aq, bq), and a valid final plane sets the sensor's miss count to 0. A final plane that is not
valid leaves the seed and adds 1 to the miss count, and when the count reaches
``max(1, SEED_HOLD)`` the seed is removed and the count set to 0. A valid
final plane with a held slope leaves the seed as it was. A sensor without a
ground fit keeps its seed and its miss count. A seed that fails the stray test
is not used but is kept, so the next valid plane without a held slope
replaces it.

Two-by-two solve
~~~~~~~~~~~~~~~~

The fused job solves 2 x 2 systems for the slopes (a, b) with
``solve2(p, r, t, ma, mb)``, where (p, r, t) is the upper triangle of a sum of
M and (ma, mb) the matching sum of M θ. It returns x, the determined axes D and
the covariance C (upper triangle). TINY is (0, 2\ :sup:`29`, -39), 2\ :sup:`-10`.

.. code-block:: text

   if p > 0 and t > 0:
       pt = mul(p, t)
       det = sub(pt, mul(r, r))
       if det > 0 and not (det < mul(pt, TINY)):
           id = recip(det)
           xa = mul(sub(mul(t, ma), mul(r, mb)), id)
           xb = mul(sub(mul(p, mb), mul(r, ma)), id)
           C = (mul(t, id), neg(mul(r, id)), mul(p, id));  D = {a, b}
           return
   if p > 0:   ip = recip(p);  x = (mul(ma, ip), 0);  C = (ip, 0, 0);  D = {a}
   elif t > 0: it = recip(t);  x = (0, mul(mb, it));  C = (0, 0, it);  D = {b}
   else:       x = (0, 0);  C = (0, 0, 0);  D = {}

This is the LDL solve of the same system with the same relative test, with a
held at 0 when its information is zero.

Fused job
~~~~~~~~~

The fused job starts once the unit has handled sensor ``SENSOR_COUNT`` - 1 of
a ground frame and, after ``fus_vote_valid``, every relabel pass of the frame
(see Relabel passes). It also runs when no plane is valid. VS is the set of sensors
with a valid final plane in the frame. For each s in VS it uses θ\ :sub:`s`,
M\ :sub:`s` = (Maa, Mab, Mbb), om\ :sub:`s` and the held slopes, and forms
m\ :sub:`s` = (``add(mul(Maa, a_s), mul(Mab, b_s))``,
``add(mul(Mab, a_s), mul(Mbb, b_s))``) with a\ :sub:`s` = θ\ :sub:`s,1` and
b\ :sub:`s` = θ\ :sub:`s,2`. For a set S, ΣM(S) and Σm(S) are the sums over S
of M and m, entry by entry. For an axis i, theta[t][a] is a\ :sub:`t`,
theta[t][b] is b\ :sub:`t`, and M[t][a][a] and M[t][b][b] are Maa and Mbb of
t. sus = ``mul(fl(GND_SUSPECT, 0), RAD)`` with RAD of the calibration step.

.. code-block:: text

   # suspects by successive removal, each plane against the others
   S = VS;  SUS = {};  kmax = floor((|VS| - 1) / 2)
   while |S| >= 3 and |SUS| < kmax:
       for t in S, ascending:
           mu, Dm, C = solve2(sum M(S - {t}), sum m(S - {t}))
           dev[t] = 0
           for axis i in (a, b) with i in Dm and M[t][i][i] > 0:
               d = |sub(theta[t][i], mu[i])|      # sign cleared
               if d > dev[t]: dev[t] = d
       w = the lowest t in S whose dev[t] is the largest
       if dev[w] > sus: SUS = SUS + {w};  S = S - {w}
       else: stop
   N = VS - SUS

   # references, suspects included
   for s in VS, ascending:
       Rs = N - {s}
       if |Rs| >= 2: ref[s], Dref[s], _ = solve2(sum M(Rs), sum m(Rs))
       else: no reference

   # road plane
   if N is not empty:
       (ar, br), Dr, Cr = solve2(sum M(N), sum m(N))
       for t in N: z0[t] = sub(add(Z[t], theta[t][0]), add(mul(ar, X[t]), mul(br, Y[t])))
       W = sum over t in N of om[t]
       z0r = mul(sum over t in N of mul(om[t], z0[t]), recip(W))
       vz = recip(W)

X, Y and Z are ``fl(MOUNT_X, -10)``, ``fl(MOUNT_Y, -10)`` and
``fl(MOUNT_Z, -10)`` of the sensor. The road words are ``ROAD_HEIGHT`` =
``tofix(z0r, -16, 24)``, ``ROAD_SLOPE_X`` = ``tofix(ar, -24, 32)``,
``ROAD_SLOPE_Y`` = ``tofix(br, -24, 32)``, ``ROAD_VAR_H`` =
``tofix(vz, -32, 32)``, and ``ROAD_VAR_X``, ``ROAD_COV_XY``, ``ROAD_VAR_Y`` =
``tofix(Cr_j, -40, 32)`` of the three entries of Cr. ``VALID`` is set when N
is not empty, and ``HELD_X`` and ``HELD_Y`` mark the axes not in Dr. With N
empty every road word is zero, and ``ROAD_STAT`` holds only its masks.

Then ``hem_ground`` finishes the job in integers:

* Frame gate. With SX and SY the road slope words, MX and MY the running
  means (32-bit signed, 2\ :sup:`-24`) and G = ``slope(GND_FRAME_GATE) * 2^7``,
  the frame passes (``GATE_PASS``) when ``VALID`` is set, neither slope is
  held, ``|SX - MX| <= G`` and ``|SY - MY| <= G``. After the test, when
  ``VALID`` is set and neither slope is held, MX becomes
  MX + ``floor((SX - MX) / 2^k)`` with k = ``ROAD_SHIFT``, and MY likewise.
  ``GND_GATED`` counts a frame that does not pass.
* Height averages. For every s in VS, the average E\ :sub:`s` (32-bit
  signed, 2\ :sup:`-26` m) becomes E + ``floor((eh * 2^16 - E) / 2^k)`` with
  k = ``HEIGHT_SHIFT``. ``G_HEIGHT_ERR`` reads ``sat(rnd(E, 16), 16)``.
* Flags. ``SUSPECT`` for SUS, ``REF`` for a sensor of VS with a reference
  whose Dref is not empty, and ``ROWS`` for a sensor of VS whose row set Rg
  below is not empty when the frame passes the gate.

The rows of sensor s of VS with a reference are Rg = {0 when b is not held and
b is in Dref, 1 when a is not held and a is in Dref}. Row 0 measures φx and
row 1 φy. The job leaves in the register file, for the calibration step,
zg\ :sub:`0` = ``sub(ref_b, b_s)``, zg\ :sub:`1` = ``sub(a_s, ref_a)`` and the
row information Wg = (Mbb, ``neg(Mab)``, Maa) in the order (0,0), (0,1),
(1,1), the slope information turned to the axes of φ.

Ground state and clears
~~~~~~~~~~~~~~~~~~~~~~~

The ground state of sensor s is its seed (a valid bit and hq, aq, bq), its
miss count (4 bits) and its height average E\ :sub:`s`. The running means MX
and MY are shared by all sensors. Reset clears all of them. At ``frm_setup_start`` of an accepted START,
sensor s is cleared (no seed, miss count 0, E\ :sub:`s` = 0) when the START
changed any of its six mount registers from the previous active copy or had
bit s of ``CAL_CLEAR`` set, and every E\ :sub:`s` is cleared when the START
changed ``GROUND_Z``. The seed and the miss count of sensor s are also
cleared when the correction flag a of the calibration (``cal_corr_apply``)
after this ``frm_setup_start`` differs from its value after the previous one
and the correction c of s (``cal_corr``) after it is not zero, because the
seed was measured with the other mount angles. ``hem_ground`` reads both in
the cycle after ``frm_setup_start`` and keeps a for the next START. Reset
sets the kept a to 0. The clears act whatever ``GND_EN`` and ``CAL_EN`` hold.
The running means are cleared by reset only, so on a slope the frame gate refuses
the first frames after reset until the means have followed the road plane.

Sequencing and the shared engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The jobs of frame n run in this order on ``hem_cal_engine``: pass 1 and pass 2
of each sensor with a ground fit, in sensor order, then those of the relabel
passes with a ground fit, in their order, then the fused job, then the
calibration step of frame n when ``CAL_EN`` is set. A sensor's pass 2
starts after its pass-1 job ends, and its labels start after its pass-2 job
ends. The step starts in the cycle after the later of ``fus_done`` and the
end of the fused job, and ``cal_busy`` is high from the cycle after
``fus_done`` to the end of the step, so it covers the wait. The step of frame
n - 1 ends before the mount matrices of frame n start, and no ground job of
frame n can start before them, so a ground job never meets a step. A bound
checker asserts that a ground job and a step are never in the engine at the
same time and that the step of a ground frame never starts before its fused
job ends.

The ego record of a ground frame is written after the end of the fused job
and, when ``GREC_EN`` is set, after the write response of the ground record.
The ground record is handed to the DMA after the fused job and after the
write response of the frame's last label burst.

Cycles
~~~~~~

A pass takes ``COUNT`` / 4 cycles plus a pipeline drain of a few cycles, so
the two passes of a 4,096-entry list take about 2,050 cycles. The pass-1 job
(conversions, a 3 x 3 solve without the inverse, three conversions back) takes
about 400 cycles, and the pass-2 job (a solve with the inverse, the variance,
the information and the read-outs) about 700. The fused job takes under 2,000
cycles for six sensors, most of it in the leave-one-out means of the suspect
test. The ``cal_engine_ground`` and ``cal_engine_ground_budget`` tests of the
unit group measure 334 cycles for a pass-1 job, at most 718 for a pass-2 job
and at most 1,839 for a fused job of six planes. In a frame without relabel
passes only the last sensor's passes and jobs and the fused job follow the
last refinement, about 5,300 cycles with the record, and they run beside
fusion's tail of up to 13,755 cycles, so the frame latency with ground on is
within a few cycles of the latency without it, and would be at most about
130,300 cycles if none of it overlapped. The ground rows add about
70 operations per sensor to the calibration step, so a step of six sensors
with ground rows takes under 5,000 cycles. In a frame that is not a ground
frame the engine does not fetch the ground instructions of the step, as
``hem_ldl`` does not fetch the inverse when none is requested, so the step
without ground rows stays under 4,000 cycles, and the budget test measures
both cases. The lanes need about 84 multipliers: per lane dx, dy and dz, the
two slope products, the tolerance, the three of the stationary residual and
one of its wrap, the Huber index, the weight, three weighted first moments
and six second moments, the wider ones as two 18x18 parts. The ``GROUND``
test of the labeler adds six per label lane.

Mount autocalibration
---------------------

``hem_cal`` runs one step after the monitor of every frame whose active copy
has ``CAL_EN`` set. It keeps the state of every sensor in flip-flops and
updates the configured sensors in ascending order on one ``hem_fmul``, one
``hem_fadd``, one ``hem_frecip``, the two format converters and one
``hem_ldl`` with n = 3. Every arithmetic step below is one of the operations
of "Floating-point arithmetic" or the LDL solve, in exactly the order given.
A sum over an index is formed from zero in ascending order, and terms known to
be zero or products with a factor known to be ONE may be skipped.

State and settings
~~~~~~~~~~~~~~~~~~

The state of sensor s is the information Λ (upper triangle, six floats, Λ[j][k]
for j <= k, and Λ[k][j] means Λ[j][k]), the vector η (three floats), the
estimate δ̂ (three floats, radians) and the correction c (three signed 16-bit
binary angles), with axes 0 yaw, 1 pitch and 2 roll, the observed mask O and
the ``LIMIT`` flag, and the counters ``CAL_UPDATES`` and ``CAL_REJECTS``. A
clear sets all of it to zero, and so do the flag bits 7:4.

The step of a frame uses the settings of that frame's active copy: ``CAL_EN``,
``CORR_EN``, ``REC_EN``, ``FORGET`` k, ``CAL_REC_ADDR``, ``CAL_SIGMA``,
``CAL_GATE``, ``CAL_EPS``, ``CAL_VAR_THR``, ``STEP``, ``LIMIT``, ``CAL_ALAT``,
``FIT3D``, ``SENSOR_COUNT``, ``PRIOR_VALID``, ``PRIOR_SPEED``, ``PRIOR_YAW``
and ``MIN_SPEED``, and in a ground frame ``GND_SIGMA`` and ``GND_CAL_GATE``.
The frame applies corrections (a = 1) when ``CAL_EN`` and
``CORR_EN`` are both set, else a = 0. With RAD = (0, 843,314,857, -43)
(2 pi / 2\ :sup:`16`, radians per binary-angle unit) and an S16 register
value read as ``fl(M, E)``, the step first forms, once:

* wmax = ``recip(mul(sig, sig))`` with sig = ``CAL_SIGMA`` (the largest value
  when sig is zero),
* g2 = ``mul(g, g)`` with g = ``mul(fl(CAL_GATE, 0), RAD)``,
* ms2 = ``mul(ms, ms)`` with ms = ``fl(MIN_SPEED, -9)``, as the monitor,
* the prior refusal: the prior is refused when ``PRIOR_VALID`` is set and
  the magnitude of ``mul(mul(fl(PRIOR_SPEED, -10), fl(PRIOR_YAW, -10)), DEG2RAD)``
  is at least ``fl(CAL_ALAT, -10)``.

Inputs of a sensor
~~~~~~~~~~~~~~~~~~

For sensor s the step takes:

* the usable bit, the refined velocity m\ :sub:`i` = ``fl(v_i, -11)`` and the
  information matrix I (the refiner's 3 x 3, as fusion takes them, see
  Refiner),
* the reference p (three floats), its kind (none, sensors or prior) and its
  vertical bit, from fusion (see the monitor's reference below),
* from the frame's mount matrix, the first column b = (``fl(r00, -18)``,
  ``fl(r10, -18)``, ``fl(r20, -18)``) and, with (cy, sy) = ``trig(y)`` of the
  yaw y in use, cy = ``fl(cy, -18)`` and sy = ``fl(sy, -18)``,
* the correction in use u\ :sub:`j` = ``mul(fl(c_j, 0), RAD)`` when a = 1, else
  zero, where c is the correction with which the frame's mount matrices were
  computed.

Sensor s is a velocity candidate when it is below ``SENSOR_COUNT``, usable, its kind is
not none, it is not a prior reference while the prior is refused, and
``add(mul(p0, p0), mul(p1, p1))`` > ms2. The rows R of the sensor are
{0, 1, 2} when the kind is sensors, ``FIT3D`` is set, the vertical bit is set
and I[2][2] is not zero, and {0, 1} otherwise. Entries of W and H in a row
outside R are zero.

Step of a sensor
~~~~~~~~~~~~~~~~

.. code-block:: text

   # weight, capped at 1 / sigma_c^2
   dmax = I[0][0]; for j in R, j > 0: if I[j][j] > dmax: dmax = I[j][j]
   if dmax > wmax:
       q = mul(wmax, recip(dmax))
       for j <= k in R: W[j][k] = mul(I[j][k], q)
   else:
       for j <= k in R: W[j][k] = I[j][k]

   # H = [p]x G, columns yaw, pitch, roll
   H[0][0] = p1;                 H[1][0] = neg(p0);             H[2][0] = 0
   H[0][1] = neg(mul(p2, cy));   H[1][1] = neg(mul(p2, sy))
   H[2][1] = add(mul(p0, cy), mul(p1, sy))
   H[0][2] = sub(mul(p1, b2), mul(p2, b1))
   H[1][2] = sub(mul(p2, b0), mul(p0, b2))
   H[2][2] = sub(mul(p0, b1), mul(p1, b0))

   # residual with the correction in use taken back out
   for i in R:
       z[i] = sub(m[i], p[i])
       for j in 0..2: z[i] = add(z[i], mul(H[i][j], u[j]))

   # gate on the misfit against the estimate
   for i in R:
       e[i] = z[i]
       for j in 0..2: e[i] = sub(e[i], mul(H[i][j], dhat[j]))
   qe = sum over i in R of mul(e[i], e[i])
   qp = sum over i in R of mul(p[i], p[i])
   if qe > mul(g2, qp): the velocity rows are gated, R becomes empty

   # ground rows, see Ground rows below
   if neither the velocity rows nor the ground rows remain: stop here

   # forgetting, skipped for k = 0
   f = (0, 2^29, -29 - k)
   for (j, k') in (0,0) (0,1) (0,2) (1,1) (1,2) (2,2):
       L[j][k'] = sub(L[j][k'], mul(L[j][k'], f))
   for j in 0..2: eta[j] = sub(eta[j], mul(eta[j], f))

   # accumulate H^T W H and H^T W z
   for i in R, for j in 0..2: T[i][j] = sum over l in R of mul(W[i][l], H[l][j])
   for (j, k') in (0,0) (0,1) (0,2) (1,1) (1,2) (2,2):
       L[j][k'] = add(L[j][k'], sum over i in R of mul(H[i][j], T[i][k']))
   for i in R: w[i] = sum over l in R of mul(W[i][l], z[l])
   for j in 0..2: eta[j] = add(eta[j], sum over i in R of mul(H[i][j], w[i]))

   # ridge solve for the change, anchored at the correction
   A[j][k'] = L[j][k'] for j < k';  A[j][j] = add(L[j][j], eps)
   for j in 0..2:
       rhs[j] = eta[j]
       for k' in 0..2: rhs[j] = sub(rhs[j], mul(L[j][k'], dhat[k']))
       rhs[j] = add(rhs[j], mul(eps, sub(uc[j], dhat[j])))
   x, F, P = ldl(A, rhs, n = 3, H0 = {}, f = 0, inverse, relative test off)
   for j in 0..2: dhat[j] = add(dhat[j], x[j])

   # observed axes: variance from the data, and resolution
   for j in 0..2:
       s = sum over k' in 0..2 of mul(P[j][k'], P[j][k'])
       Q[j] = sub(P[j][j], mul(eps, s))
       O[j] = (j not in F) and Q[j] < vthr and mul(eps, P[j][j]) <= SIXTEENTH

W[j][k] with j > k means W[k][j], and likewise for L and P. L stands for Λ,
eps for ``fl`` of ``CAL_EPS``, vthr for ``fl`` of ``CAL_VAR_THR``,
SIXTEENTH for (0, 2\ :sup:`29`, -33) and uc[j] for ``mul(fl(c_j, 0), RAD)``
of the sensor's current c. With the relative test off, ``hem_ldl`` fails a
pivot only when d <= 0, and a failed axis keeps its estimate because its x is
the fallback 0. The anchor term makes the step's fixed point
(Λ + ε I)\ :sup:`-1` (η + ε uc), so a combination whose information is near
or below ε stays near c instead of walking to the noisy least-squares value.
Q is the diagonal of P Λ P, the variance that the data give the estimate, and
ε P[j][j] is the share of the anchor in it. Q leaves out the anchor's own
spread along unexcited combinations, so the yaw of a pitched radar, whose roll
axis has a vertical component, is still observed, and the share test keeps
out an axis that an unexcited combination holds in part.

A sensor that is not a velocity candidate starts at the ground rows. A
velocity candidate whose rows are gated counts in ``CAL_REJECTS``. A sensor
that is not updated keeps Λ, η, δ̂, c, O and ``LIMIT``. An updated sensor
counts in ``CAL_UPDATES`` and then takes the correction below. The
accumulation of H\ :sup:`T` W H and H\ :sup:`T` W z is skipped when R is
empty, which leaves every sum as given because adding zero is exact.

Ground rows
~~~~~~~~~~~

In a ground frame, sensor s is a ground candidate when it is below
``SENSOR_COUNT`` and has ``ROWS`` set by the fused job (see Ground plane). It
does not need to be usable, to move or to have a velocity reference. The step
forms, once, wgmax = ``recip(mul(sg, sg))`` with sg = ``fl`` of
``GND_SIGMA`` (the largest value when sg is zero) and gg2 = ``mul(gg, gg)``
with gg = ``mul(fl(GND_CAL_GATE, 0), RAD)``. For a ground candidate, with Rg,
zg and Wg from the fused job, and b, cy and sy as for the velocity rows:

.. code-block:: text

   # rows 0 and 1 of G, the x and y components of phi
   Hg[0][0] = 0;  Hg[0][1] = neg(sy);  Hg[0][2] = b0
   Hg[1][0] = 0;  Hg[1][1] = cy;       Hg[1][2] = b1

   # weight, capped at 1 / sigma_g^2
   dmax = the larger of Wg[i][i] over i in Rg (the first on a tie)
   if dmax > wgmax:
       q = mul(wgmax, recip(dmax))
       for i <= l in Rg: Wg[i][l] = mul(Wg[i][l], q)

   # measured rotation with the correction in use added back
   for i in Rg:
       for j in 0..2: zg[i] = add(zg[i], mul(Hg[i][j], u[j]))

   # own gate on the misfit against the estimate
   for i in Rg:
       eg[i] = zg[i]
       for j in 0..2: eg[i] = sub(eg[i], mul(Hg[i][j], dhat[j]))
   qg = sum over i in Rg of mul(eg[i], eg[i])
   if qg > gg2: the ground rows are gated

Entries of Wg in a row or column outside Rg are zero, and Wg[1][0] means
Wg[0][1]. A ground candidate whose rows are gated counts in the rejection
half of ``G_CAL`` and gets ``GND_GATED``.

The update. A sensor is updated when its velocity rows pass the gate or its
ground rows pass their gate, or both. For a sensor that is updated, the step
of "Step of a sensor" runs from the forgetting on, once, with the velocity
rows R (empty when the velocity rows were gated or the sensor is not a
velocity candidate), and the ground rows are added to the sums right after
the velocity rows:

.. code-block:: text

   for i in Rg, for j in 0..2: Tg[i][j] = sum over l in Rg of mul(Wg[i][l], Hg[l][j])
   for (j, k') in (0,0) (0,1) (0,2) (1,1) (1,2) (2,2):
       L[j][k'] = add(L[j][k'], sum over i in Rg of mul(Hg[i][j], Tg[i][k']))
   for i in Rg: wg[i] = sum over l in Rg of mul(Wg[i][l], zg[l])
   for j in 0..2: eta[j] = add(eta[j], sum over i in Rg of mul(Hg[i][j], wg[i]))

The ridge solve, the observed test and the correction then follow unchanged.
An update with ground rows counts in the update half of ``G_CAL`` and gets
``GND_UPDATED``. ``CAL_UPDATES`` counts every update, and ``CAL_REJECTS``
every velocity candidate whose velocity rows were gated. The gates of both
kinds of rows are judged against δ̂ before the update. Outside a ground frame
no sensor is a ground candidate, and every step is bit-identical to the step
without the ground unit.


Correction and read-outs
~~~~~~~~~~~~~~~~~~~~~~~~

When ``CORR_EN`` is set, every axis j with O[j] set takes, with
t = ``tofix(mul(dhat_j, BAM), 0, 16)``:

.. code-block:: text

   t' = min(max(t, -LIMIT), LIMIT)
   d = t' - c[j]                      # 17-bit signed
   d = min(max(d, -STEP), STEP)
   c[j] = c[j] + d

The ``LIMIT`` flag is then set when, for some axis j with O[j] set,
a = ``|dhat_j|`` (the value with its sign cleared) and
lim = ``mul(fl(LIMIT, 0), RAD)`` give a > lim and
``mul(sub(a, lim), sub(a, lim))`` > ``mul(SIXTEEN, Q[j])`` with
SIXTEEN = (0, 2\ :sup:`29`, -25), or when ``|c_j|`` > ``LIMIT`` for some axis
after the update. Otherwise it is cleared. The flag marks an estimate beyond
the limit by more than four standard deviations, so a noisy estimate near a
small ``LIMIT`` does not set it. With ``CORR_EN`` clear, c is unchanged and
``LIMIT`` is cleared. The read-outs ``CAL_EST`` and
``EST_*`` of the record are ``tofix(mul(dhat_j, BAM), 0, 16)`` of the current
δ̂, and ``CAL_CORR`` is c.

Flag bits 9:4 of every sensor below ``SENSOR_COUNT`` are written at every
step: ``UPDATED`` for an updated sensor, ``GATED`` for a velocity candidate
whose rows were gated, ``PRIOR_REF`` when the kind is prior and the sensor is
a velocity candidate, ``ALAT_REFUSED`` when the kind is prior and the prior
is refused, ``GND_UPDATED`` for an update with ground rows and ``GND_GATED``
for a ground candidate whose rows were gated.

Sequencing
~~~~~~~~~~

``hem_cal`` captures each sensor's ``ref_usable``, ``ref_vel`` and
``ref_info`` at its ``ref_done``. It starts the step in the cycle after
``fus_done`` of a frame with ``CAL_EN``, or in a ground frame in the cycle
after the later of ``fus_done`` and ``gnd_fused_done``, and holds ``cal_busy``
high from the cycle after ``fus_done`` to the end of the step. The step takes
under 4,000 cycles for six sensors in 3-D, and under 5,000 with ground rows. The pre-solve arithmetic of one sensor may overlap the solve of the one
before, because the order of the operations of each sensor is fixed. The
record words are copied at the end of the step, so a clear or the next step
never changes a record that waits for the DMA. The next step does not start
before the record of the one before has been handed to the DMA.

``hem_cal_state`` keeps the integer state and takes each result of the engine
through four stages. The first registers the result, clamps the target to
``LIMIT`` and forms the new flag bits other than ``LIMIT``, the second forms
the change against c, cuts it at ``STEP`` and counts the update and the
rejection of velocity rows (one result can carry both, because ground rows
update a sensor whose velocity rows were gated), the third adds the change to c, and the fourth forms the ``LIMIT`` flag from
the new c and from the engine's test of the estimate against ``LIMIT``. The
estimate, c, the flags and the counters of the sensor are all written at the
end of the fourth stage, in one cycle, so a read-out read during the step
holds either the old or the new value of every word. Each stage holds a
different sensor, so results can arrive in consecutive cycles.
The step ends once the engine is done and its last result has left the stages,
so ``cal_busy`` falls six cycles after that result at the earliest. The
sensors' refiner results are captured in ``hem_cal`` at each ``ref_done``,
while the references and the geometry are read from fusion and the DCU, which
hold them through the step.

Each clear of an accepted START acts when that START's mount matrices start
(``frm_setup_start``), which the frame controller holds while ``cal_busy`` is
high. ``hem_cal`` also takes the settings of the frame and forms a, the
correction in use and the per-sensor ``MOUNT_MISALIGNED`` bits (``LIMIT`` when
a = 1) in that cycle.

Engine
~~~~~~

The float arithmetic of the step runs as a program of ``hem_cal_engine`` on the
float program engine (see Float program engine). Its register file keeps Λ, η
and δ̂ of the six sensors in its first 72 words, which reset and a clear from
``hem_cal`` set to zero, one group of 12 words a sensor. The program is generated
by ``rtl/include/gen_cal_program.py``, whose ``--check`` option runs it beside
the calibration model in ``make model-test``. It holds the instructions of
every sensor, and conditions (candidate, three rows, capped weight, updated)
skip what a sensor does not do. A skipped instruction costs one cycle. For a
sensor with two rows the engine multiplies row 2 of W, e and p by zero, which
leaves every sum as given above because adding zero is exact.

The step of a ground frame runs a second table: the same program with the
ground rows of every sensor added, whose conditions (ground candidate, ground
rows, capped ground weight) skip what a sensor does not do. The ground jobs
run from programs of their own on the same units and register file. Both are
generated by ``rtl/include/gen_ground_program.py`` into
``rtl/include/hem_ground_program.vh``. Its ``--check`` option runs the jobs
beside the ground model and the step beside the calibration model with ground
rows in ``make model-test``, and ``make model-test`` also compares the
committed table with a fresh one. The engine starts a step at address 0
outside a ground frame and at 4,608 in a ground frame, so a step outside a
ground frame fetches exactly the instructions of the table without ground rows
and keeps its cycles and results. The fetch address has 13 bits: the step's
table from 0, the jobs from 2,560 and the step of a ground frame from 4,608.

The register file has 256 words. Besides the state and the two solve regions,
it keeps the plane of every sensor (θ, Maa, Mab, Mbb and om, seven words a
sensor from word 184) from its pass-2 job to the fused job, and the rows of
every sensor for the step (zg\ :sub:`0`, zg\ :sub:`1` and the three entries of
Wg, five words a sensor from word 226) from the fused job to the step. The
temporaries of the jobs use words 90 to 183, which the step uses for its own
temporaries, so no temporary lives from a job into a step. A pass job copies
its plane into the words of its sensor under the input flag of the job's
sensor, because the program is the same for every sensor. The fused job forms
the leave-one-out sums of a pass from the sums over the sensors below t, which
keeps the order of every sum, and one reciprocal serves the branch of solve2
that is taken (of det, of p alone or of t alone), with the same values.

The solves run one after another on the engine's ``hem_ldl`` with n = 3 and the
inverse. A sensor writes its system (the six entries of the upper triangle and
the right-hand side) to one of two solve regions of nine words, chosen by the
parity of the sensor, so the arithmetic of sensor s + 1 up to its solve runs
while the solve of sensor s is in flight. ``hem_cal_engine`` places the system
in the solve's 5 x 5 upper triangle. After each solve the program copies x, P
and the failed set before the next solve starts.

For every configured sensor, in ascending order, the engine hands ``hem_cal``
one result: whether the sensor was updated or gated, ``PRIOR_REF``,
``ALAT_REFUSED``, O, the observed axes whose estimate lies beyond ``LIMIT`` by
more than four standard deviations (the test of "Correction and read-outs"),
and ``tofix(mul(dhat_j, BAM), 0, 16)`` of the estimate after the step. O and
the limit test are zero for a sensor that was not updated. ``hem_cal`` forms c
and the ``LIMIT`` flag from them.

Every unit has a fixed latency, so the cycle count of a step depends only on
the conditions, never on the values. A step that updates all six sensors in
3-D takes 3,499 cycles from ``eng_start`` to ``eng_done``, measured by the
``cal_engine_budget`` test of ``make test``. With ground rows for the sensors
with a reference it takes 3,619 cycles, measured by the
``cal_engine_ground_budget`` test of the unit group
(``dv/run_tests.py --group unit``).

Reference of the monitor
~~~~~~~~~~~~~~~~~~~~~~~~

For every sensor s of U, the monitor's update of Y\ :sub:`s` uses the
prediction of s with the suspect w left out (A(w, s), and A(w, w) for s = w).
That prediction is the reference of s. Its kind is sensors when the first
choice (x\ :sub:`S`) predicts s, prior when the prior stands in, and none when
neither exists, when s is not in U, and when the monitor makes no solve. Its
value is p\ :sub:`r` = sum over q of ``mul(J_rq, t_q)`` for the rows r = 0
(vx), 1 (vy) and 2 (vz) of J\ :sub:`s`, where t is x\ :sub:`S` (with its
fallback values) or ft. Rows 0 and 1 are the monitor's own p\ :sub:`x` and
p\ :sub:`y`. The vertical bit is set when the kind is sensors, ``FIT3D`` is set
and neither vz nor pitch rate of x\ :sub:`S` was held or failed. A prior
reference has p\ :sub:`2` = 0, and a reference of kind none has p = 0 and the
vertical bit clear. The reference does not depend on whether the
prediction gives an error, on ``CAL_EN`` or on ``MONITOR_THR`` beyond the
choice of F.

Twist filter
------------

``hem_kf`` fuses the IMU samples with the twist of every frame. Its sequencer
(``hem_kf_seq``) judges the samples, keeps the sample ring and the measurement
queue, and starts one job at a time on ``hem_kf_engine``. The timeout count of
the measurement at the head is kept in ``hem_kf_timeout``, and the finished
record waits in ``hem_kf_rec`` for the frame's ego record and the DMA.
``hem_kf_engine`` runs the job's part of a generated program on the float
program engine (see Float program engine). Besides the engine's operations it
has three of its own for the velocity sums (``ACC``, ``VMOV`` and ``VOUT``),
which ``hem_kf_words`` keeps with the record and current words. Every
arithmetic step below is one of the operations of "Floating-point arithmetic",
the LDL solve of ``hem_ldl``, or the accumulate defined here. A sum over an
index is formed from zero in the stated order, ascending unless a list gives
another, and terms known to be zero or products with a factor known to be ONE
may be skipped.

The ring's address width is the ``RING_ADDR_W`` parameter of ``hem_kf`` and
``hem_kf_ring``. Its default of 9 gives the product's 512 samples in two RAM
banks of 256. A smaller ring, such as the four samples of a formal harness,
is held in one bank of flops, and its occupancy fills the low bits of the
ring count in ``KF_STATUS``.

State and conventions
~~~~~~~~~~~~~~~~~~~~~

The state x has ten entries in the order of ``hem_kf.vh``: vx, vy, vz (m/s),
roll and pitch (rad), the accelerometer biases bax, bay, baz (m/s\ :sup:`2`),
and the gyro biases bgp of pitch rate and bgy of yaw rate (deg/s). Gyro rates
and their biases stay in deg/s, as the twist and ``KF_R_GYRO`` use them, and
are turned into rad/s only where the kinematics need it. The covariance P is
kept as its upper triangle of 55 entries, and P[k][j] with k > j means
P[j][k], so P is symmetric by construction.

The axes are the vehicle axes (x forward, y left, z up). Roll is the angle
about x and pitch the angle about y, both by the right-hand rule, so a positive
roll lowers the right side and a positive pitch lowers the nose. The body
attitude is R = Rz(yaw) Ry(pitch) Rx(roll), and yaw is not estimated. Gravity
is (0, 0, -g) in the level frame, so in the vehicle frame it is
(g sin(pitch), -g sin(roll) cos(pitch), -g cos(roll) cos(pitch)), and a level
IMU at rest reads a specific force of (0, 0, +g). With body rates p, q, r
(rad/s) about x, y, z and v the velocity in the vehicle frame:

.. code-block:: text

   dv/dt     = f - ba + g_body(roll, pitch) - w x v,   w = (p, q, r)
   droll/dt  = p + tan(pitch) (q sin(roll) + r cos(roll))
   dpitch/dt = q cos(roll) - r sin(roll)

Each velocity of the anchor and of the current state is also kept as an exact
fixed-point sum V, a 48-bit signed integer in 2\ :sup:`-32` m/s. A velocity
changes only through

* ``acc(V, a)`` = ``sat(V + tofix(a, -32, 48), 48)``, the integer sum of V and
  the float a rounded to 2\ :sup:`-32` m/s,

and its float view v = ``fl(V, -32)`` is formed right after every change of
V. Every step reads the float view. Each increment is rounded by at most
2\ :sup:`-33` m/s, so 30 s of steps at 1 kHz without an update keep V within
4 um/s of the exact sum of the float increments, and the velocity does not
drift with the number of steps.

Constants
~~~~~~~~~

The filter uses ONE, DEG2RAD and BAM of "Floating-point arithmetic" and the
constants below. Each is the 30-bit value nearest to the exact one, and the
last column gives the exact value.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Name
     - (s, m, e)
     - Value
   * - ``GRAV``
     - (0, 658,113,141, -26)
     - 9.80665 m/s\ :sup:`2`
   * - ``BAM2RAD``
     - (0, 843,314,857, -43)
     - 2 pi / 2\ :sup:`16`, radians per binary-angle unit
   * - ``S1``, ``S2``, ``S3``
     - (1, 715,827,883, -32), (0, 572,662,306, -36), (1, 872,628,276, -42)
     - -1/6, 1/120, -1/5040
   * - ``C1``, ``C2``, ``C3``, ``C4``
     - (1, 536,870,912, -30), (0, 715,827,883, -34), (1, 763,549,742, -39),
       (0, 872,628,276, -45)
     - -1/2, 1/24, -1/720, 1/40320
   * - ``T1`` to ``T5``
     - (0, 715,827,883, -31), (0, 572,662,306, -32), (0, 927,167,543, -34),
       (0, 751,429,904, -35), (0, 609,076,908, -36)
     - 1/3, 2/15, 17/315, 62/2835, 1382/155925

The settings enter as floats: TICK = ``fl(M, E)`` of ``KF_TICK``, and GATE, QACC, QATT, QABIAS,
QGBIAS, RGYRO, RVZ, P0VEL, P0ATT, P0ABIAS and P0GBIAS are ``fl(M, E)`` of their
S16 registers.

Trigonometric functions
~~~~~~~~~~~~~~~~~~~~~~~

For an angle a (rad), with s2 = ``mul(a, a)``:

.. code-block:: text

   c = S3
   c = add(mul(c, s2), S2)
   c = add(mul(c, s2), S1)
   c = add(mul(c, s2), ONE)
   sin(a) = mul(c, a)

   c = C4
   c = add(mul(c, s2), C3)
   c = add(mul(c, s2), C2)
   c = add(mul(c, s2), C1)
   cos(a) = add(mul(c, s2), ONE)

   c = T5
   c = add(mul(c, s2), T4)
   c = add(mul(c, s2), T3)
   c = add(mul(c, s2), T2)
   c = add(mul(c, s2), T1)
   c = add(mul(c, s2), ONE)
   tan(a) = mul(c, a)

These are the Taylor polynomials through a\ :sup:`7`, a\ :sup:`8` and
a\ :sup:`11`. For \|a\| <= 0.35 rad their exact values differ from sin, cos
and tan by less than 3e-10, 1e-11 and 5e-9. The filter does not limit roll and
pitch, and beyond 0.35 rad the error grows quickly.

Sample inputs and time
~~~~~~~~~~~~~~~~~~~~~~

A sample gives fx = ``fl(FX, -10)``, fy and fz likewise (m/s\ :sup:`2`), and
gx = ``fl(GX, -8)``, gy and gz likewise (deg/s). A step over n ticks, n an
unsigned 32-bit count, lasts dt = ``mul(fl(n, 0), TICK)`` seconds.

State step
~~~~~~~~~~

A step moves a state (anchor or current) over dt with the specific force and
rates of one sample. Every named value is formed from the state before the
step, and the anchor's covariance step reuses them.

1. Body rates (rad/s) and trigonometry:

   .. code-block:: text

      p  = mul(gx, DEG2RAD)
      q  = mul(sub(gy, bgp), DEG2RAD)
      r  = mul(sub(gz, bgy), DEG2RAD)
      sr = sin(roll),  cr = cos(roll)
      sp = sin(pitch), cp = cos(pitch), tp = tan(pitch)

2. Gravity in the vehicle frame:

   .. code-block:: text

      gs = mul(GRAV, sp)
      gc = mul(GRAV, cp)
      gbx = gs
      gby = neg(mul(gc, sr))
      gbz = neg(mul(gc, cr))

3. Rotation term w x v:

   .. code-block:: text

      wx = sub(mul(q, vz), mul(r, vy))
      wy = sub(mul(r, vx), mul(p, vz))
      wz = sub(mul(p, vy), mul(q, vx))

4. Accelerations:

   .. code-block:: text

      ax = sub(add(sub(fx, bax), gbx), wx)
      ay = sub(add(sub(fy, bay), gby), wy)
      az = sub(add(sub(fz, baz), gbz), wz)

5. Attitude rates:

   .. code-block:: text

      u  = add(mul(q, sr), mul(r, cr))
      rd = add(p, mul(tp, u))
      pd = sub(mul(q, cr), mul(r, sr))

6. New state. The biases do not change.

   .. code-block:: text

      VX = acc(VX, mul(ax, dt)),  vx = fl(VX, -32)
      VY = acc(VY, mul(ay, dt)),  vy = fl(VY, -32)
      VZ = acc(VZ, mul(az, dt)),  vz = fl(VZ, -32)
      roll  = add(roll, mul(rd, dt))
      pitch = add(pitch, mul(pd, dt))

A step with n = 0 changes nothing and may be skipped. The current state makes
only this step (``CUR_STEP``).

Anchor step
~~~~~~~~~~~

The anchor makes the state step and, from the same named values, the
covariance step P = F P F\ :sup:`T` + Q dt with F = I + J dt. With
D = DEG2RAD, the nonzero entries of G = J dt are, row by row:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Entries G[i][j] (column j: value)
   * - 0 (vx)
     - 1: ``mul(r, dt)``, 2: ``mul(neg(q), dt)``, 4: ``mul(gc, dt)``,
       5: ``neg(dt)``, 8: ``mul(mul(D, vz), dt)``,
       9: ``mul(neg(mul(D, vy)), dt)``
   * - 1 (vy)
     - 0: ``mul(neg(r), dt)``, 2: ``mul(p, dt)``, 3: ``mul(gbz, dt)``,
       4: ``mul(mul(gs, sr), dt)``, 6: ``neg(dt)``,
       9: ``mul(mul(D, vx), dt)``
   * - 2 (vz)
     - 0: ``mul(q, dt)``, 1: ``mul(neg(p), dt)``, 3: ``mul(neg(gby), dt)``,
       4: ``mul(mul(gs, cr), dt)``, 7: ``neg(dt)``,
       8: ``mul(neg(mul(D, vx)), dt)``
   * - 3 (roll)
     - 3: ``mul(mul(tp, pd), dt)``,
       4: ``mul(mul(add(ONE, mul(tp, tp)), u), dt)``,
       8: ``mul(neg(mul(mul(D, tp), sr)), dt)``,
       9: ``mul(neg(mul(mul(D, tp), cr)), dt)``
   * - 4 (pitch)
     - 3: ``mul(neg(u), dt)``, 8: ``mul(neg(mul(D, cr)), dt)``,
       9: ``mul(mul(D, sr), dt)``

F[i][j] = G[i][j] off the diagonal, F[3][3] = ``add(ONE, G[3][3])``, every
other diagonal entry is ONE, and rows 5 to 9 of F are rows of the identity.
Row i of F has its nonzero entries in the columns N(i):

.. code-block:: text

   N(0) = 0 1 2 4 5 8 9      N(3) = 3 4 8 9
   N(1) = 0 1 2 3 4 6 9      N(4) = 3 4 8 9
   N(2) = 0 1 2 3 4 7 8      N(i) = i for i >= 5

The covariance step forms T = F P for the first five rows and then the upper
triangle of T F\ :sup:`T`, all from the P before the step:

.. code-block:: text

   for i = 0 to 4, for k = 0 to 9:
       T[i][k] = sum over j in N(i), ascending, of mul(F[i][j], P[j][k])
   for k = 0 to 4, for i = 0 to k:
       P'[i][k] = sum over j in N(k), ascending, of mul(T[i][j], F[k][j])
   for i = 0 to 4, for k = 5 to 9:
       P'[i][k] = T[i][k]
   for 5 <= i <= k <= 9:
       P'[i][k] = P[i][k]

Then, with qv = ``mul(QACC, dt)``, qa = ``mul(QATT, dt)``,
qb = ``mul(QABIAS, dt)`` and qg = ``mul(QGBIAS, dt)``, the diagonal gets
P'[i][i] = ``add(P'[i][i], q)`` with q = qv for i = 0 to 2, qa for 3 and 4, qb
for 5 to 7 and qg for 8 and 9. P' replaces P. The settings are those of the
anchor (see Settings). ``ANC_STEP``, ``ANC_PART`` and ``EXTRAP`` are this step
with different n and samples.

Measurement rows
~~~~~~~~~~~~~~~~

A measurement carries what fusion handed to its twist solve: the information
matrix A (5 x 5, upper triangle) and vector b in the twist order vx, vy, vz, yaw
rate, pitch rate (m/s and deg/s), the input mask H0 and the failed set F of that
solve, and the ego record's ``VX``, ``VY``, ``VZ`` and ``TWIST_STATUS`` words. The update uses the information before any fallback, along the
directions the radar observed.

1. Factor. The factor of step 1 of the LDL solve is formed again over the
   states not in H0, in exactly that order, except that a state of F fails
   without a pivot test and the others pass. The values are therefore those of
   fusion's solve, W, L, D and R, and an entry of a column in H0 or F is zero.
   A failed state keeps the row entries L[k][j] it formed before it failed.
2. Forward substitution. Step 3 of the LDL solve without step 2: for each state
   k not in H0 or F, ascending, z = b[k], then for each state j < k not in H0
   or F, ascending, z = ``sub(z, mul(L[k][j], Z[j]))``, and Z[k] = z.
3. Radar rows. Each state j not in H0 or F (a measured state) gives one row,
   with the twist vector h (five entries), the measured value y and the
   variance r:

   .. code-block:: text

      h[j] = ONE
      h[c] = L[c][j]   for c > j, c not in H0 (c may be in F)
      h[c] = 0         otherwise
      y    = mul(Z[j], R[j])
      r    = R[j]

   A failed state c keeps its entry L[c][j], which is how a frame whose yaw
   pivot failed still measures vy plus the lever arm times the yaw rate.
4. Pseudo row. When vz (state 2) is in H0 or F, the row h = (0, 0, ONE, 0, 0),
   y = 0, r = RVZ is added in vz's place.

The rows, m of them (1 to 5), are numbered 0 to m - 1 in ascending state order.
Over the ten filter states a row reads

.. code-block:: text

   Hs[0] = h[0], Hs[1] = h[1], Hs[2] = h[2]
   Hs[8] = neg(h[4]),  Hs[9] = neg(h[3])
   Hs[s] = 0 for s = 3 to 7

because the predicted yaw rate is gz - bgy and the predicted pitch rate is
gy - bgp. The update sums over the row support E = 0, 1, 2, 8, 9, in that
order.

Update
~~~~~~

The update runs at the anchor, which stands at the frame time. gy and gz are
the rates of the frame-time sample (the sample of the partial step, or after
a timeout the newest sample before the frame time). All settings are the
measurement's own.

1. Noise. For rows i <= l:

   .. code-block:: text

      n = add(mul(h_i[3], h_l[3]), mul(h_i[4], h_l[4]))
      Rm[i][l] = mul(RGYRO, n)             for i < l
      Rm[i][i] = add(r_i, mul(RGYRO, n))

2. Innovation. The predicted twist is tw = (vx, vy, vz, ``sub(gz, bgy)``,
   ``sub(gy, bgp)``), and for each row i, nu_i = ``sub(y_i, e)`` with e the
   sum over c = 0 to 4 of ``mul(h_i[c], tw[c])``.
3. Cross covariance, for k = 0 to 9 and each row i:
   B[k][i] = sum over s in E of ``mul(P[k][s], Hs_i[s])``.
4. Innovation covariance, for rows i <= l: S[i][l] = ``add(c, Rm[i][l])``
   with c the sum over s in E of ``mul(Hs_i[s], B[s][l])``.
5. Solve. ``hem_ldl`` solves S w = nu with n = m, no held state, a zero
   fallback and the inverse requested. It gives w, the failed set FS and the
   upper triangle Si of the inverse. A row whose pivot fails has zero entries
   in w and in its row and column of Si, so it drops out of the update.
6. Gate. NIS = sum over rows i of ``mul(nu_i, w_i)``. The update is rejected
   when NIS > GATE (an exact comparison). A rejected update changes neither x
   nor P, and the steps below are not made.
7. Gain, for k = 0 to 9 and each row i: K[k][i] = sum over rows l of
   ``mul(B[k][l], Si[i][l])``, with Si[i][l] = Si[l][i].
8. State, for k = 0 to 9: dx = sum over rows i of ``mul(K[k][i], nu_i)``.
   A velocity takes V = ``acc(V, dx)`` and its view v = ``fl(V, -32)``, every
   other entry x[k] = ``add(x[k], dx)``.
9. Covariance, for k <= j: P[k][j] = ``sub(P[k][j], c)`` with c the sum over
   rows i of ``mul(K[k][i], B[j][i])``.

Every K, dx and c is formed from the B, x and P before steps 8 and 9.

Initialization
~~~~~~~~~~~~~~

An uninitialized filter initializes from a measurement whose ``TWIST_VALID`` is
set and whose vx and vy are measured (not in H0 or F). Otherwise the
measurement is not applied and the filter stays uninitialized. The
initialization is an update of a prior state, so a row that couples vy with a
failed yaw rate is resolved with the gyro as in every later update. The prior
velocities are the ego record's twist words TW (2\ :sup:`-10` m/s), so the
small prior weight pulls the result toward the fused twist, never toward zero.
With the binary angles ROLL0 and PITCH0 of ``KF_ATT_INIT``, the prior is:

.. code-block:: text

   VX = sat(TW_vx 2^22, 48), VY = sat(TW_vy 2^22, 48), VZ = sat(TW_vz 2^22, 48)
   vx, vy, vz = fl(V, -32)
   roll  = mul(fl(ROLL0, 0), BAM2RAD)
   pitch = mul(fl(PITCH0, 0), BAM2RAD)
   bax = bay = baz = bgp = bgy = 0
   P[0][0] = P[1][1] = P[2][2] = P0VEL
   P[3][3] = P[4][4] = P0ATT
   P[5][5] = P[6][6] = P[7][7] = P0ABIAS
   P[8][8] = P[9][9] = P0GBIAS
   every other entry of P is zero

Steps 1 to 9 of Update then run on this prior with the measurement's rows and
the frame-time sample's rates, except that step 6 makes no gate test and the
update is never rejected. The NIS word of the record is zero.

Sequencing and time
~~~~~~~~~~~~~~~~~~~

The sequencer keeps the previous sample time tp, the anchor time ta and the
current-state time tc, the ring (the accepted samples after ta, oldest first),
the newest sample and the update count u (zero at reset, never cleared otherwise).
Differences of times are modulo 2\ :sup:`32`, and n is always the difference
as an unsigned number. The rules of the interface specification's "Times and
samples" decide which samples are accepted. A time origin t sets tp, ta and tc
to t, empties the ring, and becomes the newest sample (its fields are real,
only its interval is unknown). Before the first time origin the newest sample
has zero fields. An accepted sample t is written to
the ring, sets tp = t, and when the filter is initialized the current state
steps over n = t - tc (``CUR_STEP``) and ``OUT`` runs. tc = t in either case.

``hem_kf_queue`` judges a START over the three cycles after its commit. A
time-base reset whose flush lands in the first two of them voids the
comparison, because the anchor and the queued frame times it read are gone,
so the START is judged again from the first cycle against the new origin and
the flushed queue. From the cycle in which a disabling START reaches the
sequencer until the sequencer has forgotten the time origin, a START is
judged as one without a time origin.

The anchor moves only in these cases, and stepping through a ring sample s
means an anchor step over n = ts - ta with s's fields, then ta = ts and s
leaves the ring:

* Toward the oldest queued measurement that is not late and was queued with a
  time origin, with frame time ft:
  every ring sample before ft is stepped through in ring order. The first
  sample at or after ft is the frame-time sample. The anchor makes a partial
  step over n = ft - ta with its fields (``ANC_PART``) and ta = ft. The
  sample stays in the ring when it is after ft and leaves it when it is at ft.
  Later, the anchor steps through it from ft over the rest of its interval.
* Ring advance: when a sample arrives, the ring holds 512 samples, and no
  measurement that is not late and has a time origin is queued, the anchor
  steps through the oldest
  ring sample first (``KF_RING_ADV``).
* Timeout: see below.

While the filter is uninitialized the anchor moves in the same way without
arithmetic. The sequencer runs the ``CUR_STEP`` and ``OUT`` of every accepted
sample before the next anchor step, so catching the anchor up to a frame time
(up to 511 anchor steps) never holds the stream off. A held anchor with a full ring takes no sample, so ``s_imu_tready``
falls once the input FIFO is full. The ring holds 512 samples, so the IMU rate
times the time from a frame time to the end of its update, and times the time
from one update to the next START, must stay below 512 samples. The
interface specification's Limits table gives the outcome beyond them.

Settings. The anchor uses the settings of the last measurement processed at
the anchor (not late and queued with a time origin), and the current state
uses the ``KF_TICK`` of the last applied measurement. So the anchor's steps up
to frame time k use the settings of the measurement before k, and its steps
after frame time k use those latched at START k. An uninitialized filter makes
no arithmetic, and its first initialization sets both.

Timeout. ``hem_kf_timeout`` counts for the measurement at the head of the
queue, and only when that measurement is not late and was queued with a time
origin. It counts the cycles in which the measurement's information is in and
no beat with a time at or after ft has been taken from the stream (into the
input FIFO or the ring), so it measures a wait for the IMU, never for fusion or
the engine. A measurement behind the head counts nothing, and its count starts
at zero when it becomes the head. It cannot be processed before the head
leaves, so a sample that arrives while the head waits for the record buffer is
used instead of being given up to an extrapolation. The price is that a
measurement behind a waiting head times out later, by at most that wait, when
the IMU has really stopped. A late head, or one queued without a time origin,
never times out, and the count is dropped when its measurement leaves the
queue or is flushed. When the count reaches the measurement's ``KF_TIMEOUT``
(nonzero), the timeout fires. Whether a beat at or after ft that is taken in
the cycle in which the count reaches ``KF_TIMEOUT`` still stops the timeout is
free, and either outcome is processed as this paragraph gives. The anchor steps
through the ring samples before ft, including those that arrive meanwhile.
It then extrapolates over n = ``min(ft - ta, KF_GAP)``, which is positive,
with the fields of the newest sample before ft (``EXTRAP``, an anchor step).
That is the last ring sample it stepped through, or the newest sample when
the timeout fired if it stepped through none. It sets ta = ft, and that
sample is the frame-time sample. A sample that arrives after the timeout fired
stays in the ring when it is after ft and leaves it without a step when it is
at ft. ``KF_TIMEOUT`` and ``KF_GAP`` are the measurement's.

Processing. At the anchor the measurement initializes the filter, is not
applied, or is updated and gated, as the interface specification's
"Measurements" gives. An applied measurement (update or initialization) sets
u = u + 1, clears the count of rejections in a row and makes the
re-propagation. A rejection adds one to that count, and when the count reaches
``REJECT_MAX`` (0 read as 1) the filter becomes uninitialized, the count is
cleared, and the next initialization carries ``REINIT``. A time-base reset or a
disabling START clears the count and that mark. A measurement that is late or
queued without a time origin changes neither the anchor nor the settings.

Re-propagation. ``COPY_CUR`` copies the anchor's state, V included, to the
current state and sets tc = ta. The current state then steps through every
ring sample in ring order (``CUR_STEP`` over n = ts - tc, then tc = ts), and
``OUT`` runs once at the end. It gives no output beat. A rejected or
not-applied measurement makes no re-propagation, so the values of a beat
depend only on the samples and on the applied measurements that its update
count includes.

Outputs
~~~~~~~

``OUT`` forms the words of the current state with the newest sample's gy and
gz, and the record takes the same words of the anchor after processing with
the frame-time sample's rates:

.. code-block:: text

   VX, VY, VZ   = sat(rnd(V, 22), 32)
   YAW_RATE     = tofix(sub(gz, bgy), -10, 32)
   PITCH_RATE   = tofix(sub(gy, bgp), -10, 32)

An output beat saturates each word to 18 bits, ``sat(word, 18)``, and carries
u mod 64. The snapshot takes the 32-bit words, the timestamp of the newest
step and u. The remaining record words are:

.. code-block:: text

   roll word    = tofix(mul(roll, BAM), 0, 16)
   pitch word   = tofix(mul(pitch, BAM), 0, 16)
   bax, bay, baz words = tofix(ba, -12, 16)
   bgp, bgy words      = tofix(bg, -10, 16)
   NIS word     = min(65535, max(0, tofix(NIS, -4, 32)))
   COV vx, vy, vz      = tofix(P[i][i], -24, 32), i = 0, 1, 2
   COV yaw rate        = tofix(add(P[9][9], RGYRO), -24, 32)
   COV pitch rate      = tofix(add(P[8][8], RGYRO), -24, 32)

The NIS word is zero when no gate test was made and is given after every gate
test, also when the rejection leaves the filter uninitialized. Every other
word from 2 to 15 is zero when the filter is uninitialized after the
measurement and for a late measurement. ``PSEUDO_VZ`` is set when the rows of
an update or an initialization include the pseudo row.

Engine jobs and cycles
~~~~~~~~~~~~~~~~~~~~~~

The sequencer starts one job at a time with ``eng_start`` and the job code,
and the engine answers with ``eng_done``:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Job
     - Work
   * - ``CUR_STEP``
     - State step of the current state over n ticks with one sample.
   * - ``ANC_STEP``
     - Anchor step over n ticks with one sample.
   * - ``ANC_PART``
     - Anchor step to the frame time, n = ft - ta, with the frame-time sample.
   * - ``EXTRAP``
     - Anchor step after a timeout, n = ``min(ft - ta, KF_GAP)``, with the
       newest sample.
   * - ``UPDATE``
     - Measurement rows, initialization or update with gate, record words,
       flags.
   * - ``COPY_CUR``
     - Current state = anchor state.
   * - ``OUT``
     - Output and snapshot words of the current state.

Every unit has a fixed latency, so a job's cycle count depends only on the job,
the measurement's masks and the failed pivots, never on the values. The
specification's limits, which the engine tests measure from ``eng_start`` to
``eng_done``, are: an anchor step in under 1,500 cycles, and an ``UPDATE``
followed by ``COPY_CUR``, 512 ``CUR_STEP`` and one ``OUT`` in under 100,000
cycles, so a current step must take under about 175 cycles. A step of the
current state makes about 50 multiplies, an anchor step about 400 and an update
with m = 5 about 950 besides the solve.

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

Bit 2 of every label is ``GROUND``. It is set when the frame is a ground frame,
the sensor's final plane (hq, aq, bq) is valid, ``CLASS`` is stationary,
LO <= ρ <= HI, and ``|e| <= max(FB, rnd(slope(AB) * rho, 17))``, with e, LO,
HI, FB, AB and ``slope`` as in the lanes of "Ground plane", against the final
plane. It is zero otherwise.

Relabel passes
--------------

A sensor of the relabel set S of Fusion is read and labeled a second time
after the configured sensors, in a relabel pass, against its relabel velocity
from fusion. In a ground frame its ground passes run again in the same pass.
Its fit, refinement, flags, hypothesis count and read-outs are not formed
again. The passes run in ascending sensor order and move through the store
halves, the ground unit and the labeler as the sensors of the frame do:

1. After the load of sensor ``SENSOR_COUNT`` - 1 and after
   ``fus_vote_valid`` (which comes with the last refinement, before the twist
   solve), the DMA reads the
   list of each sensor of S again, from the descriptor read at the start of
   the frame, as a load with ``dma_load_relabel`` set.
2. Ingest gates, weighs and spans the records exactly as in the first load,
   so the half holds the same entries and metadata. A relabel load adds
   nothing to the drop counters.
3. After the fit side has handled sensor ``SENSOR_COUNT`` - 1 and after
   ``fus_vote_valid``, the hypothesis controller takes each relabel half in
   turn, passes it through REFINING without a refinement and starts its
   labels. The labeling velocity is the sensor's relabel velocity, and the
   effective mode follows the half's spans as in Effective mode. A half that
   carries a failure code (a read error in the relabel load) is skipped, so
   the sensor keeps the labels of its first pass.
4. In a ground frame, a relabel pass whose sensor has a ground fit by the rule
   of Activity (the relabel velocity is its labeling velocity) runs pass 1 and
   pass 2 with their jobs again. Their results replace those of the sensor's
   first passes: its final plane, the plane read-outs and ``G_FLAGS``
   bits 4:0, and the inputs of the fused job.
5. The labeler labels the half against the relabel velocity and the sensor's
   final plane, and the DMA writes the labels at the sensor's ``LABEL_ADDR``
   again, after every earlier label burst of the frame.

A read error in a relabel load is counted as any read error, sets the
sensor's ``READ_ERROR`` flag, and leaves its labels and ground results as the
first pass gave them.

Each relabel load takes ``COUNT`` cycles of read data plus the read latency
(4,163 cycles for 4,096 records at a read latency of 64), and the next load
starts about 106 cycles after the last record, when the DCU has passed it and
its half leaves LOADING. The loads start beside fusion's twist solve and run
one after another beside its monitor, and only their labels wait for the
relabel velocities. S holds at most five of six sensors, because L needs a sensor in the
twist and O leaves the twist group out. At the requirement's latency
conditions a frame without relabel passes takes about 125,000 cycles, because
the refinements run beside the next fits, and five relabel passes end the
frame at about 140,500 cycles. In a ground frame each relabel's ground passes
and labels run beside the next load, and the last one adds them and the
fused job, so five relabel passes take about 144,400 cycles, and about
149,400 with fits near the draw cap (``make test``,
``top_relabel_gnd_latency_draws``), against the latency target of 150,000
cycles.

Frame results
-------------

The frame controller collects each sensor's flags, winner inliers, hypothesis
count, sets scored (I at the end of the fit), winner velocity, spans, accepted
count and refiner results for the read-out registers and the ego record, and
takes the twist, its covariance and the monitor results from fusion. ``WRITE_ERROR``
is added to a sensor's flags when one of its label bursts gets an error
response, and ``READ_ERROR`` when its relabel load ends with
``dma_load_rd_err``. Every sensor flag is known before the ego record is written.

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

* ``reg_start`` pulses in the cycle after the access phase of an APB write to
  ``CTRL`` with ``pwdata`` bit 0 and ``pstrb`` bit 0 set. ``reg_cfg_legal`` is
  the legality of the shadow registers in the same cycle.
* A START is judged by ``frm_busy`` in the access phase of its ``CTRL`` write,
  one cycle before ``reg_start``. A START whose access phase falls in the cycle
  of ``frm_done`` therefore sees the block busy and is counted with
  ``frm_err_busy``, although ``frm_busy`` is already low when ``reg_start``
  pulses. The register file makes this judgment once and passes it with the
  pulse as ``reg_start_busy``, which the frame controller follows. The
  ``STATUS`` bits take the same judgment at the end of the ``reg_start`` cycle,
  in which a ``STATUS`` read folds it in, so every read from the access right
  after the ``CTRL`` write on shows the outcome.
* ``frm_commit`` pulses for an accepted START. The active copies change at the
  end of that cycle, so every unit sees the new values from the next cycle on.
* ``frm_err_busy``, ``frm_err_config``, ``frm_done`` and ``frm_axi_err`` are
  pulses that the register file turns into counters and interrupt status, and
  ``frm_axi_err`` also into ``STATUS.AXI_ERR``. ``dma_err_*_inc`` are pulses
  counted by the register file.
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
* ``dma_load_relabel`` is valid with ``dma_load_start`` and stays until the
  next ``dma_load_start``. It is set for the loads of the relabel passes, which
  the DMA starts after the load of sensor ``SENSOR_COUNT`` - 1 and after
  ``fus_vote_valid``, one for each sensor of ``fus_vote_out`` in ascending
  order, each with the sensor's number, count and label address as in its
  first load. Ingest counts no drop of a relabel load.
* Ingest passes every record, gated or not, to the DCU with its input index.
  After ``dma_load_end`` it finishes the spans and then pulses ``ing_det_end``
  (with ``ing_det_valid`` low). ``ing_meta_*`` is valid from that cycle until
  the next ``dma_load_start``. The failure code in ``ing_meta_fail`` is the
  descriptor's, or the read failure code after ``dma_load_rd_err``. Compaction
  words are written whole, and the last one before ``ing_det_end``.
* The DCU has a fixed latency and passes ``ing_det_end`` through as
  ``dcu_ent_end`` behind the last entry.
* The store allocates half ``k mod 2`` to the LOADING state at the k-th
  ``dma_load_start`` of the frame (k from 0). ``sto_load_ready`` is high when that next half is EMPTY
  and no half is LOADING. At ``dcu_ent_end`` the store latches ``ing_meta_*``
  and the half becomes READY.

Fit side
~~~~~~~~

* ``sto_fit_ready`` is high when the half of the next load to fit is READY
  and no half is FITTING, and ``sto_fit_*`` shows that half's metadata while
  it is READY or FITTING. ``hyp_fit_take`` makes it FITTING.
  ``hyp_fit_release`` makes the FITTING half REFINING. The hypothesis
  controller pulses it once for every half it has taken, only while no half
  is REFINING: after ``hyp_fit_stop`` for a fitted sensor, and without a fit
  for a missing sensor or a relabel pass. ``gnd_half_take`` makes the
  REFINING half GROUND. ``sto_fit_*`` is not defined once the half has been
  released, so the hypothesis controller keeps the sensor, count, accepted
  count, failure code, label address and spans of each half from its
  ``hyp_fit_take`` for that half's refinement, results and labels. The
  refiner requests rows only between ``hyp_ref_start`` and ``ref_done`` of a
  refined sensor, while its half is REFINING, and the store asserts it.
  ``gnd_lab_start`` (``hyp_lab_start`` passed on by
  ``hem_ground``, see Ground plane) makes the GROUND half LABELING when there
  is one, else the REFINING half, and ``lab_done`` makes the LABELING half
  EMPTY. The store asserts that no transition is asked of a half in another
  state.
* The fit scan port accepts a row request (``scr_scan_valid``,
  ``scr_scan_row``) when ``sto_fscan_ready`` is high. It is low exactly in the
  cycles with a random read. The 16 entries of an accepted row return with
  ``sto_fscan_valid`` two cycles later, in request order. Lanes past ``COUNT``
  hold stale data, so consumers mask them.
* Random reads (``smp_rd_*``) and compaction reads (``smp_cmp_*``) are always
  accepted and return two cycles later. The refine scan port of the REFINING
  half (``ref_scan_valid``, ``ref_scan_row``, answered on ``sto_rscan_valid``
  and ``sto_rscan_data``) and the label scan port of the LABELING half behave
  the same way.
* ``hyp_fit_start`` pulses with ``hyp_fit_sensor``, ``hyp_fit_accepted`` and
  ``hyp_fit_3d``, which stay stable until ``hyp_fit_stop``. The sampler reseeds
  and starts, and the solver sends the prior hypothesis first.
  ``slv_prior_vel`` is valid 16 cycles after ``hyp_fit_start`` until
  ``hyp_fit_stop``. At ``hyp_fit_stop`` the sampler and the solver drop all
  work and send nothing until the next start, and the sampler makes no new
  store request. The ``hyp_lab_start`` of a sensor follows its own
  ``hyp_fit_stop`` by at least four cycles. A fit lasts at least 17 cycles from ``hyp_fit_start`` to
  ``hyp_fit_stop``. The sampler relies on this, because its output queue tags
  sets with a single generation bit, and a fit of one cycle between two others
  would let a set left over from the fit before last pass as current.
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
  sensor's ``hyp_lab_start``. It does not pulse for a relabel pass.
* After the last configured sensor's ``hyp_fit_release`` and after
  ``fus_vote_valid``, the hypothesis controller takes the half of each relabel
  pass with ``hyp_fit_take`` when ``sto_fit_ready`` is high, releases it with
  ``hyp_fit_release``, and after ``fus_relabel_valid`` and the previous
  sensor's ``hyp_lab_start`` pulses ``hyp_lab_start`` for it with
  ``hyp_lab_relabel`` set, the sensor of the half, the count and label
  address of its metadata, ``hyp_lab_vel_valid`` set, ``hyp_lab_vel`` the
  sensor's ``fus_relabel_vel``, ``hyp_lab_3d`` the effective mode of the
  half's spans, and ``hyp_lab_skip`` set when the metadata carries a failure
  code. It pulses no ``hyp_fit_start``, ``hyp_ref_start`` or
  ``hyp_res_valid`` for it. ``hyp_lab_relabel`` is low for the configured
  sensors' labels.
* ``hyp_lab_start`` pulses only while ``gnd_ready`` is high, which outside a
  ground frame is ``lab_ready``. The labeler takes it and its fields as
  ``gnd_lab_*`` through ``hem_ground`` (see Ground plane). The labeler scans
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
* When every configured sensor and every relabel pass (one for each sensor of
  ``fus_vote_out``, known from ``fus_vote_valid`` on) has pulsed ``lab_done``
  and ``dma_wr_idle`` is high, the frame controller pulses ``frm_ego_valid`` and holds
  ``frm_ego_data`` until ``dma_ego_done``. ``dma_bresp_err`` pulses for every
  error response, with the sensor of a label burst, ``dma_bresp_ego`` for
  the ego record or ``dma_bresp_ground`` for the ground record.

Refiner
~~~~~~~

* After ``hyp_fit_release`` of a sensor's half the hypothesis controller
  pulses ``hyp_ref_start`` (only while ``ref_ready`` is high) with
  ``hyp_ref_sensor``, ``hyp_ref_run``
  (the sensor is refined), ``hyp_ref_3d`` (effective mode), ``hyp_ref_count``
  (``COUNT`` of the list), ``hyp_ref_vel`` (the winner),
  ``hyp_ref_fallback`` (vp when ``PRIOR_VALID`` is set, else zero, vz zero)
  ``hyp_ref_prior_rej`` (the sensor's ``PRIOR_REJECTED``) and
  ``hyp_ref_prior_conf`` (the sensor confirms the prior),
  ``hyp_ref_best_valid`` (the fit scored at least one hypothesis) and
  ``hyp_ref_best_vel`` (the overall best hypothesis, zero when there is none).
  These stay stable until ``ref_done``. The fit of the next sensor may run
  from ``hyp_fit_release`` on, so the fit side keeps its own copy of
  everything it needs. It pulses ``hyp_ref_start`` for every
  configured sensor in order, with ``hyp_ref_run`` low for a sensor that is not
  refined.
* The refiner reads the REFINING half through the refine scan port
  (``ref_scan_valid``, ``ref_scan_row``). The top level connects its scan
  inputs to ``sto_rscan_valid`` and ``sto_rscan_data`` and its ready input
  high, so the refiner's ports are those of a unit on the fit scan port. The
  scorer alone drives the fit scan port, and it receives every
  ``sto_fscan_valid``.
* ``ref_done`` pulses once per ``hyp_ref_start``, at least one cycle after it.
  With it are valid, until the next ``hyp_ref_start``: ``ref_sensor``,
  ``ref_refined``, ``ref_usable``, ``ref_flags`` (``DEGENERATE`` and
  ``LOW_CONSENSUS`` as the refiner sets them, other bits zero), ``ref_vel``
  (v\ :sup:`3` bundle), ``ref_inliers`` (n of pass 3), ``ref_var`` (V),
  ``ref_fixed`` (held states, bit 0 vx, bit 1 vy, bit 2 vz),
  ``ref_cov`` (six 32-bit read-out words, xx in bits 31:0, then xy, xz, yy, yz,
  zz), ``ref_info`` (six 41-bit values in the same order) and ``ref_infovec``
  (three 41-bit values, x in bits 40:0).
* The hypothesis controller ORs ``ref_flags`` into the sensor's flags before
  ``hyp_res_valid`` and starts labeling only after ``ref_done``.
* The refiner reads ``INLIER_THR``, ``HUBER``, ``NOISE_VAR``, ``MIN_INLIERS``,
  ``UNFOLD``, ``PRIOR_VALID`` and the per-sensor wrap constants from the active
  copies. With ``PRIOR_VALID`` clear it takes vx and vy of ``hyp_ref_vel``
  and a vz of 0 as the fallback in place of ``hyp_ref_fallback``.

Fusion
~~~~~~

* Fusion takes every ``ref_done`` of the frame with ``ref_sensor``,
  ``ref_usable``, ``ref_vel``, ``ref_info`` and ``ref_infovec``, and the
  sensor's ``hyp_ref_prior_rej``, ``hyp_ref_prior_conf``,
  ``hyp_ref_best_valid`` and ``hyp_ref_best_vel``, which are stable from
  ``hyp_ref_start`` to ``ref_done``. After the one
  of sensor ``SENSOR_COUNT`` - 1 it solves and runs the monitor, then pulses
  ``fus_done`` once per frame.
* ``fus_vote_valid`` pulses once per frame, after fusion has taken the
  ``ref_done`` of sensor ``SENSOR_COUNT`` - 1 and before its twist solve.
  With it and until the next ``frm_commit``, ``fus_vote_out`` holds the
  relabel set S (bit s for sensor s). ``fus_relabel_valid`` pulses once per
  frame, after the twist solve and the dependence test and before
  ``fus_done``. With it and until the next ``frm_commit``,
  ``fus_relabel_vel`` holds the relabel velocity of sensor s in bits
  60 s + 59 to 60 s (zero for a sensor outside S). Both read as zero after
  reset and from ``frm_commit`` until they are written.
* With ``fus_done`` and until the next ``frm_commit``: ``fus_twist`` (five
  32-bit words in ego-record order, vx in bits 31:0), ``fus_cov`` (fifteen
  32-bit covariance words in ego-record order), ``fus_status`` (the whole
  ``TWIST_STATUS`` word), ``fus_degenerate`` and ``fus_misaligned`` (one bit per
  sensor). ``fus_yaw_err`` (16 bits per sensor) is a level that changes only at
  ``fus_done``, at reset, and at the end of the cycle after ``frm_commit`` when
  that START cleared a monitor average (see Calibration below).
* For the twist filter, with ``fus_done`` and until the next ``frm_commit``:
  ``fus_kf_info`` holds the information matrix A of the twist solve exactly as
  given to ``hem_ldl``, ``fus_kf_infovec`` its right-hand side b,
  ``fus_kf_held`` its input mask H0 and ``fus_kf_failed`` its failed pivots F,
  laid out as the twist filter's hand-over below gives. They are the twist
  solve's own inputs and result, before any fallback value takes the place of
  a state. Fusion copies them into registers at the start and the end of the
  twist solve, because the monitor reuses the banks and ``hem_ldl`` after it,
  and they read as zero after reset. They do not include the states held by
  the dependence test (C). The fallback states of ``TWIST_STATUS`` are F and
  C, joined by H0 in 3-D mode.
* Fusion reads ``FIT3D``, ``SENSOR_COUNT``, ``PRIOR_VALID``, ``PRIOR_SPEED``,
  ``PRIOR_YAW``, ``INLIER_THR``, the mount positions and yaws, ``ALPHA_SHIFT``, ``MIN_SPEED``
  and ``MONITOR_THR`` from the active copies. In the cycle after ``frm_commit``
  it compares each active ``MOUNT_YAW`` with the value it kept from the last
  START.
* The frame controller writes the ego record only after ``fus_done`` and the
  last label write response. It ORs ``fus_degenerate`` into bit 0 of
  ``FRAME_FLAGS`` and ``fus_misaligned`` into each sensor's ``MOUNT_MISALIGNED``.
* The frame controller keeps each sensor's ``ref_vel``, ``ref_var``,
  ``ref_inliers``, ``ref_fixed``, ``ref_refined``, ``ref_usable`` and
  ``ref_cov`` for the per-sensor refined read-outs, written at ``ref_done`` and
  cleared at an accepted START.

Twist filter
~~~~~~~~~~~~

* ``s_imu_*`` and ``m_kf_*`` connect ``hem_kf`` to the top-level ports.
* The filter takes a measurement at ``frm_commit`` and reads the active copies
  ``reg_kf_*`` (one per register of the filter configuration, whole words,
  with ``reg_kf_rec_addr`` as the 40-bit address) from the next cycle. Every
  setting except ``KF_EN`` and ``OUT_EN`` is copied into the queue entry in
  that cycle. ``KF_EN``, ``OUT_EN`` and the ``KF_GAP`` of the sample check are
  read live. The register file refuses a START
  with ``KF_EN`` set and a misaligned ``KF_REC_ADDR`` through
  ``reg_cfg_legal``.
* With ``fus_done`` and until the next ``frm_commit`` fusion holds, beside
  ``fus_twist``, ``fus_cov`` and ``fus_status``: ``fus_kf_info`` (the 15
  entries of A in row order, A[0][0] in bits 40:0, then A[0][1] to A[0][4],
  A[1][1] and so on), ``fus_kf_infovec`` (b, state 0 in bits 40:0),
  ``fus_kf_held`` (H0) and ``fus_kf_failed`` (F), bit 0 vx to bit 4 pitch
  rate. A is the matrix given to the twist solve and b its right-hand side
  before the held-state substitution. The filter copies them, ``TWIST_VALID``
  and the twist words ``VX``, ``VY`` and ``VZ`` into the frame's queue entry
  at ``fus_done``. It does not use the covariance words or the rate words.
* The entry taken at a ``frm_commit`` belongs to that frame, and the frame's
  ``dma_ego_done`` marks it. The filter raises ``kf_rec_valid`` for a record
  only after that mark, holds ``kf_rec_addr`` (40 bits) and ``kf_rec_data``
  (512 bits, word 0 in bits 31:0, beat b in bits 128 b + 127 to 128 b) until
  ``dma_kf_rec_ready``, and hands over records in measurement order. It
  processes the next measurement only after the record before it has been
  handed over.
* The DMA writes a record as one burst of 4 beats between its other bursts,
  never inside one, and pulses ``dma_kf_bresp`` at its write response with
  ``dma_kf_bresp_err`` for an error response. This response does not reach
  ``dma_bresp_err``, ``ERR_BRESP`` or ``AXI_ERR``.
* ``kf_done`` pulses with ``dma_kf_bresp`` and sets ``FILTER_DONE``. ``kf_err``
  pulses for a record write error, a late measurement, a measurement dropped
  for a full queue, and each flushed measurement, and sets ``FILTER_ERR``.
* ``kf_cnt_inc`` holds one increment pulse per filter counter in the order
  ``KFC_*`` of ``hem_kf.vh``. ``kf_status`` is the ``KF_STATUS`` word, a level.
* ``reg_kf_snap_req`` pulses in the setup phase of an APB read of
  ``KF_SNAP_TIME``. The register file returns ``kf_cur_time``, the timestamp of
  the current state's newest step, in that access, and the filter copies its
  live words and that time into ``kf_snap_*`` at the end of the same cycle.
  ``kf_cur_time`` and the live words change together at the end of ``OUT``,
  and the live words are zero while the filter is uninitialized.
* A flush (the ``frm_commit`` of a disabling START, or a time-base reset) in
  the cycle of the ``eng_done`` of an ``UPDATE`` or later leaves that
  measurement's record to be written and abandons its re-propagation. A beat
  handshaken in the cycle of ``frm_commit`` is judged with the ``KF_EN``
  before the START.
* ``dma_wr_idle`` counts frame bursts only, so a record in flight never
  delays an ego record.

Calibration
~~~~~~~~~~~

* ``hem_cal`` reads the active copies ``reg_cal_*`` (whole words of the
  calibration configuration, ``reg_cal_rec_addr`` as the 40-bit address) and
  the frame settings it names in the cycle of ``frm_setup_start`` and keeps
  them for the frame's step. The register file refuses a START with ``CAL_EN``
  and ``REC_EN`` set and a misaligned ``CAL_REC_ADDR`` through
  ``reg_cfg_legal``.
* ``reg_cal_clear`` (one bit per sensor) is a level from the cycle after
  ``frm_commit`` to the next ``frm_commit``. Its bit s is set when that START
  changed the active ``MOUNT_YAW``, ``MOUNT_PITCH`` or ``MOUNT_ROLL`` of sensor
  s or had bit s of ``CAL_CLEAR`` set. ``hem_cal`` clears the sensors of
  ``reg_cal_clear`` at ``frm_setup_start``. Fusion clears the monitor average
  of sensor s in the cycle after ``frm_commit`` when the START changed its
  ``MOUNT_YAW``, or when bit s of ``reg_cal_clear`` is set and ``CAL_EN`` is
  set in the new active copy.
* ``cal_busy`` is high from the cycle after ``fus_done`` of a frame with
  ``CAL_EN`` to the end of its step. The frame controller pulses
  ``frm_setup_start`` in the cycle after ``frm_commit`` when ``cal_busy`` is
  low, else in the cycle after ``cal_busy`` falls, and shows the wait as
  ``CAL_STATUS.HOLD``. Without a step the timing is as before.
* ``cal_corr`` (sensor s in bits 48 s + 47 to 48 s, yaw in the low 16 bits,
  then pitch and roll) and ``cal_corr_apply`` (a) change only at
  ``frm_setup_start`` and at the end of a step, and show the clears of a START
  from the cycle after its ``frm_setup_start``. The DCU reads them from that
  cycle on and adds c to the active angles when ``cal_corr_apply`` is set.
  ``cal_misaligned`` (one bit per sensor) is set in the cycle after
  ``frm_setup_start`` and holds to the next one. The frame controller ORs it
  into ``MOUNT_MISALIGNED`` of the configured sensors and into the frame flags.
* The DCU gives ``dcu_cal_geom`` (sensor s in bits 100 s + 99 to 100 s: sy,
  cy, r00, r10 and r20, 20 bits each, sy lowest) from ``dcu_setup_done`` to the
  next ``frm_setup_start``. Because a step never overlaps a mount-matrix
  computation, the step reads the values of its own frame.
* Fusion gives, from ``fus_done`` until its first accumulation of the next
  frame: ``fus_cal_pred`` (sensor s in bits 123 s + 122 to 123 s, p0 lowest),
  ``fus_cal_kind`` (2 bits per sensor: 0 none, 1 sensors, 2 prior) and
  ``fus_cal_vert`` (one bit per sensor), as the monitor's reference gives.
  The next frame cannot accumulate before its mount matrices, so they hold
  through the step.
* ``hem_cal`` raises ``cal_rec_valid`` for a record after the end of the step
  and after the frame's ``dma_ego_done``, holds ``cal_rec_addr`` (40 bits),
  ``cal_rec_beats`` (1 to 6) and ``cal_rec_data`` (768 bits, beat b in bits
  128 b + 127 to 128 b) until ``dma_cal_rec_ready``. The DMA writes it as one
  burst between its other bursts, never inside one, and pulses
  ``dma_cal_bresp`` at its write response with ``dma_cal_bresp_err``. This
  response does not reach ``dma_bresp_err``, ``ERR_BRESP`` or ``AXI_ERR``.
  The DMA takes a valid calibration record ahead of every write burst that
  has not started, so the record is handed over before the next frame's ego
  record and a START at once waits for one step only. When a filter record
  and a calibration record are both ready, the DMA may take either first.
* ``cal_done`` pulses with ``dma_cal_bresp``, or at the end of the step with
  ``REC_EN`` clear, and sets ``CAL_DONE``. ``cal_wr_err`` pulses for a record
  write error. ``cal_status`` is the ``CAL_STATUS`` word without ``HOLD``,
  ``cal_steps_inc`` pulses at the end of every step, and ``cal_readout``
  holds the seven read-out words of every sensor (sensor s in bits
  224 s + 223 to 224 s, ``CAL_EST`` lowest).
* The ports of ``hem_cal`` are, with S = 6 sensors and FW = 41:

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source or use
     * - ``clk``, ``rst_n``
       - in
       - 1
       - Clock and synchronized reset.
     * - ``frm_setup_start``
       - in
       - 1
       - Frame controller, see above.
     * - ``reg_cal_ctrl``, ``reg_cal_step``
       - in
       - 32
       - Active ``CAL_CTRL`` and ``CAL_STEP`` words.
     * - ``reg_cal_rec_addr``
       - in
       - 40
       - Active ``CAL_REC_ADDR``.
     * - ``reg_cal_sigma``, ``reg_cal_eps``, ``reg_cal_var_thr``
       - in
       - 24
       - Active S16 values.
     * - ``reg_cal_gate``, ``reg_cal_alat``
       - in
       - 16
       - Active ``CAL_GATE`` and ``CAL_ALAT``.
     * - ``reg_cal_clear``
       - in
       - S
       - Clear mask of the last accepted START, see above.
     * - ``reg_mode_3d``, ``reg_sensor_count``, ``reg_prior_valid``,
         ``reg_prior_speed``, ``reg_prior_yaw``, ``reg_min_speed``
       - in
       - 1, 3, 1, 20, 20, 16
       - Active frame settings, as fusion takes them.
     * - ``ref_done``, ``ref_sensor``, ``ref_usable``, ``ref_vel``,
         ``ref_info``
       - in
       - 1, 3, 1, 60, 6 FW
       - Refiner results, as fusion takes them.
     * - ``fus_done``, ``fus_cal_pred``, ``fus_cal_kind``, ``fus_cal_vert``
       - in
       - 1, 3 FW S, 2 S, S
       - Fusion's references.
     * - ``dcu_cal_geom``
       - in
       - 100 S
       - DCU geometry of the frame.
     * - ``dma_ego_done``
       - in
       - 1
       - Write response of the ego record.
     * - ``cal_busy``
       - out
       - 1
       - A step runs.
     * - ``cal_corr``, ``cal_corr_apply``, ``cal_misaligned``
       - out
       - 48 S, 1, S
       - To the DCU and the frame controller.
     * - ``cal_rec_valid``, ``cal_rec_addr``, ``cal_rec_beats``,
         ``cal_rec_data``
       - out
       - 1, 40, 3, 768
       - Record to the DMA.
     * - ``dma_cal_rec_ready``, ``dma_cal_bresp``, ``dma_cal_bresp_err``
       - in
       - 1
       - DMA handshake and response.
     * - ``cal_done``, ``cal_wr_err``, ``cal_steps_inc``
       - out
       - 1
       - Pulses to the register file.
     * - ``cal_status``
       - out
       - 3
       - ``CAL_STATUS`` bits 2:0 with ``HOLD`` zero.
     * - ``cal_readout``
       - out
       - 224 S
       - Read-out words of every sensor.
* ``hem_cal`` takes the ground jobs and gives ``G_CAL``, see Ground plane
  below. The engine's ``hem_ldl`` takes n, the input mask, the inverse
  request and ``ldl_rel_off`` from each solve of a program: the pass jobs
  solve with n = 3, the held slopes of pass 1 as the mask in pass 2, the
  inverse in pass 2 only and the relative test on, while the step keeps
  n = 3, no mask, the inverse and the test off. An engine that fixes any of
  these per instance cannot run the pass jobs. The ports that the ground
  unit adds to ``hem_cal`` and ``hem_cal_engine`` are listed under Ground
  plane below.
* ``hem_ldl`` has an input ``ldl_rel_off``. When it is high at ``in_start``,
  the relative pivot test is left out. The refiner and fusion tie it low.
  Its input ``ldl_floor`` is the floor TF of the solve, a non-negative value
  in the LDL format taken at ``in_start``. The refiner gives its trace floor,
  and fusion and the float engine tie it to zero.

Ground plane
~~~~~~~~~~~~

* ``hem_ground`` reads the active copies ``reg_gnd_*`` (whole words of the
  ground configuration, ``reg_gnd_rec_addr`` as the 40-bit address),
  ``reg_ground_z``, the mount heights and the frame settings it names in the
  cycle of ``frm_setup_start`` and keeps them for the frame. It does not use
  ``GND_NOISE``, ``GND_SUSPECT``, ``GND_SIGMA`` and ``GND_CAL_GATE``, which
  ``hem_cal`` takes for the engine in the same cycle. The register file
  refuses a START with ``GND_EN`` set and an illegal ground setting through
  ``reg_cfg_legal``.

* ``frm_commit`` clears the plane read-outs, ``G_FLAGS``, the road read-outs
  except ``ROAD_MEAN_X`` and ``ROAD_MEAN_Y``, and ``GND_STATUS`` bits 2:1 at
  the end of its cycle, with the status bits of the register file that clear
  on an accepted START.

* ``reg_gnd_clear`` (one bit per sensor) and ``reg_gnd_clear_z`` are levels
  from the cycle after ``frm_commit`` to the next ``frm_commit``. Bit s is
  set when that START changed any of the six mount registers of sensor s or
  had bit s of ``CAL_CLEAR`` set, and ``reg_gnd_clear_z`` when it changed
  ``GROUND_Z``. ``hem_ground`` clears at ``frm_setup_start``, and clears the
  seeds of a change of ``cal_corr_apply`` in the cycle after it (see Ground
  state and clears).

* In a frame that is not a ground frame, ``hem_ground`` passes
  ``hyp_lab_start`` and its fields to the labeler as ``gnd_lab_*`` and
  ``lab_ready`` back as ``gnd_ready``, unregistered, so the labeler sees
  ``hyp_lab_start`` in its own cycle, and drives ``gnd_lab_ground_valid`` low.
  ``gnd_lab_start`` is then ``hyp_lab_start`` and makes the store's REFINING
  half LABELING.

* In a ground frame ``gnd_ready`` is high while the unit holds no sensor, and
  the hypothesis controller pulses ``hyp_lab_start`` only while it is high,
  with ``hyp_lab_skip``, ``hyp_lab_vel_valid``, ``hyp_lab_vel``,
  ``hyp_lab_count`` and ``hyp_lab_3d`` (the effective mode). For a sensor
  with a ground fit, ``gnd_half_take`` pulses in the next cycle and the store
  moves the REFINING half to GROUND. After the pass-2 job, or after pass 1's
  job when pass 2 is not scanned, or at once for a sensor without a ground
  fit, ``hem_ground`` pulses ``gnd_lab_start`` while ``lab_ready`` is high,
  with the sensor's fields and the final plane (``gnd_lab_plane``, hq in bits
  17:0, aq in 35:18, bq in 53:36, and ``gnd_lab_ground_valid``).
  ``gnd_lab_start`` moves the GROUND half, else the REFINING half, to LABELING. The plane,
  the band and the window are stable until the labeler's ``lab_done``.

* The ground scan port of the GROUND half (``gnd_scan_valid``,
  ``gnd_scan_row``) behaves as the label scan port: every request is accepted
  and its 16 entries return on ``sto_gscan_valid`` and ``sto_gscan_data`` (95
  bits per entry, entry q in bits 95 q + 94 to 95 q) two cycles later. It is
  connected to no half in any other state, and ``sto_gscan_valid`` stays low
  for a request made while no half is GROUND.

* A job is a valid-ready transfer from ``hem_ground`` to ``hem_cal``
  (``gnd_job_valid``, ``cal_gjob_ready``) with ``gnd_job_kind`` (0 pass 1, 1
  pass 2, 2 fused), ``gnd_job_sensor``, ``gnd_job_count`` (n),
  ``gnd_job_enough`` (n >= NMIN), ``gnd_job_held`` (bit 0 slope a, bit 1
  slope b, the input mask of pass 2, zero for pass 1) and ``gnd_job_sums``
  (ten 48-bit sums, S0 in bits 47:0, then Sx, Sy, Sz, Sxx, Sxy, Syy, Sxz,
  Syz, Szz). A fused job carries VS in ``gnd_job_planes`` and the held slopes
  of every sensor in ``gnd_job_held_all`` (sensor s in bits 2 s + 1 to 2 s),
  and its other fields are zero. The fields are stable while
  ``gnd_job_valid`` is high. ``cal_gjob_ready`` is high while the engine runs
  neither a job nor a step, and by the sequencing above it is never low for a
  step when a job is offered. ``cal_gjob_done`` pulses at the end of the job,
  with ``cal_gjob_valid`` (the pass gave a plane), ``cal_gjob_plane`` (hq,
  aq, bq as in ``gnd_lab_plane``), ``cal_gjob_held``, and after pass 2
  ``cal_gjob_words`` (``G_HEIGHT``, ``G_SLOPE_X``, ``G_SLOPE_Y``, ``G_VAR``,
  32 bits each, then eh in bits 143:128). After the fused job it holds
  ``cal_gjob_road`` (the eight road words in register order, ``ROAD_HEIGHT``
  in bits 31:0, ``ROAD_STAT`` with ``GATE_PASS`` zero), ``cal_gjob_suspect``,
  ``cal_gjob_ref`` and ``cal_gjob_rows`` (2 bits per sensor, Rg, bit 0 the
  row of φx). Fields that a job kind does not produce are zero. They hold
  from ``cal_gjob_done`` until the next ``gnd_job_valid`` is accepted.

* ``gnd_fused_done`` pulses in the cycle after the frame gate, the running
  means, the height averages and the road read-outs are written, with
  ``gnd_cal_rows`` (2 bits per sensor, Rg where ``ROWS`` is set, else zero)
  stable until the next ``frm_setup_start``. ``gnd_active`` is high from the
  cycle after ``frm_setup_start`` of a ground frame to the next
  ``frm_setup_start``, and ``gnd_rec_en`` shows that frame's ``GREC_EN`` over
  the same cycles. ``hem_cal`` starts the step after ``fus_done`` and, when
  ``gnd_active`` is high, after ``gnd_fused_done``.

* The frame controller raises ``frm_ego_valid`` of a ground frame only after
  ``gnd_fused_done`` and, when ``gnd_rec_en`` is high, ``dma_gnd_bresp``.
  ``hem_ground`` raises ``gnd_rec_valid`` after ``gnd_fused_done`` and once
  ``dma_wr_idle`` is high after the last ``lab_done`` of the frame (the
  ``SENSOR_COUNT``-th plus one for each sensor of ``fus_vote_out``), and holds ``gnd_rec_addr``, ``gnd_rec_beats`` (2 + ``SENSOR_COUNT``,
  3 to 8) and ``gnd_rec_data`` (1,024 bits, beat b in bits 128 b + 127 to 128
  b, beats past the last zero) until ``dma_gnd_rec_ready``. The record is
  copied at ``gnd_fused_done``. The DMA writes it as one burst between its
  other bursts, never inside one, after a ready calibration record and in
  either order with a ready filter record, and pulses ``dma_gnd_bresp`` at
  its write response with ``dma_gnd_bresp_err``. An error response also
  pulses ``dma_bresp_err`` with ``dma_bresp_ground`` and
  ``dma_err_bresp_inc``, so ``ERR_BRESP`` and ``AXI_ERR`` count it, and the
  frame controller sets bit 6 of ``FRAME_FLAGS``. ``hem_ground`` then sets
  ``GND_STATUS.WR_ERR`` and pulses the ``GND_WR_ERR`` increment.

* ``gnd_status`` is the ``GND_STATUS`` word, ``gnd_cnt_inc`` holds one
  increment pulse for each of ``GND_FRAMES`` (bit 0), ``GND_GATED`` (bit 1)
  and ``GND_WR_ERR`` (bit 2), ``gnd_readout`` holds ``G_HEIGHT`` to
  ``G_HEIGHT_ERR`` of every sensor (sensor s in bits 224 s + 223 to 224 s,
  ``G_HEIGHT`` lowest) and ``gnd_road`` the ten road words (``ROAD_HEIGHT``
  in bits 31:0). The road words, ``G_FLAGS`` bits 7:5 and every
  ``G_HEIGHT_ERR`` change in the same cycle. ``G_CAL`` comes from ``hem_cal``
  in ``cal_readout``.

* The ports of ``hem_ground`` are, with S = 6 sensors and E = 95 bits per
  entry:

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source, use and timing
     * - ``clk``, ``rst_n``
       - in
       - 1
       - Clock and synchronized reset.
     * - ``frm_commit``
       - in
       - 1
       - Accepted START, clears the read-outs.
     * - ``frm_setup_start``
       - in
       - 1
       - Takes the frame settings, and the clears act.
     * - ``reg_gnd_ctrl``, ``reg_gnd_window``, ``reg_gnd_gate1``,
         ``reg_gnd_gate2``, ``reg_gnd_band``, ``reg_gnd_fit``,
         ``reg_gnd_stray``, ``reg_gnd_frame_gate``
       - in
       - 32
       - Active ground configuration words.
     * - ``reg_gnd_rec_addr``
       - in
       - 40
       - Active ``GND_REC_ADDR``.
     * - ``reg_ground_z``, ``reg_mount_z``
       - in
       - 16, 16 S
       - Active ``GROUND_Z`` and ``MOUNT_Z`` of every sensor.
     * - ``reg_gnd_clear``, ``reg_gnd_clear_z``
       - in
       - S, 1
       - Clears of the last accepted START.
     * - ``cal_corr``, ``cal_corr_apply``
       - in
       - 48 S, 1
       - Corrections and their use, read in the cycle after
         ``frm_setup_start`` for the seed clear.
     * - ``reg_mode_3d``, ``reg_sensor_count``, ``reg_unfold_en``,
         ``reg_inlier_thr``, ``reg_vunamb``, ``frm_wrap_recip``
       - in
       - 1, 3, 1, 14, 16 S, 28 S
       - Frame settings for the stationary test, as the labeler takes them.
     * - ``hyp_lab_start``, ``hyp_lab_sensor``, ``hyp_lab_count``,
         ``hyp_lab_label_addr``, ``hyp_lab_skip``,
         ``hyp_lab_vel_valid``, ``hyp_lab_vel``, ``hyp_lab_3d``,
         ``hyp_lab_relabel``
       - in
       - 1, 3, 13, 40, 1, 1, 60, 1, 1
       - Hypothesis controller, a pulse with its fields.
     * - ``fus_vote_valid``, ``fus_vote_out``
       - in
       - 1, 6
       - Fusion's vote set, which tells how many relabel passes the fused
         job and the record wait for.
     * - ``gnd_ready``
       - out
       - 1
       - To the hypothesis controller in place of ``lab_ready``.
     * - ``gnd_half_take``
       - out
       - 1
       - To the store, REFINING to GROUND, the cycle after ``hyp_lab_start``.
     * - ``gnd_scan_valid``, ``gnd_scan_row``
       - out
       - 1, 8
       - Ground scan port request.
     * - ``sto_gscan_valid``, ``sto_gscan_data``
       - in
       - 1, 16 E
       - Ground scan port data, two cycles after the request.
     * - ``gnd_lab_start``, ``gnd_lab_sensor``, ``gnd_lab_count``,
         ``gnd_lab_label_addr``, ``gnd_lab_skip``,
         ``gnd_lab_vel_valid``, ``gnd_lab_vel``
       - out
       - 1, 3, 13, 40, 1, 1, 60
       - To the labeler and the store, in place of ``hyp_lab_*``, a pulse
         while ``lab_ready`` is high.
     * - ``gnd_lab_plane``, ``gnd_lab_ground_valid``,
         ``gnd_lab_band``, ``gnd_lab_window``
       - out
       - 54, 1, 32, 32
       - Final plane, band (``slope(AB)`` in bits 15:0, FB in 31:16) and
         window (as ``GND_WINDOW``) for the ``GROUND`` bit, stable to
         ``lab_done``.
     * - ``lab_ready``, ``lab_done``
       - in
       - 1
       - Labeler.
     * - ``gnd_job_valid``, ``gnd_job_kind``, ``gnd_job_sensor``,
         ``gnd_job_count``, ``gnd_job_enough``, ``gnd_job_held``,
         ``gnd_job_sums``
       - out
       - 1, 2, 3, 13, 1, 2, 480
       - Pass job to the engine, valid-ready.
     * - ``gnd_job_planes``, ``gnd_job_held_all``
       - out
       - S, 2 S
       - Fused job inputs, with ``gnd_job_valid``.
     * - ``cal_gjob_ready``, ``cal_gjob_done``, ``cal_gjob_valid``,
         ``cal_gjob_plane``, ``cal_gjob_held``, ``cal_gjob_words``,
         ``cal_gjob_road``, ``cal_gjob_suspect``, ``cal_gjob_ref``,
         ``cal_gjob_rows``
       - in
       - 1, 1, 1, 54, 2, 144, 256, S, S, 2 S
       - Engine results.
     * - ``gnd_active``, ``gnd_rec_en``, ``gnd_fused_done``,
         ``gnd_cal_rows``
       - out
       - 1, 1, 1, 2 S
       - To ``hem_cal`` and the frame controller.
     * - ``dma_wr_idle``
       - in
       - 1
       - Label writes of the frame are complete.
     * - ``gnd_rec_valid``, ``gnd_rec_addr``, ``gnd_rec_beats``,
         ``gnd_rec_data``
       - out
       - 1, 40, 4, 1,024
       - Ground record to the DMA.
     * - ``dma_gnd_rec_ready``, ``dma_gnd_bresp``,
         ``dma_gnd_bresp_err``
       - in
       - 1
       - DMA handshake and response.
     * - ``gnd_status``, ``gnd_cnt_inc``, ``gnd_readout``,
         ``gnd_road``
       - out
       - 3, 3, 224 S, 320
       - To the register file.

* The units that meet ``hem_ground`` have the ports below for it. A port that
  takes the place of one in the other hand-overs says so, and every other
  port has the name, width and timing given there. The store, ingest and DCU
  carry an entry of E = 95 bits (``HEM_ENTRY_GND_W``) with ``RANGE`` in bits
  94:79, and the fit side takes 79-bit entries (bits 78:0), so the scorer,
  the sampler and the refiner never see the range.

* Ground ports of ``hem_store``:

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source, use and timing
     * - ``dcu_ent_data``
       - in
       - E
       - Entry with the range in bits 94:79.
     * - ``gnd_half_take``
       - in
       - 1
       - REFINING half to GROUND.
     * - ``gnd_lab_start``
       - in
       - 1
       - Replaces ``hyp_lab_start``: GROUND half, else REFINING half, to LABELING.
     * - ``gnd_scan_valid``, ``gnd_scan_row``
       - in
       - 1, 8
       - Ground scan port request, always accepted.
     * - ``sto_gscan_valid``, ``sto_gscan_data``
       - out
       - 1, 16 E
       - Ground scan port data, two cycles later.
     * - ``sto_lscan_data``
       - out
       - 16 E
       - Entries with the range, which the labeler reads.
     * - ``sto_half_state``
       - out
       - 6
       - GROUND is 5.

* Ground ports of ``hem_ingest`` and ``hem_dcu``:

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source, use and timing
     * - ``ing_det_range``
       - out
       - 16
       - ``hem_ingest``: ``RANGE`` of the record, with ``ing_det_valid`` for
         every record, gated or not.
     * - ``ing_det_range``
       - in
       - 16
       - ``hem_dcu``: carried through the fixed latency beside the direction.
     * - ``dcu_ent_data``
       - out
       - E
       - ``hem_dcu``: entry with the range in bits 94:79.

* Ground ports of ``hem_hypctl``:

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source, use and timing
     * - ``gnd_ready``
       - in
       - 1
       - Replaces ``lab_ready``. ``hyp_lab_start`` pulses only while it is
         high.
     * - ``hyp_lab_3d``
       - out
       - 1
       - Effective mode of the sensor, with ``hyp_lab_start``.
     * - ``hyp_lab_relabel``
       - out
       - 1
       - Set with ``hyp_lab_start`` of a relabel pass.
     * - ``fus_vote_valid``, ``fus_relabel_valid``, ``fus_relabel_vel``
       - in
       - 1, 1, 360
       - Fusion's vote pulse and relabel velocities (see Relabel passes).

* Ground ports of ``hem_labeler``:

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source, use and timing
     * - ``gnd_lab_start``, ``gnd_lab_sensor``, ``gnd_lab_count``,
         ``gnd_lab_label_addr``, ``gnd_lab_skip``,
         ``gnd_lab_vel_valid``, ``gnd_lab_vel``
       - in
       - 1, 3, 13, 40, 1, 1, 60
       - Replace ``hyp_lab_*`` with the same meaning and timing.
     * - ``gnd_lab_plane``, ``gnd_lab_ground_valid``,
         ``gnd_lab_band``, ``gnd_lab_window``
       - in
       - 54, 1, 32, 32
       - Plane, band and window of the ``GROUND`` bit, stable from
         ``gnd_lab_start`` to ``lab_done``. With ``gnd_lab_ground_valid`` low
         the bit is zero.
     * - ``sto_lscan_data``
       - in
       - 16 E
       - Entries with the range.
     * - ``lab_ready``, ``lab_done``
       - out
       - 1
       - Also to ``hem_ground``.

* Ground ports of ``hem_dma_wr`` and of ``hem_dma``, which passes them
  through:

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source, use and timing
     * - ``gnd_rec_valid``, ``gnd_rec_addr``, ``gnd_rec_beats``,
         ``gnd_rec_data``
       - in
       - 1, 40, 4, 1,024
       - Ground record, held until ``dma_gnd_rec_ready``.
     * - ``dma_gnd_rec_ready``
       - out
       - 1
       - The record is taken, one cycle.
     * - ``dma_gnd_bresp``, ``dma_gnd_bresp_err``
       - out
       - 1
       - Write response of the record and its error.
     * - ``dma_bresp_ground``
       - out
       - 1
       - With ``dma_bresp_err`` for an error on the ground record.

* Ground ports of ``hem_regs``. ``reg_cfg_legal`` includes the
  ground checks of the legality rules, and ``ID`` reads ``HEM_ID_GROUND``:

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source, use and timing
     * - ``reg_gnd_ctrl``, ``reg_gnd_window``, ``reg_gnd_gate1``,
         ``reg_gnd_gate2``, ``reg_gnd_band``, ``reg_gnd_fit``,
         ``reg_gnd_noise``, ``reg_gnd_stray``, ``reg_gnd_suspect``,
         ``reg_gnd_frame_gate``
       - out
       - 32
       - Active ground configuration words.
     * - ``reg_gnd_rec_addr``
       - out
       - 40
       - Active ``GND_REC_ADDR``.
     * - ``reg_ground_z``, ``reg_gnd_cal_gate``
       - out
       - 16
       - Active ``GROUND_Z`` and ``GND_CAL_GATE``.
     * - ``reg_gnd_sigma``
       - out
       - 24
       - Active ``GND_SIGMA``, S16.
     * - ``reg_gnd_clear``, ``reg_gnd_clear_z``
       - out
       - S, 1
       - Clears of the last accepted START, levels from the cycle after
         ``frm_commit``.
     * - ``gnd_status``, ``gnd_cnt_inc``
       - in
       - 3, 3
       - ``GND_STATUS`` word and counter increments.
     * - ``gnd_readout``, ``gnd_road``
       - in
       - 224 S, 320
       - Plane and road read-outs.
     * - ``cal_readout``
       - in
       - 256 S
       - ``G_CAL`` in the eighth word.

* Ground ports of ``hem_frame_ctrl``:

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source, use and timing
     * - ``gnd_active``, ``gnd_rec_en``
       - in
       - 1
       - Ground frame and its ``GREC_EN``.
     * - ``gnd_fused_done``
       - in
       - 1
       - The ego record waits for it in a ground frame.
     * - ``dma_gnd_bresp``
       - in
       - 1
       - The ego record waits for it when ``gnd_rec_en`` is high.
     * - ``dma_bresp_ground``
       - in
       - 1
       - With ``dma_bresp_err``: ``WRITE_ERROR`` (bit 6) of ``FRAME_FLAGS``
         and ``frm_axi_err``.

* Ground ports of ``hem_cal``. It takes the ``reg_gnd_*`` and
  mount settings at ``frm_setup_start`` with its own, and ``cal_busy`` has
  the timing given in the other hand-overs:

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source, use and timing
     * - ``gnd_job_valid``, ``gnd_job_kind``, ``gnd_job_sensor``,
         ``gnd_job_count``, ``gnd_job_enough``, ``gnd_job_held``,
         ``gnd_job_sums``, ``gnd_job_planes``, ``gnd_job_held_all``
       - in
       - 1, 2, 3, 13, 1, 2, 480, S, 2 S
       - Jobs from ``hem_ground``.
     * - ``cal_gjob_ready``, ``cal_gjob_done``, ``cal_gjob_valid``,
         ``cal_gjob_plane``, ``cal_gjob_held``, ``cal_gjob_words``,
         ``cal_gjob_road``, ``cal_gjob_suspect``, ``cal_gjob_ref``,
         ``cal_gjob_rows``
       - out
       - 1, 1, 1, 54, 2, 144, 256, S, S, 2 S
       - Job handshake and results.
     * - ``gnd_active``, ``gnd_fused_done``, ``gnd_cal_rows``
       - in
       - 1, 1, 2 S
       - Ground frame, end of its fused job and the ground rows.
     * - ``reg_gnd_noise``, ``reg_gnd_suspect``
       - in
       - 32
       - Active ``GND_NOISE`` and ``GND_SUSPECT`` for the jobs.
     * - ``reg_gnd_sigma``, ``reg_gnd_cal_gate``
       - in
       - 24, 16
       - Active ``GND_SIGMA`` and ``GND_CAL_GATE`` for the step.
     * - ``reg_ground_z``, ``reg_mount_x``, ``reg_mount_y``,
         ``reg_mount_z``
       - in
       - 16, 16 S, 16 S, 16 S
       - Heights and positions for eh and the road height.
     * - ``cal_readout``
       - out
       - 256 S
       - ``G_CAL`` in bits 256 s + 255 to 256 s + 224.
     * - ``cal_rec_data``
       - out
       - 768
       - ``CAL_FLAGS`` bits 9:8 in bits 105:104 of each beat.

* Ground ports of ``hem_cal_engine``. ``hem_cal_state`` takes
  ``cal_res_gnd_updated`` and ``cal_res_gnd_gated``, gives the flags 10 bits
  wide and gives ``cal_st_gcal`` (32 S, ``G_CAL`` of every sensor):

  .. list-table::
     :header-rows: 1
     :widths: 30 8 14 48

     * - Port
       - Dir
       - Width
       - Source, use and timing
     * - ``eng_gjob_start``
       - in
       - 1
       - Pulse, a job is accepted. The job fields are stable to
         ``eng_gjob_done``.
     * - ``eng_gjob_kind``, ``eng_gjob_sensor``, ``eng_gjob_count``,
         ``eng_gjob_enough``, ``eng_gjob_held``, ``eng_gjob_sums``,
         ``eng_gjob_planes``, ``eng_gjob_held_all``
       - in
       - 2, 3, 13, 1, 2, 480, S, 2 S
       - Job fields, as ``gnd_job_*``.
     * - ``eng_gnd_noise``, ``eng_gnd_suspect``, ``eng_ground_z``,
         ``eng_mount``
       - in
       - 16, 12, 16, 48 S
       - Job settings of the frame, ``eng_mount`` with x, y and z of sensor s
         in bits 48 s + 47 to 48 s, x lowest.
     * - ``eng_gnd_frame``, ``eng_gnd_rows``, ``eng_gnd_sigma``,
         ``eng_gnd_gate``
       - in
       - 1, 2 S, 24, 16
       - Step of a ground frame: fetch the ground instructions, the rows of
         every sensor, sg and the gate angle.
     * - ``eng_gjob_done``, ``eng_gjob_valid``, ``eng_gjob_plane``,
         ``eng_gjob_held_out``, ``eng_gjob_words``, ``eng_gjob_road``,
         ``eng_gjob_suspect``, ``eng_gjob_ref``, ``eng_gjob_rows``
       - out
       - 1, 1, 54, 2, 144, 256, S, S, 2 S
       - Results, as ``cal_gjob_*``. The held slopes are
         ``eng_gjob_held_out``, because ``eng_gjob_held`` is the job's input
         mask.
     * - ``eng_res_gnd_updated``, ``eng_res_gnd_gated``
       - out
       - 1
       - With ``eng_res_valid``: an update with ground rows, gated ground
         rows.
     * - ``eng_busy``
       - out
       - 1
       - Also high while a job runs.

* ``hem_ground`` uses the include file ``rtl/include/hem_ground.vh`` (widths,
  job codes, flag bits, read-out and record fields) and
  ``rtl/include/hem_ground_program.vh`` (the engine programs of the three
  jobs, generated by ``rtl/include/gen_ground_program.py``, whose ``--check``
  option runs them against the ground model). The store entry's range field,
  the GROUND half state, the ``GROUND`` label bit and the registers are in
  ``hem_params.vh``, ``hem_formats.vh``, ``hem_states.vh`` and
  ``hem_regmap.vh``, and the ground bits of the calibration flags and
  ``G_CAL`` in ``hem_cal.vh``. The Huber table is the refiner's
  ``hem_huber_table.vh``.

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
   * - Each span is the smaller of two histogram grids half a bin apart
     - On one grid a flat scene about 0 degrees of elevation, or a narrow
       sector about the boresight, straddles a bin edge and gives a span of 1.
   * - Fusion solves the twist from the sensors that keep the prior, or from
       those that reject it, by a vote in which a confirming sensor counts
       twice
     - A truck that fills more than 7/8 of one radar's view rejects a correct
       prior on that radar, and its fit would otherwise enter the twist.
   * - The sensors left out by the vote, and the low-consensus sensors labeled
       against the prior, are read a second time from the last refinement on
       and labeled again after the twist solve, against the velocity that the
       twist predicts, or against their own velocity when their view is only
       turned
     - A sensor is labeled before fusion has seen the later sensors, so the
       labels of a radar that a truck fills would otherwise follow the truck,
       and those of a low-consensus radar the odometry's error. A radar whose
       mount yaw is a few degrees off judges its own returns correctly, while
       the prediction for its configured mount does not.
   * - Store state REFINING between FITTING and GROUND or LABELING, with a
       refine scan port of its own
     - The fit of the next sensor runs beside the refinement, which takes
       about 2,160 cycles per sensor off the frame, so that five relabel
       passes fit within the latency target.
   * - Without a prior, a failed yaw-rate pivot also holds the twist states
       that take a share of its information
     - A state measured only together with the yaw rate would otherwise carry
       the lever-arm velocity of a curve.
   * - The refiner's solves fail a pivot below 2\ :sup:`-10` of the trace, and a
       held horizontal state keeps the information projected onto the active
       states
     - The relative test cannot see a narrow sector about a vehicle axis, and
       a zeroed held row hands fusion the other states solved as if the held
       value were exact.
   * - Mount-yaw monitor against a twist without the sensor
     - The full twist absorbs the sensor's own error.
   * - The refiner solves for the correction to the previous estimate
     - The right-hand side stays within the inlier window, so a few 18x18
       products keep the accumulators exact and a short floating-point solve is
       enough.
   * - The refiner's right-hand sums take a residual two bits finer than the
       scorer's, and their terms two more bits
     - Fusion carries a refined vz about 15 times over to the vehicle origin
       from radars far ahead of it, and the scorer's residual unit alone then
       exceeds the fused vz limit.
   * - A fixed floating-point format for the LDL\ :sup:`T` solves
     - The twist, its covariance and the monitor span many orders of magnitude,
       and exact operation rules let the model match the RTL bit for bit.
   * - Exact quotients (wrap, Cramer) with a correction step
     - The result does not depend on the reciprocal's last bits, so the
       model can define it by its mathematics.
   * - The measurement queue entry is taken at START, where lateness and a
       full queue are decided
     - The frame time is known at START, and a decision there never depends
       on when the frame's twist arrives.
   * - ``KF_EN``, ``OUT_EN`` and the gap limit of the sample check act from
       the START, every other filter setting from the frame time of its
       measurement
     - A sample is judged when it arrives, before any measurement covers it.
   * - Velocities kept as exact 48-bit fixed-point sums
     - The 30-bit float sum of the plan drifts by about 1/1024 m/s in 30 s
       without an update, and the fixed-point sum does not drift.
   * - No re-propagation after a rejected or not-applied measurement
     - Every output beat then depends only on the samples and on the update
       count it carries.
   * - The ``REJECT_MAX``-th rejection makes the filter uninitialized at once
     - Its state has failed the gate that many times, so its output beats stop
       until the next measurement initializes it.
   * - Initialization by an update of a prior state, centred on the twist
       words, instead of taking the twist words as the state
     - The twist words hold a failed yaw rate at its fallback, so a single
       radar in a turn would give a wrong vy that every later update rejects.
       The update with the gyro resolves it.
   * - The calibration settings are taken when the frame's mount matrices
       start, and the clears of a START act there
     - A START during a step changes the active copies at once, and the step
       must still see its own frame. Clearing at the START itself would drop
       the step's result for a sensor after the clear.
   * - ``CAL_EN`` clear applies no correction, whatever ``CORR_EN`` holds
     - With calibration disabled every output is as without calibration.
   * - A change of ``MOUNT_PITCH`` or ``MOUNT_ROLL`` clears the monitor average
       only when ``CAL_EN`` is set
     - The monitor average keeps its earlier behaviour with calibration
       disabled.
   * - The calibration record is copied at the end of the step
     - Its beats then never depend on when the DMA takes them.
   * - A GROUND half has a scan port of its own
     - While a sensor is in GROUND, the next sensor's fit holds the fit scan
       port and the previous sensor's labels can hold the label scan port.
   * - Suspect planes are removed one at a time, the worst first, each plane
       judged against the mean of the other planes left
     - A radar off by 2 degrees among four moves the mean of all planes by
       0.5 degree, so a single test against that mean marks every radar or
       lets a smaller error into the references. Against a mean that
       includes it, a mis-mounted radar with most of the slope information
       pulls the mean to itself and a correct radar is marked instead.
   * - A suspect keeps its reference and its ground rows
     - A radar marked because it is mis-mounted must still be corrected. Its
       own gate ``GND_CAL_GATE`` keeps out a plane that is wrong by more.
   * - The road height comes from each plane's height at its radar, carried
       to the origin along the road plane's slopes
     - A radar's own tilt moves its distant points by the tilt times the
       distance, but not its height under it.
   * - The frame gate compares the road plane's slopes only
     - The ground rows use only slopes, and the body's heave under braking
       changes the height without tilting the planes.
   * - A plane with a held slope leaves the seed unchanged, and a plane that
       is not valid removes it only after ``SEED_HOLD`` such frames in a row
     - A slope held at zero would seed the next frame's gate at the nominal
       attitude of a mis-pitched radar, and a single sparse frame would bring
       back the nominal plane and its capture of a guardrail.
   * - The sensor's ``CAL_CLEAR`` bit also clears its ground state
     - One clear bit per radar covers every learned mount value.
   * - No interrupt status bit for the ground unit
     - The ground record is written before the ego record, so ``FRAME_DONE``
       covers it.
