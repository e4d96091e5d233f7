// Fusion sequencer

module hem_fusion_seq (
    clk,
    rst_n,
    frm_commit,
    reg_mode_3d,
    reg_sensor_count,
    reg_prior_valid,
    ref_done,
    ref_sensor,
    ref_usable,
    ref_vel,
    ref_prior_rej,
    ref_prior_conf,
    ref_best_valid,
    ref_best_vel,
    fus_ref_vertical,
    fus_idle,
    fus_free,
    fus_ldl_ready,
    fus_ldl_done,
    fus_ldl_failed,
    fus_dep_held,
    fus_dep_kept,
    fus_turned,
    fus_predict_vel,
    fus_open,
    fus_predicted,
    fus_fast,
    fus_ahead,
    fus_used_count,
    fus_mon_run,
    fus_first_pair,
    fus_next_pair,
    fus_pair_left,
    fus_pair_sensor,
    fus_pair_members,
    fus_mon_last,
    fus_sum_sensor,
    fus_sum_bank,
    fus_sum_member,
    fus_sums_done,
    fus_mon_busy,
    fus_done,
    fus_usable,
    fus_vx,
    fus_vy,
    fus_yaw_check,
    fus_mon_start,
    fus_mon_update,
    fus_mon_write,
    fus_mon_sensor,
    fus_mon_left,
    fus_mon_valid,
    fus_mon_bank,
    fus_mon_choose,
    fus_mon_publish,
    fus_mon_prior,
    fus_clear,
    fus_clear_reject,
    fus_prog_start,
    fus_prog_entry,
    fus_prog_sensor,
    fus_prog_bank,
    fus_prog_swap,
    fus_acc_start,
    fus_acc_sensor,
    fus_acc_bank,
    fus_acc_reject,
    fus_ldl_start,
    fus_ldl_bank,
    fus_ldl_reject,
    fus_ldl_inverse,
    fus_held,
    fus_status,
    fus_degenerate,
    fus_dep_take,
    fus_dep_pitch,
    fus_twist_hold,
    fus_vote_valid,
    fus_vote_out,
    fus_relabel_valid,
    fus_relabel_vel,
    fus_pair_take,
    fus_pair_begin,
    fus_pair_advance,
    fus_pair_suspect,
    fus_sum_step
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_fusion_program.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer BANKS = 2;
    localparam integer WORD_W = HEM_TWIST_WORD_W;
    localparam [HEM_LDL_MAX_N-1:0] HELD_2D = 5'b10100;
    localparam [HEM_LDL_MAX_N-1:0] NO_STATES = 5'b00000;
    localparam integer COUNT_W = HEM_SENSOR_W;
    localparam integer RELABEL_W = S * HEM_VEL3_W;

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
    localparam [STATE_W-1:0] ST_DEPEND = 5'd19;
    localparam [STATE_W-1:0] ST_RELABEL = 5'd20;
    localparam integer STATE_YAW = 3;
    localparam integer STATE_PITCH = 4;

    input wire clk;
    input wire rst_n;
    input wire frm_commit;

    // Active configuration
    input wire reg_mode_3d;
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire reg_prior_valid;

    // Refiner results
    input wire ref_done;
    input wire [HEM_SENSOR_W-1:0] ref_sensor;
    input wire ref_usable;
    input wire [HEM_VEL3_W-1:0] ref_vel;
    input wire ref_prior_rej;
    input wire ref_prior_conf;
    input wire ref_best_valid;
    input wire [HEM_VEL3_W-1:0] ref_best_vel;
    input wire fus_ref_vertical;

    // Engines
    input wire fus_idle;
    input wire fus_free;
    input wire fus_ldl_ready;
    input wire fus_ldl_done;
    input wire [HEM_LDL_MAX_N-1:0] fus_ldl_failed;

    // Dependence test
    input wire [HEM_LDL_MAX_N-1:0] fus_dep_held;
    input wire [HEM_LDL_MAX_N-1:0] fus_dep_kept;

    // Relabel candidate
    input wire fus_turned;
    input wire [RELABEL_W-1:0] fus_predict_vel;

    // Monitor decision
    input wire fus_open;
    input wire fus_predicted;
    input wire fus_fast;
    input wire fus_ahead;

    // Pairs and prediction sets
    output wire [COUNT_W-1:0] fus_used_count;
    input wire fus_mon_run;
    input wire fus_first_pair;
    input wire fus_next_pair;
    input wire [HEM_SENSOR_W-1:0] fus_pair_left;
    input wire [HEM_SENSOR_W-1:0] fus_pair_sensor;
    input wire [S-1:0] fus_pair_members;
    input wire fus_mon_last;
    input wire [HEM_SENSOR_W-1:0] fus_sum_sensor;
    input wire fus_sum_bank;
    input wire fus_sum_member;
    input wire fus_sums_done;

    // Monitor
    input wire fus_mon_busy;
    input wire fus_done;

    // Collected results
    output reg [S-1:0] fus_usable;
    output wire [S*HEM_VEL_W-1:0] fus_vx;
    output wire [S*HEM_VEL_W-1:0] fus_vy;

    // Monitor requests
    output reg fus_yaw_check;
    output reg fus_mon_start;
    output reg fus_mon_update;
    output reg fus_mon_write;
    output reg [HEM_SENSOR_W-1:0] fus_mon_sensor;
    output reg [HEM_SENSOR_W-1:0] fus_mon_left;
    output reg fus_mon_valid;
    output reg fus_mon_bank;
    output reg fus_mon_choose;
    output reg fus_mon_publish;
    output reg fus_mon_prior;

    // Engine requests
    output reg [BANKS-1:0] fus_clear;
    output reg fus_clear_reject;
    output reg fus_prog_start;
    output reg [FUS_PC_W-1:0] fus_prog_entry;
    output reg [HEM_SENSOR_W-1:0] fus_prog_sensor;
    output reg fus_prog_bank;
    output reg fus_prog_swap;
    output reg fus_acc_start;
    output reg [HEM_SENSOR_W-1:0] fus_acc_sensor;
    output reg fus_acc_bank;
    output reg fus_acc_reject;

    // Solve requests
    output reg fus_ldl_start;
    output reg fus_ldl_bank;
    output reg fus_ldl_reject;
    output reg fus_ldl_inverse;
    output reg [HEM_LDL_MAX_N-1:0] fus_held;

    // Twist status
    output reg [WORD_W-1:0] fus_status;
    output reg fus_degenerate;

    // Dependence test and the states it holds in the twist
    output wire fus_dep_take;
    output reg fus_dep_pitch;
    output reg fus_twist_hold;

    // Relabel set and velocities
    output reg fus_vote_valid;
    output reg [S-1:0] fus_vote_out;
    output reg fus_relabel_valid;
    output reg [RELABEL_W-1:0] fus_relabel_vel;

    // Pair steps
    output wire fus_pair_take;
    output wire fus_pair_begin;
    output wire fus_pair_advance;
    output wire fus_pair_suspect;
    output wire fus_sum_step;

    // Sequencer
    reg  [          STATE_W-1:0] fus_state;
    reg  [          STATE_W-1:0] fus_sums_return;
    reg  [                S-1:0] fus_arrived;
    reg  [                S-1:0] fus_vertical;
    reg  [                S-1:0] fus_rejected;
    reg  [                S-1:0] fus_confirmed;
    reg  [                S-1:0] fus_fitted;
    reg  [        RELABEL_W-1:0] fus_own_vel;
    reg                          fus_vote_reject;
    wire [                S-1:0] fus_members;
    wire [          COUNT_W-1:0] fus_member_count;
    wire [          COUNT_W-1:0] fus_reject_count;
    wire [            COUNT_W:0] fus_confirm_twice;
    wire [(1<<HEM_SENSOR_W)-1:0] fus_rejected_pad;
    wire [(1<<HEM_SENSOR_W)-1:0] fus_arrived_pad;
    wire [(1<<HEM_SENSOR_W)-1:0] fus_usable_pad;
    reg  [     HEM_SENSOR_W-1:0] fus_next;
    reg                          fus_mon_more;
    reg                          fus_mon_swap;
    reg  [     HEM_SENSOR_W-1:0] fus_upd_index;
    reg                          fus_ldl_seen;
    wire [    HEM_LDL_MAX_N-1:0] fus_twist_held;
    wire [    HEM_LDL_MAX_N-1:0] fus_others_held;
    wire [    HEM_LDL_MAX_N-1:0] fus_fixed;
    wire                         fus_dep_start;
    reg                          fus_dep_done;
    wire [                S-1:0] fus_left_out;
    wire                         fus_low_open;
    wire [                S-1:0] fus_low_set;
    reg  [                S-1:0] fus_relabel_left;
    reg  [                S-1:0] fus_relabel_pick;
    reg                          fus_relabel_run;
    reg  [                S-1:0] fus_relabel_set;
    reg  [                S-1:0] fus_relabel_own;
    wire                         fus_pick_left_out;
    wire [        RELABEL_W-1:0] fus_relabel_next;

    // Count the usable sensors and the prior vote
    // The vote is registered. The last sensor's flags settle at least two cycles ahead of ST_SOLVE.
    assign fus_used_count = popcount(fus_usable);
    assign fus_reject_count = popcount(fus_usable & fus_rejected);
    assign fus_confirm_twice = {popcount(fus_usable & fus_confirmed), 1'b0};
    assign fus_members = fus_usable & (fus_vote_reject ? fus_rejected : ~fus_rejected);
    assign fus_member_count = popcount(fus_members);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_vote_reject <= 1'b0;
        end else begin
            fus_vote_reject <= {1'b0, fus_reject_count} > fus_confirm_twice;
        end
    end

    // Hold vz and pitch rate in 2-D, and in 3-D when no sensor of the twist sees vertically
    assign fus_twist_held = reg_mode_3d && (|(fus_members & fus_vertical)) ? NO_STATES : HELD_2D;
    assign fus_others_held = reg_mode_3d && (|(fus_vertical & fus_pair_members)) ? NO_STATES : HELD_2D;
    assign fus_fixed = fus_ldl_failed | fus_dep_held | (reg_mode_3d ? fus_held : NO_STATES);

    // Test the dependence on a failed yaw or pitch rate only without a prior
    assign fus_dep_start = !fus_dep_done && !reg_prior_valid
        && (fus_ldl_failed[STATE_YAW] || fus_ldl_failed[STATE_PITCH]);

    // Take the sensors of the group left out, and the sensors labeled against the prior
    // Those labeled against the prior are candidates only when the twist has a sensor and does not come
    // from a reject group that no sensor confirms.
    assign fus_left_out = fus_usable & ~fus_members;
    assign fus_low_open = reg_prior_valid && fus_member_count != {COUNT_W{1'b0}}
        && (!fus_vote_reject || (fus_usable & fus_confirmed) != {S{1'b0}});
    assign fus_low_set = fus_low_open ? fus_fitted & ~fus_usable & ~fus_rejected : {S{1'b0}};
    assign fus_pick_left_out = (fus_relabel_pick & fus_left_out) != {S{1'b0}};

    genvar sensor;
    generate
        // Label a sensor of the set against its own velocity or the prediction
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin : g_relabel
            assign fus_relabel_next[sensor*HEM_VEL3_W+:HEM_VEL3_W] = !fus_relabel_set[sensor]
                ? {HEM_VEL3_W{1'b0}} : fus_relabel_own[sensor] ? fus_own_vel[sensor*HEM_VEL3_W+:HEM_VEL3_W]
                : fus_predict_vel[sensor*HEM_VEL3_W+:HEM_VEL3_W];
            assign fus_vx[sensor*HEM_VEL_W+:HEM_VEL_W] = fus_own_vel[sensor*HEM_VEL3_W+:HEM_VEL_W];
            assign fus_vy[sensor*HEM_VEL_W+:HEM_VEL_W] = fus_own_vel[sensor*HEM_VEL3_W+HEM_VEL_W+:HEM_VEL_W];
        end
    endgenerate

    // Collect the refiner results of the frame
    generate
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin : g_collect
            localparam integer INDEX = sensor;
            localparam [HEM_SENSOR_W-1:0] SENSOR = INDEX[HEM_SENSOR_W-1:0];

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    fus_arrived[sensor] <= 1'b0;
                    fus_usable[sensor] <= 1'b0;
                    fus_vertical[sensor] <= 1'b0;
                    fus_rejected[sensor] <= 1'b0;
                    fus_confirmed[sensor] <= 1'b0;
                    fus_fitted[sensor] <= 1'b0;
                    fus_own_vel[sensor*HEM_VEL3_W+:HEM_VEL3_W] <= {HEM_VEL3_W{1'b0}};
                end else if (frm_commit) begin
                    fus_arrived[sensor]  <= 1'b0;
                    fus_usable[sensor]   <= 1'b0;
                    fus_vertical[sensor] <= 1'b0;
                    fus_rejected[sensor] <= 1'b0;
                    fus_confirmed[sensor] <= 1'b0;
                    fus_fitted[sensor] <= 1'b0;
                end else if (ref_done && ref_sensor == SENSOR && SENSOR < reg_sensor_count) begin
                    fus_arrived[sensor] <= 1'b1;
                    fus_usable[sensor] <= ref_usable;
                    fus_vertical[sensor] <= fus_ref_vertical;
                    fus_rejected[sensor] <= ref_prior_rej;
                    fus_confirmed[sensor] <= ref_prior_conf;
                    fus_fitted[sensor] <= ref_best_valid;
                    fus_own_vel[sensor*HEM_VEL3_W+:HEM_VEL3_W] <= ref_usable ? ref_vel : ref_best_vel;
                end
            end
        end
    endgenerate

    // Pad the masks to every sensor number
    assign fus_arrived_pad = {{((1 << HEM_SENSOR_W) - S) {1'b0}}, fus_arrived};
    assign fus_usable_pad  = {{((1 << HEM_SENSOR_W) - S) {1'b0}}, fus_usable};
    assign fus_rejected_pad = {{((1 << HEM_SENSOR_W) - S) {1'b0}}, fus_rejected};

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
            fus_clear_reject <= 1'b0;
            fus_prog_start  <= 1'b0;
            fus_prog_entry  <= {FUS_PC_W{1'b0}};
            fus_prog_sensor <= {HEM_SENSOR_W{1'b0}};
            fus_prog_bank   <= 1'b0;
            fus_prog_swap   <= 1'b0;
            fus_acc_start   <= 1'b0;
            fus_acc_sensor  <= {HEM_SENSOR_W{1'b0}};
            fus_acc_bank    <= 1'b0;
            fus_acc_reject  <= 1'b0;
            fus_ldl_start   <= 1'b0;
            fus_ldl_bank    <= 1'b0;
            fus_ldl_reject  <= 1'b0;
            fus_ldl_inverse <= 1'b0;
            fus_ldl_seen    <= 1'b0;
            fus_held        <= NO_STATES;
            fus_status      <= {WORD_W{1'b0}};
            fus_degenerate  <= 1'b0;
            fus_dep_pitch   <= 1'b0;
            fus_dep_done    <= 1'b0;
            fus_twist_hold  <= 1'b0;
            fus_vote_valid  <= 1'b0;
            fus_vote_out    <= {S{1'b0}};
            fus_relabel_valid <= 1'b0;
            fus_relabel_vel <= {RELABEL_W{1'b0}};
            fus_relabel_left <= {S{1'b0}};
            fus_relabel_pick <= {S{1'b0}};
            fus_relabel_run <= 1'b0;
            fus_relabel_set <= {S{1'b0}};
            fus_relabel_own <= {S{1'b0}};
        end else begin
            fus_yaw_check   <= frm_commit;
            fus_mon_start   <= 1'b0;
            fus_mon_update  <= 1'b0;
            fus_mon_choose  <= 1'b0;
            fus_mon_publish <= 1'b0;
            fus_clear       <= 2'b00;
            fus_clear_reject <= 1'b0;
            fus_ldl_start   <= 1'b0;

            fus_prog_start  <= 1'b0;
            fus_prog_swap   <= 1'b0;
            fus_acc_start   <= 1'b0;
            fus_vote_valid  <= 1'b0;
            fus_relabel_valid <= 1'b0;

            // Note the end of a solve
            if (fus_ldl_done) begin
                fus_ldl_seen <= 1'b1;
            end

            if (frm_commit) begin
                fus_state     <= ST_SETUP;
                fus_next      <= {HEM_SENSOR_W{1'b0}};
                fus_clear     <= 2'b01;
                fus_clear_reject <= 1'b1;
                fus_mon_prior <= 1'b0;
                fus_dep_done  <= 1'b0;
                fus_twist_hold <= 1'b0;
                fus_vote_out  <= {S{1'b0}};
                fus_relabel_vel <= {RELABEL_W{1'b0}};
                fus_relabel_run <= 1'b0;
                fus_relabel_set <= {S{1'b0}};
                fus_relabel_own <= {S{1'b0}};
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
                            fus_acc_reject <= fus_rejected_pad[fus_next];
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
                            fus_ldl_reject  <= fus_vote_reject;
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
                                fus_acc_reject <= 1'b0;
                            end
                        end
                    end
                    // Test the dependence on the failed rates, then hold the states of C in the twist
                    ST_WAIT_TWIST: begin
                        if (fus_ldl_seen && fus_idle) begin
                            if (fus_dep_start) begin
                                fus_prog_start <= 1'b1;
                                fus_prog_entry <= fus_ldl_failed[STATE_YAW] ? P_DEPEND_YAW : P_DEPEND_PITCH;
                                fus_prog_bank  <= 1'b0;
                                fus_prog_swap  <= fus_ldl_reject;
                                fus_dep_pitch  <= !fus_ldl_failed[STATE_YAW];
                                fus_state      <= ST_DEPEND;
                            end else begin
                                fus_degenerate <= fus_fixed != NO_STATES;
                                fus_status <= {WORD_W{1'b0}};
                                fus_status[TWS_VALID_BIT] <= fus_member_count != {COUNT_W{1'b0}};
                                fus_status[TWS_FIT3D_BIT] <= reg_mode_3d;
                                fus_status[TWS_COUNT_MSB:TWS_COUNT_LSB] <= reg_sensor_count;
                                fus_status[TWS_FUSED_MSB:TWS_FUSED_LSB] <= fus_member_count;
                                fus_status[TWS_FIXED_MSB:TWS_FIXED_LSB] <= fus_fixed;
                                fus_status[TWS_DEPEND_BIT] <= fus_dep_kept != NO_STATES;
                                fus_status[TWS_VOTE_MSB:TWS_VOTE_LSB] <= fus_left_out;
                                fus_twist_hold <= 1'b1;
                                fus_relabel_left <= fus_left_out | fus_low_set;
                                fus_state <= ST_RELABEL;
                            end
                        end
                    end
                    ST_DEPEND: begin
                        if (fus_idle) begin
                            if (!fus_dep_pitch && fus_ldl_failed[STATE_PITCH]) begin
                                fus_prog_start <= 1'b1;
                                fus_prog_entry <= P_DEPEND_PITCH;
                                fus_prog_bank  <= 1'b0;
                                fus_prog_swap  <= fus_ldl_reject;
                                fus_dep_pitch  <= 1'b1;
                            end else begin
                                fus_dep_done <= 1'b1;
                                fus_state    <= ST_WAIT_TWIST;
                            end
                        end
                    end

                    // Test each candidate against the twist, lowest sensor first, then hand over the set
                    // A turned sensor left out keeps its first labels, a turned one labeled against the
                    // prior is labeled against its own velocity.
                    ST_RELABEL: begin
                        if (fus_idle) begin
                            if (fus_relabel_run) begin
                                fus_relabel_run <= 1'b0;
                                if (!(fus_turned && fus_pick_left_out)) begin
                                    fus_relabel_set <= fus_relabel_set | fus_relabel_pick;
                                end
                                if (fus_turned && !fus_pick_left_out) begin
                                    fus_relabel_own <= fus_relabel_own | fus_relabel_pick;
                                end
                            end else if (fus_relabel_left == {S{1'b0}}) begin
                                fus_vote_valid    <= 1'b1;
                                fus_vote_out      <= fus_relabel_set;
                                fus_relabel_valid <= 1'b1;
                                fus_relabel_vel   <= fus_relabel_next;
                                fus_status[TWS_RELABEL_MSB:TWS_RELABEL_LSB] <= fus_relabel_set;
                                fus_prog_start    <= 1'b1;
                                fus_prog_entry    <= P_CONVERT;
                                fus_state         <= ST_CONVERT;
                            end else begin
                                fus_prog_start   <= 1'b1;
                                fus_prog_entry   <= P_RELABEL;
                                fus_prog_sensor  <= lowest_sensor(fus_relabel_left);
                                fus_prog_bank    <= 1'b0;
                                fus_relabel_run  <= 1'b1;
                                fus_relabel_pick <= fus_relabel_left & ~(fus_relabel_left - {{(S - 1) {1'b0}}, 1'b1});
                                fus_relabel_left <= fus_relabel_left & (fus_relabel_left - {{(S - 1) {1'b0}}, 1'b1});
                            end
                        end
                    end
                    ST_CONVERT: begin
                        if (fus_idle) begin
                            fus_twist_hold <= 1'b0;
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
                            fus_ldl_reject  <= 1'b0;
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

    // Number of the lowest sensor of a mask
    function [HEM_SENSOR_W-1:0] lowest_sensor;
        input [S-1:0] mask;
        integer bit_index;
        begin
            lowest_sensor = {HEM_SENSOR_W{1'b0}};
            for (bit_index = S - 1; bit_index >= 0; bit_index = bit_index - 1) begin
                if (mask[bit_index]) begin
                    lowest_sensor = bit_index[HEM_SENSOR_W-1:0];
                end
            end
        end
    endfunction

    // Count the set bits of a sensor mask
    function [COUNT_W-1:0] popcount;
        input [S-1:0] mask;
        integer bit_index;
        begin
            popcount = {COUNT_W{1'b0}};
            for (bit_index = 0; bit_index < S; bit_index = bit_index + 1) begin
                popcount = popcount + {{(COUNT_W - 1) {1'b0}}, mask[bit_index]};
            end
        end
    endfunction

    // Steps that move the pair, its prediction set or the summing position
    assign fus_pair_take = !frm_commit && fus_state == ST_COLLECT && fus_idle && fus_next == reg_sensor_count;
    assign fus_pair_begin = !frm_commit && fus_state == ST_SOLVE && fus_ldl_ready;
    assign fus_pair_advance = !frm_commit && fus_state == ST_MON_SOLVE && fus_ldl_ready && fus_idle && fus_next_pair;
    assign fus_pair_suspect = !frm_commit && fus_state == ST_SUSPECT && !fus_mon_busy;
    assign fus_sum_step = !frm_commit && fus_state == ST_SUMS && fus_free && !fus_sums_done;
    assign fus_dep_take = !frm_commit && fus_state == ST_DEPEND && fus_idle;

endmodule
