// RAM with free read data

module hem_ram_sp #(
    parameter int WIDTH  = 128,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

    // Return any value, the control proofs do not depend on stored data
    (* anyseq *) logic [WIDTH-1:0] free_data;

    assign rdata = free_data;

endmodule
