// Frame controller proof wrapper

module hem_frame_ctrl_prop (
    input logic          clk,
    input logic          rst_n,
    input logic          reg_start,
    input logic          reg_start_busy,
    input logic          reg_cfg_legal,
    input logic [   2:0] reg_sensor_count,
    input logic [  95:0] reg_vunamb,
    input logic          cal_busy,
    input logic          dcu_setup_done,
    input logic          dma_desc_ar_done,
    input logic          dma_desc_done,
    input logic          dma_wr_idle,
    input logic          dma_ego_done,
    input logic          dma_bresp_err,
    input logic [   2:0] dma_bresp_sensor,
    input logic          dma_bresp_ego,
    input logic          dma_err_rresp_inc,
    input logic          dma_load_end,
    input logic          dma_load_rd_err,
    input logic [   2:0] dma_load_sensor,
    input logic          dma_load_relabel,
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
    input logic [   5:0] fus_misaligned,
    input logic          fus_vote_valid,
    input logic [   5:0] fus_vote_out,
    input logic          gnd_active,
    input logic          gnd_rec_en,
    input logic          gnd_fused_done,
    input logic          dma_gnd_bresp,
    input logic          dma_bresp_ground
);

    logic          frm_commit;
    logic          frm_busy;
    logic          frm_setup_start;
    logic          frm_cal_hold;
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
        .dma_load_end     (dma_load_end),
        .dma_load_rd_err  (dma_load_rd_err),
        .dma_load_sensor  (dma_load_sensor),
        .dma_load_relabel (dma_load_relabel),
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
        .fus_vote_valid   (fus_vote_valid),
        .fus_vote_out     (fus_vote_out),
        .cal_busy         (cal_busy),
        .cal_misaligned   (6'd0),
        .gnd_active       (gnd_active),
        .gnd_rec_en       (gnd_rec_en),
        .gnd_fused_done   (gnd_fused_done),
        .dma_gnd_bresp    (dma_gnd_bresp),
        .dma_bresp_ground (dma_bresp_ground),
        .frm_commit       (frm_commit),
        .frm_busy         (frm_busy),
        .frm_setup_start  (frm_setup_start),
        .frm_cal_hold     (frm_cal_hold),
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

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    // The setup follows the commit, or the end of a calibration step after it, by one cycle
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n)) begin
            a_setup_hold : assert (frm_setup_start == $past((frm_commit || frm_cal_hold) && !cal_busy)
                && frm_cal_hold == $past((frm_commit || frm_cal_hold) && cal_busy));
        end
    end

    // Bounds, invariants and the frame as they track it
    hem_frame_ctrl_inv u_inv (
        .clk             (clk),
        .rst_n           (rst_n),
        .reg_start       (reg_start),
        .reg_sensor_count(reg_sensor_count),
        .dcu_setup_done  (dcu_setup_done),
        .dma_desc_done   (dma_desc_done),
        .dma_wr_idle     (dma_wr_idle),
        .dma_ego_done    (dma_ego_done),
        .lab_done        (lab_done),
        .fus_done        (fus_done),
        .fus_vote_valid  (fus_vote_valid),
        .fus_vote_out    (fus_vote_out),
        .gnd_active      (gnd_active),
        .gnd_rec_en      (gnd_rec_en),
        .gnd_fused_done  (gnd_fused_done),
        .dma_gnd_bresp   (dma_gnd_bresp),
        .frm_commit      (frm_commit),
        .frm_busy        (frm_busy),
        .frm_setup_start (frm_setup_start),
        .frm_cal_hold    (frm_cal_hold),
        .frm_desc_start  (frm_desc_start),
        .frm_ego_valid   (frm_ego_valid),
        .frm_done        (frm_done),
        .frm_state       (u_dut.frm_state),
        .frm_dcu_ready   (u_dut.frm_dcu_ready),
        .frm_desc_seen   (u_dut.frm_desc_seen),
        .frm_fus_seen    (u_dut.frm_fus_seen),
        .frm_lab_count   (u_dut.frm_lab_count),
        .frm_vote_seen   (u_dut.frm_vote_seen),
        .frm_lab_total   (u_dut.frm_lab_total),
        .frm_gnd_fused_seen(u_dut.frm_gnd_fused_seen),
        .frm_gnd_rec_seen(u_dut.frm_gnd_rec_seen),
        .frm_div_run     (u_dut.frm_div_run),
        .frm_div_ready   (u_dut.frm_div_ready),
        .frm_div_sensor  (u_dut.frm_div_sensor),
        .frm_div_step    (u_dut.frm_div_step)
    );

    // Register file: START judged by the busy flag of its access cycle, one cycle before
    // reg_start, and never in two cycles running (Registers and frame controller)
    always_comb begin
        if (reg_start_busy) assume (reg_start);
        if (reg_start) assume (reg_start_busy == u_inv.busy_before && !u_inv.start_before);
        assume (reg_sensor_count >= 3'd1 && reg_sensor_count <= 3'd6);
    end

    // Active copies change only at an accepted START
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && !$past(frm_commit)) assume (reg_sensor_count == $past(reg_sensor_count));
    end

    // DCU, DMA, labeler and fusion: each hand-over once per frame and in its phase (Unit hand-overs).
    // The vote names configured sensors and comes before fus_done, and the label passes of its
    // sensors end after it. The loads' ends and read errors are left free.
    always_comb begin
        if (dcu_setup_done) assume (u_inv.setup_seen && !u_inv.dcu_seen && !frm_commit);
        if (dma_desc_done) assume (u_inv.desc_started && !u_inv.desc_seen && !frm_commit);
        if (fus_vote_valid)
            assume (u_inv.desc_started && !u_inv.vote_seen && !u_inv.fus_seen && !frm_commit
                && (fus_vote_out & ~u_inv.configured) == 6'd0);
        if (fus_done) assume (u_inv.desc_started && u_inv.vote_seen && !u_inv.fus_seen && !frm_commit);
        if (lab_done)
            assume (u_inv.desc_started && !frm_commit && (u_inv.labs_done < 4'(reg_sensor_count)
                || (u_inv.vote_seen && u_inv.labs_done < u_inv.lab_total)));
        if (dma_ego_done) assume (u_inv.ego_seen && !u_inv.ego_answered && !frm_commit);
        if (gnd_fused_done) assume (u_inv.desc_started && gnd_active && !u_inv.gnd_fused_seen && !frm_commit);
        if (dma_gnd_bresp) assume (u_inv.gnd_fused_seen && gnd_rec_en && !u_inv.gnd_rec_seen && !frm_commit);
    end

    // The ground unit's frame and record flags change only in the cycle after the setup (Ground plane)
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && !$past(frm_setup_start))
            assume (gnd_active == $past(gnd_active) && gnd_rec_en == $past(gnd_rec_en));
    end

endmodule
