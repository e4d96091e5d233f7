// Minimal solver

module hem_solver (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         reg_prior_valid,
    input  wire [ 19:0] reg_prior_speed,
    input  wire [ 19:0] reg_prior_yaw,
    input  wire [ 95:0] reg_mount_x,
    input  wire [ 95:0] reg_mount_y,
    input  wire [ 19:0] reg_envelope,
    input  wire         reg_unfold_en,
    input  wire [  1:0] reg_alias_k,
    input  wire [ 15:0] reg_alias_step,
    input  wire [ 95:0] reg_vunamb,
    input  wire [ 15:0] reg_cond_thr,
    input  wire [167:0] frm_wrap_recip,
    input  wire         hyp_fit_start,
    input  wire         hyp_fit_stop,
    input  wire [  2:0] hyp_fit_sensor,
    input  wire         hyp_fit_3d,
    input  wire         smp_set_valid,
    input  wire         smp_set_eos,
    // Only the parity of the ordinal selects the unfolding case
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 10:0] smp_set_ordinal,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [161:0] smp_set_u,
    input  wire [ 47:0] smp_set_doppler,
    output wire         slv_set_ready,
    output wire         slv_hyp_valid,
    output wire [ 59:0] slv_hyp_vel,
    output wire         slv_hyp_tag,
    output wire         slv_hyp_set_first,
    output wire         slv_hyp_eos,
    input  wire         hyp_hyp_ready,
    output wire [ 59:0] slv_prior_vel
);

  `include "hem_params.vh"
  `include "hem_formats.vh"

  localparam integer COS_W = HEM_COS_W;
  localparam integer VEL_W = HEM_VEL_W;
  localparam integer U_W = HEM_U3_W;
  localparam integer D_W = HEM_DOPPLER_W;
  localparam integer B_W = 24;
  localparam integer C_W = 2 * COS_W + 1;
  localparam integer NP_W = B_W + 19;
  localparam integer N_W = 62;
  localparam integer DET_W = 56;
  localparam integer REM_W = 60;
  localparam integer QE_W = 24;
  localparam integer NT_W = 26;
  localparam integer PERIOD_W = 21;
  localparam integer TAG_W = 1 + 1 + 1 + 1 + 2 + D_W + U_W;
  localparam integer N_DELAY = 15;
  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_LEVEL_W = 4;
  localparam integer OUT_W = 1 + 1 + 1 + 1 + HEM_VEL3_W;
  localparam [3:0] PRIOR_WAIT_LAST = 4'd7;
  localparam signed [VEL_W:0] VEL_MAX = 21'sd524287;
  localparam signed [VEL_W:0] VEL_MIN = -21'sd524288;

  // Fit control and per-sensor constants
  reg                               slv_active;
  reg                               slv_gen;
  reg                               slv_3d;
  reg        [        PERIOD_W-1:0] slv_period;
  reg        [HEM_WRAP_RECIP_W-1:0] slv_wrap_recip;
  reg signed [                15:0] slv_mount_x;
  reg signed [                15:0] slv_mount_y;
  reg        [                 3:0] slv_wait;
  reg                               slv_vp_ready;
  wire                              slv_clear;

  assign slv_clear = hyp_fit_start || hyp_fit_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_active     <= 1'b0;
      slv_gen        <= 1'b0;
      slv_3d         <= 1'b0;
      slv_period     <= {PERIOD_W{1'b0}};
      slv_wrap_recip <= {HEM_WRAP_RECIP_W{1'b0}};
      slv_mount_x    <= 16'sd0;
      slv_mount_y    <= 16'sd0;
      slv_wait       <= 4'd0;
      slv_vp_ready   <= 1'b0;
    end else if (hyp_fit_stop) begin
      slv_active   <= 1'b0;
      slv_vp_ready <= 1'b0;
    end else if (hyp_fit_start) begin
      slv_active     <= 1'b1;
      slv_gen        <= ~slv_gen;
      slv_3d         <= hyp_fit_3d;
      slv_period     <= {2'b00, reg_vunamb[hyp_fit_sensor*HEM_VU_W+:HEM_VU_W], 3'b000};
      slv_wrap_recip <= frm_wrap_recip[hyp_fit_sensor*HEM_WRAP_RECIP_W+:HEM_WRAP_RECIP_W];
      slv_mount_x    <= reg_mount_x[hyp_fit_sensor*16+:16];
      slv_mount_y    <= reg_mount_y[hyp_fit_sensor*16+:16];
      slv_wait       <= 4'd0;
      slv_vp_ready   <= 1'b0;
    end else if (slv_active && !slv_vp_ready) begin
      slv_wait     <= slv_wait + 1'b1;
      slv_vp_ready <= (slv_wait == PRIOR_WAIT_LAST);
    end
  end

  // Prior velocity: yaw times lever arm times DEG2RAD
  reg signed [35:0] slv_wx_p1;
  reg signed [35:0] slv_wy_p1;
  reg signed [35:0] slv_wx_high_p2;
  reg signed [35:0] slv_wy_high_p2;
  // Bits 17:0 of the low halves cannot reach the rounding point
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [36:0] slv_wx_low_p2;
  reg signed [36:0] slv_wy_low_p2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [35:0] slv_wx_sum_p3;
  reg signed [35:0] slv_wy_sum_p3;
  reg signed [22:0] slv_rx_p4;
  reg signed [22:0] slv_ry_p4;
  reg signed [VEL_W-1:0] slv_vp_x;
  reg signed [VEL_W-1:0] slv_vp_y;
  wire signed [17:0] slv_deg2rad;
  wire signed [23:0] slv_vpx_full;
  // The top rounding bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [35:0] slv_rx_round;
  wire signed [35:0] slv_ry_round;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slv_rx_round = slv_wx_sum_p3 + 36'sd4096;
  assign slv_ry_round = slv_wy_sum_p3 + 36'sd4096;
  assign slv_deg2rad = HEM_DEG2RAD_Q22[17:0];
  assign slv_vpx_full = {{3{reg_prior_speed[VEL_W-1]}}, reg_prior_speed, 1'b0} -
                          {slv_ry_p4[22], slv_ry_p4};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_wx_p1      <= 36'sd0;
      slv_wy_p1      <= 36'sd0;
      slv_wx_high_p2 <= 36'sd0;
      slv_wx_low_p2  <= 37'sd0;
      slv_wy_high_p2 <= 36'sd0;
      slv_wy_low_p2  <= 37'sd0;
      slv_wx_sum_p3  <= 36'sd0;
      slv_wy_sum_p3  <= 36'sd0;
      slv_rx_p4      <= 23'sd0;
      slv_ry_p4      <= 23'sd0;
      slv_vp_x       <= {VEL_W{1'b0}};
      slv_vp_y       <= {VEL_W{1'b0}};
    end else begin
      // Multiply yaw by the lever arm
      slv_wx_p1 <= $signed(reg_prior_yaw) * slv_mount_x;
      slv_wy_p1 <= $signed(reg_prior_yaw) * slv_mount_y;

      // Multiply by DEG2RAD in two halves
      slv_wx_high_p2 <= $signed(slv_wx_p1[35:18]) * slv_deg2rad;
      slv_wx_low_p2 <= $signed({1'b0, slv_wx_p1[17:0]}) * slv_deg2rad;
      slv_wy_high_p2 <= $signed(slv_wy_p1[35:18]) * slv_deg2rad;
      slv_wy_low_p2 <= $signed({1'b0, slv_wy_p1[17:0]}) * slv_deg2rad;

      // Bits 52:18 of the product
      slv_wx_sum_p3 <= slv_wx_high_p2 + {{17{slv_wx_low_p2[36]}}, slv_wx_low_p2[36:18]};
      slv_wy_sum_p3 <= slv_wy_high_p2 + {{17{slv_wy_low_p2[36]}}, slv_wy_low_p2[36:18]};

      // Round at bit 31 of the full product
      slv_rx_p4 <= slv_rx_round[35:13];
      slv_ry_p4 <= slv_ry_round[35:13];

      // Saturate the components
      slv_vp_x <= sat_vel({{8{slv_vpx_full[23]}}, slv_vpx_full});
      slv_vp_y <= sat_vel({{9{slv_rx_p4[22]}}, slv_rx_p4});
    end
  end

  assign slv_prior_vel = {{VEL_W{1'b0}}, slv_vp_y, slv_vp_x};

  function [VEL_W-1:0] sat_vel;
    input signed [31:0] value;
    begin
      if (value > 32'sd524287) sat_vel = 20'h7FFFF;
      else if (value < -32'sd524288) sat_vel = 20'h80000;
      else sat_vel = value[VEL_W-1:0];
    end
  endfunction

  // Front: prior token, held set and its hypotheses
  reg                           slv_prior_pending;
  reg                           slv_set_held;
  reg                           slv_set_eos;
  reg                           slv_set_trials;
  reg         [      U_W*3-1:0] slv_set_u;
  reg         [      D_W*3-1:0] slv_set_d;
  reg signed  [            2:0] slv_trial;
  reg         [            1:0] slv_op;
  reg signed  [      VEL_W-1:0] slv_ref_x;
  reg signed  [      VEL_W-1:0] slv_ref_y;
  reg         [OUT_LEVEL_W+1:0] slv_inflight;
  wire        [  OUT_LEVEL_W:0] slv_out_level;
  wire                          slv_token_done;
  wire                          slv_credit_ok;
  wire                          slv_issue;
  wire                          slv_hyp_last;
  wire                          slv_set_done;
  wire                          slv_set_take;
  wire                          slv_trial_mode;
  wire signed [            2:0] slv_alias_k;
  wire signed [            2:0] slv_trial_next;
  wire signed [      VEL_W-1:0] slv_trial_vx;

  assign slv_alias_k = $signed({1'b0, reg_alias_k});
  assign slv_credit_ok = (slv_inflight + {1'b0, slv_out_level}) < OUT_DEPTH[OUT_LEVEL_W+1:0];
  assign slv_issue = slv_active && (slv_prior_pending ? slv_vp_ready : slv_set_held) &&
                       (slv_op != 2'd0 || slv_credit_ok);
  assign slv_hyp_last = slv_prior_pending || slv_set_eos || !slv_set_trials ||
                          (slv_trial == slv_alias_k);
  assign slv_set_done = slv_issue && !slv_prior_pending && (slv_op == 2'd2) && slv_hyp_last;
  assign slv_set_ready = slv_active && slv_vp_ready && !slv_prior_pending &&
                           (!slv_set_held || slv_set_done);
  assign slv_set_take = smp_set_valid && slv_set_ready;
  assign slv_trial_mode = reg_unfold_en && !(reg_prior_valid && !smp_set_ordinal[0]);
  assign slv_trial_next = slv_set_take ? -slv_alias_k : slv_trial + 1'b1;
  assign slv_trial_vx = trial_vel(slv_trial_next, reg_alias_step);

  // Trial speed sat(4 t ALIAS_STEP, 20)
  function [VEL_W-1:0] trial_vel;
    input signed [2:0] trial;
    input [15:0] step;
    reg signed [21:0] scaled;
    begin
      scaled = $signed({4'd0, step, 2'b00}) * trial;
      trial_vel = sat_vel({{10{scaled[21]}}, scaled});
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_prior_pending <= 1'b0;
      slv_set_held      <= 1'b0;
      slv_set_eos       <= 1'b0;
      slv_set_trials    <= 1'b0;
      slv_set_u         <= {(U_W * 3) {1'b0}};
      slv_set_d         <= {(D_W * 3) {1'b0}};
      slv_trial         <= 3'sd0;
      slv_op            <= 2'd0;
      slv_ref_x         <= {VEL_W{1'b0}};
      slv_ref_y         <= {VEL_W{1'b0}};
    end else if (slv_clear) begin
      slv_prior_pending <= hyp_fit_start && reg_prior_valid;
      slv_set_held      <= 1'b0;
      slv_op            <= 2'd0;
    end else begin
      // Step through the three samples of a hypothesis
      if (slv_issue) begin
        slv_op <= (slv_op == 2'd2) ? 2'd0 : slv_op + 1'b1;
      end
      if (slv_issue && slv_prior_pending && slv_op == 2'd2) begin
        slv_prior_pending <= 1'b0;
      end

      // Take a set, or move to the next trial
      if (slv_set_take) begin
        slv_set_held   <= 1'b1;
        slv_set_eos    <= smp_set_eos;
        slv_set_trials <= slv_trial_mode;
        slv_set_u      <= smp_set_u;
        slv_set_d      <= smp_set_doppler;
        slv_trial      <= slv_trial_next;
        slv_ref_x      <= slv_trial_mode ? slv_trial_vx : reg_unfold_en ? slv_vp_x : {VEL_W{1'b0}};
        slv_ref_y      <= slv_trial_mode ? {VEL_W{1'b0}} : reg_unfold_en ? slv_vp_y : {VEL_W{1'b0}};
      end else if (slv_set_done) begin
        slv_set_held <= 1'b0;
      end else if (slv_issue && slv_op == 2'd2 && !slv_prior_pending) begin
        slv_trial <= slv_trial_next;
        slv_ref_x <= slv_trial_vx;
      end
    end
  end

  // Count hypotheses between the front and the output queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_inflight <= {(OUT_LEVEL_W + 2) {1'b0}};
    end else if (slv_clear) begin
      slv_inflight <= {(OUT_LEVEL_W + 2) {1'b0}};
    end else begin
      slv_inflight <= slv_inflight + {{(OUT_LEVEL_W + 1) {1'b0}}, slv_issue && slv_op == 2'd0} -
                            {{(OUT_LEVEL_W + 1) {1'b0}}, slv_token_done};
    end
  end

  // Register one sample operation for the residual lane
  reg              slv_opr_valid;
  reg  [TAG_W-1:0] slv_opr_tag;
  reg  [COS_W-1:0] slv_opr_ux;
  reg  [COS_W-1:0] slv_opr_uy;
  reg  [COS_W-1:0] slv_opr_uz;
  reg  [  D_W-1:0] slv_opr_d;
  reg  [VEL_W-1:0] slv_opr_vx;
  reg  [VEL_W-1:0] slv_opr_vy;
  reg              slv_opr_unfold;
  wire [  U_W-1:0] slv_sample_u;
  wire [  D_W-1:0] slv_sample_d;
  wire             slv_pad;
  wire [  U_W-1:0] slv_op_u;
  wire [  D_W-1:0] slv_op_d;
  wire             slv_first;

  assign slv_sample_u = slv_set_u[slv_op*U_W+:U_W];
  assign slv_sample_d = slv_set_d[slv_op*D_W+:D_W];
  assign slv_pad = !slv_3d && (slv_op == 2'd2);
  assign slv_op_u = slv_pad ? {{(COS_W - 1) {1'b0}}, 1'b1, {(2 * COS_W) {1'b0}}} :
                      slv_3d ? slv_sample_u : {{COS_W{1'b0}}, slv_sample_u[2*COS_W-1:0]};
  assign slv_op_d = slv_pad ? {D_W{1'b0}} : slv_sample_d;
  assign slv_first = slv_prior_pending || !slv_set_trials || (slv_trial == -slv_alias_k);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_opr_valid  <= 1'b0;
      slv_opr_tag    <= {TAG_W{1'b0}};
      slv_opr_ux     <= {COS_W{1'b0}};
      slv_opr_uy     <= {COS_W{1'b0}};
      slv_opr_uz     <= {COS_W{1'b0}};
      slv_opr_d      <= {D_W{1'b0}};
      slv_opr_vx     <= {VEL_W{1'b0}};
      slv_opr_vy     <= {VEL_W{1'b0}};
      slv_opr_unfold <= 1'b0;
    end else begin
      slv_opr_valid <= slv_issue && !slv_clear;
      slv_opr_tag <= {
        slv_gen,
        slv_set_eos && !slv_prior_pending,
        slv_prior_pending,
        slv_first,
        slv_op,
        slv_op_d,
        slv_op_u
      };
      slv_opr_ux <= slv_op_u[ENT_UX_MSB:ENT_UX_LSB];
      slv_opr_uy <= slv_op_u[ENT_UY_MSB:ENT_UY_LSB];
      slv_opr_uz <= slv_op_u[ENT_UZ_MSB:ENT_UZ_LSB];
      slv_opr_d <= slv_op_d;
      slv_opr_vx <= slv_ref_x;
      slv_opr_vy <= slv_ref_y;
      slv_opr_unfold <= reg_unfold_en && !slv_prior_pending && !slv_set_eos && !slv_pad;
    end
  end

  // Residual and wrap against the reference
  wire                 slv_res_valid;
  wire [    TAG_W-1:0] slv_res_tag;
  // The solver needs only the unfolding index of the lane
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HEM_RES_W-1:0] slv_res_residual;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         11:0] slv_res_unfold;
  // Every index is used for the solve, in range or not
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 slv_res_in_range;
  /* verilator lint_on UNUSEDSIGNAL */

  hem_residual #(
      .TAG_W(TAG_W)
  ) u_residual (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (slv_opr_valid),
      .in_tag      (slv_opr_tag),
      .in_ux       (slv_opr_ux),
      .in_uy       (slv_opr_uy),
      .in_uz       (slv_opr_uz),
      .in_doppler  (slv_opr_d),
      .in_vx       (slv_opr_vx),
      .in_vy       (slv_opr_vy),
      .in_vz       ({VEL_W{1'b0}}),
      .in_unfold   (slv_opr_unfold),
      .in_period   (slv_period),
      .in_recip    (slv_wrap_recip),
      .out_valid   (slv_res_valid),
      .out_tag     (slv_res_tag),
      .out_residual(slv_res_residual),
      .out_unfold  (slv_res_unfold),
      .out_in_range(slv_res_in_range)
  );

  // Unfolded right-hand side b = -(4 d + k P)
  reg                     slv_r1_valid;
  reg         [TAG_W-2:0] slv_r1_tag;
  // k P fits in the right-hand side width for every legal period
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [     33:0] slv_r1_kp;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                     slv_r2_valid;
  // The Doppler is spent once b is formed
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [TAG_W-2:0] slv_r2_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [  B_W-1:0] slv_r2_b;
  wire signed [  D_W-1:0] slv_r1_d;
  wire                    slv_res_current;

  assign slv_res_current = slv_res_valid && slv_active && (slv_res_tag[TAG_W-1] == slv_gen);
  assign slv_r1_d = slv_r1_tag[U_W+:D_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_r1_valid <= 1'b0;
      slv_r1_tag   <= {(TAG_W - 1) {1'b0}};
      slv_r1_kp    <= 34'sd0;
      slv_r2_valid <= 1'b0;
      slv_r2_tag   <= {(TAG_W - 1) {1'b0}};
      slv_r2_b     <= {B_W{1'b0}};
    end else begin
      slv_r1_valid <= slv_res_current && !slv_clear;
      slv_r1_tag <= slv_res_tag[TAG_W-2:0];
      slv_r1_kp <= $signed(slv_res_unfold) * $signed({1'b0, slv_period});
      slv_r2_valid <= slv_r1_valid && !slv_clear;
      slv_r2_tag <= slv_r1_tag;
      slv_r2_b <= -({{(B_W - D_W - 2) {slv_r1_d[D_W-1]}}, slv_r1_d, 2'b00}) - slv_r1_kp[B_W-1:0];
    end
  end

  // Collect the three rows of a hypothesis
  localparam integer TAG_OP_LSB = U_W + D_W;
  reg        [  U_W-1:0] slv_row_u0;
  reg        [  U_W-1:0] slv_row_u1;
  reg signed [  B_W-1:0] slv_row_b0;
  reg signed [  B_W-1:0] slv_row_b1;
  reg                    slv_q0_valid;
  reg        [      1:0] slv_q0_phase;
  reg        [      2:0] slv_q0_meta;
  reg        [3*U_W-1:0] slv_q0_u;
  reg        [3*B_W-1:0] slv_q0_b;
  wire       [      1:0] slv_r2_op;

  assign slv_r2_op = slv_r2_tag[TAG_OP_LSB+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_row_u0   <= {U_W{1'b0}};
      slv_row_u1   <= {U_W{1'b0}};
      slv_row_b0   <= {B_W{1'b0}};
      slv_row_b1   <= {B_W{1'b0}};
      slv_q0_valid <= 1'b0;
      slv_q0_phase <= 2'd0;
      slv_q0_meta  <= 3'd0;
      slv_q0_u     <= {(3 * U_W) {1'b0}};
      slv_q0_b     <= {(3 * B_W) {1'b0}};
    end else begin
      if (slv_r2_valid && slv_r2_op == 2'd0) begin
        slv_row_u0 <= slv_r2_tag[U_W-1:0];
        slv_row_b0 <= slv_r2_b;
      end
      if (slv_r2_valid && slv_r2_op == 2'd1) begin
        slv_row_u1 <= slv_r2_tag[U_W-1:0];
        slv_row_b1 <= slv_r2_b;
      end
      if (slv_clear) begin
        slv_q0_valid <= 1'b0;
        slv_q0_phase <= 2'd0;
      end else if (slv_r2_valid && slv_r2_op == 2'd2) begin
        slv_q0_valid <= 1'b1;
        slv_q0_phase <= 2'd0;
        slv_q0_meta  <= slv_r2_tag[TAG_W-2:TAG_W-4];
        slv_q0_u     <= {slv_r2_tag[U_W-1:0], slv_row_u1, slv_row_u0};
        slv_q0_b     <= {slv_r2_b, slv_row_b1, slv_row_b0};
      end else if (slv_q0_valid) begin
        slv_q0_valid <= (slv_q0_phase != 2'd2);
        slv_q0_phase <= slv_q0_phase + 1'b1;
      end
    end
  end

  // Matrix entry u[row][column]
  function [COS_W-1:0] entry;
    input [3*U_W-1:0] rows;
    input integer row;
    input [1:0] column;
    begin
      entry = rows[row*U_W+column*COS_W+:COS_W];
    end
  endfunction

  function [1:0] next_column;
    input [1:0] column;
    input [1:0] step;
    reg [2:0] sum;
    begin
      sum = {1'b0, column} + {1'b0, step};
      next_column = (sum >= 3'd3) ? sum[1:0] + 2'd1 : sum[1:0];
    end
  endfunction

  // Column c of the cofactor matrix, one column per cycle
  wire [1:0] slv_col_a;
  wire [1:0] slv_col_b;

  assign slv_col_a = next_column(slv_q0_phase, 2'd1);
  assign slv_col_b = next_column(slv_q0_phase, 2'd2);

  reg                      slv_q1_valid;
  reg        [        1:0] slv_q1_phase;
  reg        [        2:0] slv_q1_meta;
  reg        [  3*B_W-1:0] slv_q1_b;
  reg signed [  COS_W-1:0] slv_q1_u0c;
  reg signed [2*COS_W-1:0] slv_q1_pa0;
  reg signed [2*COS_W-1:0] slv_q1_pb0;
  reg signed [2*COS_W-1:0] slv_q1_pa1;
  reg signed [2*COS_W-1:0] slv_q1_pb1;
  reg signed [2*COS_W-1:0] slv_q1_pa2;
  reg signed [2*COS_W-1:0] slv_q1_pb2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_q1_valid <= 1'b0;
      slv_q1_phase <= 2'd0;
      slv_q1_meta  <= 3'd0;
      slv_q1_b     <= {(3 * B_W) {1'b0}};
      slv_q1_u0c   <= {COS_W{1'b0}};
      slv_q1_pa0   <= {(2 * COS_W) {1'b0}};
      slv_q1_pb0   <= {(2 * COS_W) {1'b0}};
      slv_q1_pa1   <= {(2 * COS_W) {1'b0}};
      slv_q1_pb1   <= {(2 * COS_W) {1'b0}};
      slv_q1_pa2   <= {(2 * COS_W) {1'b0}};
      slv_q1_pb2   <= {(2 * COS_W) {1'b0}};
    end else begin
      slv_q1_valid <= slv_q0_valid && !slv_clear;
      slv_q1_phase <= slv_q0_phase;
      slv_q1_meta <= slv_q0_meta;
      slv_q1_b <= slv_q0_b;
      slv_q1_u0c <= entry(slv_q0_u, 0, slv_q0_phase);
      slv_q1_pa0 <= $signed(entry(slv_q0_u, 1, slv_col_a)) * $signed(entry(slv_q0_u, 2, slv_col_b));
      slv_q1_pb0 <= $signed(entry(slv_q0_u, 1, slv_col_b)) * $signed(entry(slv_q0_u, 2, slv_col_a));
      slv_q1_pa1 <= $signed(entry(slv_q0_u, 2, slv_col_a)) * $signed(entry(slv_q0_u, 0, slv_col_b));
      slv_q1_pb1 <= $signed(entry(slv_q0_u, 2, slv_col_b)) * $signed(entry(slv_q0_u, 0, slv_col_a));
      slv_q1_pa2 <= $signed(entry(slv_q0_u, 0, slv_col_a)) * $signed(entry(slv_q0_u, 1, slv_col_b));
      slv_q1_pb2 <= $signed(entry(slv_q0_u, 0, slv_col_b)) * $signed(entry(slv_q0_u, 1, slv_col_a));
    end
  end

  // Cofactors C[j][c]
  reg                    slv_q2_valid;
  reg        [      1:0] slv_q2_phase;
  reg        [      2:0] slv_q2_meta;
  reg        [3*B_W-1:0] slv_q2_b;
  reg signed [COS_W-1:0] slv_q2_u0c;
  reg signed [  C_W-1:0] slv_q2_c0;
  reg signed [  C_W-1:0] slv_q2_c1;
  reg signed [  C_W-1:0] slv_q2_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_q2_valid <= 1'b0;
      slv_q2_phase <= 2'd0;
      slv_q2_meta  <= 3'd0;
      slv_q2_b     <= {(3 * B_W) {1'b0}};
      slv_q2_u0c   <= {COS_W{1'b0}};
      slv_q2_c0    <= {C_W{1'b0}};
      slv_q2_c1    <= {C_W{1'b0}};
      slv_q2_c2    <= {C_W{1'b0}};
    end else begin
      slv_q2_valid <= slv_q1_valid && !slv_clear;
      slv_q2_phase <= slv_q1_phase;
      slv_q2_meta  <= slv_q1_meta;
      slv_q2_b     <= slv_q1_b;
      slv_q2_u0c   <= slv_q1_u0c;
      slv_q2_c0    <= {slv_q1_pa0[2*COS_W-1], slv_q1_pa0} - {slv_q1_pb0[2*COS_W-1], slv_q1_pb0};
      slv_q2_c1    <= {slv_q1_pa1[2*COS_W-1], slv_q1_pa1} - {slv_q1_pb1[2*COS_W-1], slv_q1_pb1};
      slv_q2_c2    <= {slv_q1_pa2[2*COS_W-1], slv_q1_pa2} - {slv_q1_pb2[2*COS_W-1], slv_q1_pb2};
    end
  end

  // Products b[j] C[j][c] and u[0][c] C[0][c], split at bit 18 of C
  reg                    slv_q3_valid;
  reg         [     1:0] slv_q3_phase;
  reg         [     2:0] slv_q3_meta;
  reg signed  [NP_W-1:0] slv_q3_nh0;
  reg signed  [NP_W-1:0] slv_q3_nl0;
  reg signed  [NP_W-1:0] slv_q3_nh1;
  reg signed  [NP_W-1:0] slv_q3_nl1;
  reg signed  [NP_W-1:0] slv_q3_nh2;
  reg signed  [NP_W-1:0] slv_q3_nl2;
  reg signed  [    36:0] slv_q3_dh;
  reg signed  [    36:0] slv_q3_dl;
  wire signed [ B_W-1:0] slv_q2_b0;
  wire signed [ B_W-1:0] slv_q2_b1;
  wire signed [ B_W-1:0] slv_q2_b2;

  assign slv_q2_b0 = slv_q2_b[0*B_W+:B_W];
  assign slv_q2_b1 = slv_q2_b[1*B_W+:B_W];
  assign slv_q2_b2 = slv_q2_b[2*B_W+:B_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_q3_valid <= 1'b0;
      slv_q3_phase <= 2'd0;
      slv_q3_meta  <= 3'd0;
      slv_q3_nh0   <= {NP_W{1'b0}};
      slv_q3_nl0   <= {NP_W{1'b0}};
      slv_q3_nh1   <= {NP_W{1'b0}};
      slv_q3_nl1   <= {NP_W{1'b0}};
      slv_q3_nh2   <= {NP_W{1'b0}};
      slv_q3_nl2   <= {NP_W{1'b0}};
      slv_q3_dh    <= 37'sd0;
      slv_q3_dl    <= 37'sd0;
    end else begin
      slv_q3_valid <= slv_q2_valid && !slv_clear;
      slv_q3_phase <= slv_q2_phase;
      slv_q3_meta  <= slv_q2_meta;
      slv_q3_nh0   <= slv_q2_b0 * $signed(slv_q2_c0[C_W-1:18]);
      slv_q3_nl0   <= slv_q2_b0 * $signed({1'b0, slv_q2_c0[17:0]});
      slv_q3_nh1   <= slv_q2_b1 * $signed(slv_q2_c1[C_W-1:18]);
      slv_q3_nl1   <= slv_q2_b1 * $signed({1'b0, slv_q2_c1[17:0]});
      slv_q3_nh2   <= slv_q2_b2 * $signed(slv_q2_c2[C_W-1:18]);
      slv_q3_nl2   <= slv_q2_b2 * $signed({1'b0, slv_q2_c2[17:0]});
      slv_q3_dh    <= slv_q2_u0c * $signed(slv_q2_c0[C_W-1:18]);
      slv_q3_dl    <= slv_q2_u0c * $signed({1'b0, slv_q2_c0[17:0]});
    end
  end

  // Join the halves of each product
  reg                    slv_q4_valid;
  reg        [      1:0] slv_q4_phase;
  reg        [      2:0] slv_q4_meta;
  reg signed [  N_W-1:0] slv_q4_t0;
  reg signed [  N_W-1:0] slv_q4_t1;
  reg signed [  N_W-1:0] slv_q4_t2;
  reg signed [DET_W-1:0] slv_q4_td;

  function [N_W-1:0] join_n;
    input signed [NP_W-1:0] high;
    input signed [NP_W-1:0] low;
    reg signed [NP_W:0] upper;
    begin
      upper  = {high[NP_W-1], high} + {{19{low[NP_W-1]}}, low[NP_W-1:18]};
      join_n = {upper[N_W-19:0], low[17:0]};
    end
  endfunction

  function [DET_W-1:0] join_d;
    input signed [36:0] high;
    input signed [36:0] low;
    reg signed [37:0] upper;
    begin
      upper  = {high[36], high} + {{19{low[36]}}, low[36:18]};
      join_d = {upper[DET_W-19:0], low[17:0]};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_q4_valid <= 1'b0;
      slv_q4_phase <= 2'd0;
      slv_q4_meta  <= 3'd0;
      slv_q4_t0    <= {N_W{1'b0}};
      slv_q4_t1    <= {N_W{1'b0}};
      slv_q4_t2    <= {N_W{1'b0}};
      slv_q4_td    <= {DET_W{1'b0}};
    end else begin
      slv_q4_valid <= slv_q3_valid && !slv_clear;
      slv_q4_phase <= slv_q3_phase;
      slv_q4_meta  <= slv_q3_meta;
      slv_q4_t0    <= join_n(slv_q3_nh0, slv_q3_nl0);
      slv_q4_t1    <= join_n(slv_q3_nh1, slv_q3_nl1);
      slv_q4_t2    <= join_n(slv_q3_nh2, slv_q3_nl2);
      slv_q4_td    <= join_d(slv_q3_dh, slv_q3_dl);
    end
  end

  // Sum the numerator terms and accumulate D over the columns
  reg                    slv_q5_valid;
  reg        [      1:0] slv_q5_phase;
  reg        [      2:0] slv_q5_meta;
  reg signed [  N_W-1:0] slv_q5_s01;
  reg signed [  N_W-1:0] slv_q5_t2;
  reg signed [DET_W-1:0] slv_q5_det;
  reg                    slv_q6_valid;
  reg        [      1:0] slv_q6_phase;
  reg        [      2:0] slv_q6_meta;
  reg signed [  N_W-1:0] slv_q6_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_q5_valid <= 1'b0;
      slv_q5_phase <= 2'd0;
      slv_q5_meta  <= 3'd0;
      slv_q5_s01   <= {N_W{1'b0}};
      slv_q5_t2    <= {N_W{1'b0}};
      slv_q5_det   <= {DET_W{1'b0}};
      slv_q6_valid <= 1'b0;
      slv_q6_phase <= 2'd0;
      slv_q6_meta  <= 3'd0;
      slv_q6_n     <= {N_W{1'b0}};
    end else begin
      slv_q5_valid <= slv_q4_valid && !slv_clear;
      slv_q5_phase <= slv_q4_phase;
      slv_q5_meta  <= slv_q4_meta;
      slv_q5_s01   <= slv_q4_t0 + slv_q4_t1;
      slv_q5_t2    <= slv_q4_t2;
      if (slv_q4_valid) begin
        slv_q5_det <= (slv_q4_phase == 2'd0) ? slv_q4_td : slv_q5_det + slv_q4_td;
      end
      slv_q6_valid <= slv_q5_valid && !slv_clear;
      slv_q6_phase <= slv_q5_phase;
      slv_q6_meta  <= slv_q5_meta;
      slv_q6_n     <= slv_q5_s01 + slv_q5_t2;
    end
  end

  // Determinant: sign, magnitude, conditioning and normalization
  reg               slv_da_valid;
  reg               slv_da_neg;
  reg  [ DET_W-1:0] slv_da_abs;
  reg               slv_db_valid;
  reg               slv_db_neg;
  reg               slv_db_drop;
  reg  [       5:0] slv_db_msb;
  reg  [ DET_W-1:0] slv_db_abs;
  reg               slv_dc_valid;
  reg               slv_dc_neg;
  reg               slv_dc_drop;
  reg  [       5:0] slv_dc_msb;
  reg  [ DET_W-1:0] slv_dc_abs;
  reg  [      31:0] slv_dc_mant;
  wire [ DET_W-1:0] slv_cond_limit;
  // Only the 32 mantissa bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DET_W+30:0] slv_db_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slv_cond_limit = slv_3d ? {5'd0, reg_cond_thr, 35'd0} : {22'd0, reg_cond_thr, 18'd0};
  assign slv_db_shifted = {slv_db_abs, 31'd0} >> slv_db_msb;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_da_valid <= 1'b0;
      slv_da_neg   <= 1'b0;
      slv_da_abs   <= {DET_W{1'b0}};
      slv_db_valid <= 1'b0;
      slv_db_neg   <= 1'b0;
      slv_db_drop  <= 1'b0;
      slv_db_msb   <= 6'd0;
      slv_db_abs   <= {DET_W{1'b0}};
      slv_dc_valid <= 1'b0;
      slv_dc_neg   <= 1'b0;
      slv_dc_drop  <= 1'b0;
      slv_dc_msb   <= 6'd0;
      slv_dc_abs   <= {DET_W{1'b0}};
      slv_dc_mant  <= 32'd0;
    end else begin
      // Take D once all three columns are in
      slv_da_valid <= slv_q5_valid && (slv_q5_phase == 2'd2) && !slv_clear;
      if (slv_q5_valid && slv_q5_phase == 2'd2) begin
        slv_da_neg <= slv_q5_det[DET_W-1];
        slv_da_abs <= slv_q5_det[DET_W-1] ? -slv_q5_det : slv_q5_det;
      end

      // Drop ill-conditioned and singular sets
      slv_db_valid <= slv_da_valid && !slv_clear;
      slv_db_neg   <= slv_da_neg;
      slv_db_drop  <= (slv_da_abs < slv_cond_limit) || (slv_da_abs == {DET_W{1'b0}});
      slv_db_msb   <= top_bit({8'd0, slv_da_abs});
      slv_db_abs   <= slv_da_abs;

      // Mantissa of D in [1, 2) with 31 fraction bits
      slv_dc_valid <= slv_db_valid && !slv_clear;
      slv_dc_neg   <= slv_db_neg;
      slv_dc_drop  <= slv_db_drop;
      slv_dc_msb   <= slv_db_msb;
      slv_dc_abs   <= slv_db_abs;
      slv_dc_mant  <= slv_db_shifted[31:0];
    end
  end

  // Reciprocal of the mantissa
  localparam integer DINFO_W = 1 + 1 + 6 + DET_W;
  wire               slv_rcp_valid;
  wire [DINFO_W-1:0] slv_rcp_tag;
  wire [       31:0] slv_rcp_recip;

  hem_recip #(
      .TAG_W(DINFO_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slv_dc_valid),
      .in_tag   ({slv_dc_neg, slv_dc_drop, slv_dc_msb, slv_dc_abs}),
      .in_mant  (slv_dc_mant),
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_dh_neg   <= 1'b0;
      slv_dh_drop  <= 1'b0;
      slv_dh_msb   <= 6'd0;
      slv_dh_abs   <= {DET_W{1'b0}};
      slv_dh_recip <= 32'd0;
    end else if (slv_rcp_valid) begin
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
        slv_nd_n[stage]     <= {N_W{1'b0}};
      end
    end else begin
      slv_nd_valid[0] <= slv_q6_valid && !slv_clear;
      slv_nd_phase[0] <= slv_q6_phase;
      slv_nd_meta[0]  <= slv_q6_meta;
      slv_nd_n[0]     <= slv_q6_n;
      for (stage = 1; stage < N_DELAY; stage = stage + 1) begin
        slv_nd_valid[stage] <= slv_nd_valid[stage-1] && !slv_clear;
        slv_nd_phase[stage] <= slv_nd_phase[stage-1];
        slv_nd_meta[stage]  <= slv_nd_meta[stage-1];
        slv_nd_n[stage]     <= slv_nd_n[stage-1];
      end
    end
  end

  // Quotient pipeline, one component per cycle
  localparam integer ZL = 12;
  reg                     slv_z_valid      [1:ZL];
  reg         [      1:0] slv_z_phase      [1:ZL];
  reg         [      2:0] slv_z_meta       [1:ZL];
  reg                     slv_z_drop       [1:ZL];
  reg         [DET_W-1:0] slv_z_abs        [1:ZL];

  reg signed  [  N_W-1:0] slv_z1_n;
  reg         [      5:0] slv_z1_msb;
  reg         [     31:0] slv_z1_recip;
  reg signed  [  N_W-1:0] slv_z2_n;
  reg         [      5:0] slv_z2_msb;
  reg         [      5:0] slv_z2_nmsb;
  reg         [     31:0] slv_z2_recip;
  reg signed  [  N_W-1:0] slv_z3_n;
  reg                     slv_z3_early;
  reg signed  [ NT_W-1:0] slv_z3_nt;
  reg         [     31:0] slv_z3_recip;
  reg signed  [  N_W-1:0] slv_z4_n;
  reg                     slv_z4_early;
  reg signed  [NT_W+14:0] slv_z4_prh;
  reg signed  [NT_W+18:0] slv_z4_prl;
  reg signed  [  N_W-1:0] slv_z5_n;
  reg                     slv_z5_early;
  reg signed  [ QE_W-1:0] slv_z5_qe;
  reg signed  [  N_W-1:0] slv_z6_n;
  reg                     slv_z6_sat_hi;
  reg                     slv_z6_sat_lo;
  reg signed  [ QE_W-1:0] slv_z6_qe;
  reg signed  [ QE_W-1:0] slv_z6_k;
  // The remainder is formed modulo 2^60
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [  N_W-1:0] slv_z7_n;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                     slv_z7_sat_hi;
  reg                     slv_z7_sat_lo;
  reg signed  [ QE_W-1:0] slv_z7_qe;
  reg signed  [QE_W+19:0] slv_z7_p0;
  // Product bits above 2^60 drop out of the remainder
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [QE_W+19:0] slv_z7_p1;
  reg signed  [QE_W+19:0] slv_z7_p2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                     slv_z8_sat_hi;
  reg                     slv_z8_sat_lo;
  reg signed  [ QE_W-1:0] slv_z8_qe;
  reg         [REM_W-1:0] slv_z8_sa;
  reg         [REM_W-1:0] slv_z8_sb;
  reg                     slv_z9_sat_hi;
  reg                     slv_z9_sat_lo;
  reg signed  [ QE_W-1:0] slv_z9_qe;
  reg signed  [REM_W-1:0] slv_z9_rem;
  reg                     slv_z10_sat_hi;
  reg                     slv_z10_sat_lo;
  reg signed  [ QE_W-1:0] slv_z10_qe;
  reg                     slv_z10_down;
  reg                     slv_z10_up;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg                     slv_z10_in_bound;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [VEL_W-1:0] slv_z11_v;
  reg signed  [  VEL_W:0] slv_z12_diff;
  reg signed  [VEL_W-1:0] slv_z12_v;

  wire signed [  N_W-1:0] slv_z1_in;
  wire        [  N_W-1:0] slv_z2_mag;
  // The scaled numerator fits 26 bits unless the early saturation is taken
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ N_W+19:0] slv_z3_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  // The estimate fits 24 bits for a numerator below 16 D
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NT_W+19:0] slv_z5_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [  REM_W:0] slv_z10_two_d;
  wire signed [  REM_W:0] slv_z9_rem_wide;
  wire signed [   QE_W:0] slv_z11_q;
  wire signed [  VEL_W:0] slv_z12_vp;
  wire        [  VEL_W:0] slv_z12_abs;
  wire        [  VEL_W:0] slv_env_limit;
  wire        [  N_W-1:0] slv_nd_last;

  assign slv_nd_last = slv_nd_n[N_DELAY-1];
  assign slv_z1_in = slv_dh_neg ? -$signed(slv_nd_last) : $signed(slv_nd_last);
  assign slv_z2_mag = slv_z1_n ^ {N_W{slv_z1_n[N_W-1]}};
  assign slv_z3_wide = (slv_z2_msb >= 6'd19) ?
                         ({{20{slv_z2_n[N_W-1]}}, slv_z2_n} >>> (slv_z2_msb - 6'd19)) :
                         ({{20{slv_z2_n[N_W-1]}}, slv_z2_n} <<< (6'd19 - slv_z2_msb));
  assign slv_z5_sum = {{5{slv_z4_prh[NT_W+14]}}, slv_z4_prh} +
                        {{19{slv_z4_prl[NT_W+18]}}, slv_z4_prl[NT_W+18:18]} +
                        $signed(
      {{(NT_W + 5) {1'b0}}, 15'h4000}
  );
  assign slv_z10_two_d = $signed({4'd0, slv_z_abs[9], 1'b0});
  assign slv_z9_rem_wide = {slv_z9_rem[REM_W-1], slv_z9_rem};
  assign slv_z11_q = {slv_z10_qe[QE_W-1], slv_z10_qe} + (slv_z10_up ? 25'sd1 : 25'sd0) -
                       (slv_z10_down ? 25'sd1 : 25'sd0);
  assign slv_z12_vp = (slv_z_phase[11] == 2'd0) ? {slv_vp_x[VEL_W-1], slv_vp_x} :
                        (slv_z_phase[11] == 2'd1) ? {slv_vp_y[VEL_W-1], slv_vp_y} :
                                                    {(VEL_W + 1) {1'b0}};
  assign slv_z12_abs = slv_z12_diff[VEL_W] ? -slv_z12_diff : slv_z12_diff;
  assign slv_env_limit = {reg_envelope, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= ZL; stage = stage + 1) begin
        slv_z_valid[stage] <= 1'b0;
        slv_z_phase[stage] <= 2'd0;
        slv_z_meta[stage]  <= 3'd0;
        slv_z_drop[stage]  <= 1'b0;
        slv_z_abs[stage]   <= {DET_W{1'b0}};
      end
    end else begin
      slv_z_valid[1] <= slv_nd_valid[N_DELAY-1] && !slv_clear;
      slv_z_phase[1] <= slv_nd_phase[N_DELAY-1];
      slv_z_meta[1]  <= slv_nd_meta[N_DELAY-1];
      slv_z_drop[1]  <= slv_dh_drop;
      slv_z_abs[1]   <= slv_dh_abs;
      for (stage = 2; stage <= ZL; stage = stage + 1) begin
        slv_z_valid[stage] <= slv_z_valid[stage-1] && !slv_clear;
        slv_z_phase[stage] <= slv_z_phase[stage-1];
        slv_z_meta[stage]  <= slv_z_meta[stage-1];
        slv_z_drop[stage]  <= slv_z_drop[stage-1];
        slv_z_abs[stage]   <= slv_z_abs[stage-1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_z1_n         <= {N_W{1'b0}};
      slv_z1_msb       <= 6'd0;
      slv_z1_recip     <= 32'd0;
      slv_z2_n         <= {N_W{1'b0}};
      slv_z2_msb       <= 6'd0;
      slv_z2_nmsb      <= 6'd0;
      slv_z2_recip     <= 32'd0;
      slv_z3_n         <= {N_W{1'b0}};
      slv_z3_early     <= 1'b0;
      slv_z3_nt        <= {NT_W{1'b0}};
      slv_z3_recip     <= 32'd0;
      slv_z4_n         <= {N_W{1'b0}};
      slv_z4_early     <= 1'b0;
      slv_z4_prh       <= {(NT_W + 15) {1'b0}};
      slv_z4_prl       <= {(NT_W + 19) {1'b0}};
      slv_z5_n         <= {N_W{1'b0}};
      slv_z5_early     <= 1'b0;
      slv_z5_qe        <= {QE_W{1'b0}};
      slv_z6_n         <= {N_W{1'b0}};
      slv_z6_sat_hi    <= 1'b0;
      slv_z6_sat_lo    <= 1'b0;
      slv_z6_qe        <= {QE_W{1'b0}};
      slv_z6_k         <= {QE_W{1'b0}};
      slv_z7_n         <= {N_W{1'b0}};
      slv_z7_sat_hi    <= 1'b0;
      slv_z7_sat_lo    <= 1'b0;
      slv_z7_qe        <= {QE_W{1'b0}};
      slv_z7_p0        <= {(QE_W + 20) {1'b0}};
      slv_z7_p1        <= {(QE_W + 20) {1'b0}};
      slv_z7_p2        <= {(QE_W + 20) {1'b0}};
      slv_z8_sat_hi    <= 1'b0;
      slv_z8_sat_lo    <= 1'b0;
      slv_z8_qe        <= {QE_W{1'b0}};
      slv_z8_sa        <= {REM_W{1'b0}};
      slv_z8_sb        <= {REM_W{1'b0}};
      slv_z9_sat_hi    <= 1'b0;
      slv_z9_sat_lo    <= 1'b0;
      slv_z9_qe        <= {QE_W{1'b0}};
      slv_z9_rem       <= {REM_W{1'b0}};
      slv_z10_sat_hi   <= 1'b0;
      slv_z10_sat_lo   <= 1'b0;
      slv_z10_qe       <= {QE_W{1'b0}};
      slv_z10_down     <= 1'b0;
      slv_z10_up       <= 1'b0;
      slv_z10_in_bound <= 1'b1;
      slv_z11_v        <= {VEL_W{1'b0}};
      slv_z12_diff     <= {(VEL_W + 1) {1'b0}};
      slv_z12_v        <= {VEL_W{1'b0}};
    end else begin
      // Negate N with D
      slv_z1_n <= slv_z1_in;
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

      // Multiply by the reciprocal
      slv_z4_n <= slv_z3_n;
      slv_z4_early <= slv_z3_early;
      slv_z4_prh <= slv_z3_nt * $signed({1'b0, slv_z3_recip[31:18]});
      slv_z4_prl <= slv_z3_nt * $signed({1'b0, slv_z3_recip[17:0]});

      // Quotient estimate, within one of the exact value
      slv_z5_n <= slv_z4_n;
      slv_z5_early <= slv_z4_early;
      slv_z5_qe <= slv_z5_sum[QE_W+14:15];

      // Decide saturation, else prepare the remainder factor 1 - 2 q
      slv_z6_n <= slv_z5_n;
      slv_z6_sat_hi <= slv_z5_early ? !slv_z5_n[N_W-1] : (slv_z5_qe > 24'sd524288);
      slv_z6_sat_lo <= slv_z5_early ? slv_z5_n[N_W-1] : (slv_z5_qe < -24'sd524289);
      slv_z6_qe <= slv_z5_qe;
      slv_z6_k <= 24'sd1 - {slv_z5_qe[QE_W-2:0], 1'b0};

      // Multiply D by 1 - 2 q in three limbs
      slv_z7_n <= slv_z6_n;
      slv_z7_sat_hi <= slv_z6_sat_hi;
      slv_z7_sat_lo <= slv_z6_sat_lo;
      slv_z7_qe <= slv_z6_qe;
      slv_z7_p0 <= slv_z6_k * $signed({1'b0, slv_z_abs[6][18:0]});
      slv_z7_p1 <= slv_z6_k * $signed({1'b0, slv_z_abs[6][37:19]});
      slv_z7_p2 <= slv_z6_k * $signed({2'b0, slv_z_abs[6][55:38]});

      // Remainder N 2^18 + D (1 - 2 q), modulo 2^60
      slv_z8_sat_hi <= slv_z7_sat_hi;
      slv_z8_sat_lo <= slv_z7_sat_lo;
      slv_z8_qe <= slv_z7_qe;
      slv_z8_sa     <= {slv_z7_n[REM_W-19:0], 18'd0} + {{(REM_W - QE_W - 20) {slv_z7_p0[QE_W+19]}}, slv_z7_p0};
      slv_z8_sb <= {slv_z7_p1[REM_W-20:0], 19'd0} + {slv_z7_p2[REM_W-39:0], 38'd0};
      slv_z9_sat_hi <= slv_z8_sat_hi;
      slv_z9_sat_lo <= slv_z8_sat_lo;
      slv_z9_qe <= slv_z8_qe;
      slv_z9_rem <= slv_z8_sa + slv_z8_sb;

      // Correct the estimate by one step
      slv_z10_sat_hi <= slv_z9_sat_hi;
      slv_z10_sat_lo <= slv_z9_sat_lo;
      slv_z10_qe <= slv_z9_qe;
      slv_z10_down <= slv_z9_rem[REM_W-1];
      slv_z10_up <= slv_z9_rem_wide >= slv_z10_two_d;
      slv_z10_in_bound <= slv_z9_sat_hi || slv_z9_sat_lo ||
                                ((slv_z9_rem_wide >= -slv_z10_two_d) &&
                                 (slv_z9_rem_wide < $signed(
          {slv_z10_two_d[REM_W-1:0], 1'b0}
      )));

      // Saturate to 20 bits
      if (slv_z10_sat_hi) begin
        slv_z11_v <= VEL_MAX[VEL_W-1:0];
      end else if (slv_z10_sat_lo) begin
        slv_z11_v <= VEL_MIN[VEL_W-1:0];
      end else if (slv_z11_q > 25'sd524287) begin
        slv_z11_v <= VEL_MAX[VEL_W-1:0];
      end else if (slv_z11_q < -25'sd524288) begin
        slv_z11_v <= VEL_MIN[VEL_W-1:0];
      end else begin
        slv_z11_v <= slv_z11_q[VEL_W-1:0];
      end

      // Distance from the prior prediction
      slv_z12_v    <= slv_z11_v;
      slv_z12_diff <= {slv_z11_v[VEL_W-1], slv_z11_v} - slv_z12_vp;
    end
  end

  // Assemble the hypothesis and its envelope tag
  reg  [   2*VEL_W-1:0] slv_asm_vel;
  reg                   slv_asm_tag;
  wire                  slv_z_out;
  wire                  slv_comp_out;
  wire                  slv_push;
  wire [           2:0] slv_out_meta;
  wire                  slv_out_prior;
  wire                  slv_out_eos;
  wire [HEM_VEL3_W-1:0] slv_out_vel;
  wire                  slv_out_tag;

  assign slv_z_out = slv_z_valid[ZL] && !slv_clear;
  assign slv_out_meta = slv_z_meta[ZL];
  assign slv_out_eos = slv_out_meta[2];
  assign slv_out_prior = slv_out_meta[1];
  assign slv_comp_out = reg_prior_valid && (slv_z12_abs > slv_env_limit) &&
                          (slv_3d || slv_z_phase[ZL] != 2'd2);
  assign slv_token_done = slv_z_out && (slv_z_phase[ZL] == 2'd2);
  assign slv_push = slv_token_done && (slv_out_eos || slv_out_prior || !slv_z_drop[ZL]);
  assign slv_out_vel = slv_out_eos ? {HEM_VEL3_W{1'b0}} :
                         slv_out_prior ? slv_prior_vel : {slv_z12_v, slv_asm_vel};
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

  // Output queue, tagged with the fit so that a stop drops stale hypotheses
  wire [OUT_W-1:0] slv_out_push_data;
  wire [OUT_W-1:0] slv_out_pop_data;
  // Credits keep the queue from filling, so its full flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire             slv_out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             slv_out_empty;
  wire             slv_out_pop;
  wire             slv_out_current;

  assign slv_out_push_data = {
    slv_gen, slv_out_eos, slv_out_meta[0] && !slv_out_eos, slv_out_tag, slv_out_vel
  };
  assign slv_out_current = !slv_out_empty && slv_active && (slv_out_pop_data[OUT_W-1] == slv_gen);
  assign slv_out_pop = !slv_out_empty && (!slv_out_current || hyp_hyp_ready);

  hem_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (slv_push),
      .push_data(slv_out_push_data),
      .full     (slv_out_full),
      .pop      (slv_out_pop),
      .pop_data (slv_out_pop_data),
      .empty    (slv_out_empty),
      .level    (slv_out_level)
  );

  assign slv_hyp_valid = slv_out_current;
  assign slv_hyp_eos = slv_out_pop_data[OUT_W-2];
  assign slv_hyp_set_first = slv_out_pop_data[OUT_W-3];
  assign slv_hyp_tag = slv_out_pop_data[OUT_W-4];
  assign slv_hyp_vel = slv_out_pop_data[HEM_VEL3_W-1:0];

endmodule
