// Solver front end

module hem_solver_front (
    clk,
    rst_n,
    reg_prior_valid,
    reg_prior_speed,
    reg_prior_yaw,
    reg_mount_x,
    reg_mount_y,
    reg_unfold_en,
    reg_alias_k,
    reg_alias_step,
    reg_vunamb,
    frm_wrap_recip,
    hyp_fit_start,
    hyp_fit_stop,
    hyp_fit_sensor,
    hyp_fit_3d,
    smp_set_valid,
    smp_set_eos,
    smp_set_odd,
    smp_set_u,
    smp_set_doppler,
    slv_set_ready,
    slv_out_level,
    slv_token_done,
    slv_active,
    slv_gen,
    slv_3d,
    slv_clear,
    slv_vp_x,
    slv_vp_y,
    slv_row_valid,
    slv_row_op,
    slv_row_meta,
    slv_row_u,
    slv_row_b
);

    `include "hem_params.vh"
    `include "hem_formats.vh"

    localparam integer COS_W = HEM_COS_W;
    localparam integer VEL_W = HEM_VEL_W;
    localparam integer U_W = HEM_U3_W;
    localparam integer D_W = HEM_DOPPLER_W;
    localparam integer VU_W = HEM_VU_W;
    localparam integer B_W = 24;
    localparam integer PERIOD_W = 21;
    localparam integer TAG_W = 1 + 1 + 1 + 1 + 2 + D_W + U_W;
    localparam integer OUT_DEPTH = 16;
    localparam integer OUT_LEVEL_W = 4;
    localparam integer W_W = 36;
    localparam integer KVU_W = 29;
    localparam [3:0] PRIOR_WAIT_LAST = 4'd7;
    localparam integer ALIAS_K_W = 2;
    localparam integer OP_W = 2;
    localparam integer META_W = 3;

    input wire clk;
    input wire rst_n;
    input wire reg_prior_valid;
    input wire [HEM_VEL_W-1:0] reg_prior_speed;
    input wire [HEM_VEL_W-1:0] reg_prior_yaw;
    input wire [HEM_SENSORS*HEM_MOUNT_W-1:0] reg_mount_x;
    input wire [HEM_SENSORS*HEM_MOUNT_W-1:0] reg_mount_y;
    input wire reg_unfold_en;
    input wire [ALIAS_K_W-1:0] reg_alias_k;
    input wire [HEM_VU_W-1:0] reg_alias_step;
    input wire [HEM_SENSORS*HEM_VU_W-1:0] reg_vunamb;
    input wire [HEM_SENSORS*HEM_WRAP_RECIP_W-1:0] frm_wrap_recip;
    input wire hyp_fit_start;
    input wire hyp_fit_stop;
    input wire [HEM_SENSOR_W-1:0] hyp_fit_sensor;
    input wire hyp_fit_3d;
    input wire smp_set_valid;
    input wire smp_set_eos;
    input wire smp_set_odd;
    input wire [3*HEM_U3_W-1:0] smp_set_u;
    input wire [3*HEM_DOPPLER_W-1:0] smp_set_doppler;
    output wire slv_set_ready;
    input wire [OUT_LEVEL_W+1-1:0] slv_out_level;
    input wire slv_token_done;
    output reg slv_active;
    output reg slv_gen;
    output reg slv_3d;
    output wire slv_clear;
    output reg [HEM_VEL_W-1:0] slv_vp_x;
    output reg [HEM_VEL_W-1:0] slv_vp_y;
    output reg slv_row_valid;
    output wire [OP_W-1:0] slv_row_op;
    output wire [META_W-1:0] slv_row_meta;
    output wire [HEM_U3_W-1:0] slv_row_u;
    output reg [B_W-1:0] slv_row_b;

    // Saturate to the velocity width
    function [VEL_W-1:0] sat_vel;
        input [31:0] value;
        begin
            if ($signed(value) > 32'sd524287) sat_vel = 20'h7FFFF;
            else if ($signed(value) < -32'sd524288) sat_vel = 20'h80000;
            else sat_vel = value[VEL_W-1:0];
        end
    endfunction

    // Pick field n of a per-sensor vector
    function [VU_W-1:0] pick16;
        input [6*VU_W-1:0] fields;
        input [2:0] sensor;
        integer index;
        begin
            pick16 = fields[VU_W-1:0];
            for (index = 1; index < 6; index = index + 1) begin
                if (sensor == index[2:0]) pick16 = fields[index*VU_W+:VU_W];
            end
        end
    endfunction

    function [HEM_WRAP_RECIP_W-1:0] pick_recip;
        input [6*HEM_WRAP_RECIP_W-1:0] fields;
        input [2:0] sensor;
        integer index;
        begin
            pick_recip = fields[HEM_WRAP_RECIP_W-1:0];
            for (index = 1; index < 6; index = index + 1) begin
                if (sensor == index[2:0])
                    pick_recip = fields[index*HEM_WRAP_RECIP_W+:HEM_WRAP_RECIP_W];
            end
        end
    endfunction

    // Fit control and per-sensor constants
    reg [        PERIOD_W-1:0] slv_period;
    reg [HEM_WRAP_RECIP_W-1:0] slv_wrap_recip;
    reg [                15:0] slv_mount_x;
    reg [                15:0] slv_mount_y;
    reg [                 3:0] slv_wait;
    reg                        slv_vp_ready;

    assign slv_clear = hyp_fit_start || hyp_fit_stop;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_active     <= 1'b0;
            slv_gen        <= 1'b0;
            slv_3d         <= 1'b0;
            slv_period     <= {PERIOD_W{1'b0}};
            slv_wrap_recip <= {HEM_WRAP_RECIP_W{1'b0}};
            slv_mount_x    <= 16'd0;
            slv_mount_y    <= 16'd0;
            slv_wait       <= 4'd0;
            slv_vp_ready   <= 1'b0;
        end else if (hyp_fit_stop) begin
            slv_active   <= 1'b0;
            slv_vp_ready <= 1'b0;
        end else if (hyp_fit_start) begin
            slv_active     <= 1'b1;
            slv_gen        <= ~slv_gen;
            slv_3d         <= hyp_fit_3d;
            slv_period     <= {2'b00, pick16(reg_vunamb, hyp_fit_sensor), 3'b000};
            slv_wrap_recip <= pick_recip(frm_wrap_recip, hyp_fit_sensor);
            slv_mount_x    <= pick16(reg_mount_x, hyp_fit_sensor);
            slv_mount_y    <= pick16(reg_mount_y, hyp_fit_sensor);
            slv_wait       <= 4'd0;
            slv_vp_ready   <= 1'b0;
        end else if (slv_active && !slv_vp_ready) begin
            slv_wait     <= slv_wait + 4'd1;
            slv_vp_ready <= (slv_wait == PRIOR_WAIT_LAST);
        end
    end

    // Prior velocity: yaw times lever arm times DEG2RAD
    reg signed [   25:0] slv_wx_high_p0;
    reg signed [   26:0] slv_wx_low_p0;
    reg signed [   25:0] slv_wy_high_p0;
    reg signed [   26:0] slv_wy_low_p0;
    reg        [W_W-1:0] slv_wx_p1;
    reg        [W_W-1:0] slv_wy_p1;
    reg signed [W_W-1:0] slv_wx_high_p2;
    reg signed [W_W-1:0] slv_wy_high_p2;
    // Bits 17:0 of the low half cannot reach the rounding point
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [   36:0] slv_wx_low_p2;
    /* verilator lint_on UNUSEDSIGNAL */
    // Bits 17:0 of the low half cannot reach the rounding point
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [   36:0] slv_wy_low_p2;
    /* verilator lint_on UNUSEDSIGNAL */
    reg        [   23:0] slv_wx_sum_p3;
    reg        [   23:0] slv_wy_sum_p3;
    reg        [   22:0] slv_rx_p4;
    reg        [   22:0] slv_ry_p4;
    wire       [   17:0] slv_deg2rad;
    wire       [   25:0] slv_wx_join;
    wire       [   25:0] slv_wy_join;
    // Bits 11:0 of the sum cannot reach the rounding point
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [W_W-1:0] slv_wx_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    // Bits 11:0 of the sum cannot reach the rounding point
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [W_W-1:0] slv_wy_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    // Bit 0 of the rounded sum is below the kept precision
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [   23:0] slv_rx_round;
    /* verilator lint_on UNUSEDSIGNAL */
    // Bit 0 of the rounded sum is below the kept precision
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [   23:0] slv_ry_round;
    /* verilator lint_on UNUSEDSIGNAL */
    wire       [   23:0] slv_vpx_full;
    reg        [   19:0] slv_yaw;
    reg        [   19:0] slv_speed;
    wire       [   15:0] slv_yaw_high;
    wire       [   15:0] slv_yaw_low;

    assign slv_deg2rad  = HEM_DEG2RAD_Q22[17:0];
    assign slv_yaw_high = {{6{slv_yaw[19]}}, slv_yaw[19:10]};
    assign slv_yaw_low  = {6'd0, slv_yaw[9:0]};

    // Join the yaw halves at bit 10
    assign slv_wx_join  = slv_wx_high_p0[25:0] + {{9{slv_wx_low_p0[26]}}, slv_wx_low_p0[26:10]};
    assign slv_wy_join  = slv_wy_high_p0[25:0] + {{9{slv_wy_low_p0[26]}}, slv_wy_low_p0[26:10]};

    // Bits 53:18 of the DEG2RAD product, of which bits 17:0 are not kept
    hem_add_cs #(
        .WIDTH(W_W),
        .SPLIT(W_W / 2)
    ) u_wx_sum (
        .a  (slv_wx_high_p2[W_W-1:0]),
        .b  ({{17{slv_wx_low_p2[36]}}, slv_wx_low_p2[36:18]}),
        .sum(slv_wx_sum)
    );

    hem_add_cs #(
        .WIDTH(W_W),
        .SPLIT(W_W / 2)
    ) u_wy_sum (
        .a  (slv_wy_high_p2[W_W-1:0]),
        .b  ({{17{slv_wy_low_p2[36]}}, slv_wy_low_p2[36:18]}),
        .sum(slv_wy_sum)
    );

    // Round at bit 31 of the full product
    assign slv_rx_round = slv_wx_sum_p3 + 24'd1;
    assign slv_ry_round = slv_wy_sum_p3 + 24'd1;
    assign slv_vpx_full = {{3{slv_speed[VEL_W-1]}}, slv_speed, 1'b0} - {slv_ry_p4[22], slv_ry_p4};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_yaw        <= 20'd0;
            slv_speed      <= 20'd0;
            slv_wx_high_p0 <= 26'sd0;
            slv_wx_low_p0  <= 27'sd0;
            slv_wy_high_p0 <= 26'sd0;
            slv_wy_low_p0  <= 27'sd0;
            slv_wx_p1      <= {W_W{1'b0}};
            slv_wy_p1      <= {W_W{1'b0}};
            slv_wx_high_p2 <= 36'sd0;
            slv_wx_low_p2  <= 37'sd0;
            slv_wy_high_p2 <= 36'sd0;
            slv_wy_low_p2  <= 37'sd0;
            slv_wx_sum_p3  <= 24'd0;
            slv_wy_sum_p3  <= 24'd0;
            slv_rx_p4      <= 23'd0;
            slv_ry_p4      <= 23'd0;
            slv_vp_x       <= {VEL_W{1'b0}};
            slv_vp_y       <= {VEL_W{1'b0}};
        end else begin
            // Register the prior ports ahead of the multipliers
            slv_yaw <= reg_prior_yaw;
            slv_speed <= reg_prior_speed;

            // Multiply the yaw halves by the lever arm
            slv_wx_high_p0 <= $signed(slv_yaw_high) * $signed(slv_mount_x);
            slv_wx_low_p0 <= $signed(slv_yaw_low) * $signed(slv_mount_x);
            slv_wy_high_p0 <= $signed(slv_yaw_high) * $signed(slv_mount_y);
            slv_wy_low_p0 <= $signed(slv_yaw_low) * $signed(slv_mount_y);

            // Join the halves
            slv_wx_p1 <= {slv_wx_join, slv_wx_low_p0[9:0]};
            slv_wy_p1 <= {slv_wy_join, slv_wy_low_p0[9:0]};

            // Multiply by DEG2RAD in two halves
            slv_wx_high_p2 <= $signed(slv_wx_p1[35:18]) * $signed(slv_deg2rad);
            slv_wx_low_p2 <= $signed({1'b0, slv_wx_p1[17:0]}) * $signed({1'b0, slv_deg2rad});
            slv_wy_high_p2 <= $signed(slv_wy_p1[35:18]) * $signed(slv_deg2rad);
            slv_wy_low_p2 <= $signed({1'b0, slv_wy_p1[17:0]}) * $signed({1'b0, slv_deg2rad});

            slv_wx_sum_p3 <= slv_wx_sum[W_W-1:12];
            slv_wy_sum_p3 <= slv_wy_sum[W_W-1:12];

            slv_rx_p4 <= slv_rx_round[23:1];
            slv_ry_p4 <= slv_ry_round[23:1];

            // Saturate the components
            slv_vp_x <= sat_vel({{8{slv_vpx_full[23]}}, slv_vpx_full});
            slv_vp_y <= sat_vel({{9{slv_rx_p4[22]}}, slv_rx_p4});
        end
    end

    // Held set and its hypotheses
    reg                    slv_prior_pending;
    reg                    slv_set_held;
    reg                    slv_set_eos;
    reg                    slv_set_trials;
    reg  [      U_W*3-1:0] slv_set_u;
    reg  [      D_W*3-1:0] slv_set_d;
    reg  [            2:0] slv_trial;
    reg  [            1:0] slv_op;
    reg  [      VEL_W-1:0] slv_ref_x;
    reg  [      VEL_W-1:0] slv_ref_y;
    reg  [OUT_LEVEL_W+1:0] slv_inflight;
    wire                   slv_credit_ok;
    wire                   slv_issue;
    wire                   slv_hyp_last;
    wire                   slv_set_done;
    wire                   slv_set_take;
    wire                   slv_trial_mode;
    wire [            2:0] slv_alias_k;
    wire [            2:0] slv_trial_first;
    wire [            2:0] slv_trial_next;
    wire [      VEL_W-1:0] slv_trial_vx;

    assign slv_alias_k = {1'b0, reg_alias_k};
    assign slv_trial_first = 3'd0 - slv_alias_k;
    assign slv_credit_ok = (slv_inflight + {1'b0, slv_out_level}) < OUT_DEPTH[OUT_LEVEL_W+1:0];
    assign slv_issue = slv_active && (slv_prior_pending ? slv_vp_ready : slv_set_held) &&
                       (slv_op != 2'd0 || slv_credit_ok);
    assign slv_hyp_last = slv_prior_pending || slv_set_eos || !slv_set_trials ||
                          (slv_trial == slv_alias_k);
    assign slv_set_done = slv_issue && !slv_prior_pending && (slv_op == 2'd2) && slv_hyp_last;
    assign slv_set_ready = slv_active && slv_vp_ready && !slv_prior_pending &&
                           (!slv_set_held || slv_set_done);
    assign slv_set_take = smp_set_valid && slv_set_ready;
    assign slv_trial_mode = reg_unfold_en && !(reg_prior_valid && !smp_set_odd);
    assign slv_trial_next = slv_set_take ? slv_trial_first : slv_trial + 3'd1;
    assign slv_trial_vx = trial_vel(slv_trial_next, reg_alias_step);

    // Trial speed sat(4 t ALIAS_STEP, 20)
    function [VEL_W-1:0] trial_vel;
        input [2:0] trial;
        input [15:0] step;
        reg signed [VEL_W-1:0] product;
        begin
            product   = $signed({1'b0, step}) * $signed({{(VU_W - 2) {trial[2]}}, trial});
            trial_vel = sat_vel({{10{product[VEL_W-1]}}, product, 2'b00});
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
            slv_trial         <= 3'd0;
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
                slv_op <= (slv_op == 2'd2) ? 2'd0 : slv_op + 2'd1;
            end
            if (slv_issue && slv_prior_pending && slv_op == 2'd2) begin
                slv_prior_pending <= 1'b0;
            end

            // Take a set, or move to the next trial
            if (slv_set_take) begin
                slv_set_held <= 1'b1;
                slv_set_eos <= smp_set_eos;
                slv_set_trials <= slv_trial_mode;
                slv_set_u <= smp_set_u;
                slv_set_d <= smp_set_doppler;
                slv_trial <= slv_trial_next;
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

    assign slv_sample_u = (slv_op == 2'd0) ? slv_set_u[0+:U_W] :
                          (slv_op == 2'd1) ? slv_set_u[U_W+:U_W] : slv_set_u[2*U_W+:U_W];
    assign slv_sample_d = (slv_op == 2'd0) ? slv_set_d[0+:D_W] :
                          (slv_op == 2'd1) ? slv_set_d[D_W+:D_W] : slv_set_d[2*D_W+:D_W];
    assign slv_pad = !slv_3d && (slv_op == 2'd2);
    assign slv_op_u = slv_pad ? {{(COS_W - 1) {1'b0}}, 1'b1, {(2 * COS_W) {1'b0}}} :
                      slv_3d ? slv_sample_u : {{COS_W{1'b0}}, slv_sample_u[2*COS_W-1:0]};
    assign slv_op_d = slv_pad ? {D_W{1'b0}} : slv_sample_d;
    assign slv_first = slv_prior_pending || !slv_set_trials || (slv_trial == slv_trial_first);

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
    // The solver needs only the unfolding index of the lane, not its residual
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire [HEM_RES_W-1:0] slv_res_residual;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    // The unfolding index is used whether or not it is in range
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire                 slv_res_in_range;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire [         11:0] slv_res_unfold;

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
        .out_in_range(slv_res_in_range),
        // slang lint_off empty-output-connection
        /* verilator lint_off PINCONNECTEMPTY */
        .out_fine    ()
        /* verilator lint_on PINCONNECTEMPTY */
        // slang lint_on empty-output-connection
    );

    // Unfolded right-hand side b = -(4 d + k P), with k P = 8 k VUNAMB
    reg                    slv_r1_valid;
    reg        [TAG_W-2:0] slv_r1_tag;
    // k VUNAMB fits in 21 bits for every index the lane can give
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [KVU_W-1:0] slv_r1_kvu;
    /* verilator lint_on UNUSEDSIGNAL */
    // The Doppler is spent once b is formed
    /* verilator lint_off UNUSEDSIGNAL */
    reg        [TAG_W-2:0] slv_r2_tag;
    /* verilator lint_on UNUSEDSIGNAL */
    wire       [  D_W-1:0] slv_r1_d;
    wire                   slv_res_current;

    assign slv_res_current = slv_res_valid && slv_active && (slv_res_tag[TAG_W-1] == slv_gen);
    assign slv_r1_d = slv_r1_tag[U_W+:D_W];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_r1_valid  <= 1'b0;
            slv_r1_tag    <= {(TAG_W - 1) {1'b0}};
            slv_r1_kvu    <= 29'sd0;
            slv_row_valid <= 1'b0;
            slv_r2_tag    <= {(TAG_W - 1) {1'b0}};
            slv_row_b     <= {B_W{1'b0}};
        end else begin
            slv_r1_valid <= slv_res_current && !slv_clear;
            slv_r1_tag <= slv_res_tag[TAG_W-2:0];
            slv_r1_kvu <= $signed(
                {{5{slv_res_unfold[11]}}, slv_res_unfold}
            ) * $signed(
                {1'b0, slv_period[VU_W+2:3]}
            );
            slv_row_valid <= slv_r1_valid && !slv_clear;
            slv_r2_tag <= slv_r1_tag;
            slv_row_b <= {B_W{1'b0}} - {{(B_W - D_W - 2) {slv_r1_d[D_W-1]}}, slv_r1_d, 2'b00} -
                   {slv_r1_kvu[B_W-4:0], 3'b000};
        end
    end

    assign slv_row_op = slv_r2_tag[U_W+D_W+:2];
    assign slv_row_meta = slv_r2_tag[TAG_W-2:TAG_W-4];
    assign slv_row_u = slv_r2_tag[U_W-1:0];

endmodule
