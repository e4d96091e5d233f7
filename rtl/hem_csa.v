// Carry-save adder

module hem_csa #(
    parameter integer WIDTH = 32
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire [WIDTH-1:0] c,
    output wire [WIDTH-1:0] sum,
    output wire [WIDTH-1:0] carry
);

    // Add each column without carry
    assign sum = a ^ b ^ c;

    // Move the column majority up one place, dropping the top carry
    assign carry = {
        (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]),
        1'b0
    };

endmodule
