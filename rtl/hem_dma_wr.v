// DMA write side

module hem_dma_wr (
    clk,
    rst_n,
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
    lab_wr_start,
    lab_wr_sensor,
    lab_wr_addr,
    lab_wr_count,
    lab_beat_valid,
    lab_beat_data,
    dma_lbl_ready,
    frm_ego_valid,
    frm_ego_data,
    reg_ego_addr,
    dma_wr_idle,
    dma_ego_done,
    dma_bresp_err,
    dma_bresp_sensor,
    dma_bresp_ego,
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
    `include "hem_states.vh"
    `include "hem_kf.vh"
    `include "hem_cal.vh"
    `include "hem_ground.vh"

    // A burst shape is {ground, calibration, record, ego, tail, length} and a tag
    // {ground, calibration, record, ego, sensor}. The record bit marks every record kind.
    localparam integer BEAT_ADDR_W = HEM_AXI_ADDR_W - 4;
    localparam integer TAG_W = HEM_SENSOR_W + 4;
    localparam integer BURST_W = 10;
    localparam integer CAL_BEATS_W = 3;
    localparam integer CAL_PAD_W = 8 * HEM_AXI_DATA_W;
    localparam integer OPEN_W = 5;
    localparam integer BURST_DEPTH = 4;
    localparam integer LABEL_DEPTH = 2;
    localparam integer CREDIT_W = 8;

    // Port widths
    localparam integer AXI_LEN_W = 8;
    localparam integer AXI_SIZE_W = 3;
    localparam integer AXI_BURST_W = 2;
    localparam integer AXI_CACHE_W = 4;
    localparam integer AXI_PROT_W = 3;
    localparam integer AXI_RESP_W = 2;
    localparam integer EGO_W = 32 * EGO_WORDS;

    input wire clk;
    input wire rst_n;

    // AXI4 write channels
    output wire [HEM_AXI_ID_W-1:0] m_axi_awid;
    output wire [HEM_AXI_ADDR_W-1:0] m_axi_awaddr;
    output wire [AXI_LEN_W-1:0] m_axi_awlen;
    output wire [AXI_SIZE_W-1:0] m_axi_awsize;
    output wire [AXI_BURST_W-1:0] m_axi_awburst;
    output wire [AXI_CACHE_W-1:0] m_axi_awcache;
    output wire [AXI_PROT_W-1:0] m_axi_awprot;
    output wire m_axi_awvalid;
    input wire m_axi_awready;
    output reg [HEM_AXI_DATA_W-1:0] m_axi_wdata;
    output reg [HEM_AXI_STRB_W-1:0] m_axi_wstrb;
    output reg m_axi_wlast;
    output reg m_axi_wvalid;
    input wire m_axi_wready;
    // The response ID is ignored because every write uses ID 0
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_AXI_ID_W-1:0] m_axi_bid;
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    // Bit 0 of a response only tells EXOKAY from OKAY and is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [AXI_RESP_W-1:0] m_axi_bresp;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire m_axi_bvalid;
    output wire m_axi_bready;

    // Labels
    input wire lab_wr_start;
    input wire [HEM_SENSOR_W-1:0] lab_wr_sensor;
    // Label arrays are beat aligned, so address bits 3:0 are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_AXI_ADDR_W-1:0] lab_wr_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [HEM_COUNT_W-1:0] lab_wr_count;
    input wire lab_beat_valid;
    input wire [HEM_AXI_DATA_W-1:0] lab_beat_data;
    output wire dma_lbl_ready;

    // Ego record
    input wire frm_ego_valid;
    input wire [EGO_W-1:0] frm_ego_data;
    // The ego record is beat aligned, so address bits 3:0 are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_AXI_ADDR_W-1:0] reg_ego_addr;
    /* verilator lint_on UNUSEDSIGNAL */

    // Status
    output wire dma_wr_idle;
    output reg dma_ego_done;
    output reg dma_bresp_err;
    output reg [HEM_SENSOR_W-1:0] dma_bresp_sensor;
    output reg dma_bresp_ego;
    output reg dma_err_bresp_inc;

    // Filter record
    input wire kf_rec_valid;
    // The record is aligned to 64 bytes, so address bits 3:0 are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_AXI_ADDR_W-1:0] kf_rec_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [HEM_KF_REC_W-1:0] kf_rec_data;
    output reg dma_kf_rec_ready;
    output reg dma_kf_bresp;
    output reg dma_kf_bresp_err;

    // Calibration record
    input wire cal_rec_valid;
    // The record is aligned to 128 bytes, so address bits 3:0 are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_AXI_ADDR_W-1:0] cal_rec_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [CAL_BEATS_W-1:0] cal_rec_beats;
    input wire [CAL_REC_W-1:0] cal_rec_data;
    output reg dma_cal_rec_ready;
    output reg dma_cal_bresp;
    output reg dma_cal_bresp_err;

    // Ground record
    input wire gnd_rec_valid;
    // The record is aligned to 128 bytes, so address bits 3:0 are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_AXI_ADDR_W-1:0] gnd_rec_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [GND_REC_BEATS_W-1:0] gnd_rec_beats;
    input wire [GND_REC_W-1:0] gnd_rec_data;
    output reg dma_gnd_rec_ready;
    output reg dma_gnd_bresp;
    output reg dma_gnd_bresp_err;
    output reg dma_bresp_ground;

    // Job
    reg  [  HEM_SENSOR_W-1:0] wr_job_sensor;
    reg                       wr_job_ego;
    reg  [               1:0] wr_job_tail;
    wire                      wr_split_load;
    wire [   BEAT_ADDR_W-1:0] wr_split_load_addr;
    wire [   HEM_COUNT_W-1:0] wr_split_load_beats;
    wire [   HEM_COUNT_W-1:0] wr_label_beats;
    wire                      wr_split_busy;
    wire [   BEAT_ADDR_W-1:0] wr_split_addr;
    wire [               3:0] wr_split_len;
    wire                      wr_split_final;

    // Address channel
    reg                       wr_aw_valid;
    reg  [   BEAT_ADDR_W-1:0] wr_aw_addr;
    reg  [               3:0] wr_aw_len;
    wire                      wr_aw_free;
    wire                      wr_aw_load;
    wire                      wr_kf_load;
    wire                      wr_cal_load;
    wire                      wr_gnd_load;
    wire                      wr_aw_push;
    reg                       wr_kf_issued;
    reg                       wr_cal_issued;
    reg                       wr_gnd_issued;

    // Burst and tag queues
    wire [       BURST_W-1:0] wr_burst_push_data;
    wire                      wr_burst_full;
    wire                      wr_burst_pop;
    wire [       BURST_W-1:0] wr_burst_head;
    wire                      wr_burst_empty;
    wire                      wr_head_ego;
    wire                      wr_head_rec;
    wire                      wr_head_cal;
    wire                      wr_head_kf;
    wire                      wr_head_gnd;
    wire [               1:0] wr_head_tail;
    wire [               3:0] wr_head_len;
    wire [         TAG_W-1:0] wr_tag_push_data;
    wire                      wr_tag_full;
    wire                      wr_tag_pop;
    wire [         TAG_W-1:0] wr_tag_head;

    // Label beats
    reg  [      CREDIT_W-1:0] wr_credit;
    wire                      wr_label_push;
    wire                      wr_label_full;
    wire                      wr_label_pop;
    wire [HEM_AXI_DATA_W-1:0] wr_label_head;
    wire                      wr_label_empty;

    // Data channel
    reg  [               3:0] wr_beat;
    wire                      wr_w_load;
    wire                      wr_w_end;
    wire [HEM_AXI_DATA_W-1:0] wr_ego_beat;
    wire [HEM_AXI_DATA_W-1:0] wr_kf_beat;
    wire [     CAL_PAD_W-1:0] wr_cal_pad;
    wire [HEM_AXI_DATA_W-1:0] wr_cal_beat;
    wire [HEM_AXI_DATA_W-1:0] wr_gnd_beat;
    reg  [HEM_AXI_STRB_W-1:0] wr_tail_strb;

    // Response channel
    reg                       wr_bready;
    wire                      wr_bresp;
    wire                      wr_bresp_err;
    wire                      wr_tag_kf;
    wire                      wr_tag_rec;
    wire                      wr_tag_cal;
    wire                      wr_tag_ego;
    wire                      wr_tag_gnd;
    reg  [        OPEN_W-1:0] wr_frame_open;

    // Start a label or ego job
    assign wr_label_beats = (lab_wr_count + 13'd3) >> 2;
    assign wr_split_load = lab_wr_start || frm_ego_valid;
    assign wr_split_load_addr = frm_ego_valid ? reg_ego_addr[HEM_AXI_ADDR_W-1:4] : lab_wr_addr[HEM_AXI_ADDR_W-1:4];
    assign wr_split_load_beats = frm_ego_valid ? EGO_BEATS[HEM_COUNT_W-1:0] : wr_label_beats;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_job_sensor <= {HEM_SENSOR_W{1'b0}};
            wr_job_ego    <= 1'b0;
            wr_job_tail   <= 2'd0;
        end else if (frm_ego_valid) begin
            wr_job_sensor <= {HEM_SENSOR_W{1'b0}};
            wr_job_ego    <= 1'b1;
            wr_job_tail   <= 2'd0;
        end else if (lab_wr_start) begin
            wr_job_sensor <= lab_wr_sensor;
            wr_job_ego    <= 1'b0;
            wr_job_tail   <= lab_wr_count[1:0];
        end
    end

    hem_dma_burst u_split (
        .clk        (clk),
        .rst_n      (rst_n),
        .load       (wr_split_load),
        .load_addr  (wr_split_load_addr),
        .load_beats (wr_split_load_beats),
        .take       (wr_aw_load),
        .busy       (wr_split_busy),
        .burst_addr (wr_split_addr),
        .burst_len  (wr_split_len),
        .burst_final(wr_split_final)
    );

    // Load the address register
    // The calibration record goes ahead of every burst not yet addressed, so that it is
    // handed over before the next frame's ego record. Frame bursts come next. The filter
    // record takes the address register only while no label or ego job is split, so it
    // falls between the bursts of the frame. The ground record follows the same rule
    // after the filter record.
    assign wr_aw_free = !wr_aw_valid || m_axi_awready;
    assign wr_cal_load = wr_aw_free && cal_rec_valid && !wr_cal_issued && !wr_burst_full && !wr_tag_full;
    assign wr_aw_load = wr_aw_free && wr_split_busy && !wr_burst_full && !wr_tag_full && !wr_cal_load;
    assign wr_kf_load = wr_aw_free && !wr_split_busy && kf_rec_valid && !wr_kf_issued && !wr_burst_full
        && !wr_tag_full && !wr_cal_load;
    assign wr_gnd_load = wr_aw_free && !wr_split_busy && gnd_rec_valid && !wr_gnd_issued && !wr_burst_full
        && !wr_tag_full && !wr_cal_load && !wr_kf_load;
    assign wr_aw_push = wr_aw_load || wr_kf_load || wr_cal_load || wr_gnd_load;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_aw_valid <= 1'b0;
            wr_aw_addr  <= {BEAT_ADDR_W{1'b0}};
            wr_aw_len   <= 4'd0;
        end else if (wr_aw_load) begin
            wr_aw_valid <= 1'b1;
            wr_aw_addr  <= wr_split_addr;
            wr_aw_len   <= wr_split_len;
        end else if (wr_kf_load) begin
            wr_aw_valid <= 1'b1;
            wr_aw_addr  <= kf_rec_addr[HEM_AXI_ADDR_W-1:4];
            wr_aw_len   <= HEM_KF_REC_BEATS[3:0] - 4'd1;
        end else if (wr_cal_load) begin
            wr_aw_valid <= 1'b1;
            wr_aw_addr  <= cal_rec_addr[HEM_AXI_ADDR_W-1:4];
            wr_aw_len   <= {1'b0, cal_rec_beats} - 4'd1;
        end else if (wr_gnd_load) begin
            wr_aw_valid <= 1'b1;
            wr_aw_addr  <= gnd_rec_addr[HEM_AXI_ADDR_W-1:4];
            wr_aw_len   <= gnd_rec_beats - 4'd1;
        end else if (wr_aw_free) begin
            wr_aw_valid <= 1'b0;
        end
    end

    // Hold each record until its last beat is in the data register
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_kf_issued      <= 1'b0;
            dma_kf_rec_ready  <= 1'b0;
            wr_cal_issued     <= 1'b0;
            dma_cal_rec_ready <= 1'b0;
            wr_gnd_issued     <= 1'b0;
            dma_gnd_rec_ready <= 1'b0;
        end else begin
            wr_kf_issued      <= wr_kf_load || (wr_kf_issued && !dma_kf_rec_ready);
            dma_kf_rec_ready  <= wr_w_load && wr_w_end && wr_head_kf;
            wr_cal_issued     <= wr_cal_load || (wr_cal_issued && !dma_cal_rec_ready);
            dma_cal_rec_ready <= wr_w_load && wr_w_end && wr_head_cal;
            wr_gnd_issued     <= wr_gnd_load || (wr_gnd_issued && !dma_gnd_rec_ready);
            dma_gnd_rec_ready <= wr_w_load && wr_w_end && wr_head_gnd;
        end
    end

    assign m_axi_awid = 4'd0;
    assign m_axi_awaddr = {wr_aw_addr, 4'd0};
    assign m_axi_awlen = {4'd0, wr_aw_len};
    assign m_axi_awsize = AXI_SIZE_16B;
    assign m_axi_awburst = AXI_BURST_INCR;
    assign m_axi_awcache = 4'b0011;
    assign m_axi_awprot = 3'b000;
    assign m_axi_awvalid = wr_aw_valid;

    // Queue burst shapes for the data channel
    assign wr_burst_push_data = wr_cal_load ? {3'b011, 1'b0, 2'd0, {1'b0, cal_rec_beats} - 4'd1}
        : wr_kf_load ? {3'b001, 1'b0, 2'd0, HEM_KF_REC_BEATS[3:0] - 4'd1}
        : wr_gnd_load ? {3'b101, 1'b0, 2'd0, gnd_rec_beats - 4'd1}
        : {3'b000, wr_job_ego, wr_split_final ? wr_job_tail : 2'd0, wr_split_len};

    hem_fifo #(
        .WIDTH(BURST_W),
        .DEPTH(BURST_DEPTH)
    ) u_burst_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (wr_aw_push),
        .push_data(wr_burst_push_data),
        .full     (wr_burst_full),
        .pop      (wr_burst_pop),
        .pop_data (wr_burst_head),
        .empty    (wr_burst_empty),
        // slang lint_off empty-output-connection
        /* verilator lint_off PINCONNECTEMPTY */
        .level    ()
        /* verilator lint_on PINCONNECTEMPTY */
        // slang lint_on empty-output-connection
    );

    assign wr_head_gnd = wr_burst_head[9];
    assign wr_head_cal = wr_burst_head[8];
    assign wr_head_rec = wr_burst_head[7];
    assign wr_head_kf = wr_head_rec && !wr_head_cal && !wr_head_gnd;
    assign wr_head_ego = wr_burst_head[6];
    assign wr_head_tail = wr_burst_head[5:4];
    assign wr_head_len = wr_burst_head[3:0];

    // Queue burst owners for the responses
    assign wr_tag_push_data = wr_cal_load ? {4'b0110, {HEM_SENSOR_W{1'b0}}}
        : wr_kf_load ? {4'b0010, {HEM_SENSOR_W{1'b0}}}
        : wr_gnd_load ? {4'b1010, {HEM_SENSOR_W{1'b0}}} : {3'b000, wr_job_ego, wr_job_sensor};

    hem_fifo #(
        .WIDTH(TAG_W),
        .DEPTH(HEM_AXI_MAX_OUTST)
    ) u_tag_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (wr_aw_push),
        .push_data(wr_tag_push_data),
        .full     (wr_tag_full),
        .pop      (wr_tag_pop),
        .pop_data (wr_tag_head),
        // slang lint_off empty-output-connection
        /* verilator lint_off PINCONNECTEMPTY */
        .empty    (),
        .level    ()
        /* verilator lint_on PINCONNECTEMPTY */
        // slang lint_on empty-output-connection
    );

    // Accept label beats only for bursts already issued
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_credit <= {CREDIT_W{1'b0}};
        end else begin
            wr_credit <= wr_credit + ((wr_aw_load && !wr_job_ego) ? {{(CREDIT_W - 4) {1'b0}}, wr_split_len} + 1'b1 : {CREDIT_W{1'b0}})
                - {{(CREDIT_W - 1) {1'b0}}, wr_label_push};
        end
    end

    assign dma_lbl_ready = (wr_credit != {CREDIT_W{1'b0}}) && !wr_label_full;
    assign wr_label_push = lab_beat_valid && dma_lbl_ready;

    hem_fifo #(
        .WIDTH(HEM_AXI_DATA_W),
        .DEPTH(LABEL_DEPTH)
    ) u_label_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (wr_label_push),
        .push_data(lab_beat_data),
        .full     (wr_label_full),
        .pop      (wr_label_pop),
        .pop_data (wr_label_head),
        .empty    (wr_label_empty),
        // slang lint_off empty-output-connection
        /* verilator lint_off PINCONNECTEMPTY */
        .level    ()
        /* verilator lint_on PINCONNECTEMPTY */
        // slang lint_on empty-output-connection
    );

    // Pick the beat source
    assign wr_ego_beat = frm_ego_data[{wr_beat[2:0], 7'd0}+:HEM_AXI_DATA_W];
    assign wr_kf_beat  = kf_rec_data[{wr_beat[1:0], 7'd0}+:HEM_AXI_DATA_W];
    assign wr_cal_pad  = {{(CAL_PAD_W - CAL_REC_W) {1'b0}}, cal_rec_data};
    assign wr_cal_beat = wr_cal_pad[{wr_beat[2:0], 7'd0}+:HEM_AXI_DATA_W];
    assign wr_gnd_beat = gnd_rec_data[{wr_beat[2:0], 7'd0}+:HEM_AXI_DATA_W];

    always @(*) begin
        case (wr_head_tail)
            2'd1: wr_tail_strb = 16'h000F;
            2'd2: wr_tail_strb = 16'h00FF;
            2'd3: wr_tail_strb = 16'h0FFF;
            default: wr_tail_strb = 16'hFFFF;
        endcase
    end

    // Load the data register
    assign wr_w_load = (!m_axi_wvalid || m_axi_wready) && !wr_burst_empty
        && (wr_head_ego || wr_head_rec || !wr_label_empty);
    assign wr_w_end = (wr_beat == wr_head_len);
    assign wr_burst_pop = wr_w_load && wr_w_end;
    assign wr_label_pop = wr_w_load && !wr_head_ego && !wr_head_rec;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            m_axi_wvalid <= 1'b0;
            m_axi_wlast  <= 1'b0;
            m_axi_wstrb  <= {HEM_AXI_STRB_W{1'b0}};
            wr_beat      <= 4'd0;
        end else if (wr_w_load) begin
            m_axi_wvalid <= 1'b1;
            m_axi_wlast  <= wr_w_end;
            m_axi_wstrb  <= wr_w_end ? wr_tail_strb : {HEM_AXI_STRB_W{1'b1}};
            wr_beat      <= wr_w_end ? 4'd0 : wr_beat + 1'b1;
        end else if (m_axi_wready) begin
            m_axi_wvalid <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (wr_w_load) begin
            m_axi_wdata <= wr_head_cal ? wr_cal_beat : wr_head_kf ? wr_kf_beat
                : wr_head_gnd ? wr_gnd_beat : wr_head_ego ? wr_ego_beat : wr_label_head;
        end
    end

    // Hold bready high out of reset
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_bready <= 1'b0;
        end else begin
            wr_bready <= 1'b1;
        end
    end

    assign m_axi_bready = wr_bready;

    // Report responses
    assign wr_bresp = m_axi_bvalid && wr_bready;
    assign wr_bresp_err = wr_bresp && m_axi_bresp[1];
    assign wr_tag_pop = wr_bresp;
    assign wr_tag_gnd = wr_tag_head[TAG_W-1];
    assign wr_tag_cal = wr_tag_head[TAG_W-2];
    assign wr_tag_rec = wr_tag_head[TAG_W-3];
    assign wr_tag_kf = wr_tag_rec && !wr_tag_cal && !wr_tag_gnd;
    assign wr_tag_ego = wr_tag_head[TAG_W-4];

    // A filter or calibration record response goes to its owner only, never to the frame.
    // A ground record error is also a frame error.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dma_ego_done      <= 1'b0;
            dma_bresp_err     <= 1'b0;
            dma_bresp_sensor  <= {HEM_SENSOR_W{1'b0}};
            dma_bresp_ego     <= 1'b0;
            dma_err_bresp_inc <= 1'b0;
            dma_kf_bresp      <= 1'b0;
            dma_kf_bresp_err  <= 1'b0;
            dma_cal_bresp     <= 1'b0;
            dma_cal_bresp_err <= 1'b0;
            dma_gnd_bresp     <= 1'b0;
            dma_gnd_bresp_err <= 1'b0;
            dma_bresp_ground  <= 1'b0;
        end else begin
            dma_ego_done      <= wr_bresp && wr_tag_ego;
            dma_bresp_err     <= wr_bresp_err && (!wr_tag_rec || wr_tag_gnd);
            dma_err_bresp_inc <= wr_bresp_err && (!wr_tag_rec || wr_tag_gnd);
            dma_kf_bresp      <= wr_bresp && wr_tag_kf;
            dma_kf_bresp_err  <= wr_bresp_err && wr_tag_kf;
            dma_cal_bresp     <= wr_bresp && wr_tag_cal;
            dma_cal_bresp_err <= wr_bresp_err && wr_tag_cal;
            dma_gnd_bresp     <= wr_bresp && wr_tag_gnd;
            dma_gnd_bresp_err <= wr_bresp_err && wr_tag_gnd;
            if (wr_bresp_err && (!wr_tag_rec || wr_tag_gnd)) begin
                dma_bresp_sensor <= wr_tag_head[HEM_SENSOR_W-1:0];
                dma_bresp_ego    <= wr_tag_ego;
                dma_bresp_ground <= wr_tag_gnd;
            end
        end
    end

    // Count the frame bursts not yet answered, so that a record in flight never holds
    // back the ego record
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_frame_open <= {OPEN_W{1'b0}};
        end else begin
            wr_frame_open <= wr_frame_open + {{(OPEN_W - 1) {1'b0}}, wr_aw_load}
                - {{(OPEN_W - 1) {1'b0}}, wr_bresp && !wr_tag_rec};
        end
    end

    assign dma_wr_idle = !wr_split_busy && (wr_frame_open == {OPEN_W{1'b0}});

endmodule
