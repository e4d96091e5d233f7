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
    input logic [  39:0] reg_ego_addr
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
        .dma_err_bresp_inc(dma_err_bresp_inc)
    );

    logic        started = 1'b0;
    logic        aw_take;
    logic        w_take;
    logic        b_take;
    logic        beat_take;


    logic [15:0][3:0] aw_len;
    logic [ 3:0] aw_head;
    logic [ 3:0] aw_tail;
    logic [ 5:0] aw_lead;
    logic        w_done;
    logic        aw_push;
    logic        aw_pop;
    logic [ 4:0] w_beat;
    logic [ 4:0] w_expected;
    logic [ 5:0] aw_unanswered;
    logic [ 5:0] wlast_unanswered;

    logic        ego_pending;
    logic [10:0] lab_remaining;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    assign aw_take   = m_axi_awvalid && m_axi_awready;
    assign w_take    = m_axi_wvalid && m_axi_wready;
    assign b_take    = m_axi_bvalid && m_axi_bready;
    assign beat_take = lab_beat_valid && dma_lbl_ready;

    // Track write bursts until their response
    assign w_done  = w_take && m_axi_wlast;
    assign aw_push = aw_take && !aw_lead[5] && !(aw_lead == 6'd0 && w_done);
    assign aw_pop  = w_done && !aw_lead[5] && aw_lead != 6'd0;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            aw_head          <= '0;
            aw_tail          <= '0;
            aw_lead          <= '0;
            w_beat           <= '0;
            aw_unanswered    <= '0;
            wlast_unanswered <= '0;
        end else begin
            if (aw_push) aw_tail <= aw_tail + 1'b1;
            if (aw_pop) aw_head <= aw_head + 1'b1;
            aw_lead <= aw_lead + 6'(aw_take) - 6'(w_done);
            if (w_done) w_beat <= '0;
            else if (w_take) w_beat <= w_beat + 1'b1;
            aw_unanswered    <= aw_unanswered + 6'(aw_take) - 6'(b_take);
            wlast_unanswered <= wlast_unanswered + 6'(w_done) - 6'(b_take);
        end
    end

    always_ff @(posedge clk) begin
        if (aw_push) aw_len[aw_tail] <= m_axi_awlen[3:0];
    end

    // Length of the burst the current write beat belongs to, 31 when no address announces it
    assign w_expected = (!aw_lead[5] && aw_lead != 6'd0) ? {1'b0, aw_len[aw_head]} :
                        (aw_lead == 6'd0 && m_axi_awvalid) ? {1'b0, m_axi_awlen[3:0]} : 5'd31;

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

    // Memory side: a write response only after the address and the last beat (AXI4)
    always_comb begin
        if (rst_n && m_axi_bvalid) assume (aw_unanswered != 0 && wlast_unanswered != 0);
    end

    // Frame controller: ego record after the last label beat and an idle writer, address stable (Unit hand-overs)
    always_comb begin
        assume (reg_ego_addr[6:0] == 7'd0);
        if (frm_ego_valid) assume (!ego_pending && lab_remaining == 0 && dma_wr_idle && !lab_wr_start);
    end

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(ego_pending || frm_ego_valid)) begin
            assume (reg_ego_addr == $past(reg_ego_addr));
            assume (frm_ego_data == $past(frm_ego_data));
        end
    end

    // Labeler: one sensor at a time, ceil(count / 4) beats after the start (Labeler and writes)
    always_comb begin
        if (lab_wr_start) begin
            assume (!ego_pending && !frm_ego_valid && lab_remaining == 0);
            assume (lab_wr_count != 0 && lab_wr_count <= 13'd4096);
            assume (lab_wr_addr[3:0] == 4'd0);
            assume (!lab_beat_valid);
        end
        if (lab_beat_valid) assume (lab_remaining != 0);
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
    a_w_announced : assert property (@(posedge clk) disable iff (!rst_n) !m_axi_wvalid || w_expected != 5'd31);
    a_wlast : assert property (@(posedge clk) disable iff (!rst_n)
        !m_axi_wvalid || w_expected == 5'd31 || m_axi_wlast == (w_beat == w_expected));
    a_w_beat_max : assert property (@(posedge clk) disable iff (!rst_n) w_beat <= 5'd15);

    // Reach the limits
    c_w_long : cover property (@(posedge clk) disable iff (!rst_n) w_done && w_beat == 5'd15);
    c_w_early : cover property (@(posedge clk) disable iff (!rst_n) w_done && aw_lead == 6'd0);

endmodule
