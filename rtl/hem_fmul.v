// Floating-point multiplier

module hem_fmul (
    clk,
    rst_n,
    in_valid,
    in_a,
    in_b,
    out_valid,
    out_value
);

    `include "hem_params.vh"

    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer LOW_W = 18;
    localparam integer HIGH_W = MAG_W - LOW_W;
    localparam integer PROD_W = 2 * MAG_W;
    localparam integer UPPER_W = PROD_W - LOW_W;
    localparam integer XEXP_W = EXP_W + 2;
    localparam signed [XEXP_W-1:0] EXP_MAX = $signed(HEM_FLT_EXP_MAX[XEXP_W-1:0]);
    localparam signed [XEXP_W-1:0] EXP_MIN = $signed(HEM_FLT_EXP_MIN[XEXP_W-1:0]);

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire [HEM_FLT_W-1:0] in_a;
    input wire [HEM_FLT_W-1:0] in_b;
    output wire out_valid;
    output wire [HEM_FLT_W-1:0] out_value;

    reg        [             3:0] mul_valid;

    reg        [     2*LOW_W-1:0] mul_ll_s1;
    reg        [LOW_W+HIGH_W-1:0] mul_lh_s1;
    reg        [LOW_W+HIGH_W-1:0] mul_hl_s1;
    reg        [    2*HIGH_W-1:0] mul_hh_s1;
    reg                           mul_sign_s1;
    reg                           mul_zero_s1;
    reg signed [      XEXP_W-1:0] mul_exp_s1;

    reg        [  LOW_W+HIGH_W:0] mul_mid_s2;
    reg        [     2*LOW_W-1:0] mul_ll_s2;
    reg        [    2*HIGH_W-1:0] mul_hh_s2;
    reg                           mul_sign_s2;
    reg                           mul_zero_s2;
    reg signed [      XEXP_W-1:0] mul_exp29_s2;
    reg signed [      XEXP_W-1:0] mul_exp30_s2;

    reg        [      PROD_W-1:0] mul_prod_s3;
    reg                           mul_sign_s3;
    reg                           mul_zero_s3;
    reg        [       EXP_W-1:0] mul_exp29_s3;
    reg        [       EXP_W-1:0] mul_exp30_s3;
    reg        [             1:0] mul_over_s3;
    reg        [             1:0] mul_under_s3;

    reg        [   HEM_FLT_W-1:0] mul_value_s4;

    wire       [      XEXP_W-1:0] mul_exp_a;
    wire       [      XEXP_W-1:0] mul_exp_b;
    wire       [       MAG_W-1:0] mul_mag_a;
    wire       [       MAG_W-1:0] mul_mag_b;
    wire       [     UPPER_W-1:0] mul_upper_sum;
    wire       [       MAG_W-1:0] mul_top;
    wire                          mul_round;
    wire       [         MAG_W:0] mul_rounded;
    wire                          mul_long;
    wire       [       EXP_W-1:0] mul_exp_pick;
    wire                          mul_over_pick;
    wire                          mul_under_pick;

    assign mul_exp_a = {{2{in_a[HEM_FLT_W-2]}}, in_a[HEM_FLT_W-2:MAG_W]};
    assign mul_exp_b = {{2{in_b[HEM_FLT_W-2]}}, in_b[HEM_FLT_W-2:MAG_W]};
    assign mul_mag_a = in_a[MAG_W-1:0];
    assign mul_mag_b = in_b[MAG_W-1:0];

    // Track valid
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            mul_valid <= 4'd0;
        end else begin
            mul_valid <= {mul_valid[2:0], in_valid};
        end
    end

    // Form the 18x18 partial products and the exponent sum
    always @(posedge clk) begin
        mul_ll_s1 <= {{LOW_W{1'b0}}, mul_mag_a[LOW_W-1:0]} * {{LOW_W{1'b0}}, mul_mag_b[LOW_W-1:0]};
        mul_lh_s1   <= {{HIGH_W{1'b0}}, mul_mag_a[LOW_W-1:0]} * {{LOW_W{1'b0}}, mul_mag_b[MAG_W-1:LOW_W]};
        mul_hl_s1   <= {{LOW_W{1'b0}}, mul_mag_a[MAG_W-1:LOW_W]} * {{HIGH_W{1'b0}}, mul_mag_b[LOW_W-1:0]};
        mul_hh_s1   <= {{HIGH_W{1'b0}}, mul_mag_a[MAG_W-1:LOW_W]} * {{HIGH_W{1'b0}}, mul_mag_b[MAG_W-1:LOW_W]};
        mul_sign_s1 <= in_a[HEM_FLT_W-1] ^ in_b[HEM_FLT_W-1];
        mul_zero_s1 <= ~|mul_mag_a | ~|mul_mag_b;
        mul_exp_s1 <= $signed(mul_exp_a + mul_exp_b);
    end

    // Add the cross products and form the exponent candidates
    always @(posedge clk) begin
        mul_mid_s2   <= {1'b0, mul_lh_s1} + {1'b0, mul_hl_s1};
        mul_ll_s2    <= mul_ll_s1;
        mul_hh_s2    <= mul_hh_s1;
        mul_sign_s2  <= mul_sign_s1;
        mul_zero_s2  <= mul_zero_s1;
        mul_exp29_s2 <= mul_exp_s1 + 12'sd29;
        mul_exp30_s2 <= mul_exp_s1 + 12'sd30;
    end

    // Join the product above the low 18 bits, split at bit 21
    hem_add_cs #(
        .WIDTH(UPPER_W),
        .SPLIT(UPPER_W / 2)
    ) u_upper (
        .a  ({mul_hh_s2, mul_ll_s2[2*LOW_W-1:LOW_W]}),
        .b  ({{(UPPER_W - LOW_W - HIGH_W - 1) {1'b0}}, mul_mid_s2}),
        .sum(mul_upper_sum)
    );

    always @(posedge clk) begin
        mul_prod_s3  <= {mul_upper_sum, mul_ll_s2[LOW_W-1:0]};
        mul_sign_s3  <= mul_sign_s2;
        mul_zero_s3  <= mul_zero_s2;
        mul_exp29_s3 <= mul_exp29_s2[EXP_W-1:0];
        mul_exp30_s3 <= mul_exp30_s2[EXP_W-1:0];
        mul_over_s3  <= {mul_exp30_s2 > EXP_MAX, mul_exp29_s2 > EXP_MAX};
        mul_under_s3 <= {mul_exp30_s2 < EXP_MIN, mul_exp29_s2 < EXP_MIN};
    end

    // Round half up at bit 30 or 29 of the product
    assign mul_top = mul_prod_s3[PROD_W-1] ? mul_prod_s3[PROD_W-1:MAG_W] : mul_prod_s3[PROD_W-2:MAG_W-1];
    assign mul_round = mul_prod_s3[PROD_W-1] ? mul_prod_s3[MAG_W-1] : mul_prod_s3[MAG_W-2];
    assign mul_rounded = {1'b0, mul_top} + {{MAG_W{1'b0}}, mul_round};

    // Select the exponent for the product length and the rounding carry. A
    // 60-bit product is at most (2^30 - 1)^2, so only a 59-bit one can carry.
    assign mul_long = mul_prod_s3[PROD_W-1] | mul_rounded[MAG_W];
    assign mul_exp_pick = mul_long ? mul_exp30_s3 : mul_exp29_s3;
    assign mul_over_pick = mul_long ? mul_over_s3[1] : mul_over_s3[0];
    assign mul_under_pick = mul_long ? mul_under_s3[1] : mul_under_s3[0];

    // Saturate or flush the exponent
    always @(posedge clk) begin
        if (mul_zero_s3 || mul_under_pick) begin
            mul_value_s4 <= HEM_FLT_ZERO;
        end else if (mul_over_pick) begin
            mul_value_s4 <= {mul_sign_s3, EXP_MAX[EXP_W-1:0], {MAG_W{1'b1}}};
        end else if (mul_rounded[MAG_W]) begin
            mul_value_s4 <= {mul_sign_s3, mul_exp_pick, 1'b1, {(MAG_W - 1) {1'b0}}};
        end else begin
            mul_value_s4 <= {mul_sign_s3, mul_exp_pick, mul_rounded[MAG_W-1:0]};
        end
    end

    assign out_valid = mul_valid[3];
    assign out_value = mul_value_s4;

endmodule
