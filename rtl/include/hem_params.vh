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
localparam integer HEM_RAM_W         = 128;
localparam integer HEM_RAM_DEPTH     = 256;
localparam integer HEM_RAM_ADDR_W    = 8;
localparam integer HEM_CMP_W         = 39;
localparam integer HEM_CMP_DEPTH     = 2048;
localparam integer HEM_CMP_ADDR_W    = 11;

// Sensor velocity bundle (vx, vy, vz)
localparam integer HEM_VEL3_W        = 3 * HEM_VEL_W;
localparam integer HEM_U3_W          = 3 * HEM_COS_W;
