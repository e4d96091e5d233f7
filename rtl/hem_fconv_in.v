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

    reg         [          2:0] cvi_valid;

    reg                         cvi_sign_s1;
    reg signed  [   XEXP_W-1:0] cvi_exp_s1;
    reg         [   NORM_W-1:0] cvi_mag_s1;

    wire signed [   XEXP_W-1:0] cvi_exp0_s1;
    wire signed [   XEXP_W-1:0] cvi_exp1_s1;

    reg                         cvi_sign_s2;
    wire        [     LZ_W-1:0] cvi_zeros_s2;
    wire        [ 2*XEXP_W-1:0] cvi_exp_norm;

    reg         [HEM_FLT_W-1:0] cvi_value_s3;

    wire        [     IN_W-1:0] cvi_abs;
    wire        [   NORM_W-1:0] cvi_norm;
    wire        [      MAG_W:0] cvi_rounded;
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

    always @(posedge clk) begin
        cvi_sign_s2 <= cvi_sign_s1;
    end

    // Normalize, shifting by whole bytes ahead of the register, with the
    // exponents of a 30-bit magnitude without and with a rounding carry
    assign cvi_exp0_s1 = cvi_exp_s1 + EXP_SHIFT;
    assign cvi_exp1_s1 = cvi_exp_s1 + EXP_SHIFT_CARRY;

    hem_fnorm #(
        .WIDTH (NORM_W),
        .FINE_W(3),
        .EXP_W (XEXP_W),
        .EXPS  (2)
    ) u_norm (
        .clk      (clk),
        .in_mag   (cvi_mag_s1),
        .in_exp   ({cvi_exp1_s1, cvi_exp0_s1}),
        .out_zeros(cvi_zeros_s2),
        .out_mag  (cvi_norm),
        .out_exp  (cvi_exp_norm)
    );

    // Round half up on the magnitude
    assign cvi_rounded = {1'b0, cvi_norm[NORM_W-1:NORM_W-MAG_W]} + {{MAG_W{1'b0}}, cvi_norm[NORM_W-MAG_W-1]};
    assign cvi_exp0 = $signed(cvi_exp_norm[XEXP_W-1:0]);
    assign cvi_exp1 = $signed(cvi_exp_norm[2*XEXP_W-1:XEXP_W]);
    assign cvi_exp_out = cvi_rounded[MAG_W] ? cvi_exp1 : cvi_exp0;

    // A count of NORM_W is a zero input
    always @(posedge clk) begin
        if (cvi_zeros_s2 == NORM_W[LZ_W-1:0] || cvi_exp_out < EXP_MIN) begin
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
