// Behavioral single-port RAM for the macro models

module hem_sram_model #(
    parameter integer WIDTH  = 128,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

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
