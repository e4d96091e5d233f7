// Refiner solve states

localparam [4:0] SOL_IDLE = 5'd0;
localparam [4:0] SOL_CONVERT = 5'd1;
localparam [4:0] SOL_SOLVE = 5'd2;
localparam [4:0] SOL_WAIT = 5'd3;
localparam [4:0] SOL_SHIFT = 5'd4;
localparam [4:0] SOL_UPDATE = 5'd5;
localparam [4:0] SOL_VARIANCE = 5'd6;
localparam [4:0] SOL_SCALE = 5'd7;
localparam [4:0] SOL_RECIP = 5'd8;
localparam [4:0] SOL_INFO = 5'd9;
localparam [4:0] SOL_TERMS = 5'd10;
localparam [4:0] SOL_SUM_FIRST = 5'd11;
localparam [4:0] SOL_SUM_LAST = 5'd12;
localparam [4:0] SOL_COV = 5'd13;
localparam [4:0] SOL_COV_FIX = 5'd14;
localparam [4:0] SOL_POINT = 5'd15;
localparam [4:0] SOL_PROJ_MUL = 5'd16;
localparam [4:0] SOL_PROJ_SUM = 5'd17;
localparam [4:0] SOL_PROJ_QMUL = 5'd18;
localparam [4:0] SOL_PROJ_QSUM = 5'd19;
