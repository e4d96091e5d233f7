// Fixed-point to floating-point conversion

module hem_fconv_in #(
    parameter integer IN_W = 48
) (
    clk,
    rst_n,
    in_valid,
    in_value,
    in_exp,
    out_valid,
    out_value
);

    `include "hem_params.vh"

    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer XEXP_W = EXP_W + 3;
    localparam integer NORM_W = (IN_W > MAG_W) ? IN_W : MAG_W + 1;
    localparam integer PAD_W = NORM_W - IN_W;
    localparam integer LZ_W = $clog2(NORM_W + 1);
    localparam signed [XEXP_W-1:0] EXP_MAX = $signed(HEM_FLT_EXP_MAX[XEXP_W-1:0]);
    localparam signed [XEXP_W-1:0] EXP_MIN = $signed(HEM_FLT_EXP_MIN[XEXP_W-1:0]);
    localparam integer SHIFT = IN_W - MAG_W;
    localparam integer SHIFT_CARRY = SHIFT + 1;
    localparam signed [XEXP_W-1:0] EXP_SHIFT = $signed(SHIFT[XEXP_W-1:0]);
    localparam signed [XEXP_W-1:0] EXP_SHIFT_CARRY = $signed(SHIFT_CARRY[XEXP_W-1:0]);

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire [IN_W-1:0] in_value;
    input wire [EXP_W-1:0] in_exp;
    output wire out_valid;
    output wire [HEM_FLT_W-1:0] out_value;

    function [LZ_W-1:0] leading_zeros;
        input [NORM_W-1:0] value;
        integer position;
        reg found;
        begin
            leading_zeros = {LZ_W{1'b0}};
            found = 1'b0;
            for (position = NORM_W - 1; position >= 0; position = position - 1) begin
                if (value[position]) found = 1'b1;
                if (!found) leading_zeros = leading_zeros + 1'b1;
            end
        end
    endfunction

    reg         [          2:0] cvi_valid;

    reg                         cvi_sign_s1;
    reg signed  [   XEXP_W-1:0] cvi_exp_s1;
    reg         [   NORM_W-1:0] cvi_mag_s1;

    reg                         cvi_sign_s2;
    reg signed  [   XEXP_W-1:0] cvi_exp0_s2;
    reg signed  [   XEXP_W-1:0] cvi_exp1_s2;
    reg         [   NORM_W-1:0] cvi_mag_s2;
    reg         [     LZ_W-1:0] cvi_zeros_s2;
    wire        [     LZ_W-1:0] cvi_zeros;

    reg         [HEM_FLT_W-1:0] cvi_value_s3;

    wire        [     IN_W-1:0] cvi_abs;
    wire        [   NORM_W-1:0] cvi_norm;
    wire        [      MAG_W:0] cvi_rounded;
    wire signed [   XEXP_W-1:0] cvi_zeros_x;
    wire signed [   XEXP_W-1:0] cvi_exp0;
    wire signed [   XEXP_W-1:0] cvi_exp1;
    wire signed [   XEXP_W-1:0] cvi_exp_out;

    // Take the magnitude, split at the middle
    hem_add_cs #(
        .WIDTH(IN_W),
        .SPLIT(IN_W / 2)
    ) u_abs (
        .a  (in_value ^ {IN_W{in_value[IN_W-1]}}),
        .b  ({{(IN_W - 1) {1'b0}}, in_value[IN_W-1]}),
        .sum(cvi_abs)
    );

    // Track valid
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cvi_valid <= 3'd0;
        end else begin
            cvi_valid <= {cvi_valid[1:0], in_valid};
        end
    end

    generate
        if (PAD_W > 0) begin : g_pad
            always @(posedge clk) cvi_mag_s1 <= {cvi_abs, {PAD_W{1'b0}}};
        end else begin : g_no_pad
            always @(posedge clk) cvi_mag_s1 <= cvi_abs;
        end
    endgenerate

    always @(posedge clk) begin
        cvi_sign_s1 <= in_value[IN_W-1];
        cvi_exp_s1  <= $signed({{(XEXP_W - EXP_W) {in_exp[EXP_W-1]}}, in_exp});
    end

    // Count leading zeros, shift by whole bytes and form the exponent of a
    // 30-bit magnitude
    assign cvi_zeros = leading_zeros(cvi_mag_s1);

    always @(posedge clk) begin
        cvi_sign_s2  <= cvi_sign_s1;
        cvi_exp0_s2  <= cvi_exp_s1 + EXP_SHIFT;
        cvi_exp1_s2  <= cvi_exp_s1 + EXP_SHIFT_CARRY;
        cvi_mag_s2   <= cvi_mag_s1 << {cvi_zeros[LZ_W-1:3], 3'b000};
        cvi_zeros_s2 <= cvi_zeros;
    end

    // Finish the shift and round half up on the magnitude
    assign cvi_norm = cvi_mag_s2 << cvi_zeros_s2[2:0];
    assign cvi_rounded = {1'b0, cvi_norm[NORM_W-1:NORM_W-MAG_W]} + {{MAG_W{1'b0}}, cvi_norm[NORM_W-MAG_W-1]};
    assign cvi_zeros_x = $signed({{(XEXP_W - LZ_W) {1'b0}}, cvi_zeros_s2});
    assign cvi_exp0 = cvi_exp0_s2 - cvi_zeros_x;
    assign cvi_exp1 = cvi_exp1_s2 - cvi_zeros_x;
    assign cvi_exp_out = cvi_rounded[MAG_W] ? cvi_exp1 : cvi_exp0;

    always @(posedge clk) begin
        if (!cvi_norm[NORM_W-1] || cvi_exp_out < EXP_MIN) begin
            cvi_value_s3 <= HEM_FLT_ZERO;
        end else if (cvi_exp_out > EXP_MAX) begin
            cvi_value_s3 <= {cvi_sign_s2, EXP_MAX[EXP_W-1:0], {MAG_W{1'b1}}};
        end else if (cvi_rounded[MAG_W]) begin
            cvi_value_s3 <= {cvi_sign_s2, cvi_exp_out[EXP_W-1:0], 1'b1, {(MAG_W - 1) {1'b0}}};
        end else begin
            cvi_value_s3 <= {cvi_sign_s2, cvi_exp_out[EXP_W-1:0], cvi_rounded[MAG_W-1:0]};
        end
    end

    assign out_valid = cvi_valid[2];
    assign out_value = cvi_value_s3;

endmodule
