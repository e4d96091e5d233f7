// Refiner lane

module hem_refiner_lane (
    clk,
    rst_n,
    in_valid,
    in_use,
    in_entry,
    cfg_vel,
    cfg_unfold,
    cfg_period,
    cfg_recip,
    cfg_t4,
    cfg_kh,
    cfg_huber_on,
    out_valid,
    out_inlier,
    out_normal,
    out_gradient,
    out_square
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_fixed.vh"
    `include "hem_huber_table.vh"

    localparam integer COS_W = HEM_COS_W;
    localparam integer T4_W = HEM_THR_W + 2;
    localparam integer RS_W = T4_W + 1;
    localparam integer RF_W = RS_W + HEM_RES_FINE_BITS;
    localparam integer KH_W = HEM_HUBER_KH_W;
    localparam integer KH_SPLIT = 17;
    localparam integer KH_HIGH_W = KH_W - KH_SPLIT;
    localparam integer KH_LOW_PROD_W = T4_W + KH_SPLIT;
    localparam integer KH_HIGH_PROD_W = T4_W + KH_HIGH_W;
    localparam integer INDEX_SUM_W = KH_HIGH_PROD_W + 1;
    localparam integer INDEX_SHIFT = HEM_HUBER_KH_SHIFT - KH_SPLIT;
    localparam integer SQ_W = 2 * T4_W;
    localparam integer SQ_SPLIT = 17;
    localparam integer SQ_HIGH_W = SQ_W - SQ_SPLIT;
    localparam integer Q_W = HEM_REF_Q_W;
    localparam integer WEIGHT_W = HEM_HUBER_WEIGHT_W;
    localparam integer UU_W = 2 * COS_W;
    localparam integer UR_SPLIT = 17;
    localparam integer UR_LOW_W = COS_W + UR_SPLIT + 1;
    localparam integer UR_HIGH_W = COS_W + RF_W - UR_SPLIT;
    localparam integer UR_W = COS_W + RF_W;
    localparam integer GR_SHIFT = 14 + HEM_RES_FINE_BITS - HEM_REF_GRAD_BITS;
    localparam integer GR_W = UR_W - GR_SHIFT - 1;
    localparam integer TERM_W = Q_W + COS_W + 1;
    localparam integer GRAD_W = TERM_W + HEM_REF_GRAD_BITS;
    localparam integer GR_SPLIT = 17;
    localparam integer GR_HIGH_W = GR_W - GR_SPLIT;
    localparam integer GR_LOW_PROD_W = Q_W + GR_SPLIT;
    localparam integer GR_HIGH_PROD_W = GRAD_W - GR_SPLIT;
    localparam integer GR_JOIN_PAD = GR_HIGH_PROD_W - GR_LOW_PROD_W + GR_SPLIT;
    localparam integer S_LOW_W = Q_W + SQ_SPLIT;
    localparam integer S_HIGH_W = Q_W + SQ_HIGH_W;
    localparam integer S_SHIFT = 12;
    localparam integer S_LOW_R_W = S_LOW_W - S_SHIFT + 1;
    localparam integer S_JOIN_SHIFT = SQ_SPLIT - S_SHIFT;
    localparam integer SQUARE_W = S_HIGH_W + S_JOIN_SHIFT + 1;
    localparam integer PAIRS = 6;
    localparam integer TAG_W = 1 + HEM_WEIGHT_W + HEM_U3_W;
    localparam integer STAGES = 8;
    localparam [8:0] FULL_WEIGHT = 9'd256;

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire in_use;
    input wire [HEM_ENTRY_W-1:0] in_entry;
    input wire [HEM_VEL3_W-1:0] cfg_vel;
    input wire cfg_unfold;
    input wire [HEM_VU_W+4:0] cfg_period;
    input wire [HEM_WRAP_RECIP_W-1:0] cfg_recip;
    input wire [T4_W-1:0] cfg_t4;
    input wire [KH_W-1:0] cfg_kh;
    input wire cfg_huber_on;
    output wire out_valid;
    output wire out_inlier;
    output wire [PAIRS*TERM_W-1:0] out_normal;
    output wire [HEM_REF_STATES*GRAD_W-1:0] out_gradient;
    output wire [SQUARE_W-1:0] out_square;

    // Entry register
    reg                                       ent_valid;
    reg         [                  COS_W-1:0] ent_ux;
    reg         [                  COS_W-1:0] ent_uy;
    reg         [                  COS_W-1:0] ent_uz;
    reg         [          HEM_DOPPLER_W-1:0] ent_doppler;
    reg         [           HEM_WEIGHT_W-1:0] ent_weight;
    reg                                       ent_use;

    // Residual outputs
    wire                                      res_valid;
    wire        [                  TAG_W-1:0] res_tag;
    wire        [              HEM_RES_W-1:0] res_residual;
    // The unfolding index itself is not needed, only its range
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire        [                       11:0] res_unfold;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire                                      res_in_range;
    // An inlier's fine residual fits the low RF_W bits
    /* verilator lint_off UNUSEDSIGNAL */
    wire        [         HEM_RES_FINE_W-1:0] res_fine;
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage pipeline
    reg         [                 STAGES-1:0] lan_valid;
    reg         [                 STAGES-1:0] lan_inlier;

    reg         [                   T4_W-1:0] lan_a_s1;
    reg         [           HEM_WEIGHT_W-1:0] lan_weight_s1;
    reg         [               HEM_U3_W-1:0] lan_u_s1;

    // The knee product bits below the split stay under the index
    /* verilator lint_off UNUSEDSIGNAL */
    reg         [          KH_LOW_PROD_W-1:0] lan_kh_low_s2;
    /* verilator lint_on UNUSEDSIGNAL */
    reg         [         KH_HIGH_PROD_W-1:0] lan_kh_high_s2;
    reg         [                   SQ_W-1:0] lan_sq_s2;
    reg         [                   RF_W-1:0] lan_rs_s2;
    reg         [           HEM_WEIGHT_W-1:0] lan_weight_s2;
    reg         [               HEM_U3_W-1:0] lan_u_s2;

    // Only the bits above the index shift reach the table
    /* verilator lint_off UNUSEDSIGNAL */
    reg         [            INDEX_SUM_W-1:0] lan_index_sum_s3;
    /* verilator lint_on UNUSEDSIGNAL */
    reg         [                   SQ_W-1:0] lan_sq_s3;
    reg         [           HEM_WEIGHT_W-1:0] lan_weight_s3;

    reg         [               WEIGHT_W-1:0] lan_huber_s4;
    reg         [                   SQ_W-1:0] lan_sq_s4;
    reg         [           HEM_WEIGHT_W-1:0] lan_weight_s4;

    wire        [                    Q_W-1:0] lan_q_product;
    reg         [                    Q_W-1:0] lan_q_s5;
    (* keep *)
    reg         [                    Q_W-1:0] lan_q_high_s5;
    reg         [                   SQ_W-1:0] lan_sq_s5;

    reg         [                S_LOW_W-1:0] lan_s_low_s6;
    reg         [               S_HIGH_W-1:0] lan_s_high_s6;

    reg         [              S_LOW_R_W-1:0] lan_s_low_s7;
    reg         [               S_HIGH_W-1:0] lan_s_high_s7;

    reg         [               SQUARE_W-1:0] lan_square_s8;

    // Clipped magnitude and inlier test of the residual output
    wire        [                   T4_W-1:0] chk_magnitude;
    wire signed [              HEM_RES_W-1:0] chk_t4;
    wire                                      chk_window;
    wire                                      chk_inlier;
    wire                                      chk_use;
    // Huber index before the clip at 63
    wire        [INDEX_SUM_W-INDEX_SHIFT-1:0] hub_index_full;
    wire        [      HEM_HUBER_INDEX_W-1:0] hub_index;
    // The unsigned square term sits above the 12 rounding bits
    /* verilator lint_off UNUSEDSIGNAL */
    wire        [                  S_LOW_W:0] sqr_low_biased;
    /* verilator lint_on UNUSEDSIGNAL */

    genvar gp;
    genvar gs;

    // Register the entry in front of the residual
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ent_valid <= 1'b0;
        end else begin
            ent_valid <= in_valid;
        end
    end

    always @(posedge clk) begin
        if (in_valid) begin
            ent_ux      <= in_entry[ENT_UX_MSB:ENT_UX_LSB];
            ent_uy      <= in_entry[ENT_UY_MSB:ENT_UY_LSB];
            ent_uz      <= in_entry[ENT_UZ_MSB:ENT_UZ_LSB];
            ent_doppler <= in_entry[ENT_DOPPLER_MSB:ENT_DOPPLER_LSB];
            ent_weight  <= in_entry[ENT_WEIGHT_MSB:ENT_WEIGHT_LSB];
            ent_use     <= in_use && in_entry[ENT_ACCEPTED_BIT];
        end
    end

    hem_residual #(
        .TAG_W(TAG_W)
    ) u_residual (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (ent_valid),
        .in_tag      ({ent_use, ent_weight, ent_uz, ent_uy, ent_ux}),
        .in_ux       (ent_ux),
        .in_uy       (ent_uy),
        .in_uz       (ent_uz),
        .in_doppler  (ent_doppler),
        .in_vx       (cfg_vel[0+:HEM_VEL_W]),
        .in_vy       (cfg_vel[HEM_VEL_W+:HEM_VEL_W]),
        .in_vz       (cfg_vel[2*HEM_VEL_W+:HEM_VEL_W]),
        .in_unfold   (cfg_unfold),
        .in_period   (cfg_period),
        .in_recip    (cfg_recip),
        .out_valid   (res_valid),
        .out_tag     (res_tag),
        .out_residual(res_residual),
        .out_unfold  (res_unfold),
        .out_in_range(res_in_range),
        .out_fine    (res_fine)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lan_valid  <= {STAGES{1'b0}};
            lan_inlier <= {STAGES{1'b0}};
        end else begin
            lan_valid  <= {lan_valid[STAGES-2:0], res_valid};
            lan_inlier <= {lan_inlier[STAGES-2:0], res_valid && chk_inlier};
        end
    end

    // Stage 1: inlier test, everything else zeroed for an outlier
    assign chk_use = res_tag[TAG_W-1];
    assign chk_magnitude = res_residual[HEM_RES_W-1] ? -res_residual[T4_W-1:0] : res_residual[T4_W-1:0];
    assign chk_t4 = $signed({{(HEM_RES_W - T4_W) {1'b0}}, cfg_t4});
    assign chk_window = ($signed(res_residual) <= chk_t4) && ($signed(res_residual) >= -chk_t4);
    assign chk_inlier = chk_use && chk_window && (res_in_range || !cfg_unfold);

    always @(posedge clk) begin
        if (res_valid) begin
            lan_a_s1      <= chk_inlier ? chk_magnitude : {T4_W{1'b0}};
            lan_weight_s1 <= chk_inlier ? res_tag[HEM_U3_W+:HEM_WEIGHT_W] : {HEM_WEIGHT_W{1'b0}};
            lan_u_s1      <= chk_inlier ? res_tag[HEM_U3_W-1:0] : {HEM_U3_W{1'b0}};
        end
    end

    // Stage 2: magnitude times the knee reciprocal, the square, and the fine
    // residual, which arrives one cycle after the residual
    always @(posedge clk) begin
        if (lan_valid[0]) begin
            lan_kh_low_s2  <= {{(KH_SPLIT - T4_W) {1'b0}}, lan_a_s1} * cfg_kh[KH_SPLIT-1:0];
            lan_kh_high_s2 <= lan_a_s1 * {{(T4_W - KH_HIGH_W) {1'b0}}, cfg_kh[KH_W-1:KH_SPLIT]};
            lan_sq_s2      <= lan_a_s1 * lan_a_s1;
            lan_rs_s2      <= lan_inlier[0] ? res_fine[RF_W-1:0] : {RF_W{1'b0}};
            lan_weight_s2  <= lan_weight_s1;
            lan_u_s2       <= lan_u_s1;
        end
    end

    // Stage 3: join the knee product above its split
    always @(posedge clk) begin
        if (lan_valid[1]) begin
            lan_index_sum_s3 <= {1'b0, lan_kh_high_s2}
                + {{(INDEX_SUM_W - T4_W) {1'b0}}, lan_kh_low_s2[KH_LOW_PROD_W-1:KH_SPLIT]};
            lan_sq_s3 <= lan_sq_s2;
            lan_weight_s3 <= lan_weight_s2;
        end
    end

    // Stage 4: Huber weight and the direction products below
    assign hub_index_full = lan_index_sum_s3[INDEX_SUM_W-1:INDEX_SHIFT];
    assign hub_index = (hub_index_full > {{(INDEX_SUM_W - INDEX_SHIFT - HEM_HUBER_INDEX_W) {1'b0}},
                                          {HEM_HUBER_INDEX_W{1'b1}}})
                     ? {HEM_HUBER_INDEX_W{1'b1}} : hub_index_full[HEM_HUBER_INDEX_W-1:0];

    always @(posedge clk) begin
        if (lan_valid[2]) begin
            lan_huber_s4  <= cfg_huber_on ? hem_huber_weight(hub_index) : FULL_WEIGHT;
            lan_sq_s4     <= lan_sq_s3;
            lan_weight_s4 <= lan_weight_s3;
        end
    end

    // Stage 5: q = w h
    // Each multiplier of stage 6 reads its own copy of q, and each of stage 4
    // its own copies of u and r, all kept apart in synthesis. One shared q
    // register fed 14 multipliers and set the latest path of the design.
    assign lan_q_product = {1'b0, lan_weight_s4} * lan_huber_s4;

    always @(posedge clk) begin
        if (lan_valid[3]) begin
            lan_q_s5      <= lan_q_product;
            lan_q_high_s5 <= lan_q_product;
            lan_sq_s5     <= lan_sq_s4;
        end
    end

    // Stage 6: weighted square parts
    always @(posedge clk) begin
        if (lan_valid[4]) begin
            lan_s_low_s6  <= lan_q_s5 * lan_sq_s5[SQ_SPLIT-1:0];
            lan_s_high_s6 <= lan_q_high_s5 * {{(Q_W - SQ_HIGH_W) {1'b0}}, lan_sq_s5[SQ_W-1:SQ_SPLIT]};
        end
    end

    // Normal terms q mul17(u_j, u_l), one pipeline per pair
    generate
        for (gp = 0; gp < PAIRS; gp = gp + 1) begin : g_pair
            localparam integer ROW = (gp < 3) ? 0 : (gp < 5) ? 1 : 2;
            localparam integer COL = (gp < 3) ? gp : (gp < 5) ? gp - 2 : 2;
            (* keep *)
            reg        [ COS_W-1:0] row_s3;
            (* keep *)
            reg        [ COS_W-1:0] col_s3;
            (* keep *)
            reg        [   Q_W-1:0] q_s5;
            reg signed [  UU_W-1:0] uu_s4;
            reg        [ COS_W-1:0] m_s5;
            reg signed [TERM_W-1:0] term_s6;
            reg        [TERM_W-1:0] term_s7;
            reg        [TERM_W-1:0] term_s8;

            // Copy the operands of this pair alone
            always @(posedge clk) begin
                if (lan_valid[1]) begin
                    row_s3 <= lan_u_s2[ROW*COS_W+:COS_W];
                    col_s3 <= lan_u_s2[COL*COS_W+:COS_W];
                end
                if (lan_valid[3]) begin
                    q_s5 <= lan_q_product;
                end
            end

            always @(posedge clk) begin
                if (lan_valid[2]) begin
                    uu_s4 <= $signed(row_s3) * $signed(col_s3);
                end
                if (lan_valid[3]) begin
                    m_s5 <= $unsigned(hem_mul17_round(uu_s4));
                end
                if (lan_valid[4]) begin
                    term_s6 <= $signed({1'b0, q_s5}) * $signed(m_s5);
                end
                if (lan_valid[5]) begin
                    term_s7 <= $unsigned(term_s6);
                end
                if (lan_valid[6]) begin
                    term_s8 <= term_s7;
                end
            end

            assign out_normal[gp*TERM_W+:TERM_W] = term_s8;
        end

        // Gradient terms q rnd(u_j r_fw, 14), one pipeline per state
        for (gs = 0; gs < HEM_REF_STATES; gs = gs + 1) begin : g_state
            (* keep *)
            reg         [         COS_W-1:0] u_s3;
            (* keep *)
            reg         [          RF_W-1:0] rs_s3;
            (* keep *)
            reg         [           Q_W-1:0] q_s5;
            (* keep *)
            reg         [           Q_W-1:0] q_high_s5;
            reg signed  [      UR_LOW_W-1:0] ur_low_s4;
            reg signed  [     UR_HIGH_W-1:0] ur_high_s4;
            reg         [          GR_W-1:0] gr_s5;
            reg         [ GR_LOW_PROD_W-1:0] low_s6;
            reg signed  [GR_HIGH_PROD_W-1:0] high_s6;
            reg         [        GRAD_W-1:0] term_s7;
            reg         [        GRAD_W-1:0] term_s8;
            wire        [         COS_W-1:0] ur_high_factor;
            wire signed [             Q_W:0] high_factor;
            wire        [GR_HIGH_PROD_W-1:0] join_high;
            // The rounded product keeps the 22 bits above the rounding point
            /* verilator lint_off UNUSEDSIGNAL */
            wire        [          UR_W-1:0] ur_biased;
            /* verilator lint_on UNUSEDSIGNAL */

            // Split u r_fw at bit 17 of the fine residual into two 18x18 parts
            assign ur_high_factor = {
                {(COS_W - RF_W + UR_SPLIT) {rs_s3[RF_W-1]}}, rs_s3[RF_W-1:UR_SPLIT]
            };

            // Join the two parts of u r_fw. The rounding bias sits in the
            // zero bits below the high part, so one adder is enough.
            assign ur_biased = {ur_high_s4, {(UR_SPLIT - GR_SHIFT) {1'b0}}, 1'b1, {(GR_SHIFT - 1) {1'b0}}}
                + {{(UR_W - UR_LOW_W) {ur_low_s4[UR_LOW_W-1]}}, ur_low_s4};

            // Copy the operands of this state alone
            always @(posedge clk) begin
                if (lan_valid[1]) begin
                    u_s3  <= lan_u_s2[gs*COS_W+:COS_W];
                    rs_s3 <= lan_rs_s2;
                end
                if (lan_valid[3]) begin
                    q_s5      <= lan_q_product;
                    q_high_s5 <= lan_q_product;
                end
            end

            always @(posedge clk) begin
                if (lan_valid[2]) begin
                    ur_low_s4  <= $signed(u_s3) * $signed({1'b0, rs_s3[UR_SPLIT-1:0]});
                    ur_high_s4 <= $signed(u_s3) * $signed(ur_high_factor);
                end
                if (lan_valid[3]) begin
                    gr_s5 <= ur_biased[GR_SHIFT+:GR_W];
                end
            end

            // Split q times the term into two 18x18 parts
            // The top part is kept modulo 2^21 only. The joined term is still
            // exact because |q g| < 2^37 fits GRAD_W bits.
            assign high_factor = $signed({{(Q_W + 1 - GR_HIGH_W) {gr_s5[GR_W-1]}}, gr_s5[GR_W-1:GR_SPLIT]});

            always @(posedge clk) begin
                if (lan_valid[4]) begin
                    low_s6  <= q_s5 * gr_s5[GR_SPLIT-1:0];
                    high_s6 <= $signed({1'b0, q_high_s5}) * high_factor;
                end
            end

            // Join the parts above the split
            assign join_high = $unsigned(high_s6) + {{GR_JOIN_PAD{1'b0}}, low_s6[GR_LOW_PROD_W-1:GR_SPLIT]};

            always @(posedge clk) begin
                if (lan_valid[5]) begin
                    term_s7 <= {join_high, low_s6[GR_SPLIT-1:0]};
                end
                if (lan_valid[6]) begin
                    term_s8 <= term_s7;
                end
            end

            assign out_gradient[gs*GRAD_W+:GRAD_W] = term_s8;
        end
    endgenerate

    // Stage 7: round the low square part
    assign sqr_low_biased = {1'b0, lan_s_low_s6} + {{(S_LOW_W - S_SHIFT + 1) {1'b0}}, 1'b1, 11'd0};

    always @(posedge clk) begin
        if (lan_valid[5]) begin
            lan_s_low_s7  <= sqr_low_biased[S_LOW_W:S_SHIFT];
            lan_s_high_s7 <= lan_s_high_s6;
        end
    end

    // Stage 8: join the square term
    always @(posedge clk) begin
        if (lan_valid[6]) begin
            lan_square_s8 <= {
                {1'b0, lan_s_high_s7}
                    + {{(S_HIGH_W + 1 - (S_LOW_R_W - S_JOIN_SHIFT)) {1'b0}},
                       lan_s_low_s7[S_LOW_R_W-1:S_JOIN_SHIFT]},
                lan_s_low_s7[S_JOIN_SHIFT-1:0]
            };
        end
    end

    assign out_valid  = lan_valid[STAGES-1];
    assign out_inlier = lan_inlier[STAGES-1];
    assign out_square = lan_square_s8;

endmodule
