// Mount autocalibration fields and widths

// Axes of the estimate and the correction
localparam integer CAL_AXES         = 3;
localparam integer CAL_AXIS_YAW     = 0;
localparam integer CAL_AXIS_PITCH   = 1;
localparam integer CAL_AXIS_ROLL    = 2;
localparam integer CAL_ANGLE_W      = 16;

// Kind of reference from fusion
localparam integer CAL_KIND_W       = 2;
localparam [1:0] CAL_KIND_NONE      = 2'd0;
localparam [1:0] CAL_KIND_SENSORS   = 2'd1;
localparam [1:0] CAL_KIND_PRIOR     = 2'd2;

// CAL_FLAGS bits, also record bits 103:96
localparam integer CAL_FLAG_OBS_YAW = 0;
localparam integer CAL_FLAG_OBS_PITCH = 1;
localparam integer CAL_FLAG_OBS_ROLL = 2;
localparam integer CAL_FLAG_LIMIT   = 3;
localparam integer CAL_FLAG_UPDATED = 4;
localparam integer CAL_FLAG_GATED   = 5;
localparam integer CAL_FLAG_PRIOR_REF = 6;
localparam integer CAL_FLAG_ALAT_REFUSED = 7;
localparam integer CAL_FLAGS_W      = 8;

// Ground bits of CAL_FLAGS, also record bits 105:104
localparam integer CAL_FLAG_GND_UPDATED = 8;
localparam integer CAL_FLAG_GND_GATED = 9;
localparam integer CAL_FLAGS_GND_W  = 10;
localparam integer CAL_REC_GND_FLAGS_LSB = 104;

// Record beat fields
localparam integer CAL_REC_EST_LSB  = 0;
localparam integer CAL_REC_CORR_LSB = 48;
localparam integer CAL_REC_FLAGS_LSB = 96;
localparam integer CAL_REC_UPDATES_LSB = 112;
localparam integer CAL_REC_BEAT_W   = 128;
localparam integer CAL_REC_W        = 6 * CAL_REC_BEAT_W;

// Hand-over widths per sensor
localparam integer CAL_CORR_W       = CAL_AXES * CAL_ANGLE_W;
localparam integer CAL_GEOM_FIELD_W = 20;
localparam integer CAL_GEOM_W       = 5 * CAL_GEOM_FIELD_W;
localparam integer CAL_PRED_W       = 3 * HEM_FLT_W;
localparam integer CAL_READOUT_W    = 7 * 32;
localparam integer CAL_READOUT_GND_W = 8 * 32;

// G_CAL halves, each saturating
localparam integer CAL_GCAL_UPDATES_LSB = 0;
localparam integer CAL_GCAL_REJECTS_LSB = 16;
localparam integer CAL_GCAL_COUNT_W = 16;

// Constants of the step: radians per binary-angle unit
localparam [40:0] CAL_RAD_PER_BAM   = {1'b0, 10'h3D5, 30'h3243_F6A9};
