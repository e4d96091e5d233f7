// Hronov-EME register offsets and fields

// Identification and control
localparam [11:0] REG_ID            = 12'h000;
localparam [11:0] REG_CTRL          = 12'h004;
localparam [11:0] REG_STATUS        = 12'h008;
localparam [11:0] REG_IRQ_STATUS    = 12'h00C;
localparam [11:0] REG_IRQ_ENABLE    = 12'h010;
localparam [11:0] REG_FRAME_COUNT   = 12'h014;
localparam [11:0] REG_FRAME_CYCLES  = 12'h018;

// Frame configuration, shadowed
localparam [11:0] REG_MODE          = 12'h040;
localparam [11:0] REG_BUDGET        = 12'h044;
localparam [11:0] REG_SEED          = 12'h048;
localparam [11:0] REG_DESC_ADDR_LO  = 12'h04C;
localparam [11:0] REG_DESC_ADDR_HI  = 12'h050;
localparam [11:0] REG_EGO_ADDR_LO   = 12'h054;
localparam [11:0] REG_EGO_ADDR_HI   = 12'h058;
localparam [11:0] REG_GATE_RANGE    = 12'h05C;
localparam [11:0] REG_GATE_SNR      = 12'h060;
localparam [11:0] REG_GATE_ELEV     = 12'h064;
localparam [11:0] REG_INLIER_THR    = 12'h068;
localparam [11:0] REG_MOVE_THR      = 12'h06C;
localparam [11:0] REG_SPREAD_COS    = 12'h070;
localparam [11:0] REG_COND_THR      = 12'h074;
localparam [11:0] REG_SPAN_MIN      = 12'h078;
localparam [11:0] REG_PRIOR_SPEED   = 12'h07C;
localparam [11:0] REG_PRIOR_YAW     = 12'h080;
localparam [11:0] REG_ENVELOPE      = 12'h084;
localparam [11:0] REG_ALIAS_STEP    = 12'h088;
localparam [11:0] REG_CONSENSUS     = 12'h08C;
localparam [11:0] REG_MIN_INLIERS   = 12'h090;
localparam [11:0] REG_NOISE_VAR     = 12'h094;
localparam [11:0] REG_HUBER         = 12'h098;
localparam [11:0] REG_MONITOR       = 12'h09C;
localparam [11:0] REG_MONITOR_THR   = 12'h0A0;

// Per-sensor configuration, shadowed, stride 0x20
localparam [11:0] REG_SENSOR_BASE   = 12'h100;
localparam [11:0] REG_SENSOR_STRIDE = 12'h020;
localparam [11:0] REG_S_MOUNT_X     = 12'h000;
localparam [11:0] REG_S_MOUNT_Y     = 12'h004;
localparam [11:0] REG_S_MOUNT_Z     = 12'h008;
localparam [11:0] REG_S_MOUNT_YAW   = 12'h00C;
localparam [11:0] REG_S_MOUNT_PITCH = 12'h010;
localparam [11:0] REG_S_MOUNT_ROLL  = 12'h014;
localparam [11:0] REG_S_VUNAMB      = 12'h018;

// Error and drop counters
localparam [11:0] REG_ERR_BUSY      = 12'h200;
localparam [11:0] REG_ERR_CONFIG    = 12'h204;
localparam [11:0] REG_ERR_DESC      = 12'h208;
localparam [11:0] REG_ERR_RRESP     = 12'h20C;
localparam [11:0] REG_ERR_BRESP     = 12'h210;
localparam [11:0] REG_DROP_INVALID  = 12'h220;
localparam [11:0] REG_DROP_RANGE    = 12'h224;
localparam [11:0] REG_DROP_SNR      = 12'h228;
localparam [11:0] REG_DROP_ELEV     = 12'h22C;

// Per-sensor read-outs, stride 0x20
localparam [11:0] REG_RESULT_BASE   = 12'h300;
localparam [11:0] REG_RESULT_STRIDE = 12'h020;
localparam [11:0] REG_R_VX          = 12'h000;
localparam [11:0] REG_R_VY          = 12'h004;
localparam [11:0] REG_R_VZ          = 12'h008;
localparam [11:0] REG_R_FIT         = 12'h00C;
localparam [11:0] REG_R_SETS        = 12'h010;
localparam [11:0] REG_R_SPAN        = 12'h014;
localparam [11:0] REG_R_YAW_ERR     = 12'h018;

// Refined read-outs, stride 0x40
localparam [11:0] REG_REFINED_BASE  = 12'h400;
localparam [11:0] REG_REFINED_STRIDE = 12'h040;
localparam [11:0] REG_RF_VX         = 12'h000;
localparam [11:0] REG_RF_VY         = 12'h004;
localparam [11:0] REG_RF_VZ         = 12'h008;
localparam [11:0] REG_RF_VAR        = 12'h00C;
localparam [11:0] REG_RF_STAT       = 12'h010;
localparam [11:0] REG_RF_COV        = 12'h014;
localparam integer REG_RF_COV_WORDS = 6;

// Twist filter configuration, shadowed
localparam [11:0] REG_KF_CTRL       = 12'h600;
localparam [11:0] REG_KF_FRAME_TIME = 12'h604;
localparam [11:0] REG_KF_REC_ADDR_LO = 12'h608;
localparam [11:0] REG_KF_REC_ADDR_HI = 12'h60C;
localparam [11:0] REG_KF_TICK       = 12'h610;
localparam [11:0] REG_KF_GAP        = 12'h614;
localparam [11:0] REG_KF_TIMEOUT    = 12'h618;
localparam [11:0] REG_KF_GATE       = 12'h61C;
localparam [11:0] REG_KF_Q_ACC      = 12'h620;
localparam [11:0] REG_KF_Q_ATT      = 12'h624;
localparam [11:0] REG_KF_Q_ABIAS    = 12'h628;
localparam [11:0] REG_KF_Q_GBIAS    = 12'h62C;
localparam [11:0] REG_KF_R_GYRO     = 12'h630;
localparam [11:0] REG_KF_R_VZ       = 12'h634;
localparam [11:0] REG_KF_P0_VEL     = 12'h638;
localparam [11:0] REG_KF_P0_ATT     = 12'h63C;
localparam [11:0] REG_KF_P0_ABIAS   = 12'h640;
localparam [11:0] REG_KF_P0_GBIAS   = 12'h644;
localparam [11:0] REG_KF_ATT_INIT   = 12'h648;

// Twist filter status, counters and snapshot
localparam [11:0] REG_KF_STATUS     = 12'h700;
localparam [11:0] REG_KF_SAMPLES    = 12'h704;
localparam [11:0] REG_KF_WR_ERR     = 12'h730;
localparam [11:0] REG_KF_SNAP_TIME  = 12'h740;
localparam [11:0] REG_KF_SNAP_UPDATES = 12'h758;
localparam integer REG_KF_SNAP_WORDS = 7;

// Calibration configuration, shadowed
localparam [11:0] REG_CAL_CTRL      = 12'h680;
localparam [11:0] REG_CAL_CLEAR     = 12'h684;
localparam [11:0] REG_CAL_REC_ADDR_LO = 12'h688;
localparam [11:0] REG_CAL_REC_ADDR_HI = 12'h68C;
localparam [11:0] REG_CAL_SIGMA     = 12'h690;
localparam [11:0] REG_CAL_GATE      = 12'h694;
localparam [11:0] REG_CAL_EPS       = 12'h698;
localparam [11:0] REG_CAL_VAR_THR   = 12'h69C;
localparam [11:0] REG_CAL_STEP      = 12'h6A0;
localparam [11:0] REG_CAL_ALAT      = 12'h6A4;

// Calibration status and counters
localparam [11:0] REG_CAL_STATUS    = 12'h780;
localparam [11:0] REG_CAL_STEPS     = 12'h784;
localparam [11:0] REG_CAL_WR_ERR    = 12'h788;

// Calibration read-outs, stride 0x20
localparam [11:0] REG_CAL_BASE      = 12'h800;
localparam [11:0] REG_CAL_STRIDE    = 12'h020;
localparam [11:0] REG_C_EST         = 12'h000;
localparam [11:0] REG_C_EST_ROLL    = 12'h004;
localparam [11:0] REG_C_CORR        = 12'h008;
localparam [11:0] REG_C_CORR_ROLL   = 12'h00C;
localparam [11:0] REG_C_FLAGS       = 12'h010;
localparam [11:0] REG_C_UPDATES     = 12'h014;
localparam [11:0] REG_C_REJECTS     = 12'h018;
localparam integer REG_C_WORDS      = 7;

// Ground configuration, shadowed
localparam [11:0] REG_GND_CTRL      = 12'h6C0;
localparam [11:0] REG_GND_REC_ADDR_LO = 12'h6C4;
localparam [11:0] REG_GND_REC_ADDR_HI = 12'h6C8;
localparam [11:0] REG_GROUND_Z      = 12'h6CC;
localparam [11:0] REG_GND_WINDOW    = 12'h6D0;
localparam [11:0] REG_GND_GATE1     = 12'h6D4;
localparam [11:0] REG_GND_GATE2     = 12'h6D8;
localparam [11:0] REG_GND_BAND      = 12'h6DC;
localparam [11:0] REG_GND_FIT       = 12'h6E0;
localparam [11:0] REG_GND_NOISE     = 12'h6E4;
localparam [11:0] REG_GND_STRAY     = 12'h6E8;
localparam [11:0] REG_GND_SUSPECT   = 12'h6EC;
localparam [11:0] REG_GND_SIGMA     = 12'h6F0;
localparam [11:0] REG_GND_FRAME_GATE = 12'h6F4;
localparam [11:0] REG_GND_CAL_GATE  = 12'h6F8;

// Ground configuration reset values
localparam [31:0] REG_GND_CTRL_RESET = 32'h0004_4600;
localparam [31:0] REG_GND_WINDOW_RESET = 32'h1400_0280;
localparam [31:0] REG_GND_GATE1_RESET = 32'h0026_00B6;
localparam [31:0] REG_GND_GATE2_RESET = 32'h0013_005B;
localparam [31:0] REG_GND_BAND_RESET = 32'h0013_005B;
localparam [31:0] REG_GND_FIT_RESET = 32'h0014_000D;
localparam [31:0] REG_GND_NOISE_RESET = 32'h0000_0004;
localparam [31:0] REG_GND_STRAY_RESET = 32'h0026_0222;
localparam [31:0] REG_GND_SUSPECT_RESET = 32'h0000_0024;
localparam [31:0] REG_GND_SIGMA_RESET = 32'h00F6_0001;
localparam [31:0] REG_GND_FRAME_GATE_RESET = 32'h0000_005B;
localparam [31:0] REG_GND_CAL_GATE_RESET = 32'h0000_038E;

// Ground status and counters
localparam [11:0] REG_GND_STATUS    = 12'h790;
localparam [11:0] REG_GND_FRAMES    = 12'h794;
localparam [11:0] REG_GND_GATED     = 12'h798;
localparam [11:0] REG_GND_WR_ERR    = 12'h79C;

// Ground read-outs, stride 0x20
localparam [11:0] REG_GND_BASE      = 12'h900;
localparam [11:0] REG_GND_STRIDE    = 12'h020;
localparam [11:0] REG_G_HEIGHT      = 12'h000;
localparam [11:0] REG_G_SLOPE_X     = 12'h004;
localparam [11:0] REG_G_SLOPE_Y     = 12'h008;
localparam [11:0] REG_G_STAT        = 12'h00C;
localparam [11:0] REG_G_FLAGS       = 12'h010;
localparam [11:0] REG_G_VAR         = 12'h014;
localparam [11:0] REG_G_HEIGHT_ERR  = 12'h018;
localparam [11:0] REG_G_CAL         = 12'h01C;
localparam integer REG_G_WORDS      = 8;

// Road read-outs
localparam [11:0] REG_ROAD_HEIGHT   = 12'h9C0;
localparam [11:0] REG_ROAD_SLOPE_X  = 12'h9C4;
localparam [11:0] REG_ROAD_SLOPE_Y  = 12'h9C8;
localparam [11:0] REG_ROAD_STAT     = 12'h9CC;
localparam [11:0] REG_ROAD_VAR_H    = 12'h9D0;
localparam [11:0] REG_ROAD_VAR_X    = 12'h9D4;
localparam [11:0] REG_ROAD_COV_XY   = 12'h9D8;
localparam [11:0] REG_ROAD_VAR_Y    = 12'h9DC;
localparam [11:0] REG_ROAD_MEAN_X   = 12'h9E0;
localparam [11:0] REG_ROAD_MEAN_Y   = 12'h9E4;
localparam integer REG_ROAD_WORDS   = 10;

// Identification value, and the value of the release with the ground unit
localparam [31:0] HEM_ID_VALUE      = 32'h454D_0102;
localparam [31:0] HEM_ID_GROUND     = 32'h454D_0103;

// CTRL fields
localparam integer CTRL_START       = 0;

// STATUS fields
localparam integer STATUS_BUSY      = 0;
localparam integer STATUS_CFG_ERR   = 1;
localparam integer STATUS_BUSY_ERR  = 2;
localparam integer STATUS_AXI_ERR   = 3;

// IRQ fields
localparam integer IRQ_FRAME_DONE   = 0;
localparam integer IRQ_START_ERR    = 1;
localparam integer IRQ_AXI_ERR      = 2;
localparam integer IRQ_FILTER_DONE  = 3;
localparam integer IRQ_FILTER_ERR   = 4;
localparam integer IRQ_CAL_DONE     = 5;
localparam integer IRQ_W            = 6;

// MODE fields
localparam integer MODE_FIT3D       = 0;
localparam integer MODE_UNFOLD      = 1;
localparam integer MODE_EARLY_STOP  = 2;
localparam integer MODE_PRIOR_VALID = 3;
localparam integer MODE_COUNT_LSB   = 4;
localparam integer MODE_COUNT_MSB   = 6;
localparam integer MODE_ALIAS_LSB   = 8;
localparam integer MODE_ALIAS_MSB   = 9;

// MONITOR fields
localparam integer MONITOR_ALPHA_LSB = 0;
localparam integer MONITOR_ALPHA_MSB = 3;
localparam integer MONITOR_SPEED_LSB = 16;
localparam integer MONITOR_SPEED_MSB = 31;

// KF_CTRL fields
localparam integer KF_CTRL_EN       = 0;
localparam integer KF_CTRL_OUT_EN   = 1;
localparam integer KF_CTRL_REJECT_LSB = 8;
localparam integer KF_CTRL_REJECT_W = 4;

// Twist filter register widths
localparam integer KF_S16_W         = 24;
localparam integer KF_REC_ALIGN_W   = 6;
localparam [31:0] KF_STATUS_MASK    = 32'h03FF_001F;

// CAL_CTRL fields
localparam integer CAL_CTRL_EN      = 0;
localparam integer CAL_CTRL_CORR_EN = 1;
localparam integer CAL_CTRL_REC_EN  = 2;
localparam integer CAL_CTRL_FORGET_LSB = 8;
localparam integer CAL_CTRL_FORGET_W = 4;

// CAL_STEP fields
localparam integer CAL_STEP_LSB     = 0;
localparam integer CAL_STEP_W       = 16;
localparam integer CAL_LIMIT_LSB    = 16;
localparam integer CAL_LIMIT_W      = 15;

// CAL_STATUS fields
localparam integer CAL_STATUS_BUSY  = 0;
localparam integer CAL_STATUS_HOLD  = 1;
localparam integer CAL_STATUS_WR_ERR = 2;

// Calibration register widths
localparam integer CAL_REC_ALIGN_W  = 7;
localparam integer CAL_CLEAR_W      = 6;

// GND_CTRL fields
localparam integer GND_CTRL_EN      = 0;
localparam integer GND_CTRL_REC_EN  = 1;
localparam integer GND_CTRL_HEIGHT_SHIFT_LSB = 8;
localparam integer GND_CTRL_ROAD_SHIFT_LSB = 12;
localparam integer GND_CTRL_SEED_HOLD_LSB = 16;
localparam integer GND_CTRL_FIELD_W = 4;

// GND_WINDOW fields
localparam integer GND_WINDOW_MIN_LSB = 0;
localparam integer GND_WINDOW_MAX_LSB = 16;
localparam integer GND_WINDOW_FIELD_W = 16;

// Angle and floor of GND_GATE1, GND_GATE2, GND_BAND, GND_STRAY, and the angle
// alone of GND_SUSPECT and GND_FRAME_GATE
localparam integer GND_CFG_ANGLE_LSB = 0;
localparam integer GND_CFG_ANGLE_W  = 12;
localparam integer GND_CFG_FLOOR_LSB = 16;
localparam integer GND_CFG_FLOOR_W  = 16;

// GND_FIT fields
localparam integer GND_FIT_HUBER_LSB = 0;
localparam integer GND_FIT_HUBER_W  = 14;
localparam integer GND_FIT_MIN_COUNT_LSB = 16;
localparam integer GND_FIT_MIN_COUNT_W = 13;

// Ground register widths
localparam integer GND_GROUND_Z_W   = 16;
localparam integer GND_NOISE_W      = 16;
localparam integer GND_SIGMA_W      = KF_S16_W;
localparam integer GND_CAL_GATE_W   = 16;
localparam integer GND_REC_ADDR_HI_W = 8;
