// Store scan port stub

`timescale 1ns / 1ps

module hem_tb_scan #(
    parameter int LANES   = 16,
    parameter int ENTRY_W = 79,
    parameter int ROW_W   = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     request,
    input  logic [        ROW_W-1:0] row,
    output logic                     valid,
    output logic [LANES*ENTRY_W-1:0] data
);

    localparam int LANE_W = $clog2(LANES);

    // Entries in input order, written by the testbench
    logic [ENTRY_W-1:0] mem        [0:LANES*(2**ROW_W)-1];
    logic [  ROW_W-1:0] row_d1;
    logic [  ROW_W-1:0] row_d2;
    logic               request_d1;
    logic               request_d2;

    // Delay an accepted request by two cycles, as the store does
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            request_d1 <= 1'b0;
            request_d2 <= 1'b0;
        end else begin
            request_d1 <= request;
            request_d2 <= request_d1;
            row_d1     <= row;
            row_d2     <= row_d1;
        end
    end

    // Return one row of entries, unknown between answers
    always @(*) begin
        valid = request_d2;
        for (int lane = 0; lane < LANES; lane++) begin
            data[lane*ENTRY_W+:ENTRY_W] = request_d2 ? mem[{row_d2, LANE_W'(lane)}] : 'x;
        end
    end

endmodule
