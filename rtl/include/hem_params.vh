// Hronov-EME widths and sizes

// Build limits
localparam integer HEM_SENSORS       = 6;
localparam integer HEM_SENSOR_W      = 3;
localparam integer HEM_MAX_DET       = 4096;
localparam integer HEM_COUNT_W       = 13;
localparam integer HEM_INDEX_W       = 12;
localparam integer HEM_MAX_BUDGET    = 256;
localparam integer HEM_BUDGET_W      = 9;
localparam integer HEM_SET_CAP_W     = 11;
localparam integer HEM_LANES         = 16;
localparam integer HEM_BATCH         = 4;
localparam integer HEM_ROW_W         = 8;

// Bus widths
localparam integer HEM_APB_ADDR_W    = 12;
localparam integer HEM_APB_DATA_W    = 32;
localparam integer HEM_AXI_ADDR_W    = 40;
localparam integer HEM_AXI_DATA_W    = 128;
localparam integer HEM_AXI_STRB_W    = 16;
localparam integer HEM_AXI_ID_W      = 4;
localparam integer HEM_AXI_MAX_BEATS = 16;
localparam integer HEM_AXI_MAX_OUTST = 16;

// Number formats
localparam integer HEM_ANGLE_W       = 16;
localparam integer HEM_COS_W         = 18;
localparam integer HEM_COS_FRAC      = 17;
localparam integer HEM_DOPPLER_W     = 16;
localparam integer HEM_WEIGHT_W      = 8;
localparam integer HEM_VEL_W         = 20;
localparam integer HEM_VEL_FRAC      = 11;
localparam integer HEM_RES_W         = 24;
localparam integer HEM_RES_FINE_BITS = 2;
localparam integer HEM_RES_FINE_W    = HEM_RES_W + HEM_RES_FINE_BITS;
localparam integer HEM_THR_W         = 14;
localparam integer HEM_VU_W          = 16;
localparam integer HEM_WRAP_RECIP_W  = 28;
localparam integer HEM_WRAP_RECIP_SH = 39;
localparam integer HEM_UNFOLD_MAX    = 7;
localparam integer HEM_UNFOLD_W      = 4;
localparam integer HEM_COST_W        = 48;
localparam integer HEM_COST_SHIFT    = 8;
localparam integer HEM_SPAN_BINS     = 64;
localparam integer HEM_SPAN_W        = 6;
localparam integer HEM_RATIO_W       = 7;
localparam integer HEM_ITER_W        = 16;
localparam integer HEM_DEG2RAD_Q22   = 73204;

// Store entry
localparam integer HEM_ENTRY_W       = 79;
// The store, ingest and DCU move to this width when the range is carried
localparam integer HEM_ENTRY_GND_W   = 95;
localparam integer HEM_RAM_W         = 128;
localparam integer HEM_RAM_DEPTH     = 256;
localparam integer HEM_RAM_ADDR_W    = 8;
localparam integer HEM_CMP_W         = 39;
localparam integer HEM_CMP_DEPTH     = 2048;
localparam integer HEM_CMP_ADDR_W    = 11;

// Sensor velocity bundle (vx, vy, vz)
localparam integer HEM_VEL3_W        = 3 * HEM_VEL_W;
localparam integer HEM_U3_W          = 3 * HEM_COS_W;

// Solver floating point: sign, 10-bit exponent, 30-bit magnitude
localparam integer HEM_FLT_W         = 41;
localparam integer HEM_FLT_MAG_W     = 30;
localparam integer HEM_FLT_EXP_W     = 10;
localparam integer HEM_FLT_EXP_MAX   = 511;
localparam integer HEM_FLT_EXP_MIN   = -512;
localparam [40:0]  HEM_FLT_ZERO      = 41'd0;
localparam [40:0]  HEM_FLT_ONE       = {1'b0, 10'h3E3, 30'h2000_0000};
localparam [40:0]  HEM_FLT_DEG2RAD   = {1'b0, 10'h3DD, 30'h23BE_8D45};
localparam [40:0]  HEM_FLT_BAM       = {1'b0, 10'h3F0, 30'h28BE_60DC};

// LDL engine
localparam integer HEM_LDL_MAX_N     = 5;
localparam integer HEM_LDL_N_W       = 3;
localparam integer HEM_LDL_TRI       = 15;
localparam integer HEM_PIVOT_SHIFT   = 10;

// Refiner
localparam integer HEM_REF_PASSES    = 3;
localparam integer HEM_REF_STATES    = 3;
localparam integer HEM_REF_TRI       = 6;
localparam integer HEM_ACC_W         = 48;
localparam integer HEM_REF_GRAD_BITS = 2;
localparam integer HEM_REF_GRAD_ACC_W = HEM_ACC_W + HEM_REF_GRAD_BITS;
localparam integer HEM_HUBER_W       = 14;
localparam integer HEM_HUBER_INDEX_W = 6;
localparam integer HEM_HUBER_WEIGHT_W = 9;
localparam integer HEM_HUBER_KH_W    = 25;
localparam integer HEM_HUBER_KH_SHIFT = 22;
localparam integer HEM_REF_Q_W       = 17;
localparam integer HEM_NOISE_VAR_W   = 16;
localparam integer HEM_VAR_W         = 32;
localparam integer HEM_COV_WORD_W    = 32;

// Fusion and mount-yaw monitor
localparam integer HEM_TWIST_STATES  = 5;
localparam integer HEM_TWIST_TRI     = 15;
localparam integer HEM_TWIST_WORD_W  = 32;
localparam integer HEM_YAW_ERR_W     = 16;
localparam integer HEM_YAW_AVG_W     = 32;
localparam integer HEM_ALPHA_W       = 4;
localparam integer HEM_MIN_SPEED_W   = 16;
localparam integer HEM_MONITOR_THR_W = 16;

// Floating-point unit latencies, in cycles from in_valid to out_valid
localparam integer HEM_FMUL_LAT      = 4;
localparam integer HEM_FADD_LAT      = 4;
localparam integer HEM_FCONV_LAT     = 3;

// Mount registers
localparam integer HEM_MOUNT_W       = 16;
