// Hronov-EME memory and entry fields

// Descriptor beat
localparam integer DESC_LIST_ADDR_LSB  = 0;
localparam integer DESC_LIST_ADDR_MSB  = 39;
localparam integer DESC_COUNT_LSB      = 48;
localparam integer DESC_COUNT_MSB      = 63;
localparam integer DESC_LABEL_ADDR_LSB = 64;
localparam integer DESC_LABEL_ADDR_MSB = 103;
localparam integer DESC_ENABLE_BIT     = 127;

// Detection record
localparam integer REC_RANGE_LSB       = 0;
localparam integer REC_RANGE_MSB       = 15;
localparam integer REC_AZ_LSB          = 16;
localparam integer REC_AZ_MSB          = 31;
localparam integer REC_EL_LSB          = 32;
localparam integer REC_EL_MSB          = 47;
localparam integer REC_DOPPLER_LSB     = 48;
localparam integer REC_DOPPLER_MSB     = 63;
localparam integer REC_SNR_LSB         = 64;
localparam integer REC_SNR_MSB         = 79;
localparam integer REC_FLAGS_LSB       = 80;
localparam integer REC_FLAGS_MSB       = 95;
localparam integer REC_FLAG_INVALID    = 80;

// Label word
localparam integer LBL_CLASS_LSB       = 0;
localparam integer LBL_CLASS_MSB       = 1;
localparam integer LBL_GROUND_BIT      = 2;
localparam integer LBL_UNFOLD_LSB      = 4;
localparam integer LBL_UNFOLD_MSB      = 7;
localparam integer LBL_VEL_LSB         = 16;
localparam integer LBL_VEL_MSB         = 31;

localparam [1:0] LBL_STATIONARY        = 2'd0;
localparam [1:0] LBL_MOVING            = 2'd1;
localparam [1:0] LBL_AMBIGUOUS         = 2'd2;
localparam [1:0] LBL_GATED             = 2'd3;
localparam [3:0] LBL_UNFOLD_INVALID    = 4'b1000;

// Store entry
localparam integer ENT_UX_LSB          = 0;
localparam integer ENT_UX_MSB          = 17;
localparam integer ENT_UY_LSB          = 18;
localparam integer ENT_UY_MSB          = 35;
localparam integer ENT_UZ_LSB          = 36;
localparam integer ENT_UZ_MSB          = 53;
localparam integer ENT_DOPPLER_LSB     = 54;
localparam integer ENT_DOPPLER_MSB     = 69;
localparam integer ENT_WEIGHT_LSB      = 70;
localparam integer ENT_WEIGHT_MSB      = 77;
localparam integer ENT_ACCEPTED_BIT    = 78;
localparam integer ENT_RANGE_LSB       = 79;
localparam integer ENT_RANGE_MSB       = 94;

// Sensor and frame flags
localparam integer FLG_DEGENERATE      = 0;
localparam integer FLG_PRIOR_REJECTED  = 1;
localparam integer FLG_LOW_CONSENSUS   = 2;
localparam integer FLG_SENSOR_MISSING  = 3;
localparam integer FLG_MOUNT_MISALIGN  = 4;
localparam integer FLG_READ_ERROR      = 5;
localparam integer FLG_WRITE_ERROR     = 6;
localparam integer FLG_FALLBACK_2D     = 7;
localparam integer FLG_W               = 8;

// Half failure codes
localparam [1:0] FAIL_NONE             = 2'd0;
localparam [1:0] FAIL_DESCRIPTOR       = 2'd1;
localparam [1:0] FAIL_READ             = 2'd2;

// Ego record words
localparam integer EGO_WORDS           = 32;
localparam integer EGO_BEATS           = 8;
localparam integer EGO_W_FRAME_COUNT   = 0;
localparam integer EGO_W_FLAGS         = 1;
localparam integer EGO_W_VX            = 2;
localparam integer EGO_W_VY            = 3;
localparam integer EGO_W_VZ            = 4;
localparam integer EGO_W_YAW_RATE      = 5;
localparam integer EGO_W_PITCH_RATE    = 6;
localparam integer EGO_W_STATUS        = 7;
localparam integer EGO_W_COV           = 8;
localparam integer EGO_W_INLIERS       = 23;
localparam integer EGO_W_SENSOR_FLAGS  = 26;
localparam integer EGO_W_HYPOTHESES    = 28;

// TWIST_STATUS word
localparam integer TWS_VALID_BIT       = 0;
localparam integer TWS_FIT3D_BIT       = 1;
localparam integer TWS_VOTE_LSB        = 2;
localparam integer TWS_VOTE_MSB        = 7;
localparam integer TWS_COUNT_LSB       = 8;
localparam integer TWS_COUNT_MSB       = 10;
localparam integer TWS_FUSED_LSB       = 12;
localparam integer TWS_FUSED_MSB       = 14;
localparam integer TWS_FIXED_LSB       = 16;
localparam integer TWS_FIXED_MSB       = 20;
localparam integer TWS_DEPEND_BIT      = 21;
localparam integer TWS_RELABEL_LSB     = 24;
localparam integer TWS_RELABEL_MSB     = 29;

// RF_STAT word
localparam integer RFS_INLIERS_LSB     = 0;
localparam integer RFS_INLIERS_MSB     = 12;
localparam integer RFS_FIXED_LSB       = 16;
localparam integer RFS_FIXED_MSB       = 18;
localparam integer RFS_REFINED_BIT     = 24;
localparam integer RFS_USABLE_BIT      = 25;

// Solver floating-point value
localparam integer FLT_MAG_LSB         = 0;
localparam integer FLT_MAG_MSB         = 29;
localparam integer FLT_EXP_LSB         = 30;
localparam integer FLT_EXP_MSB         = 39;
localparam integer FLT_SIGN_BIT        = 40;
