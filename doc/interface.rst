Hronov-EME interface specification
===================================

Hronov-EME estimates the ego-motion of a vehicle from up to six radars. For every
frame it reads a descriptor table and each sensor's detection list over its AXI4
master, fits each sensor's velocity, writes one label per detection back to memory,
writes one ego record, and raises a level interrupt. Software configures it over
APB4. This document specifies everything that can be seen at the ports, in the
registers and in memory. The arithmetic behind the results is given to the bit in
the Hronov-EME microarchitecture specification.

Clock and reset
---------------

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``. The APB slave and the AXI master run on ``clk``. The reset is asserted
asynchronously and released through a two-flop synchronizer, so the block leaves
reset on the second rising edge of ``clk`` after ``rst_n`` rises.

While the synchronized reset is asserted:

* ``pready`` is low, so no APB transfer completes,
* ``m_axi_arvalid``, ``m_axi_awvalid`` and ``m_axi_wvalid`` are low,
* ``m_axi_rready`` and ``m_axi_bready`` are low,
* ``irq`` is low.

There is one reset domain, so a reset always resets the whole block. Every
register returns to its reset value, the frame in progress is abandoned, and the
block forgets every AXI transaction in flight. It will not accept the outstanding
read data or write responses of those transactions, and it will not send the
remaining write data of a burst whose address was accepted. The interconnect and
the memory behind it must therefore be reset together with the block. An APB
access that starts in the first cycle after the block leaves reset completes
normally.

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
     - APB4 write strobes. A register byte is written only where its strobe is set.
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
       access takes two cycles.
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
   list is read, fitted, refined and labeled. The labels of sensor s are written before
   those of sensor s + 1. Reading the list of sensor s + 1 overlaps fitting
   sensor s.
6. After the last sensor is refined, the block fuses the sensor fits into the
   vehicle twist and updates the mount-yaw monitor. After that and the write
   response of the last label burst of the frame, it writes the ego record to
   ``EGO_ADDR`` as one burst of 8 beats.
7. After the write response of the ego record, ``FRAME_COUNT`` is incremented,
   ``FRAME_CYCLES`` is updated, ``STATUS.BUSY`` clears and
   ``IRQ_STATUS.FRAME_DONE`` is set.

The outputs of a frame depend only on the active configuration and on the memory
contents. They are bit-identical whatever the latency and backpressure of the
memory.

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

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Description
   * - 1:0
     - ``CLASS``
     - 0 stationary, 1 moving, 2 ambiguous, 3 gated.
   * - 3:2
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
       ``TWIST_STATUS``). Bits 31:8 are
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
       bit 1 ``FIT3D`` (the active mode), bits 10:8 ``SENSOR_COUNT``, bits 14:12
       the number of sensors that entered the twist solve, bits 20:16 the twist
       states that hold their fallback because their pivot failed or, in 3-D
       mode, because no sensor in the solve had vertical information (bit 16 vx,
       17 vy, 18 vz, 19 yaw rate, 20 pitch rate). Other bits zero.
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
set, else zero. Its covariance row and column are zero. With no usable sensor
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
       ``PRIOR_REJECT``.
   * - 2
     - ``LOW_CONSENSUS``
     - The fit produced no hypothesis, or the winner has fewer inliers than
       ``MIN_INLIERS`` or an inlier ratio below ``LOW_CONS``, or the last
       refinement pass found fewer than ``MIN_INLIERS`` inliers. Also set for a
       missing sensor. A low-consensus sensor is left out of the twist.
   * - 3
     - ``SENSOR_MISSING``
     - The descriptor was in error, or a read error hit the descriptor table or
       the sensor's list.
   * - 4
     - ``MOUNT_MISALIGNED``
     - The sensor's averaged mount-yaw error (``R_YAW_ERR``) has a magnitude
       above ``MONITOR_THR`` after this frame's update.
   * - 5
     - ``READ_ERROR``
     - A read error hit the descriptor table or the sensor's list.
   * - 6
     - ``WRITE_ERROR``
     - A write error response was received for one of the sensor's label bursts.
   * - 7
     - ``FALLBACK_2D``
     - In 3-D mode the sensor was fitted in 2-D because of a small elevation span.

Registers
---------

Every register is 32 bits wide. Bits not listed read as zero and ignore writes.
The configuration registers at 0x040 to 0x1BF are shadow registers. A write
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
     - 0x454D0100
     - Block identifier and version.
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
       ignored), bit 2 ``AXI_ERR`` (an AXI error response was received).
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per ``IRQ_STATUS`` bit. ``irq`` is the OR of the enabled status
       bits.
   * - 0x014
     - ``FRAME_COUNT``
     - RO
     - 0
     - Frames completed since reset.
   * - 0x018
     - ``FRAME_CYCLES``
     - RO
     - 0
     - Cycles from the first read address handshake of the last completed frame
       to the cycle in which its ``FRAME_DONE`` was set.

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
       5.625 degrees.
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

The error counters are 32 bits, saturate at their maximum and are cleared by any
write. The drop counters count the records of the current or last frame and are
cleared when a START is accepted. The read-outs of sensor s are written when its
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
       flags, ``WRITE_ERROR`` included as soon as the error response arrives
       and ``MOUNT_MISALIGNED`` once the frame's monitor step ends.
   * - 0x314 + 0x20 s
     - ``R_SPAN``
     - RO
     - Bits 5:0 azimuth span, bits 13:8 elevation span, bits 28:16 accepted count.
   * - 0x318 + 0x20 s
     - ``R_YAW_ERR``
     - RO
     - Averaged mount-yaw error of the sensor, signed binary angle,
       sign-extended. It estimates ``MOUNT_YAW`` minus the actual yaw of the
       sensor, so subtracting it from ``MOUNT_YAW`` corrects the mount. It is not cleared by START. It is cleared by reset and by
       an accepted START that changes the sensor's active ``MOUNT_YAW``, and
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
       ``USABLE`` (the sensor entered the twist solve).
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
``MOUNT_YAW`` from the third access.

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
  below 2 ``VUNAMB`` of a sensor below ``SENSOR_COUNT``.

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
   * - Write error on a label burst
     - ``ERR_BRESP`` counts it and the sensor gets ``WRITE_ERROR``. The frame
       goes on.
   * - Write error on the ego record
     - ``ERR_BRESP`` counts it. The frame completes.
   * - Any AXI error response
     - ``STATUS.AXI_ERR`` and ``IRQ_STATUS.AXI_ERR`` are set.

A list with count 0 is not an error. Such a sensor writes no labels and gets
``LOW_CONSENSUS``.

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
     - Written in sensor order. If two label arrays overlap, the later sensor's
       labels remain.
   * - AXI reads and writes
     - The read and write channels run independently and the block assumes no
       order between them. Label arrays must not overlap the descriptor table
       or any list of the same frame, or the outcome is undefined. The ego
       record may overlap them, because it is written after every read of the
       frame (after reset both addresses are 0).

Software header
---------------

The register map is also given as a C header, ``sw/hem_regs.h``.
