// Descriptor DMA

module hem_dma (
    clk,
    rst_n,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    frm_desc_start,
    reg_desc_addr,
    reg_sensor_count,
    sto_load_ready,
    fus_vote_valid,
    fus_vote_out,
    lab_wr_start,
    lab_wr_sensor,
    lab_wr_addr,
    lab_wr_count,
    lab_beat_valid,
    lab_beat_data,
    frm_ego_valid,
    frm_ego_data,
    reg_ego_addr,
    dma_desc_ar_done,
    dma_desc_done,
    dma_load_start,
    dma_load_sensor,
    dma_load_count,
    dma_load_fail,
    dma_load_label_addr,
    dma_load_relabel,
    dma_rec_valid,
    dma_rec_data,
    dma_load_end,
    dma_load_rd_err,
    dma_lbl_ready,
    dma_wr_idle,
    dma_ego_done,
    dma_bresp_err,
    dma_bresp_sensor,
    dma_bresp_ego,
    dma_err_desc_inc,
    dma_err_rresp_inc,
    dma_err_bresp_inc,
    kf_rec_valid,
    kf_rec_addr,
    kf_rec_data,
    dma_kf_rec_ready,
    dma_kf_bresp,
    dma_kf_bresp_err,
    cal_rec_valid,
    cal_rec_addr,
    cal_rec_beats,
    cal_rec_data,
    dma_cal_rec_ready,
    dma_cal_bresp,
    dma_cal_bresp_err,
    gnd_rec_valid,
    gnd_rec_addr,
    gnd_rec_beats,
    gnd_rec_data,
    dma_gnd_rec_ready,
    dma_gnd_bresp,
    dma_gnd_bresp_err,
    dma_bresp_ground
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_kf.vh"
    `include "hem_cal.vh"
    `include "hem_ground.vh"

    // Port widths
    localparam integer AXI_LEN_W = 8;
    localparam integer AXI_SIZE_W = 3;
    localparam integer AXI_BURST_W = 2;
    localparam integer AXI_CACHE_W = 4;
    localparam integer AXI_PROT_W = 3;
    localparam integer AXI_RESP_W = 2;
    localparam integer FAIL_W = 2;
    localparam integer EGO_W = 32 * EGO_WORDS;
    localparam integer CAL_BEATS_W = 3;

    input wire clk;
    input wire rst_n;

    // AXI4 master read address
    output wire [HEM_AXI_ID_W-1:0] m_axi_arid;
    output wire [HEM_AXI_ADDR_W-1:0] m_axi_araddr;
    output wire [AXI_LEN_W-1:0] m_axi_arlen;
    output wire [AXI_SIZE_W-1:0] m_axi_arsize;
    output wire [AXI_BURST_W-1:0] m_axi_arburst;
    output wire [AXI_CACHE_W-1:0] m_axi_arcache;
    output wire [AXI_PROT_W-1:0] m_axi_arprot;
    output wire m_axi_arvalid;
    input wire m_axi_arready;

    // AXI4 master read data
    input wire [HEM_AXI_ID_W-1:0] m_axi_rid;
    input wire [HEM_AXI_DATA_W-1:0] m_axi_rdata;
    input wire [AXI_RESP_W-1:0] m_axi_rresp;
    input wire m_axi_rlast;
    input wire m_axi_rvalid;
    output wire m_axi_rready;

    // AXI4 master write address
    output wire [HEM_AXI_ID_W-1:0] m_axi_awid;
    output wire [HEM_AXI_ADDR_W-1:0] m_axi_awaddr;
    output wire [AXI_LEN_W-1:0] m_axi_awlen;
    output wire [AXI_SIZE_W-1:0] m_axi_awsize;
    output wire [AXI_BURST_W-1:0] m_axi_awburst;
    output wire [AXI_CACHE_W-1:0] m_axi_awcache;
    output wire [AXI_PROT_W-1:0] m_axi_awprot;
    output wire m_axi_awvalid;
    input wire m_axi_awready;

    // AXI4 master write data
    output wire [HEM_AXI_DATA_W-1:0] m_axi_wdata;
    output wire [HEM_AXI_STRB_W-1:0] m_axi_wstrb;
    output wire m_axi_wlast;
    output wire m_axi_wvalid;
    input wire m_axi_wready;

    // AXI4 master write response
    input wire [HEM_AXI_ID_W-1:0] m_axi_bid;
    input wire [AXI_RESP_W-1:0] m_axi_bresp;
    input wire m_axi_bvalid;
    output wire m_axi_bready;

    // Frame control and configuration
    input wire frm_desc_start;
    input wire [HEM_AXI_ADDR_W-1:0] reg_desc_addr;
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire sto_load_ready;

    // Prior vote of fusion
    input wire fus_vote_valid;
    input wire [HEM_SENSORS-1:0] fus_vote_out;

    // Labeler
    input wire lab_wr_start;
    input wire [HEM_SENSOR_W-1:0] lab_wr_sensor;
    input wire [HEM_AXI_ADDR_W-1:0] lab_wr_addr;
    input wire [HEM_COUNT_W-1:0] lab_wr_count;
    input wire lab_beat_valid;
    input wire [HEM_AXI_DATA_W-1:0] lab_beat_data;

    // Ego record
    input wire frm_ego_valid;
    input wire [EGO_W-1:0] frm_ego_data;
    input wire [HEM_AXI_ADDR_W-1:0] reg_ego_addr;

    // Loads and status
    output wire dma_desc_ar_done;
    output wire dma_desc_done;
    output wire dma_load_start;
    output wire [HEM_SENSOR_W-1:0] dma_load_sensor;
    output wire [HEM_COUNT_W-1:0] dma_load_count;
    output wire [FAIL_W-1:0] dma_load_fail;
    output wire [HEM_AXI_ADDR_W-1:0] dma_load_label_addr;
    output wire dma_load_relabel;
    output wire dma_rec_valid;
    output wire [HEM_AXI_DATA_W-1:0] dma_rec_data;
    output wire dma_load_end;
    output wire dma_load_rd_err;
    output wire dma_lbl_ready;
    output wire dma_wr_idle;
    output wire dma_ego_done;
    output wire dma_bresp_err;
    output wire [HEM_SENSOR_W-1:0] dma_bresp_sensor;
    output wire dma_bresp_ego;
    output wire dma_err_desc_inc;
    output wire dma_err_rresp_inc;
    output wire dma_err_bresp_inc;

    // Filter record
    input wire kf_rec_valid;
    input wire [HEM_AXI_ADDR_W-1:0] kf_rec_addr;
    input wire [HEM_KF_REC_W-1:0] kf_rec_data;
    output wire dma_kf_rec_ready;
    output wire dma_kf_bresp;
    output wire dma_kf_bresp_err;

    // Calibration record
    input wire cal_rec_valid;
    input wire [HEM_AXI_ADDR_W-1:0] cal_rec_addr;
    input wire [CAL_BEATS_W-1:0] cal_rec_beats;
    input wire [CAL_REC_W-1:0] cal_rec_data;
    output wire dma_cal_rec_ready;
    output wire dma_cal_bresp;
    output wire dma_cal_bresp_err;

    // Ground record
    input wire gnd_rec_valid;
    input wire [HEM_AXI_ADDR_W-1:0] gnd_rec_addr;
    input wire [GND_REC_BEATS_W-1:0] gnd_rec_beats;
    input wire [GND_REC_W-1:0] gnd_rec_data;
    output wire dma_gnd_rec_ready;
    output wire dma_gnd_bresp;
    output wire dma_gnd_bresp_err;
    output wire dma_bresp_ground;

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

endmodule
