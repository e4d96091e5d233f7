// Hronov-EME shared state encodings

// Store half ownership
localparam [2:0] HALF_EMPTY    = 3'd0;
localparam [2:0] HALF_LOADING  = 3'd1;
localparam [2:0] HALF_READY    = 3'd2;
localparam [2:0] HALF_FITTING  = 3'd3;
localparam [2:0] HALF_LABELING = 3'd4;
localparam [2:0] HALF_GROUND   = 3'd5;
localparam [2:0] HALF_REFINING = 3'd6;

// AXI response codes
localparam [1:0] AXI_RESP_OKAY   = 2'b00;
localparam [1:0] AXI_RESP_EXOKAY = 2'b01;
localparam [1:0] AXI_RESP_SLVERR = 2'b10;
localparam [1:0] AXI_RESP_DECERR = 2'b11;
localparam [1:0] AXI_BURST_INCR  = 2'b01;
localparam [2:0] AXI_SIZE_16B    = 3'b100;
