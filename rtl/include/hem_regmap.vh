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

// Identification value
localparam [31:0] HEM_ID_VALUE      = 32'h454D_0100;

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
localparam integer IRQ_W            = 3;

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
