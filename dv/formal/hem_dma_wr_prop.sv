// DMA write side proof wrapper

module hem_dma_wr_prop (
    input logic          clk,
    input logic          rst_n,
    input logic          m_axi_awready,
    input logic          m_axi_wready,
    input logic [   3:0] m_axi_bid,
    input logic [   1:0] m_axi_bresp,
    input logic          m_axi_bvalid,
    input logic          lab_wr_start,
    input logic [   2:0] lab_wr_sensor,
    input logic [  39:0] lab_wr_addr,
    input logic [  12:0] lab_wr_count,
    input logic          lab_beat_valid,
    input logic [ 127:0] lab_beat_data,
    input logic          frm_ego_valid,
    input logic [1023:0] frm_ego_data,
    input logic [  39:0] reg_ego_addr,
    input logic          kf_rec_valid,
    input logic [  39:0] kf_rec_addr,
    input logic [ 511:0] kf_rec_data,
    input logic          cal_rec_valid,
    input logic [  39:0] cal_rec_addr,
    input logic [   2:0] cal_rec_beats,
    input logic [ 767:0] cal_rec_data,
    input logic          gnd_rec_valid,
    input logic [  39:0] gnd_rec_addr,
    input logic [   3:0] gnd_rec_beats,
    input logic [1023:0] gnd_rec_data,
    input logic          watch
);

    logic [  3:0] m_axi_awid;
    logic [ 39:0] m_axi_awaddr;
    logic [  7:0] m_axi_awlen;
    logic [  2:0] m_axi_awsize;
    logic [  1:0] m_axi_awburst;
    logic [  3:0] m_axi_awcache;
    logic [  2:0] m_axi_awprot;
    logic         m_axi_awvalid;
    logic [127:0] m_axi_wdata;
    logic [ 15:0] m_axi_wstrb;
    logic         m_axi_wlast;
    logic         m_axi_wvalid;
    logic         m_axi_bready;
    logic         dma_lbl_ready;
    logic         dma_wr_idle;
    logic         dma_ego_done;
    logic         dma_bresp_err;
    logic [  2:0] dma_bresp_sensor;
    logic         dma_bresp_ego;
    logic         dma_err_bresp_inc;
    logic         dma_kf_rec_ready;
    logic         dma_kf_bresp;
    logic         dma_kf_bresp_err;
    logic         dma_cal_rec_ready;
    logic         dma_cal_bresp;
    logic         dma_cal_bresp_err;
    logic         dma_gnd_rec_ready;
    logic         dma_gnd_bresp;
    logic         dma_gnd_bresp_err;
    logic         dma_bresp_ground;

    hem_dma_wr u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .m_axi_awid       (m_axi_awid),
        .m_axi_awaddr     (m_axi_awaddr),
        .m_axi_awlen      (m_axi_awlen),
        .m_axi_awsize     (m_axi_awsize),
        .m_axi_awburst    (m_axi_awburst),
        .m_axi_awcache    (m_axi_awcache),
        .m_axi_awprot     (m_axi_awprot),
        .m_axi_awvalid    (m_axi_awvalid),
        .m_axi_awready    (m_axi_awready),
        .m_axi_wdata      (m_axi_wdata),
        .m_axi_wstrb      (m_axi_wstrb),
        .m_axi_wlast      (m_axi_wlast),
        .m_axi_wvalid     (m_axi_wvalid),
        .m_axi_wready     (m_axi_wready),
        .m_axi_bid        (m_axi_bid),
        .m_axi_bresp      (m_axi_bresp),
        .m_axi_bvalid     (m_axi_bvalid),
        .m_axi_bready     (m_axi_bready),
        .lab_wr_start     (lab_wr_start),
        .lab_wr_sensor    (lab_wr_sensor),
        .lab_wr_addr      (lab_wr_addr),
        .lab_wr_count     (lab_wr_count),
        .lab_beat_valid   (lab_beat_valid),
        .lab_beat_data    (lab_beat_data),
        .dma_lbl_ready    (dma_lbl_ready),
        .frm_ego_valid    (frm_ego_valid),
        .frm_ego_data     (frm_ego_data),
        .reg_ego_addr     (reg_ego_addr),
        .dma_wr_idle      (dma_wr_idle),
        .dma_ego_done     (dma_ego_done),
        .dma_bresp_err    (dma_bresp_err),
        .dma_bresp_sensor (dma_bresp_sensor),
        .dma_bresp_ego    (dma_bresp_ego),
        .dma_err_bresp_inc(dma_err_bresp_inc),
        .kf_rec_valid     (kf_rec_valid),
        .kf_rec_addr      (kf_rec_addr),
        .kf_rec_data      (kf_rec_data),
        .dma_kf_rec_ready (dma_kf_rec_ready),
        .dma_kf_bresp     (dma_kf_bresp),
        .dma_kf_bresp_err (dma_kf_bresp_err),
        .cal_rec_valid    (cal_rec_valid),
        .cal_rec_addr     (cal_rec_addr),
        .cal_rec_beats    (cal_rec_beats),
        .cal_rec_data     (cal_rec_data),
        .dma_cal_rec_ready(dma_cal_rec_ready),
        .dma_cal_bresp    (dma_cal_bresp),
        .dma_cal_bresp_err(dma_cal_bresp_err),
        .gnd_rec_valid    (gnd_rec_valid),
        .gnd_rec_addr     (gnd_rec_addr),
        .gnd_rec_beats    (gnd_rec_beats),
        .gnd_rec_data     (gnd_rec_data),
        .dma_gnd_rec_ready(dma_gnd_rec_ready),
        .dma_gnd_bresp    (dma_gnd_bresp),
        .dma_gnd_bresp_err(dma_gnd_bresp_err),
        .dma_bresp_ground (dma_bresp_ground)
    );

    logic        started = 1'b0;
    logic        aw_take;
    logic        w_take;
    logic        b_take;
    logic        beat_take;
    logic        w_done;

    logic [ 3:0] aw_lead;
    logic        aw_lead_neg;
    logic [ 4:0] w_beat;
    logic [ 4:0] w_expected;
    logic [ 4:0] aw_unanswered;
    logic [ 4:0] wlast_unanswered;

    logic        watch_new;
    logic        watching;
    logic [ 3:0] watch_len;
    logic [ 2:0] watch_ahead;

    logic        ego_pending;
    logic [10:0] lab_remaining;
    logic        long_done;
    logic        gnd_open;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    assign aw_take   = m_axi_awvalid && m_axi_awready;
    assign w_take    = m_axi_wvalid && m_axi_wready;
    assign b_take    = m_axi_bvalid && m_axi_bready;
    assign beat_take = lab_beat_valid && dma_lbl_ready;
    assign w_done    = w_take && m_axi_wlast;

    // Count bursts addressed and not yet through their last beat, -1 when the beats of a
    // burst ended before its address was taken
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            aw_lead          <= '0;
            w_beat           <= '0;
            aw_unanswered    <= '0;
            wlast_unanswered <= '0;
        end else begin
            aw_lead <= aw_lead + 4'(aw_take) - 4'(w_done);
            if (w_done) w_beat <= '0;
            else if (w_take) w_beat <= w_beat + 1'b1;
            aw_unanswered    <= aw_unanswered + 5'(aw_take) - 5'(b_take);
            wlast_unanswered <= wlast_unanswered + 5'(w_done) - 5'(b_take);
        end
    end

    // Follow one burst, picked freely when its address is taken, to its last beat
    assign aw_lead_neg = aw_lead[3];
    assign watch_new   = watch && !watching && aw_take && !aw_lead_neg && !(aw_lead == 4'd0 && w_done);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            watching    <= 1'b0;
            watch_len   <= '0;
            watch_ahead <= '0;
        end else if (watch_new) begin
            watching    <= 1'b1;
            watch_len   <= m_axi_awlen[3:0];
            watch_ahead <= aw_lead[2:0] - 3'(w_done);
        end else if (watching && w_done) begin
            if (watch_ahead == 3'd0) watching <= 1'b0;
            else watch_ahead <= watch_ahead - 1'b1;
        end
    end

    // Length of the burst the current write beat belongs to where it is known, else 31
    assign w_expected = (watching && watch_ahead == 3'd0) ? {1'b0, watch_len} :
                        (aw_lead == 4'd0 && m_axi_awvalid) ? {1'b0, m_axi_awlen[3:0]} : 5'd31;

    // Track the frame and the label hand-over
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ego_pending   <= 1'b0;
            lab_remaining <= '0;
        end else begin
            if (frm_ego_valid) ego_pending <= 1'b1;
            else if (dma_ego_done) ego_pending <= 1'b0;
            if (lab_wr_start) lab_remaining <= 11'((lab_wr_count + 13'd3) >> 2);
            else if (beat_take) lab_remaining <= lab_remaining - 1'b1;
        end
    end

    // Note a full burst for the cover below
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) long_done <= 1'b0;
        else if (w_done && w_beat == 5'd15) long_done <= 1'b1;
    end

    // Memory side: a write response only after the address and the last beat (AXI4)
    always_comb begin
        if (rst_n && m_axi_bvalid) assume (aw_unanswered != 0 && wlast_unanswered != 0);
    end

    // Frame controller: ego record after the last label beat, an idle writer and the ground
    // record's response, address stable (Unit hand-overs)
    always_comb begin
        assume (reg_ego_addr[6:0] == 7'd0);
        if (frm_ego_valid) assume (!ego_pending && lab_remaining == 0 && dma_wr_idle && !lab_wr_start && !gnd_open);
    end

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(ego_pending || frm_ego_valid)) begin
            assume (reg_ego_addr == $past(reg_ego_addr));
            assume (frm_ego_data == $past(frm_ego_data));
        end
    end

    // Labeler: one sensor at a time, ceil(count / 4) beats after the start, never while the
    // frame's ground record is open (Labeler and writes)
    always_comb begin
        if (lab_wr_start) begin
            assume (!ego_pending && !frm_ego_valid && lab_remaining == 0 && !gnd_open);
            assume (lab_wr_count != 0 && lab_wr_count <= 13'd4096);
            assume (lab_wr_addr[3:0] == 4'd0);
            assume (!lab_beat_valid);
        end
        if (lab_beat_valid) assume (lab_remaining != 0);
    end

    // Filter: a record request is aligned and held with its payload until taken (Unit hand-overs)
    always_comb assume (kf_rec_addr[5:0] == 6'd0);

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(kf_rec_valid && !dma_kf_rec_ready)) begin
            assume (kf_rec_valid);
            assume (kf_rec_addr == $past(kf_rec_addr));
            assume (kf_rec_data == $past(kf_rec_data));
        end
    end

    // Calibration unit: a record of 1 to 6 beats, 128-byte aligned, held with its payload
    // until taken (Unit hand-overs)
    always_comb assume (cal_rec_addr[6:0] == 7'd0 && cal_rec_beats >= 3'd1 && cal_rec_beats <= 3'd6);

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(cal_rec_valid && !dma_cal_rec_ready)) begin
            assume (cal_rec_valid);
            assume (cal_rec_addr == $past(cal_rec_addr));
            assume (cal_rec_beats == $past(cal_rec_beats));
            assume (cal_rec_data == $past(cal_rec_data));
        end
    end

    // Ground unit: a record of 3 to 8 beats, 128-byte aligned, offered once the label writes are
    // answered and held with its payload until taken (Ground plane)
    always_comb begin
        assume (gnd_rec_addr[6:0] == 7'd0 && gnd_rec_beats >= 4'd3 && gnd_rec_beats <= 4'd8);
        if (gnd_rec_valid) assume (!ego_pending && !frm_ego_valid && lab_remaining == 0 && !lab_wr_start);
    end

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(gnd_rec_valid && !dma_gnd_rec_ready)) begin
            assume (gnd_rec_valid);
            assume (gnd_rec_addr == $past(gnd_rec_addr));
            assume (gnd_rec_beats == $past(gnd_rec_beats));
            assume (gnd_rec_data == $past(gnd_rec_data));
        end
        if (started && rst_n && $past(rst_n) && gnd_rec_valid && !$past(gnd_rec_valid))
            assume ($past(dma_wr_idle));
    end

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(lab_beat_valid && !dma_lbl_ready)) begin
            assume (lab_beat_valid);
            assume (lab_beat_data == $past(lab_beat_data));
        end
    end

    // Nothing valid in reset
    always_comb begin
        if (!rst_n) assert (!m_axi_awvalid && !m_axi_wvalid);
    end

    // Fixed identifiers and attributes
    a_awid : assert property (@(posedge clk) m_axi_awid == 4'd0);
    a_aw_attr : assert property (@(posedge clk) disable iff (!rst_n)
        !m_axi_awvalid || (m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 && m_axi_awaddr[3:0] == 4'd0));

    // Requests held until accepted
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n)) begin
            if ($past(m_axi_awvalid && !m_axi_awready))
                assert (m_axi_awvalid && m_axi_awaddr == $past(m_axi_awaddr) && m_axi_awlen == $past(m_axi_awlen));
            if ($past(m_axi_wvalid && !m_axi_wready))
                assert (m_axi_wvalid && m_axi_wlast == $past(m_axi_wlast) && m_axi_wstrb == $past(m_axi_wstrb));
        end
    end

    // Burst length and 4 KB boundary
    a_awlen : assert property (@(posedge clk) disable iff (!rst_n) !m_axi_awvalid || m_axi_awlen <= 8'd15);
    a_aw_4k : assert property (@(posedge clk) disable iff (!rst_n)
        !m_axi_awvalid || ({1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen}) <= 9'd255);

    // Write beats stay within announced bursts and end on the burst length
    a_w_announced : assert property (@(posedge clk) disable iff (!rst_n)
        !m_axi_wvalid || (!aw_lead_neg && aw_lead != 4'd0) || (aw_lead == 4'd0 && m_axi_awvalid));
    a_wlast : assert property (@(posedge clk) disable iff (!rst_n)
        !m_axi_wvalid || w_expected == 5'd31 || m_axi_wlast == (w_beat == w_expected));
    a_w_beat_max : assert property (@(posedge clk) disable iff (!rst_n) w_beat <= 5'd15);
    a_aw_lead : assert property (@(posedge clk) disable iff (!rst_n) aw_lead <= 4'd5 || aw_lead == 4'hF);

    a_outstanding : assert property (@(posedge clk) disable iff (!rst_n) aw_unanswered <= 5'd16);

    // One ego done for the one burst of the ego record
    a_ego_done : assert property (@(posedge clk) disable iff (!rst_n) !dma_ego_done || ego_pending);

    // Invariants that make the proof inductive. They tie the burst being written and the
    // followed burst to the writer's burst queue, and the counters to its tag queue.
    logic [2:0] burst_level;
    logic [1:0] burst_rd;
    logic [1:0] burst_wr;
    logic [9:0] burst_mem [4];
    logic [4:0] tag_level;
    logic [3:0] tag_rd;
    logic [3:0] tag_wr;
    logic [3:0] head_len;
    logic [3:0] watch_slot_len;
    logic       wlast_pending;

    assign burst_level    = u_dut.u_burst_fifo.fifo_level;
    assign burst_rd       = u_dut.u_burst_fifo.fifo_rd_ptr;
    assign burst_wr       = u_dut.u_burst_fifo.fifo_wr_ptr;
    assign tag_level      = u_dut.u_tag_fifo.fifo_level;
    assign tag_rd         = u_dut.u_tag_fifo.fifo_rd_ptr;
    assign tag_wr         = u_dut.u_tag_fifo.fifo_wr_ptr;
    assign wlast_pending  = m_axi_wvalid && m_axi_wlast;
    assign head_len       = burst_mem[burst_rd][3:0];
    assign watch_slot_len = burst_mem[2'(burst_rd + watch_ahead[1:0] - 2'(wlast_pending))][3:0];

    for (genvar slot = 0; slot < 4; slot++) begin : g_burst_mem
        assign burst_mem[slot] = u_dut.u_burst_fifo.fifo_mem[slot];
    end

    a_burst_queue : assert property (@(posedge clk) disable iff (!rst_n)
        burst_level <= 3'd4 && burst_wr == 2'(burst_rd + burst_level[1:0]));
    a_tag_queue : assert property (@(posedge clk) disable iff (!rst_n)
        tag_level <= 5'd16 && tag_wr == 4'(tag_rd + tag_level[3:0]));
    a_lead_queue : assert property (@(posedge clk) disable iff (!rst_n)
        aw_lead == 4'(burst_level) + 4'(wlast_pending) - 4'(m_axi_awvalid));
    a_tag_count : assert property (@(posedge clk) disable iff (!rst_n)
        tag_level == aw_unanswered + 5'(m_axi_awvalid));
    a_wlast_count : assert property (@(posedge clk) disable iff (!rst_n)
        wlast_unanswered == aw_unanswered - {aw_lead[3], aw_lead} && wlast_unanswered <= 5'd17);
    a_beat_idle : assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid || (u_dut.wr_beat == w_beat[3:0] && (burst_level == 3'd0 ? w_beat == 5'd0 : w_beat <= {1'b0, head_len})));
    a_beat_mid : assert property (@(posedge clk) disable iff (!rst_n)
        !m_axi_wvalid || m_axi_wlast || (burst_level != 3'd0 && w_beat < {1'b0, head_len} && u_dut.wr_beat == 4'(w_beat + 1'b1)));
    a_beat_last : assert property (@(posedge clk) disable iff (!rst_n) !wlast_pending || u_dut.wr_beat == 4'd0);
    a_aw_queued : assert property (@(posedge clk) disable iff (!rst_n)
        !m_axi_awvalid || (burst_level != 3'd0 ? burst_mem[2'(burst_wr - 1'b1)][3:0] == m_axi_awlen[3:0] :
                           (!m_axi_wvalid && w_beat == 5'd0) || (wlast_pending && w_beat == {1'b0, m_axi_awlen[3:0]})));
    a_watch_queued : assert property (@(posedge clk) disable iff (!rst_n)
        !watching || (!aw_lead_neg && {1'b0, watch_ahead} < aw_lead &&
                      ((wlast_pending && watch_ahead == 3'd0) ? w_beat == {1'b0, watch_len} : watch_slot_len == watch_len)));

    // Tie the ego record to its single burst and keep label bursts free of the ego tag
    logic [6:0] tag_mem [16];
    logic [15:0] tag_ego;
    logic [15:0] tag_kf;
    logic [15:0] tag_frame;
    logic [15:0] tag_cal;
    logic [15:0] tag_gnd;
    logic [3:0]  burst_cal;
    logic [4:0]  burst_cal_count;
    logic [3:0]  burst_gnd;
    logic [4:0]  burst_gnd_count;
    logic [3:0]  burst_kf;
    logic [4:0]  frame_tags;
    logic [4:0]  burst_kf_count;
    logic        split_busy;

    assign split_busy = u_dut.wr_split_busy;

    for (genvar slot = 0; slot < 16; slot++) begin : g_tag_mem
        assign tag_mem[slot] = u_dut.u_tag_fifo.fifo_mem[slot];
        assign tag_ego[slot] = 5'(4'(slot - tag_rd)) < tag_level && tag_mem[slot][3];
        assign tag_kf[slot]  = 5'(4'(slot - tag_rd)) < tag_level && tag_mem[slot][4] && !tag_mem[slot][5]
            && !tag_mem[slot][6];
        assign tag_frame[slot] = 5'(4'(slot - tag_rd)) < tag_level && !tag_mem[slot][4];
        assign tag_cal[slot] = 5'(4'(slot - tag_rd)) < tag_level && tag_mem[slot][5];
        assign tag_gnd[slot] = 5'(4'(slot - tag_rd)) < tag_level && tag_mem[slot][6];
    end

    for (genvar slot = 0; slot < 4; slot++) begin : g_burst_kf
        assign burst_kf[slot] = 3'(2'(slot - burst_rd)) < burst_level && burst_mem[slot][7] && !burst_mem[slot][8]
            && !burst_mem[slot][9];
        assign burst_cal[slot] = 3'(2'(slot - burst_rd)) < burst_level && burst_mem[slot][8];
        assign burst_gnd[slot] = 3'(2'(slot - burst_rd)) < burst_level && burst_mem[slot][9];
    end

    assign gnd_open = gnd_rec_valid || tag_gnd != 16'd0 || u_dut.wr_gnd_issued;

    always_comb begin
        frame_tags = '0;
        for (int slot = 0; slot < 16; slot++) frame_tags = frame_tags + 5'(tag_frame[slot]);
        burst_kf_count = '0;
        for (int slot = 0; slot < 4; slot++) burst_kf_count = burst_kf_count + 5'(burst_kf[slot]);
        burst_cal_count = '0;
        for (int slot = 0; slot < 4; slot++) burst_cal_count = burst_cal_count + 5'(burst_cal[slot]);
        burst_gnd_count = '0;
        for (int slot = 0; slot < 4; slot++) burst_gnd_count = burst_gnd_count + 5'(burst_gnd[slot]);
    end

    // Ground record: one request in flight, one burst of its beats, taken after its last beat,
    // its tags marked as ground records, never as ego or calibration
    a_gnd_issued : assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.wr_gnd_issued == (burst_gnd_count == 5'd1 || dma_gnd_rec_ready) && burst_gnd_count <= 5'd1
        && !(dma_gnd_rec_ready && burst_gnd_count != 5'd0) && (!u_dut.wr_gnd_issued || gnd_rec_valid));
    a_gnd_shape : assert property (@(posedge clk) disable iff (!rst_n)
        (!burst_gnd[0] || (burst_mem[0][9:4] == 6'h28 && burst_mem[0][3:0] == gnd_rec_beats - 4'd1))
        && (!burst_gnd[1] || (burst_mem[1][9:4] == 6'h28 && burst_mem[1][3:0] == gnd_rec_beats - 4'd1))
        && (!burst_gnd[2] || (burst_mem[2][9:4] == 6'h28 && burst_mem[2][3:0] == gnd_rec_beats - 4'd1))
        && (!burst_gnd[3] || (burst_mem[3][9:4] == 6'h28 && burst_mem[3][3:0] == gnd_rec_beats - 4'd1)));
    a_gnd_tag_shape : assert property (@(posedge clk) disable iff (!rst_n)
        (tag_gnd & tag_ego) == 16'd0 && (tag_gnd & tag_frame) == 16'd0 && (tag_gnd & tag_cal) == 16'd0
        && (tag_gnd & tag_kf) == 16'd0);
    a_gnd_ready : assert property (@(posedge clk) disable iff (!rst_n) !dma_gnd_rec_ready || gnd_rec_valid);
    a_gnd_between : assert property (@(posedge clk) disable iff (!rst_n) !u_dut.wr_gnd_load || !split_busy);
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n)) begin
            a_gnd_bresp : assert (dma_gnd_bresp == $past(b_take && u_dut.wr_tag_gnd)
                && dma_gnd_bresp_err == $past(b_take && u_dut.wr_tag_gnd && m_axi_bresp[1])
                && (!dma_gnd_bresp_err || (dma_bresp_err && dma_bresp_ground && dma_err_bresp_inc)));
        end
    end

    // Calibration record: one request in flight, one burst of its beats, taken after its last
    // beat, its tags marked as records and never as ego
    a_cal_issued : assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.wr_cal_issued == (burst_cal_count == 5'd1 || dma_cal_rec_ready) && burst_cal_count <= 5'd1
        && !(dma_cal_rec_ready && burst_cal_count != 5'd0) && (!u_dut.wr_cal_issued || cal_rec_valid));
    a_cal_shape : assert property (@(posedge clk) disable iff (!rst_n)
        (!burst_cal[0] || (burst_mem[0][7:4] == 4'h8 && burst_mem[0][3:0] == 4'(cal_rec_beats) - 4'd1))
        && (!burst_cal[1] || (burst_mem[1][7:4] == 4'h8 && burst_mem[1][3:0] == 4'(cal_rec_beats) - 4'd1))
        && (!burst_cal[2] || (burst_mem[2][7:4] == 4'h8 && burst_mem[2][3:0] == 4'(cal_rec_beats) - 4'd1))
        && (!burst_cal[3] || (burst_mem[3][7:4] == 4'h8 && burst_mem[3][3:0] == 4'(cal_rec_beats) - 4'd1)));
    a_cal_tag_shape : assert property (@(posedge clk) disable iff (!rst_n)
        (tag_cal & tag_ego) == 16'd0 && (tag_cal & tag_frame) == 16'd0);
    a_cal_ready : assert property (@(posedge clk) disable iff (!rst_n) !dma_cal_rec_ready || cal_rec_valid);
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n)) begin
            a_cal_bresp : assert (dma_cal_bresp == $past(b_take && u_dut.wr_tag_cal)
                && dma_cal_bresp_err == $past(b_take && u_dut.wr_tag_cal && m_axi_bresp[1]));
        end
    end

    // Filter record: one request in flight, a burst of 4 beats, taken after its last beat
    a_kf_open : assert property (@(posedge clk) disable iff (!rst_n) u_dut.wr_frame_open == frame_tags);
    a_kf_issued : assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.wr_kf_issued == (burst_kf_count == 5'd1 || dma_kf_rec_ready) && burst_kf_count <= 5'd1
        && !(dma_kf_rec_ready && burst_kf_count != 5'd0) && (!u_dut.wr_kf_issued || kf_rec_valid));
    a_kf_shape : assert property (@(posedge clk) disable iff (!rst_n)
        (!burst_kf[0] || burst_mem[0][6:0] == 7'h03) && (!burst_kf[1] || burst_mem[1][6:0] == 7'h03)
        && (!burst_kf[2] || burst_mem[2][6:0] == 7'h03) && (!burst_kf[3] || burst_mem[3][6:0] == 7'h03));
    a_kf_tag_shape : assert property (@(posedge clk) disable iff (!rst_n)
        (tag_kf & tag_ego) == 16'd0);
    a_kf_ready : assert property (@(posedge clk) disable iff (!rst_n) !dma_kf_rec_ready || kf_rec_valid);
    a_kf_between : assert property (@(posedge clk) disable iff (!rst_n) !u_dut.wr_kf_load || !split_busy);
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n)) begin
            a_kf_bresp : assert (dma_kf_bresp == $past(b_take && u_dut.wr_tag_kf)
                && dma_kf_bresp_err == $past(b_take && u_dut.wr_tag_kf && m_axi_bresp[1])
                && dma_bresp_err == $past(b_take && (!u_dut.wr_tag_rec || u_dut.wr_tag_gnd) && m_axi_bresp[1]));
        end
    end

    // Idle only when every frame burst is written and answered, and every burst when no
    // filter record is in flight
    a_idle : assert property (@(posedge clk) disable iff (!rst_n)
        !dma_wr_idle || (frame_tags == 5'd0 && !split_busy));
    a_idle_bare : assert property (@(posedge clk) disable iff (!rst_n)
        !dma_wr_idle || tag_kf != 16'd0 || burst_kf != 4'd0 || tag_cal != 16'd0 || burst_cal != 4'd0
        || tag_gnd != 16'd0 || burst_gnd != 4'd0
        || (!m_axi_awvalid && !m_axi_wvalid && aw_unanswered == 5'd0 && aw_lead == 4'd0));

    a_ego_tags : assert property (@(posedge clk) disable iff (!rst_n)
        ego_pending ? frame_tags <= 5'd1 && (frame_tags == 5'd0 || tag_ego != 16'd0) : tag_ego == 16'd0 && !dma_ego_done);
    a_ego_split : assert property (@(posedge clk) disable iff (!rst_n)
        !split_busy || (ego_pending ? u_dut.wr_job_ego && frame_tags == 5'd0 && !dma_ego_done
                                      && u_dut.u_split.burst_left == 13'd8 && u_dut.u_split.burst_offset[2:0] == 3'd0
                                    : !u_dut.wr_job_ego));
    a_ego_answered : assert property (@(posedge clk) disable iff (!rst_n)
        !ego_pending || split_busy || frame_tags != 5'd0 || dma_ego_done);
    a_ego_once : assert property (@(posedge clk) disable iff (!rst_n) !dma_ego_done || (frame_tags == 5'd0 && !split_busy));

    // Reach the limits
    c_w_long : cover property (@(posedge clk) disable iff (!rst_n) w_done && w_beat == 5'd15);
    c_b_long : cover property (@(posedge clk) disable iff (!rst_n) b_take && long_done && aw_unanswered == 5'd1);
    c_w_early : cover property (@(posedge clk) disable iff (!rst_n) w_done && aw_lead == 4'd0);
    c_ego_done : cover property (@(posedge clk) disable iff (!rst_n) dma_ego_done);
    c_kf_done : cover property (@(posedge clk) disable iff (!rst_n) dma_kf_bresp);
    c_cal_done : cover property (@(posedge clk) disable iff (!rst_n) dma_cal_bresp);
    c_gnd_done : cover property (@(posedge clk) disable iff (!rst_n) dma_gnd_bresp);

endmodule
