// Hronov-EME fusion instruction encoding

// Instruction fields, from the top: unit, operand a, operand b, destination, flags
localparam integer FUS_INDEX_W = 5;
localparam integer FUS_KIND_W = 3;
localparam integer FUS_CODE_W = FUS_KIND_W + FUS_INDEX_W;
localparam integer FUS_UNIT_W = 3;
localparam integer FUS_FLAGS_W = 3;
localparam integer FUS_INSTR_W = FUS_UNIT_W + 3 * FUS_CODE_W + FUS_FLAGS_W;
localparam integer FUS_DST_LSB = FUS_FLAGS_W;
localparam integer FUS_B_LSB = FUS_FLAGS_W + FUS_CODE_W;
localparam integer FUS_A_LSB = FUS_FLAGS_W + 2 * FUS_CODE_W;
localparam integer FUS_PC_W = 8;

// Arithmetic units
localparam [FUS_UNIT_W-1:0] U_NONE = 3'd0;
localparam [FUS_UNIT_W-1:0] U_MUL = 3'd1;
localparam [FUS_UNIT_W-1:0] U_ADD = 3'd2;
localparam [FUS_UNIT_W-1:0] U_SUB = 3'd3;
localparam [FUS_UNIT_W-1:0] U_CIN = 3'd4;
localparam [FUS_UNIT_W-1:0] U_COUT = 3'd5;
localparam [FUS_UNIT_W-1:0] U_RECIP = 3'd6;

// Operand and destination kinds
localparam [FUS_KIND_W-1:0] K_CS = 3'd0;
localparam [FUS_KIND_W-1:0] K_ACC = 3'd1;
localparam [FUS_KIND_W-1:0] K_X = 3'd2;
localparam [FUS_KIND_W-1:0] K_P = 3'd3;
localparam [FUS_KIND_W-1:0] K_MISC = 3'd4;
localparam [FUS_KIND_W-1:0] K_OUT = 3'd5;
localparam [FUS_KIND_W-1:0] K_FIX = 3'd6;
localparam [FUS_KIND_W-1:0] K_REJ = 3'd7;

// Instruction flags and their bits
localparam [FUS_FLAGS_W-1:0] F_NONE = 3'b000;
localparam [FUS_FLAGS_W-1:0] F_LAST = 3'b001;
localparam [FUS_FLAGS_W-1:0] F_WAIT = 3'b010;
localparam [FUS_FLAGS_W-1:0] F_NEG = 3'b100;
localparam integer F_LAST_BIT = 0;
localparam integer F_WAIT_BIT = 1;
localparam integer F_NEG_BIT = 2;

// Program entry points
localparam [FUS_PC_W-1:0] P_CONTRIB = 8'd0;
localparam [FUS_PC_W-1:0] P_SETUP = 8'd40;
localparam [FUS_PC_W-1:0] P_CONVERT = 8'd43;
localparam [FUS_PC_W-1:0] P_POST = 8'd63;
localparam [FUS_PC_W-1:0] P_RECIP = 8'd89;
localparam [FUS_PC_W-1:0] P_DEPEND_YAW = 8'd93;
localparam [FUS_PC_W-1:0] P_DEPEND_PITCH = 8'd130;
localparam [FUS_PC_W-1:0] P_RELABEL = 8'd167;

// Twist output words past the covariance: the monitor's angle, then the relabel velocity
localparam [FUS_INDEX_W-1:0] FUS_OUT_ERROR = 5'd20;
localparam [FUS_INDEX_W-1:0] FUS_OUT_RELABEL = 5'd21;
