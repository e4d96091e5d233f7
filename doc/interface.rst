Hronov-EME interface specification
===================================

Hronov-EME estimates the ego-motion of a vehicle from up to six radars. For every
frame it reads a descriptor table and each sensor's detection list over its AXI4
master, fits each sensor's velocity, writes one label per detection back to memory,
writes one ego record, and raises a level interrupt. Beside the frames, a twist
filter fuses an IMU sample stream with the twist of every frame, gives a filtered
twist for every sample on an output stream and writes one filter record per
frame. The block can also estimate the mount error of every radar while the car
drives and correct the mount angles with it. It can also fit the road surface
seen by each radar, mark road returns in the labels, and give the calibration
each radar's pitch and roll against the others. Software configures it over APB4. This document specifies everything that can be seen at the ports, in the
registers and in memory. The arithmetic behind the results is given to the bit in
the Hronov-EME microarchitecture specification.

Clock and reset
---------------

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``. The APB slave and the AXI master run on ``clk``. The reset is asserted
asynchronously and released through a two-flop synchronizer. The block's
registers first change at the third rising edge of ``clk`` after ``rst_n``
rises, so ``pready`` and ``s_imu_tready`` first go high after that edge, and an
APB access whose setup phase lies in reset takes one wait state.

While the synchronized reset is asserted:

* ``pready`` is low, so no APB transfer completes,
* ``m_axi_arvalid``, ``m_axi_awvalid`` and ``m_axi_wvalid`` are low,
* ``m_axi_rready`` and ``m_axi_bready`` are low,
* ``irq`` is low,
* ``s_imu_tready`` and ``m_kf_tvalid`` are low.

There is one reset domain, so a reset always resets the whole block. Every
register returns to its reset value, the frame in progress is abandoned, and the
block forgets every AXI transaction in flight. It will not accept the outstanding
read data or write responses of those transactions, and it will not send the
remaining write data of a burst whose address was accepted. The interconnect and
the memory behind it must therefore be reset together with the block. An APB
access that starts in the first cycle after the block leaves reset completes
normally.

After reset the twist filter is disabled and uninitialized, it has no time
origin, and its sample ring, measurement queue, input FIFO and output FIFO are
empty. The IMU source must be reset with the block or must tolerate the beats
it offered before the reset being lost, and the consumer of the output stream
sees no beat that was queued before the reset.

After reset the calibration state of every sensor (information, estimate,
correction, flags and counters) is zero and no calibration step runs.

After reset no sensor has a ground seed, every height average and both running
means of the road plane are zero, and the ground unit is disabled.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 360 MHz target.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``paddr``
     - in
     - 12
     - APB4 byte address. Bits 1:0 are ignored.
   * - ``pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes. A register byte is written only where its strobe is set,
       but a write to a counter clears it whatever its strobes (see Counters
       and read-outs).
   * - ``pprot``
     - in
     - 3
     - APB4 protection. Accepted and ignored.
   * - ``prdata``
     - out
     - 32
     - APB4 read data, zero for writes and for unmapped addresses.
   * - ``pready``
     - out
     - 1
     - High in every access phase once the block is out of reset, so every
       access takes two cycles. The first access may take one wait state (see
       Clock and reset).
   * - ``pslverr``
     - out
     - 1
     - Asserted with ``pready`` for an unmapped address and for a write to a
       read-only register. The write has no effect.
   * - ``m_axi_ar*``
     - out
     - 
     - Read address: ``arid`` (4, always 0), ``araddr`` (40), ``arlen`` (8, at most
       15), ``arsize`` (3, always 4), ``arburst`` (2, always INCR),
       ``arcache`` (4, always 0011), ``arprot`` (3, always 000), ``arvalid``.
   * - ``m_axi_arready``
     - in
     - 1
     - Read address ready.
   * - ``m_axi_r*``
     - in
     - 
     - Read data: ``rid`` (4, ignored), ``rdata`` (128), ``rresp`` (2), ``rlast``,
       ``rvalid``.
   * - ``m_axi_rready``
     - out
     - 1
     - Read data ready.
   * - ``m_axi_aw*``
     - out
     - 
     - Write address: ``awid`` (4, always 0), ``awaddr`` (40), ``awlen`` (8, at most
       15), ``awsize`` (3, always 4), ``awburst`` (2, always INCR),
       ``awcache`` (4, always 0011), ``awprot`` (3, always 000), ``awvalid``.
   * - ``m_axi_awready``
     - in
     - 1
     - Write address ready.
   * - ``m_axi_w*``
     - out
     - 
     - Write data: ``wdata`` (128), ``wstrb`` (16), ``wlast``, ``wvalid``.
   * - ``m_axi_wready``
     - in
     - 1
     - Write data ready.
   * - ``m_axi_b*``
     - in
     - 
     - Write response: ``bid`` (4, ignored), ``bresp`` (2), ``bvalid``.
   * - ``m_axi_bready``
     - out
     - 1
     - Write response ready.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set.
   * - ``s_imu_tdata``
     - in
     - 128
     - IMU sample beat, see IMU and filter streams.
   * - ``s_imu_tvalid``
     - in
     - 1
     - IMU sample valid.
   * - ``s_imu_tready``
     - out
     - 1
     - IMU sample ready. Also high while the filter is disabled, when beats are
       accepted and discarded.
   * - ``m_kf_tdata``
     - out
     - 128
     - Filter output beat, see IMU and filter streams.
   * - ``m_kf_tvalid``
     - out
     - 1
     - Filter output valid.
   * - ``m_kf_tready``
     - in
     - 1
     - Filter output ready.

AXI4 master
-----------

Every transfer is 16 bytes wide (``arsize`` and ``awsize`` are 4) and every
address is 16-byte aligned. Bursts are INCR, at most 16 beats long, and never
cross a 4 KB boundary. The block uses ID 0 for every read and every write, so the
memory returns read data and write responses in request order. At most 16 read
bursts are outstanding. Once a list is streaming, ``m_axi_rready`` stays high,
because the ingest path never stalls. Writes are issued in order, and the block
may present the write data of a burst before or after its address is accepted.

A response of SLVERR or DECERR is an error. Read error beats are accepted and
their data is discarded. EXOKAY is treated as OKAY.

IMU and filter streams
----------------------

Both streams follow the AXI4-Stream handshake. A beat transfers in a cycle in
which ``tvalid`` and ``tready`` are both high, and the source holds ``tdata``
stable while ``tvalid`` is high and ``tready`` is low. The streams have no
``tlast``, ``tkeep`` or ``tuser``.

The IMU source sends one sample per beat, in time order, in the vehicle frame
at the vehicle origin (x forward, y left, z up, as the ego record). The system
compensates the IMU's own lever arm and alignment before the block.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Description
   * - 31:0
     - ``TIMESTAMP``
     - Sample time, unsigned, in ticks of ``KF_TICK``. Wraps modulo
       2\ :sup:`32`.
   * - 47:32
     - ``FX``
     - Specific force along x, signed, 2\ :sup:`-10` m/s\ :sup:`2`.
   * - 63:48
     - ``FY``
     - Specific force along y, as ``FX``.
   * - 79:64
     - ``FZ``
     - Specific force along z, as ``FX``. A level vehicle at rest reads about
       +9.81 m/s\ :sup:`2`.
   * - 95:80
     - ``GX``
     - Roll rate about x, signed, 2\ :sup:`-8` deg/s.
   * - 111:96
     - ``GY``
     - Pitch rate about y, as ``GX``.
   * - 127:112
     - ``GZ``
     - Yaw rate about z (counter-clockwise seen from above), as ``GX``.

The rates follow the right-hand rule about their axes, so a positive pitch rate
lowers the nose, as the ego record's ``PITCH_RATE`` does.

``s_imu_tready`` is high while the filter is disabled, and every beat is then
accepted and discarded. While the filter is enabled it is low only while the
input FIFO of four beats is full. This happens while an update and its
re-propagation occupy the filter, for up to 100,000 cycles, and while the
sample ring is full and the anchor is held at a frame time (see Limits). The
source must be able to wait that long. The steps that bring the anchor to a
frame time never hold the stream off, because the filter steps every accepted
sample's current state before the next anchor step.

The filter sends one output beat for every accepted sample while ``KF_EN`` and
``OUT_EN`` are set and the filter is initialized. The beat gives the current
state after the step to that sample.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Description
   * - 31:0
     - ``TIMESTAMP``
     - Timestamp of the sample.
   * - 49:32
     - ``VX``
     - Forward velocity, signed, 2\ :sup:`-10` m/s, saturated.
   * - 67:50
     - ``VY``
     - Lateral velocity, as ``VX``.
   * - 85:68
     - ``VZ``
     - Vertical velocity, as ``VX``.
   * - 103:86
     - ``YAW_RATE``
     - Sample yaw rate less the filter's yaw-rate bias, signed,
       2\ :sup:`-10` deg/s, saturated.
   * - 121:104
     - ``PITCH_RATE``
     - Sample pitch rate less the filter's pitch-rate bias, as ``YAW_RATE``.
   * - 127:122
     - ``UPDATES``
     - Number of applied measurements the state includes, modulo 64.

The beats pass an output FIFO of eight beats. A beat that finds it full is
dropped and counted in ``KF_OUT_DROP``, so a slow consumer never stops the
filter. Beats already in the FIFO are delivered even after ``OUT_EN`` or
``KF_EN`` has been cleared.

Frame sequence
--------------

A frame runs as follows.

1. Software writes the configuration registers and then writes 1 to
   ``CTRL.START``.
2. If the block is idle and the configuration is legal, every shadow register is
   copied to its active copy and the frame starts. Otherwise the START is
   refused, as described under Errors.
3. The block spends a few hundred cycles computing per-sensor constants from the
   active configuration (mount rotations and unfolding reciprocals).
4. It reads the descriptor table in one burst of ``SENSOR_COUNT`` beats from
   ``DESC_ADDR``. The first handshake on the read address channel starts the
   frame cycle count (``FRAME_CYCLES``).
5. Sensors 0 to ``SENSOR_COUNT`` - 1 are then processed in order. Each sensor's
   list is read, fitted, refined, fitted to the road when the ground unit is
   active (see Ground plane and vertical mount) and labeled. The labels of
   sensor s are written before those of sensor s + 1. Reading the list of
   sensor s + 1 overlaps fitting sensor s, and refining and labeling sensor
   s overlap fitting sensor s + 1.
6. After the last sensor is refined, the block fuses the sensor fits into the
   vehicle twist and updates the mount-yaw monitor. Beside this, the list of
   each sensor of the relabel set (``TWIST_STATUS`` bits 29:24, see Relabel
   set below) is read again, in ascending sensor order, and once the twist
   is solved its labels are written again at its ``LABEL_ADDR``, judged
   against its relabel velocity. In a
   ground frame its ground passes run again in the same pass. After that and the write
   response of the last label burst of the frame, it writes the ego record to
   ``EGO_ADDR`` as one burst of 8 beats. In a ground frame the ego record
   also waits for the ground unit's fused job and for the write response of
   the ground record.
7. After the write response of the ego record, ``FRAME_COUNT`` is incremented,
   ``FRAME_CYCLES`` is updated, ``STATUS.BUSY`` clears and
   ``IRQ_STATUS.FRAME_DONE`` is set.

The outputs of a frame depend only on the active configuration and on the memory
contents. They are bit-identical whatever the latency and backpressure of the
memory.

Twist filter
------------

The twist filter estimates vx, vy, vz, roll, pitch, three accelerometer biases
and the gyro biases of pitch rate and yaw rate from the IMU samples, and corrects
them with the twist of every frame. It runs beside the frames and never delays
an ego record or ``FRAME_DONE``. Its arithmetic is given to the bit in the
Hronov-EME microarchitecture specification.

The filter keeps two states. The anchor (state and covariance) stands at the
frame time of the last measurement, or at the last sample it has stepped
through. The current state (no covariance) steps with every accepted sample and
feeds the output stream and the snapshot registers. Every accepted sample is
also kept in a sample ring of 512 entries until the anchor has passed it.

A frame runs through the filter as follows, when ``KF_EN`` is set in the active
copy.

1. At the accepted START the frame's measurement takes an entry of the
   two-entry measurement queue with the active ``KF_FRAME_TIME``,
   ``KF_REC_ADDR`` and every other filter setting. Lateness is decided here.
2. The anchor steps through the ring samples up to the frame time as they
   arrive, with a partial step over the part of a sample's interval that ends
   at the frame time, and is then held there.
3. When the frame's twist solve has finished, its information joins the entry.
4. Once the anchor stands at the frame time and the information is in, the
   filter applies the measurement (or initializes from it).
5. The current state is recomputed from the new anchor through the ring
   samples after the frame time. This gives no output beats.
6. After the frame's ego record, the filter record is written at the captured
   address, and ``IRQ_STATUS.FILTER_DONE`` is set after its write response.

Measurements are processed in START order, and each one that is neither
dropped nor flushed writes exactly one filter record.

Times and samples
~~~~~~~~~~~~~~~~~

Times are IMU ticks. Two times are compared by their difference modulo
2\ :sup:`32` read as a signed 32-bit number, so t is after u when t - u is
positive. Times must therefore stay within 2\ :sup:`31` ticks of each other.

Every beat taken while the filter is enabled is judged in this order against
the previous accepted sample (time p) and the anchor (time a). ``KF_GAP`` is
read from the active copy when the beat is judged.

.. list-table::
   :header-rows: 1
   :widths: 35 50 15

   * - Condition
     - Outcome
     - Counter
   * - No time origin (after reset, after a START that enables the filter)
     - The sample becomes the time origin (p and a take its time). It is not
       stored and gives no beat.
     - none
   * - The difference t - p has a magnitude above ``KF_GAP``
     - Time-base reset. Every queued measurement is flushed, the ring is emptied,
       the filter becomes uninitialized, and the sample becomes the new time
       origin.
     - ``KF_TB_RESET``
   * - t is not after p, or not after a
     - The sample is dropped.
     - ``KF_DROP_SAMPLE``
   * - Otherwise
     - The sample is accepted. It enters the ring, the current state steps to
       it and, when the filter is initialized and ``OUT_EN`` is set, an output
       beat follows.
     - ``KF_SAMPLES``

A sample's specific force and rates apply over the interval that ends at its
timestamp and starts at the previous accepted sample.

Measurements
~~~~~~~~~~~~

A START that is accepted with ``KF_EN`` set in the new active copy gives a
measurement, judged in this order:

* When both queue entries are taken, the measurement is dropped. ``KF_MEAS_DROP``
  counts it, ``IRQ_STATUS.FILTER_ERR`` is set, and no filter record is written
  for the frame.
* When the filter has no time origin, the measurement is queued and is not
  applied. Its record has ``UNINIT`` set and zero state words.
* When ``KF_FRAME_TIME`` is not after the anchor, or not after the frame time of
  a queued measurement that is not late and was queued with a time origin, the
  measurement is late.
  ``KF_LATE`` counts it and ``IRQ_STATUS.FILTER_ERR`` is set. It is queued and
  never applied, and its record has ``LATE`` set and zero state words.
* Otherwise it is queued for an update. From now on the anchor does not advance
  past its frame time. ``KF_STATUS.HOLD`` is set while the anchor stands at
  that frame time and waits.

The queue is processed in START order. A late measurement, or one queued
without a time origin, is processed as soon as its turn comes and the frame's
twist solve has finished, without moving the anchor. Any other measurement is
processed once the anchor stands at its frame time and the frame's twist solve
has finished. A measurement leaves the queue when it has been processed, and
its record then waits for the frame's ego record. While the filter is
uninitialized the anchor still moves through the samples, without arithmetic.

.. list-table::
   :header-rows: 1
   :widths: 30 55 15

   * - Filter state and result
     - Outcome
     - Counter
   * - Uninitialized, ``TWIST_VALID`` set and vx and vy measured (their pivots
       passed)
     - The filter is initialized by an update of a prior state (the frame's
       velocity words, ``KF_ATT_INIT``, zero biases and the initial
       variances), without a gate test. Flags
       ``INIT`` and
       ``APPLIED``, and ``REINIT`` when the filter was uninitialized by
       rejections.
     - ``KF_UPDATES``
   * - Uninitialized otherwise
     - Not applied, the filter stays uninitialized. Flag ``UNINIT``.
     - none
   * - Initialized, the normalized innovation square (NIS) not above
       ``KF_GATE``
     - The update is applied. Flag ``APPLIED``.
     - ``KF_UPDATES``
   * - Initialized, NIS above ``KF_GATE``
     - Rejected, the state is unchanged. Flag ``REJECTED``. The
       ``REJECT_MAX``-th rejection in a row also makes the filter
       uninitialized (flag ``UNINIT``), so the next measurement initializes it.
     - ``KF_REJECT``

Every update uses the radar only along the twist directions whose pivots passed
in the frame's twist solve, taken before any fallback. When vz has no radar
information (2-D mode, or a vz held or failed in 3-D), a pseudo-measurement
vz = 0 with variance ``KF_R_VZ`` is added (flag ``PSEUDO_VZ``). The update count
in the output beats and records counts the applied measurements since reset.

Settings. The settings of a START are latched with its measurement. The update
uses the measurement's own settings, and the anchor's steps after its frame
time use them until the next measurement that reaches the anchor. The current
state uses the ``KF_TICK`` of the last applied measurement. Only
``KF_EN``, ``OUT_EN`` and the ``KF_GAP`` of the sample check take effect at the
START itself. A changed noise setting therefore never depends on when the
samples arrived.

Timeout. The timeout waits for the IMU, never for the filter's own work. It
counts the cycles in which the measurement is the oldest in the queue, is not
late, was queued with a time origin, has its information in, and no sample at
or after its frame time has been taken from the stream. A measurement behind
the oldest one does not count, even while the oldest is late and waits for the
record buffer. When the count reaches the measurement's ``KF_TIMEOUT``
(nonzero), the anchor steps through the ring samples before the frame time
and then extrapolates to the frame time from the newest of them. The
extrapolation covers at most ``KF_GAP`` ticks, but the anchor time becomes the
frame time. The update then runs as above, with flag ``TIMEOUT``, and
``KF_TIMEOUTS`` counts it. Samples that arrive later with a time not after the
frame time are dropped. Whether a sample at or after the frame time that is
taken in the cycle in which the count reaches ``KF_TIMEOUT`` still stops the
timeout is free.

Disabling. A START accepted with ``KF_EN`` clear in the new active copy, while
it was set, flushes every queued measurement whose update has not completed.
``KF_FLUSH`` counts each one, ``IRQ_STATUS.FILTER_ERR`` is set, and no record
and no ``FILTER_DONE`` follow for it. A record already computed is still
written. Which measurements have completed before a disabling START depends on
the timing of the stream. The ring and the input FIFO are emptied, the filter
becomes uninitialized, and the time origin is cleared. A time-base reset flushes the
queue in the same way.

Filter record and snapshot
~~~~~~~~~~~~~~~~~~~~~~~~~~

The filter record is written as one burst of 4 beats at the ``KF_REC_ADDR``
captured at the measurement's START, only after the write response of that
frame's ego record. It may fall between label bursts of the next frame, never
inside a burst. ``IRQ_STATUS.FILTER_DONE`` is set after its write response,
also for an error response. A write error on it counts in ``KF_WR_ERR``, sets
``KF_STATUS.WR_ERR`` and ``IRQ_STATUS.FILTER_ERR``, and changes no frame flag,
no ``ERR_BRESP`` and no ``AXI_ERR``.

A read of ``KF_SNAP_TIME`` latches the current state between two of its steps
and returns the timestamp of its last sample. ``KF_SNAP_VX`` to
``KF_SNAP_UPDATES`` then return the latched values until the next read of
``KF_SNAP_TIME``. While the filter is uninitialized the latched state words
read zero.

Limits
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Limit
     - Value
     - Beyond it
   * - Samples between a frame time and the completion of its update, and
       between one update and the next START's frame time
     - below 512 (the IMU rate times the frame period plus the radar data
       delay, for example 2 kHz with 250 ms)
     - A held anchor with a full ring holds the stream off with
       ``s_imu_tready``. An anchor that is not held steps through the oldest
       sample of a full ring (``KF_RING_ADV``), and a later frame time before it
       is late.
   * - Measurements waiting for their update
     - 2
     - The next measurement is dropped (``KF_MEAS_DROP``).
   * - Filter engine time
     - under 1,500 cycles for an anchor step, under 100,000 cycles for an
       update with 512 re-propagated steps
     - These are limits of the design, not of the use. They set how long
       ``s_imu_tready`` can stay low.
   * - Roll and pitch
     - within 0.35 rad (20 degrees)
     - The trigonometric polynomials lose accuracy.
   * - Timestamps
     - within 2\ :sup:`31` ticks of each other
     - Comparisons wrap.

Ordering
~~~~~~~~

Every filter record is bit-identical for the same IMU sample sequence, the same
sequence of accepted STARTs with their frame times and filter settings, and the
same frame results, whatever the latency and backpressure of the memory, the
timing of the IMU stream against the STARTs, and ``m_kf_tready``. This holds as
long as:

* no measurement is dropped for a full queue,
* no timeout fires (``KF_TIMEOUTS`` does not change),
* no ring advance happens (the ring limit of the Limits table holds),
* no time-base reset and no START that disables the filter happens while a
  measurement is queued,
* at least one sample is accepted between the START that enables the filter
  and the next START,
* ``KF_GAP`` does not change while samples near the gap limit arrive.

The rest is free. The output stream reflects the updates that were applied
before each sample was stepped, which depends on timing, so every beat carries
its ``UPDATES`` count. Under the same conditions, the values of a beat depend
only on its sample and on the applied measurements that its count includes,
because the current state is recomputed only after an applied measurement. A
consumer that needs the state of a given update takes the first beat with that
count. Which samples near an initialization or a rejection that makes the
filter uninitialized get a beat, which beats are dropped for a full output
FIFO, the snapshot values, the cycle of ``FILTER_DONE`` and the pattern of
``s_imu_tready`` are also free.

Mount autocalibration
---------------------

When ``CAL_EN`` is set, the block estimates after every frame the mount error
of each radar in yaw, pitch and roll. The mount error is the set of small
angles by which the actual mount of the radar is turned from the one given by
its ``MOUNT_YAW``, ``MOUNT_PITCH`` and ``MOUNT_ROLL`` registers, with the
signs of those registers. When ``CORR_EN`` is also set, the block keeps a
correction c per sensor that follows the estimate, and adds it to the mount
angles of the following frames. The arithmetic is given to the bit in the
Hronov-EME microarchitecture specification.

Estimate
~~~~~~~~

A misaligned radar sees the world turned, so its fitted velocity differs by a
rotation from the velocity that a twist without it predicts for it. The
reference of sensor s is the prediction that the mount-yaw monitor uses for
the update of the average of s: the twist solved from the usable sensors
without s, the suspect and the flagged sensors, or the prior twist when those
sensors leave vx, vy or yaw rate open. Each sensor keeps an estimate
δ̂ in information form with exponential forgetting, and every frame in which
the sensor is updated adds the residual of its fitted velocity against the
reference.

Which axes a drive reveals depends on the layout and the motion. Yaw is seen
whenever the car moves. The rotation about the vehicle y axis needs 3-D mode,
and the rotation about the vehicle x axis needs lateral velocity at the
sensor. For a corner radar the pitch and roll axes both project onto the
vehicle x and y axes, so straight driving sees only one combination of them.
Telling roll apart, and the pitch and roll of a radar turned away from the
car's axis, needs several m/s of lateral or vertical velocity at the sensor
held for minutes, so they are not observed in ordinary driving. The estimate
is a ridge solve anchored at the correction, so a combination of axes that the
drive has not excited stays near c. An axis is marked observed only when the
variance of its estimate is below ``CAL_VAR_THR`` and the drive, not the
anchor, decides its estimate. On a radar with a mount pitch the roll axis has a
vertical component, and the observed test still marks its yaw observed. A rotation common to every sensor
looks like lateral velocity of the car. It cannot be observed from references
formed from other sensors, and only a prior reference sees it.

A configured sensor is updated in a frame when all of these hold:

* it is usable in the twist (not missing, not low-consensus),
* it has a reference, which needs ``PRIOR_VALID`` or at least four usable
  sensors, as the monitor does,
* the reference is not the prior while the lateral acceleration of the prior
  (``PRIOR_SPEED`` times ``PRIOR_YAW``) is at or above ``CAL_ALAT``, because
  sideslip in a turn (about 1 degree at 0.3 g) would enter the yaw estimate,
* the predicted horizontal speed of the sensor is above the monitor's
  ``MIN_SPEED``,
* the misfit of the residual against the current estimate is at most the gate
  angle ``CAL_GATE`` times the predicted speed. A larger misfit rejects the
  sensor for the frame, and ``CAL_REJECTS`` counts it. The gate lets a mount
  error of a few degrees in at any speed, and keeps out a wrong fit, which is
  off by tens of degrees.

The vertical component of the residual is used only in 3-D mode, for a sensor
fitted in 3-D, against a reference from sensors whose twist solve had vz and
pitch rate. Otherwise only the horizontal components are used. A sensor that
is not updated keeps its whole state, forgetting included.

In a ground frame a sensor can also be updated by its ground rows, which have
conditions of their own (see Ground plane and vertical mount). A sensor whose
velocity rows are rejected at the gate, or which is not updated by the list
above, is then still updated when its ground rows pass their gate.

Correction
~~~~~~~~~~

At the end of an update with ``CORR_EN`` set, every observed axis of c moves
toward the estimate clamped to ``LIMIT`` in magnitude, by at most ``STEP``.
Axes that are not observed keep their c. A c above a newly lowered ``LIMIT``
therefore returns by ``STEP`` per update once its axis is observed. Every
update with ``CORR_EN`` set sets or clears the ``LIMIT`` flag of the sensor,
and an update with ``CORR_EN`` clear clears it. It is set when the
estimate of an observed axis exceeds ``LIMIT`` by more than four standard
deviations of the estimate, or when the magnitude of c exceeds ``LIMIT`` on
any axis. A noisy estimate near a small ``LIMIT`` (even 0) therefore does not
set it.

At an accepted START with ``CAL_EN`` and ``CORR_EN`` set in the new active
copy, c of every sensor is added to its active ``MOUNT_YAW``, ``MOUNT_PITCH``
and ``MOUNT_ROLL`` (modulo 2\ :sup:`16`) before the mount matrices are
computed. The corrected angles are in use for the whole frame: the
vehicle-frame directions, and so the fits, labels and twist, follow them, and
``R_YAW_ERR`` measures the error left after the correction. A sensor whose
``LIMIT`` flag is set when the mount matrices are computed gets
``MOUNT_MISALIGNED`` in that frame. With ``CORR_EN`` clear c is held and
unused. With ``CAL_EN`` clear no correction is applied, whatever ``CORR_EN``
holds.

Frame sequence
~~~~~~~~~~~~~~

A frame runs through the calibration as follows when ``CAL_EN`` is set in its
active copy.

1. The calibration settings of the frame are taken with the rest of the active
   copy at the accepted START. They apply to this frame's step, even when a
   later START changes the active copy while the step runs.
2. After the twist solve and the monitor of the frame, and in a ground frame
   after the ground unit's fused job, the step updates the configured sensors
   in ascending order. It runs beside the ego record, and
   neither the ego record nor ``FRAME_DONE`` waits for it.
3. When ``REC_EN`` is set, the calibration record is written at the
   ``CAL_REC_ADDR`` captured at the START, after the end of the step and after
   the write response of the frame's ego record. ``IRQ_STATUS.CAL_DONE`` is set
   after its write response, also for an error response. With ``REC_EN``
   clear, ``CAL_DONE`` is set at the end of the step.

A START accepted while the step of the previous frame runs copies the shadow
registers at once, as always, and sets ``BUSY``. Its mount matrices and its
descriptor read wait for the end of the step, and ``CAL_STATUS.HOLD`` is set
meanwhile. The correction of a step therefore always applies from the next
START. The wait takes under 4,000 cycles, or under 5,000 with ground rows, and
occurs only when software restarts at once. It lies before the first read address handshake, so it is
outside ``FRAME_CYCLES``.

Clearing
~~~~~~~~

The calibration state of a sensor (information, estimate, correction, flags
and counters) is cleared by reset, by an accepted START that changes the value
of its ``MOUNT_YAW``, ``MOUNT_PITCH`` or ``MOUNT_ROLL`` from the previous
active copy, and by an accepted START with the sensor's bit set in
``CAL_CLEAR``. These STARTs clear the state whatever ``CAL_EN`` holds. The
clear acts when the mount matrices of that START are computed, so after a step
that is still running, and the frame uses c = 0 for the sensor. When ``CAL_EN``
is set in the new active copy, the same STARTs also clear the monitor average
of the sensor. With ``CAL_EN`` clear the monitor average is cleared by a change
of ``MOUNT_YAW`` only. A change of c never clears the monitor average.

Reset clears the learned angles, so software that keeps a calibration over a
power cycle reads ``CAL_CORR`` and adds it to the mount registers, which also
clears the state of that sensor.

With ``CAL_EN`` clear no step runs, no calibration record or ``CAL_DONE``
follows the frame, the state is held apart from the clears above, and every
other output is the same as without calibration.

Ordering
~~~~~~~~

The steps, the calibration state, its read-outs and the calibration records
depend only on the sequence of accepted STARTs with their active copies and on
the memory contents of the frames. They are bit-identical whatever the latency
and backpressure of the memory and the timing of the STARTs. The cycle of
``CAL_DONE``, the place of the calibration record among the next frame's
writes and the length of the wait of a START are free.

Ground plane and vertical mount
-------------------------------

When ``GND_EN`` is set, the block fits the road surface seen by the stationary
near returns of each radar, combines the radars' planes into the road plane
under the vehicle, averages each radar's mount height above the road, marks
road returns in the labels, and gives the calibration step the two mount-error
components that the velocity references see poorly: the rotations about the
vehicle's x and y axes. The ground unit works only in frames whose active copy
has both ``GND_EN`` and ``FIT3D`` set. Such a frame is a ground frame. Every
other accepted frame runs exactly as with ``GND_EN`` clear: no ground pass,
job, label bit or record, and no ground state changes apart from the clears
below. The legality checks of the ground settings apply whenever ``GND_EN``
is set, in 2-D mode too (see Legal configuration). The
arithmetic is given to the bit in the Hronov-EME microarchitecture
specification.

Geometry and signs
~~~~~~~~~~~~~~~~~~

A detection at range ρ with vehicle-frame direction u lies at d = ρ u from its
radar. The coordinates dx, dy and dz use the vehicle axes (x forward, y left,
z up) with the origin at the radar's configured mount position. Road returns
within a few tens of metres lie on a plane

   dz = h + a dx + b dy,

where -h is the radar's height above the road under it, a the slope along x
and b the slope along y. With a correct mount on a level road the plane is the
nominal plane h = (``GROUND_Z`` - ``MOUNT_Z``), a = b = 0, where ``GROUND_Z``
is the road's height in the vehicle frame.

If the radar is turned from its configured mount by the small rotation φ
(vehicle frame, right-hand rule, as in Mount autocalibration), the block sees
every point turned by -φ about the radar, and the fitted plane has

   a = φy,   b = -φx.

A radar whose nose is turned down (φy > 0) sees the road rise ahead of it, and
a radar whose right side is turned down (φx > 0) sees the road rise to its
right. These slopes do not depend on the speed, so they are measured at
standstill too. A yaw error does not tilt a plane, and h does not depend on φ
to first order. The body's own pitch and roll against the road (load, braking,
cornering, a grade change) tilt every radar's plane alike, so the block
compares the radars with each other, never with a level road. A tilt common
to every radar cannot be told from the body's attitude and is not observable.
It is reported as the road plane's slopes.

Passes
~~~~~~

In a ground frame, a sensor gets a ground fit when it is not missing, is
fitted in 3-D and has a labeling velocity (see the Hronov-EME
microarchitecture specification). Its list then makes two passes between its
refinement and its labels. A candidate of a pass is an accepted detection
that:

* is stationary by the labeler's rule against the labeling velocity
  (wrapping and unfolding index included),
* has a ``RANGE`` from ``GND_RANGE_MIN`` to ``GND_RANGE_MAX``,
* lies within the pass's gate of the pass's reference plane. The gate is the
  gate angle times ρ, and never less than the gate floor (``GND_GATE1`` for
  pass 1, ``GND_GATE2`` for pass 2).

Each candidate is weighted by its SNR weight and a Huber weight of its height
residual against the reference plane, with the knee ``GND_HUBER``. Each pass
solves the weighted least-squares plane of its candidates.

The reference of pass 2 is the plane of pass 1. The reference of pass 1 is the
sensor's seed, the last final plane that was valid with neither slope held.
The nominal plane stands in when there is no seed (after reset, a clear, a
change of whether corrections are applied, or ``SEED_HOLD`` ground fits in a
row whose final plane was not valid), and when the seed strays from the
nominal plane by more than ``GND_STRAY`` in either slope or in height. A radar
mis-pitched by 2 degrees therefore keeps its own road after the first frames,
and a guardrail near the nominal plane does not capture the fit.

A pass with fewer than ``GND_MIN_COUNT`` candidates gives no plane. When
pass 1 gives no plane, pass 2 is not made. The final plane is pass 2's plane.
It is valid when pass 2 gave one. A slope whose candidates do not span enough
distance along its axis is held at zero (flag ``HELD_X`` or ``HELD_Y``), and
pass 2 holds every slope that pass 1 held. A held slope gives no information
to the comparisons below. The residual variance of the final plane is floored
at ``GND_NOISE``.

Road plane, references and heights
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the last configured sensor, one fused job combines the valid final
planes of the frame. Each plane's slopes are weighted by their information
with h eliminated, so a radar whose candidates sit far from it does not claim
pitch information that belongs to its height.

* Suspects. Starting from every valid plane, the job compares each plane with
  the weighted mean of the slopes of the other planes, and marks as suspect
  the plane that differs most from its mean, when it differs by more than
  ``GND_SUSPECT`` in either slope. It then repeats the test with the
  remaining planes. A plane is marked only while at least three
  remain, and fewer than half of the valid planes are marked.
* References. The reference of a sensor with a valid plane is the weighted
  mean of the slopes of every other valid, non-suspect sensor. It needs at
  least two of them. A suspect keeps its reference, so a radar that is
  marked because it is mis-mounted is still corrected, while it is left out
  of every other radar's reference and of the road plane.
* Road plane. The road plane's slopes are the weighted mean over the valid,
  non-suspect sensors. Its height is the road's height at the vehicle origin
  (vehicle frame), the mean of each such sensor's plane height carried from
  the radar to the origin along the road plane's slopes, weighted by the
  information of that height. Its covariance holds the height variance and the
  2 x 2 slope covariance. The height and the slopes are taken as
  uncorrelated.
* Frame gate. The frame passes when the road plane is valid with neither slope
  held, and each of its slopes lies within ``GND_FRAME_GATE`` of its running
  mean. The running means are updated after the test with weight
  2\ :sup:`-k`, k = ``ROAD_SHIFT``. A ramp transition, a crest or hard
  braking moves the road plane away from its mean, and the frame then gives no
  ground rows.
* Height averages. For every valid final plane, the height error
  -h - (``MOUNT_Z`` - ``GROUND_Z``), positive when the radar sits higher
  than configured, enters the sensor's average with weight 2\ :sup:`-k`,
  k = ``HEIGHT_SHIFT``. The average includes any change of the body's own
  height over the road, which the road plane's height shows.

Slopes are fused without heights, so a height error never tilts another
radar's reference. The fused job runs whether or not ``CAL_EN`` is set, and
the height averages and running means are ground state, not calibration state.

Vertical mount in the calibration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a ground frame with ``CAL_EN`` set, the calibration step adds up to two
ground rows to the update of a sensor whose final plane is valid (a suspect
included), which has a reference, when the frame passes the frame gate. The
rows measure φx = -(b - b\ :sub:`ref`) and φy = a - a\ :sub:`ref` plus the
correction in use, with a weight of the plane's slope information capped at
1 / σ\ :sub:`g`\ :sup:`2` (``GND_SIGMA``). A row exists only where the slope is
not held and the reference determines it. The ground rows have their own
gate: they are rejected when their misfit against the current estimate
exceeds the angle ``GND_CAL_GATE``. They do not depend on the speed, on the
velocity reference or on the number of usable sensors, so a pitched or rolled
radar is corrected at standstill and with three radars.

A sensor update may carry velocity rows, ground rows or both. Forgetting, the
ridge solve, the observed test, the correction and its limit then apply as
before, once per update. ``CAL_UPDATES`` counts updates with any rows,
``CAL_REJECTS`` counts rejections of velocity rows, and ``G_CAL`` counts
updates with ground rows and rejections of ground rows. The step of a ground
frame waits for the fused job, so it always sees its own frame's planes.

With ``GND_EN`` clear the calibration runs exactly as without the ground unit.
With ``CAL_EN`` clear the planes, heights, road plane, labels and ground record
are still produced.

Labels
~~~~~~

Label bit 2 (``GROUND``) is set for a stationary label of a sensor whose final
plane is valid, when its ``RANGE`` lies from ``GND_RANGE_MIN`` to
``GND_RANGE_MAX`` and its height lies within the band of the final plane. The
band is the angle of ``GND_BAND`` times ρ, and never less than its floor. The
bit is zero for every other label, and in every frame that is not a ground
frame.

Frame sequence
~~~~~~~~~~~~~~

A ground frame runs as a frame does, with these additions.

1. The ground settings of the frame are taken with the active copy at the
   accepted START, and ``GND_REC_ADDR`` is captured there.
2. After the refinement of each sensor with a ground fit, the two passes run
   before its labels. They overlap the fit of the next sensor, so only the
   last sensor's passes lengthen the frame. A sensor of the relabel set runs
   its passes again in its second pass, against its relabel velocity, and
   their results replace those of its first passes. The seed of every sensor is updated once, at the start of
   the fused job, from its final plane.
3. After the last configured sensor and the second passes, the fused job runs. It updates the road
   plane, the suspects, the references, the frame gate, the running means and
   the height averages.
4. When ``GREC_EN`` is set, the ground record is written at the captured
   address after the fused job and after the write response of the frame's
   last label burst. The ego record is written only after the fused job and
   after the ground record's write response, so ``FRAME_DONE`` covers both.
5. When ``CAL_EN`` is set, the calibration step starts after the twist solve
   and the fused job, and runs as before. ``CAL_STATUS.BUSY`` is set while it
   waits for the fused job.

No interrupt status bit is added. ``FRAME_DONE`` marks the end of the fused job
and of the ground record.

Clearing
~~~~~~~~

The ground state of a sensor is its seed, the count of its ground fits in a
row without a valid plane, and its height average. It is cleared (no seed,
count and average zero) by reset, by an accepted START that changes
any of the sensor's ``MOUNT_X``, ``MOUNT_Y``, ``MOUNT_Z``, ``MOUNT_YAW``,
``MOUNT_PITCH`` or ``MOUNT_ROLL`` from the previous active copy, and by an
accepted START with the sensor's bit set in ``CAL_CLEAR``. An accepted START
that changes ``GROUND_Z`` clears the height average of every sensor. The
running means of the road plane are cleared by reset only. These STARTs clear
whatever ``GND_EN`` and ``CAL_EN`` hold, and the clears act when the START's
mount matrices are computed, as the calibration clears do. An accepted START
after which the frame applies corrections while the previous one did not, or
the reverse, also removes the seed of every sensor whose correction c is not
zero, because the seed was measured with the other mount angles. The ground-row
counters of ``G_CAL`` are calibration state and are cleared with it.

Limitations
~~~~~~~~~~~

* A tilt common to every radar is not observable. It is reported as the road
  plane's slopes, and the calibration never corrects it.
* A crowned road (a cross slope that changes sign under the car) tilts the
  planes of the left and right radars apart in roll. Their slopes then differ
  by twice the cross slope, which can mark them suspect or enter their roll
  corrections. Ground calibration is meant for roads without crown within the
  range window, or with a window that keeps each radar on its own side.
* A return on a surface parallel to the road near the nominal plane (a low
  curb, a kerbside verge) can pass the gate and the band.
* The slopes are given as dz/dx and dz/dy. Read as angles they differ from the
  angle by less than 0.1 % up to 3 degrees.

Ordering
~~~~~~~~

The planes, the road plane, the references, the height averages, the running
means, the ``GROUND`` bits, the ground record and the ground rows of the step
depend only on the sequence of accepted STARTs with their active copies and on
the memory contents of the frames. They are bit-identical whatever the
latency and backpressure of the memory and the timing of the STARTs.

Memory formats
--------------

All multi-byte fields are little-endian. Within a 128-bit beat, bit 0 is bit 0 of
the lowest-addressed byte.

Descriptor
~~~~~~~~~~

The descriptor table holds one 16-byte descriptor per sensor, sensor s at
``DESC_ADDR`` + 16 s.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 39:0
     - ``LIST_ADDR``
     - Byte address of the detection list. Bits 3:0 must be zero.
   * - 47:40
     - reserved
     - Ignored.
   * - 63:48
     - ``COUNT``
     - Number of detection records, 0 to 4,096.
   * - 103:64
     - ``LABEL_ADDR``
     - Byte address of the label array. Bits 3:0 must be zero.
   * - 126:104
     - reserved
     - Ignored.
   * - 127
     - ``ENABLE``
     - The sensor delivered a list this frame.

A descriptor is in error when ``ENABLE`` is clear, ``COUNT`` is above 4,096, or
either address has a nonzero bit 3:0. The sensor is then marked missing, no list
read is issued for it and no labels are written for it.

Detection record
~~~~~~~~~~~~~~~~

The list of sensor s holds ``COUNT`` records of 16 bytes at ``LIST_ADDR``. Record
i is at ``LIST_ADDR`` + 16 i.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``RANGE``
     - Unsigned, 1/128 m.
   * - 31:16
     - ``AZIMUTH``
     - Binary angle, 2\ :sup:`16` per turn, counter-clockwise seen from above,
       zero on the sensor boresight.
   * - 47:32
     - ``ELEVATION``
     - Binary angle, positive upward. Read as signed.
   * - 63:48
     - ``DOPPLER``
     - Signed radial velocity, 1/512 m/s, positive for a receding target.
   * - 79:64
     - ``SNR``
     - Unsigned, 1/256 dB.
   * - 95:80
     - ``FLAGS``
     - Bit 0 set marks an invalid detection. Other bits are ignored.
   * - 127:96
     - reserved
     - Ignored.

Label
~~~~~

The block writes one 32-bit label per record of every sensor that is not
missing, label i at ``LABEL_ADDR`` + 4 i, in input order. Label writes use bursts
of whole beats of four labels. In a last beat that is only partly filled, the
strobes of the unused labels are zero, so memory beyond label ``COUNT`` - 1 is
never written.

A sensor of the relabel set has its labels written a second time, after every
other label of the frame, from a second read of its list. The second pass
writes every label of the list again, in input order, against the sensor's
relabel velocity, so the labels in memory at ``FRAME_DONE`` are those of the
second pass. Both passes use write
ID 0, so the second pass's data reaches memory after the first's. When the
second read of the list gets a read error, the second pass writes no label
and the labels of the first pass stay.

The relabel set is known when the last sensor's refinement ends, and the
velocities it is labeled against follow the twist solve (the
microarchitecture specification, Fusion, Relabel set, gives the
arithmetic). With
``PRIOR_VALID`` set it holds:

* each usable sensor that the prior vote leaves out of the twist. It is
  labeled again against the velocity that the twist predicts for its
  mount, unless its own refined horizontal velocity is that prediction
  turned by at most about 10 degrees with a magnitude within about ``T`` /
  1.4 of it. Such a sensor, whose mount yaw is a few degrees off, is
  labeled again against its own refined velocity, which gives the labels of
  its first pass again. A vehicle that fills the view and crosses the
  heading at about the speed times that angle looks the same and is treated
  the same way,
* when at least one sensor entered the twist, and the twist comes from the
  sensors without ``PRIOR_REJECTED`` or at least one usable sensor confirms
  the prior, each sensor that is not missing, not usable and does not have
  ``PRIOR_REJECTED``, whose first labels were therefore judged against the
  prior (with a prior every sensor that is not missing scores at least the
  prior hypothesis, even with ``COUNT`` 0). It is labeled again
  against the twist's prediction, or against the overall best hypothesis of
  its own fit when that is the prediction turned in the same way.

Without a prior the relabel set is empty. It holds at most five sensors.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Description
   * - 1:0
     - ``CLASS``
     - 0 stationary, 1 moving, 2 ambiguous, 3 gated.
   * - 2
     - ``GROUND``
     - The detection lies on its sensor's road plane, see Ground plane and
       vertical mount. Zero in a frame that is not a ground frame.
   * - 3
     - reserved
     - Zero.
   * - 7:4
     - ``UNFOLD``
     - Signed Doppler unfolding index k, -7 to +7. The value -8 (1000b) marks an
       index out of range. Zero when unfolding is off and for gated records.
   * - 15:8
     - reserved
     - Zero.
   * - 31:16
     - ``GROUND_VEL``
     - Signed ground-relative radial velocity, 1/512 m/s, saturated. Zero for
       gated and for ambiguous records judged without a sensor velocity.

Ego record
~~~~~~~~~~

The ego record is 32 words (128 bytes, 8 beats) at ``EGO_ADDR``. Word w is at
``EGO_ADDR`` + 4 w. Fields of sensors at or above ``SENSOR_COUNT`` are zero.

.. list-table::
   :header-rows: 1
   :widths: 12 25 63

   * - Word
     - Field
     - Description
   * - 0
     - ``FRAME_COUNT``
     - Number of this frame since reset, starting at 1.
   * - 1
     - ``FRAME_FLAGS``
     - Bits 7:0 are the OR of the per-sensor flags of every configured sensor.
       Bit 0 is also set when a twist state holds its fallback (see
       ``TWIST_STATUS``). Bit 6 is also set when the frame's ground record
       got a write error. Bits 31:8 are
       zero.
   * - 2
     - ``VX``
     - Vehicle forward velocity, signed, 1/1024 m/s.
   * - 3
     - ``VY``
     - Vehicle lateral velocity (positive to the left), signed, 1/1024 m/s.
   * - 4
     - ``VZ``
     - Vehicle vertical velocity, signed, 1/1024 m/s. Zero in 2-D mode.
   * - 5
     - ``YAW_RATE``
     - Signed, 1/1024 deg/s, counter-clockwise seen from above.
   * - 6
     - ``PITCH_RATE``
     - Signed, 1/1024 deg/s. Zero in 2-D mode.
   * - 7
     - ``TWIST_STATUS``
     - Bit 0 ``TWIST_VALID`` (at least one sensor entered the twist solve),
       bit 1 ``FIT3D`` (the active mode), bits 7:2 the usable sensors that the
       prior vote left out of the twist (bit 2 for sensor 0), bits 10:8
       ``SENSOR_COUNT``, bits 14:12
       the number of sensors that entered the twist solve, bits 20:16 the twist
       states that hold their fallback because their pivot failed or, in 3-D
       mode, because no sensor in the solve had vertical information, or,
       without a prior, because they depend on a yaw or pitch rate whose
       pivot failed (bit 16 vx, 17 vy, 18 vz, 19 yaw rate, 20 pitch rate).
       Bit 21 is set when, without a prior, vx or the yaw rate depends on a
       rate whose pivot failed and keeps its solved value. Bits 29:24 the
       relabel set, bit 24 for sensor 0: the sensors whose lists are read a
       second time and, unless that read fails, labeled a second time (see
       Relabel set). Other bits zero.
   * - 8 to 22
     - ``COV``
     - Upper triangle of the twist covariance in row order (vx vx, vx vy, vx vz,
       vx yaw, vx pitch, vy vy, ...), signed, 2\ :sup:`-24` of the square of the
       SI and deg/s units.
   * - 23 to 25
     - ``INLIERS``
     - Inlier count of the winning hypothesis, 13 bits per sensor. Word 23
       holds sensor 0 in bits 12:0 and sensor 1 in bits 28:16, word 24 sensors 2
       and 3, word 25 sensors 4 and 5.
   * - 26 to 27
     - ``SENSOR_FLAGS``
     - One byte per sensor. Word 26 holds sensors 0 to 3 in bytes 0 to 3, word
       27 sensors 4 and 5 in bytes 0 and 1.
   * - 28 to 30
     - ``HYPOTHESES``
     - Hypotheses scored, 9 bits per sensor. Word 28 holds sensor 0 in bits 8:0
       and sensor 1 in bits 24:16, word 29 sensors 2 and 3, word 30 sensors 4
       and 5.
   * - 31
     - reserved
     - Zero.

A twist state whose pivot failed holds its fallback: the prior (``PRIOR_SPEED``
as vx, ``PRIOR_YAW`` as yaw rate, zero for the others) when ``PRIOR_VALID`` is
set, else zero. Without a prior, vy, vz or pitch rate also holds its fallback
when it depends on a yaw or pitch rate whose pivot failed (see the
microarchitecture specification, Fusion, Solve). A held state's covariance
row and column are zero. With no usable sensor
every state holds its fallback and ``TWIST_VALID`` is clear. In 2-D mode ``VZ``,
``PITCH_RATE`` and their covariance words are zero.

Sensor flags
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Bit
     - Flag
     - Set when
   * - 0
     - ``DEGENERATE``
     - The azimuth span is below ``AZ_SPAN_MIN``, or in 3-D mode the elevation
       span is below ``EL_SPAN_MIN``, or a pivot of the sensor's refinement
       failed.
   * - 1
     - ``PRIOR_REJECTED``
     - The prior was valid and the best in-envelope inlier ratio fell below
       ``PRIOR_REJECT``. Such a sensor is left out of the twist unless the
       sensors with this flag outnumber twice the sensors that confirm the
       prior, in which case every sensor without the flag is left out (see
       the microarchitecture specification, Fusion). A sensor left out is
       labeled again (see Relabel set).
   * - 2
     - ``LOW_CONSENSUS``
     - The fit produced no hypothesis, or the winner has fewer inliers than
       ``MIN_INLIERS`` or an inlier ratio below ``LOW_CONS``, or the last
       refinement pass found fewer than ``MIN_INLIERS`` inliers. Also set for a
       missing sensor. A low-consensus sensor is left out of the twist. One
       labeled against the prior is labeled again when the twist has a
       sensor and does not come from an unconfirmed reject group (see
       Relabel set).
   * - 3
     - ``SENSOR_MISSING``
     - The descriptor was in error, or a read error hit the descriptor table or
       the sensor's list.
   * - 4
     - ``MOUNT_MISALIGNED``
     - The sensor's averaged mount-yaw error (``R_YAW_ERR``) has a magnitude
       above ``MONITOR_THR`` after this frame's update, or the frame applies
       calibration corrections and the sensor's calibration ``LIMIT`` flag was
       set when the frame's mount matrices were computed.
   * - 5
     - ``READ_ERROR``
     - A read error hit the descriptor table or the sensor's list, in its
       first read or in its second read for the relabel set.
   * - 6
     - ``WRITE_ERROR``
     - A write error response was received for one of the sensor's label bursts.
   * - 7
     - ``FALLBACK_2D``
     - In 3-D mode the sensor was fitted in 2-D because of a small elevation span.

Filter record
~~~~~~~~~~~~~

The filter record is 16 words (64 bytes, 4 beats) at the ``KF_REC_ADDR``
captured at the measurement's START. Word w is at ``KF_REC_ADDR`` + 4 w. The
state words give the anchor at the frame time after the measurement, whether it
was applied or not. They are zero when the filter is uninitialized after the
measurement and for a late measurement.

.. list-table::
   :header-rows: 1
   :widths: 12 25 63

   * - Word
     - Field
     - Description
   * - 0
     - ``FRAME_TIME``
     - ``KF_FRAME_TIME`` of the measurement.
   * - 1
     - ``KF_FLAGS``
     - Outcome flags in bits 7:0 (table below). Bits 12:8 the twist states
       measured by the frame (pivot passed, bit 8 vx to bit 12 pitch rate),
       zero for a late measurement. Bits 31:16 the update count modulo
       2\ :sup:`16` after the measurement.
   * - 2
     - ``VX``
     - Filter forward velocity, signed, 2\ :sup:`-10` m/s, saturated.
   * - 3
     - ``VY``
     - Filter lateral velocity, as ``VX``.
   * - 4
     - ``VZ``
     - Filter vertical velocity, as ``VX``.
   * - 5
     - ``YAW_RATE``
     - Yaw rate of the frame-time sample less the yaw-rate bias, signed,
       2\ :sup:`-10` deg/s, saturated.
   * - 6
     - ``PITCH_RATE``
     - Pitch rate of the frame-time sample less the pitch-rate bias, as
       ``YAW_RATE``.
   * - 7
     - ``ATTITUDE``
     - Bits 15:0 roll, bits 31:16 pitch, signed binary angles, saturated.
       Roll is positive with the right side down, pitch with the nose down.
   * - 8
     - ``BIAS_XY``
     - Bits 15:0 accelerometer bias x, bits 31:16 accelerometer bias y,
       signed, 2\ :sup:`-12` m/s\ :sup:`2`, saturated.
   * - 9
     - ``BIAS_ZP``
     - Bits 15:0 accelerometer bias z, as bias x. Bits 31:16 pitch-rate bias,
       signed, 2\ :sup:`-10` deg/s, saturated.
   * - 10
     - ``BIAS_Y_NIS``
     - Bits 15:0 yaw-rate bias, as the pitch-rate bias. Bits 31:16 NIS of the
       update, unsigned, 2\ :sup:`-4`, saturated at 65,535, zero when no gate
       test was made. The NIS is not a state word and is given also when the
       rejection leaves the filter uninitialized.
   * - 11 to 15
     - ``COV``
     - Variances of vx, vy, vz, yaw rate and pitch rate, signed,
       2\ :sup:`-24` of the square of the SI and deg/s units, saturated. The
       rate variances are the bias variances plus ``KF_R_GYRO``.

The frame-time sample is the sample whose interval contains the frame time, or,
after a timeout, the newest sample before the frame time.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Flag
     - Set when
   * - 0
     - ``APPLIED``
     - The measurement changed the state (an update or an initialization).
   * - 1
     - ``REJECTED``
     - The update was rejected by the gate.
   * - 2
     - ``INIT``
     - The measurement initialized the filter.
   * - 3
     - ``TIMEOUT``
     - The anchor was extrapolated to the frame time after a timeout.
   * - 4
     - ``REINIT``
     - The initialization follows ``REJECT_MAX`` rejections in a row.
   * - 5
     - ``PSEUDO_VZ``
     - The rows of the update (applied or rejected) or of the initialization
       included the vz pseudo-measurement.
   * - 6
     - ``LATE``
     - The frame time was not after the anchor, or not after the frame time of
       a queued measurement that is not late and was queued with a time
       origin. The state words and bits 12:8 are zero.
   * - 7
     - ``UNINIT``
     - The filter is uninitialized after the measurement.

Calibration record
~~~~~~~~~~~~~~~~~~

The calibration record holds one beat per sensor below the frame's
``SENSOR_COUNT``, written as one burst at the ``CAL_REC_ADDR`` captured at the
frame's START. Beat s is at ``CAL_REC_ADDR`` + 16 s and gives the state of
sensor s at the end of the step. Angles are signed binary angles (2\ :sup:`16`
per turn).

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``EST_YAW``
     - Estimated yaw error, as ``CAL_EST``.
   * - 31:16
     - ``EST_PITCH``
     - Estimated pitch error.
   * - 47:32
     - ``EST_ROLL``
     - Estimated roll error.
   * - 63:48
     - ``CORR_YAW``
     - Correction c of the yaw, as ``CAL_CORR``.
   * - 79:64
     - ``CORR_PITCH``
     - Correction of the pitch.
   * - 95:80
     - ``CORR_ROLL``
     - Correction of the roll.
   * - 103:96
     - ``FLAGS``
     - As ``CAL_FLAGS`` bits 7:0.
   * - 105:104
     - ``GND_FLAGS``
     - As ``CAL_FLAGS`` bits 9:8.
   * - 111:106
     - reserved
     - Zero.
   * - 127:112
     - ``UPDATES``
     - ``CAL_UPDATES`` of the sensor, saturated at 65,535.

Ground record
~~~~~~~~~~~~~

The ground record holds 2 + ``SENSOR_COUNT`` beats, written as one burst at the
``GND_REC_ADDR`` captured at the frame's START. Beats 0 and 1 give the road
plane, and beat 2 + s gives sensor s. Each word of beats 0 and 1 is the
register named, as it reads after the fused job.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Beat
     - Bits
     - Field
   * - 0
     - 31:0, 63:32, 95:64, 127:96
     - ``ROAD_HEIGHT``, ``ROAD_SLOPE_X``, ``ROAD_SLOPE_Y``, ``ROAD_STAT``
   * - 1
     - 31:0, 63:32, 95:64, 127:96
     - ``ROAD_VAR_H``, ``ROAD_VAR_X``, ``ROAD_COV_XY``, ``ROAD_VAR_Y``
   * - 2 + s
     - 23:0
     - ``HEIGHT``, h of the final plane, as bits 23:0 of ``G_HEIGHT``.
   * - 
     - 31:24
     - ``FLAGS``, as ``G_FLAGS`` bits 7:0.
   * - 
     - 63:32
     - ``SLOPE_X``, as ``G_SLOPE_X``.
   * - 
     - 95:64
     - ``SLOPE_Y``, as ``G_SLOPE_Y``.
   * - 
     - 108:96
     - ``COUNT``, candidates of pass 2, as ``G_STAT`` bits 12:0.
   * - 
     - 111:109
     - Zero.
   * - 
     - 127:112
     - ``HEIGHT_ERR``, the height average after the fused job, as bits 15:0
       of ``G_HEIGHT_ERR``.

A sensor without a valid final plane has zero ``HEIGHT``, ``SLOPE_X``,
``SLOPE_Y`` and ``COUNT``, and its ``FLAGS`` and ``HEIGHT_ERR`` as the
registers give them.

Registers
---------

Every register is 32 bits wide. Bits not listed read as zero and ignore writes.
The configuration registers at 0x040 to 0x1BF, 0x600 to 0x64B, 0x680 to
0x6A7 and 0x6C0 to 0x6FB are shadow registers. A write
changes only the shadow copy, and a read returns the shadow copy. Every shadow
register is copied to its active copy when a START is accepted, and the running
frame sees only the active copy. An APB write during a frame therefore takes
effect at the next accepted START.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 16 9 10 56

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x454D0103
     - Block identifier and version (release 1.3, the first with the ground
       unit).
   * - 0x004
     - ``CTRL``
     - WO
     - 0
     - Bit 0 ``START``: writing 1 requests a frame. Reads return 0.
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ``BUSY`` (a frame is running). Bit 1 ``CFG_ERR`` (the last START was
       refused for an illegal configuration). Bit 2 ``BUSY_ERR`` (a START arrived
       while busy since the last accepted START). Bit 3 ``AXI_ERR`` (an AXI error
       response was received in the current or last frame). Bits 1 to 3 clear
       when a START is accepted.
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 ``FRAME_DONE``, bit 1 ``START_ERR`` (a START was refused or
       ignored), bit 2 ``AXI_ERR`` (an AXI error response was received),
       bit 3 ``FILTER_DONE`` (the write response of a filter record arrived),
       bit 4 ``FILTER_ERR`` (a filter record got a write error, or a
       measurement was late, dropped for a full queue or flushed), bit 5
       ``CAL_DONE`` (a calibration step ended, and the write response of its
       record arrived when ``REC_EN`` was set).
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per ``IRQ_STATUS`` bit. ``irq`` is the OR of the enabled status
       bits. It is registered, so it follows ``IRQ_STATUS`` and ``IRQ_ENABLE``
       one cycle later.
   * - 0x014
     - ``FRAME_COUNT``
     - RO
     - 0
     - Frames completed since reset.
   * - 0x018
     - ``FRAME_CYCLES``
     - RO
     - 0
     - Cycles of the last completed frame: the number of rising edges of
       ``clk`` after the one that takes its first read address handshake, up
       to and including the one that sets its ``FRAME_DONE``.

Frame configuration
~~~~~~~~~~~~~~~~~~~

All registers in this table are shadowed and RW.

.. list-table::
   :header-rows: 1
   :widths: 9 16 12 63

   * - Offset
     - Register
     - Reset
     - Fields
   * - 0x040
     - ``MODE``
     - 0x00000010
     - Bit 0 ``FIT3D`` (3-D fit with vertical velocity). Bit 1 ``UNFOLD``
       (Doppler unfolding). Bit 2 ``EARLY_STOP``. Bit 3 ``PRIOR_VALID`` (the
       odometry prior of this frame is valid). Bits 6:4 ``SENSOR_COUNT``, 1 to 6.
       Bits 9:8 ``ALIAS_K``, the number of trial speeds on each side of zero,
       0 to 3.
   * - 0x044
     - ``BUDGET``
     - 0x00000100
     - Bits 8:0, hypotheses per sensor, 1 to 256, the prior included.
   * - 0x048
     - ``SEED``
     - 0
     - Bits 31:0, sampler seed.
   * - 0x04C
     - ``DESC_ADDR_LO``
     - 0
     - Bits 31:0 of the descriptor table address. Bits 6:0 must be zero.
   * - 0x050
     - ``DESC_ADDR_HI``
     - 0
     - Bits 7:0 hold address bits 39:32.
   * - 0x054
     - ``EGO_ADDR_LO``
     - 0
     - Bits 31:0 of the ego record address. Bits 6:0 must be zero.
   * - 0x058
     - ``EGO_ADDR_HI``
     - 0
     - Bits 7:0 hold address bits 39:32.
   * - 0x05C
     - ``GATE_RANGE``
     - 0xFFFF0000
     - Bits 15:0 ``RANGE_MIN``, bits 31:16 ``RANGE_MAX``, 1/128 m.
   * - 0x060
     - ``GATE_SNR``
     - 0
     - Bits 15:0 ``SNR_MIN``, 1/256 dB.
   * - 0x064
     - ``GATE_ELEV``
     - 0x00004000
     - Bits 15:0 ``ELEV_MAX``, binary angle. A record is gated when the absolute
       value of its elevation exceeds it.
   * - 0x068
     - ``INLIER_THR``
     - 0x00000080
     - Bits 13:0 ``T``, 1/512 m/s. Inlier and stationary threshold.
   * - 0x06C
     - ``MOVE_THR``
     - 0x00000100
     - Bits 13:0 ``T_MOVE``, 1/512 m/s. Moving threshold. Must not be below ``T``.
   * - 0x070
     - ``SPREAD_COS``
     - 0x0001F839
     - Bits 17:0, cosine of the minimum angle between two directions of a
       minimal set, unsigned Q1.17 (reset value cos 10 degrees).
   * - 0x074
     - ``COND_THR``
     - 0x00000800
     - Bits 15:0, minimum absolute determinant of a minimal set, unsigned Q0.16.
   * - 0x078
     - ``SPAN_MIN``
     - 0x00000104
     - Bits 5:0 ``AZ_SPAN_MIN``, bits 13:8 ``EL_SPAN_MIN``, in histogram bins of
       5.625 degrees. A span is the trimmed extent of the accepted records on
       two grids of bins, half a bin apart, and the smaller of the two, so
       records within 2.8 degrees of each other always give a span of 0.
   * - 0x07C
     - ``PRIOR_SPEED``
     - 0
     - Bits 19:0, signed forward speed of the odometry prior, 1/1024 m/s.
       The prior assumes no lateral velocity at the vehicle origin, so place
       the origin where the car has none, usually the rear axle.
   * - 0x080
     - ``PRIOR_YAW``
     - 0
     - Bits 19:0, signed yaw rate of the odometry prior, 1/1024 deg/s.
   * - 0x084
     - ``ENVELOPE``
     - 0x00000800
     - Bits 19:0, unsigned, 1/1024 m/s. Largest distance of a sensor-velocity
       component from its prior prediction inside the envelope.
   * - 0x088
     - ``ALIAS_STEP``
     - 0
     - Bits 15:0, unsigned spacing of the trial speeds, 1/512 m/s.
   * - 0x08C
     - ``CONSENSUS``
     - 0x00004D20
     - Bits 7:0 ``PRIOR_REJECT`` and bits 15:8 ``LOW_CONS``, inlier ratios in
       1/256.
   * - 0x090
     - ``MIN_INLIERS``
     - 0x00000008
     - Bits 12:0, minimum inlier count of a usable fit.
   * - 0x094
     - ``NOISE_VAR``
     - 0x00000010
     - Bits 15:0, floor of the refiner's residual variance, in
       (1/512 m/s)\ :sup:`2` for a detection of SNR weight 1. A value of 0 acts
       as 1.
   * - 0x098
     - ``HUBER``
     - 0x00000040
     - Bits 13:0, Huber knee of the refiner's reweighting passes, 1/512 m/s. A
       value of 0 acts as 1.
   * - 0x09C
     - ``MONITOR``
     - 0x0A000004
     - Bits 3:0 ``ALPHA_SHIFT``, the mount-yaw monitor's averaging weight
       2\ :sup:`-k`. Bits 31:16 ``MIN_SPEED``, unsigned, 1/512 m/s, the
       predicted sensor speed above which the monitor updates.
   * - 0x0A0
     - ``MONITOR_THR``
     - 0x000000B6
     - Bits 15:0, mount-yaw misalignment threshold, binary angle (reset value
       about 1 degree).
   * - 0x100 + 0x20 s
     - ``MOUNT_X``
     - 0
     - Sensor s, bits 15:0, signed position along the vehicle x axis (forward),
       1/1024 m.
   * - 0x104 + 0x20 s
     - ``MOUNT_Y``
     - 0
     - Sensor s, bits 15:0, signed position along y (left), 1/1024 m.
   * - 0x108 + 0x20 s
     - ``MOUNT_Z``
     - 0
     - Sensor s, bits 15:0, signed position along z (up), 1/1024 m.
   * - 0x10C + 0x20 s
     - ``MOUNT_YAW``
     - 0
     - Sensor s, bits 15:0, binary angle of the boresight about z.
   * - 0x110 + 0x20 s
     - ``MOUNT_PITCH``
     - 0
     - Sensor s, bits 15:0, binary angle about the y axis.
   * - 0x114 + 0x20 s
     - ``MOUNT_ROLL``
     - 0
     - Sensor s, bits 15:0, binary angle about the x axis.
   * - 0x118 + 0x20 s
     - ``VUNAMB``
     - 0
     - Sensor s, bits 15:0, unambiguous velocity v\ :sub:`u`, unsigned, 1/512 m/s.
       Doppler values wrap modulo 2 v\ :sub:`u`.

Counters and read-outs
~~~~~~~~~~~~~~~~~~~~~~

The error counters are 32 bits and saturate at their maximum. Their access is
RW0C (read, and cleared to zero by a write): any write clears the whole
counter, whatever its data and strobes, even with no strobe set. ``CTRL`` and
the W1C bits of ``IRQ_STATUS`` act only with the strobe of byte 0. The drop counters count the records of the current or last frame, each record
once, and are cleared when a START is accepted. The second read of a list
for the relabel set adds nothing to them. The read-outs of sensor s are written when its
fit completes and are cleared when a START is accepted.

.. list-table::
   :header-rows: 1
   :widths: 12 18 9 61

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x200
     - ``ERR_BUSY``
     - RW0C
     - STARTs ignored because a frame was running.
   * - 0x204
     - ``ERR_CONFIG``
     - RW0C
     - STARTs refused because the configuration was illegal.
   * - 0x208
     - ``ERR_DESC``
     - RW0C
     - Descriptors in error.
   * - 0x20C
     - ``ERR_RRESP``
     - RW0C
     - Read bursts that returned at least one error beat.
   * - 0x210
     - ``ERR_BRESP``
     - RW0C
     - Write bursts that returned an error response.
   * - 0x220
     - ``DROP_INVALID``
     - RO
     - Records gated for the invalid flag.
   * - 0x224
     - ``DROP_RANGE``
     - RO
     - Records gated for range.
   * - 0x228
     - ``DROP_SNR``
     - RO
     - Records gated for SNR.
   * - 0x22C
     - ``DROP_ELEV``
     - RO
     - Records gated for elevation.
   * - 0x300 + 0x20 s
     - ``R_VX``
     - RO
     - Winning sensor velocity x, signed, 2\ :sup:`-11` m/s, sign-extended.
       Zero when the fit produced no hypothesis.
   * - 0x304 + 0x20 s
     - ``R_VY``
     - RO
     - Winning sensor velocity y, as ``R_VX``.
   * - 0x308 + 0x20 s
     - ``R_VZ``
     - RO
     - Winning sensor velocity z, as ``R_VX``.
   * - 0x30C + 0x20 s
     - ``R_FIT``
     - RO
     - Bits 12:0 winner inlier count, bits 24:16 hypotheses scored.
   * - 0x310 + 0x20 s
     - ``R_SETS``
     - RO
     - Bits 10:0 sets scored, as defined for early stop. Bits 23:16 sensor
       flags, ``WRITE_ERROR`` included as soon as the error response arrives,
       ``READ_ERROR`` of a second read when that read ends, and
       ``MOUNT_MISALIGNED`` once the frame's monitor step ends.
   * - 0x314 + 0x20 s
     - ``R_SPAN``
     - RO
     - Bits 5:0 azimuth span, bits 13:8 elevation span, bits 28:16 accepted count.
   * - 0x318 + 0x20 s
     - ``R_YAW_ERR``
     - RO
     - Averaged mount-yaw error of the sensor, signed binary angle,
       sign-extended. It estimates the yaw in use minus the actual yaw of the
       sensor, so subtracting it from the yaw in use corrects the mount. The
       yaw in use is ``MOUNT_YAW``, plus the yaw of ``CAL_CORR`` when the frame
       applies calibration corrections. It is not cleared by START. It is
       cleared by reset and by an accepted START that changes the sensor's
       active ``MOUNT_YAW``, and, when ``CAL_EN`` is set in the new active
       copy, by an accepted START that changes its ``MOUNT_PITCH`` or
       ``MOUNT_ROLL`` or has its ``CAL_CLEAR`` bit set. It
       changes when the frame's monitor step ends. It changes only in frames
       with a valid prior or with at least four usable sensors.

The drop counters saturate at 16 bits. An address that is not in these tables
is unmapped.

Refined read-outs
~~~~~~~~~~~~~~~~~

The refiner's results of sensor s are read at 0x400 + 0x40 s. They are written
when the sensor's refinement ends and cleared when a START is accepted. A sensor
that was not refined reads zero.

.. list-table::
   :header-rows: 1
   :widths: 12 18 9 61

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x400 + 0x40 s
     - ``RF_VX``
     - RO
     - Refined sensor velocity x, signed, 2\ :sup:`-11` m/s, sign-extended.
   * - 0x404 + 0x40 s
     - ``RF_VY``
     - RO
     - Refined sensor velocity y, as ``RF_VX``.
   * - 0x408 + 0x40 s
     - ``RF_VZ``
     - RO
     - Refined sensor velocity z, as ``RF_VX``. Zero in 2-D.
   * - 0x40C + 0x40 s
     - ``RF_VAR``
     - RO
     - Residual variance of the last pass after the ``NOISE_VAR`` floor,
       unsigned, (1/512 m/s)\ :sup:`2` for a detection of SNR weight 1,
       saturated at 2\ :sup:`32` - 1.
   * - 0x410 + 0x40 s
     - ``RF_STAT``
     - RO
     - Bits 12:0 inliers of the last pass. Bits 18:16 states held at their
       fallback (bit 16 vx, 17 vy, 18 vz). Bit 24 ``REFINED``. Bit 25
       ``USABLE`` (the sensor was refined and is not low-consensus, so it
       takes part in the prior vote; the vote may still leave it out of the
       twist solve, see ``TWIST_STATUS`` bits 7:2).
   * - 0x414 + 0x40 s to 0x428 + 0x40 s
     - ``RF_COV``
     - RO
     - Six words, the upper triangle of the sensor-velocity covariance in the
       order xx, xy, xz, yy, yz, zz, signed, 2\ :sup:`-24` (m/s)\ :sup:`2`,
       saturated.

A read of ``STATUS`` in the APB access right after the ``CTRL`` write already
shows the outcome of the START (``BUSY`` for an accepted one, ``CFG_ERR`` or
``BUSY_ERR`` for a refused or ignored one). ``IRQ_STATUS``, the counters,
``irq`` and the read-outs that an accepted START clears show it from the second
access after the ``CTRL`` write. ``R_YAW_ERR`` shows the clear of a changed
``MOUNT_YAW`` from the third access, and so does it for the other calibration
clears. ``CAL_STATUS.HOLD`` shows the wait of an accepted START from the second
access after the ``CTRL`` write. The calibration read-outs show the clears of a
START from the second access when no step runs, and otherwise once ``HOLD`` has
cleared.

Filter configuration
~~~~~~~~~~~~~~~~~~~~

All registers in this table are shadowed and RW. Several settings are scaled
values. An S16 value holds an unsigned M in bits 15:0 and a signed exponent E in
bits 23:16 and stands for M 2\ :sup:`E`. An S24 value holds M in bits 23:0 and E
in bits 31:24. M = 0 gives the value zero. Gyro rates and their biases are in
deg/s, roll and pitch in radians, everything else in SI units.

.. list-table::
   :header-rows: 1
   :widths: 9 16 12 63

   * - Offset
     - Register
     - Reset
     - Fields
   * - 0x600
     - ``KF_CTRL``
     - 0x00000300
     - Bit 0 ``KF_EN`` (filter enabled). Bit 1 ``OUT_EN`` (output stream
       enabled). Bits 11:8 ``REJECT_MAX``, the number of gate rejections in a
       row that make the filter uninitialized, 1 to 15. A value of 0 acts as 1.
   * - 0x604
     - ``KF_FRAME_TIME``
     - 0
     - Bits 31:0, time of validity of the frame's radar data, in IMU ticks.
   * - 0x608
     - ``KF_REC_ADDR_LO``
     - 0
     - Bits 31:0 of the filter record address. Bits 5:0 must be zero.
   * - 0x60C
     - ``KF_REC_ADDR_HI``
     - 0
     - Bits 7:0 hold address bits 39:32.
   * - 0x610
     - ``KF_TICK``
     - 0xD58637BD
     - Tick period in seconds, S24 (reset value 8,796,093 2\ :sup:`-43`, 1 us).
   * - 0x614
     - ``KF_GAP``
     - 0x000186A0
     - Bits 31:0, gap limit in ticks, unsigned (reset value 100,000).
   * - 0x618
     - ``KF_TIMEOUT``
     - 0
     - Bits 31:0, measurement timeout in clock cycles. 0 disables the timeout.
   * - 0x61C
     - ``KF_GATE``
     - 0x00000014
     - NIS gate, S16 (reset value 20).
   * - 0x620
     - ``KF_Q_ACC``
     - 0x00F60001
     - Velocity random-walk density, (m/s)\ :sup:`2`/s, S16 (2\ :sup:`-10`).
   * - 0x624
     - ``KF_Q_ATT``
     - 0x00E80001
     - Roll and pitch random-walk density, rad\ :sup:`2`/s, S16
       (2\ :sup:`-24`).
   * - 0x628
     - ``KF_Q_ABIAS``
     - 0x00EC0001
     - Accelerometer bias random-walk density, (m/s\ :sup:`2`)\ :sup:`2`/s,
       S16 (2\ :sup:`-20`).
   * - 0x62C
     - ``KF_Q_GBIAS``
     - 0x00EC0001
     - Gyro bias random-walk density, (deg/s)\ :sup:`2`/s, S16
       (2\ :sup:`-20`).
   * - 0x630
     - ``KF_R_GYRO``
     - 0x00F90001
     - Variance of a gyro rate in the radar's rate rows, (deg/s)\ :sup:`2`,
       S16 (2\ :sup:`-7`).
   * - 0x634
     - ``KF_R_VZ``
     - 0x00F90001
     - Variance of the vz pseudo-measurement, (m/s)\ :sup:`2`, S16
       (2\ :sup:`-7`).
   * - 0x638
     - ``KF_P0_VEL``
     - 0x00000001
     - Initial velocity variance of the prior that the first measurement
       updates, (m/s)\ :sup:`2`, S16 (1).
   * - 0x63C
     - ``KF_P0_ATT``
     - 0x00F70001
     - Initial roll and pitch variance, rad\ :sup:`2`, S16 (2\ :sup:`-9`).
   * - 0x640
     - ``KF_P0_ABIAS``
     - 0x00FB0001
     - Initial accelerometer bias variance, (m/s\ :sup:`2`)\ :sup:`2`, S16
       (2\ :sup:`-5`).
   * - 0x644
     - ``KF_P0_GBIAS``
     - 0x00FE0001
     - Initial gyro bias variance, (deg/s)\ :sup:`2`, S16 (2\ :sup:`-2`).
   * - 0x648
     - ``KF_ATT_INIT``
     - 0
     - Bits 15:0 initial roll, bits 31:16 initial pitch, signed binary angles.

Filter status and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~

The filter counters are 32 bits, saturate at their maximum and are cleared by
any write, as the error counters. An accepted START does not clear them.

.. list-table::
   :header-rows: 1
   :widths: 12 18 9 61

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x700
     - ``KF_STATUS``
     - RO
     - Bit 0 ``INIT`` (the filter is initialized). Bit 1 ``HOLD`` (the anchor
       stands at a queued frame time and waits for the update). Bits 3:2 the
       number of queued measurements, 0 to 2. Bit 4 ``WR_ERR`` (the last
       filter record got a write error). Bits 25:16 the number of samples in
       the ring, 0 to 512.
   * - 0x704
     - ``KF_SAMPLES``
     - RW0C
     - Accepted samples.
   * - 0x708
     - ``KF_DROP_SAMPLE``
     - RW0C
     - Samples dropped because they were not after the previous sample or the
       anchor.
   * - 0x70C
     - ``KF_TB_RESET``
     - RW0C
     - Time-base resets.
   * - 0x710
     - ``KF_RING_ADV``
     - RW0C
     - Anchor steps through the oldest sample of a full ring without a
       queued measurement.
   * - 0x714
     - ``KF_REJECT``
     - RW0C
     - Updates rejected by the gate.
   * - 0x718
     - ``KF_LATE``
     - RW0C
     - Late measurements.
   * - 0x71C
     - ``KF_MEAS_DROP``
     - RW0C
     - Measurements dropped for a full queue.
   * - 0x720
     - ``KF_OUT_DROP``
     - RW0C
     - Output beats dropped for a full output FIFO.
   * - 0x724
     - ``KF_UPDATES``
     - RW0C
     - Measurements applied (updates and initializations).
   * - 0x728
     - ``KF_FLUSH``
     - RW0C
     - Measurements flushed by a START that disabled the filter or by a
       time-base reset.
   * - 0x72C
     - ``KF_TIMEOUTS``
     - RW0C
     - Measurements processed after a timeout extrapolation.
   * - 0x730
     - ``KF_WR_ERR``
     - RW0C
     - Filter records that got a write error response.
   * - 0x740
     - ``KF_SNAP_TIME``
     - RO
     - A read latches the current state and returns the timestamp of its last
       sample (0 when there was none since reset).
   * - 0x744
     - ``KF_SNAP_VX``
     - RO
     - Latched vx, signed, 2\ :sup:`-10` m/s, saturated.
   * - 0x748
     - ``KF_SNAP_VY``
     - RO
     - Latched vy, as ``KF_SNAP_VX``.
   * - 0x74C
     - ``KF_SNAP_VZ``
     - RO
     - Latched vz, as ``KF_SNAP_VX``.
   * - 0x750
     - ``KF_SNAP_YAW``
     - RO
     - Latched yaw rate, signed, 2\ :sup:`-10` deg/s, saturated.
   * - 0x754
     - ``KF_SNAP_PITCH``
     - RO
     - Latched pitch rate, as ``KF_SNAP_YAW``.
   * - 0x758
     - ``KF_SNAP_UPDATES``
     - RO
     - Latched update count, 32 bits.

The snapshot registers are zero after reset and until the first read of
``KF_SNAP_TIME``.

Calibration configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

All registers in this table are shadowed and RW. S16 values are as in the
filter configuration. Angles are binary angles (2\ :sup:`16` per turn).

.. list-table::
   :header-rows: 1
   :widths: 9 17 12 62

   * - Offset
     - Register
     - Reset
     - Fields
   * - 0x680
     - ``CAL_CTRL``
     - 0x00000800
     - Bit 0 ``CAL_EN`` (calibration step after every frame). Bit 1
       ``CORR_EN`` (corrections follow the estimate and are applied). Bit 2
       ``REC_EN`` (calibration record). Bits 11:8 ``FORGET``, the shift k of
       the forgetting factor 1 - 2\ :sup:`-k` applied at every update. A value
       of 0 turns forgetting off.
   * - 0x684
     - ``CAL_CLEAR``
     - 0
     - Bits 5:0, one bit per sensor. An accepted START with the bit set clears
       the calibration state and the ground state of the sensor. The bit stays set until software
       clears it, and every START clears the state while it is set.
   * - 0x688
     - ``CAL_REC_ADDR_LO``
     - 0
     - Bits 31:0 of the calibration record address. Bits 6:0 must be zero.
   * - 0x68C
     - ``CAL_REC_ADDR_HI``
     - 0
     - Bits 7:0 hold address bits 39:32.
   * - 0x690
     - ``CAL_SIGMA``
     - 0x00F60033
     - Own velocity error σ\ :sub:`c` of a reference, m/s, S16 (reset value
       51 2\ :sup:`-10`, about 0.05 m/s). The weight of a residual never
       exceeds 1 / σ\ :sub:`c`\ :sup:`2`.
   * - 0x694
     - ``CAL_GATE``
     - 0x0000038E
     - Bits 15:0, gate angle, unsigned binary angle (reset value about
       5 degrees).
   * - 0x698
     - ``CAL_EPS``
     - 0x000B0001
     - Ridge ε of the solve, rad\ :sup:`-2`, S16 (reset value 2,048, a spread
       of about 1.3 degrees around the correction). M must not be zero while
       ``CAL_EN`` is set.
   * - 0x69C
     - ``CAL_VAR_THR``
     - 0x00EB0001
     - Largest variance of an observed axis, rad\ :sup:`2`, S16 (reset value
       2\ :sup:`-21`, about (0.04 degree)\ :sup:`2`).
   * - 0x6A0
     - ``CAL_STEP``
     - 0x038E0004
     - Bits 15:0 ``STEP``, the largest change of c per axis and update.
       Bits 30:16 ``LIMIT``, the largest magnitude of c. Both unsigned binary
       angles (reset values about 0.02 and 5 degrees).
   * - 0x6A4
     - ``CAL_ALAT``
     - 0x00000200
     - Bits 15:0, lateral-acceleration limit of a prior reference, unsigned,
       1/1024 m/s\ :sup:`2` (reset value 0.5 m/s\ :sup:`2`).

Calibration status and read-outs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counters ``CAL_STEPS`` and ``CAL_WR_ERR`` are 32 bits, saturate at their
maximum and are cleared by any write. The read-outs of sensor s are at
0x800 + 0x20 s. They change only while a step runs (``CAL_STATUS.BUSY``) and
when the state of the sensor is cleared, so they hold the result of the last
step while ``BUSY`` is clear. Software that restarts at once after
``FRAME_DONE`` can meet the next step, and should take the calibration record
instead. Right after a clear every read-out of the sensor reads zero. Bits
31:16 of ``CAL_EST_ROLL`` and ``CAL_CORR_ROLL`` read zero.

.. list-table::
   :header-rows: 1
   :widths: 14 17 9 60

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x780
     - ``CAL_STATUS``
     - RO
     - Bit 0 ``BUSY`` (a step runs, or waits for the fused job of the
       ground unit). Bit 1 ``HOLD`` (an accepted START waits
       for the step). Bit 2 ``WR_ERR`` (the last calibration record got a
       write error).
   * - 0x784
     - ``CAL_STEPS``
     - RW0C
     - Steps completed.
   * - 0x788
     - ``CAL_WR_ERR``
     - RW0C
     - Calibration records that got a write error response.
   * - 0x800 + 0x20 s
     - ``CAL_EST``
     - RO
     - Bits 15:0 estimated yaw error, bits 31:16 estimated pitch error, signed
       binary angles.
   * - 0x804 + 0x20 s
     - ``CAL_EST_ROLL``
     - RO
     - Bits 15:0 estimated roll error, signed binary angle.
   * - 0x808 + 0x20 s
     - ``CAL_CORR``
     - RO
     - Bits 15:0 correction c of the yaw, bits 31:16 of the pitch, signed
       binary angles.
   * - 0x80C + 0x20 s
     - ``CAL_CORR_ROLL``
     - RO
     - Bits 15:0 correction of the roll, signed binary angle.
   * - 0x810 + 0x20 s
     - ``CAL_FLAGS``
     - RO
     - Flags of the sensor, see below.
   * - 0x814 + 0x20 s
     - ``CAL_UPDATES``
     - RO
     - Updates of the sensor with velocity rows, ground rows or both,
       32 bits, saturating.
   * - 0x818 + 0x20 s
     - ``CAL_REJECTS``
     - RO
     - Rejections of the sensor's velocity rows at ``CAL_GATE``, 32 bits,
       saturating.

Bits 3:0 of ``CAL_FLAGS`` change only at an update of the sensor. Bits 9:4 are
written for every configured sensor at every step. Sensors at or above the
frame's ``SENSOR_COUNT`` keep every read-out.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Flag
     - Meaning
   * - 0
     - ``OBS_YAW``
     - The last update found the yaw observed.
   * - 1
     - ``OBS_PITCH``
     - The last update found the pitch observed.
   * - 2
     - ``OBS_ROLL``
     - The last update found the roll observed.
   * - 3
     - ``LIMIT``
     - The clamp of the last update cut c at ``LIMIT``.
   * - 4
     - ``UPDATED``
     - The last step updated the sensor.
   * - 5
     - ``GATED``
     - The last step rejected the sensor's velocity rows at the gate.
   * - 6
     - ``PRIOR_REF``
     - The reference of the last step was the prior, and the sensor was
       updated or gated.
   * - 7
     - ``ALAT_REFUSED``
     - The last step refused the prior as the reference because of its lateral
       acceleration.
   * - 8
     - ``GND_UPDATED``
     - The last step updated the sensor with ground rows.
   * - 9
     - ``GND_GATED``
     - The last step rejected the sensor's ground rows at ``GND_CAL_GATE``.

Ground configuration
~~~~~~~~~~~~~~~~~~~~

All registers in this table are shadowed and RW. Heights of the vehicle frame
are in 1/1024 m as the mount position, and distances that a pass compares
with a detection are in 1/128 m as ``RANGE``. Angles are unsigned binary
angles (2\ :sup:`16` per turn). The gates, the band and the other slope limits
take their angle in radians as a slope, which is within 1 % of its tangent up
to 10 degrees. Their angle fields have 12 bits, up to 22.5 degrees.

.. list-table::
   :header-rows: 1
   :widths: 9 17 12 62

   * - Offset
     - Register
     - Reset
     - Fields
   * - 0x6C0
     - ``GND_CTRL``
     - 0x00044600
     - Bit 0 ``GND_EN`` (ground unit, in frames with ``FIT3D``). Bit 1
       ``GREC_EN`` (ground record). Bits 11:8 ``HEIGHT_SHIFT``, the shift k of
       the height averages' weight 2\ :sup:`-k`. Bits 15:12 ``ROAD_SHIFT``,
       the shift of the road plane's running means. A shift of 0 replaces the
       average with each new value. Bits 19:16 ``SEED_HOLD``, the number of
       ground fits in a row without a valid final plane after which a sensor's
       seed is dropped (reset value 4). A value of 0 acts as 1.
   * - 0x6C4
     - ``GND_REC_ADDR_LO``
     - 0
     - Bits 31:0 of the ground record address. Bits 6:0 must be zero.
   * - 0x6C8
     - ``GND_REC_ADDR_HI``
     - 0
     - Bits 7:0 hold address bits 39:32.
   * - 0x6CC
     - ``GROUND_Z``
     - 0
     - Bits 15:0, signed height of the road in the vehicle frame, 1/1024 m.
   * - 0x6D0
     - ``GND_WINDOW``
     - 0x14000280
     - Bits 15:0 ``GND_RANGE_MIN`` and bits 31:16 ``GND_RANGE_MAX``, 1/128 m
       (reset values 5 m and 40 m). ``GND_RANGE_MAX`` must not exceed 8,192
       (64 m).
   * - 0x6D4
     - ``GND_GATE1``
     - 0x002600B6
     - Pass 1 gate. Bits 11:0 the angle, bits 31:16 the floor, unsigned,
       1/128 m (reset values about 1 degree and 0.3 m).
   * - 0x6D8
     - ``GND_GATE2``
     - 0x0013005B
     - Pass 2 gate, as ``GND_GATE1`` (reset values about 0.5 degree and
       0.15 m). It is meant to be narrower than the pass 1 gate, and a wider
       one is legal.
   * - 0x6DC
     - ``GND_BAND``
     - 0x0013005B
     - Band of the ``GROUND`` label bit, as ``GND_GATE1`` (reset values about
       0.5 degree and 0.15 m).
   * - 0x6E0
     - ``GND_FIT``
     - 0x0014000D
     - Bits 13:0 ``GND_HUBER``, the Huber knee of the height residual,
       1/128 m (reset value about 0.1 m). A value of 0 acts as 1. Bits 28:16
       ``GND_MIN_COUNT``, the fewest candidates of a plane, at least 4
       (reset value 20).
   * - 0x6E4
     - ``GND_NOISE``
     - 0x00000004
     - Bits 15:0, floor of the residual variance of a plane, in
       (1/128 m)\ :sup:`2` for a detection of SNR weight 1. A value of 0 acts
       as 1.
   * - 0x6E8
     - ``GND_STRAY``
     - 0x00260222
     - Bits 11:0, the largest slope angle of a seed, and bits 31:16, the
       largest distance of its height from the nominal plane, 1/128 m. A seed
       beyond either is replaced by the nominal plane (reset values about
       3 degrees and 0.3 m).
   * - 0x6EC
     - ``GND_SUSPECT``
     - 0x00000024
     - Bits 11:0, the slope angle by which a plane must differ from the mean
       to be marked suspect (reset value about 0.2 degree).
   * - 0x6F0
     - ``GND_SIGMA``
     - 0x00F60001
     - Own error σ\ :sub:`g` of a reference slope, rad, S16 as in the filter
       configuration (reset value 2\ :sup:`-10`, about 0.06 degree). The
       weight of a ground row never exceeds 1 / σ\ :sub:`g`\ :sup:`2`.
   * - 0x6F4
     - ``GND_FRAME_GATE``
     - 0x0000005B
     - Bits 11:0, the largest change of a road-plane slope against its
       running mean in a frame that gives ground rows (reset value about
       0.5 degree).
   * - 0x6F8
     - ``GND_CAL_GATE``
     - 0x0000038E
     - Bits 15:0, gate angle of the ground rows in the calibration step
       (reset value about 5 degrees).

``MOUNT_Z`` of each sensor (frame configuration) gives the radar's height in
the vehicle frame, and the nominal plane of sensor s has
h = ``GROUND_Z`` - ``MOUNT_Z``\ :sub:`s`.

Ground status and read-outs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counters ``GND_FRAMES``, ``GND_GATED`` and ``GND_WR_ERR`` are 32 bits,
saturate at their maximum and are cleared by any write. The plane read-outs
of sensor s are at 0x900 + 0x20 s and the road read-outs at 0x9C0. ``G_HEIGHT``
to ``G_VAR`` and ``G_FLAGS`` bits 4:0 are written when the sensor's ground
passes end, and again when its passes end in the second pass of a sensor of
the relabel set. ``G_FLAGS`` bits 7:5, ``G_HEIGHT_ERR`` and the road read-outs are
written at the end of the fused job. All of them except ``G_HEIGHT_ERR``,
``G_CAL``, ``ROAD_MEAN_X`` and ``ROAD_MEAN_Y`` are cleared when a START is
accepted, so they read zero for a frame that is not a ground frame and for a
sensor without a ground fit. ``G_HEIGHT_ERR`` changes only at the end of a
fused job and at a clear, ``G_CAL`` only in a calibration step and at a
clear, and the running means only at the end of a fused job and at reset.

Heights are signed, 2\ :sup:`-16` m, in 24 bits sign-extended. Slopes are
signed, 2\ :sup:`-24`, in 32 bits, and saturate. Variances saturate at their
largest value.

.. list-table::
   :header-rows: 1
   :widths: 14 17 9 60

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x790
     - ``GND_STATUS``
     - RO
     - Bit 0 ``BUSY`` (from the first ground pass of the frame to the end of
       its fused job). Bit 1 ``WR_ERR`` (the ground record of the current or
       last ground frame got a write error). Bit 2 ``GATED`` (the last fused
       job found the road plane outside the frame gate or not valid). Bits 1
       and 2 clear when a START is accepted.
   * - 0x794
     - ``GND_FRAMES``
     - RW0C
     - Fused jobs completed.
   * - 0x798
     - ``GND_GATED``
     - RW0C
     - Fused jobs whose frame did not pass the frame gate.
   * - 0x79C
     - ``GND_WR_ERR``
     - RW0C
     - Ground records that got a write error response.
   * - 0x900 + 0x20 s
     - ``G_HEIGHT``
     - RO
     - h of the final plane, the road's height under the radar relative to
       the radar (negative for a road below it).
   * - 0x904 + 0x20 s
     - ``G_SLOPE_X``
     - RO
     - Slope a of the final plane, dz/dx. Equals φy of the radar against
       the road.
   * - 0x908 + 0x20 s
     - ``G_SLOPE_Y``
     - RO
     - Slope b of the final plane, dz/dy. Equals -φx of the radar against
       the road.
   * - 0x90C + 0x20 s
     - ``G_STAT``
     - RO
     - Bits 12:0 candidates of pass 2, bits 28:16 candidates of pass 1.
   * - 0x910 + 0x20 s
     - ``G_FLAGS``
     - RO
     - Flags of the sensor's plane, see below.
   * - 0x914 + 0x20 s
     - ``G_VAR``
     - RO
     - Residual variance of the final plane after the ``GND_NOISE`` floor,
       unsigned, (1/128 m)\ :sup:`2` for a detection of SNR weight 1,
       saturated at 2\ :sup:`32` - 1.
   * - 0x918 + 0x20 s
     - ``G_HEIGHT_ERR``
     - RO
     - Averaged height error, signed, 1/1024 m, sign-extended. Positive when
       the radar sits higher above the road than ``MOUNT_Z`` - ``GROUND_Z``.
   * - 0x91C + 0x20 s
     - ``G_CAL``
     - RO
     - Bits 15:0 calibration updates with ground rows, bits 31:16 rejections
       of ground rows at ``GND_CAL_GATE``, each saturating at 65,535.
   * - 0x9C0
     - ``ROAD_HEIGHT``
     - RO
     - Height of the road plane at the vehicle origin, in the vehicle frame.
   * - 0x9C4
     - ``ROAD_SLOPE_X``
     - RO
     - Slope of the road plane along x. Equals the body's pitch against the
       road, positive nose down.
   * - 0x9C8
     - ``ROAD_SLOPE_Y``
     - RO
     - Slope of the road plane along y. Equals minus the body's roll against
       the road, whose positive sense lowers the right side.
   * - 0x9CC
     - ``ROAD_STAT``
     - RO
     - Bit 0 ``VALID`` (at least one valid, non-suspect plane). Bit 1
       ``HELD_X`` and bit 2 ``HELD_Y`` (the slope is not determined and reads
       zero). Bit 3 ``GATE_PASS`` (the frame passed the frame gate). Bits
       13:8 the sensors with a valid final plane, bits 21:16 the valid,
       non-suspect sensors that form the road plane, bits 29:24 the suspects.
   * - 0x9D0
     - ``ROAD_VAR_H``
     - RO
     - Variance of the road height, signed, 2\ :sup:`-32` m\ :sup:`2`.
   * - 0x9D4
     - ``ROAD_VAR_X``
     - RO
     - Variance of the x slope, signed, 2\ :sup:`-40`.
   * - 0x9D8
     - ``ROAD_COV_XY``
     - RO
     - Covariance of the two slopes, signed, 2\ :sup:`-40`.
   * - 0x9DC
     - ``ROAD_VAR_Y``
     - RO
     - Variance of the y slope, signed, 2\ :sup:`-40`.
   * - 0x9E0
     - ``ROAD_MEAN_X``
     - RO
     - Running mean of ``ROAD_SLOPE_X``, signed, 2\ :sup:`-24`.
   * - 0x9E4
     - ``ROAD_MEAN_Y``
     - RO
     - Running mean of ``ROAD_SLOPE_Y``, signed, 2\ :sup:`-24`.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Flag
     - Meaning
   * - 0
     - ``RUN``
     - The sensor had a ground fit in the frame.
   * - 1
     - ``VALID``
     - The final plane is valid.
   * - 2
     - ``HELD_X``
     - Slope a of the final plane is held at zero.
   * - 3
     - ``HELD_Y``
     - Slope b of the final plane is held at zero.
   * - 4
     - ``SEED_NOMINAL``
     - Pass 1 used the nominal plane as its reference.
   * - 5
     - ``SUSPECT``
     - The fused job marked the plane suspect.
   * - 6
     - ``REF``
     - The sensor has a reference that determines at least one slope.
   * - 7
     - ``ROWS``
     - The sensor's ground rows may enter the calibration step of the frame
       (valid, a reference, a slope not held that the reference determines,
       and the frame gate passed).

Legal configuration
~~~~~~~~~~~~~~~~~~~

A START is refused as illegal when, in the shadow registers:

* ``SENSOR_COUNT`` is 0 or above 6,
* ``BUDGET`` is 0 or above 256,
* bits 6:0 of ``DESC_ADDR_LO`` or of ``EGO_ADDR_LO`` are not zero,
* ``T_MOVE`` is below ``T``,
* ``MIN_INLIERS`` is below 3 in 2-D mode or below 4 in 3-D mode,
* ``UNFOLD`` is set and ``VUNAMB`` of a sensor below ``SENSOR_COUNT`` is below
  512 (1 m/s),
* ``UNFOLD`` is set, ``ALIAS_K`` is not zero, and ``ALIAS_STEP`` is zero or not
  below 2 ``VUNAMB`` of a sensor below ``SENSOR_COUNT``,
* ``KF_EN`` is set and bits 5:0 of ``KF_REC_ADDR_LO`` are not zero,
* ``KF_EN`` is set and ``KF_GAP`` is 0 or at least 2\ :sup:`31`,
* ``CAL_EN`` and ``REC_EN`` are set and bits 6:0 of ``CAL_REC_ADDR_LO`` are
  not zero,
* ``CAL_EN`` is set and bits 15:0 of ``CAL_EPS`` are zero,
* ``GND_EN`` and ``GREC_EN`` are set and bits 6:0 of ``GND_REC_ADDR_LO`` are
  not zero,
* ``GND_EN`` is set and ``GND_RANGE_MAX`` is above 8,192,
* ``GND_EN`` is set and ``GND_MIN_COUNT`` is below 4.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Outcome
   * - START while a frame runs
     - Ignored. ``ERR_BUSY`` counts it, ``STATUS.BUSY_ERR`` and
       ``IRQ_STATUS.START_ERR`` are set. The running frame is not disturbed.
   * - START with an illegal configuration
     - Refused, no frame starts and the active copies keep their values.
       ``ERR_CONFIG`` counts it, ``STATUS.CFG_ERR`` and ``IRQ_STATUS.START_ERR``
       are set.
   * - Descriptor in error
     - ``ERR_DESC`` counts it. The sensor gets ``SENSOR_MISSING`` and
       ``LOW_CONSENSUS``, no list read and no labels.
   * - Read error on the descriptor burst
     - ``ERR_RRESP`` counts it and ``ERR_DESC`` does not. Every sensor gets ``SENSOR_MISSING``,
       ``READ_ERROR`` and ``LOW_CONSENSUS``. No list is read and no labels are
       written. The ego record is written and the frame completes.
   * - Read error on a list burst
     - ``ERR_RRESP`` counts the burst. The rest of the list is still read and
       discarded. The sensor gets ``SENSOR_MISSING``, ``READ_ERROR`` and
       ``LOW_CONSENSUS`` and no labels. Other sensors are not affected.
   * - Read error on a list burst of the second read of a sensor of the
       relabel set
     - ``ERR_RRESP`` counts the burst. The rest of the list is still read and
       discarded. The sensor gets ``READ_ERROR`` when the read ends. Its
       labels and ground results stay those of its first pass, and its other
       flags, results and read-outs do not change.
   * - Write error on a label burst
     - ``ERR_BRESP`` counts it and the sensor gets ``WRITE_ERROR``. The frame
       goes on.
   * - Write error on the ego record
     - ``ERR_BRESP`` counts it. The frame completes.
   * - Write error on the ground record
     - ``ERR_BRESP`` and ``GND_WR_ERR`` count it, ``GND_STATUS.WR_ERR`` is
       set, and bit 6 of the frame's ``FRAME_FLAGS`` is set. The ego record
       waits for this response, so its flag never depends on the bus timing.
       The frame completes.
   * - Any AXI error response except on a filter or calibration record
     - ``STATUS.AXI_ERR`` and ``IRQ_STATUS.AXI_ERR`` are set.
   * - Write error on a filter record
     - ``KF_WR_ERR`` counts it, ``KF_STATUS.WR_ERR`` and
       ``IRQ_STATUS.FILTER_ERR`` are set, and ``FILTER_DONE`` is set as for
       any record. No frame flag, ``ERR_BRESP`` or ``AXI_ERR`` changes.
   * - Write error on a calibration record
     - ``CAL_WR_ERR`` counts it, ``CAL_STATUS.WR_ERR`` is set, and
       ``CAL_DONE`` is set as for any record. No frame flag, ``ERR_BRESP`` or
       ``AXI_ERR`` changes, because the ego record has already been written.
   * - Measurement late, dropped for a full queue, or flushed
     - Counted in ``KF_LATE``, ``KF_MEAS_DROP`` or ``KF_FLUSH``, and
       ``IRQ_STATUS.FILTER_ERR`` is set. Only a late measurement writes a
       record. The frame is not affected.
   * - IMU sample not after the previous one or the anchor, or beyond the gap
       limit
     - Dropped (``KF_DROP_SAMPLE``) or a time-base reset (``KF_TB_RESET``), see
       Times and samples. No interrupt.

A list with count 0 is not an error. Such a sensor writes no labels and gets
``LOW_CONSENSUS``.

A reset during a ground pass, a ground job or the ground record abandons the
frame as any reset does. The ground state and the running means return to
their reset values, so the next ground frame starts from the nominal planes.
Too few candidates for a plane is not an error. The plane is then not valid,
and the sensor's labels have ``GROUND`` clear.

Contention
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - APB write to a shadow register during a frame
     - The shadow copy changes at once. The running frame keeps using the active
       copy, and the new value takes effect at the next accepted START.
   * - START while busy
     - Ignored and counted, see Errors.
   * - A hardware set of an ``IRQ_STATUS`` bit and a W1C of the same bit in the
       same cycle
     - The set wins and the bit stays 1.
   * - A counter increment and a write to the counter in the same cycle
     - The write wins and the counter reads 0 afterwards.
   * - Frame done and a START in the same cycle (the access phase of the
       ``CTRL`` write falls in the cycle at whose end ``FRAME_DONE`` is set and
       ``BUSY`` clears)
     - The START sees the block busy and is ignored.
   * - Label writes and the ego-record write
     - The ego record is written only after the write response of the last label
       burst, so the two never overlap.
   * - Label writes of consecutive sensors
     - Written in sensor order, and the second passes of the sensors of the
       relabel set after every first pass, in ascending sensor order.
       If two label arrays overlap, the labels written last remain.
   * - A START that disables the filter while a measurement waits for its
       update
     - The measurement is flushed and counted, with ``FILTER_ERR`` and without
       a record or ``FILTER_DONE``. An update that is running has not
       completed, so its result is discarded.
   * - A START that disables the filter, or a time-base reset, after the
       update of a measurement has ended but during its re-propagation
     - The update counts as completed and its record is written. The
       re-propagation is abandoned.
   * - An IMU beat taken in the cycle in which the active copies of an
       accepted START change, which is the second rising edge of ``clk``
       after the one that completes the access phase of the ``CTRL`` write
     - The beat belongs to the setting before the START. It is discarded when
       the filter was disabled, and flushed with the input FIFO when the START
       disables the filter.
   * - A read of ``KF_SNAP_TIME`` in the cycle in which the filter becomes
       uninitialized
     - The snapshot holds either the last state or zeros.
   * - A time-base reset by a beat taken before an accepted START whose check
       ends while the START is being judged
     - The order is free. Either the measurement is queued first and flushed
       by the reset, or it is judged after the reset against the new time
       origin and the emptied queue. It never waits at a frame time judged
       against the old time base.
   * - A START accepted after a START that disables the filter, before the
       filter has forgotten its time origin (for example while an update
       still runs)
     - The measurement is queued without a time origin, as after any
       disabling START, and its record has ``UNINIT`` set.
   * - A START while an update runs
     - The update completes with its own latched settings. The new
       measurement is queued behind it, or dropped when both entries are
       taken.
   * - The ego record and a filter record
     - The filter record of a frame is written after the write response of
       that frame's ego record. It may fall between the next frame's label
       bursts, never inside a burst. A filter record must not overlap any
       address that a frame reads or writes, or the outcome is undefined.
   * - Filter records of consecutive measurements
     - Written in measurement order.
   * - START while the calibration step of the previous frame runs
     - The START is accepted (the frame is done) and the active copies change
       at once. The step completes with the settings of its own frame, and
       writes its record and ``CAL_DONE`` as that frame's step, also when the
       START disables calibration. The mount matrices and the descriptor read
       of the new frame, and the clears of that START, wait for the end of the
       step.
   * - The ego record and a calibration record
     - The calibration record of a frame is written after the end of its step
       and after the write response of that frame's ego record, ahead of every
       write burst that has not started when it becomes ready. It may fall
       between the next frame's label bursts, never inside a burst. It must
       not overlap any address that a frame reads or writes, or the outcome
       is undefined.
   * - A filter record and a calibration record that are both ready
     - The order is free.
   * - A read of a calibration read-out while a step runs
     - It returns the value before or after the update of that sensor, never
       a mix of the two.
   * - A change of a mount register and the sensor's ``CAL_CLEAR`` bit at the
       same START
     - One clear, of the calibration state and of the ground state.
   * - A change of ``GROUND_Z`` and a clear of a sensor at the same START
     - Every height average is cleared, and the sensor's seed.
   * - START while a ground pass, a ground job or the ground record runs
     - The frame is busy, so the START is ignored and counted, see Errors.
   * - A ground job and a calibration step
     - Never meet. The step of a frame waits for its fused job, and the step
       of the previous frame ends before the mount matrices of the frame, and
       so before its first ground job.
   * - The ground record and the label writes, the ego record, a filter or a
       calibration record
     - The ground record is written after the write response of the frame's
       last label burst, and the ego record after the ground record's write
       response. A ready calibration record goes first, as before. The order
       of the ground record and a ready filter record is free, and no record
       is written inside another burst. The ground record may overlap the
       lists and the descriptor table, because it is written after every read
       of the frame, and must not overlap the ego record, a label array or
       another record, or the outcome is undefined.
   * - A read of a ground read-out while the fused job ends
     - The road read-outs, ``G_FLAGS`` bits 7:5 and every ``G_HEIGHT_ERR``
       change in one cycle, so a read returns the value before or after the
       job, never a mix.
   * - A read of ``KF_SNAP_TIME`` while the current state steps
     - The snapshot holds the state after a whole step, never a mix of two.
   * - AXI reads and writes
     - The read and write channels run independently and the block assumes no
       order between them. Label arrays must not overlap the descriptor table
       or any list of the same frame, or the outcome is undefined. The ego
       record may overlap them, because it is written after every read of the
       frame (after reset both addresses are 0).

Software header
---------------

The register map is also given as a C header, ``sw/hem_regs.h``.
