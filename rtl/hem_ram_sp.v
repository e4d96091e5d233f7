// Single-port RAM wrapper

module hem_ram_sp #(
    parameter integer WIDTH  = 128,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

    localparam integer FLOP_MAX_BITS = 4096;

    generate
        if (WIDTH == 128 && DEPTH == 256 && ADDR_W == 8) begin : g_macro_256x128
            // Map to the 256x128 macro
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
        end else if (WIDTH == 39 && DEPTH == 2048 && ADDR_W == 11) begin : g_macro_2048x39
            // Map to the 2048x39 macro
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
        end else if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
            reg [WIDTH-1:0] ram_mem   [0:DEPTH-1];
            reg [WIDTH-1:0] ram_rdata;

            // Write or read one word
            always @(posedge clk) begin
                if (ce && we) begin
                    ram_mem[addr] <= wdata;
                end
                if (ce && !we) begin
                    ram_rdata <= ram_mem[addr];
                end
            end

            assign rdata = ram_rdata;
        end else begin : g_bad_size
            // Stop the build: no macro fits and the array is too large for flops
            hem_ram_sp_size_not_supported u_size_error ();
        end
    endgenerate

endmodule
