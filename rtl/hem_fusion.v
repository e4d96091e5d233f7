// Twist fusion and mount-yaw monitor

module hem_fusion (
    clk,
    rst_n,
    frm_commit,
    reg_mode_3d,
    reg_sensor_count,
    reg_prior_valid,
    reg_prior_speed,
    reg_prior_yaw,
    reg_inlier_thr,
    reg_mount_x,
    reg_mount_y,
    reg_mount_z,
    reg_mount_yaw,
    reg_alpha_shift,
    reg_min_speed,
    reg_monitor_thr,
    reg_cal_en,
    reg_cal_clear,
    ref_done,
    ref_sensor,
    ref_usable,
    ref_vel,
    ref_info,
    ref_infovec,
    hyp_ref_prior_rej,
    hyp_ref_prior_conf,
    hyp_ref_best_valid,
    hyp_ref_best_vel,
    fus_vote_valid,
    fus_vote_out,
    fus_relabel_valid,
    fus_relabel_vel,
    fus_done,
    fus_twist,
    fus_cov,
    fus_status,
    fus_degenerate,
    fus_misaligned,
    fus_yaw_err,
    fus_kf_info,
    fus_kf_infovec,
    fus_kf_held,
    fus_kf_failed,
    fus_cal_pred,
    fus_cal_kind,
    fus_cal_vert
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_fusion_program.vh"
    `include "hem_cal.vh"
    `include "hem_float_compare.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer BANKS = 2;
    localparam integer FW = HEM_FLT_W;
    localparam integer WORD_W = HEM_TWIST_WORD_W;
    localparam integer ENTRIES = 20;
    localparam integer TWIST_W = HEM_TWIST_STATES * WORD_W;
    localparam integer COV_W = HEM_TWIST_TRI * WORD_W;
    localparam integer BANK_W = ENTRIES * FW;
    localparam [HEM_LDL_N_W-1:0] TWIST_N = 3'd5;
    localparam [HEM_LDL_MAX_N-1:0] NO_STATES = 5'b00000;
    localparam [HEM_LDL_MAX_N-1:0] PREDICT_STATES = 5'b01011;
    localparam integer INFO_ZZ = 5;
    localparam integer STATE_VZ = 2;
    localparam integer STATE_PITCH = 4;
    localparam integer ENTRY_PZ = 10;
    localparam integer ENTRY_PX = 11;
    localparam integer ENTRY_PY = 12;
    localparam integer ENTRY_DOT = 1;
    localparam integer ENTRY_CROSS2 = 7;
    localparam integer ENTRY_DIFF2 = 8;
    localparam integer ENTRY_TURN_LIMIT = 9;
    localparam integer ENTRY_DIFF_LIMIT = 15;
    localparam integer RELABEL_W = S * HEM_VEL3_W;

    input wire clk;
    input wire rst_n;
    input wire frm_commit;

    // Active configuration
    input wire reg_mode_3d;
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire reg_prior_valid;
    input wire [HEM_VEL_W-1:0] reg_prior_speed;
    input wire [HEM_VEL_W-1:0] reg_prior_yaw;
    input wire [HEM_THR_W-1:0] reg_inlier_thr;
    input wire [S*HEM_MOUNT_W-1:0] reg_mount_x;
    input wire [S*HEM_MOUNT_W-1:0] reg_mount_y;
    input wire [S*HEM_MOUNT_W-1:0] reg_mount_z;
    input wire [S*HEM_MOUNT_W-1:0] reg_mount_yaw;
    input wire [HEM_ALPHA_W-1:0] reg_alpha_shift;
    input wire [HEM_MIN_SPEED_W-1:0] reg_min_speed;
    input wire [HEM_MONITOR_THR_W-1:0] reg_monitor_thr;
    input wire reg_cal_en;
    input wire [S-1:0] reg_cal_clear;

    // Refiner results
    input wire ref_done;
    input wire [HEM_SENSOR_W-1:0] ref_sensor;
    input wire ref_usable;
    input wire [HEM_VEL3_W-1:0] ref_vel;
    input wire [HEM_REF_TRI*FW-1:0] ref_info;
    input wire [HEM_REF_STATES*FW-1:0] ref_infovec;

    // Prior vote and overall best hypothesis of the refined sensor
    input wire hyp_ref_prior_rej;
    input wire hyp_ref_prior_conf;
    input wire hyp_ref_best_valid;
    input wire [HEM_VEL3_W-1:0] hyp_ref_best_vel;

    // Relabel set and velocities
    output wire fus_vote_valid;
    output wire [S-1:0] fus_vote_out;
    output wire fus_relabel_valid;
    output wire [RELABEL_W-1:0] fus_relabel_vel;

    // Results
    output wire fus_done;
    output wire [TWIST_W-1:0] fus_twist;
    output wire [COV_W-1:0] fus_cov;
    output wire [WORD_W-1:0] fus_status;
    output wire fus_degenerate;
    output wire [S-1:0] fus_misaligned;
    output wire [S*HEM_YAW_ERR_W-1:0] fus_yaw_err;

    // Twist solve for the twist filter
    output reg [HEM_LDL_TRI*FW-1:0] fus_kf_info;
    output reg [HEM_LDL_MAX_N*FW-1:0] fus_kf_infovec;
    output reg [HEM_LDL_MAX_N-1:0] fus_kf_held;
    output reg [HEM_LDL_MAX_N-1:0] fus_kf_failed;

    // References for the calibration
    output wire [S*CAL_PRED_W-1:0] fus_cal_pred;
    output wire [S*CAL_KIND_W-1:0] fus_cal_kind;
    output wire [S-1:0] fus_cal_vert;

    // Collected results
    wire                         fus_yaw_check;
    wire [                S-1:0] fus_usable;
    wire                         fus_ref_vertical;
    wire [      S*HEM_VEL_W-1:0] fus_vx;
    wire [      S*HEM_VEL_W-1:0] fus_vy;
    wire [            BANKS-1:0] fus_clear;
    wire                         fus_clear_reject;

    // Monitor sequence
    wire                         fus_mon_run;
    wire [     HEM_SENSOR_W-1:0] fus_mon_sensor;
    wire [     HEM_SENSOR_W-1:0] fus_mon_left;
    wire                         fus_mon_bank;
    wire                         fus_mon_start;
    wire                         fus_mon_update;
    wire                         fus_mon_write;
    wire                         fus_mon_valid;
    wire                         fus_mon_choose;
    wire [    HEM_YAW_ERR_W-1:0] fus_mon_error;
    wire                         fus_mon_publish;
    wire                         fus_mon_busy;
    wire [     HEM_SENSOR_W-1:0] fus_mon_suspect;
    wire [                S-1:0] fus_mon_flagged;
    // Moved averages are observed by the bound cover points only
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire [                S-1:0] fus_mon_moved;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */

    // Engine requests
    wire                         fus_prog_start;
    wire [         FUS_PC_W-1:0] fus_prog_entry;
    wire [     HEM_SENSOR_W-1:0] fus_prog_sensor;
    wire                         fus_prog_bank;
    wire                         fus_prog_swap;
    wire                         fus_acc_start;
    wire [     HEM_SENSOR_W-1:0] fus_acc_sensor;
    wire                         fus_acc_bank;
    wire                         fus_acc_reject;
    wire                         fus_idle;
    wire                         fus_free;

    // Solve engine
    wire                         fus_ldl_start;
    wire                         fus_ldl_bank;
    wire                         fus_ldl_reject;
    wire                         fus_ldl_inverse;
    wire                         fus_ldl_ready;
    wire                         fus_ldl_done;
    wire [ HEM_LDL_MAX_N*FW-1:0] fus_ldl_x;
    wire [    HEM_LDL_MAX_N-1:0] fus_ldl_failed;
    wire [   HEM_LDL_TRI*FW-1:0] fus_ldl_inverse_out;
    wire [           BANK_W-1:0] fus_bank0;
    wire [           BANK_W-1:0] fus_bank1;
    wire [           BANK_W-1:0] fus_bank_reject;
    wire [           BANK_W-1:0] fus_ldl_bank_value;
    wire [               FW-1:0] fus_fb_speed;
    wire [               FW-1:0] fus_fb_yaw;
    wire [ HEM_LDL_MAX_N*FW-1:0] fus_fallback;
    wire [ HEM_LDL_MAX_N*FW-1:0] fus_post_x;
    wire [    HEM_LDL_MAX_N-1:0] fus_held;
    wire [ HEM_LDL_MAX_N*FW-1:0] fus_twist_x;
    wire [   HEM_LDL_TRI*FW-1:0] fus_twist_inverse;

    // Dependence test
    wire                         fus_dep_take;
    wire                         fus_dep_pitch;
    wire [    HEM_LDL_MAX_N-1:0] fus_dep_held;
    wire [    HEM_LDL_MAX_N-1:0] fus_dep_kept;
    wire                         fus_twist_hold;
    wire [           BANK_W-1:0] fus_dep_scratch;

    // Relabel candidates
    wire                         fus_turned;
    wire [        RELABEL_W-1:0] fus_predict_vel;

    // Monitor decision
    wire [               FW-1:0] fus_speed_square;
    wire [               FW-1:0] fus_floor_square;
    wire [               FW-1:0] fus_dot;
    wire                         fus_fast;
    wire                         fus_ahead;
    wire                         fus_predicted;
    wire                         fus_open;
    wire                         fus_mon_prior;
    wire [     HEM_SENSOR_W-1:0] fus_used_count;

    // Calibration reference of a candidate
    // The monitor reads only its own temporaries from the bank
    /* verilator lint_off UNUSEDSIGNAL */
    wire [           BANK_W-1:0] fus_mon_values;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [       CAL_PRED_W-1:0] fus_ref_pred;
    wire [       CAL_KIND_W-1:0] fus_ref_kind;
    wire                         fus_ref_vert;
    wire [    HEM_LDL_MAX_N-1:0] fus_ref_open;

    // Pair sequencing
    wire                         fus_pair_take;
    wire                         fus_pair_begin;
    wire                         fus_pair_advance;
    wire                         fus_pair_suspect;
    wire                         fus_sum_step;
    wire                         fus_first_pair;
    wire                         fus_next_pair;
    wire [     HEM_SENSOR_W-1:0] fus_pair_left;
    wire [     HEM_SENSOR_W-1:0] fus_pair_sensor;
    wire [                S-1:0] fus_pair_members;
    wire                         fus_mon_last;
    wire [     HEM_SENSOR_W-1:0] fus_sum_sensor;
    wire                         fus_sum_bank;
    wire                         fus_sum_member;
    wire                         fus_sums_done;

    // Frame sequence
    hem_fusion_seq u_seq (
        .clk             (clk),
        .rst_n           (rst_n),
        .frm_commit      (frm_commit),
        .reg_mode_3d     (reg_mode_3d),
        .reg_sensor_count(reg_sensor_count),
        .reg_prior_valid (reg_prior_valid),
        .ref_done        (ref_done),
        .ref_sensor      (ref_sensor),
        .ref_usable      (ref_usable),
        .ref_vel         (ref_vel),
        .ref_prior_rej   (hyp_ref_prior_rej),
        .ref_prior_conf  (hyp_ref_prior_conf),
        .ref_best_valid  (hyp_ref_best_valid),
        .ref_best_vel    (hyp_ref_best_vel),
        .fus_ref_vertical(fus_ref_vertical),
        .fus_idle        (fus_idle),
        .fus_free        (fus_free),
        .fus_ldl_ready   (fus_ldl_ready),
        .fus_ldl_done    (fus_ldl_done),
        .fus_ldl_failed  (fus_ldl_failed),
        .fus_dep_held    (fus_dep_held),
        .fus_dep_kept    (fus_dep_kept),
        .fus_turned      (fus_turned),
        .fus_predict_vel (fus_predict_vel),
        .fus_open        (fus_open),
        .fus_predicted   (fus_predicted),
        .fus_fast        (fus_fast),
        .fus_ahead       (fus_ahead),
        .fus_used_count  (fus_used_count),
        .fus_mon_run     (fus_mon_run),
        .fus_first_pair  (fus_first_pair),
        .fus_next_pair   (fus_next_pair),
        .fus_pair_left   (fus_pair_left),
        .fus_pair_sensor (fus_pair_sensor),
        .fus_pair_members(fus_pair_members),
        .fus_mon_last    (fus_mon_last),
        .fus_sum_sensor  (fus_sum_sensor),
        .fus_sum_bank    (fus_sum_bank),
        .fus_sum_member  (fus_sum_member),
        .fus_sums_done   (fus_sums_done),
        .fus_mon_busy    (fus_mon_busy),
        .fus_done        (fus_done),
        .fus_usable      (fus_usable),
        .fus_vx          (fus_vx),
        .fus_vy          (fus_vy),
        .fus_yaw_check   (fus_yaw_check),
        .fus_mon_start   (fus_mon_start),
        .fus_mon_update  (fus_mon_update),
        .fus_mon_write   (fus_mon_write),
        .fus_mon_sensor  (fus_mon_sensor),
        .fus_mon_left    (fus_mon_left),
        .fus_mon_valid   (fus_mon_valid),
        .fus_mon_bank    (fus_mon_bank),
        .fus_mon_choose  (fus_mon_choose),
        .fus_mon_publish (fus_mon_publish),
        .fus_mon_prior   (fus_mon_prior),
        .fus_clear       (fus_clear),
        .fus_clear_reject(fus_clear_reject),
        .fus_prog_start  (fus_prog_start),
        .fus_prog_entry  (fus_prog_entry),
        .fus_prog_sensor (fus_prog_sensor),
        .fus_prog_bank   (fus_prog_bank),
        .fus_prog_swap   (fus_prog_swap),
        .fus_acc_start   (fus_acc_start),
        .fus_acc_sensor  (fus_acc_sensor),
        .fus_acc_bank    (fus_acc_bank),
        .fus_acc_reject  (fus_acc_reject),
        .fus_ldl_start   (fus_ldl_start),
        .fus_ldl_bank    (fus_ldl_bank),
        .fus_ldl_reject  (fus_ldl_reject),
        .fus_ldl_inverse (fus_ldl_inverse),
        .fus_held        (fus_held),
        .fus_status      (fus_status),
        .fus_degenerate  (fus_degenerate),
        .fus_dep_take    (fus_dep_take),
        .fus_dep_pitch   (fus_dep_pitch),
        .fus_twist_hold  (fus_twist_hold),
        .fus_vote_valid  (fus_vote_valid),
        .fus_vote_out    (fus_vote_out),
        .fus_relabel_valid(fus_relabel_valid),
        .fus_relabel_vel (fus_relabel_vel),
        .fus_pair_take   (fus_pair_take),
        .fus_pair_begin  (fus_pair_begin),
        .fus_pair_advance(fus_pair_advance),
        .fus_pair_suspect(fus_pair_suspect),
        .fus_sum_step    (fus_sum_step)
    );

    // Arithmetic engine
    hem_fusion_engine u_engine (
        .clk                (clk),
        .rst_n              (rst_n),
        .fus_prog_start     (fus_prog_start),
        .fus_prog_entry     (fus_prog_entry),
        .fus_prog_sensor    (fus_prog_sensor),
        .fus_prog_bank      (fus_prog_bank),
        .fus_prog_swap      (fus_prog_swap),
        .fus_acc_start      (fus_acc_start),
        .fus_acc_sensor     (fus_acc_sensor),
        .fus_acc_bank       (fus_acc_bank),
        .fus_acc_reject     (fus_acc_reject),
        .fus_clear          (fus_clear),
        .fus_clear_reject   (fus_clear_reject),
        .fus_relabel_clear  (frm_commit),
        .fus_capture        (ref_done && ref_sensor < reg_sensor_count),
        .fus_capture_sensor (ref_sensor),
        .ref_info           (ref_info),
        .ref_infovec        (ref_infovec),
        .reg_prior_speed    (reg_prior_speed),
        .reg_prior_yaw      (reg_prior_yaw),
        .reg_mount_x        (reg_mount_x),
        .reg_mount_y        (reg_mount_y),
        .reg_mount_z        (reg_mount_z),
        .reg_min_speed      (reg_min_speed),
        .reg_inlier_thr     (reg_inlier_thr),
        .fus_vx             (fus_vx),
        .fus_vy             (fus_vy),
        .fus_ldl_x          (fus_post_x),
        .fus_ldl_inverse_out(fus_twist_inverse),
        .fus_idle           (fus_idle),
        .fus_free           (fus_free),
        .fus_bank0          (fus_bank0),
        .fus_bank1          (fus_bank1),
        .fus_bank_reject    (fus_bank_reject),
        .fus_fb_speed       (fus_fb_speed),
        .fus_fb_yaw         (fus_fb_yaw),
        .fus_twist          (fus_twist),
        .fus_cov            (fus_cov),
        .fus_mon_error      (fus_mon_error),
        .fus_predict_vel    (fus_predict_vel)
    );

    // Solve engine, the twist from the group that won the prior vote
    assign fus_ldl_bank_value = fus_ldl_reject ? fus_bank_reject : fus_ldl_bank ? fus_bank1 : fus_bank0;
    assign fus_fallback = reg_prior_valid
        ? {{FW{1'b0}}, fus_fb_yaw, {FW{1'b0}}, {FW{1'b0}}, fus_fb_speed} : {(HEM_LDL_MAX_N * FW) {1'b0}};

    hem_ldl u_ldl (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_start   (fus_ldl_start),
        .in_n       (TWIST_N),
        .in_held    (fus_held),
        .in_inverse (fus_ldl_inverse),
        .ldl_rel_off(1'b0),
        .ldl_floor  ({FW{1'b0}}),
        .in_matrix  (fus_ldl_bank_value[0+:HEM_LDL_TRI*FW]),
        .in_rhs     (fus_ldl_bank_value[HEM_LDL_TRI*FW+:HEM_LDL_MAX_N*FW]),
        .in_fallback(fus_fallback),
        .out_ready  (fus_ldl_ready),
        .out_done   (fus_ldl_done),
        .out_x      (fus_ldl_x),
        .out_failed (fus_ldl_failed),
        .out_inverse(fus_ldl_inverse_out)
    );

    // Read the monitor's temporaries
    assign fus_mon_values = fus_mon_bank ? fus_bank1 : fus_bank0;
    assign fus_speed_square = fus_mon_values[13*FW+:FW];
    assign fus_floor_square = fus_mon_values[15*FW+:FW];
    assign fus_dot = fus_mon_values[16*FW+:FW];

    // Count only the failures of vx, vy and yaw rate, a failed vz or pitch rate keeps its fallback
    assign fus_open = (fus_ldl_failed & PREDICT_STATES) != NO_STATES;
    assign fus_predicted = reg_prior_valid || !fus_open;

    // Predict from the prior alone when the chosen sensors leave the twist open
    assign fus_post_x = fus_mon_prior ? fus_fallback : fus_twist_x;

    // Give the states of C their fallback and zero covariance while the twist is read out
    genvar state;
    genvar column;
    generate
        for (state = 0; state < HEM_LDL_MAX_N; state = state + 1) begin : g_hold_x
            assign fus_twist_x[state*FW+:FW] = fus_twist_hold && fus_dep_held[state]
                ? fus_fallback[state*FW+:FW] : fus_ldl_x[state*FW+:FW];
            for (column = state; column < HEM_LDL_MAX_N; column = column + 1) begin : g_hold_p
                localparam integer ENTRY = state * HEM_LDL_MAX_N - state * (state - 1) / 2 + column - state;
                assign fus_twist_inverse[ENTRY*FW+:FW] =
                    fus_twist_hold && (fus_dep_held[state] || fus_dep_held[column])
                    ? {FW{1'b0}} : fus_ldl_inverse_out[ENTRY*FW+:FW];
            end
        end
    endgenerate

    // Test the twist's states for a dependence on a failed rate
    // The temporaries are in the bank that did not give the twist.
    assign fus_dep_scratch = fus_ldl_reject ? fus_bank0 : fus_bank_reject;

    hem_fusion_depend u_depend (
        .clk            (clk),
        .rst_n          (rst_n),
        .fus_dep_clear  (frm_commit),
        .fus_dep_take   (fus_dep_take),
        .fus_dep_pitch  (fus_dep_pitch),
        .fus_dep_held_in(fus_held),
        .fus_dep_failed (fus_ldl_failed),
        .fus_dep_scratch(fus_dep_scratch),
        .fus_dep_sums   (fus_ldl_bank_value),
        .fus_dep_held   (fus_dep_held),
        .fus_dep_kept   (fus_dep_kept)
    );

    // Judge whether a relabel candidate's own velocity is the prediction turned by a small angle
    // The relabel program leaves its products in bank 0.
    assign fus_turned = hem_float_greater(fus_bank0[ENTRY_DOT*FW+:FW], {FW{1'b0}})
        && !hem_float_greater(fus_bank0[ENTRY_CROSS2*FW+:FW], fus_bank0[ENTRY_TURN_LIMIT*FW+:FW])
        && !hem_float_greater(fus_bank0[ENTRY_DIFF2*FW+:FW], fus_bank0[ENTRY_DIFF_LIMIT*FW+:FW]);

    // Name the reference of the candidate, vertical only when vz and pitch rate were solved
    assign fus_ref_pred = {
        fus_mon_values[ENTRY_PZ*FW+:FW], fus_mon_values[ENTRY_PY*FW+:FW], fus_mon_values[ENTRY_PX*FW+:FW]
    };
    assign fus_ref_kind = !fus_open ? CAL_KIND_SENSORS : reg_prior_valid ? CAL_KIND_PRIOR : CAL_KIND_NONE;
    assign fus_ref_open = fus_held | fus_ldl_failed;
    assign fus_ref_vert = !fus_open && reg_mode_3d && !fus_ref_open[STATE_VZ] && !fus_ref_open[STATE_PITCH];

    // Note a sensor that sees vertically
    assign fus_ref_vertical = ref_info[INFO_ZZ*FW+:HEM_FLT_MAG_W] != {HEM_FLT_MAG_W{1'b0}};

    // Keep the twist solve for the twist filter
    // The copies are taken at the solve's start and end, because the monitor reuses the banks and the engine.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_kf_info    <= {(HEM_LDL_TRI * FW) {1'b0}};
            fus_kf_infovec <= {(HEM_LDL_MAX_N * FW) {1'b0}};
            fus_kf_held    <= NO_STATES;
            fus_kf_failed  <= NO_STATES;
        end else begin
            if (fus_ldl_start && fus_ldl_inverse) begin
                fus_kf_info    <= fus_ldl_bank_value[0+:HEM_LDL_TRI*FW];
                fus_kf_infovec <= fus_ldl_bank_value[HEM_LDL_TRI*FW+:HEM_LDL_MAX_N*FW];
                fus_kf_held    <= fus_held;
            end
            if (fus_ldl_done && fus_ldl_inverse) begin
                fus_kf_failed <= fus_ldl_failed;
            end
        end
    end

    // Pairs, prediction sets and the update condition
    hem_fusion_pairs u_pairs (
        .clk             (clk),
        .rst_n           (rst_n),
        .reg_sensor_count(reg_sensor_count),
        .reg_prior_valid (reg_prior_valid),
        .fus_usable      (fus_usable),
        .fus_used_count  (fus_used_count),
        .fus_mon_flagged (fus_mon_flagged),
        .fus_mon_suspect (fus_mon_suspect),
        .fus_mon_bank    (fus_mon_bank),
        .fus_speed_square(fus_speed_square),
        .fus_floor_square(fus_floor_square),
        .fus_dot         (fus_dot),
        .fus_pair_take   (fus_pair_take),
        .fus_pair_begin  (fus_pair_begin),
        .fus_pair_advance(fus_pair_advance),
        .fus_pair_suspect(fus_pair_suspect),
        .fus_sum_step    (fus_sum_step),
        .fus_mon_run     (fus_mon_run),
        .fus_first_pair  (fus_first_pair),
        .fus_next_pair   (fus_next_pair),
        .fus_pair_left   (fus_pair_left),
        .fus_pair_sensor (fus_pair_sensor),
        .fus_pair_members(fus_pair_members),
        .fus_mon_last    (fus_mon_last),
        .fus_sum_sensor  (fus_sum_sensor),
        .fus_sum_bank    (fus_sum_bank),
        .fus_sum_member  (fus_sum_member),
        .fus_sums_done   (fus_sums_done),
        .fus_fast        (fus_fast),
        .fus_ahead       (fus_ahead)
    );

    // Averages, candidates, suspect, read-outs and misalignment
    hem_fusion_monitor u_monitor (
        .clk             (clk),
        .rst_n           (rst_n),
        .fus_yaw_check   (fus_yaw_check),
        .reg_mount_yaw   (reg_mount_yaw),
        .reg_sensor_count(reg_sensor_count),
        .reg_alpha_shift (reg_alpha_shift),
        .reg_monitor_thr (reg_monitor_thr),
        .reg_cal_en      (reg_cal_en),
        .reg_cal_clear   (reg_cal_clear),
        .fus_mon_start   (fus_mon_start),
        .fus_mon_usable  (fus_usable),
        .fus_mon_update  (fus_mon_update),
        .fus_mon_write   (fus_mon_write),
        .fus_mon_sensor  (fus_mon_sensor),
        .fus_mon_left    (fus_mon_left),
        .fus_mon_valid   (fus_mon_valid),
        .fus_mon_error   (fus_mon_error),
        .fus_mon_choose  (fus_mon_choose),
        .fus_mon_publish (fus_mon_publish),
        .fus_mon_busy    (fus_mon_busy),
        .fus_mon_suspect (fus_mon_suspect),
        .fus_mon_flagged (fus_mon_flagged),
        .fus_mon_moved   (fus_mon_moved),
        .fus_mon_done    (fus_done),
        .fus_yaw_err     (fus_yaw_err),
        .fus_misaligned  (fus_misaligned)
    );

    // References of the candidates without the suspect, cleared when the next monitor begins
    hem_fusion_ref u_ref (
        .clk           (clk),
        .rst_n         (rst_n),
        .fus_ref_clear (fus_pair_begin),
        .fus_mon_update(fus_mon_update),
        .fus_mon_write (fus_mon_write),
        .fus_mon_sensor(fus_mon_sensor),
        .fus_mon_left  (fus_mon_left),
        .fus_ref_pred  (fus_ref_pred),
        .fus_ref_kind  (fus_ref_kind),
        .fus_ref_vert  (fus_ref_vert),
        .fus_cal_pred  (fus_cal_pred),
        .fus_cal_kind  (fus_cal_kind),
        .fus_cal_vert  (fus_cal_vert)
    );

endmodule
