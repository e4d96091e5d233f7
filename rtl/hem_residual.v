// Residual and wrap lane

module hem_residual #(
    parameter integer TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [TAG_W-1:0] in_tag,
    input  wire [     17:0] in_ux,
    input  wire [     17:0] in_uy,
    input  wire [     17:0] in_uz,
    input  wire [     15:0] in_doppler,
    input  wire [     19:0] in_vx,
    input  wire [     19:0] in_vy,
    input  wire [     19:0] in_vz,
    input  wire             in_unfold,
    input  wire [     20:0] in_period,
    // The reciprocal bits below the estimate's precision are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     27:0] in_recip,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire             out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [     23:0] out_residual,
    output wire [     11:0] out_unfold,
    output wire             out_in_range
);

    localparam integer LATENCY = 8;
    localparam integer COS_W = 18;
    localparam integer VEL_W = 20;
    localparam integer RES_W = 24;
    localparam integer RECIP_SHIFT = 39;
    localparam integer PROD_W = COS_W + VEL_W;
    localparam integer SUM_W = PROD_W + 3;
    localparam integer X_W = RES_W + 1;
    localparam integer Q_W = 15;
    localparam integer Y_W = 26;
    localparam integer EST_SHIFT = RECIP_SHIFT - 18;
    localparam integer K_W = 12;

    // Rounded-off product bits and the last mode bit are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg        [LATENCY-1:0] res_valid;
    reg        [  TAG_W-1:0] res_tag          [0:LATENCY-1];
    reg        [LATENCY-1:0] res_unfold;

    reg signed [ PROD_W-1:0] res_mx_s1;
    reg signed [ PROD_W-1:0] res_my_s1;
    reg signed [ PROD_W-1:0] res_mz_s1;
    reg        [       15:0] res_doppler_s1;
    reg        [  SUM_W-1:0] res_sum_xy_s2;
    reg        [  SUM_W-1:0] res_sum_z_s2;
    reg        [  RES_W-1:0] res_r_s3;
    reg        [  RES_W-1:0] res_r_s4;
    reg signed [    X_W-1:0] res_x_s4;
    reg        [  RES_W-1:0] res_r_s5;
    reg signed [       35:0] res_est_s5;
    reg        [  RES_W-1:0] res_r_s6;
    reg        [    Q_W-1:0] res_q_s6;
    reg signed [       36:0] res_qp_s6;
    reg        [    Y_W-1:0] res_y_s7;
    reg        [    Q_W-1:0] res_negq_s7;
    reg        [  RES_W-1:0] res_rw_s8;
    reg        [    K_W-1:0] res_k_s8;
    reg                      res_in_range_s8;

    wire       [  SUM_W-1:0] res_mx_ext;
    wire       [  SUM_W-1:0] res_my_ext;
    wire       [  SUM_W-1:0] res_mz_ext;
    wire       [  SUM_W-1:0] res_doppler_term;
    wire       [  SUM_W-1:0] res_sum_xy;
    wire       [  SUM_W-1:0] res_sum_z;
    wire       [  SUM_W-1:0] res_sum;
    wire       [       20:0] res_half_period;
    wire       [       17:0] res_x_high;
    wire       [       17:0] res_recip_high;
    wire       [    Y_W-1:0] res_y;
    wire       [    Y_W-1:0] res_y_plus;
    wire       [    Y_W-1:0] res_y_minus;
    wire       [    Y_W-1:0] res_y_low_test;
    wire       [    Y_W-1:0] res_y_high_test;
    wire                     res_too_low;
    wire                     res_too_high;
    wire                     res_range_low;
    wire                     res_range_mid;
    wire                     res_range_high;
    /* verilator lint_on UNUSEDSIGNAL */

    integer                  stage;

    // Valid, tag and mode pipeline
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            res_valid  <= {LATENCY{1'b0}};
            res_unfold <= {LATENCY{1'b0}};
        end else begin
            res_valid  <= {res_valid[LATENCY-2:0], in_valid};
            res_unfold <= {res_unfold[LATENCY-2:0], in_unfold};
        end
    end

    always @(posedge clk) begin
        res_tag[0] <= in_tag;
        for (stage = 1; stage < LATENCY; stage = stage + 1) begin
            res_tag[stage] <= res_tag[stage-1];
        end
    end

    // Stage 1: direction times velocity
    always @(posedge clk) begin
        if (in_valid) begin
            res_mx_s1      <= $signed({{2{in_ux[17]}}, in_ux}) * $signed(in_vx);
            res_my_s1      <= $signed({{2{in_uy[17]}}, in_uy}) * $signed(in_vy);
            res_mz_s1      <= $signed({{2{in_uz[17]}}, in_uz}) * $signed(in_vz);
            res_doppler_s1 <= in_doppler;
        end
    end

    // Stage 2: partial sums with Doppler and rounding bias
    assign res_mx_ext = {{(SUM_W - PROD_W) {res_mx_s1[PROD_W-1]}}, res_mx_s1};
    assign res_my_ext = {{(SUM_W - PROD_W) {res_my_s1[PROD_W-1]}}, res_my_s1};
    assign res_mz_ext = {{(SUM_W - PROD_W) {res_mz_s1[PROD_W-1]}}, res_mz_s1};

    // The Doppler term 4 d sits above the 17 dropped bits, so the rounding
    // bias can be placed below it without an adder.
    assign res_doppler_term = {
        {(SUM_W - 35) {res_doppler_s1[15]}}, res_doppler_s1, 2'b00, 1'b1, 16'd0
    };

    hem_add_cs #(
        .WIDTH(SUM_W),
        .SPLIT(SUM_W / 2)
    ) u_add_xy (
        .a  (res_mx_ext),
        .b  (res_my_ext),
        .sum(res_sum_xy)
    );

    hem_add_cs #(
        .WIDTH(SUM_W),
        .SPLIT(SUM_W / 2)
    ) u_add_z (
        .a  (res_mz_ext),
        .b  (res_doppler_term),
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
            res_r_s3 <= res_sum[RES_W+16:17];
        end
    end

    // Stage 4: shift by half a period
    // The period and reciprocal are read by stages 4 to 8 without being
    // pipelined, so they must hold still while any input is in flight.
    assign res_half_period = {1'b0, in_period[20:1]};

    always @(posedge clk) begin
        if (res_valid[2]) begin
            res_r_s4 <= res_r_s3;
            res_x_s4 <= $signed(
                {res_r_s3[RES_W-1], res_r_s3}
            ) + $signed(
                {{(X_W - 21) {1'b0}}, res_half_period}
            );
        end
    end

    // Stage 5: quotient estimate from the top bits
    assign res_x_high     = res_x_s4[X_W-1:X_W-18];
    assign res_recip_high = res_unfold[3] ? {1'b0, in_recip[27:11]} : 18'd0;

    always @(posedge clk) begin
        if (res_valid[3]) begin
            res_r_s5   <= res_r_s4;
            res_est_s5 <= $signed(res_x_high) * $signed(res_recip_high);
        end
    end

    // Stage 6: estimate times period
    always @(posedge clk) begin
        if (res_valid[4]) begin
            res_r_s6 <= res_r_s5;
            res_q_s6 <= res_est_s5[EST_SHIFT+Q_W-1:EST_SHIFT];
            res_qp_s6 <= $signed(
                {{7{res_est_s5[EST_SHIFT+Q_W-1]}}, res_est_s5[EST_SHIFT+Q_W-1:EST_SHIFT]}
            ) * $signed(
                {1'b0, in_period}
            );
        end
    end

    // Stage 7: remainder against the estimate
    assign res_y = {{(Y_W - RES_W) {res_r_s6[RES_W-1]}}, res_r_s6} - res_qp_s6[Y_W-1:0];

    always @(posedge clk) begin
        if (res_valid[5]) begin
            res_y_s7    <= res_y;
            res_negq_s7 <= -res_q_s6;
        end
    end

    // Stage 8: one correction step
    assign res_y_plus      = res_y_s7 + {{(Y_W - 21) {1'b0}}, in_period};
    assign res_y_minus     = res_y_s7 - {{(Y_W - 21) {1'b0}}, in_period};
    assign res_y_low_test  = res_y_s7 + {{(Y_W - 21) {1'b0}}, res_half_period};
    assign res_y_high_test = res_y_s7 - {{(Y_W - 21) {1'b0}}, res_half_period};
    assign res_too_low     = res_unfold[6] && res_y_low_test[Y_W-1];
    assign res_too_high    = res_unfold[6] && !res_y_high_test[Y_W-1];

    assign res_range_low   = ($signed(res_negq_s7) >= -8) && ($signed(res_negq_s7) <= 6);
    assign res_range_mid   = ($signed(res_negq_s7) >= -7) && ($signed(res_negq_s7) <= 7);
    assign res_range_high  = ($signed(res_negq_s7) >= -6) && ($signed(res_negq_s7) <= 8);

    always @(posedge clk) begin
        if (res_valid[6]) begin
            if (res_too_low) begin
                res_rw_s8       <= res_y_plus[RES_W-1:0];
                res_k_s8        <= res_negq_s7[K_W-1:0] + 1'b1;
                res_in_range_s8 <= res_range_low;
            end else if (res_too_high) begin
                res_rw_s8       <= res_y_minus[RES_W-1:0];
                res_k_s8        <= res_negq_s7[K_W-1:0] - 1'b1;
                res_in_range_s8 <= res_range_high;
            end else begin
                res_rw_s8       <= res_y_s7[RES_W-1:0];
                res_k_s8        <= res_negq_s7[K_W-1:0];
                res_in_range_s8 <= res_range_mid;
            end
        end
    end

    // Outputs
    assign out_valid    = res_valid[LATENCY-1];
    assign out_tag      = res_tag[LATENCY-1];
    assign out_residual = res_rw_s8;
    assign out_unfold   = res_k_s8;
    assign out_in_range = res_in_range_s8;

endmodule
