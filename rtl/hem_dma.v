// Descriptor DMA

module hem_dma (
    input wire clk,
    input wire rst_n,

    // AXI4 master read address
    output wire [ 3:0] m_axi_arid,
    output wire [39:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,

    // AXI4 master read data
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // AXI4 master write address
    output wire [ 3:0] m_axi_awid,
    output wire [39:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,

    // AXI4 master write data
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,

    // AXI4 master write response
    input  wire [3:0] m_axi_bid,
    input  wire [1:0] m_axi_bresp,
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,

    // Frame control and configuration
    input wire        frm_desc_start,
    input wire [39:0] reg_desc_addr,
    input wire [ 2:0] reg_sensor_count,
    input wire        sto_load_ready,

    // Labeler
    input wire         lab_wr_start,
    input wire [  2:0] lab_wr_sensor,
    input wire [ 39:0] lab_wr_addr,
    input wire [ 12:0] lab_wr_count,
    input wire         lab_beat_valid,
    input wire [127:0] lab_beat_data,

    // Ego record
    input wire          frm_ego_valid,
    input wire [1023:0] frm_ego_data,
    input wire [  39:0] reg_ego_addr,

    // Loads and status
    output wire         dma_desc_ar_done,
    output wire         dma_desc_done,
    output wire         dma_load_start,
    output wire [  2:0] dma_load_sensor,
    output wire [ 12:0] dma_load_count,
    output wire [  1:0] dma_load_fail,
    output wire [ 39:0] dma_load_label_addr,
    output wire         dma_rec_valid,
    output wire [127:0] dma_rec_data,
    output wire         dma_load_end,
    output wire         dma_load_rd_err,
    output wire         dma_lbl_ready,
    output wire         dma_wr_idle,
    output wire         dma_ego_done,
    output wire         dma_bresp_err,
    output wire [  2:0] dma_bresp_sensor,
    output wire         dma_bresp_ego,
    output wire         dma_err_desc_inc,
    output wire         dma_err_rresp_inc,
    output wire         dma_err_bresp_inc
);

    // Descriptor and list reads
    hem_dma_rd u_rd (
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
        .dma_desc_ar_done   (dma_desc_ar_done),
        .dma_desc_done      (dma_desc_done),
        .dma_load_start     (dma_load_start),
        .dma_load_sensor    (dma_load_sensor),
        .dma_load_count     (dma_load_count),
        .dma_load_fail      (dma_load_fail),
        .dma_load_label_addr(dma_load_label_addr),
        .dma_rec_valid      (dma_rec_valid),
        .dma_rec_data       (dma_rec_data),
        .dma_load_end       (dma_load_end),
        .dma_load_rd_err    (dma_load_rd_err),
        .dma_err_desc_inc   (dma_err_desc_inc),
        .dma_err_rresp_inc  (dma_err_rresp_inc)
    );

    // Label and ego-record writes
    hem_dma_wr u_wr (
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

endmodule
