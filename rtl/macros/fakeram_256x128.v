// 256x128 RAM macro model

module fakeram_256x128 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

    localparam integer WIDTH = 128;
    localparam integer DEPTH = 256;
    localparam integer ADDR_W = 8;

    input wire clk;
    input wire ce_in;
    input wire we_in;
    input wire [ADDR_W-1:0] addr_in;
    input wire [WIDTH-1:0] wd_in;
    output wire [WIDTH-1:0] rd_out;

    hem_sram_model #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_model (
        .clk    (clk),
        .ce_in  (ce_in),
        .we_in  (we_in),
        .addr_in(addr_in),
        .wd_in  (wd_in),
        .rd_out (rd_out)
    );

endmodule
