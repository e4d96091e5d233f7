// Frame controller bounds and their invariants

module hem_frame_ctrl_inv #(
    parameter int SETUP_MAX = 169,
    parameter int END_MAX   = 3
) (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_start,
    input logic [2:0] reg_sensor_count,
    input logic       dcu_setup_done,
    input logic       dma_desc_done,
    input logic       dma_wr_idle,
    input logic       dma_ego_done,
    input logic       lab_done,
    input logic       fus_done,
    input logic       fus_vote_valid,
    input logic [5:0] fus_vote_out,
    input logic       gnd_active,
    input logic       gnd_rec_en,
    input logic       gnd_fused_done,
    input logic       dma_gnd_bresp,
    input logic       frm_commit,
    input logic       frm_busy,
    input logic       frm_setup_start,
    input logic       frm_cal_hold,
    input logic       frm_desc_start,
    input logic       frm_ego_valid,
    input logic       frm_done,
    input logic [2:0] frm_state,
    input logic       frm_dcu_ready,
    input logic       frm_desc_seen,
    input logic       frm_fus_seen,
    input logic [3:0] frm_lab_count,
    input logic       frm_vote_seen,
    input logic [3:0] frm_lab_total,
    input logic       frm_gnd_fused_seen,
    input logic       frm_gnd_rec_seen,
    input logic       frm_div_run,
    input logic       frm_div_ready,
    input logic [2:0] frm_div_sensor,
    input logic [4:0] frm_div_step
);

    logic       busy_before;
    logic       start_before;
    logic       setup_seen;
    logic       dcu_seen;
    logic       desc_started;
    logic       desc_seen;
    logic       fus_seen;
    logic       gnd_fused_seen;
    logic       gnd_rec_seen;
    logic [3:0] labs_done;
    logic       vote_seen;
    logic [3:0] lab_total;
    logic [5:0] configured;
    logic       ego_seen;
    logic       ego_answered;
    logic [7:0] since_setup;
    logic [7:0] setup_late;
    logic       handovers_in;
    logic       ego_due;
    logic       ego_due_before;
    logic [2:0] end_wait;

    assign configured = 6'((7'd1 << reg_sensor_count) - 7'd1);

    // Track the frame from commit to done, with one label pass for each sensor and for each
    // sensor of the vote set
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            busy_before  <= 1'b0;
            start_before <= 1'b0;
            {setup_seen, dcu_seen, desc_started, desc_seen, fus_seen, ego_seen, ego_answered} <= '0;
            {gnd_fused_seen, gnd_rec_seen} <= '0;
            labs_done    <= '0;
            vote_seen    <= 1'b0;
            lab_total    <= '0;
            since_setup  <= '0;
        end else begin
            busy_before  <= frm_busy;
            start_before <= reg_start;
            if (frm_commit) begin
                {setup_seen, dcu_seen, desc_started, desc_seen, fus_seen, ego_seen, ego_answered} <= '0;
                {gnd_fused_seen, gnd_rec_seen} <= '0;
                labs_done    <= '0;
                vote_seen    <= 1'b0;
                lab_total    <= '0;
                since_setup  <= '0;
            end else begin
                if (fus_vote_valid) begin
                    vote_seen <= 1'b1;
                    lab_total <= 4'(reg_sensor_count) + 4'($countones(fus_vote_out & configured));
                end
                if (gnd_fused_done) gnd_fused_seen <= 1'b1;
                if (dma_gnd_bresp) gnd_rec_seen <= 1'b1;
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

    // Every hand-over of the frame is in and the writer is idle, in a ground frame with the
    // fused job and, when the record is enabled, the ground record's response
    assign handovers_in = desc_started && desc_seen && fus_seen && vote_seen && labs_done == lab_total && dma_wr_idle
        && (!gnd_active || (gnd_fused_seen && (!gnd_rec_en || gnd_rec_seen)));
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

    // The ego record follows the last hand-over in the next cycle, and only then
    a_ego_prompt : assert property (@(posedge clk) disable iff (!rst_n) !ego_due_before || frm_ego_valid);
    a_ego_cause : assert property (@(posedge clk) disable iff (!rst_n) !frm_ego_valid || ego_due_before);

    // The frame ends within END_MAX cycles of its last hand-over, not counting the ego write
    a_end : assert property (@(posedge clk) disable iff (!rst_n) end_wait <= 3'(END_MAX));

    // The descriptor read starts at most one cycle after both the DCU setup and SETUP_MAX cycles
    a_setup : assert property (@(posedge clk) disable iff (!rst_n) setup_late <= 8'd1);

    // Invariants that make the proof inductive. They tie the frame state and the reciprocal
    // divider to the frame as this module tracks it.
    localparam logic [2:0] IDLE  = 3'd0;
    localparam logic [2:0] SETUP = 3'd1;
    localparam logic [2:0] RUN   = 3'd2;
    localparam logic [2:0] EGO   = 3'd3;
    localparam logic [2:0] DONE  = 3'd4;

    logic [2:0] state;
    logic       in_setup;
    logic [7:0] div_time;

    assign state    = frm_state;
    assign in_setup = state == SETUP && !frm_commit;
    assign div_time = 8'd1 + 8'd28 * 8'(frm_div_sensor) + 8'(frm_div_step);

    a_state_busy : assert property (@(posedge clk) disable iff (!rst_n)
        state <= DONE && frm_busy == (state != IDLE) && (!frm_commit || state == SETUP) && (!frm_done || state == DONE)
        && (!frm_desc_start || (state == RUN && !desc_started)) && (!frm_ego_valid || (state == EGO && !ego_seen))
        && (frm_commit ? start_before && !busy_before : state == IDLE || busy_before)
        && (!frm_setup_start || (state == SETUP && !frm_commit)));
    a_state_setup : assert property (@(posedge clk) disable iff (!rst_n)
        !in_setup || (!desc_started && !desc_seen && !fus_seen && labs_done == 4'd0 && !ego_seen && !ego_answered
                      && frm_dcu_ready == dcu_seen && setup_late == 8'd0 && end_wait == 3'd0
                      && !frm_desc_seen && !frm_fus_seen && frm_lab_count == 4'd0
                      && !vote_seen && !frm_vote_seen && lab_total == 4'd0 && frm_lab_total == 4'd0
                      && !gnd_fused_seen && !gnd_rec_seen && !frm_gnd_fused_seen && !frm_gnd_rec_seen
                      && ((frm_setup_start || frm_cal_hold) ? !setup_seen && since_setup == 8'd0 : setup_seen)));
    a_state_commit : assert property (@(posedge clk) disable iff (!rst_n)
        !frm_commit || (!frm_dcu_ready && !frm_desc_seen && !frm_fus_seen && frm_lab_count == 4'd0
                        && !frm_setup_start && !frm_div_run && end_wait == 3'd0
                        && (desc_started ? setup_seen && ego_seen && ego_answered
                            : !setup_seen && !dcu_seen && !desc_seen && !fus_seen && !ego_seen && !ego_answered
                              && labs_done == 4'd0 && !vote_seen && lab_total == 4'd0)));
    a_state_run : assert property (@(posedge clk) disable iff (!rst_n)
        state != RUN || (desc_started != frm_desc_start && setup_seen && !ego_seen
                         && (!frm_desc_start || (!desc_seen && !fus_seen && labs_done == 4'd0 && !vote_seen))
                         && !ego_answered && end_wait == 3'd0
                         && frm_desc_seen == desc_seen && frm_fus_seen == fus_seen
                         && frm_gnd_fused_seen == gnd_fused_seen && frm_gnd_rec_seen == gnd_rec_seen
                         && frm_vote_seen == vote_seen && frm_lab_total == lab_total && (vote_seen || !fus_seen)
                         && (vote_seen ? lab_total >= 4'(reg_sensor_count) && lab_total <= 4'(reg_sensor_count) + 4'd6
                                       : lab_total == 4'd0)
                         && frm_lab_count == labs_done
                         && labs_done <= (vote_seen ? lab_total : 4'(reg_sensor_count))));
    a_state_ego : assert property (@(posedge clk) disable iff (!rst_n)
        state != EGO || (desc_started && setup_seen && !ego_answered && ego_seen != frm_ego_valid
                         && end_wait == (frm_ego_valid ? 3'd1 : 3'd2)));
    a_state_done : assert property (@(posedge clk) disable iff (!rst_n)
        state != DONE || (frm_done && desc_started && setup_seen && ego_seen && ego_answered && end_wait == 3'd2));
    a_state_idle : assert property (@(posedge clk) disable iff (!rst_n)
        state != IDLE || (end_wait <= 3'd3 && (desc_started ? setup_seen && ego_seen && ego_answered
                          : end_wait == 3'd0 && !setup_seen && !dcu_seen && !desc_seen && !fus_seen && !ego_seen
                            && !ego_answered && labs_done == 4'd0 && !vote_seen && lab_total == 4'd0)));
    a_state_hold : assert property (@(posedge clk) disable iff (!rst_n)
        !frm_cal_hold || (in_setup && !frm_setup_start && !frm_div_run && !frm_div_ready));
    a_setup_late : assert property (@(posedge clk) disable iff (!rst_n) frm_desc_start || setup_late == 8'd0);
    a_divider : assert property (@(posedge clk) disable iff (!rst_n)
        in_setup && !frm_setup_start && !frm_cal_hold ?
            (frm_div_run ? !frm_div_ready && frm_div_sensor <= 3'd5 && frm_div_step <= 5'd27
                                 && since_setup == div_time
                               : frm_div_ready && since_setup >= 8'd169)
          : !frm_div_run && (!frm_setup_start || !frm_div_ready));
    a_due : assert property (@(posedge clk) disable iff (!rst_n)
        !ego_due_before || (state == EGO && frm_ego_valid));

    // Reach the end of a frame, one with two relabel passes, and a descriptor start held back by
    // the reciprocals
    c_done : cover property (@(posedge clk) disable iff (!rst_n) frm_done && reg_sensor_count == 3'd2);
    c_done_relabel : cover property (@(posedge clk) disable iff (!rst_n)
        frm_done && reg_sensor_count == 3'd2 && lab_total == 4'd4);
    c_setup : cover property (@(posedge clk) disable iff (!rst_n) frm_desc_start && since_setup == 8'(SETUP_MAX + 1));

endmodule
