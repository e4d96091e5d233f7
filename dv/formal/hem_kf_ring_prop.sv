// Filter ring and anchor proof wrapper

module hem_kf_ring_prop #(
    parameter int RING_ADDR_W = 2,
    parameter int CHECK_W     = 40
) (
    input logic          clk,
    input logic          rst_n,
    input logic [ 127:0] s_imu_tdata,
    input logic          s_imu_tvalid,
    input logic          m_kf_tready,
    input logic          frm_commit,
    input logic          reg_kf_en,
    input logic          reg_kf_out_en,
    input logic [   3:0] reg_kf_reject_max,
    input logic [  31:0] reg_kf_frame_time,
    input logic [  39:0] reg_kf_rec_addr,
    input logic [  31:0] reg_kf_tick,
    input logic [  31:0] reg_kf_gap,
    input logic [  31:0] reg_kf_timeout,
    input logic [  23:0] reg_kf_gate,
    input logic [  23:0] reg_kf_q_acc,
    input logic [  23:0] reg_kf_q_att,
    input logic [  23:0] reg_kf_q_abias,
    input logic [  23:0] reg_kf_q_gbias,
    input logic [  23:0] reg_kf_r_gyro,
    input logic [  23:0] reg_kf_r_vz,
    input logic [  23:0] reg_kf_p0_vel,
    input logic [  23:0] reg_kf_p0_att,
    input logic [  23:0] reg_kf_p0_abias,
    input logic [  23:0] reg_kf_p0_gbias,
    input logic [  31:0] reg_kf_att_init,
    input logic          reg_kf_snap_req,
    input logic          fus_done,
    input logic [ 159:0] fus_twist,
    input logic [ 479:0] fus_cov,
    input logic [  31:0] fus_status,
    input logic [ 614:0] fus_kf_info,
    input logic [ 204:0] fus_kf_infovec,
    input logic [   4:0] fus_kf_held,
    input logic [   4:0] fus_kf_failed,
    input logic          dma_ego_done,
    input logic          dma_kf_rec_ready,
    input logic          dma_kf_bresp,
    input logic          dma_kf_bresp_err
);

    logic         s_imu_tready;
    logic [127:0] m_kf_tdata;
    logic         m_kf_tvalid;
    logic         kf_rec_valid;
    logic [ 39:0] kf_rec_addr;
    logic [511:0] kf_rec_data;
    logic         kf_done;
    logic         kf_err;
    logic [ 11:0] kf_cnt_inc;
    logic [ 31:0] kf_status;
    logic [223:0] kf_snap;
    logic [223:0] kf_snap_live;

    hem_kf #(
        .RING_ADDR_W(RING_ADDR_W)
    ) u_kf (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_imu_tdata      (s_imu_tdata),
        .s_imu_tvalid     (s_imu_tvalid),
        .s_imu_tready     (s_imu_tready),
        .m_kf_tdata       (m_kf_tdata),
        .m_kf_tvalid      (m_kf_tvalid),
        .m_kf_tready      (m_kf_tready),
        .frm_commit       (frm_commit),
        .reg_kf_en        (reg_kf_en),
        .reg_kf_out_en    (reg_kf_out_en),
        .reg_kf_reject_max(reg_kf_reject_max),
        .reg_kf_frame_time(reg_kf_frame_time),
        .reg_kf_rec_addr  (reg_kf_rec_addr),
        .reg_kf_tick      (reg_kf_tick),
        .reg_kf_gap       (reg_kf_gap),
        .reg_kf_timeout   (reg_kf_timeout),
        .reg_kf_gate      (reg_kf_gate),
        .reg_kf_q_acc     (reg_kf_q_acc),
        .reg_kf_q_att     (reg_kf_q_att),
        .reg_kf_q_abias   (reg_kf_q_abias),
        .reg_kf_q_gbias   (reg_kf_q_gbias),
        .reg_kf_r_gyro    (reg_kf_r_gyro),
        .reg_kf_r_vz      (reg_kf_r_vz),
        .reg_kf_p0_vel    (reg_kf_p0_vel),
        .reg_kf_p0_att    (reg_kf_p0_att),
        .reg_kf_p0_abias  (reg_kf_p0_abias),
        .reg_kf_p0_gbias  (reg_kf_p0_gbias),
        .reg_kf_att_init  (reg_kf_att_init),
        .reg_kf_snap_req  (reg_kf_snap_req),
        .fus_done         (fus_done),
        .fus_twist        (fus_twist),
        .fus_cov          (fus_cov),
        .fus_status       (fus_status),
        .fus_kf_info      (fus_kf_info),
        .fus_kf_infovec   (fus_kf_infovec),
        .fus_kf_held      (fus_kf_held),
        .fus_kf_failed    (fus_kf_failed),
        .dma_ego_done     (dma_ego_done),
        .kf_rec_valid     (kf_rec_valid),
        .dma_kf_rec_ready (dma_kf_rec_ready),
        .kf_rec_addr      (kf_rec_addr),
        .kf_rec_data      (kf_rec_data),
        .dma_kf_bresp     (dma_kf_bresp),
        .dma_kf_bresp_err (dma_kf_bresp_err),
        .kf_done          (kf_done),
        .kf_err           (kf_err),
        .kf_cnt_inc       (kf_cnt_inc),
        .kf_status        (kf_status),
        .kf_snap          (kf_snap),
        .kf_snap_live     (kf_snap_live)
    );

    hem_kf_inv #(
        .RING_ADDR_W(RING_ADDR_W),
        .CHECK_W    (CHECK_W)
    ) u_inv (
        .clk             (clk),
        .rst_n           (rst_n),
        .kf_in_done      (u_kf.kf_in_done),
        .kf_in_accept    (u_kf.kf_in_accept),
        .kf_in_sample    (u_kf.kf_in_sample),
        .kf_ring_wr      (u_kf.kf_ring_wr),
        .kf_ring_wr_data (u_kf.kf_ring_wr_data),
        .kf_ring_rd      (u_kf.kf_ring_rd),
        .kf_ring_rd_cur  (u_kf.kf_ring_rd_cur),
        .kf_ring_rd_valid(u_kf.kf_ring_rd_valid),
        .kf_ring_rd_data (u_kf.kf_ring_rd_data),
        .kf_ring_anc_adv (u_kf.kf_ring_anc_adv),
        .kf_ring_cur_adv (u_kf.kf_ring_cur_adv),
        .kf_ring_copy    (u_kf.kf_ring_copy),
        .kf_ring_flush   (u_kf.kf_ring_flush),
        .kf_ring_entries (u_kf.kf_ring_entries),
        .kf_q_busy       (u_kf.kf_q_busy),
        .kf_q_flush      (u_kf.kf_q_flush),
        .kf_q_hold_valid (u_kf.kf_q_hold_valid),
        .kf_q_hold_time  (u_kf.kf_q_hold_time),
        .kf_seq_anc_valid(u_kf.kf_seq_anc_valid),
        .kf_seq_anc_time (u_kf.kf_seq_anc_time),
        .eng_start       (u_kf.eng_start),
        .eng_job         (u_kf.eng_job),
        .eng_dt          (u_kf.eng_dt),
        .eng_sample      (u_kf.eng_sample)
    );

    logic        started = 1'b0;
    logic        commit_before;
    logic [ 2:0] commit_recent;
    logic        en_before;
    logic [31:0] frame_time_before;
    logic [31:0] gap_before;
    logic [31:0] timeout_before;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    // A START is judged for three cycles after its commit, and a frame lasts longer
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) commit_recent <= '0;
        else commit_recent <= {commit_recent[1:0], frm_commit};
    end

    always_comb if (rst_n && commit_recent != '0) assume (!frm_commit);

    // Active copies change only at the end of a commit cycle
    always_ff @(posedge clk) begin
        commit_before     <= frm_commit;
        en_before         <= reg_kf_en;
        frame_time_before <= reg_kf_frame_time;
        gap_before        <= reg_kf_gap;
        timeout_before    <= reg_kf_timeout;
    end

    // Reach a stored sample, an anchor step, a second replay read and a held anchor
    always_comb begin
        if (rst_n) begin
            c_ring_write : cover (u_kf.kf_ring_wr);
            c_anchor_step : cover (u_kf.eng_start && u_kf.eng_job == 3'd1);
            c_replay_order : cover (u_kf.kf_ring_rd_valid && u_inv.rd_from_cur && u_inv.replay_last_valid);
            c_anchor_at_hold : cover (u_kf.kf_seq_anc_valid && u_kf.kf_q_hold_valid
                && u_kf.kf_seq_anc_time == u_kf.kf_q_hold_time);
        end
    end

    always_comb begin
        if (started && rst_n && !commit_before) begin
            assume (reg_kf_en == en_before);
            assume (reg_kf_frame_time == frame_time_before);
            assume (reg_kf_gap == gap_before);
            assume (reg_kf_timeout == timeout_before);
        end
    end

endmodule
