// 2048x39 RAM macro model

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

    localparam integer WIDTH = 39;
    localparam integer DEPTH = 2048;

    reg     [WIDTH-1:0] mem [0:DEPTH-1];
    integer             row;

    always @(posedge clk) begin
        if (ce_in === 1'b1 && we_in === 1'b0) begin
            // Read, unknown on an unknown address
            if (^addr_in === 1'bx) begin
                rd_out <= {WIDTH{1'bx}};
            end else begin
                rd_out <= mem[addr_in];
            end
        end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
            // Write one row
            mem[addr_in] <= wd_in;
        end else if (ce_in !== 1'b0) begin
            // Lose the output and every row a write may have reached
            rd_out <= {WIDTH{1'bx}};
            if (we_in !== 1'b0) begin
                if (^addr_in === 1'bx) begin
                    for (row = 0; row < DEPTH; row = row + 1) begin
                        mem[row] <= {WIDTH{1'bx}};
                    end
                end else begin
                    mem[addr_in] <= {WIDTH{1'bx}};
                end
            end
        end
    end

endmodule
