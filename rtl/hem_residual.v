// Residual and wrap lane

module hem_residual (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_ux,
    in_uy,
    in_uz,
    in_doppler,
    in_vx,
    in_vy,
    in_vz,
    in_unfold,
    in_period,
    in_recip,
    out_valid,
    out_tag,
    out_residual,
    out_unfold,
    out_in_range,
    out_fine
);

    `include "hem_params.vh"

    parameter integer TAG_W = 1;

    localparam integer LATENCY = 8;
    localparam integer COS_W = HEM_COS_W;
    localparam integer VEL_W = HEM_VEL_W;
    localparam integer DOPPLER_W = HEM_DOPPLER_W;
    localparam integer RES_W = HEM_RES_W;
    localparam integer FINE_BITS = HEM_RES_FINE_BITS;
    localparam integer FINE_W = HEM_RES_FINE_W;
    localparam integer RECIP_W = HEM_WRAP_RECIP_W;
    localparam integer RECIP_SHIFT = HEM_WRAP_RECIP_SH;
    localparam integer PERIOD_W = HEM_VU_W + 5;
    localparam integer K_W = 12;

    // Products are split at bit 17, so every part fits an 18x18 multiplier
    localparam integer PART_SPLIT = 17;
    localparam integer LOW_W = COS_W + PART_SPLIT + 1;
    localparam integer HIGH_VEL_W = VEL_W - PART_SPLIT;
    localparam integer HIGH_W = COS_W + HIGH_VEL_W;
    localparam integer PROD_W = COS_W + VEL_W;
    localparam integer SUM_W = PROD_W + 3;
    localparam integer X_W = RES_W + 1;
    localparam integer Q_W = 15;
    localparam integer Y_W = 26;
    localparam integer EST_SHIFT = RECIP_SHIFT - 18;
    localparam integer Q_PERIOD_LOW_W = Q_W + PART_SPLIT + 1;
    localparam integer PERIOD_HIGH_W = PERIOD_W - PART_SPLIT;
    localparam integer Q_PERIOD_HIGH_W = Y_W - PART_SPLIT;
    localparam integer HIGH_PAD_W = SUM_W - HIGH_W - PART_SPLIT;
    localparam integer LOW_PAD_W = SUM_W - LOW_W;

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire [TAG_W-1:0] in_tag;
    input wire [COS_W-1:0] in_ux;
    input wire [COS_W-1:0] in_uy;
    input wire [COS_W-1:0] in_uz;
    input wire [DOPPLER_W-1:0] in_doppler;
    input wire [VEL_W-1:0] in_vx;
    input wire [VEL_W-1:0] in_vy;
    input wire [VEL_W-1:0] in_vz;
    input wire in_unfold;
    input wire [PERIOD_W-1:0] in_period;
    // The reciprocal bits below the estimate's precision are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [RECIP_W-1:0] in_recip;
    /* verilator lint_on UNUSEDSIGNAL */
    output wire out_valid;
    output wire [TAG_W-1:0] out_tag;
    output wire [RES_W-1:0] out_residual;
    output wire [K_W-1:0] out_unfold;
    output wire out_in_range;
    output wire [FINE_W-1:0] out_fine;

    // Keep the valid and mode bits of each lane apart, so that one register
    // never steers the stage enables of every lane of a bank
    (* keep = "true" *) reg [LATENCY-1:0] res_valid;
    (* keep = "true" *) reg [LATENCY-2:0] res_unfold;
    reg [TAG_W-1:0] res_tag[0:LATENCY-1];

    reg signed [LOW_W-1:0] res_low_x_s1;
    reg signed [LOW_W-1:0] res_low_y_s1;
    reg signed [LOW_W-1:0] res_low_z_s1;
    reg signed [HIGH_W-1:0] res_high_x_s1;
    reg signed [HIGH_W-1:0] res_high_y_s1;
    reg signed [HIGH_W-1:0] res_high_z_s1;
    reg [DOPPLER_W-1:0] res_doppler_s1;
    reg [SUM_W-1:0] res_sum_xy_s2;
    reg [SUM_W-1:0] res_sum_z_s2;
    reg [RES_W-1:0] res_r_s3;
    reg [2:0] res_fine_s3;
    reg [RES_W-1:0] res_r_s4;
    reg [2:0] res_fine_s4;
    // Bits below the top 18 only carry into the estimate operand
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [X_W-1:0] res_x_s4;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [RES_W-1:0] res_r_s5;
    reg [2:0] res_fine_s5;
    // Only the quotient field of the estimate is read
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [35:0] res_estimate_s5;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [RES_W-1:0] res_r_s6;
    reg [2:0] res_fine_s6;
    reg [Q_W-1:0] res_q_s6;
    // Only the bits below the remainder width reach the remainder
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [Q_PERIOD_LOW_W-1:0] res_q_period_low_s6;
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the bits below the remainder width reach the remainder
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [Q_W+PERIOD_HIGH_W:0] res_q_period_high_s6;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [Y_W-1:0] res_y_s7;
    reg [Q_W-1:0] res_minus_q_s7;
    reg [2:0] res_fine_s7;
    reg [RES_W-1:0] res_rw_s8;
    reg [K_W-1:0] res_k_s8;
    reg res_in_range_s8;
    reg [2:0] res_fine_s8;
    reg [FINE_W-1:0] res_fine_s9;

    wire [COS_W-1:0] res_vx_low;
    wire [COS_W-1:0] res_vy_low;
    wire [COS_W-1:0] res_vz_low;
    wire [COS_W-1:0] res_vx_high;
    wire [COS_W-1:0] res_vy_high;
    wire [COS_W-1:0] res_vz_high;
    wire [SUM_W-1:0] res_low_x_ext;
    wire [SUM_W-1:0] res_low_y_ext;
    wire [SUM_W-1:0] res_low_z_ext;
    wire [SUM_W-1:0] res_high_x_ext;
    wire [SUM_W-1:0] res_high_y_ext;
    wire [SUM_W-1:0] res_high_z_ext;
    wire [SUM_W-1:0] res_doppler_term;
    wire [2*SUM_W-1:0] res_cs_xy_first;
    wire [2*SUM_W-1:0] res_cs_xy;
    wire [2*SUM_W-1:0] res_cs_z;
    wire [SUM_W-1:0] res_sum_xy;
    wire [SUM_W-1:0] res_sum_z;
    // The sum bits below the residual's rounding point are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SUM_W-1:0] res_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [PERIOD_W-1:0] res_half_period;
    wire [17:0] res_x_high;
    wire [17:0] res_recip_high;
    wire [2*Y_W-1:0] res_cs_y;
    wire [Y_W-1:0] res_y_inverted;
    wire [RES_W-1:0] res_y_plus;
    wire [RES_W-1:0] res_y_minus;
    wire [Y_W-1:0] res_y_low_test;
    wire [Y_W-1:0] res_y_high_test;
    wire res_too_low;
    wire res_too_high;
    wire res_range_low;
    wire res_range_mid;
    wire res_range_high;
    wire [3:0] res_fine_step;

    integer stage;

    // Valid, tag and mode pipeline
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            res_valid  <= {LATENCY{1'b0}};
            res_unfold <= {(LATENCY - 1) {1'b0}};
        end else begin
            res_valid  <= {res_valid[LATENCY-2:0], in_valid};
            res_unfold <= {res_unfold[LATENCY-3:0], in_unfold};
        end
    end

    always @(posedge clk) begin
        res_tag[0] <= in_tag;
        for (stage = 1; stage < LATENCY; stage = stage + 1) begin
            res_tag[stage] <= res_tag[stage-1];
        end
    end

    // Stage 1: direction times the low and high parts of the velocity
    assign res_vx_low  = {1'b0, in_vx[PART_SPLIT-1:0]};
    assign res_vy_low  = {1'b0, in_vy[PART_SPLIT-1:0]};
    assign res_vz_low  = {1'b0, in_vz[PART_SPLIT-1:0]};
    assign res_vx_high = {{(COS_W - HIGH_VEL_W) {in_vx[VEL_W-1]}}, in_vx[VEL_W-1:PART_SPLIT]};
    assign res_vy_high = {{(COS_W - HIGH_VEL_W) {in_vy[VEL_W-1]}}, in_vy[VEL_W-1:PART_SPLIT]};
    assign res_vz_high = {{(COS_W - HIGH_VEL_W) {in_vz[VEL_W-1]}}, in_vz[VEL_W-1:PART_SPLIT]};

    always @(posedge clk) begin
        if (in_valid) begin
            res_low_x_s1   <= $signed(in_ux) * $signed(res_vx_low);
            res_low_y_s1   <= $signed(in_uy) * $signed(res_vy_low);
            res_low_z_s1   <= $signed(in_uz) * $signed(res_vz_low);
            res_high_x_s1  <= $signed(in_ux) * $signed(res_vx_high);
            res_high_y_s1  <= $signed(in_uy) * $signed(res_vy_high);
            res_high_z_s1  <= $signed(in_uz) * $signed(res_vz_high);
            res_doppler_s1 <= in_doppler;
        end
    end

    // Stage 2: partial sums with Doppler and rounding bias, parts reduced carry-save
    assign res_low_x_ext = {{LOW_PAD_W{res_low_x_s1[LOW_W-1]}}, res_low_x_s1};
    assign res_low_y_ext = {{LOW_PAD_W{res_low_y_s1[LOW_W-1]}}, res_low_y_s1};
    assign res_low_z_ext = {{LOW_PAD_W{res_low_z_s1[LOW_W-1]}}, res_low_z_s1};
    assign res_high_x_ext = {
        {HIGH_PAD_W{res_high_x_s1[HIGH_W-1]}}, res_high_x_s1, {PART_SPLIT{1'b0}}
    };
    assign res_high_y_ext = {
        {HIGH_PAD_W{res_high_y_s1[HIGH_W-1]}}, res_high_y_s1, {PART_SPLIT{1'b0}}
    };
    assign res_high_z_ext = {
        {HIGH_PAD_W{res_high_z_s1[HIGH_W-1]}}, res_high_z_s1, {PART_SPLIT{1'b0}}
    };

    // The Doppler term 4 d sits above the 17 dropped bits, so the rounding
    // bias can be placed below it without an adder.
    assign res_doppler_term = {
        {(SUM_W - 35) {res_doppler_s1[DOPPLER_W-1]}}, res_doppler_s1, 2'b00, 1'b1, 16'd0
    };

    hem_csa #(
        .WIDTH(SUM_W)
    ) u_cs_xy_first (
        .a    (res_low_x_ext),
        .b    (res_high_x_ext),
        .c    (res_low_y_ext),
        .sum  (res_cs_xy_first[SUM_W-1:0]),
        .carry(res_cs_xy_first[2*SUM_W-1:SUM_W])
    );

    hem_csa #(
        .WIDTH(SUM_W)
    ) u_cs_xy (
        .a    (res_cs_xy_first[SUM_W-1:0]),
        .b    (res_cs_xy_first[2*SUM_W-1:SUM_W]),
        .c    (res_high_y_ext),
        .sum  (res_cs_xy[SUM_W-1:0]),
        .carry(res_cs_xy[2*SUM_W-1:SUM_W])
    );

    hem_csa #(
        .WIDTH(SUM_W)
    ) u_cs_z (
        .a    (res_low_z_ext),
        .b    (res_high_z_ext),
        .c    (res_doppler_term),
        .sum  (res_cs_z[SUM_W-1:0]),
        .carry(res_cs_z[2*SUM_W-1:SUM_W])
    );

    hem_add_cs #(
        .WIDTH(SUM_W),
        .SPLIT(SUM_W / 2)
    ) u_add_xy (
        .a  (res_cs_xy[SUM_W-1:0]),
        .b  (res_cs_xy[2*SUM_W-1:SUM_W]),
        .sum(res_sum_xy)
    );

    hem_add_cs #(
        .WIDTH(SUM_W),
        .SPLIT(SUM_W / 2)
    ) u_add_z (
        .a  (res_cs_z[SUM_W-1:0]),
        .b  (res_cs_z[2*SUM_W-1:SUM_W]),
        .sum(res_sum_z)
    );

    always @(posedge clk) begin
        if (res_valid[0]) begin
            res_sum_xy_s2 <= res_sum_xy;
            res_sum_z_s2  <= res_sum_z;
        end
    end

    // Stage 3: residual
    hem_add_cs #(
        .WIDTH(SUM_W),
        .SPLIT(SUM_W / 2)
    ) u_add_r (
        .a  (res_sum_xy_s2),
        .b  (res_sum_z_s2),
        .sum(res_sum)
    );

    always @(posedge clk) begin
        if (res_valid[1]) begin
            res_r_s3    <= res_sum[RES_W+16:17];
            res_fine_s3 <= res_sum[16:14];
        end
    end

    // Stage 4: shift by half a period
    // The period and reciprocal are read by stages 4 to 8 without being
    // pipelined, so they must hold still while any input is in flight.
    assign res_half_period = {1'b0, in_period[PERIOD_W-1:1]};

    always @(posedge clk) begin
        if (res_valid[2]) begin
            res_r_s4 <= res_r_s3;
            res_fine_s4 <= res_fine_s3;
            res_x_s4 <= $signed(
                {res_r_s3[RES_W-1], res_r_s3}
            ) + $signed(
                {{(X_W - PERIOD_W) {1'b0}}, res_half_period}
            );
        end
    end

    // Stage 5: quotient estimate from the top bits
    assign res_x_high     = res_x_s4[X_W-1:X_W-18];
    assign res_recip_high = {1'b0, in_recip[RECIP_W-1:RECIP_W-17]};

    always @(posedge clk) begin
        if (res_valid[3]) begin
            res_r_s5 <= res_r_s4;
            res_fine_s5 <= res_fine_s4;
            // Clear the estimate after the product, so the mode bit stays off the multiplier inputs
            res_estimate_s5 <= res_unfold[3] ? $signed(
                res_x_high
            ) * $signed(
                res_recip_high
            ) : 36'sd0;
        end
    end

    // Stage 6: estimate times the low and high parts of the period
    always @(posedge clk) begin
        if (res_valid[4]) begin
            res_r_s6 <= res_r_s5;
            res_fine_s6 <= res_fine_s5;
            res_q_s6 <= res_estimate_s5[EST_SHIFT+Q_W-1:EST_SHIFT];
            res_q_period_low_s6 <= $signed(
                {{(PART_SPLIT + 1 - Q_W) {res_estimate_s5[EST_SHIFT+Q_W-1]}},
                 res_estimate_s5[EST_SHIFT+Q_W-1:EST_SHIFT]}
            ) * $signed(
                {1'b0, in_period[PART_SPLIT-1:0]}
            );
            res_q_period_high_s6 <= $signed(
                res_estimate_s5[EST_SHIFT+Q_W-1:EST_SHIFT]
            ) * $signed(
                {{(Q_W - PERIOD_HIGH_W) {1'b0}}, in_period[PERIOD_W-1:PART_SPLIT]}
            );
        end
    end

    // Stage 7: remainder against the estimate
    // The remainder r - q P is formed as not(not r + q P), so the two parts of
    // q P enter the carry-save adder without a negation.
    hem_csa #(
        .WIDTH(Y_W)
    ) u_cs_y (
        .a    (~{{(Y_W - RES_W) {res_r_s6[RES_W-1]}}, res_r_s6}),
        .b    (res_q_period_low_s6[Y_W-1:0]),
        .c    ({res_q_period_high_s6[Q_PERIOD_HIGH_W-1:0], {PART_SPLIT{1'b0}}}),
        .sum  (res_cs_y[Y_W-1:0]),
        .carry(res_cs_y[2*Y_W-1:Y_W])
    );

    hem_add_cs #(
        .WIDTH(Y_W),
        .SPLIT(Y_W / 2)
    ) u_add_y (
        .a  (res_cs_y[Y_W-1:0]),
        .b  (res_cs_y[2*Y_W-1:Y_W]),
        .sum(res_y_inverted)
    );

    always @(posedge clk) begin
        if (res_valid[5]) begin
            res_y_s7       <= ~res_y_inverted;
            res_minus_q_s7 <= -res_q_s6;
            res_fine_s7    <= res_fine_s6;
        end
    end

    // Stage 8: one correction step
    assign res_y_plus      = res_y_s7[RES_W-1:0] + {{(RES_W - PERIOD_W) {1'b0}}, in_period};
    assign res_y_minus     = res_y_s7[RES_W-1:0] - {{(RES_W - PERIOD_W) {1'b0}}, in_period};
    assign res_y_low_test  = res_y_s7 + {{(Y_W - PERIOD_W) {1'b0}}, res_half_period};
    assign res_y_high_test = res_y_s7 - {{(Y_W - PERIOD_W) {1'b0}}, res_half_period};
    assign res_too_low     = res_unfold[6] && res_y_low_test[Y_W-1];
    assign res_too_high    = res_unfold[6] && !res_y_high_test[Y_W-1];

    assign res_range_low   = ($signed(res_minus_q_s7) >= -8) && ($signed(res_minus_q_s7) <= 6);
    assign res_range_mid   = ($signed(res_minus_q_s7) >= -7) && ($signed(res_minus_q_s7) <= 7);
    assign res_range_high  = ($signed(res_minus_q_s7) >= -6) && ($signed(res_minus_q_s7) <= 8);

    always @(posedge clk) begin
        if (res_valid[6]) begin
            if (res_too_low) begin
                res_rw_s8       <= res_y_plus;
                res_k_s8        <= res_minus_q_s7[K_W-1:0] + 1'b1;
                res_in_range_s8 <= res_range_low;
            end else if (res_too_high) begin
                res_rw_s8       <= res_y_minus;
                res_k_s8        <= res_minus_q_s7[K_W-1:0] - 1'b1;
                res_in_range_s8 <= res_range_high;
            end else begin
                res_rw_s8       <= res_y_s7[RES_W-1:0];
                res_k_s8        <= res_minus_q_s7[K_W-1:0];
                res_in_range_s8 <= res_range_mid;
            end
            res_fine_s8 <= res_fine_s7;
        end
    end

    // Stage 9: fine residual, 4 r_w plus floor((b - 3) / 2) of the sum bits below r
    // Only the refiner reads it, so it comes a cycle after the other outputs
    // and the scorer's stages stay as they were.
    assign res_fine_step = $unsigned($signed({1'b0, res_fine_s8} - 4'd3) >>> 1);

    always @(posedge clk) begin
        if (res_valid[LATENCY-1]) begin
            res_fine_s9 <= {res_rw_s8, {FINE_BITS{1'b0}}}
                + {{(FINE_W - 4) {res_fine_step[3]}}, res_fine_step};
        end
    end

    // Outputs
    assign out_valid    = res_valid[LATENCY-1];
    assign out_tag      = res_tag[LATENCY-1];
    assign out_residual = res_rw_s8;
    assign out_unfold   = res_k_s8;
    assign out_in_range = res_in_range_s8;
    assign out_fine     = res_fine_s9;

endmodule
