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
    input logic         kf_ring_wr,
    input logic [127:0] kf_ring_wr_data,
    input logic         kf_ring_rd,
    input logic         kf_ring_rd_cur,
    input logic         kf_ring_rd_valid,
    input logic [127:0] kf_ring_rd_data,
    input logic         kf_ring_anc_adv,
    input logic         kf_ring_cur_adv,
    input logic         kf_ring_copy,
    input logic         kf_ring_flush,
    input logic [  9:0] kf_ring_entries,
    input logic         kf_ring_cur_ready,
    input logic [  1:0] kf_q_count,
    input logic         kf_q_hold_valid,
    input logic [ 31:0] kf_q_hold_time,
    input logic [ 31:0] kf_q_head_gap,
    input logic         kf_q_busy,
    input logic         kf_seq_anc_valid,
    input logic [ 31:0] kf_seq_anc_time,
    input logic         eng_start,
    input logic [  2:0] eng_job,
    input logic [ 31:0] eng_dt,
    input logic         eng_busy,
    input logic         eng_done
);

    localparam int RING = 512;
    localparam logic [2:0] JOB_ANC_STEP = 3'd1;
    localparam logic [2:0] JOB_ANC_PART = 3'd2;
    localparam logic [2:0] JOB_EXTRAP = 3'd5;

    logic [127:0] ring_mem          [RING];
    int           ring_wr;
    int           ring_anc;
    int           ring_cur;
    logic [127:0] ring_expected     [   $];
    logic [127:0] ring_head;
    int           ring_pending;
    logic         ring_last_valid;
    logic [ 31:0] ring_last_time;
    logic         ring_after_last;
    logic         replay_last_valid;
    logic [ 31:0] replay_last_time;
    logic         replay_after_last;
    logic         ring_read_cur;
    logic         engine_running;

    // Model the ring from its pointer moves
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ring_wr  <= 0;
            ring_anc <= 0;
            ring_cur <= 0;
            ring_expected.delete();
            ring_last_valid   <= 1'b0;
            ring_last_time    <= '0;
            replay_last_valid <= 1'b0;
            replay_last_time  <= '0;
            ring_read_cur     <= 1'b0;
        end else if (kf_ring_flush) begin
            ring_wr           <= 0;
            ring_anc          <= 0;
            ring_cur          <= 0;
            ring_last_valid   <= 1'b0;
            replay_last_valid <= 1'b0;
        end else begin
            if (kf_ring_rd) begin
                ring_expected.push_back(ring_mem[(kf_ring_rd_cur?ring_cur : ring_anc)%RING]);
                ring_read_cur <= kf_ring_rd_cur;
            end
            if (kf_ring_rd_valid && ring_expected.size() != 0) void'(ring_expected.pop_front());
            if (kf_ring_wr) begin
                ring_mem[ring_wr%RING] <= kf_ring_wr_data;
                ring_wr                <= ring_wr + 1;
                ring_last_valid        <= 1'b1;
                ring_last_time         <= kf_ring_wr_data[31:0];
            end
            if (kf_ring_anc_adv) ring_anc <= ring_anc + 1;
            if (kf_ring_copy) begin
                ring_cur          <= ring_anc;
                replay_last_valid <= 1'b0;
            end else if (kf_ring_cur_adv) begin
                ring_cur <= ring_cur + 1;
            end
            if (kf_ring_rd_valid && ring_read_cur) begin
                replay_last_valid <= 1'b1;
                replay_last_time  <= kf_ring_rd_data[31:0];
            end
        end
    end

    always_comb begin
        ring_head    = ring_expected.size() != 0 ? ring_expected[0] : '0;
        ring_pending = ring_expected.size();
    end
    assign ring_after_last   = $signed(kf_ring_wr_data[31:0] - ring_last_time) > 0;
    assign replay_after_last = $signed(kf_ring_rd_data[31:0] - replay_last_time) > 0;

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

    // Ring: at most 512 samples, none overwritten, none read twice out of place
    a_ring_no_overrun :
    assert property (@(posedge clk) disable iff (!rst_n) kf_ring_wr && !kf_ring_flush |->
        ring_wr - ring_anc < RING)
    else $error("hem_kf_chk: write into a full ring in %m");

    a_ring_entries :
    assert property (@(posedge clk) disable iff (!rst_n) int'(kf_ring_entries) == ring_wr - ring_anc)
    else
        $error(
            "hem_kf_chk: ring count %0d, expected %0d in %m", kf_ring_entries, ring_wr - ring_anc
        );

    a_ring_anc_behind_cur :
    assert property (@(posedge clk) disable iff (!rst_n) kf_ring_anc_adv && !kf_ring_flush |->
        ring_anc < ring_cur)
    else $error("hem_kf_chk: anchor passed a sample the current state has not taken in %m");

    a_ring_cur_behind_wr :
    assert property (@(posedge clk) disable iff (!rst_n) kf_ring_cur_adv && !kf_ring_flush |->
        ring_cur < ring_wr)
    else $error("hem_kf_chk: current state passed the newest sample in %m");

    a_ring_read_data :
    assert property (@(posedge clk) disable iff (!rst_n) kf_ring_rd_valid |->
        ring_pending != 0 && kf_ring_rd_data === ring_head)
    else
        $error(
            "hem_kf_chk: ring read returned %h, expected %h in %m",
            $sampled(
                kf_ring_rd_data
            ),
            $sampled(
                ring_head
            )
        );

    a_ring_time_order :
    assert property (@(posedge clk) disable iff (!rst_n) kf_ring_wr && ring_last_valid |->
        ring_after_last)
    else $error("hem_kf_chk: ring sample not after the previous one in %m");

    a_replay_time_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        kf_ring_rd_valid && ring_read_cur && replay_last_valid |-> replay_after_last)
    else $error("hem_kf_chk: current state read a sample out of time order in %m");

    // Queue: at most two entries, and the anchor never passes a queued frame time. A time-base
    // reset takes the new origin in the cycle of the ring flush, while the queue drops the
    // flushed entries one cycle later, so that cycle is left out.
    a_queue_count :
    assert property (@(posedge clk) disable iff (!rst_n) kf_q_count <= 2'd2)
    else $error("hem_kf_chk: %0d queue entries in %m", kf_q_count);

    a_anchor_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        kf_seq_anc_valid && kf_q_hold_valid && !kf_q_busy && !kf_ring_flush |->
        $signed(
        kf_q_hold_time - kf_seq_anc_time
    ) >= 0)
    else
        $error(
            "hem_kf_chk: anchor at %0d passed the frame time %0d in %m",
            kf_seq_anc_time,
            kf_q_hold_time
        );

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
    .kf_ring_wr       (kf_ring_wr),
    .kf_ring_wr_data  (kf_ring_wr_data),
    .kf_ring_rd       (kf_ring_rd),
    .kf_ring_rd_cur   (kf_ring_rd_cur),
    .kf_ring_rd_valid (kf_ring_rd_valid),
    .kf_ring_rd_data  (kf_ring_rd_data),
    .kf_ring_anc_adv  (kf_ring_anc_adv),
    .kf_ring_cur_adv  (kf_ring_cur_adv),
    .kf_ring_copy     (kf_ring_copy),
    .kf_ring_flush    (kf_ring_flush),
    .kf_ring_entries  (kf_ring_entries),
    .kf_ring_cur_ready(kf_ring_cur_ready),
    .kf_q_count       (kf_q_count),
    .kf_q_hold_valid  (kf_q_hold_valid),
    .kf_q_hold_time   (kf_q_hold_time),
    .kf_q_head_gap    (kf_q_head_gap),
    .kf_q_busy        (kf_q_busy),
    .kf_seq_anc_valid (kf_seq_anc_valid),
    .kf_seq_anc_time  (kf_seq_anc_time),
    .eng_start        (eng_start),
    .eng_job          (eng_job),
    .eng_dt           (eng_dt),
    .eng_busy         (eng_busy),
    .eng_done         (eng_done)
);
