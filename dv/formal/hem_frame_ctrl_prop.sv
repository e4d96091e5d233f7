// Frame controller proof wrapper

module hem_frame_ctrl_prop #(
    parameter int SETUP_MAX = 169,
    parameter int END_MAX   = 3
) (
    input logic          clk,
    input logic          rst_n,
    input logic          reg_start,
    input logic          reg_start_busy,
    input logic          reg_cfg_legal,
    input logic [   2:0] reg_sensor_count,
    input logic [  95:0] reg_vunamb,
    input logic          dcu_setup_done,
    input logic          dma_desc_ar_done,
    input logic          dma_desc_done,
    input logic          dma_wr_idle,
    input logic          dma_ego_done,
    input logic          dma_bresp_err,
    input logic [   2:0] dma_bresp_sensor,
    input logic          dma_bresp_ego,
    input logic          dma_err_rresp_inc,
    input logic          lab_done,
    input logic          hyp_res_valid,
    input logic [   2:0] hyp_res_sensor,
    input logic [   7:0] hyp_res_flags,
    input logic [  12:0] hyp_res_inliers,
    input logic [  12:0] hyp_res_accepted,
    input logic [   8:0] hyp_res_hyps,
    input logic [  59:0] hyp_res_vel,
    input logic [   5:0] hyp_res_az_span,
    input logic [   5:0] hyp_res_el_span,
    input logic [  10:0] hyp_res_sets,
    input logic          ref_done,
    input logic [   2:0] ref_sensor,
    input logic          ref_refined,
    input logic          ref_usable,
    input logic [  59:0] ref_vel,
    input logic [  31:0] ref_var,
    input logic [  12:0] ref_inliers,
    input logic [   2:0] ref_fixed,
    input logic [ 191:0] ref_cov,
    input logic          fus_done,
    input logic [ 159:0] fus_twist,
    input logic [ 479:0] fus_cov,
    input logic [  31:0] fus_status,
    input logic          fus_degenerate,
    input logic [   5:0] fus_misaligned
);

    logic          frm_commit;
    logic          frm_busy;
    logic          frm_setup_start;
    logic [ 167:0] frm_wrap_recip;
    logic          frm_desc_start;
    logic          frm_ego_valid;
    logic [1023:0] frm_ego_data;
    logic          frm_done;
    logic          frm_err_busy;
    logic          frm_err_config;
    logic          frm_axi_err;
    logic [  31:0] frm_frame_count;
    logic [  31:0] frm_frame_cycles;
    logic [ 359:0] frm_res_vel;
    logic [ 191:0] frm_res_fit;
    logic [ 191:0] frm_res_sets;
    logic [ 191:0] frm_res_span;
    logic [ 359:0] frm_rf_vel;
    logic [ 191:0] frm_rf_var;
    logic [ 191:0] frm_rf_stat;
    logic [1151:0] frm_rf_cov;

    hem_frame_ctrl u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .reg_start        (reg_start),
        .reg_start_busy   (reg_start_busy),
        .reg_cfg_legal    (reg_cfg_legal),
        .reg_sensor_count (reg_sensor_count),
        .reg_vunamb       (reg_vunamb),
        .dcu_setup_done   (dcu_setup_done),
        .dma_desc_ar_done (dma_desc_ar_done),
        .dma_desc_done    (dma_desc_done),
        .dma_wr_idle      (dma_wr_idle),
        .dma_ego_done     (dma_ego_done),
        .dma_bresp_err    (dma_bresp_err),
        .dma_bresp_sensor (dma_bresp_sensor),
        .dma_bresp_ego    (dma_bresp_ego),
        .dma_err_rresp_inc(dma_err_rresp_inc),
        .lab_done         (lab_done),
        .hyp_res_valid    (hyp_res_valid),
        .hyp_res_sensor   (hyp_res_sensor),
        .hyp_res_flags    (hyp_res_flags),
        .hyp_res_inliers  (hyp_res_inliers),
        .hyp_res_accepted (hyp_res_accepted),
        .hyp_res_hyps     (hyp_res_hyps),
        .hyp_res_vel      (hyp_res_vel),
        .hyp_res_az_span  (hyp_res_az_span),
        .hyp_res_el_span  (hyp_res_el_span),
        .hyp_res_sets     (hyp_res_sets),
        .ref_done         (ref_done),
        .ref_sensor       (ref_sensor),
        .ref_refined      (ref_refined),
        .ref_usable       (ref_usable),
        .ref_vel          (ref_vel),
        .ref_var          (ref_var),
        .ref_inliers      (ref_inliers),
        .ref_fixed        (ref_fixed),
        .ref_cov          (ref_cov),
        .fus_done         (fus_done),
        .fus_twist        (fus_twist),
        .fus_cov          (fus_cov),
        .fus_status       (fus_status),
        .fus_degenerate   (fus_degenerate),
        .fus_misaligned   (fus_misaligned),
        .frm_commit       (frm_commit),
        .frm_busy         (frm_busy),
        .frm_setup_start  (frm_setup_start),
        .frm_wrap_recip   (frm_wrap_recip),
        .frm_desc_start   (frm_desc_start),
        .frm_ego_valid    (frm_ego_valid),
        .frm_ego_data     (frm_ego_data),
        .frm_done         (frm_done),
        .frm_err_busy     (frm_err_busy),
        .frm_err_config   (frm_err_config),
        .frm_axi_err      (frm_axi_err),
        .frm_frame_count  (frm_frame_count),
        .frm_frame_cycles (frm_frame_cycles),
        .frm_res_vel      (frm_res_vel),
        .frm_res_fit      (frm_res_fit),
        .frm_res_sets     (frm_res_sets),
        .frm_res_span     (frm_res_span),
        .frm_rf_vel       (frm_rf_vel),
        .frm_rf_var       (frm_rf_var),
        .frm_rf_stat      (frm_rf_stat),
        .frm_rf_cov       (frm_rf_cov)
    );

    logic       started = 1'b0;
    logic       busy_before;
    logic       start_before;
    logic       setup_seen;
    logic       dcu_seen;
    logic       desc_started;
    logic       desc_seen;
    logic       fus_seen;
    logic [2:0] labs_done;
    logic       ego_seen;
    logic       ego_answered;
    logic [7:0] since_setup;
    logic [7:0] setup_late;
    logic       handovers_in;
    logic       ego_due;
    logic       ego_due_before;
    logic [2:0] end_wait;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    // Track the frame from commit to done
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            busy_before  <= 1'b0;
            start_before <= 1'b0;
            {setup_seen, dcu_seen, desc_started, desc_seen, fus_seen, ego_seen, ego_answered} <= '0;
            labs_done    <= '0;
            since_setup  <= '0;
        end else begin
            busy_before  <= frm_busy;
            start_before <= reg_start;
            if (frm_commit) begin
                {setup_seen, dcu_seen, desc_started, desc_seen, fus_seen, ego_seen, ego_answered} <= '0;
                labs_done    <= '0;
                since_setup  <= '0;
            end else begin
                if (frm_setup_start) setup_seen <= 1'b1;
                if (dcu_setup_done) dcu_seen <= 1'b1;
                if (frm_desc_start) desc_started <= 1'b1;
                if (dma_desc_done) desc_seen <= 1'b1;
                if (fus_done) fus_seen <= 1'b1;
                if (lab_done) labs_done <= labs_done + 1'b1;
                if (frm_ego_valid) ego_seen <= 1'b1;
                if (dma_ego_done) ego_answered <= 1'b1;
                if ((frm_setup_start || setup_seen) && since_setup != 8'hFF) since_setup <= since_setup + 1'b1;
            end
        end
    end

    // Every hand-over of the frame is in and the writer is idle
    assign handovers_in = desc_started && desc_seen && fus_seen && labs_done == reg_sensor_count && dma_wr_idle;
    assign ego_due      = frm_busy && !frm_commit && handovers_in && !ego_seen && !frm_ego_valid;

    // Count the cycles from the last hand-over to the end of the frame, without the ego write
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ego_due_before <= 1'b0;
            end_wait       <= '0;
            setup_late     <= '0;
        end else begin
            ego_due_before <= ego_due;
            if (frm_commit || !frm_busy) end_wait <= '0;
            else if ((ego_due || frm_ego_valid || ego_seen) && !(ego_seen && !ego_answered) && end_wait != 3'd7)
                end_wait <= end_wait + 1'b1;
            if (frm_commit || desc_started || frm_desc_start) setup_late <= '0;
            else if (dcu_seen && since_setup >= 8'(SETUP_MAX) && setup_late != 8'hFF)
                setup_late <= setup_late + 1'b1;
        end
    end

    // Register file: START judged by the busy flag of its access cycle, one cycle before
    // reg_start, and never in two cycles running (Registers and frame controller)
    always_comb begin
        if (reg_start_busy) assume (reg_start);
        if (reg_start) assume (reg_start_busy == busy_before && !start_before);
        assume (reg_sensor_count >= 3'd1 && reg_sensor_count <= 3'd6);
    end

    // Active copies change only at an accepted START
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && !$past(frm_commit)) assume (reg_sensor_count == $past(reg_sensor_count));
    end

    // DCU, DMA, labeler and fusion: each hand-over once per frame and in its phase (Unit hand-overs)
    always_comb begin
        if (dcu_setup_done) assume (setup_seen && !dcu_seen && !frm_commit);
        if (dma_desc_done) assume (desc_started && !desc_seen && !frm_commit);
        if (fus_done) assume (desc_started && !fus_seen && !frm_commit);
        if (lab_done) assume (desc_started && labs_done < reg_sensor_count && !frm_commit);
        if (dma_ego_done) assume (ego_seen && !ego_answered && !frm_commit);
    end

    // The ego record follows the last hand-over in the next cycle, and only then
    a_ego_prompt : assert property (@(posedge clk) disable iff (!rst_n) !ego_due_before || frm_ego_valid);
    a_ego_cause : assert property (@(posedge clk) disable iff (!rst_n) !frm_ego_valid || ego_due_before);

    // The frame ends within END_MAX cycles of its last hand-over, not counting the ego write
    a_end : assert property (@(posedge clk) disable iff (!rst_n) end_wait <= 3'(END_MAX));

    // The descriptor read starts at most one cycle after both the DCU setup and SETUP_MAX cycles
    a_setup : assert property (@(posedge clk) disable iff (!rst_n) setup_late <= 8'd1);

    // Invariants that make the proof inductive. They tie the frame state and the reciprocal
    // divider to the frame as the wrapper tracks it.
    localparam logic [2:0] IDLE  = 3'd0;
    localparam logic [2:0] SETUP = 3'd1;
    localparam logic [2:0] RUN   = 3'd2;
    localparam logic [2:0] EGO   = 3'd3;
    localparam logic [2:0] DONE  = 3'd4;

    logic [2:0] state;
    logic       in_setup;
    logic [7:0] div_time;

    assign state    = u_dut.frm_state;
    assign in_setup = state == SETUP && !frm_commit;
    assign div_time = 8'd1 + 8'd28 * 8'(u_dut.frm_div_sensor) + 8'(u_dut.frm_div_step);

    a_state_busy : assert property (@(posedge clk) disable iff (!rst_n)
        state <= DONE && frm_busy == (state != IDLE) && (!frm_commit || state == SETUP) && (!frm_done || state == DONE)
        && (!frm_desc_start || (state == RUN && !desc_started)) && (!frm_ego_valid || (state == EGO && !ego_seen))
        && (frm_commit ? start_before && !busy_before : state == IDLE || busy_before)
        && (!frm_setup_start || (state == SETUP && !frm_commit)));
    a_state_setup : assert property (@(posedge clk) disable iff (!rst_n)
        !in_setup || (!desc_started && !desc_seen && !fus_seen && labs_done == 3'd0 && !ego_seen && !ego_answered
                      && u_dut.frm_dcu_ready == dcu_seen && setup_late == 8'd0 && end_wait == 3'd0
                      && !u_dut.frm_desc_seen && !u_dut.frm_fus_seen && u_dut.frm_lab_count == 3'd0
                      && (frm_setup_start ? !setup_seen && since_setup == 8'd0 : setup_seen)));
    a_state_commit : assert property (@(posedge clk) disable iff (!rst_n)
        !frm_commit || (!u_dut.frm_dcu_ready && !u_dut.frm_desc_seen && !u_dut.frm_fus_seen && u_dut.frm_lab_count == 3'd0
                        && !frm_setup_start && !u_dut.frm_div_run && end_wait == 3'd0
                        && (desc_started ? setup_seen && ego_seen && ego_answered
                            : !setup_seen && !dcu_seen && !desc_seen && !fus_seen && !ego_seen && !ego_answered
                              && labs_done == 3'd0)));
    a_state_run : assert property (@(posedge clk) disable iff (!rst_n)
        state != RUN || (desc_started != frm_desc_start && setup_seen && !ego_seen
                         && (!frm_desc_start || (!desc_seen && !fus_seen && labs_done == 3'd0)) && !ego_answered && end_wait == 3'd0
                         && u_dut.frm_desc_seen == desc_seen && u_dut.frm_fus_seen == fus_seen
                         && u_dut.frm_lab_count == labs_done && labs_done <= reg_sensor_count));
    a_state_ego : assert property (@(posedge clk) disable iff (!rst_n)
        state != EGO || (desc_started && setup_seen && !ego_answered && ego_seen != frm_ego_valid
                         && end_wait == (frm_ego_valid ? 3'd1 : 3'd2)));
    a_state_done : assert property (@(posedge clk) disable iff (!rst_n)
        state != DONE || (frm_done && desc_started && setup_seen && ego_seen && ego_answered && end_wait == 3'd2));
    a_state_idle : assert property (@(posedge clk) disable iff (!rst_n)
        state != IDLE || (end_wait <= 3'd3 && (desc_started ? setup_seen && ego_seen && ego_answered
                          : end_wait == 3'd0 && !setup_seen && !dcu_seen && !desc_seen && !fus_seen && !ego_seen
                            && !ego_answered && labs_done == 3'd0)));
    a_setup_late : assert property (@(posedge clk) disable iff (!rst_n) frm_desc_start || setup_late == 8'd0);
    a_divider : assert property (@(posedge clk) disable iff (!rst_n)
        in_setup && !frm_setup_start ?
            (u_dut.frm_div_run ? !u_dut.frm_div_ready && u_dut.frm_div_sensor <= 3'd5 && u_dut.frm_div_step <= 5'd27
                                 && since_setup == div_time
                               : u_dut.frm_div_ready && since_setup >= 8'd169)
          : !u_dut.frm_div_run && (!frm_setup_start || !u_dut.frm_div_ready));
    a_due : assert property (@(posedge clk) disable iff (!rst_n)
        !ego_due_before || (state == EGO && frm_ego_valid));

    // Reach the end of a frame and a descriptor start held back by the reciprocals
    c_done : cover property (@(posedge clk) disable iff (!rst_n) frm_done && reg_sensor_count == 3'd2);
    c_setup : cover property (@(posedge clk) disable iff (!rst_n) frm_desc_start && since_setup == 8'(SETUP_MAX));

endmodule
