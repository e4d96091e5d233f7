// Refiner solve states

localparam [3:0] SOL_IDLE = 4'd0;
localparam [3:0] SOL_CONVERT = 4'd1;
localparam [3:0] SOL_SOLVE = 4'd2;
localparam [3:0] SOL_WAIT = 4'd3;
localparam [3:0] SOL_SHIFT = 4'd4;
localparam [3:0] SOL_UPDATE = 4'd5;
localparam [3:0] SOL_VARIANCE = 4'd6;
localparam [3:0] SOL_SCALE = 4'd7;
localparam [3:0] SOL_RECIP = 4'd8;
localparam [3:0] SOL_INFO = 4'd9;
localparam [3:0] SOL_TERMS = 4'd10;
localparam [3:0] SOL_SUM_FIRST = 4'd11;
localparam [3:0] SOL_SUM_LAST = 4'd12;
localparam [3:0] SOL_COV = 4'd13;
localparam [3:0] SOL_COV_FIX = 4'd14;
localparam [3:0] SOL_POINT = 4'd15;
