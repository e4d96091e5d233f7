// Floating-point to fixed-point conversion

module hem_fconv_out #(
    parameter integer OUT_W = 32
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
    localparam integer XEXP_W = EXP_W + 2;
    localparam integer WIDE_W = OUT_W + MAG_W + 1;
    localparam integer SHIFT_W = $clog2(OUT_W + 2);
    localparam integer OFFSET = MAG_W + 1;
    localparam integer TOP_SHIFT = OUT_W + 1;
    localparam signed [XEXP_W-1:0] EXP_OFFSET = $signed(OFFSET[XEXP_W-1:0]);
    localparam signed [XEXP_W-1:0] SHIFT_MAX = $signed(TOP_SHIFT[XEXP_W-1:0]);
    localparam [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
    localparam [OUT_W-1:0] OUT_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire [HEM_FLT_W-1:0] in_value;
    input wire [EXP_W-1:0] in_exp;
    output wire out_valid;
    output wire [OUT_W-1:0] out_value;

    reg        [       2:0] cvo_valid;

    reg                     cvo_sign_s1;
    reg                     cvo_zero_s1;
    reg signed [XEXP_W-1:0] cvo_shift_s1;
    reg        [ MAG_W-1:0] cvo_mag_s1;

    reg                     cvo_sign_s2;
    reg                     cvo_zero_s2;
    reg                     cvo_over_s2;
    reg        [WIDE_W-1:0] cvo_wide_s2;

    reg        [ OUT_W-1:0] cvo_value_s3;

    wire       [XEXP_W-1:0] cvo_exp_a;
    wire       [XEXP_W-1:0] cvo_exp_f;
    wire       [ OUT_W-1:0] cvo_whole;
    wire                    cvo_half;
    wire       [ OUT_W-1:0] cvo_sum;
    wire                    cvo_pos_over;
    wire                    cvo_neg_over;

    assign cvo_exp_a = {{2{in_value[HEM_FLT_W-2]}}, in_value[HEM_FLT_W-2:MAG_W]};
    assign cvo_exp_f = {{2{in_exp[EXP_W-1]}}, in_exp};

    // Track valid
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cvo_valid <= 3'd0;
        end else begin
            cvo_valid <= {cvo_valid[1:0], in_valid};
        end
    end

    // Place the magnitude 31 bits above the unit, at h + 31 with h = e - F
    always @(posedge clk) begin
        cvo_sign_s1  <= in_value[HEM_FLT_W-1];
        cvo_zero_s1  <= ~|in_value[MAG_W-1:0];
        cvo_shift_s1 <= $signed(cvo_exp_a) - $signed(cvo_exp_f) + EXP_OFFSET;
        cvo_mag_s1   <= in_value[MAG_W-1:0];
    end

    // Shift, flushing h < -31 and flagging h > W - 30
    always @(posedge clk) begin
        cvo_sign_s2 <= cvo_sign_s1;
        cvo_zero_s2 <= cvo_zero_s1 | cvo_shift_s1[XEXP_W-1];
        cvo_over_s2 <= cvo_shift_s1 > SHIFT_MAX;
        cvo_wide_s2 <= {{(WIDE_W - MAG_W) {1'b0}}, cvo_mag_s1} << cvo_shift_s1[SHIFT_W-1:0];
    end

    // Round half up on the magnitude and apply the sign in one add. A negative
    // magnitude of 2^(W-1) or more saturates, which gives -2^(W-1) exactly at
    // the edge.
    assign cvo_whole    = cvo_wide_s2[WIDE_W-1:OFFSET];
    assign cvo_half     = cvo_wide_s2[OFFSET-1];
    assign cvo_pos_over = cvo_whole[OUT_W-1] | (&cvo_whole[OUT_W-2:0] & cvo_half);
    assign cvo_neg_over = cvo_whole[OUT_W-1];

    hem_add_cs #(
        .WIDTH(OUT_W),
        .SPLIT(OUT_W / 2)
    ) u_round (
        .a  (cvo_whole ^ {OUT_W{cvo_sign_s2}}),
        .b  ({{(OUT_W - 1) {1'b0}}, cvo_sign_s2 ^ cvo_half}),
        .sum(cvo_sum)
    );

    // Saturate
    always @(posedge clk) begin
        if (cvo_zero_s2) begin
            cvo_value_s3 <= {OUT_W{1'b0}};
        end else if (cvo_over_s2 || (cvo_sign_s2 ? cvo_neg_over : cvo_pos_over)) begin
            cvo_value_s3 <= cvo_sign_s2 ? OUT_MIN : OUT_MAX;
        end else begin
            cvo_value_s3 <= cvo_sum;
        end
    end

    assign out_valid = cvo_valid[2];
    assign out_value = cvo_value_s3;

endmodule
