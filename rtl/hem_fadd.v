// Floating-point adder

module hem_fadd (
    clk,
    rst_n,
    in_valid,
    in_a,
    in_b,
    in_subtract,
    out_valid,
    out_value
);

    `include "hem_params.vh"

    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer SUM_W = MAG_W + 1;
    localparam integer XEXP_W = EXP_W + 2;
    localparam integer LZ_W = 5;
    localparam signed [XEXP_W-1:0] EXP_MAX = $signed(HEM_FLT_EXP_MAX[XEXP_W-1:0]);
    localparam signed [XEXP_W-1:0] EXP_MIN = $signed(HEM_FLT_EXP_MIN[XEXP_W-1:0]);

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire [HEM_FLT_W-1:0] in_a;
    input wire [HEM_FLT_W-1:0] in_b;
    input wire in_subtract;
    output wire out_valid;
    output wire [HEM_FLT_W-1:0] out_value;

    reg         [          3:0] add_valid;

    reg                         add_bypass_s1;
    reg         [HEM_FLT_W-1:0] add_bypass_value_s1;
    reg                         add_sign_p_s1;
    reg                         add_sign_q_s1;
    reg signed  [   XEXP_W-1:0] add_exp_s1;
    reg         [    MAG_W-1:0] add_mag_p_s1;
    reg         [    MAG_W-1:0] add_mag_q_s1;

    reg                         add_bypass_s2;
    reg         [HEM_FLT_W-1:0] add_bypass_value_s2;
    reg                         add_sign_s2;
    reg signed  [   XEXP_W-1:0] add_exp_s2;
    reg         [    SUM_W-1:0] add_mag_s2;

    reg                         add_bypass_s3;
    reg         [HEM_FLT_W-1:0] add_bypass_value_s3;
    reg                         add_sign_s3;
    reg         [    MAG_W-1:0] add_rounded_s3;
    wire        [     LZ_W-1:0] add_zeros_s3;
    // The lowest bit of a shifted sum is zero and an unshifted sum is rounded instead
    /* verilator lint_off UNUSEDSIGNAL */
    wire        [    SUM_W-1:0] add_norm_s3;
    /* verilator lint_on UNUSEDSIGNAL */

    reg         [HEM_FLT_W-1:0] add_value_s4;

    wire                        add_zero_a;
    wire                        add_zero_b;
    wire        [HEM_FLT_W-1:0] add_b_signed;
    wire        [   XEXP_W-1:0] add_exp_a;
    wire        [   XEXP_W-1:0] add_exp_b;
    wire        [   XEXP_W-1:0] add_diff_ab;
    wire        [   XEXP_W-1:0] add_diff_ba;
    wire                        add_a_first;
    wire        [   XEXP_W-1:0] add_gap;
    wire        [    MAG_W-1:0] add_mag_q_in;
    wire                        add_same;
    wire        [    SUM_W-1:0] add_main;
    wire        [    SUM_W-1:0] add_reverse;
    wire signed [   XEXP_W-1:0] add_exp1_s2;
    wire        [   XEXP_W-1:0] add_exp_norm;

    // Flip the sign of a nonzero b for a subtraction
    assign add_zero_a   = ~|in_a[MAG_W-1:0];
    assign add_zero_b   = ~|in_b[MAG_W-1:0];
    assign add_b_signed = {in_b[HEM_FLT_W-1] ^ (in_subtract & ~add_zero_b), in_b[HEM_FLT_W-2:0]};

    // Order the operands by exponent
    assign add_exp_a    = {{2{in_a[HEM_FLT_W-2]}}, in_a[HEM_FLT_W-2:MAG_W]};
    assign add_exp_b    = {{2{in_b[HEM_FLT_W-2]}}, in_b[HEM_FLT_W-2:MAG_W]};
    assign add_diff_ab  = add_exp_a - add_exp_b;
    assign add_diff_ba  = add_exp_b - add_exp_a;
    assign add_a_first  = ~add_diff_ab[XEXP_W-1];
    assign add_gap      = add_a_first ? add_diff_ab : add_diff_ba;
    assign add_mag_q_in = add_a_first ? in_b[MAG_W-1:0] : in_a[MAG_W-1:0];

    // Track valid
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            add_valid <= 4'd0;
        end else begin
            add_valid <= {add_valid[2:0], in_valid};
        end
    end

    // Align the smaller operand, truncating the bits shifted out
    always @(posedge clk) begin
        add_bypass_s1       <= add_zero_a | add_zero_b;
        add_bypass_value_s1 <= add_zero_a ? add_b_signed : in_a;
        add_sign_p_s1       <= add_a_first ? in_a[HEM_FLT_W-1] : add_b_signed[HEM_FLT_W-1];
        add_sign_q_s1       <= add_a_first ? add_b_signed[HEM_FLT_W-1] : in_a[HEM_FLT_W-1];
        add_exp_s1          <= add_a_first ? $signed(add_exp_a) : $signed(add_exp_b);
        add_mag_p_s1        <= add_a_first ? in_a[MAG_W-1:0] : in_b[MAG_W-1:0];
        if (add_gap >= MAG_W[XEXP_W-1:0]) begin
            add_mag_q_s1 <= {MAG_W{1'b0}};
        end else begin
            add_mag_q_s1 <= add_mag_q_in >> add_gap[LZ_W-1:0];
        end
    end

    // Add or subtract the magnitudes, the larger first
    assign add_same = add_sign_p_s1 == add_sign_q_s1;
    assign add_main    = {1'b0, add_mag_p_s1} + (add_same ? {1'b0, add_mag_q_s1} : ~{1'b0, add_mag_q_s1}) +
                         {{MAG_W{1'b0}}, ~add_same};
    assign add_reverse = {1'b0, add_mag_q_s1} - {1'b0, add_mag_p_s1};

    always @(posedge clk) begin
        add_bypass_s2       <= add_bypass_s1;
        add_bypass_value_s2 <= add_bypass_value_s1;
        add_exp_s2          <= add_exp_s1;
        if (!add_same && add_main[MAG_W]) begin
            add_sign_s2 <= add_sign_q_s1;
            add_mag_s2  <= add_reverse;
        end else begin
            add_sign_s2 <= add_sign_p_s1;
            add_mag_s2  <= add_main;
        end
    end

    // Round a 31-bit sum. The sum is at most 2^31 - 2, so the rounding never
    // carries out of 30 bits.
    always @(posedge clk) begin
        add_bypass_s3       <= add_bypass_s2;
        add_bypass_value_s3 <= add_bypass_value_s2;
        add_sign_s3         <= add_sign_s2;
        add_rounded_s3      <= add_mag_s2[SUM_W-1:1] + {{(MAG_W - 1) {1'b0}}, add_mag_s2[0]};
    end

    // Normalize the sum, with the exponent of its top bit
    assign add_exp1_s2 = add_exp_s2 + 12'sd1;

    hem_fnorm #(
        .WIDTH (SUM_W),
        .FINE_W(LZ_W),
        .EXP_W (XEXP_W),
        .EXPS  (1)
    ) u_norm (
        .clk      (clk),
        .in_mag   (add_mag_s2),
        .in_exp   ($unsigned(add_exp1_s2)),
        .out_zeros(add_zeros_s3),
        .out_mag  (add_norm_s3),
        .out_exp  (add_exp_norm)
    );

    // Check the exponent range. A sum without leading zeros carried into its top
    // bit and takes the rounded magnitude, and a count of SUM_W is a zero sum.
    always @(posedge clk) begin
        if (add_bypass_s3) begin
            add_value_s4 <= add_bypass_value_s3;
        end else if (add_zeros_s3 == {LZ_W{1'b0}}) begin
            if ($signed(add_exp_norm) > EXP_MAX) begin
                add_value_s4 <= {add_sign_s3, EXP_MAX[EXP_W-1:0], {MAG_W{1'b1}}};
            end else begin
                add_value_s4 <= {add_sign_s3, add_exp_norm[EXP_W-1:0], add_rounded_s3};
            end
        end else if (add_zeros_s3 == SUM_W[LZ_W-1:0] || $signed(add_exp_norm) < EXP_MIN) begin
            add_value_s4 <= HEM_FLT_ZERO;
        end else begin
            add_value_s4 <= {add_sign_s3, add_exp_norm[EXP_W-1:0], add_norm_s3[SUM_W-1:1]};
        end
    end

    assign out_valid = add_valid[3];
    assign out_value = add_value_s4;

endmodule
