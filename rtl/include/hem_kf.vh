// Hronov-EME twist filter widths and fields

// Sizes
localparam integer HEM_KF_STATES     = 10;
localparam integer HEM_KF_TRI        = 55;
localparam integer HEM_KF_TWIST      = 5;
localparam integer HEM_KF_RING       = 512;
localparam integer HEM_KF_RING_W     = 10;
localparam integer HEM_KF_RING_ADDR_W = 9;
localparam integer HEM_KF_QUEUE      = 2;
localparam integer HEM_KF_OUT_DEPTH  = 8;
localparam integer HEM_KF_IN_DEPTH   = 4;
localparam integer HEM_KF_REC_WORDS  = 16;
localparam integer HEM_KF_REC_BEATS  = 4;
localparam integer HEM_KF_REC_W      = HEM_KF_REC_WORDS * 32;
localparam integer HEM_KF_TIME_W     = 32;
localparam integer HEM_KF_BEAT_W     = 128;
localparam integer HEM_KF_VEL_WORDS  = 3;

// State order
localparam integer KF_VX             = 0;
localparam integer KF_VY             = 1;
localparam integer KF_VZ             = 2;
localparam integer KF_ROLL           = 3;
localparam integer KF_PITCH          = 4;
localparam integer KF_BAX            = 5;
localparam integer KF_BAY            = 6;
localparam integer KF_BAZ            = 7;
localparam integer KF_BGP            = 8;
localparam integer KF_BGY            = 9;

// IMU beat
localparam integer IMU_TIME_LSB      = 0;
localparam integer IMU_TIME_MSB      = 31;
localparam integer IMU_FX_LSB        = 32;
localparam integer IMU_FY_LSB        = 48;
localparam integer IMU_FZ_LSB        = 64;
localparam integer IMU_GX_LSB        = 80;
localparam integer IMU_GY_LSB        = 96;
localparam integer IMU_GZ_LSB        = 112;
localparam integer IMU_FIELD_W       = 16;

// Output beat
localparam integer KFO_TIME_LSB      = 0;
localparam integer KFO_VX_LSB        = 32;
localparam integer KFO_VY_LSB        = 50;
localparam integer KFO_VZ_LSB        = 68;
localparam integer KFO_YAW_LSB       = 86;
localparam integer KFO_PITCH_LSB     = 104;
localparam integer KFO_FIELD_W       = 18;
localparam integer KFO_UPD_LSB       = 122;
localparam integer KFO_UPD_W         = 6;

// Filter record words
localparam integer KFR_FRAME_TIME    = 0;
localparam integer KFR_FLAGS         = 1;
localparam integer KFR_VX            = 2;
localparam integer KFR_VY            = 3;
localparam integer KFR_VZ            = 4;
localparam integer KFR_YAW           = 5;
localparam integer KFR_PITCH         = 6;
localparam integer KFR_ATTITUDE      = 7;
localparam integer KFR_BIAS_XY       = 8;
localparam integer KFR_BIAS_ZP       = 9;
localparam integer KFR_BIAS_YN       = 10;
localparam integer KFR_COV           = 11;

// Filter record flags
localparam integer KFF_APPLIED       = 0;
localparam integer KFF_REJECTED      = 1;
localparam integer KFF_INIT          = 2;
localparam integer KFF_TIMEOUT       = 3;
localparam integer KFF_REINIT        = 4;
localparam integer KFF_PSEUDO_VZ     = 5;
localparam integer KFF_LATE          = 6;
localparam integer KFF_UNINIT        = 7;
localparam integer KFF_MEASURED_LSB  = 8;
localparam integer KFF_UPD_LSB       = 16;
localparam integer KFF_UPD_W         = 16;

// Counter order of the increment bundle
localparam integer KFC_SAMPLES       = 0;
localparam integer KFC_DROP_SAMPLE   = 1;
localparam integer KFC_TB_RESET      = 2;
localparam integer KFC_RING_ADV      = 3;
localparam integer KFC_REJECT        = 4;
localparam integer KFC_LATE          = 5;
localparam integer KFC_MEAS_DROP     = 6;
localparam integer KFC_OUT_DROP      = 7;
localparam integer KFC_UPDATES       = 8;
localparam integer KFC_FLUSH         = 9;
localparam integer KFC_TIMEOUTS      = 10;
localparam integer KFC_WR_ERR        = 11;
localparam integer HEM_KF_COUNTERS   = 12;

// KF_STATUS fields
localparam integer KFS_INIT          = 0;
localparam integer KFS_HOLD          = 1;
localparam integer KFS_QUEUE_LSB     = 2;
localparam integer KFS_WR_ERR        = 4;
localparam integer KFS_RING_LSB      = 16;
