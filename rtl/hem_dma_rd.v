// DMA read side

module hem_dma_rd (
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
    frm_desc_start,
    reg_desc_addr,
    reg_sensor_count,
    sto_load_ready,
    fus_vote_valid,
    fus_vote_out,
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
    dma_err_desc_inc,
    dma_err_rresp_inc
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_states.vh"

    localparam integer BEAT_ADDR_W = HEM_AXI_ADDR_W - 4;
    localparam integer OUTST_W = 5;
    localparam [OUTST_W-1:0] OUTST_MAX = HEM_AXI_MAX_OUTST[OUTST_W-1:0];
    localparam [15:0] DESC_COUNT_MAX = HEM_MAX_DET[15:0];

    localparam [2:0] RD_IDLE = 3'd0;
    localparam [2:0] RD_DESC = 3'd1;
    localparam [2:0] RD_WAIT = 3'd2;
    localparam [2:0] RD_SKIP = 3'd3;
    localparam [2:0] RD_LIST = 3'd4;
    localparam [2:0] RD_END = 3'd5;
    localparam [2:0] RD_VOTE = 3'd6;

    // Port widths
    localparam integer AXI_LEN_W = 8;
    localparam integer AXI_SIZE_W = 3;
    localparam integer AXI_BURST_W = 2;
    localparam integer AXI_CACHE_W = 4;
    localparam integer AXI_PROT_W = 3;
    localparam integer AXI_RESP_W = 2;
    localparam integer FAIL_W = 2;

    input wire clk;
    input wire rst_n;

    // AXI4 read channels
    output wire [HEM_AXI_ID_W-1:0] m_axi_arid;
    output wire [HEM_AXI_ADDR_W-1:0] m_axi_araddr;
    output wire [AXI_LEN_W-1:0] m_axi_arlen;
    output wire [AXI_SIZE_W-1:0] m_axi_arsize;
    output wire [AXI_BURST_W-1:0] m_axi_arburst;
    output wire [AXI_CACHE_W-1:0] m_axi_arcache;
    output wire [AXI_PROT_W-1:0] m_axi_arprot;
    output wire m_axi_arvalid;
    input wire m_axi_arready;
    // The read ID is ignored because every read uses ID 0
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_AXI_ID_W-1:0] m_axi_rid;
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    input wire [HEM_AXI_DATA_W-1:0] m_axi_rdata;
    // Bit 0 of a response only tells EXOKAY from OKAY and is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [AXI_RESP_W-1:0] m_axi_rresp;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire m_axi_rlast;
    input wire m_axi_rvalid;
    output wire m_axi_rready;

    // Frame control
    input wire frm_desc_start;
    // The table is 128-byte aligned, so the low address bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_AXI_ADDR_W-1:0] reg_desc_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire sto_load_ready;

    // Prior vote of fusion
    input wire fus_vote_valid;
    input wire [HEM_SENSORS-1:0] fus_vote_out;

    // Sensor loads
    output wire dma_desc_ar_done;
    output reg dma_desc_done;
    output reg dma_load_start;
    output reg [HEM_SENSOR_W-1:0] dma_load_sensor;
    output reg [HEM_COUNT_W-1:0] dma_load_count;
    output reg [FAIL_W-1:0] dma_load_fail;
    output reg [HEM_AXI_ADDR_W-1:0] dma_load_label_addr;
    output reg dma_load_relabel;
    output reg dma_rec_valid;
    output reg [HEM_AXI_DATA_W-1:0] dma_rec_data;
    output reg dma_load_end;
    output reg dma_load_rd_err;
    output reg dma_err_desc_inc;
    output reg dma_err_rresp_inc;

    // Sequencer
    reg  [             2:0] rd_state;
    reg  [HEM_SENSOR_W-1:0] rd_sensor;
    reg                     rd_desc_ar_pending;
    reg  [HEM_SENSOR_W-1:0] rd_desc_beat;
    reg                     rd_desc_err;
    wire                    rd_last_sensor;

    // Relabel passes
    reg                     rd_vote_seen;
    reg  [ HEM_SENSORS-1:0] rd_vote_left;
    reg                     rd_relabel;
    reg  [ HEM_SENSORS-1:0] rd_configured;
    wire [ HEM_SENSORS-1:0] rd_vote_first;
    reg  [HEM_SENSOR_W-1:0] rd_vote_sensor;

    // Descriptor table
    reg  [ BEAT_ADDR_W-1:0] rd_list_addr       [0:HEM_SENSORS-1];
    reg  [ HEM_COUNT_W-1:0] rd_list_count      [0:HEM_SENSORS-1];
    reg  [ BEAT_ADDR_W-1:0] rd_label_addr      [0:HEM_SENSORS-1];
    reg  [ HEM_SENSORS-1:0] rd_desc_bad;
    wire [            15:0] rd_beat_count;
    wire                    rd_beat_bad;
    wire                    rd_sel_bad;
    wire [ HEM_COUNT_W-1:0] rd_sel_count;
    wire                    rd_sel_reads;
    reg                     rd_cur_bad;
    reg  [ HEM_COUNT_W-1:0] rd_cur_count;
    reg  [ BEAT_ADDR_W-1:0] rd_cur_list_addr;
    reg  [ BEAT_ADDR_W-1:0] rd_cur_label_addr;

    // Address channel
    reg                     rd_ar_valid;
    reg  [ BEAT_ADDR_W-1:0] rd_ar_addr;
    reg  [             3:0] rd_ar_len;
    reg                     rd_ar_desc;
    reg  [     OUTST_W-1:0] rd_outst;
    wire                    rd_ar_free;
    wire                    rd_ar_room;
    wire                    rd_ar_load_desc;
    wire                    rd_ar_load_list;
    wire                    rd_ar_load;
    wire                    rd_split_busy;
    wire [ BEAT_ADDR_W-1:0] rd_split_addr;
    wire [             3:0] rd_split_len;
    wire                    rd_split_load;

    // Data channel
    reg                     rd_rready;
    reg                     rd_burst_err;
    reg  [ HEM_COUNT_W-1:0] rd_list_left;
    reg                     rd_list_err;
    reg                     rd_list_last;
    wire                    rd_beat;
    wire                    rd_beat_err;
    wire                    rd_burst_done;

    // Decode the incoming beat
    assign rd_beat = m_axi_rvalid && rd_rready;
    assign rd_beat_err = m_axi_rresp[1];
    assign rd_burst_done = rd_beat && m_axi_rlast;

    // Check a descriptor beat
    assign rd_beat_count = m_axi_rdata[DESC_COUNT_MSB:DESC_COUNT_LSB];
    assign rd_beat_bad = !m_axi_rdata[DESC_ENABLE_BIT] || (rd_beat_count > DESC_COUNT_MAX)
        || (m_axi_rdata[DESC_LIST_ADDR_LSB+3:DESC_LIST_ADDR_LSB] != 4'd0)
        || (m_axi_rdata[DESC_LABEL_ADDR_LSB+3:DESC_LABEL_ADDR_LSB] != 4'd0);

    // Select the current sensor
    assign rd_sel_bad = rd_cur_bad;
    assign rd_sel_count = (rd_desc_err || rd_sel_bad) ? {HEM_COUNT_W{1'b0}} : rd_cur_count;
    assign rd_sel_reads = (rd_sel_count != {HEM_COUNT_W{1'b0}});
    assign rd_last_sensor = ({1'b0, rd_sensor} + 4'd1 >= {1'b0, reg_sensor_count});

    // Mask the configured sensors and find the lowest one of the vote set still to relabel
    integer vote_sensor;

    always @(*) begin
        rd_configured  = {HEM_SENSORS{1'b0}};
        rd_vote_sensor = {HEM_SENSOR_W{1'b0}};
        for (vote_sensor = HEM_SENSORS - 1; vote_sensor >= 0; vote_sensor = vote_sensor - 1) begin
            rd_configured[vote_sensor] = (vote_sensor[HEM_SENSOR_W-1:0] < reg_sensor_count);
            if (rd_vote_left[vote_sensor]) begin
                rd_vote_sensor = vote_sensor[HEM_SENSOR_W-1:0];
            end
        end
    end

    assign rd_vote_first = rd_vote_left & (~rd_vote_left + 1'b1);

    // Keep the vote set of the frame until its relabel loads are started
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_vote_seen <= 1'b0;
            rd_vote_left <= {HEM_SENSORS{1'b0}};
        end else if (rd_state == RD_IDLE && frm_desc_start) begin
            rd_vote_seen <= 1'b0;
            rd_vote_left <= {HEM_SENSORS{1'b0}};
        end else if (fus_vote_valid) begin
            rd_vote_seen <= 1'b1;
            rd_vote_left <= fus_vote_out & rd_configured;
        end else if (rd_state == RD_VOTE && rd_vote_seen) begin
            rd_vote_left <= rd_vote_left & ~rd_vote_first;
        end
    end

    // Split the list into bursts
    assign rd_split_load = (rd_state == RD_WAIT) && sto_load_ready && rd_sel_reads;

    hem_dma_burst u_split (
        .clk        (clk),
        .rst_n      (rst_n),
        .load       (rd_split_load),
        .load_addr  (rd_cur_list_addr),
        .load_beats (rd_sel_count),
        .take       (rd_ar_load_list),
        .busy       (rd_split_busy),
        .burst_addr (rd_split_addr),
        .burst_len  (rd_split_len),
        // The list end is counted on the data channel instead
        // slang lint_off empty-output-connection
        /* verilator lint_off PINCONNECTEMPTY */
        .burst_final()
        /* verilator lint_on PINCONNECTEMPTY */
        // slang lint_on empty-output-connection
    );

    // Load the address register
    assign rd_ar_free = !rd_ar_valid || m_axi_arready;
    assign rd_ar_room = (rd_outst != OUTST_MAX);
    assign rd_ar_load_desc = rd_ar_free && rd_ar_room && rd_desc_ar_pending;
    assign rd_ar_load_list = rd_ar_free && rd_ar_room && !rd_desc_ar_pending && rd_split_busy;
    assign rd_ar_load = rd_ar_load_desc || rd_ar_load_list;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_ar_valid <= 1'b0;
            rd_ar_addr  <= {BEAT_ADDR_W{1'b0}};
            rd_ar_len   <= 4'd0;
            rd_ar_desc  <= 1'b0;
        end else if (rd_ar_load_desc) begin
            rd_ar_valid <= 1'b1;
            rd_ar_addr  <= reg_desc_addr[HEM_AXI_ADDR_W-1:4];
            rd_ar_len   <= {1'b0, reg_sensor_count} - 4'd1;
            rd_ar_desc  <= 1'b1;
        end else if (rd_ar_load_list) begin
            rd_ar_valid <= 1'b1;
            rd_ar_addr  <= rd_split_addr;
            rd_ar_len   <= rd_split_len;
            rd_ar_desc  <= 1'b0;
        end else if (rd_ar_free) begin
            rd_ar_valid <= 1'b0;
        end
    end

    // Count bursts from address load to last beat
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_outst <= {OUTST_W{1'b0}};
        end else if (rd_ar_load && !rd_burst_done) begin
            rd_outst <= rd_outst + 1'b1;
        end else if (!rd_ar_load && rd_burst_done) begin
            rd_outst <= rd_outst - 1'b1;
        end
    end

    assign m_axi_arid = 4'd0;
    assign m_axi_araddr = {rd_ar_addr, 4'd0};
    assign m_axi_arlen = {4'd0, rd_ar_len};
    assign m_axi_arsize = AXI_SIZE_16B;
    assign m_axi_arburst = AXI_BURST_INCR;
    assign m_axi_arcache = 4'b0011;
    assign m_axi_arprot = 3'b000;
    assign m_axi_arvalid = rd_ar_valid;
    assign dma_desc_ar_done = rd_ar_valid && m_axi_arready && rd_ar_desc;

    // Count error bursts
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_burst_err      <= 1'b0;
            dma_err_rresp_inc <= 1'b0;
        end else begin
            dma_err_rresp_inc <= rd_burst_done && (rd_burst_err || rd_beat_err);
            if (rd_burst_done) begin
                rd_burst_err <= 1'b0;
            end else if (rd_beat && rd_beat_err) begin
                rd_burst_err <= 1'b1;
            end
        end
    end

    // Select the current sensor, zero past the table
    integer sensor;

    always @(*) begin
        rd_cur_bad        = 1'b0;
        rd_cur_count      = {HEM_COUNT_W{1'b0}};
        rd_cur_list_addr  = {BEAT_ADDR_W{1'b0}};
        rd_cur_label_addr = {BEAT_ADDR_W{1'b0}};
        for (sensor = 0; sensor < HEM_SENSORS; sensor = sensor + 1) begin
            if (rd_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                rd_cur_bad        = rd_desc_bad[sensor];
                rd_cur_count      = rd_list_count[sensor];
                rd_cur_list_addr  = rd_list_addr[sensor];
                rd_cur_label_addr = rd_label_addr[sensor];
            end
        end
    end

    // Store descriptor fields
    always @(posedge clk) begin
        if (rd_state == RD_DESC && rd_beat) begin
            rd_list_addr[rd_desc_beat]  <= m_axi_rdata[DESC_LIST_ADDR_MSB:DESC_LIST_ADDR_LSB+4];
            rd_list_count[rd_desc_beat] <= rd_beat_count[HEM_COUNT_W-1:0];
            rd_label_addr[rd_desc_beat] <= m_axi_rdata[DESC_LABEL_ADDR_MSB:DESC_LABEL_ADDR_LSB+4];
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_desc_bad <= {HEM_SENSORS{1'b0}};
        end else if (rd_state == RD_DESC && rd_beat) begin
            rd_desc_bad[rd_desc_beat] <= rd_beat_bad;
        end
    end

    // Sequence the frame
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_state            <= RD_IDLE;
            rd_sensor           <= {HEM_SENSOR_W{1'b0}};
            rd_desc_ar_pending  <= 1'b0;
            rd_desc_beat        <= {HEM_SENSOR_W{1'b0}};
            rd_desc_err         <= 1'b0;
            rd_list_left        <= {HEM_COUNT_W{1'b0}};
            rd_list_err         <= 1'b0;
            rd_list_last        <= 1'b0;
            dma_desc_done       <= 1'b0;
            dma_load_start      <= 1'b0;
            dma_load_sensor     <= {HEM_SENSOR_W{1'b0}};
            dma_load_count      <= {HEM_COUNT_W{1'b0}};
            dma_load_fail       <= FAIL_NONE;
            dma_load_label_addr <= {HEM_AXI_ADDR_W{1'b0}};
            dma_load_relabel    <= 1'b0;
            rd_relabel          <= 1'b0;
            dma_load_end        <= 1'b0;
            dma_load_rd_err     <= 1'b0;
            dma_err_desc_inc    <= 1'b0;
        end else begin
            dma_desc_done    <= 1'b0;
            dma_load_start   <= 1'b0;
            dma_load_end     <= 1'b0;
            dma_err_desc_inc <= 1'b0;
            rd_list_last     <= 1'b0;
            if (rd_ar_load_desc) begin
                rd_desc_ar_pending <= 1'b0;
            end

            case (rd_state)
                RD_IDLE: begin
                    if (frm_desc_start) begin
                        rd_state           <= RD_DESC;
                        rd_desc_ar_pending <= 1'b1;
                        rd_desc_beat       <= {HEM_SENSOR_W{1'b0}};
                        rd_desc_err        <= 1'b0;
                        rd_sensor          <= {HEM_SENSOR_W{1'b0}};
                        rd_relabel         <= 1'b0;
                    end
                end

                RD_DESC: begin
                    if (rd_beat) begin
                        rd_desc_beat <= rd_desc_beat + 1'b1;
                        rd_desc_err  <= rd_desc_err || rd_beat_err;
                        if ({1'b0, rd_desc_beat} + 4'd1 == {1'b0, reg_sensor_count}) begin
                            rd_state      <= RD_WAIT;
                            dma_desc_done <= 1'b1;
                        end
                    end
                end

                RD_WAIT: begin
                    if (sto_load_ready) begin
                        dma_load_start      <= 1'b1;
                        dma_load_sensor     <= rd_sensor;
                        dma_load_count      <= rd_sel_count;
                        dma_load_label_addr <= {rd_cur_label_addr, 4'd0};
                        dma_load_relabel    <= rd_relabel;
                        dma_load_rd_err     <= 1'b0;
                        rd_list_left        <= rd_sel_count;
                        rd_list_err         <= 1'b0;
                        if (rd_desc_err) begin
                            dma_load_fail <= FAIL_READ;
                        end else if (rd_sel_bad) begin
                            // A failed descriptor is counted at its first load only
                            dma_load_fail    <= FAIL_DESCRIPTOR;
                            dma_err_desc_inc <= !rd_relabel;
                        end else begin
                            dma_load_fail <= FAIL_NONE;
                        end
                        rd_state <= rd_sel_reads ? RD_LIST : RD_SKIP;
                    end
                end

                RD_SKIP: begin
                    dma_load_end <= 1'b1;
                    rd_state     <= RD_END;
                end

                RD_LIST: begin
                    if (rd_beat) begin
                        rd_list_left <= rd_list_left - 1'b1;
                        rd_list_err  <= rd_list_err || rd_beat_err;
                        rd_list_last <= (rd_list_left == {{(HEM_COUNT_W - 1) {1'b0}}, 1'b1});
                    end
                    if (rd_list_last) begin
                        dma_load_end    <= 1'b1;
                        dma_load_rd_err <= rd_list_err;
                        rd_state        <= RD_END;
                    end
                end

                RD_END: begin
                    if (!rd_relabel) begin
                        rd_sensor <= rd_sensor + 1'b1;
                    end
                    rd_state <= (rd_relabel || rd_last_sensor) ? RD_VOTE : RD_WAIT;
                end

                RD_VOTE: begin
                    if (rd_vote_seen) begin
                        if (rd_vote_left == {HEM_SENSORS{1'b0}}) begin
                            rd_state <= RD_IDLE;
                        end else begin
                            rd_sensor  <= rd_vote_sensor;
                            rd_relabel <= 1'b1;
                            rd_state   <= RD_WAIT;
                        end
                    end
                end

                default: begin
                    rd_state <= RD_IDLE;
                end
            endcase
        end
    end

    // Pass records until the first error beat
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dma_rec_valid <= 1'b0;
        end else begin
            dma_rec_valid <= (rd_state == RD_LIST) && rd_beat && !rd_list_err && !rd_beat_err;
        end
    end

    always @(posedge clk) begin
        if (rd_beat) begin
            dma_rec_data <= m_axi_rdata;
        end
    end

    // Hold rready high out of reset
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_rready <= 1'b0;
        end else begin
            rd_rready <= 1'b1;
        end
    end

    assign m_axi_rready = rd_rready;

endmodule
