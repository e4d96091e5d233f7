// Ground plane fields and widths

// Lanes of a pass
localparam integer GND_LANES          = 4;
localparam integer GND_ROW_CYCLES     = HEM_LANES / GND_LANES;
localparam integer GND_LANE_W         = 2;

// Coordinates and residual, signed, 2^-7 m
localparam integer GND_COORD_W        = 15;
localparam integer GND_RESID_W        = 20;
localparam integer GND_DIST_FRAC      = 7;
localparam integer GND_RANGE_W        = 16;

// Fixed-point plane, 18 bits each: h in 2^-7 m, slopes Q1.17
localparam integer GND_PLANE_FIELD_W  = 18;
localparam integer GND_SLOPE_FRAC     = 17;
localparam integer GND_PLANE_W        = 3 * GND_PLANE_FIELD_W;
localparam integer GND_PLANE_H_LSB    = 0;
localparam integer GND_PLANE_A_LSB    = 18;
localparam integer GND_PLANE_B_LSB    = 36;

// Slope of a 12-bit angle field: rnd(A * 51472, 12), Q1.17
localparam integer GND_ANGLE_SLOPE    = 51472;
localparam integer GND_ANGLE_SLOPE_W  = 16;
localparam integer GND_ANGLE_SHIFT    = 12;

// Band or gate handed over as slope and floor
localparam integer GND_TOL_SLOPE_LSB  = 0;
localparam integer GND_TOL_FLOOR_LSB  = 16;
localparam integer GND_TOL_W          = 32;

// Candidate weight q and the Huber index j of |e| * KG / 2^20
localparam integer GND_WEIGHT_W       = HEM_WEIGHT_W;
localparam integer GND_KNEE_RECIP_W   = 25;
localparam integer GND_KNEE_RECIP_SH  = 24;
localparam integer GND_HUBER_INDEX_SH = 20;

// Sums of a pass: n and the ten weighted sums S0 to Szz
localparam integer GND_N_W            = HEM_COUNT_W;
localparam integer GND_SUM_W          = 48;
localparam integer GND_SUMS           = 10;
localparam integer GND_SUMS_W         = GND_SUMS * GND_SUM_W;
localparam integer GND_SUM_S0         = 0;
localparam integer GND_SUM_SX         = 1;
localparam integer GND_SUM_SY         = 2;
localparam integer GND_SUM_SZ         = 3;
localparam integer GND_SUM_SXX        = 4;
localparam integer GND_SUM_SXY        = 5;
localparam integer GND_SUM_SYY        = 6;
localparam integer GND_SUM_SXZ        = 7;
localparam integer GND_SUM_SYZ        = 8;
localparam integer GND_SUM_SZZ        = 9;

// Jobs of the engine
localparam integer GND_JOB_KIND_W     = 2;
localparam [1:0] GND_JOB_PASS1        = 2'd0;
localparam [1:0] GND_JOB_PASS2        = 2'd1;
localparam [1:0] GND_JOB_FUSED        = 2'd2;

// Held slopes, also the input mask of pass 2
localparam integer GND_HELD_W         = 2;
localparam integer GND_HELD_A         = 0;
localparam integer GND_HELD_B         = 1;

// Ground rows: row 0 measures phi x, row 1 phi y
localparam integer GND_ROWS_W         = 2;
localparam integer GND_ROW_X          = 0;
localparam integer GND_ROW_Y          = 1;

// G_FLAGS bits, also record bits 31:24 of a sensor beat
localparam integer GND_FLAG_RUN       = 0;
localparam integer GND_FLAG_VALID     = 1;
localparam integer GND_FLAG_HELD_X    = 2;
localparam integer GND_FLAG_HELD_Y    = 3;
localparam integer GND_FLAG_SEED_NOMINAL = 4;
localparam integer GND_FLAG_SUSPECT   = 5;
localparam integer GND_FLAG_REF       = 6;
localparam integer GND_FLAG_ROWS      = 7;
localparam integer GND_FLAGS_W        = 8;
localparam integer GND_FLAGS_PASS_W   = 5;

// ROAD_STAT fields
localparam integer GND_ROAD_VALID     = 0;
localparam integer GND_ROAD_HELD_X    = 1;
localparam integer GND_ROAD_HELD_Y    = 2;
localparam integer GND_ROAD_GATE_PASS = 3;
localparam integer GND_ROAD_PLANES_LSB = 8;
localparam integer GND_ROAD_USED_LSB  = 16;
localparam integer GND_ROAD_SUSPECTS_LSB = 24;
localparam integer GND_ROAD_SET_W     = HEM_SENSORS;

// GND_STATUS bits
localparam integer GND_STATUS_BUSY    = 0;
localparam integer GND_STATUS_WR_ERR  = 1;
localparam integer GND_STATUS_GATED   = 2;
localparam integer GND_STATUS_W       = 3;

// Counter increments
localparam integer GND_CNT_FRAMES     = 0;
localparam integer GND_CNT_GATED      = 1;
localparam integer GND_CNT_WR_ERR     = 2;
localparam integer GND_CNT_W          = 3;

// Read-out formats
localparam integer GND_HEIGHT_W       = 24;
localparam integer GND_HEIGHT_FRAC    = 16;
localparam integer GND_SLOPE_W        = 32;
localparam integer GND_SLOPE_OUT_FRAC = 24;
localparam integer GND_VAR_FRAC       = 14;
localparam integer GND_VAR_H_FRAC     = 32;
localparam integer GND_VAR_SLOPE_FRAC = 40;
localparam integer GND_EH_W           = 16;
localparam integer GND_EH_FRAC        = 10;
localparam integer GND_AVG_W          = 32;
localparam integer GND_AVG_FRAC       = 26;
localparam integer GND_MEAN_W         = 32;
localparam integer GND_GATE_SHIFT     = 7;
localparam integer GND_MISS_W         = 4;

// G_STAT fields
localparam integer GND_STAT_N2_LSB    = 0;
localparam integer GND_STAT_N1_LSB    = 16;

// Per-sensor read-out words, G_HEIGHT to G_HEIGHT_ERR
localparam integer GND_RO_HEIGHT      = 0;
localparam integer GND_RO_SLOPE_X     = 1;
localparam integer GND_RO_SLOPE_Y     = 2;
localparam integer GND_RO_STAT        = 3;
localparam integer GND_RO_FLAGS       = 4;
localparam integer GND_RO_VAR         = 5;
localparam integer GND_RO_HEIGHT_ERR  = 6;
localparam integer GND_RO_WORDS       = 7;
localparam integer GND_READOUT_W      = GND_RO_WORDS * 32;

// Road words, ROAD_HEIGHT to ROAD_MEAN_Y
localparam integer GND_ROAD_HEIGHT    = 0;
localparam integer GND_ROAD_SLOPE_X   = 1;
localparam integer GND_ROAD_SLOPE_Y   = 2;
localparam integer GND_ROAD_STAT      = 3;
localparam integer GND_ROAD_VAR_H     = 4;
localparam integer GND_ROAD_VAR_X     = 5;
localparam integer GND_ROAD_COV_XY    = 6;
localparam integer GND_ROAD_VAR_Y     = 7;
localparam integer GND_ROAD_MEAN_X    = 8;
localparam integer GND_ROAD_MEAN_Y    = 9;
localparam integer GND_ROAD_JOB_WORDS = 8;
localparam integer GND_ROAD_WORDS     = 10;
localparam integer GND_ROAD_JOB_W     = GND_ROAD_JOB_WORDS * 32;
localparam integer GND_ROAD_OUT_W     = GND_ROAD_WORDS * 32;

// Words of a pass-2 job: G_HEIGHT, G_SLOPE_X, G_SLOPE_Y, G_VAR, then eh
localparam integer GND_JOB_HEIGHT_LSB = 0;
localparam integer GND_JOB_SLOPE_X_LSB = 32;
localparam integer GND_JOB_SLOPE_Y_LSB = 64;
localparam integer GND_JOB_VAR_LSB    = 96;
localparam integer GND_JOB_EH_LSB     = 128;
localparam integer GND_JOB_WORDS_W    = 144;

// Record: two road beats, then one beat per sensor
localparam integer GND_REC_ROAD_BEATS = 2;
localparam integer GND_REC_MAX_BEATS  = GND_REC_ROAD_BEATS + HEM_SENSORS;
localparam integer GND_REC_BEATS_W    = 4;
localparam integer GND_REC_BEAT_W     = HEM_AXI_DATA_W;
localparam integer GND_REC_W          = 8 * GND_REC_BEAT_W;
localparam integer GND_REC_ALIGN_W    = 7;
localparam integer GND_REC_HEIGHT_LSB = 0;
localparam integer GND_REC_FLAGS_LSB  = 24;
localparam integer GND_REC_SLOPE_X_LSB = 32;
localparam integer GND_REC_SLOPE_Y_LSB = 64;
localparam integer GND_REC_COUNT_LSB  = 96;
localparam integer GND_REC_COUNT_W    = 13;
localparam integer GND_REC_HEIGHT_ERR_LSB = 112;

// Limits of the legality check
localparam integer GND_RANGE_MAX_LIMIT = 8192;
localparam integer GND_MIN_COUNT_LEAST = 4;
