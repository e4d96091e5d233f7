// Calibration step and mount-matrix start proof wrapper

module hem_cal_start_prop (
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
    input logic [   31:0] reg_cal_ctrl,
    input logic [   31:0] reg_cal_step,
    input logic [   39:0] reg_cal_rec_addr,
    input logic [   23:0] reg_cal_sigma,
    input logic [   23:0] reg_cal_eps,
    input logic [   23:0] reg_cal_var_thr,
    input logic [   15:0] reg_cal_gate,
    input logic [   15:0] reg_cal_alat,
    input logic [    5:0] reg_cal_clear,
    input logic           reg_mode_3d,
    input logic           reg_prior_valid,
    input logic [   19:0] reg_prior_speed,
    input logic [   19:0] reg_prior_yaw,
    input logic [   15:0] reg_min_speed,
    input logic [  245:0] ref_info,
    input logic [  737:0] fus_cal_pred,
    input logic [   11:0] fus_cal_kind,
    input logic [    5:0] fus_cal_vert,
    input logic [  599:0] dcu_cal_geom,
    input logic           dma_cal_rec_ready,
    input logic           dma_cal_bresp,
    input logic           dma_cal_bresp_err
);

    logic cal_busy;
    logic frm_setup_start;
    logic frm_cal_hold;
    logic hold_before;
    logic gnd_active;
    logic gnd_rec_en;
    logic gnd_fused_done;
    logic dma_gnd_bresp;
    logic dma_bresp_ground;

    // Keep the ground unit off, as the calibration wrapper does
    assign gnd_active       = 1'b0;
    assign gnd_rec_en       = 1'b0;
    assign gnd_fused_done   = 1'b0;
    assign dma_gnd_bresp    = 1'b0;
    assign dma_bresp_ground = 1'b0;

    // Frame controller under the assumptions of its own proof, with the busy flag of the step
    hem_frame_ctrl_prop u_frame (.*);

    // Calibration unit with its engine cut, its mount-matrix start asserted
    hem_cal_prop #(
        .FRAME_CTRL(1'b1)
    ) u_cal (
        .*
    );

    assign cal_busy        = u_cal.cal_busy;
    assign frm_setup_start = u_frame.frm_setup_start;
    assign frm_cal_hold    = u_frame.frm_cal_hold;

    // Reach a START held for a step and its setup after the step
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) hold_before <= 1'b0;
        else hold_before <= frm_cal_hold;
    end

    always_comb begin
        if (rst_n) begin
            c_hold : cover (frm_cal_hold && u_cal.u_dut.cal_cfg_en);
            c_setup_after_step : cover (frm_setup_start && hold_before);
        end
    end

endmodule
