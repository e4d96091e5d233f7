// Split carry-select adder

module hem_add_cs #(
    parameter integer WIDTH = 48,
    parameter integer SPLIT = 24
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    output wire [WIDTH-1:0] sum
);

    localparam integer HIGH_W = WIDTH - SPLIT;

    wire [SPLIT:0]    add_low;
    wire [HIGH_W-1:0] add_high_c0;
    wire [HIGH_W-1:0] add_high_c1;

    // Add the low half with its carry out
    assign add_low = {1'b0, a[SPLIT-1:0]} + {1'b0, b[SPLIT-1:0]};

    // Precompute both high halves
    assign add_high_c0 = a[WIDTH-1:SPLIT] + b[WIDTH-1:SPLIT];
    assign add_high_c1 = a[WIDTH-1:SPLIT] + b[WIDTH-1:SPLIT] + {{(HIGH_W - 1) {1'b0}}, 1'b1};

    // Select by the low carry
    assign sum = {add_low[SPLIT] ? add_high_c1 : add_high_c0, add_low[SPLIT-1:0]};

endmodule
