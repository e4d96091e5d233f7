// Twist filter checker

module hem_kf_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] s_imu_tdata,
    input logic         s_imu_tvalid,
    input logic         s_imu_tready,
    input logic [127:0] m_kf_tdata,
    input logic         m_kf_tvalid,
    input logic         m_kf_tready,
    input logic         kf_rec_valid,
    input logic         dma_kf_rec_ready,
    input logic [ 39:0] kf_rec_addr,
    input logic [511:0] kf_rec_data,
    input logic         frm_commit,
    input logic         reg_kf_en,
    input logic [ 31:0] reg_kf_frame_time,
    input logic [ 31:0] reg_kf_gap,
    input logic [ 31:0] reg_kf_timeout,
    input logic         kf_ring_cur_ready,
    input logic [  1:0] kf_q_count,
    input logic [ 31:0] kf_q_head_gap,
    input logic         eng_start,
    input logic [  2:0] eng_job,
    input logic [ 31:0] eng_dt,
    input logic         eng_busy,
    input logic         eng_done
);

    localparam logic [2:0] JOB_ANC_STEP = 3'd1;
    localparam logic [2:0] JOB_ANC_PART = 3'd2;
    localparam logic [2:0] JOB_EXTRAP = 3'd5;

    logic         engine_running;

    // Track the engine job
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) engine_running <= 1'b0;
        else if (eng_start) engine_running <= 1'b1;
        else if (eng_done) engine_running <= 1'b0;
    end

    // Start the reset checks at the second edge in reset, because a flop that starts
    // random with its reset already low is cleared only by the first edge
    logic reset_held;
    initial reset_held = 1'b0;
    always @(posedge clk) reset_held <= !rst_n;

    // Streams are quiet in reset
    a_imu_ready_reset :
    assert property (@(posedge clk) !rst_n && reset_held |-> !s_imu_tready)
    else $error("hem_kf_chk: s_imu_tready high in reset in %m");

    a_out_valid_reset :
    assert property (@(posedge clk) !rst_n && reset_held |-> !m_kf_tvalid)
    else $error("hem_kf_chk: m_kf_tvalid high in reset in %m");

    // Output beats and records hold until taken
    a_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n) m_kf_tvalid && !m_kf_tready |=>
        m_kf_tvalid && $stable(
        m_kf_tdata
    ))
    else $error("hem_kf_chk: output beat changed before it was taken in %m");

    a_rec_stable :
    assert property (@(posedge clk) disable iff (!rst_n) kf_rec_valid && !dma_kf_rec_ready |=>
        kf_rec_valid && $stable(
        kf_rec_addr
    ) && $stable(
        kf_rec_data
    ))
    else $error("hem_kf_chk: record request changed before it was taken in %m");

    // The checker assumes the source keeps its beat stable
    a_imu_source_stable :
    assert property (@(posedge clk) disable iff (!rst_n) s_imu_tvalid && !s_imu_tready |=>
        s_imu_tvalid && $stable(
        s_imu_tdata
    ))
    else $error("hem_kf_chk: IMU source changed a beat that was not taken in %m");

    logic [2:0] commit_recent;
    logic       commit_before;

    // Follow the commits
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) commit_recent <= '0;
        else commit_recent <= {commit_recent[1:0], frm_commit};
    end

    always @(posedge clk) commit_before <= frm_commit;

    // Rules the filter proof assumes of the frame controller
    a_commit_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) frm_commit |-> commit_recent == '0)
    else $error("hem_kf_chk: START committed within three cycles of the last in %m");

    a_settings_held :
    assert property (@(posedge clk) disable iff (!rst_n) !commit_before |->
        $stable(
        reg_kf_en
    ) && $stable(
        reg_kf_frame_time
    ) && $stable(
        reg_kf_gap
    ) && $stable(
        reg_kf_timeout
    ))
    else $error("hem_kf_chk: active filter setting changed without a commit in %m");

    // Queue: at most two entries
    a_queue_count :
    assert property (@(posedge clk) disable iff (!rst_n) kf_q_count <= 2'd2)
    else $error("hem_kf_chk: %0d queue entries in %m", kf_q_count);

    // The anchor moves only once the current state has taken every stored sample, so
    // catching it up to a frame time never holds the stream off
    a_current_before_anchor :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_start && (eng_job == JOB_ANC_STEP || eng_job == JOB_ANC_PART || eng_job == JOB_EXTRAP)
        |-> !kf_ring_cur_ready)
    else $error("hem_kf_chk: anchor step started before the current state took a sample in %m");

    // A timeout extrapolates forward by at most the gap limit
    a_extrap_span :
    assert property (@(posedge clk) disable iff (!rst_n) eng_start && eng_job == JOB_EXTRAP |->
        eng_dt != '0 && eng_dt <= kf_q_head_gap)
    else
        $error(
            "hem_kf_chk: extrapolation over %0d ticks, gap limit %0d in %m", eng_dt, kf_q_head_gap
        );

    // Engine jobs one at a time
    a_engine_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n) eng_start |-> !eng_busy && !engine_running)
    else $error("hem_kf_chk: engine job started while one runs in %m");

endmodule

bind hem_kf hem_kf_chk u_hem_kf_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_imu_tdata      (s_imu_tdata),
    .s_imu_tvalid     (s_imu_tvalid),
    .s_imu_tready     (s_imu_tready),
    .m_kf_tdata       (m_kf_tdata),
    .m_kf_tvalid      (m_kf_tvalid),
    .m_kf_tready      (m_kf_tready),
    .kf_rec_valid     (kf_rec_valid),
    .dma_kf_rec_ready (dma_kf_rec_ready),
    .kf_rec_addr      (kf_rec_addr),
    .kf_rec_data      (kf_rec_data),
    .frm_commit       (frm_commit),
    .reg_kf_en        (reg_kf_en),
    .reg_kf_frame_time(reg_kf_frame_time),
    .reg_kf_gap       (reg_kf_gap),
    .reg_kf_timeout   (reg_kf_timeout),
    .kf_ring_cur_ready(kf_ring_cur_ready),
    .kf_q_count       (kf_q_count),
    .kf_q_head_gap    (kf_q_head_gap),
    .eng_start        (eng_start),
    .eng_job          (eng_job),
    .eng_dt           (eng_dt),
    .eng_busy         (eng_busy),
    .eng_done         (eng_done)
);

bind hem_kf hem_kf_inv #(
    .RING_ADDR_W(RING_ADDR_W)
) u_hem_kf_inv (
    .clk             (clk),
    .rst_n           (rst_n),
    .kf_in_done      (kf_in_done),
    .kf_in_accept    (kf_in_accept),
    .kf_in_sample    (kf_in_sample),
    .kf_ring_wr      (kf_ring_wr),
    .kf_ring_wr_data (kf_ring_wr_data),
    .kf_ring_rd      (kf_ring_rd),
    .kf_ring_rd_cur  (kf_ring_rd_cur),
    .kf_ring_rd_valid(kf_ring_rd_valid),
    .kf_ring_rd_data (kf_ring_rd_data),
    .kf_ring_anc_adv (kf_ring_anc_adv),
    .kf_ring_cur_adv (kf_ring_cur_adv),
    .kf_ring_copy    (kf_ring_copy),
    .kf_ring_flush   (kf_ring_flush),
    .kf_ring_entries (kf_ring_entries),
    .kf_q_busy       (kf_q_busy),
    .kf_q_flush      (kf_q_flush),
    .kf_q_hold_valid (kf_q_hold_valid),
    .kf_q_hold_time  (kf_q_hold_time),
    .kf_seq_anc_valid(kf_seq_anc_valid),
    .kf_seq_anc_time (kf_seq_anc_time),
    .eng_start       (eng_start),
    .eng_job         (eng_job),
    .eng_dt          (eng_dt),
    .eng_sample      (eng_sample)
);
