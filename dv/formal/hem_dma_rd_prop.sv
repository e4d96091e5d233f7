// DMA read side proof wrapper

module hem_dma_rd_prop (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [127:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         frm_desc_start,
    input logic [ 39:0] reg_desc_addr,
    input logic [  2:0] reg_sensor_count,
    input logic         sto_load_ready,
    input logic         fus_vote_valid,
    input logic [  5:0] fus_vote_out,
    input logic         frame_close
);

    logic [  3:0] m_axi_arid;
    logic [ 39:0] m_axi_araddr;
    logic [  7:0] m_axi_arlen;
    logic [  2:0] m_axi_arsize;
    logic [  1:0] m_axi_arburst;
    logic [  3:0] m_axi_arcache;
    logic [  2:0] m_axi_arprot;
    logic         m_axi_arvalid;
    logic         m_axi_rready;
    logic         dma_desc_ar_done;
    logic         dma_desc_done;
    logic         dma_load_start;
    logic [  2:0] dma_load_sensor;
    logic [ 12:0] dma_load_count;
    logic [  1:0] dma_load_fail;
    logic [ 39:0] dma_load_label_addr;
    logic         dma_load_relabel;
    logic         dma_rec_valid;
    logic [127:0] dma_rec_data;
    logic         dma_load_end;
    logic         dma_load_rd_err;
    logic         dma_err_desc_inc;
    logic         dma_err_rresp_inc;

    hem_dma_rd u_dut (
        .clk                (clk),
        .rst_n              (rst_n),
        .m_axi_arid         (m_axi_arid),
        .m_axi_araddr       (m_axi_araddr),
        .m_axi_arlen        (m_axi_arlen),
        .m_axi_arsize       (m_axi_arsize),
        .m_axi_arburst      (m_axi_arburst),
        .m_axi_arcache      (m_axi_arcache),
        .m_axi_arprot       (m_axi_arprot),
        .m_axi_arvalid      (m_axi_arvalid),
        .m_axi_arready      (m_axi_arready),
        .m_axi_rid          (m_axi_rid),
        .m_axi_rdata        (m_axi_rdata),
        .m_axi_rresp        (m_axi_rresp),
        .m_axi_rlast        (m_axi_rlast),
        .m_axi_rvalid       (m_axi_rvalid),
        .m_axi_rready       (m_axi_rready),
        .frm_desc_start     (frm_desc_start),
        .reg_desc_addr      (reg_desc_addr),
        .reg_sensor_count   (reg_sensor_count),
        .sto_load_ready     (sto_load_ready),
        .fus_vote_valid     (fus_vote_valid),
        .fus_vote_out       (fus_vote_out),
        .dma_desc_ar_done   (dma_desc_ar_done),
        .dma_desc_done      (dma_desc_done),
        .dma_load_start     (dma_load_start),
        .dma_load_sensor    (dma_load_sensor),
        .dma_load_count     (dma_load_count),
        .dma_load_fail      (dma_load_fail),
        .dma_load_label_addr(dma_load_label_addr),
        .dma_load_relabel   (dma_load_relabel),
        .dma_rec_valid      (dma_rec_valid),
        .dma_rec_data       (dma_rec_data),
        .dma_load_end       (dma_load_end),
        .dma_load_rd_err    (dma_load_rd_err),
        .dma_err_desc_inc   (dma_err_desc_inc),
        .dma_err_rresp_inc  (dma_err_rresp_inc)
    );

    logic        started = 1'b0;
    logic        ar_take;
    logic        r_take;
    logic [15:0][3:0] rd_len;
    logic [ 3:0] rd_head;
    logic [ 3:0] rd_tail;
    logic [ 3:0] rd_beat;
    logic [ 5:0] rd_outstanding;
    logic        frame_active;
    logic [ 3:0] loads_done;
    logic        vote_seen;
    logic [ 3:0] loads_due;
    logic [ 5:0] configured;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    assign ar_take = m_axi_arvalid && m_axi_arready;
    assign r_take  = m_axi_rvalid && m_axi_rready;

    // Track read bursts in flight
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_head        <= '0;
            rd_tail        <= '0;
            rd_beat        <= '0;
            rd_outstanding <= '0;
        end else begin
            if (ar_take) rd_tail <= rd_tail + 1'b1;
            if (r_take && m_axi_rlast) begin
                rd_head <= rd_head + 1'b1;
                rd_beat <= '0;
            end else if (r_take) begin
                rd_beat <= rd_beat + 1'b1;
            end
            rd_outstanding <= rd_outstanding + 6'(ar_take) - 6'(r_take && m_axi_rlast);
        end
    end

    always_ff @(posedge clk) begin
        if (ar_take) rd_len[rd_tail] <= m_axi_arlen[3:0];
    end

    // Track the frame until every sensor and every relabel pass is loaded
    assign configured = 6'((7'd1 << reg_sensor_count) - 7'd1);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frame_active <= 1'b0;
            loads_done   <= '0;
            vote_seen    <= 1'b0;
            loads_due    <= '0;
        end else if (frm_desc_start) begin
            frame_active <= 1'b1;
            loads_done   <= '0;
            vote_seen    <= 1'b0;
            loads_due    <= '0;
        end else begin
            if (frame_close) frame_active <= 1'b0;
            if (dma_load_end) loads_done <= loads_done + 1'b1;
            if (fus_vote_valid) begin
                vote_seen <= 1'b1;
                loads_due <= 4'(reg_sensor_count) + 4'($countones(fus_vote_out));
            end
        end
    end

    // Memory: read data only for issued bursts, last beat by arlen (AXI4)
    always_comb begin
        if (rst_n && m_axi_rvalid) begin
            assume (rd_outstanding != 0);
            assume (m_axi_rlast == (rd_beat == rd_len[rd_head]));
        end
    end

    // Frame controller: legal configuration, stable during the frame, next frame after every load
    always_comb begin
        assume (reg_sensor_count >= 3'd1 && reg_sensor_count <= 3'd6);
        assume (reg_desc_addr[6:0] == 7'd0);
        if (frm_desc_start) assume (!frame_active);
        if (frame_close) assume (frame_active && !frm_desc_start && vote_seen && loads_done == loads_due && rd_outstanding == 0);
    end

    // Fusion: one vote per frame, naming configured sensors only (Unit hand-overs, Fusion). Its time
    // in the frame is left free, before or after the last first load.
    always_comb begin
        if (fus_vote_valid) assume (frame_active && !frm_desc_start && !vote_seen && (fus_vote_out & ~configured) == 6'd0);
    end

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(frame_active || frm_desc_start)) begin
            assume (reg_sensor_count == $past(reg_sensor_count));
            assume (reg_desc_addr == $past(reg_desc_addr));
        end
    end

    // Nothing valid in reset
    always_comb begin
        if (!rst_n) assert (!m_axi_arvalid && !dma_rec_valid && !dma_load_start);
    end

    // Fixed identifier and attributes
    a_arid : assert property (@(posedge clk) m_axi_arid == 4'd0);
    a_ar_attr : assert property (@(posedge clk) disable iff (!rst_n)
        !m_axi_arvalid || (m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 && m_axi_araddr[3:0] == 4'd0));

    // Address held until accepted
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(m_axi_arvalid && !m_axi_arready))
            assert (m_axi_arvalid && m_axi_araddr == $past(m_axi_araddr) && m_axi_arlen == $past(m_axi_arlen));
    end

    // Burst length and 4 KB boundary
    a_arlen : assert property (@(posedge clk) disable iff (!rst_n) !m_axi_arvalid || m_axi_arlen <= 8'd15);
    a_ar_4k : assert property (@(posedge clk) disable iff (!rst_n)
        !m_axi_arvalid || ({1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen}) <= 9'd255);

    // Outstanding read bursts
    a_rd_outstanding : assert property (@(posedge clk) disable iff (!rst_n) rd_outstanding <= 6'd16);

    // Relabel loads only after the vote and the last first load, in ascending sensor order
    logic [3:0] loads_started;
    logic [2:0] last_relabel;
    logic       relabel_started;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            loads_started   <= '0;
            relabel_started <= 1'b0;
            last_relabel    <= '0;
        end else if (frm_desc_start) begin
            loads_started   <= '0;
            relabel_started <= 1'b0;
        end else if (dma_load_start) begin
            loads_started <= loads_started + 1'b1;
            if (dma_load_relabel) begin
                relabel_started <= 1'b1;
                last_relabel    <= dma_load_sensor;
            end
        end
    end

    a_relabel_load : assert property (@(posedge clk) disable iff (!rst_n)
        !(dma_load_start && dma_load_relabel)
        || (vote_seen && loads_started >= 4'(reg_sensor_count) && loads_started < loads_due
            && dma_load_sensor < reg_sensor_count && (!relabel_started || dma_load_sensor > last_relabel)));
    a_first_load : assert property (@(posedge clk) disable iff (!rst_n)
        !(dma_load_start && !dma_load_relabel) || (4'(dma_load_sensor) == loads_started && dma_load_sensor < reg_sensor_count));

    // Reach the limit, and a frame with two relabel loads
    c_rd_full : cover property (@(posedge clk) disable iff (!rst_n) rd_outstanding == 6'd16);
    c_relabel_two : cover property (@(posedge clk) disable iff (!rst_n)
        dma_load_start && dma_load_relabel && relabel_started);

endmodule
