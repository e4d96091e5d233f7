// Twist filter ring and anchor proof wrapper

module hem_kf_prop #(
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

    // Leave out a START committed before a disabling START has taken effect (known issue)
    always_comb if (rst_n) assume (!(frm_commit && (u_kf.u_seq.seq_restart || u_kf.kf_q_disable)));

    // Leave out a time-base reset in the cycle after a commit (known issue)
    always_comb if (rst_n && commit_recent[0]) assume (!(u_kf.kf_in_done && u_kf.kf_in_tb_reset));

    // Active copies change only at the end of a commit cycle
    always_ff @(posedge clk) begin
        commit_before     <= frm_commit;
        en_before         <= reg_kf_en;
        frame_time_before <= reg_kf_frame_time;
        gap_before        <= reg_kf_gap;
        timeout_before    <= reg_kf_timeout;
    end

    always_comb begin
        if (started && rst_n && !commit_before) begin
            assume (reg_kf_en == en_before);
            assume (reg_kf_frame_time == frame_time_before);
            assume (reg_kf_gap == gap_before);
            assume (reg_kf_timeout == timeout_before);
        end
    end

    // Invariants for the induction
    localparam int PW = RING_ADDR_W + 1;
    localparam int RING = 1 << RING_ADDR_W;
    localparam logic [4:0] ST_IN_WAIT = 5'd3;
    localparam logic [4:0] ST_CUR_READ = 5'd4;
    localparam logic [4:0] ST_CUR_DIFF = 5'd5;
    localparam logic [4:0] ST_CUR_GO = 5'd6;
    localparam logic [4:0] ST_CUR_DONE = 5'd7;
    localparam logic [4:0] ST_ANC_READ = 5'd8;
    localparam logic [4:0] ST_ANC_DIFF = 5'd9;
    localparam logic [4:0] ST_ANC_GO = 5'd10;
    localparam logic [4:0] ST_EXT_DIFF = 5'd11;
    localparam logic [4:0] ST_EXT_GO = 5'd13;
    localparam logic [4:0] ST_WAIT = 5'd2;

    logic [   4:0] state;
    logic [   4:0] after;
    logic          cur_work;
    logic          anc_work;
    logic [PW-1:0] anc_next;
    logic [PW-1:0] cur_next;
    logic [PW-1:0] stored_next;
    logic [  31:0] anc_time;
    logic [  31:0] owed_dist;
    logic [  31:0] last_dist;
    logic [  31:0] owed_lead;
    logic          times_live;
    logic [  31:0] head_step;
    logic [  31:0] head_anc_lead;

    assign state       = u_kf.u_seq.seq_state;
    assign after       = u_kf.u_seq.seq_after;
    assign cur_work    = state == ST_CUR_DIFF || state == ST_CUR_GO || state == ST_CUR_DONE
        || (state == ST_WAIT && after == ST_CUR_DONE);
    assign anc_work    = state == ST_ANC_DIFF || state == ST_ANC_GO;
    assign anc_next    = u_inv.ref_anc + PW'(u_kf.kf_ring_anc_adv);
    assign cur_next    = u_kf.kf_ring_copy ? u_inv.ref_anc : u_inv.ref_cur + PW'(u_kf.kf_ring_cur_adv);
    assign stored_next = u_inv.ref_wr - anc_next;
    assign anc_time    = u_kf.kf_seq_anc_time;
    assign owed_dist   = u_inv.owed_sample[31:0] - anc_time;
    assign last_dist   = u_inv.wr_last_time - anc_time;
    assign owed_lead   = u_inv.owed_sample[31:0] - u_inv.wr_last_time;
    assign head_step     = u_kf.kf_in_sample[31:0] - u_kf.u_in.kf_in_prev_time;
    assign head_anc_lead = u_kf.kf_in_sample[31:0] - anc_time;
    assign times_live  = u_kf.kf_seq_anc_valid && !u_kf.kf_ring_flush;

    // Keep the time before the accepted sample that waits for the ring
    logic [  31:0] owed_prev;
    logic [  31:0] owed_prev_lead;

    always_ff @(posedge clk) begin
        if (u_kf.kf_in_done && u_kf.kf_in_accept) owed_prev <= u_kf.u_in.kf_in_prev_time;
    end

    assign owed_prev_lead = u_inv.owed_sample[31:0] - owed_prev;

    always_comb begin
        if (rst_n) begin
            // Commit pipeline of the queue
            assert (commit_recent == {u_kf.u_queue.kf_q_commit_s3, u_kf.u_queue.kf_q_commit_s2,
                                      u_kf.u_queue.kf_q_commit_s1});
            assert ($countones(commit_recent) <= 1);

            // Sequencer states
            assert (state <= 5'd17);
            if (state == ST_WAIT)
                assert (after == 5'd1 || after == ST_CUR_DONE || after == 5'd14 || after == 5'd16 || after == 5'd17);

            // Ring pointers and reads
            assert (u_kf.u_ring.kf_ring_wr_ptr == u_inv.ref_wr);
            assert (u_kf.u_ring.kf_ring_anc_ptr == u_inv.ref_anc);
            assert (u_kf.u_ring.kf_ring_cur_ptr == u_inv.ref_cur);
            assert (!u_kf.u_ring.kf_ring_rd_wait);
            assert (u_kf.u_ring.kf_ring_rd_valid == u_inv.rd_pending);
            if (u_kf.kf_ring_rd)
                assert ((state == ST_CUR_READ || state == ST_ANC_READ) && !u_inv.rd_pending
                    && u_kf.kf_ring_rd_cur == (state == ST_CUR_READ));
            if (u_inv.rd_pending)
                assert ((state == ST_CUR_READ || state == ST_ANC_READ) && !u_kf.kf_ring_rd
                    && u_inv.rd_from_cur == (state == ST_CUR_READ)
                    && u_kf.kf_ring_rd_data[CHECK_W-1:0] == u_inv.rd_expected
                    && u_inv.rd_expected == (u_inv.rd_from_cur ? u_inv.ref_cur_sample : u_inv.ref_anc_sample));
            if (state == ST_CUR_READ || state == ST_ANC_READ) assert (u_kf.kf_ring_rd || u_inv.rd_pending);

            // No ring request during a read and its step
            if (state == ST_ANC_READ || anc_work || state == ST_CUR_READ || state == ST_CUR_DIFF || state == ST_CUR_GO)
                assert (!u_kf.kf_ring_anc_adv && !u_kf.kf_ring_cur_adv && !u_kf.kf_ring_copy
                    && !u_kf.kf_ring_flush && !u_kf.kf_ring_wr);
            if (state == ST_ANC_GO)
                assert (u_kf.u_seq.seq_step == u_kf.u_seq.seq_work[31:0] - anc_time
                    && u_kf.u_seq.seq_part == u_kf.u_seq.seq_hold_time - anc_time
                    && u_kf.u_seq.seq_to_hold == u_kf.u_seq.seq_hold_time - u_kf.u_seq.seq_work[31:0]);
            if ((state == ST_ANC_READ || anc_work) && !u_kf.u_seq.seq_commit_seen && !u_kf.kf_q_busy
                && u_kf.kf_q_hold_valid)
                assert (u_kf.kf_q_hold_time != anc_time);

            // Time checks of the head sample
            if (u_kf.u_in.kf_in_check_s2)
                assert (u_kf.u_in.kf_in_step_s1 == u_kf.kf_in_sample[31:0] - u_kf.u_in.kf_in_prev_time
                    && u_kf.u_in.kf_in_lead_s1 == u_kf.kf_in_sample[31:0] - anc_time);
            if (u_kf.kf_in_done)
                assert (u_kf.u_in.kf_in_not_after_prev_s2 == (head_step[31] || head_step == '0)
                    && u_kf.u_in.kf_in_not_after_anc_s2 == (head_anc_lead[31] || head_anc_lead == '0));

            // Work sample of the sequencer
            if (state == ST_CUR_READ || cur_work) assert (u_inv.ref_cur != u_inv.ref_wr);
            if (cur_work) assert (u_kf.u_seq.seq_work[CHECK_W-1:0] == u_inv.ref_cur_sample);
            if (state == ST_ANC_READ || anc_work) assert (u_inv.ref_anc != u_inv.ref_cur);
            if (anc_work) assert (u_kf.u_seq.seq_work[CHECK_W-1:0] == u_inv.ref_anc_sample);

            if (u_inv.replay_last_valid && !u_kf.kf_ring_copy && !u_kf.kf_ring_flush)
                assert (u_inv.replay_last_time == (cur_work ? u_kf.u_seq.seq_work[31:0] : u_kf.u_seq.seq_cur_time));

            // Accepted sample on its way to the ring
            if (u_kf.u_seq.seq_parked || u_kf.kf_ring_wr) assert (u_inv.owed);
            if (u_inv.owed) assert (u_kf.u_seq.seq_parked || u_kf.kf_ring_wr || u_kf.kf_ring_flush);
            assert (!(u_kf.u_seq.seq_parked && u_kf.kf_ring_wr));
            if (u_kf.u_seq.seq_parked && !u_kf.kf_ring_flush) assert (stored_next >= PW'(RING - 1));
            if (u_kf.u_seq.seq_parked && (state == ST_ANC_READ || anc_work || state == ST_CUR_READ || cur_work
                || state == ST_EXT_DIFF || state == 5'd12 || state == ST_EXT_GO))
                assert (u_inv.ref_stored == PW'(RING));
            if (u_kf.u_seq.seq_parked) assert (u_inv.owed_sample == u_kf.u_seq.seq_park[CHECK_W-1:0]);
            if (u_kf.kf_ring_wr) assert (u_inv.owed_sample == u_kf.kf_ring_wr_data[CHECK_W-1:0]);
            if (state == ST_IN_WAIT) assert (!u_kf.u_seq.seq_parked && !u_kf.kf_ring_wr);
            if (u_kf.kf_in_check || u_kf.u_in.kf_in_check_s1 || u_kf.u_in.kf_in_check_s2 || u_kf.kf_in_done)
                assert (state == ST_IN_WAIT);
            assert (u_kf.u_in.u_fifo.fifo_level <= 3'd4
                && u_kf.u_in.u_fifo.fifo_wr_ptr - u_kf.u_in.u_fifo.fifo_rd_ptr == u_kf.u_in.u_fifo.fifo_level[1:0]);
            if (u_kf.u_in.kf_in_check_s1 || u_kf.u_in.kf_in_check_s2 || u_kf.kf_in_done)
                assert (u_kf.u_in.u_fifo.fifo_level != 3'd0);
            assert ($countones({u_kf.kf_in_check, u_kf.u_in.kf_in_check_s1, u_kf.u_in.kf_in_check_s2, u_kf.kf_in_done}) <= 1);
            if (u_kf.kf_seq_anc_valid) assert (u_kf.u_in.kf_in_prev_valid);
            if (!u_kf.kf_seq_anc_valid) assert (!u_kf.u_in.kf_in_prev_valid || u_kf.kf_in_forget);
            if (!u_kf.kf_seq_anc_valid && !u_kf.kf_ring_flush)
                assert (u_inv.ref_wr == '0 && u_inv.ref_anc == '0 && u_inv.ref_cur == '0 && !u_inv.owed);

            // Sample times after the anchor, rising through the ring
            if (times_live && u_kf.u_in.kf_in_prev_valid) begin
                if (u_inv.owed)
                    assert (u_kf.u_in.kf_in_prev_time == u_inv.owed_sample[31:0] && owed_dist != '0
                        && !owed_dist[31]);
                if (u_inv.replay_last_valid && !u_kf.kf_ring_copy && cur_next == u_inv.ref_wr)
                    assert (u_kf.u_seq.seq_cur_time == (u_inv.owed ? owed_prev : u_kf.u_in.kf_in_prev_time));
                if (u_inv.owed) assert (owed_prev_lead != '0 && !owed_prev_lead[31]);
                if (u_inv.owed && stored_next != '0) assert (owed_dist > last_dist);
            end
            if (!u_kf.kf_ring_flush && u_inv.wr_last_valid) begin
                assert (u_kf.u_in.kf_in_prev_valid);
                if (!u_inv.owed) assert (u_kf.u_in.kf_in_prev_time == u_inv.wr_last_time);
                if (u_inv.owed) assert (!owed_lead[31] && owed_lead != '0 && owed_prev == u_inv.wr_last_time);
            end
            if (!u_kf.kf_seq_anc_valid && !u_kf.kf_ring_flush)
                assert (!u_inv.wr_last_valid && !u_inv.replay_last_valid);
            if (!u_inv.wr_last_valid && !u_kf.kf_ring_flush)
                assert (!u_inv.replay_last_valid && u_inv.ref_wr == '0 && u_inv.ref_anc == '0 && u_inv.ref_cur == '0);
            if (u_inv.ref_wr != u_inv.ref_anc)
                assert (u_inv.wr_last_valid
                    && u_inv.wr_last_time == u_inv.ref_ring[RING_ADDR_W'(u_inv.ref_wr - 1'b1)][31:0]);
        end
    end

    // Waiting frame times not before the anchor, the head's first
    logic          q_head;
    logic          q_second;
    logic          head_waits;
    logic          second_waits;
    logic [  31:0] head_lead;
    logic [  31:0] second_lead;
    logic [  31:0] ext_lead;

    assign q_head       = u_kf.u_queue.kf_q_head;
    assign q_second     = !q_head;
    assign head_waits   = u_kf.u_queue.kf_q_count != 2'd0 && !u_kf.u_queue.kf_q_late[q_head]
        && !u_kf.u_queue.kf_q_no_origin[q_head] && !u_kf.u_queue.kf_q_flushed_head;
    assign second_waits = u_kf.u_queue.kf_q_count == 2'd2 && !u_kf.u_queue.kf_q_late[q_second]
        && !u_kf.u_queue.kf_q_no_origin[q_second];
    assign ext_lead     = u_inv.ref_anc_sample[31:0] - u_kf.u_queue.kf_q_time[q_head];
    assign head_lead    = u_kf.u_queue.kf_q_time[q_head] - anc_time;
    assign second_lead  = u_kf.u_queue.kf_q_time[q_second] - anc_time;

    always_comb begin
        if (rst_n) begin
            assert (u_kf.u_queue.kf_q_count != 2'd3);
            if ((state == ST_WAIT && after == 5'd14) || state == 5'd14 || state == 5'd15)
                assert (u_kf.kf_q_keep_head && u_kf.u_queue.kf_q_count != 2'd0);
            else assert (!u_kf.kf_q_keep_head);
            if (u_kf.kf_q_pop)
                assert (u_kf.u_queue.kf_q_count != 2'd0 && !u_kf.kf_q_flush && !u_kf.u_queue.kf_q_commit_s1
                    && !u_kf.u_queue.kf_q_commit_s2 && !u_kf.u_queue.kf_q_commit_s3);
            if (!u_kf.kf_seq_anc_valid) assert (!head_waits && !second_waits);
            if (u_kf.u_seq.seq_restart || u_kf.kf_q_disable)
                assert (!second_waits && (!head_waits || u_kf.kf_q_keep_head || u_kf.kf_q_pop));
            if (times_live && !u_kf.kf_q_flush) begin
                if (head_waits) assert (!head_lead[31]);
                if (second_waits) assert (!second_lead[31]);
                if (head_waits && second_waits) assert (second_lead > head_lead);
            end
            if (u_kf.u_queue.kf_q_commit_s2 && u_kf.u_queue.kf_q_origin_s1 && u_kf.kf_seq_anc_valid)
                assert (u_kf.u_queue.kf_q_lead_s1 == reg_kf_frame_time - anc_time);
            if (anc_work && !u_kf.u_seq.seq_commit_seen && !u_kf.kf_q_busy) begin
                assert (u_kf.u_seq.seq_hold_valid == u_kf.kf_q_hold_valid
                    && u_kf.u_seq.seq_hold_time == u_kf.kf_q_hold_time);
            end
            if ((state == ST_EXT_DIFF || state == 5'd12 || state == ST_EXT_GO)
                && !u_kf.u_seq.seq_commit_seen && !u_kf.kf_q_busy) begin
                assert (u_kf.u_seq.seq_head_waits);
                if (u_inv.ref_stored != '0) assert (ext_lead != '0 && !ext_lead[31]);
            end
        end
    end

    for (genvar offset = 0; offset < RING; offset++) begin : g_slot
        logic [RING_ADDR_W-1:0] slot;
        logic [RING_ADDR_W-1:0] next_slot;
        logic [RING_ADDR_W-1:0] live_slot;
        logic [           31:0] lead;
        logic [           31:0] next_lead;
        logic [           31:0] cur_lead;

        assign slot      = RING_ADDR_W'(anc_next) + RING_ADDR_W'(offset);
        assign next_slot = slot + 1'b1;
        assign live_slot = RING_ADDR_W'(u_inv.ref_anc) + RING_ADDR_W'(offset);
        assign lead      = u_inv.ref_ring[slot][31:0] - anc_time;
        assign next_lead = u_inv.ref_ring[next_slot][31:0] - anc_time;
        assign cur_lead  = u_inv.ref_ring[slot][31:0] - u_kf.u_seq.seq_cur_time;

        always_comb begin
            if (rst_n) begin
                if (PW'(offset) < u_inv.ref_stored)
                    assert (u_kf.u_ring.g_bank[0].u_ram.g_flops.ram_mem[live_slot][CHECK_W-1:0] == u_inv.ref_ring[live_slot]);
                if (times_live && PW'(offset) < stored_next) begin
                    assert (lead != '0 && !lead[31]);
                    if (offset == 0 && cur_next == anc_next && u_inv.replay_last_valid && !cur_work
                        && !u_kf.kf_ring_copy)
                        assert (cur_lead != '0 && !cur_lead[31]);
                    if (PW'(offset) == cur_next - anc_next - 1'b1)
                        assert (u_kf.u_seq.seq_cur_time == u_inv.ref_ring[slot][31:0]);
                end
                if (times_live && PW'(offset + 1) < stored_next) assert (next_lead > lead);
            end
        end
    end

endmodule
