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

    localparam integer S = HEM_SENSORS;
    localparam integer BANKS = 2;
    localparam integer FW = HEM_FLT_W;
    localparam integer WORD_W = HEM_TWIST_WORD_W;
    localparam integer ENTRIES = 20;
    localparam integer TWIST_W = HEM_TWIST_STATES * WORD_W;
    localparam integer COV_W = HEM_TWIST_TRI * WORD_W;
    localparam integer BANK_W = ENTRIES * FW;
    localparam [HEM_LDL_N_W-1:0] TWIST_N = 3'd5;
    localparam [HEM_LDL_MAX_N-1:0] HELD_2D = 5'b10100;
    localparam [HEM_LDL_MAX_N-1:0] NO_STATES = 5'b00000;
    localparam [HEM_LDL_MAX_N-1:0] PREDICT_STATES = 5'b01011;
    localparam integer INFO_ZZ = 5;
    localparam integer STATE_VZ = 2;
    localparam integer STATE_PITCH = 4;
    localparam integer ENTRY_PZ = 10;
    localparam integer ENTRY_PX = 11;
    localparam integer ENTRY_PY = 12;
    localparam integer COUNT_W = HEM_SENSOR_W;

    // Sequencer states
    localparam integer STATE_W = 5;
    localparam [STATE_W-1:0] ST_IDLE = 5'd0;
    localparam [STATE_W-1:0] ST_SETUP = 5'd1;
    localparam [STATE_W-1:0] ST_COLLECT = 5'd2;
    localparam [STATE_W-1:0] ST_CONTRIB = 5'd3;
    localparam [STATE_W-1:0] ST_FUSE_ADD = 5'd4;
    localparam [STATE_W-1:0] ST_SOLVE = 5'd5;
    localparam [STATE_W-1:0] ST_SUMS = 5'd6;
    localparam [STATE_W-1:0] ST_WAIT_TWIST = 5'd7;
    localparam [STATE_W-1:0] ST_CONVERT = 5'd8;
    localparam [STATE_W-1:0] ST_MON_SOLVE = 5'd9;
    localparam [STATE_W-1:0] ST_WAIT_MON = 5'd10;
    localparam [STATE_W-1:0] ST_POST = 5'd11;
    localparam [STATE_W-1:0] ST_RECIP = 5'd12;
    localparam [STATE_W-1:0] ST_NEXT = 5'd13;
    localparam [STATE_W-1:0] ST_PUBLISH = 5'd14;
    localparam [STATE_W-1:0] ST_DONE = 5'd15;
    localparam [STATE_W-1:0] ST_CHOOSE = 5'd16;
    localparam [STATE_W-1:0] ST_SUSPECT = 5'd17;
    localparam [STATE_W-1:0] ST_UPDATE = 5'd18;

    input wire clk;
    input wire rst_n;
    input wire frm_commit;

    // Active configuration
    input wire reg_mode_3d;
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire reg_prior_valid;
    input wire [HEM_VEL_W-1:0] reg_prior_speed;
    input wire [HEM_VEL_W-1:0] reg_prior_yaw;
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
    // The vertical component of the refined velocity is not used by the monitor
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [HEM_VEL3_W-1:0] ref_vel;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [HEM_REF_TRI*FW-1:0] ref_info;
    input wire [HEM_REF_STATES*FW-1:0] ref_infovec;

    // Results
    output wire fus_done;
    output wire [TWIST_W-1:0] fus_twist;
    output wire [COV_W-1:0] fus_cov;
    output reg [WORD_W-1:0] fus_status;
    output reg fus_degenerate;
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

    // Sequencer
    reg  [          STATE_W-1:0] fus_state;
    reg  [          STATE_W-1:0] fus_sums_return;
    reg                          fus_yaw_check;
    reg  [                S-1:0] fus_arrived;
    reg  [                S-1:0] fus_usable;
    reg  [                S-1:0] fus_vertical;
    wire                         fus_ref_vertical;
    wire [(1<<HEM_SENSOR_W)-1:0] fus_arrived_pad;
    wire [(1<<HEM_SENSOR_W)-1:0] fus_usable_pad;
    reg  [      S*HEM_VEL_W-1:0] fus_vx;
    reg  [      S*HEM_VEL_W-1:0] fus_vy;
    reg  [     HEM_SENSOR_W-1:0] fus_next;
    reg  [            BANKS-1:0] fus_clear;

    // Monitor sequence
    wire                         fus_mon_run;
    reg  [     HEM_SENSOR_W-1:0] fus_mon_sensor;
    reg  [     HEM_SENSOR_W-1:0] fus_mon_left;
    reg                          fus_mon_bank;
    reg                          fus_mon_more;
    reg                          fus_mon_swap;
    reg  [     HEM_SENSOR_W-1:0] fus_upd_index;
    reg                          fus_mon_start;
    reg                          fus_mon_update;
    reg                          fus_mon_write;
    reg                          fus_mon_valid;
    reg                          fus_mon_choose;
    wire [    HEM_YAW_ERR_W-1:0] fus_mon_error;
    reg                          fus_mon_publish;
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
    reg                          fus_prog_start;
    reg  [         FUS_PC_W-1:0] fus_prog_entry;
    reg  [     HEM_SENSOR_W-1:0] fus_prog_sensor;
    reg                          fus_prog_bank;
    reg                          fus_acc_start;
    reg  [     HEM_SENSOR_W-1:0] fus_acc_sensor;
    reg                          fus_acc_bank;
    wire                         fus_idle;
    wire                         fus_free;

    // Solve engine
    reg                          fus_ldl_start;
    reg                          fus_ldl_bank;
    reg                          fus_ldl_inverse;
    reg                          fus_ldl_seen;
    wire                         fus_ldl_ready;
    wire                         fus_ldl_done;
    wire [ HEM_LDL_MAX_N*FW-1:0] fus_ldl_x;
    wire [    HEM_LDL_MAX_N-1:0] fus_ldl_failed;
    wire [   HEM_LDL_TRI*FW-1:0] fus_ldl_inverse_out;
    wire [           BANK_W-1:0] fus_bank0;
    wire [           BANK_W-1:0] fus_bank1;
    wire [           BANK_W-1:0] fus_ldl_bank_value;
    wire [               FW-1:0] fus_fb_speed;
    wire [               FW-1:0] fus_fb_yaw;
    wire [ HEM_LDL_MAX_N*FW-1:0] fus_fallback;
    wire [ HEM_LDL_MAX_N*FW-1:0] fus_post_x;
    reg  [    HEM_LDL_MAX_N-1:0] fus_held;
    wire [    HEM_LDL_MAX_N-1:0] fus_twist_held;
    wire [    HEM_LDL_MAX_N-1:0] fus_others_held;
    wire [    HEM_LDL_MAX_N-1:0] fus_fixed;

    // Monitor decision
    wire [               FW-1:0] fus_speed_square;
    wire [               FW-1:0] fus_floor_square;
    wire [               FW-1:0] fus_dot;
    wire                         fus_fast;
    wire                         fus_ahead;
    wire                         fus_predicted;
    wire                         fus_open;
    reg                          fus_mon_prior;
    wire [          COUNT_W-1:0] fus_used_count;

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

    // Arithmetic engine
    hem_fusion_engine u_engine (
        .clk                (clk),
        .rst_n              (rst_n),
        .fus_prog_start     (fus_prog_start),
        .fus_prog_entry     (fus_prog_entry),
        .fus_prog_sensor    (fus_prog_sensor),
        .fus_prog_bank      (fus_prog_bank),
        .fus_acc_start      (fus_acc_start),
        .fus_acc_sensor     (fus_acc_sensor),
        .fus_acc_bank       (fus_acc_bank),
        .fus_clear          (fus_clear),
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
        .fus_vx             (fus_vx),
        .fus_vy             (fus_vy),
        .fus_ldl_x          (fus_post_x),
        .fus_ldl_inverse_out(fus_ldl_inverse_out),
        .fus_idle           (fus_idle),
        .fus_free           (fus_free),
        .fus_bank0          (fus_bank0),
        .fus_bank1          (fus_bank1),
        .fus_fb_speed       (fus_fb_speed),
        .fus_fb_yaw         (fus_fb_yaw),
        .fus_twist          (fus_twist),
        .fus_cov            (fus_cov),
        .fus_mon_error      (fus_mon_error)
    );

    // Solve engine
    assign fus_ldl_bank_value = fus_ldl_bank ? fus_bank1 : fus_bank0;
    assign fus_fallback = reg_prior_valid
        ? {{FW{1'b0}}, fus_fb_yaw, {FW{1'b0}}, {FW{1'b0}}, fus_fb_speed} : {(HEM_LDL_MAX_N * FW) {1'b0}};

    // Hold vz and pitch rate in 2-D, and in 3-D when no sensor of the sum sees vertically
    assign fus_twist_held = reg_mode_3d && (|(fus_usable & fus_vertical)) ? NO_STATES : HELD_2D;
    assign fus_others_held = reg_mode_3d && (|(fus_vertical & fus_pair_members)) ? NO_STATES : HELD_2D;
    assign fus_fixed = fus_ldl_failed | (reg_mode_3d ? fus_held : NO_STATES);

    hem_ldl u_ldl (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_start   (fus_ldl_start),
        .in_n       (TWIST_N),
        .in_held    (fus_held),
        .in_inverse (fus_ldl_inverse),
        .ldl_rel_off(1'b0),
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
    assign fus_post_x = fus_mon_prior ? fus_fallback : fus_ldl_x;

    // Name the reference of the candidate, vertical only when vz and pitch rate were solved
    assign fus_ref_pred = {
        fus_mon_values[ENTRY_PZ*FW+:FW], fus_mon_values[ENTRY_PY*FW+:FW], fus_mon_values[ENTRY_PX*FW+:FW]
    };
    assign fus_ref_kind = !fus_open ? CAL_KIND_SENSORS : reg_prior_valid ? CAL_KIND_PRIOR : CAL_KIND_NONE;
    assign fus_ref_open = fus_held | fus_ldl_failed;
    assign fus_ref_vert = !fus_open && reg_mode_3d && !fus_ref_open[STATE_VZ] && !fus_ref_open[STATE_PITCH];

    // Collect the refiner results of the frame
    assign fus_ref_vertical = ref_info[INFO_ZZ*FW+:HEM_FLT_MAG_W] != {HEM_FLT_MAG_W{1'b0}};

    genvar sensor;
    generate
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin : g_collect
            localparam integer INDEX = sensor;
            localparam [HEM_SENSOR_W-1:0] SENSOR = INDEX[HEM_SENSOR_W-1:0];

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    fus_arrived[sensor] <= 1'b0;
                    fus_usable[sensor] <= 1'b0;
                    fus_vertical[sensor] <= 1'b0;
                    fus_vx[sensor*HEM_VEL_W+:HEM_VEL_W] <= {HEM_VEL_W{1'b0}};
                    fus_vy[sensor*HEM_VEL_W+:HEM_VEL_W] <= {HEM_VEL_W{1'b0}};
                end else if (frm_commit) begin
                    fus_arrived[sensor]  <= 1'b0;
                    fus_usable[sensor]   <= 1'b0;
                    fus_vertical[sensor] <= 1'b0;
                end else if (ref_done && ref_sensor == SENSOR && SENSOR < reg_sensor_count) begin
                    fus_arrived[sensor] <= 1'b1;
                    fus_usable[sensor] <= ref_usable;
                    fus_vertical[sensor] <= fus_ref_vertical;
                    fus_vx[sensor*HEM_VEL_W+:HEM_VEL_W] <= ref_vel[0+:HEM_VEL_W];
                    fus_vy[sensor*HEM_VEL_W+:HEM_VEL_W] <= ref_vel[HEM_VEL_W+:HEM_VEL_W];
                end
            end
        end
    endgenerate

    // Pad the masks to every sensor number
    assign fus_arrived_pad = {{((1 << HEM_SENSOR_W) - S) {1'b0}}, fus_arrived};
    assign fus_usable_pad  = {{((1 << HEM_SENSOR_W) - S) {1'b0}}, fus_usable};

    // Sequence the frame
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_state       <= ST_IDLE;
            fus_sums_return <= ST_IDLE;
            fus_yaw_check   <= 1'b0;
            fus_next        <= {HEM_SENSOR_W{1'b0}};
            fus_mon_sensor  <= {HEM_SENSOR_W{1'b0}};
            fus_mon_left    <= {HEM_SENSOR_W{1'b0}};
            fus_mon_bank    <= 1'b0;
            fus_mon_more    <= 1'b0;
            fus_mon_swap    <= 1'b0;
            fus_upd_index   <= {HEM_SENSOR_W{1'b0}};
            fus_mon_start   <= 1'b0;
            fus_mon_update  <= 1'b0;
            fus_mon_write   <= 1'b0;
            fus_mon_valid   <= 1'b0;
            fus_mon_choose  <= 1'b0;
            fus_mon_publish <= 1'b0;
            fus_mon_prior   <= 1'b0;
            fus_clear       <= 2'b00;
            fus_prog_start  <= 1'b0;
            fus_prog_entry  <= {FUS_PC_W{1'b0}};
            fus_prog_sensor <= {HEM_SENSOR_W{1'b0}};
            fus_prog_bank   <= 1'b0;
            fus_acc_start   <= 1'b0;
            fus_acc_sensor  <= {HEM_SENSOR_W{1'b0}};
            fus_acc_bank    <= 1'b0;
            fus_ldl_start   <= 1'b0;
            fus_ldl_bank    <= 1'b0;
            fus_ldl_inverse <= 1'b0;
            fus_ldl_seen    <= 1'b0;
            fus_held        <= NO_STATES;
            fus_status      <= {WORD_W{1'b0}};
            fus_degenerate  <= 1'b0;
        end else begin
            fus_yaw_check   <= frm_commit;
            fus_mon_start   <= 1'b0;
            fus_mon_update  <= 1'b0;
            fus_mon_choose  <= 1'b0;
            fus_mon_publish <= 1'b0;
            fus_clear       <= 2'b00;
            fus_ldl_start   <= 1'b0;

            fus_prog_start  <= 1'b0;
            fus_acc_start   <= 1'b0;

            // Note the end of a solve
            if (fus_ldl_done) begin
                fus_ldl_seen <= 1'b1;
            end

            if (frm_commit) begin
                fus_state     <= ST_SETUP;
                fus_next      <= {HEM_SENSOR_W{1'b0}};
                fus_clear     <= 2'b01;
                fus_mon_prior <= 1'b0;
            end else begin
                case (fus_state)
                    ST_SETUP: begin
                        if (fus_idle) begin
                            fus_prog_start  <= 1'b1;
                            fus_prog_entry  <= P_SETUP;
                            fus_prog_sensor <= {HEM_SENSOR_W{1'b0}};
                            fus_prog_bank   <= 1'b1;
                            fus_state       <= ST_COLLECT;
                        end
                    end

                    // Form each sensor's contribution and add it to the twist sums
                    ST_COLLECT: begin
                        if (fus_idle) begin
                            if (fus_next == reg_sensor_count) begin
                                fus_state <= ST_SOLVE;
                            end else if (fus_arrived_pad[fus_next]) begin
                                if (fus_usable_pad[fus_next]) begin
                                    fus_prog_start  <= 1'b1;
                                    fus_prog_entry  <= P_CONTRIB;
                                    fus_prog_sensor <= fus_next;
                                    fus_prog_bank   <= 1'b1;
                                    fus_state       <= ST_CONTRIB;
                                end else begin
                                    fus_next <= fus_next + {{(HEM_SENSOR_W - 1) {1'b0}}, 1'b1};
                                end
                            end
                        end
                    end
                    ST_CONTRIB: begin
                        if (fus_idle) begin
                            fus_acc_start  <= 1'b1;
                            fus_acc_sensor <= fus_next;
                            fus_acc_bank   <= 1'b0;
                            fus_state      <= ST_FUSE_ADD;
                        end
                    end
                    ST_FUSE_ADD: begin
                        if (fus_idle) begin
                            fus_next  <= fus_next + {{(HEM_SENSOR_W - 1) {1'b0}}, 1'b1};
                            fus_state <= ST_COLLECT;
                        end
                    end

                    // Solve the twist, and meanwhile sum the first pair's prediction set
                    ST_SOLVE: begin
                        if (fus_ldl_ready) begin
                            fus_ldl_start   <= 1'b1;
                            fus_ldl_seen    <= 1'b0;
                            fus_ldl_bank    <= 1'b0;
                            fus_ldl_inverse <= 1'b1;
                            fus_held        <= fus_twist_held;
                            fus_sums_return <= ST_WAIT_TWIST;
                            fus_mon_start   <= fus_mon_run;
                            fus_mon_bank    <= 1'b1;
                            fus_mon_more    <= fus_mon_run && fus_first_pair;
                            if (fus_mon_run && fus_first_pair) begin
                                fus_clear <= 2'b10;
                                fus_state <= ST_SUMS;
                            end else begin
                                fus_state <= ST_WAIT_TWIST;
                            end
                        end
                    end

                    // Sum the members of a prediction set into a free bank
                    ST_SUMS: begin
                        if (fus_free) begin
                            if (fus_sums_done) begin
                                fus_state <= fus_sums_return;
                            end else if (fus_sum_member) begin
                                fus_acc_start  <= 1'b1;
                                fus_acc_sensor <= fus_sum_sensor;
                                fus_acc_bank   <= fus_sum_bank;
                            end
                        end
                    end
                    ST_WAIT_TWIST: begin
                        if (fus_ldl_seen && fus_idle) begin
                            fus_degenerate <= fus_fixed != NO_STATES;
                            fus_status <= {WORD_W{1'b0}};
                            fus_status[TWS_VALID_BIT] <= fus_used_count != {COUNT_W{1'b0}};
                            fus_status[TWS_FIT3D_BIT] <= reg_mode_3d;
                            fus_status[TWS_COUNT_MSB:TWS_COUNT_LSB] <= reg_sensor_count;
                            fus_status[TWS_FUSED_MSB:TWS_FUSED_LSB] <= fus_used_count;
                            fus_status[TWS_FIXED_MSB:TWS_FIXED_LSB] <= fus_fixed;
                            fus_prog_start <= 1'b1;
                            fus_prog_entry <= P_CONVERT;
                            fus_state <= ST_CONVERT;
                        end
                    end
                    ST_CONVERT: begin
                        if (fus_idle) begin
                            if (!fus_mon_run) begin
                                fus_state <= ST_PUBLISH;
                            end else begin
                                fus_state <= fus_mon_more ? ST_MON_SOLVE : ST_CHOOSE;
                            end
                        end
                    end

                    // Solve the set in the bank, and meanwhile sum the next pair's set
                    // The set of a pair is the same for either of its sensors, so one solve serves both.
                    ST_MON_SOLVE: begin
                        if (fus_ldl_ready && fus_idle) begin
                            fus_ldl_start   <= 1'b1;
                            fus_ldl_seen    <= 1'b0;
                            fus_ldl_bank    <= fus_mon_bank;
                            fus_ldl_inverse <= 1'b0;
                            fus_held        <= fus_others_held;
                            fus_sums_return <= ST_WAIT_MON;
                            fus_mon_sensor  <= fus_pair_sensor;
                            fus_mon_left    <= fus_pair_left;
                            fus_mon_swap    <= !fus_mon_last;
                            fus_mon_more    <= fus_next_pair;
                            if (fus_next_pair) begin
                                fus_clear <= fus_mon_bank ? 2'b01 : 2'b10;
                                fus_state <= ST_SUMS;
                            end else begin
                                fus_state <= ST_WAIT_MON;
                            end
                        end
                    end
                    ST_WAIT_MON: begin
                        if (fus_ldl_seen && fus_idle) begin
                            fus_prog_start  <= 1'b1;
                            fus_prog_entry  <= P_POST;
                            fus_prog_sensor <= fus_mon_sensor;
                            fus_prog_bank   <= fus_mon_bank;
                            fus_mon_prior   <= reg_prior_valid && fus_open;
                            fus_state       <= ST_POST;
                        end
                    end

                    // Hand the candidate error, or its absence, to the monitor
                    ST_POST: begin
                        if (fus_idle) begin
                            if (fus_predicted && fus_fast && fus_ahead) begin
                                fus_prog_start <= 1'b1;
                                fus_prog_entry <= P_RECIP;
                                fus_state    <= ST_RECIP;
                            end else begin
                                fus_mon_update <= 1'b1;
                                fus_mon_write  <= 1'b0;
                                fus_mon_valid  <= 1'b0;
                                fus_state      <= ST_NEXT;
                            end
                        end
                    end
                    ST_RECIP: begin
                        if (fus_idle) begin
                            fus_mon_update <= 1'b1;
                            fus_mon_write  <= 1'b0;
                            fus_mon_valid  <= 1'b1;
                            fus_state      <= ST_NEXT;
                        end
                    end
                    ST_NEXT: begin
                        fus_mon_prior <= 1'b0;
                        if (fus_mon_swap) begin
                            fus_mon_swap   <= 1'b0;
                            fus_mon_sensor <= fus_mon_left;
                            fus_mon_left   <= fus_mon_sensor;
                            fus_state      <= ST_WAIT_MON;
                        end else if (fus_mon_more) begin
                            fus_mon_bank <= !fus_mon_bank;
                            fus_state    <= ST_MON_SOLVE;
                        end else if (!fus_mon_last) begin
                            fus_state <= ST_CHOOSE;
                        end else begin
                            fus_upd_index <= {HEM_SENSOR_W{1'b0}};
                            fus_state     <= ST_UPDATE;
                        end
                    end

                    // Choose the suspect once every candidate is scored, then sum its own set
                    ST_CHOOSE: begin
                        if (!fus_mon_busy) begin
                            fus_mon_choose <= 1'b1;
                            fus_state      <= ST_SUSPECT;
                        end
                    end
                    ST_SUSPECT: begin
                        if (!fus_mon_busy) begin
                            fus_mon_bank <= !fus_mon_bank;
                            fus_clear <= fus_mon_bank ? 2'b01 : 2'b10;
                            fus_sums_return <= ST_MON_SOLVE;
                            fus_state <= ST_SUMS;
                        end
                    end

                    // Write every usable sensor's average from its candidate without the suspect
                    ST_UPDATE: begin
                        if (fus_upd_index == reg_sensor_count) begin
                            fus_state <= ST_PUBLISH;
                        end else begin
                            fus_upd_index  <= fus_upd_index + {{(HEM_SENSOR_W - 1) {1'b0}}, 1'b1};
                            fus_mon_update <= fus_usable_pad[fus_upd_index];
                            fus_mon_write  <= 1'b1;
                            fus_mon_sensor <= fus_upd_index;
                        end
                    end

                    // Round the averages and hand over the results
                    ST_PUBLISH: begin
                        if (!fus_mon_busy) begin
                            fus_mon_publish <= 1'b1;
                            fus_state       <= ST_DONE;
                        end
                    end
                    ST_DONE: begin
                        if (fus_done) begin
                            fus_state <= ST_IDLE;
                        end
                    end
                    default: begin
                        fus_state <= ST_IDLE;
                    end
                endcase
            end
        end
    end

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

    // Steps that move the pair, its prediction set or the summing position
    assign fus_pair_take = !frm_commit && fus_state == ST_COLLECT && fus_idle && fus_next == reg_sensor_count;
    assign fus_pair_begin = !frm_commit && fus_state == ST_SOLVE && fus_ldl_ready;
    assign fus_pair_advance = !frm_commit && fus_state == ST_MON_SOLVE && fus_ldl_ready && fus_idle && fus_next_pair;
    assign fus_pair_suspect = !frm_commit && fus_state == ST_SUSPECT && !fus_mon_busy;
    assign fus_sum_step = !frm_commit && fus_state == ST_SUMS && fus_free && !fus_sums_done;

    // Pairs, prediction sets and the update condition
    hem_fusion_pairs u_pairs (
        .clk             (clk),
        .rst_n           (rst_n),
        .reg_sensor_count(reg_sensor_count),
        .reg_prior_valid (reg_prior_valid),
        .fus_usable      (fus_usable),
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
