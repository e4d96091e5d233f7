// Solver determinant conditioning

module hem_solver_det (
    clk,
    rst_n,
    slv_clear,
    slv_3d,
    reg_cond_thr,
    slv_sum_valid,
    slv_sum_det,
    slv_det_valid,
    slv_det_neg,
    slv_det_drop,
    slv_det_msb,
    slv_det_abs,
    slv_det_mant
);

    localparam integer COND_W = 16;
    localparam integer DET_W = 56;
    localparam integer MSB_W = 6;
    localparam integer MANT_W = 32;

    input wire clk;
    input wire rst_n;
    input wire slv_clear;
    input wire slv_3d;
    input wire [COND_W-1:0] reg_cond_thr;
    input wire slv_sum_valid;
    input wire [DET_W-1:0] slv_sum_det;
    output reg slv_det_valid;
    output reg slv_det_neg;
    output reg slv_det_drop;
    output reg [MSB_W-1:0] slv_det_msb;
    output reg [DET_W-1:0] slv_det_abs;
    output reg [MANT_W-1:0] slv_det_mant;

    reg                     slv_da_valid;
    reg                     slv_da_neg;
    reg  [       DET_W-1:0] slv_da_abs;
    reg                     slv_db_valid;
    reg                     slv_db_neg;
    reg                     slv_db_drop;
    reg  [       MSB_W-1:0] slv_db_msb;
    reg  [       DET_W-1:0] slv_db_abs;
    wire [       DET_W-1:0] slv_det_negated;
    wire                    slv_below_limit;
    // Only the mantissa bits of the normalized magnitude are kept
    /* verilator lint_off UNUSEDSIGNAL */
    wire [DET_W+MANT_W-2:0] slv_db_shifted;
    /* verilator lint_on UNUSEDSIGNAL */

    // Negate through the carry-select adder
    hem_add_cs #(
        .WIDTH(DET_W),
        .SPLIT(DET_W / 2)
    ) u_det_negate (
        .a  (~slv_sum_det),
        .b  ({{(DET_W - 1) {1'b0}}, 1'b1}),
        .sum(slv_det_negated)
    );

    // The limit has zero low bits, so compare the magnitude above them
    assign slv_below_limit = slv_3d ? (slv_da_abs[55:51] == 5'd0 && slv_da_abs[50:35] < reg_cond_thr) :
                                    (slv_da_abs[55:34] == 22'd0 && slv_da_abs[33:18] < reg_cond_thr);
    assign slv_db_shifted = {slv_db_abs, {(MANT_W - 1) {1'b0}}} >> slv_db_msb;

    function [MSB_W-1:0] top_bit;
        input [63:0] value;
        integer position;
        begin
            top_bit = {MSB_W{1'b0}};
            for (position = 0; position < 64; position = position + 1) begin
                if (value[position]) top_bit = position[MSB_W-1:0];
            end
        end
    endfunction

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_da_valid  <= 1'b0;
            slv_db_valid  <= 1'b0;
            slv_det_valid <= 1'b0;
        end else begin
            slv_da_valid  <= slv_sum_valid && !slv_clear;
            slv_db_valid  <= slv_da_valid && !slv_clear;
            slv_det_valid <= slv_db_valid && !slv_clear;
        end
    end

    always @(posedge clk) begin
        // Take D once all three columns are in
        if (slv_sum_valid) begin
            slv_da_neg <= slv_sum_det[DET_W-1];
            slv_da_abs <= slv_sum_det[DET_W-1] ? slv_det_negated : slv_sum_det;
        end

        // Drop ill-conditioned and singular sets
        slv_db_neg   <= slv_da_neg;
        slv_db_drop  <= slv_below_limit || (slv_da_abs == {DET_W{1'b0}});
        slv_db_msb   <= top_bit({{(64 - DET_W) {1'b0}}, slv_da_abs});
        slv_db_abs   <= slv_da_abs;

        // Mantissa of D in [1, 2) with 31 fraction bits
        slv_det_neg  <= slv_db_neg;
        slv_det_drop <= slv_db_drop;
        slv_det_msb  <= slv_db_msb;
        slv_det_abs  <= slv_db_abs;
        slv_det_mant <= slv_db_shifted[MANT_W-1:0];
    end

endmodule
