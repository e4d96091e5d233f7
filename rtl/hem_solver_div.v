// Solver exact quotient

module hem_solver_div (
    clk,
    rst_n,
    slv_clear,
    slv_3d,
    reg_prior_valid,
    reg_envelope,
    slv_vp_x,
    slv_vp_y,
    slv_num_valid,
    slv_num_phase,
    slv_num_meta,
    slv_num_n,
    slv_det_valid,
    slv_det_neg,
    slv_det_drop,
    slv_det_msb,
    slv_det_abs,
    slv_det_mant,
    slv_token_done,
    slv_push,
    slv_out_eos,
    slv_out_prior,
    slv_out_first,
    slv_out_tag,
    slv_out_vel,
    slv_out_vz
);

    `include "hem_params.vh"

    localparam integer VEL_W = HEM_VEL_W;
    localparam integer N_W = 62;
    localparam integer DET_W = 56;
    localparam integer REM_W = 60;
    localparam integer QE_W = 24;
    localparam integer NT_W = 26;
    localparam integer EST_W = 39;
    localparam integer N_DELAY = 15;
    localparam integer ZL = 12;
    localparam integer DINFO_W = 1 + 1 + 6 + DET_W;
    localparam [VEL_W-1:0] VEL_MAX = 20'h7FFFF;
    localparam [VEL_W-1:0] VEL_MIN = 20'h80000;
    localparam integer OP_W = 2;
    localparam integer META_W = 3;
    localparam integer MSB_W = 6;
    localparam integer MANT_W = 32;

    input wire clk;
    input wire rst_n;
    input wire slv_clear;
    input wire slv_3d;
    input wire reg_prior_valid;
    input wire [HEM_VEL_W-1:0] reg_envelope;
    input wire [HEM_VEL_W-1:0] slv_vp_x;
    input wire [HEM_VEL_W-1:0] slv_vp_y;
    input wire slv_num_valid;
    input wire [OP_W-1:0] slv_num_phase;
    input wire [META_W-1:0] slv_num_meta;
    input wire [N_W-1:0] slv_num_n;
    input wire slv_det_valid;
    input wire slv_det_neg;
    input wire slv_det_drop;
    input wire [MSB_W-1:0] slv_det_msb;
    input wire [DET_W-1:0] slv_det_abs;
    input wire [MANT_W-1:0] slv_det_mant;
    output wire slv_token_done;
    output wire slv_push;
    output wire slv_out_eos;
    output wire slv_out_prior;
    output wire slv_out_first;
    output wire slv_out_tag;
    output wire [2*HEM_VEL_W-1:0] slv_out_vel;
    output wire [HEM_VEL_W-1:0] slv_out_vz;

    function [5:0] top_bit;
        input [63:0] value;
        integer position;
        begin
            top_bit = 6'd0;
            for (position = 0; position < 64; position = position + 1) begin
                if (value[position]) top_bit = position[5:0];
            end
        end
    endfunction

    // Reciprocal of the mantissa
    wire               slv_rcp_valid;
    wire [DINFO_W-1:0] slv_rcp_tag;
    wire [       31:0] slv_rcp_recip;

    hem_recip #(
        .TAG_W(DINFO_W)
    ) u_recip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (slv_det_valid),
        .in_tag   ({slv_det_neg, slv_det_drop, slv_det_msb, slv_det_abs}),
        .in_mant  (slv_det_mant),
        .out_valid(slv_rcp_valid),
        .out_tag  (slv_rcp_tag),
        .out_recip(slv_rcp_recip)
    );

    // Hold the determinant of the hypothesis in the quotient stages
    reg             slv_dh_neg;
    reg             slv_dh_drop;
    reg [      5:0] slv_dh_msb;
    reg [DET_W-1:0] slv_dh_abs;
    reg [     31:0] slv_dh_recip;

    always @(posedge clk) begin
        if (slv_rcp_valid) begin
            slv_dh_neg   <= slv_rcp_tag[DINFO_W-1];
            slv_dh_drop  <= slv_rcp_tag[DINFO_W-2];
            slv_dh_msb   <= slv_rcp_tag[DET_W+:6];
            slv_dh_abs   <= slv_rcp_tag[DET_W-1:0];
            slv_dh_recip <= slv_rcp_recip;
        end
    end

    // Delay the numerators to meet their reciprocal
    reg               slv_nd_valid[0:N_DELAY-1];
    reg     [    1:0] slv_nd_phase[0:N_DELAY-1];
    reg     [    2:0] slv_nd_meta [0:N_DELAY-1];
    reg     [N_W-1:0] slv_nd_n    [0:N_DELAY-1];
    integer           stage;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (stage = 0; stage < N_DELAY; stage = stage + 1) begin
                slv_nd_valid[stage] <= 1'b0;
                slv_nd_phase[stage] <= 2'd0;
                slv_nd_meta[stage]  <= 3'd0;
            end
        end else begin
            slv_nd_valid[0] <= slv_num_valid && !slv_clear;
            slv_nd_phase[0] <= slv_num_phase;
            slv_nd_meta[0]  <= slv_num_meta;
            for (stage = 1; stage < N_DELAY; stage = stage + 1) begin
                slv_nd_valid[stage] <= slv_nd_valid[stage-1] && !slv_clear;
                slv_nd_phase[stage] <= slv_nd_phase[stage-1];
                slv_nd_meta[stage]  <= slv_nd_meta[stage-1];
            end
        end
    end

    always @(posedge clk) begin
        slv_nd_n[0] <= slv_num_n;
        for (stage = 1; stage < N_DELAY; stage = stage + 1) begin
            slv_nd_n[stage] <= slv_nd_n[stage-1];
        end
    end

    // Track each component through the quotient stages
    reg             slv_z_valid[1:ZL];
    reg [      1:0] slv_z_phase[1:ZL];
    reg [      2:0] slv_z_meta [1:ZL];
    reg             slv_z_drop [1:ZL];
    reg [DET_W-1:0] slv_z_abs  [1:ZL];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (stage = 1; stage <= ZL; stage = stage + 1) begin
                slv_z_valid[stage] <= 1'b0;
                slv_z_phase[stage] <= 2'd0;
                slv_z_meta[stage]  <= 3'd0;
            end
        end else begin
            slv_z_valid[1] <= slv_nd_valid[N_DELAY-1] && !slv_clear;
            slv_z_phase[1] <= slv_nd_phase[N_DELAY-1];
            slv_z_meta[1]  <= slv_nd_meta[N_DELAY-1];
            for (stage = 2; stage <= ZL; stage = stage + 1) begin
                slv_z_valid[stage] <= slv_z_valid[stage-1] && !slv_clear;
                slv_z_phase[stage] <= slv_z_phase[stage-1];
                slv_z_meta[stage]  <= slv_z_meta[stage-1];
            end
        end
    end

    always @(posedge clk) begin
        slv_z_drop[1] <= slv_dh_drop;
        slv_z_abs[1]  <= slv_dh_abs;
        for (stage = 2; stage <= ZL; stage = stage + 1) begin
            slv_z_drop[stage] <= slv_z_drop[stage-1];
            slv_z_abs[stage]  <= slv_z_abs[stage-1];
        end
    end

    // Quotient pipeline, one component per cycle
    reg        [    N_W-1:0] slv_z1_n;
    reg        [        5:0] slv_z1_msb;
    reg        [       31:0] slv_z1_recip;
    reg        [    N_W-1:0] slv_z2_n;
    reg        [        5:0] slv_z2_msb;
    reg        [        5:0] slv_z2_nmsb;
    reg        [       31:0] slv_z2_recip;
    reg        [    N_W-1:0] slv_z3_n;
    reg                      slv_z3_early;
    reg        [   NT_W-1:0] slv_z3_nt;
    reg        [       31:0] slv_z3_recip;
    reg        [    N_W-1:0] slv_z4_n;
    reg                      slv_z4_early;
    // Bits 17:0 of the low product fall below the estimate
    /* verilator lint_off UNUSEDSIGNAL */
    reg        [       35:0] slv_z4_ll;
    /* verilator lint_on UNUSEDSIGNAL */
    reg        [       31:0] slv_z4_lh;
    reg signed [       25:0] slv_z4_hl;
    reg signed [       20:0] slv_z4_hh;
    reg        [    N_W-1:0] slv_z5_n;
    reg                      slv_z5_early;
    reg        [   QE_W-1:0] slv_z5_qe;
    reg        [    N_W-1:0] slv_z6_n;
    reg                      slv_z6_sat_hi;
    reg                      slv_z6_sat_lo;
    reg        [   QE_W-1:0] slv_z6_qe;
    // One copy of the factor per limb of D, so that each loads two multipliers
    (* keep = "true" *)reg        [   QE_W-1:0] slv_z6_k       [0:2];
    // The remainder is formed modulo 2^60
    /* verilator lint_off UNUSEDSIGNAL */
    reg        [    N_W-1:0] slv_z7_n;
    /* verilator lint_on UNUSEDSIGNAL */
    reg                      slv_z7_sat_hi;
    reg                      slv_z7_sat_lo;
    reg        [   QE_W-1:0] slv_z7_qe;
    reg        [       36:0] slv_z7_low     [0:2];
    reg signed [       25:0] slv_z7_high    [0:2];
    reg                      slv_z8_sat_hi;
    reg                      slv_z8_sat_lo;
    reg        [   QE_W-1:0] slv_z8_qe;
    reg        [  REM_W-1:0] slv_z8_sa;
    reg        [  REM_W-1:0] slv_z8_sb;
    reg                      slv_z9_sat_hi;
    reg                      slv_z9_sat_lo;
    reg        [   QE_W-1:0] slv_z9_qe;
    reg        [  REM_W-1:0] slv_z9_rem;
    reg                      slv_z10_sat_hi;
    reg                      slv_z10_sat_lo;
    reg        [   QE_W-1:0] slv_z10_qe;
    reg                      slv_z10_down;
    reg                      slv_z10_up;
    reg        [  VEL_W-1:0] slv_z11_v;
    reg        [    VEL_W:0] slv_z12_diff;
    reg        [  VEL_W-1:0] slv_z12_v;

    wire       [    N_W-1:0] slv_nd_last;
    wire       [    N_W-1:0] slv_n_negated;
    wire       [    N_W-1:0] slv_z2_mag;
    wire       [2*EST_W-1:0] slv_cs_est_a;
    wire       [2*EST_W-1:0] slv_cs_est_b;
    wire       [2*EST_W-1:0] slv_cs_est;
    // The scaled numerator fits 26 bits unless the early saturation is taken
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [   N_W+19:0] slv_z3_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    // Bits 14:0 of the estimate sum fall below the quotient estimate
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [  EST_W-1:0] slv_est_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    wire       [2*REM_W-1:0] slv_cs_rem_a;
    wire       [2*REM_W-1:0] slv_cs_rem_b;
    wire       [2*REM_W-1:0] slv_cs_rem_c;
    wire       [2*REM_W-1:0] slv_cs_rem_d;
    wire       [2*REM_W-1:0] slv_cs_rem_e;
    wire       [  REM_W-1:0] slv_rem_sum;
    wire       [    REM_W:0] slv_z10_two_d;
    wire       [    REM_W:0] slv_up_diff;
    wire       [     QE_W:0] slv_z11_q;
    wire       [    VEL_W:0] slv_z12_vp;
    wire       [    VEL_W:0] slv_z12_abs;
    wire       [    VEL_W:0] slv_env_limit;

    assign slv_nd_last = slv_nd_n[N_DELAY-1];

    // Negate N with D
    hem_add_cs #(
        .WIDTH(N_W),
        .SPLIT(31)
    ) u_n_negate (
        .a  (~slv_nd_last),
        .b  ({{(N_W - 1) {1'b0}}, 1'b1}),
        .sum(slv_n_negated)
    );

    assign slv_z2_mag = slv_z1_n ^ {N_W{slv_z1_n[N_W-1]}};
    assign slv_z3_wide = (slv_z2_msb >= 6'd19) ? $unsigned(
        $signed({{20{slv_z2_n[N_W-1]}}, slv_z2_n}) >>> (slv_z2_msb - 6'd19)
    ) : ({{20{slv_z2_n[N_W-1]}}, slv_z2_n} << (6'd19 - slv_z2_msb));

    // Estimate floor(nt r / 2^18) + 2^14 from four partial products, modulo 2^39
    hem_csa #(
        .WIDTH(EST_W)
    ) u_cs_est_a (
        .a    ({{(EST_W - 32) {1'b0}}, slv_z4_lh}),
        .b    ({{(EST_W - 26) {slv_z4_hl[25]}}, slv_z4_hl[25:0]}),
        .c    ({slv_z4_hh[20:0], 18'd0}),
        .sum  (slv_cs_est_a[EST_W-1:0]),
        .carry(slv_cs_est_a[2*EST_W-1:EST_W])
    );

    hem_csa #(
        .WIDTH(EST_W)
    ) u_cs_est_b (
        .a    (slv_cs_est_a[EST_W-1:0]),
        .b    (slv_cs_est_a[2*EST_W-1:EST_W]),
        .c    ({{(EST_W - 18) {1'b0}}, slv_z4_ll[35:18]}),
        .sum  (slv_cs_est_b[EST_W-1:0]),
        .carry(slv_cs_est_b[2*EST_W-1:EST_W])
    );

    hem_csa #(
        .WIDTH(EST_W)
    ) u_cs_est (
        .a    (slv_cs_est_b[EST_W-1:0]),
        .b    (slv_cs_est_b[2*EST_W-1:EST_W]),
        .c    ({{(EST_W - 15) {1'b0}}, 15'h4000}),
        .sum  (slv_cs_est[EST_W-1:0]),
        .carry(slv_cs_est[2*EST_W-1:EST_W])
    );

    hem_add_cs #(
        .WIDTH(EST_W),
        .SPLIT(20)
    ) u_est_sum (
        .a  (slv_cs_est[EST_W-1:0]),
        .b  (slv_cs_est[2*EST_W-1:EST_W]),
        .sum(slv_est_sum)
    );

    // Remainder N 2^18 + D (1 - 2 q) modulo 2^60, D in limbs of 18 bits and k split at bit 18
    // Hadamard's bound on three rows of 18-bit cosines keeps |D| below 2^54,
    // so three limbs cover it.
    function [REM_W-1:0] place_low;
        input [36:0] value;
        input integer shift;
        begin
            place_low = {{(REM_W - 37) {1'b0}}, value} << shift;
        end
    endfunction

    function [REM_W-1:0] place_high;
        input [25:0] value;
        input integer shift;
        begin
            place_high = {{(REM_W - 26) {value[25]}}, value} << shift;
        end
    endfunction

    hem_csa #(
        .WIDTH(REM_W)
    ) u_cs_rem_a (
        .a    ({slv_z7_n[REM_W-19:0], 18'd0}),
        .b    (place_low(slv_z7_low[0], 0)),
        .c    (place_low(slv_z7_low[1], 18)),
        .sum  (slv_cs_rem_a[REM_W-1:0]),
        .carry(slv_cs_rem_a[2*REM_W-1:REM_W])
    );

    hem_csa #(
        .WIDTH(REM_W)
    ) u_cs_rem_b (
        .a    (place_low(slv_z7_low[2], 36)),
        .b    (place_high(slv_z7_high[0][25:0], 18)),
        .c    (place_high(slv_z7_high[1][25:0], 36)),
        .sum  (slv_cs_rem_b[REM_W-1:0]),
        .carry(slv_cs_rem_b[2*REM_W-1:REM_W])
    );

    hem_csa #(
        .WIDTH(REM_W)
    ) u_cs_rem_c (
        .a    (slv_cs_rem_a[REM_W-1:0]),
        .b    (slv_cs_rem_a[2*REM_W-1:REM_W]),
        .c    (slv_cs_rem_b[REM_W-1:0]),
        .sum  (slv_cs_rem_c[REM_W-1:0]),
        .carry(slv_cs_rem_c[2*REM_W-1:REM_W])
    );

    hem_csa #(
        .WIDTH(REM_W)
    ) u_cs_rem_d (
        .a    (slv_cs_rem_c[REM_W-1:0]),
        .b    (slv_cs_rem_c[2*REM_W-1:REM_W]),
        .c    (slv_cs_rem_b[2*REM_W-1:REM_W]),
        .sum  (slv_cs_rem_d[REM_W-1:0]),
        .carry(slv_cs_rem_d[2*REM_W-1:REM_W])
    );

    hem_csa #(
        .WIDTH(REM_W)
    ) u_cs_rem_e (
        .a    (slv_cs_rem_d[REM_W-1:0]),
        .b    (slv_cs_rem_d[2*REM_W-1:REM_W]),
        .c    (place_high(slv_z7_high[2][25:0], 54)),
        .sum  (slv_cs_rem_e[REM_W-1:0]),
        .carry(slv_cs_rem_e[2*REM_W-1:REM_W])
    );

    hem_add_cs #(
        .WIDTH(REM_W),
        .SPLIT(30)
    ) u_rem_sum (
        .a  (slv_z8_sa),
        .b  (slv_z8_sb),
        .sum(slv_rem_sum)
    );

    // Compare the remainder with 2 D: x = rem - 2 D - 1, and rem >= 2 D when x >= -1
    assign slv_z10_two_d = {4'd0, slv_z_abs[9], 1'b0};

    hem_add_cs #(
        .WIDTH(REM_W + 1),
        .SPLIT(30)
    ) u_up_diff (
        .a  ({slv_z9_rem[REM_W-1], slv_z9_rem}),
        .b  (~slv_z10_two_d),
        .sum(slv_up_diff)
    );

    assign slv_z11_q = {slv_z10_qe[QE_W-1], slv_z10_qe} + {{QE_W{1'b0}}, slv_z10_up} -
                       {{QE_W{1'b0}}, slv_z10_down};
    assign slv_z12_vp = (slv_z_phase[11] == 2'd0) ? {slv_vp_x[VEL_W-1], slv_vp_x} :
                        (slv_z_phase[11] == 2'd1) ? {slv_vp_y[VEL_W-1], slv_vp_y} :
                                                    {(VEL_W + 1) {1'b0}};
    assign slv_z12_abs = slv_z12_diff[VEL_W] ? ({(VEL_W + 1) {1'b0}} - slv_z12_diff) : slv_z12_diff;
    assign slv_env_limit = {reg_envelope, 1'b0};

    always @(posedge clk) begin
        // Negate N with D
        slv_z1_n <= slv_dh_neg ? slv_n_negated : slv_nd_last;
        slv_z1_msb <= slv_dh_msb;
        slv_z1_recip <= slv_dh_recip;

        // Find the top significant bit of N
        slv_z2_n <= slv_z1_n;
        slv_z2_msb <= slv_z1_msb;
        slv_z2_nmsb <= top_bit({2'd0, slv_z2_mag});
        slv_z2_recip <= slv_z1_recip;

        // Saturate early when |N| exceeds 16 D, else scale N to 26 bits
        slv_z3_n <= slv_z2_n;
        slv_z3_early <= ({1'b0, slv_z2_nmsb} >= {1'b0, slv_z2_msb} + 7'd5);
        slv_z3_nt <= slv_z3_wide[NT_W-1:0];
        slv_z3_recip <= slv_z2_recip;

        // Multiply by the reciprocal in four partial products
        slv_z4_n <= slv_z3_n;
        slv_z4_early <= slv_z3_early;
        slv_z4_ll <= slv_z3_nt[17:0] * slv_z3_recip[17:0];
        slv_z4_lh <= {14'd0, slv_z3_nt[17:0]} * {18'd0, slv_z3_recip[31:18]};
        slv_z4_hl <= $signed(
            {{11{slv_z3_nt[NT_W-1]}}, slv_z3_nt[NT_W-1:18]}
        ) * $signed(
            {1'b0, slv_z3_recip[17:0]}
        );
        slv_z4_hh <= $signed(
            {{7{slv_z3_nt[NT_W-1]}}, slv_z3_nt[NT_W-1:18]}
        ) * $signed(
            {1'b0, slv_z3_recip[31:18]}
        );

        // Quotient estimate, within one of the exact value
        slv_z5_n <= slv_z4_n;
        slv_z5_early <= slv_z4_early;
        slv_z5_qe <= slv_est_sum[QE_W+14:15];

        // Decide saturation, else prepare the remainder factor 1 - 2 q
        slv_z6_n <= slv_z5_n;
        slv_z6_sat_hi <= slv_z5_early ? !slv_z5_n[N_W-1] : ($signed(slv_z5_qe) > 24'sd524288);
        slv_z6_sat_lo <= slv_z5_early ? slv_z5_n[N_W-1] : ($signed(slv_z5_qe) < -24'sd524289);
        slv_z6_qe <= slv_z5_qe;
        slv_z6_k[0] <= 24'd1 - {slv_z5_qe[QE_W-2:0], 1'b0};
        slv_z6_k[1] <= 24'd1 - {slv_z5_qe[QE_W-2:0], 1'b0};
        slv_z6_k[2] <= 24'd1 - {slv_z5_qe[QE_W-2:0], 1'b0};

        // Multiply D by 1 - 2 q, D in three limbs
        slv_z7_n <= slv_z6_n;
        slv_z7_sat_hi <= slv_z6_sat_hi;
        slv_z7_sat_lo <= slv_z6_sat_lo;
        slv_z7_qe <= slv_z6_qe;
        slv_z7_low[0] <= {19'd0, slv_z6_k[0][17:0]} * {19'd0, slv_z_abs[6][17:0]};
        slv_z7_low[1] <= {19'd0, slv_z6_k[1][17:0]} * {19'd0, slv_z_abs[6][35:18]};
        slv_z7_low[2] <= {19'd0, slv_z6_k[2][17:0]} * {19'd0, slv_z_abs[6][53:36]};
        slv_z7_high[0] <= $signed(
            {{14{slv_z6_k[0][QE_W-1]}}, slv_z6_k[0][QE_W-1:18]}
        ) * $signed(
            {2'b0, slv_z_abs[6][17:0]}
        );
        slv_z7_high[1] <= $signed(
            {{14{slv_z6_k[1][QE_W-1]}}, slv_z6_k[1][QE_W-1:18]}
        ) * $signed(
            {2'b0, slv_z_abs[6][35:18]}
        );
        slv_z7_high[2] <= $signed(
            {{14{slv_z6_k[2][QE_W-1]}}, slv_z6_k[2][QE_W-1:18]}
        ) * $signed(
            {2'b0, slv_z_abs[6][53:36]}
        );

        // Reduce the remainder terms to two
        slv_z8_sat_hi <= slv_z7_sat_hi;
        slv_z8_sat_lo <= slv_z7_sat_lo;
        slv_z8_qe <= slv_z7_qe;
        slv_z8_sa <= slv_cs_rem_e[REM_W-1:0];
        slv_z8_sb <= slv_cs_rem_e[2*REM_W-1:REM_W];
        slv_z9_sat_hi <= slv_z8_sat_hi;
        slv_z9_sat_lo <= slv_z8_sat_lo;
        slv_z9_qe <= slv_z8_qe;
        slv_z9_rem <= slv_rem_sum;

        // Correct the estimate by one step
        slv_z10_sat_hi <= slv_z9_sat_hi;
        slv_z10_sat_lo <= slv_z9_sat_lo;
        slv_z10_qe <= slv_z9_qe;
        slv_z10_down <= slv_z9_rem[REM_W-1];
        slv_z10_up <= !slv_up_diff[REM_W] || (&slv_up_diff);

        // Saturate to 20 bits
        if (slv_z10_sat_hi) begin
            slv_z11_v <= VEL_MAX;
        end else if (slv_z10_sat_lo) begin
            slv_z11_v <= VEL_MIN;
        end else if ($signed(slv_z11_q) > 25'sd524287) begin
            slv_z11_v <= VEL_MAX;
        end else if ($signed(slv_z11_q) < -25'sd524288) begin
            slv_z11_v <= VEL_MIN;
        end else begin
            slv_z11_v <= slv_z11_q[VEL_W-1:0];
        end

        // Distance from the prior prediction
        slv_z12_v    <= slv_z11_v;
        slv_z12_diff <= {slv_z11_v[VEL_W-1], slv_z11_v} - slv_z12_vp;
    end

    // Assemble the hypothesis and its envelope tag
    reg  [2*VEL_W-1:0] slv_asm_vel;
    reg                slv_asm_tag;
    wire               slv_z_out;
    wire               slv_comp_out;
    wire [        2:0] slv_out_meta;

    assign slv_z_out = slv_z_valid[ZL] && !slv_clear;
    assign slv_out_meta = slv_z_meta[ZL];
    assign slv_out_eos = slv_out_meta[2];
    assign slv_out_prior = slv_out_meta[1];
    assign slv_out_first = slv_out_meta[0];
    assign slv_comp_out = reg_prior_valid && (slv_z12_abs > slv_env_limit) &&
                          (slv_3d || slv_z_phase[ZL] != 2'd2);
    assign slv_token_done = slv_z_out && (slv_z_phase[ZL] == 2'd2);
    assign slv_push = slv_token_done && (slv_out_eos || slv_out_prior || !slv_z_drop[ZL]);
    assign slv_out_vel = slv_asm_vel;
    assign slv_out_vz = slv_z12_v;
    assign slv_out_tag = !slv_out_prior && !slv_out_eos && (slv_asm_tag || slv_comp_out);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_asm_vel <= {(2 * VEL_W) {1'b0}};
            slv_asm_tag <= 1'b0;
        end else if (slv_z_out) begin
            if (slv_z_phase[ZL] == 2'd0) begin
                slv_asm_vel[VEL_W-1:0] <= slv_z12_v;
                slv_asm_tag            <= slv_comp_out;
            end else if (slv_z_phase[ZL] == 2'd1) begin
                slv_asm_vel[2*VEL_W-1:VEL_W] <= slv_z12_v;
                slv_asm_tag                  <= slv_asm_tag || slv_comp_out;
            end
        end
    end

endmodule
