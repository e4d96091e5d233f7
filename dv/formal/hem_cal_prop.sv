// Calibration correction proof wrapper

module hem_cal_prop #(
    parameter int S = 6,
    parameter bit FRAME_CTRL = 1'b0,
    parameter bit EXACT = 1'b0
) (
    input logic           clk,
    input logic           rst_n,
    input logic           frm_setup_start,
    input logic [   31:0] reg_cal_ctrl,
    input logic [   31:0] reg_cal_step,
    input logic [   39:0] reg_cal_rec_addr,
    input logic [   23:0] reg_cal_sigma,
    input logic [   23:0] reg_cal_eps,
    input logic [   23:0] reg_cal_var_thr,
    input logic [   15:0] reg_cal_gate,
    input logic [   15:0] reg_cal_alat,
    input logic [  S-1:0] reg_cal_clear,
    input logic           reg_mode_3d,
    input logic [    2:0] reg_sensor_count,
    input logic           reg_prior_valid,
    input logic [   19:0] reg_prior_speed,
    input logic [   19:0] reg_prior_yaw,
    input logic [   15:0] reg_min_speed,
    input logic           ref_done,
    input logic [    2:0] ref_sensor,
    input logic           ref_usable,
    input logic [   59:0] ref_vel,
    input logic [  245:0] ref_info,
    input logic           fus_done,
    input logic [123*S-1:0] fus_cal_pred,
    input logic [2*S-1:0] fus_cal_kind,
    input logic [  S-1:0] fus_cal_vert,
    input logic [100*S-1:0] dcu_cal_geom,
    input logic           dma_ego_done,
    input logic           dma_cal_rec_ready,
    input logic           dma_cal_bresp,
    input logic           dma_cal_bresp_err
);

    localparam int ANGLE_W = 16;
    localparam int AXES = 3;
    localparam int WORD_FLAGS = 4;
    localparam int FLAG_UPDATED = 4;

    logic             cal_busy;
    logic [ 48*S-1:0] cal_corr;
    logic             cal_corr_apply;
    logic [    S-1:0] cal_misaligned;
    logic             cal_rec_valid;
    logic [     39:0] cal_rec_addr;
    logic [      2:0] cal_rec_beats;
    logic [    767:0] cal_rec_data;
    logic             cal_done;
    logic             cal_wr_err;
    logic             cal_steps_inc;
    logic [      2:0] cal_status;
    logic [256*S-1:0] cal_readout;

    hem_cal u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .frm_setup_start  (frm_setup_start),
        .reg_cal_ctrl     (reg_cal_ctrl),
        .reg_cal_step     (reg_cal_step),
        .reg_cal_rec_addr (reg_cal_rec_addr),
        .reg_cal_sigma    (reg_cal_sigma),
        .reg_cal_eps      (reg_cal_eps),
        .reg_cal_var_thr  (reg_cal_var_thr),
        .reg_cal_gate     (reg_cal_gate),
        .reg_cal_alat     (reg_cal_alat),
        .reg_cal_clear    (reg_cal_clear),
        .reg_mode_3d      (reg_mode_3d),
        .reg_sensor_count (reg_sensor_count),
        .reg_prior_valid  (reg_prior_valid),
        .reg_prior_speed  (reg_prior_speed),
        .reg_prior_yaw    (reg_prior_yaw),
        .reg_min_speed    (reg_min_speed),
        .ref_done         (ref_done),
        .ref_sensor       (ref_sensor),
        .ref_usable       (ref_usable),
        .ref_vel          (ref_vel),
        .ref_info         (ref_info),
        .fus_done         (fus_done),
        .fus_cal_pred     (fus_cal_pred),
        .fus_cal_kind     (fus_cal_kind),
        .fus_cal_vert     (fus_cal_vert),
        .dcu_cal_geom     (dcu_cal_geom),
        .dma_ego_done     (dma_ego_done),
        .cal_busy         (cal_busy),
        .cal_corr         (cal_corr),
        .cal_corr_apply   (cal_corr_apply),
        .cal_misaligned   (cal_misaligned),
        .cal_rec_valid    (cal_rec_valid),
        .cal_rec_addr     (cal_rec_addr),
        .cal_rec_beats    (cal_rec_beats),
        .cal_rec_data     (cal_rec_data),
        .dma_cal_rec_ready(dma_cal_rec_ready),
        .dma_cal_bresp    (dma_cal_bresp),
        .dma_cal_bresp_err(dma_cal_bresp_err),
        .cal_done         (cal_done),
        .cal_wr_err       (cal_wr_err),
        .cal_steps_inc    (cal_steps_inc),
        .cal_status       (cal_status),
        .cal_readout      (cal_readout),
        .gnd_job_valid    (1'b0),
        .gnd_job_kind     (2'd0),
        .gnd_job_sensor   (3'd0),
        .gnd_job_count    (13'd0),
        .gnd_job_enough   (1'b0),
        .gnd_job_held     (2'd0),
        .gnd_job_sums     (480'd0),
        .gnd_job_planes   ({S{1'b0}}),
        .gnd_job_held_all ({2 * S{1'b0}}),
        .cal_gjob_ready   (),
        .cal_gjob_done    (),
        .cal_gjob_valid   (),
        .cal_gjob_plane   (),
        .cal_gjob_held    (),
        .cal_gjob_words   (),
        .cal_gjob_road    (),
        .cal_gjob_suspect (),
        .cal_gjob_ref     (),
        .cal_gjob_rows    (),
        .gnd_active       (1'b0),
        .gnd_fused_done   (1'b0),
        .gnd_cal_rows     ({2 * S{1'b0}}),
        .reg_gnd_noise    (32'd0),
        .reg_gnd_suspect  (32'd0),
        .reg_gnd_sigma    (24'd0),
        .reg_gnd_cal_gate (16'd0),
        .reg_ground_z     (16'd0),
        .reg_mount_x      ({16 * S{1'b0}}),
        .reg_mount_y      ({16 * S{1'b0}}),
        .reg_mount_z      ({16 * S{1'b0}})
    );

    logic started = 1'b0;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    // No mount matrices while a step runs or in the cycle of fusion's done, the only cycle from
    // which a step starts. Assumed of a free frame controller, asserted of the real one.
    if (FRAME_CTRL) begin : g_setup_asserted
        always_comb begin
            if (rst_n && frm_setup_start) begin
                a_setup_idle : assert (!cal_busy);
                a_setup_no_step : assert (u_dut.cal_state == 2'd0 && !fus_done);
            end
            if (rst_n) begin
                a_busy_state : assert (cal_busy == (u_dut.cal_state != 2'd0));
            end
        end
    end else begin : g_setup_assumed
        always_comb if (rst_n && frm_setup_start) assume (!cal_busy && !fus_done);
    end

    // Correction rules and the invariants that make them inductive
    if (!FRAME_CTRL) begin : g_corr
        // Settings of the frame and of its step, and the values of the cycle before
        logic             live;
        logic             busy_before;
        logic             setup_before;
        logic [    S-1:0] clear_before;
        logic [ 48*S-1:0] corr_before;
        logic             apply_before;
        logic             frame_corr_en;
        logic [     15:0] frame_step;
        logic [     14:0] frame_limit;
        logic             step_corr_en;
        logic [     15:0] step_max;
        logic [     14:0] step_limit;
        logic             step_ended;

        always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
                live          <= 1'b0;
                busy_before   <= 1'b0;
                setup_before  <= 1'b0;
                clear_before  <= '0;
                corr_before   <= '0;
                apply_before  <= 1'b0;
                frame_corr_en <= 1'b0;
                frame_step    <= '0;
                frame_limit   <= '0;
                step_corr_en  <= 1'b0;
                step_max      <= '0;
                step_limit    <= '0;
            end else begin
                live         <= 1'b1;
                busy_before  <= cal_busy;
                setup_before <= frm_setup_start;
                clear_before <= reg_cal_clear;
                corr_before  <= cal_corr;
                apply_before <= cal_corr_apply;
                if (frm_setup_start) begin
                    frame_corr_en <= reg_cal_ctrl[1];
                    frame_step    <= reg_cal_step[15:0];
                    frame_limit   <= reg_cal_step[30:16];
                end
                if (cal_busy && !busy_before) begin
                    step_corr_en <= frame_corr_en;
                    step_max     <= frame_step;
                    step_limit   <= frame_limit;
                end
            end
        end

        assign step_ended = busy_before && !cal_busy;

        function automatic logic signed [ANGLE_W:0] angle_of(logic [48*S-1:0] corr, int sensor, int axis);
            return (ANGLE_W + 1)'($signed(corr[48*sensor+ANGLE_W*axis+:ANGLE_W]));
        endfunction

        function automatic logic [ANGLE_W:0] magnitude(logic signed [ANGLE_W:0] value);
            return value < 0 ? -value : value;
        endfunction

        // The correction moves only in the cycle after a setup or at the end of a step
        always_comb begin
            if (rst_n && live && !EXACT) begin
                a_corr_moment : assert (({cal_corr, cal_corr_apply} == {corr_before, apply_before}) || setup_before
                    || (step_ended && cal_corr_apply == apply_before));
            end
        end

        // Reach a step that moves a correction and a setup that clears one
        always_comb begin
            if (rst_n && live) begin
                c_step_move : cover (step_ended && cal_corr != corr_before);
                c_setup_clear : cover (setup_before && corr_before != '0 && cal_corr == '0);
            end
        end

        for (genvar sensor = 0; sensor < S; sensor++) begin : g_sensor
            // A setup keeps the correction of a sensor or clears it to zero, as its START asked
            always_comb begin
                if (rst_n && live && setup_before && !EXACT) begin
                    a_corr_setup : assert (cal_corr[48*sensor+:48] == (clear_before[sensor] ? 48'd0 : corr_before[48*sensor+:48]));
                end
            end

            for (genvar axis = 0; axis < AXES; axis++) begin : g_axis
                logic signed [ANGLE_W:0] angle_now;
                logic signed [ANGLE_W:0] angle_old;

                assign angle_now = angle_of(cal_corr, sensor, axis);
                assign angle_old = angle_of(corr_before, sensor, axis);

                // At the end of a step an axis moves by at most STEP, only when observed, and ends within
                // LIMIT unless it comes back from above a lowered LIMIT
                always_comb begin
                    if (rst_n && live && angle_now != angle_old && !setup_before && !EXACT) begin
                        a_step_size : assert (step_corr_en && magnitude(angle_now - angle_old) <= {1'b0, step_max}
                            && (magnitude(angle_now) <= {2'b0, step_limit} || magnitude(angle_now) < magnitude(angle_old))
                            && cal_readout[256*sensor+32*WORD_FLAGS+axis]
                            && cal_readout[256*sensor+32*WORD_FLAGS+FLAG_UPDATED]);
                    end
                end
            end
        end

        // Sensor whose moves the exact-value properties follow, free and constant. All sensors
        // share the same logic, so the properties hold for every sensor.
        logic [2:0] watched;

        always_ff @(posedge clk) watched <= watched;
        always_comb assume (watched < 3'(S));

        // Result of the watched sensor in the step, as the engine handed it over
        logic        res_seen;
        logic [ 2:0] res_move;
        logic [47:0] res_target;

        always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
                res_seen   <= 1'b0;
                res_move   <= '0;
                res_target <= '0;
            end else if (cal_busy && !busy_before) begin
                res_seen <= 1'b0;
            end else if (u_dut.eng_res_valid && u_dut.eng_res_sensor == watched) begin
                res_seen   <= 1'b1;
                res_move   <= u_dut.eng_res_observed & {3{u_dut.eng_res_updated}};
                res_target <= u_dut.eng_res_target;
            end
        end

        `include "hem_cal_moved.svh"

        for (genvar axis = 0; axis < AXES; axis++) begin : g_value
            // At the end of a step every axis holds exactly the value of its move
            always_comb begin
                if (rst_n && live && step_ended && EXACT) begin
                    a_corr_value : assert (cal_corr[48*watched+16*axis+:16] == moved(
                        corr_before[48*watched+16*axis+:16], res_target[16*axis+:16],
                        step_corr_en && res_seen && res_move[axis], step_max, step_limit));
                end
            end
        end

        // Invariants that make the proof inductive. They tie the step state, the free engine's result
        // count and the stages of hem_cal_state to the correction shown at the start of the step.
        localparam logic [1:0] IDLE = 2'd0;
        localparam logic [1:0] RUN = 2'd2;
        localparam logic [1:0] DRAIN = 2'd3;
        localparam int FLAG_W = 10;

        // Stage registers of hem_cal_state, connected by the job's script after flattening, because
        // that unit is read by another front end
        (* keep *) logic             st_valid_s1;
        (* keep *) logic             st_valid_s2;
        (* keep *) logic             st_valid_s3;
        (* keep *) logic             st_valid_s4;
        (* keep *) logic [      2:0] st_sensor_s1;
        (* keep *) logic [      2:0] st_sensor_s2;
        (* keep *) logic [      2:0] st_sensor_s3;
        (* keep *) logic [      2:0] st_sensor_s4;
        (* keep *) logic [     47:0] st_target_s1;
        (* keep *) logic [      2:0] st_observed_s1;
        (* keep *) logic             st_updated_s1;
        (* keep *) logic [     47:0] st_corr_s2;
        (* keep *) logic [     50:0] st_target_s2;
        (* keep *) logic [      2:0] st_move_s2;
        (* keep *) logic [ FLAG_W-1:0] st_flags_s2;
        (* keep *) logic [     47:0] st_corr_s3;
        (* keep *) logic [     47:0] st_sum_s3;
        (* keep *) logic [ FLAG_W-1:0] st_flags_s3;
        (* keep *) logic [     47:0] st_corr_s4;
        (* keep *) logic [ FLAG_W-1:0] st_flags_s4;

        logic [      1:0] state;
        logic [      2:0] given;
        logic             running;
        logic             counting;
        logic [ 48*S-1:0] st_corr;
        logic [FLAG_W*S-1:0] st_flags;

        assign state    = u_dut.cal_state;
        assign given    = u_dut.u_engine.given;
        assign running  = u_dut.u_engine.running;
        assign st_corr  = u_dut.cal_st_corr;
        assign st_flags = u_dut.cal_st_flags;

        // Results of this step are counted once the engine has started
        assign counting = state == DRAIN || (state == RUN && !u_dut.cal_eng_start);

        // A move of one axis that keeps to the rules of the frame's settings
        function automatic logic kept_rule(logic [15:0] old_angle, logic [15:0] new_angle, logic [FLAG_W-1:0] flags,
                                           int axis);
            logic signed [ANGLE_W:0] angle_old;
            logic signed [ANGLE_W:0] angle_new;
            angle_old = (ANGLE_W + 1)'($signed(old_angle));
            angle_new = (ANGLE_W + 1)'($signed(new_angle));
            return angle_new == angle_old || (frame_corr_en && magnitude(angle_new - angle_old) <= {1'b0, frame_step}
                && (magnitude(angle_new) <= {2'b0, frame_limit} || magnitude(angle_new) < magnitude(angle_old))
                && flags[axis] && flags[FLAG_UPDATED]);
        endfunction

        function automatic logic kept_rules(logic [47:0] old_corr, logic [47:0] new_corr, logic [FLAG_W-1:0] flags);
            return kept_rule(old_corr[0+:16], new_corr[0+:16], flags, 0) && kept_rule(old_corr[16+:16], new_corr[16+:16], flags, 1)
                && kept_rule(old_corr[32+:16], new_corr[32+:16], flags, 2);
        endfunction

        function automatic logic within_limit(logic [16:0] target);
            return $signed(target) <= $signed({2'b0, frame_limit}) && $signed(target) >= -$signed({2'b0, frame_limit});
        endfunction

        function automatic logic [16:0] clamped(logic [15:0] target);
            logic signed [17:0] bound;
            logic signed [17:0] goal;
            bound = 18'(frame_limit);
            goal  = 18'($signed(target));
            if (goal > bound) goal = bound;
            if (goal < -bound) goal = -bound;
            return goal[16:0];
        endfunction

        function automatic logic [47:0] moved_all(logic [47:0] old_corr, logic [47:0] target, logic [2:0] move);
            return {moved(old_corr[32+:16], target[32+:16], frame_corr_en && move[2], frame_step, frame_limit),
                    moved(old_corr[16+:16], target[16+:16], frame_corr_en && move[1], frame_step, frame_limit),
                    moved(old_corr[0+:16], target[0+:16], frame_corr_en && move[0], frame_step, frame_limit)};
        endfunction

        always_comb begin
            if (rst_n && live) begin
                a_inv_busy : assert (cal_busy == (state != IDLE));
                a_inv_engine : assert ((!running || state == RUN) && (!u_dut.cal_eng_start || (state == RUN && !running))
                    && (state != RUN || running || u_dut.cal_eng_start));
                a_inv_quiet : assert (counting || !(st_valid_s1 || st_valid_s2 || st_valid_s3 || st_valid_s4));
                if (!counting && cal_busy && busy_before && EXACT) begin
                    a_inv_unseen : assert (!res_seen);
                end
                a_inv_settings : assert (frame_step == u_dut.cal_cfg_step && frame_limit == u_dut.cal_cfg_limit
                    && frame_corr_en == u_dut.cal_cfg_corr_en
                    && (!(cal_busy && busy_before) || {step_corr_en, step_max, step_limit} == {frame_corr_en, frame_step, frame_limit}));

                // Results pass the stages in ascending sensor order, each after it was given
                a_inv_order : assert ((!st_valid_s1 || st_sensor_s1 < given) && (!st_valid_s2 || st_sensor_s2 < given)
                    && (!st_valid_s3 || st_sensor_s3 < given) && (!st_valid_s4 || st_sensor_s4 < given)
                    && (!(st_valid_s1 && st_valid_s2) || st_sensor_s2 < st_sensor_s1)
                    && (!(st_valid_s1 && st_valid_s3) || st_sensor_s3 < st_sensor_s1)
                    && (!(st_valid_s1 && st_valid_s4) || st_sensor_s4 < st_sensor_s1)
                    && (!(st_valid_s2 && st_valid_s3) || st_sensor_s3 < st_sensor_s2)
                    && (!(st_valid_s2 && st_valid_s4) || st_sensor_s4 < st_sensor_s2)
                    && (!(st_valid_s3 && st_valid_s4) || st_sensor_s4 < st_sensor_s3));

                // Each stage holds the correction of the step's start and a change within the rules
                if (st_valid_s2 && st_sensor_s2 < S && !EXACT) begin
                    a_inv_stage2 : assert (st_corr_s2 == cal_corr[48*st_sensor_s2+:48] && within_limit(st_target_s2[0+:17])
                        && within_limit(st_target_s2[17+:17]) && within_limit(st_target_s2[34+:17])
                        && (st_move_s2 & ~(st_flags_s2[2:0] & {3{frame_corr_en && st_flags_s2[FLAG_UPDATED]}})) == 3'd0);
                end
                if (st_valid_s3 && st_sensor_s3 < S && !EXACT) begin
                    a_inv_stage3 : assert (st_corr_s3 == cal_corr[48*st_sensor_s3+:48] && kept_rules(st_corr_s3, st_sum_s3, st_flags_s3));
                end
                if (st_valid_s4 && st_sensor_s4 < S && !EXACT) begin
                    a_inv_stage4 : assert (kept_rules(cal_corr[48*st_sensor_s4+:48], st_corr_s4, st_flags_s4));
                end

                // Each stage carries the result of its sensor and the exact value of its move
                if (st_valid_s1 && st_sensor_s1 == watched && EXACT) begin
                    a_inv_result1 : assert (st_target_s1 == res_target && (st_observed_s1 & {3{st_updated_s1}}) == res_move);
                end
                if (st_valid_s2 && st_sensor_s2 == watched && EXACT) begin
                    a_inv_result2 : assert (st_corr_s2 == cal_corr[48*watched+:48] && st_move_s2 == (res_move & {3{frame_corr_en}})
                        && st_target_s2 == {clamped(res_target[32+:16]), clamped(res_target[16+:16]), clamped(res_target[0+:16])});
                end
                if (st_valid_s3 && st_sensor_s3 == watched && EXACT) begin
                    a_inv_result3 : assert (st_corr_s3 == cal_corr[48*watched+:48]
                        && st_sum_s3 == moved_all(st_corr_s3, res_target, res_move));
                end
                if (st_valid_s4 && st_sensor_s4 == watched && EXACT) begin
                    a_inv_result4 : assert (st_corr_s4 == moved_all(cal_corr[48*watched+:48], res_target, res_move));
                end
            end
        end

        for (genvar sensor = 0; sensor < S; sensor++) begin : g_written
            logic in_stages;
            logic written;

            assign in_stages = (st_valid_s1 && st_sensor_s1 == sensor) || (st_valid_s2 && st_sensor_s2 == sensor)
                || (st_valid_s3 && st_sensor_s3 == sensor) || (st_valid_s4 && st_sensor_s4 == sensor);
            assign written = counting && sensor < given && !in_stages;

            // A sensor keeps the correction of the step's start until its result is written
            always_comb begin
                if (rst_n && live && !EXACT) begin
                    a_inv_sensor : assert (written ? kept_rules(cal_corr[48*sensor+:48], st_corr[48*sensor+:48],
                        st_flags[FLAG_W*sensor+:FLAG_W]) : st_corr[48*sensor+:48] == cal_corr[48*sensor+:48]);
                end
                if (rst_n && live && sensor == watched && EXACT) begin
                    a_inv_value : assert (st_corr[48*sensor+:48] == (written ? moved_all(cal_corr[48*sensor+:48],
                        res_target, res_move) : cal_corr[48*sensor+:48]));
                    a_inv_seen : assert (!counting || res_seen == (sensor < given));
                end
            end
        end
    end

endmodule
