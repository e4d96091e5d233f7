// Ground candidate lane

module hem_ground_lane (
    clk,
    rst_n,
    in_valid,
    in_use,
    in_last,
    in_entry,
    cfg_vel,
    cfg_unfold,
    cfg_period,
    cfg_recip,
    cfg_t4,
    cfg_ref_h,
    cfg_ref_a,
    cfg_ref_b,
    cfg_gate_slope,
    cfg_gate_floor,
    cfg_range_lo,
    cfg_range_hi,
    cfg_kg,
    out_valid,
    out_last,
    out_cand,
    out_q,
    out_first,
    out_second
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_ground.vh"
    `include "hem_huber_table.vh"

    localparam integer COS_W = HEM_COS_W;
    localparam integer RHO_W = GND_RANGE_W;
    localparam integer PLANE_W = GND_PLANE_FIELD_W;
    localparam integer T4_W = HEM_THR_W + 2;
    localparam integer PERIOD_W = HEM_VU_W + 5;
    localparam integer SLOPE_W = GND_ANGLE_SLOPE_W;
    localparam integer KG_W = GND_KNEE_RECIP_W;
    localparam integer KG_SPLIT = 17;
    localparam integer KG_HIGH_W = KG_W - KG_SPLIT;
    localparam integer PROD_W = 2 * COS_W;
    localparam integer D_W = RHO_W + 2;
    localparam integer U_W = PLANE_W + 1;
    localparam integer TILT_W = 2 * PLANE_W;
    localparam integer T_W = TILT_W - GND_SLOPE_FRAC;
    localparam integer E_W = GND_RESID_W;
    localparam integer AE_W = 16;
    localparam integer KL_W = AE_W + KG_SPLIT;
    localparam integer KH_W = AE_W + KG_HIGH_W;
    localparam integer IDX_W = KH_W + 1;
    localparam integer IDX_SHIFT = GND_HUBER_INDEX_SH - KG_SPLIT;
    localparam integer Q_W = GND_WEIGHT_W;
    localparam integer P_W = HEM_WEIGHT_W + HEM_HUBER_WEIGHT_W;
    localparam integer C_W = GND_COORD_W;
    localparam integer QD_W = 22;
    localparam integer PART = 17;
    localparam integer QD_HIGH_W = QD_W - PART;
    localparam integer LOW_W = 18 + C_W;
    localparam integer HIGH_W = QD_HIGH_W + C_W;
    localparam integer QDD_W = 35;
    localparam integer LAT = 15;

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire in_use;
    input wire in_last;
    input wire [HEM_ENTRY_GND_W-1:0] in_entry;
    input wire [HEM_VEL3_W-1:0] cfg_vel;
    input wire cfg_unfold;
    input wire [PERIOD_W-1:0] cfg_period;
    input wire [HEM_WRAP_RECIP_W-1:0] cfg_recip;
    input wire [T4_W-1:0] cfg_t4;
    input wire [PLANE_W-1:0] cfg_ref_h;
    input wire [PLANE_W-1:0] cfg_ref_a;
    input wire [PLANE_W-1:0] cfg_ref_b;
    input wire [SLOPE_W-1:0] cfg_gate_slope;
    input wire [SLOPE_W-1:0] cfg_gate_floor;
    input wire [RHO_W-1:0] cfg_range_lo;
    input wire [RHO_W-1:0] cfg_range_hi;
    input wire [KG_W-1:0] cfg_kg;
    output wire out_valid;
    output wire out_last;
    output wire out_cand;
    output wire [Q_W-1:0] out_q;
    output wire [3*QD_W-1:0] out_first;
    output wire [6*QDD_W-1:0] out_second;

    // Valid and last marks
    reg  [          LAT:0] lan_valid;
    reg  [          LAT:0] lan_last;

    // Entry register
    reg  [      COS_W-1:0] lan_ux_s0;
    reg  [      COS_W-1:0] lan_uy_s0;
    reg  [      COS_W-1:0] lan_uz_s0;
    reg  [HEM_DOPPLER_W-1:0] lan_doppler_s0;
    reg  [HEM_WEIGHT_W-1:0] lan_weight_s0;
    reg                     lan_use_s0;
    reg  [      RHO_W-1:0] lan_rho_s0;

    // Geometry
    // The products keep the bits at and above the rounding point
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [PROD_W-1:0] lan_px_s1;
    reg signed [PROD_W-1:0] lan_py_s1;
    reg signed [PROD_W-1:0] lan_pz_s1;
    reg [2*RHO_W-1:0] lan_pt_s1;
    /* verilator lint_on UNUSEDSIGNAL */
    reg lan_inwin_s1;
    reg signed [D_W-1:0] lan_dx_s2;
    reg signed [D_W-1:0] lan_dy_s2;
    reg signed [D_W-1:0] lan_dz_s2;
    reg [SLOPE_W-1:0] lan_tr_s2;
    reg signed [TILT_W-1:0] lan_ax_s3;
    reg signed [TILT_W-1:0] lan_by_s3;
    reg signed [U_W:0] lan_u_s3;
    reg [SLOPE_W-1:0] lan_tol_s3;
    reg signed [T_W-1:0] lan_t_s4;
    reg signed [U_W:0] lan_u_s4;
    reg [SLOPE_W-1:0] lan_tol_s4;
    reg signed [E_W-1:0] lan_e_s5;
    reg [SLOPE_W-1:0] lan_tol_s5;
    reg [E_W-1:0] lan_ae_s6;
    reg [SLOPE_W-1:0] lan_tol_s6;
    reg lan_eok_s7;
    // The low knee part only carries into the index
    /* verilator lint_off UNUSEDSIGNAL */
    reg [KL_W-1:0] lan_kl_s7;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [KH_W-1:0] lan_kh_s7;
    reg lan_eok_s8;
    // Bits below the index shift only carry into it
    /* verilator lint_off UNUSEDSIGNAL */
    reg [IDX_W-1:0] lan_idx_s8;
    /* verilator lint_on UNUSEDSIGNAL */
    reg lan_cand_s9;
    reg [HEM_HUBER_INDEX_W-1:0] lan_j_s9;
    reg lan_cand_s10;
    reg [HEM_HUBER_WEIGHT_W-1:0] lan_hw_s10;
    reg lan_cand_s11;
    reg [P_W-1:0] lan_p_s11;
    reg [Q_W-1:0] lan_q_s12;
    reg lan_cand_s12;
    reg [Q_W-1:0] lan_q_s13;
    reg lan_cand_s13;
    reg [Q_W-1:0] lan_q_s14;
    reg lan_cand_s14;
    reg [Q_W-1:0] lan_q_s15;
    reg lan_cand_s15;

    // Delay lines of the use and window marks, the weight and the coordinates
    reg lan_use_d [1:8];
    reg lan_inwin_d [2:8];
    reg [HEM_WEIGHT_W-1:0] lan_weight_d [1:10];
    reg signed [D_W-1:0] lan_dx_d [3:11];
    reg signed [D_W-1:0] lan_dy_d [3:11];
    reg signed [D_W-1:0] lan_dz_d [3:11];

    // Masked coordinates and weighted moments
    // The high part of a second moment is kept to the width of the joined term
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [C_W-1:0] lan_dx_s12;
    reg signed [C_W-1:0] lan_dy_s12;
    reg signed [C_W-1:0] lan_dz_s12;
    reg signed [C_W-1:0] lan_dx_s13;
    reg signed [C_W-1:0] lan_dy_s13;
    reg signed [C_W-1:0] lan_dz_s13;
    reg signed [QD_W-1:0] lan_qd_s13 [0:2];
    reg signed [QD_W-1:0] lan_qd_s14 [0:2];
    reg signed [QD_W-1:0] lan_qd_s15 [0:2];
    reg signed [LOW_W-1:0] lan_low_s14 [0:5];
    reg signed [HIGH_W-1:0] lan_high_s14 [0:5];
    reg signed [QDD_W-1:0] lan_qdd_s15 [0:5];
    /* verilator lint_on UNUSEDSIGNAL */

    // Residual outputs
    wire res_valid;
    wire [HEM_RES_W-1:0] res_residual;
    // Only the range of the unfolding index is needed
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire [11:0] res_unfold;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire res_in_range;

    // Combinational helpers
    // Rounded tilt keeps the bits above the rounding point
    /* verilator lint_off UNUSEDSIGNAL */
    wire [2*TILT_W-1:0] tlt_cs;
    wire [TILT_W-1:0] tlt_sum;
    wire [P_W-1:0] wgt_biased;
    /* verilator lint_on UNUSEDSIGNAL */
    wire signed [HEM_RES_W-1:0] stn_t4;
    wire stn_ok;
    wire [IDX_W-IDX_SHIFT-1:0] hub_full;

    integer stage;
    integer pair;
    genvar gp;

    // Valid and last pipeline
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lan_valid <= {(LAT + 1) {1'b0}};
            lan_last  <= {(LAT + 1) {1'b0}};
        end else begin
            lan_valid <= {lan_valid[LAT-1:0], in_valid};
            lan_last  <= {lan_last[LAT-1:0], in_valid && in_last};
        end
    end

    // Stage 0: register the entry
    always @(posedge clk) begin
        lan_ux_s0      <= in_entry[ENT_UX_MSB:ENT_UX_LSB];
        lan_uy_s0      <= in_entry[ENT_UY_MSB:ENT_UY_LSB];
        lan_uz_s0      <= in_entry[ENT_UZ_MSB:ENT_UZ_LSB];
        lan_doppler_s0 <= in_entry[ENT_DOPPLER_MSB:ENT_DOPPLER_LSB];
        lan_weight_s0  <= in_entry[ENT_WEIGHT_MSB:ENT_WEIGHT_LSB];
        lan_use_s0     <= in_use && in_entry[ENT_ACCEPTED_BIT];
        lan_rho_s0     <= in_entry[ENT_RANGE_MSB:ENT_RANGE_LSB];
    end

    // Stationary test against the labeling velocity
    hem_residual #(
        .TAG_W(1)
    ) u_residual (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (lan_valid[0]),
        .in_tag      (1'b0),
        .in_ux       (lan_ux_s0),
        .in_uy       (lan_uy_s0),
        .in_uz       (lan_uz_s0),
        .in_doppler  (lan_doppler_s0),
        .in_vx       (cfg_vel[0+:HEM_VEL_W]),
        .in_vy       (cfg_vel[HEM_VEL_W+:HEM_VEL_W]),
        .in_vz       (cfg_vel[2*HEM_VEL_W+:HEM_VEL_W]),
        .in_unfold   (cfg_unfold),
        .in_period   (cfg_period),
        .in_recip    (cfg_recip),
        .out_valid   (res_valid),
        // slang lint_off empty-output-connection
        /* verilator lint_off PINCONNECTEMPTY */
        .out_tag     (),
        // slang lint_on empty-output-connection
        /* verilator lint_on PINCONNECTEMPTY */
        .out_residual(res_residual),
        .out_unfold  (res_unfold),
        .out_in_range(res_in_range),
        // slang lint_off empty-output-connection
        /* verilator lint_off PINCONNECTEMPTY */
        .out_fine    ()
        /* verilator lint_on PINCONNECTEMPTY */
        // slang lint_on empty-output-connection
    );

    // Stage 1: range times the direction, gate slope times the range
    always @(posedge clk) begin
        lan_px_s1    <= $signed({2'b00, lan_rho_s0}) * $signed(lan_ux_s0);
        lan_py_s1    <= $signed({2'b00, lan_rho_s0}) * $signed(lan_uy_s0);
        lan_pz_s1    <= $signed({2'b00, lan_rho_s0}) * $signed(lan_uz_s0);
        lan_pt_s1    <= lan_rho_s0 * cfg_gate_slope;
        lan_inwin_s1 <= (lan_rho_s0 >= cfg_range_lo) && (lan_rho_s0 <= cfg_range_hi);
    end

    // Stage 2: round the coordinates and the gate
    always @(posedge clk) begin
        lan_dx_s2 <= $signed(lan_px_s1[PROD_W-2:GND_SLOPE_FRAC] + {{(D_W - 1) {1'b0}}, lan_px_s1[GND_SLOPE_FRAC-1]});
        lan_dy_s2 <= $signed(lan_py_s1[PROD_W-2:GND_SLOPE_FRAC] + {{(D_W - 1) {1'b0}}, lan_py_s1[GND_SLOPE_FRAC-1]});
        lan_dz_s2 <= $signed(lan_pz_s1[PROD_W-2:GND_SLOPE_FRAC] + {{(D_W - 1) {1'b0}}, lan_pz_s1[GND_SLOPE_FRAC-1]});
        lan_tr_s2 <= {1'b0, lan_pt_s1[2*RHO_W-1:GND_SLOPE_FRAC]} + {{(SLOPE_W - 1) {1'b0}}, lan_pt_s1[GND_SLOPE_FRAC-1]};
    end

    // Stage 3: slope products, height against the reference, tolerance
    always @(posedge clk) begin
        lan_ax_s3  <= $signed(cfg_ref_a) * $signed(lan_dx_s2);
        lan_by_s3  <= $signed(cfg_ref_b) * $signed(lan_dy_s2);
        lan_u_s3   <= $signed({{(U_W + 1 - D_W) {lan_dz_s2[D_W-1]}}, lan_dz_s2})
                    - $signed({{2{cfg_ref_h[PLANE_W-1]}}, cfg_ref_h});
        lan_tol_s3 <= (lan_tr_s2 > cfg_gate_floor) ? lan_tr_s2 : cfg_gate_floor;
    end

    // Stage 4: rounded tilt, the two products summed exactly first
    hem_csa #(
        .WIDTH(TILT_W)
    ) u_tilt_cs (
        .a    ($unsigned(lan_ax_s3)),
        .b    ($unsigned(lan_by_s3)),
        .c    ({{(TILT_W - GND_SLOPE_FRAC) {1'b0}}, 1'b1, {(GND_SLOPE_FRAC - 1) {1'b0}}}),
        .sum  (tlt_cs[TILT_W-1:0]),
        .carry(tlt_cs[2*TILT_W-1:TILT_W])
    );

    hem_add_cs #(
        .WIDTH(TILT_W),
        .SPLIT(TILT_W / 2)
    ) u_tilt_add (
        .a  (tlt_cs[TILT_W-1:0]),
        .b  (tlt_cs[2*TILT_W-1:TILT_W]),
        .sum(tlt_sum)
    );

    always @(posedge clk) begin
        lan_t_s4   <= $signed(tlt_sum[TILT_W-1:GND_SLOPE_FRAC]);
        lan_u_s4   <= lan_u_s3;
        lan_tol_s4 <= lan_tol_s3;
    end

    // Stage 5: height residual
    always @(posedge clk) begin
        lan_e_s5   <= $signed({{(E_W - U_W - 1) {lan_u_s4[U_W]}}, lan_u_s4})
                    - $signed({{(E_W - T_W) {lan_t_s4[T_W-1]}}, lan_t_s4});
        lan_tol_s5 <= lan_tol_s4;
    end

    // Stage 6: magnitude of the residual
    always @(posedge clk) begin
        lan_ae_s6  <= lan_e_s5[E_W-1] ? $unsigned(-lan_e_s5) : $unsigned(lan_e_s5);
        lan_tol_s6 <= lan_tol_s5;
    end

    // Stage 7: gate test and the knee products in two parts
    always @(posedge clk) begin
        lan_eok_s7 <= (lan_ae_s6 <= {{(E_W - SLOPE_W) {1'b0}}, lan_tol_s6});
        lan_kl_s7  <= {1'b0, lan_ae_s6[AE_W-1:0]} * cfg_kg[KG_SPLIT-1:0];
        lan_kh_s7  <= lan_ae_s6[AE_W-1:0] * {{(AE_W - KG_HIGH_W) {1'b0}}, cfg_kg[KG_W-1:KG_SPLIT]};
    end

    // Stage 8: join the knee products above the split
    always @(posedge clk) begin
        lan_eok_s8 <= lan_eok_s7;
        lan_idx_s8 <= {1'b0, lan_kh_s7} + {{(IDX_W - KL_W + KG_SPLIT) {1'b0}}, lan_kl_s7[KL_W-1:KG_SPLIT]};
    end

    // Stage 9: candidate test and the Huber index
    assign stn_t4 = $signed({{(HEM_RES_W - T4_W) {1'b0}}, cfg_t4});
    assign stn_ok = ($signed(res_residual) <= stn_t4) && ($signed(res_residual) >= -stn_t4) && res_in_range;
    assign hub_full = lan_idx_s8[IDX_W-1:IDX_SHIFT];

    always @(posedge clk) begin
        lan_cand_s9 <= res_valid && stn_ok && lan_use_d[8] && lan_inwin_d[8] && lan_eok_s8;
        lan_j_s9    <= (hub_full > {{(IDX_W - IDX_SHIFT - HEM_HUBER_INDEX_W) {1'b0}}, {HEM_HUBER_INDEX_W{1'b1}}})
                     ? {HEM_HUBER_INDEX_W{1'b1}} : hub_full[HEM_HUBER_INDEX_W-1:0];
    end

    // Stage 10: Huber weight
    always @(posedge clk) begin
        lan_cand_s10 <= lan_cand_s9;
        lan_hw_s10   <= hem_huber_weight(lan_j_s9);
    end

    // Stage 11: SNR weight times the Huber weight
    always @(posedge clk) begin
        lan_cand_s11 <= lan_cand_s10;
        lan_p_s11    <= {1'b0, lan_weight_d[10]} * lan_hw_s10;
    end

    // Stage 12: weight q, and zero every term of a non-candidate
    assign wgt_biased = lan_p_s11 + {{(P_W - 8) {1'b0}}, 8'd255};

    always @(posedge clk) begin
        lan_cand_s12 <= lan_cand_s11;
        lan_q_s12    <= lan_cand_s11 ? wgt_biased[8+:Q_W] : {Q_W{1'b0}};
        lan_dx_s12   <= lan_cand_s11 ? $signed(lan_dx_d[11][C_W-1:0]) : $signed({C_W{1'b0}});
        lan_dy_s12   <= lan_cand_s11 ? $signed(lan_dy_d[11][C_W-1:0]) : $signed({C_W{1'b0}});
        lan_dz_s12   <= lan_cand_s11 ? $signed(lan_dz_d[11][C_W-1:0]) : $signed({C_W{1'b0}});
    end

    // Stage 13: first moments
    always @(posedge clk) begin
        lan_cand_s13  <= lan_cand_s12;
        lan_q_s13     <= lan_q_s12;
        lan_dx_s13    <= lan_dx_s12;
        lan_dy_s13    <= lan_dy_s12;
        lan_dz_s13    <= lan_dz_s12;
        lan_qd_s13[0] <= $signed({{(C_W - Q_W) {1'b0}}, lan_q_s12}) * lan_dx_s12;
        lan_qd_s13[1] <= $signed({{(C_W - Q_W) {1'b0}}, lan_q_s12}) * lan_dy_s12;
        lan_qd_s13[2] <= $signed({{(C_W - Q_W) {1'b0}}, lan_q_s12}) * lan_dz_s12;
    end

    // Stage 14: second moments as two parts, split at bit 17 of q d
    generate
        for (gp = 0; gp < 6; gp = gp + 1) begin : g_pair
            localparam integer FIRST = (gp == 0 || gp == 1 || gp == 3) ? 0 : (gp == 5) ? 2 : 1;
            localparam integer SECOND = (gp == 0) ? 0 : (gp == 1 || gp == 2) ? 1 : 2;
            wire signed [C_W-1:0] other;

            assign other = (SECOND == 0) ? lan_dx_s13 : (SECOND == 1) ? lan_dy_s13 : lan_dz_s13;

            always @(posedge clk) begin
                lan_low_s14[gp]  <= $signed({1'b0, lan_qd_s13[FIRST][PART-1:0]})
                                  * $signed({{(PART + 1 - C_W) {other[C_W-1]}}, other});
                lan_high_s14[gp] <= $signed({{(C_W - QD_HIGH_W) {lan_qd_s13[FIRST][QD_W-1]}}, lan_qd_s13[FIRST][QD_W-1:PART]})
                                  * other;
            end
        end
    endgenerate

    always @(posedge clk) begin
        lan_cand_s14 <= lan_cand_s13;
        lan_q_s14    <= lan_q_s13;
        for (stage = 0; stage < 3; stage = stage + 1) begin
            lan_qd_s14[stage] <= lan_qd_s13[stage];
        end
    end

    // Stage 15: join the parts, an 18-bit add above the low part
    always @(posedge clk) begin
        lan_cand_s15 <= lan_cand_s14;
        lan_q_s15    <= lan_q_s14;
        for (stage = 0; stage < 3; stage = stage + 1) begin
            lan_qd_s15[stage] <= lan_qd_s14[stage];
        end
        for (pair = 0; pair < 6; pair = pair + 1) begin
            lan_qdd_s15[pair] <= $signed({
                lan_high_s14[pair][QDD_W-PART-1:0]
                    + {{(QDD_W - LOW_W) {lan_low_s14[pair][LOW_W-1]}}, lan_low_s14[pair][LOW_W-1:PART]},
                lan_low_s14[pair][PART-1:0]
            });
        end
    end

    // Delay lines
    always @(posedge clk) begin
        lan_use_d[1]    <= lan_use_s0;
        lan_weight_d[1] <= lan_weight_s0;
        lan_inwin_d[2]  <= lan_inwin_s1;
        lan_dx_d[3]     <= lan_dx_s2;
        lan_dy_d[3]     <= lan_dy_s2;
        lan_dz_d[3]     <= lan_dz_s2;
        for (stage = 2; stage <= 8; stage = stage + 1) begin
            lan_use_d[stage] <= lan_use_d[stage-1];
        end
        for (stage = 3; stage <= 8; stage = stage + 1) begin
            lan_inwin_d[stage] <= lan_inwin_d[stage-1];
        end
        for (stage = 2; stage <= 10; stage = stage + 1) begin
            lan_weight_d[stage] <= lan_weight_d[stage-1];
        end
        for (stage = 4; stage <= 11; stage = stage + 1) begin
            lan_dx_d[stage] <= lan_dx_d[stage-1];
            lan_dy_d[stage] <= lan_dy_d[stage-1];
            lan_dz_d[stage] <= lan_dz_d[stage-1];
        end
    end

    // Outputs
    assign out_valid = lan_valid[LAT];
    assign out_last  = lan_last[LAT];
    assign out_cand  = lan_cand_s15;
    assign out_q     = lan_q_s15;

    generate
        for (gp = 0; gp < 6; gp = gp + 1) begin : g_out_second
            assign out_second[gp*QDD_W+:QDD_W] = $unsigned(lan_qdd_s15[gp]);
        end
        for (gp = 0; gp < 3; gp = gp + 1) begin : g_out_first
            assign out_first[gp*QD_W+:QD_W] = $unsigned(lan_qd_s15[gp]);
        end
    endgenerate

endmodule
