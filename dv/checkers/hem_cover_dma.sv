// DMA cover points

module hem_cover_dma (
    input logic       clk,
    input logic       rst_n,
    input logic       m_axi_arvalid,
    input logic       m_axi_arready,
    input logic [1:0] m_axi_rresp,
    input logic       m_axi_rlast,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic       frm_desc_start,
    input logic       dma_desc_done,
    input logic       dma_load_start,
    input logic       dma_load_end,
    input logic       dma_load_rd_err,
    input logic       dma_load_relabel,
    input logic       dma_bresp_err,
    input logic       dma_bresp_ego
);

  logic       ar_fire;
  logic       r_fire;
  logic       r_error;
  logic       burst_end;
  logic [5:0] outstanding;
  logic       desc_phase;
  logic       list_phase;
  logic [9:0] list_bursts;
  logic       list_error;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign r_error = r_fire && m_axi_rresp[1];
  assign burst_end = r_fire && m_axi_rlast;

  // Count read bursts in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + 6'(ar_fire) - 6'(burst_end);
  end

  // Track the descriptor read and each list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_phase <= 1'b0;
      list_phase <= 1'b0;
      list_bursts <= '0;
      list_error <= 1'b0;
    end else begin
      if (frm_desc_start) desc_phase <= 1'b1;
      else if (dma_desc_done) desc_phase <= 1'b0;
      if (dma_load_start) begin
        list_phase <= 1'b1;
        list_bursts <= '0;
        list_error <= 1'b0;
      end else begin
        if (dma_load_end) list_phase <= 1'b0;
        if (burst_end && list_phase) list_bursts <= list_bursts + 10'd1;
        if (r_error && list_phase) list_error <= 1'b1;
      end
    end
  end

  // Read errors
  c_rresp_descriptor : cover property (@(posedge clk) disable iff (!rst_n) r_error && desc_phase);
  c_rresp_list_first_burst : cover property (@(posedge clk) disable iff (!rst_n)
      r_error && list_phase && list_bursts == 10'd0);
  c_rresp_list_later_burst : cover property (@(posedge clk) disable iff (!rst_n)
      r_error && list_phase && list_bursts != 10'd0);
  c_rresp_list_last_beat : cover property (@(posedge clk) disable iff (!rst_n)
      r_error && list_phase && m_axi_rlast);
  c_list_drained_after_error : cover property (@(posedge clk) disable iff (!rst_n)
      burst_end && !m_axi_rresp[1] && list_phase && list_error);
  c_list_end_read_error : cover property (@(posedge clk) disable iff (!rst_n) dma_load_end && dma_load_rd_err);

  // Second reads after the vote
  c_relabel_load : cover property (@(posedge clk) disable iff (!rst_n)
      dma_load_end && dma_load_relabel && !dma_load_rd_err);
  c_relabel_read_error : cover property (@(posedge clk) disable iff (!rst_n)
      dma_load_end && dma_load_relabel && dma_load_rd_err);

  // Write errors
  c_bresp_label : cover property (@(posedge clk) disable iff (!rst_n) dma_bresp_err && !dma_bresp_ego);
  c_bresp_ego : cover property (@(posedge clk) disable iff (!rst_n) dma_bresp_err && dma_bresp_ego);

  // Read bursts in flight at the limit
  c_reads_16_outstanding : cover property (@(posedge clk) disable iff (!rst_n) outstanding == 6'd16);

endmodule

bind hem_dma hem_cover_dma u_hem_cover_dma (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_rresp    (m_axi_rresp),
    .m_axi_rlast    (m_axi_rlast),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .frm_desc_start (frm_desc_start),
    .dma_desc_done  (dma_desc_done),
    .dma_load_start (dma_load_start),
    .dma_load_end   (dma_load_end),
    .dma_load_rd_err(dma_load_rd_err),
    .dma_load_relabel(dma_load_relabel),
    .dma_bresp_err  (dma_bresp_err),
    .dma_bresp_ego  (dma_bresp_ego)
);
