// Ground read-outs, status and record

module hem_ground_out (
    clk,
    rst_n,
    frm_commit,
    frm_setup_start,
    cfg_sensor_count,
    cfg_rec_en,
    cfg_rec_addr,
    cfg_lab_total,
    pln_write,
    pln_sensor,
    pln_valid,
    pln_held,
    pln_nominal,
    pln_n1,
    pln_n2,
    pln_words,
    busy_set,
    fused_done,
    fused_gated,
    road_words,
    height_err,
    fused_flags,
    lab_done,
    dma_wr_idle,
    gnd_rec_valid,
    gnd_rec_addr,
    gnd_rec_beats,
    gnd_rec_data,
    dma_gnd_rec_ready,
    dma_gnd_bresp,
    dma_gnd_bresp_err,
    gnd_status,
    gnd_cnt_inc,
    gnd_readout,
    gnd_road
);

    `include "hem_params.vh"
    `include "hem_ground.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer FLAGS_FUSED_W = GND_FLAGS_W - GND_FLAGS_PASS_W;
    localparam integer LABS_W = 4;
    localparam integer RO_HEIGHT_LSB = 0;
    localparam integer RO_SLOPE_X_LSB = 32;
    localparam integer RO_SLOPE_Y_LSB = 64;
    localparam integer RO_STAT_LSB = 96;
    localparam integer RO_FLAGS_LSB = 128;
    localparam integer RO_VAR_LSB = RO_FLAGS_LSB + GND_FLAGS_PASS_W;
    localparam integer RO_PLANE_W = RO_VAR_LSB + 32;

    input wire clk;
    input wire rst_n;
    input wire frm_commit;
    input wire frm_setup_start;
    input wire [HEM_SENSOR_W-1:0] cfg_sensor_count;
    input wire cfg_rec_en;
    input wire [HEM_AXI_ADDR_W-1:0] cfg_rec_addr;
    input wire [LABS_W-1:0] cfg_lab_total;
    input wire pln_write;
    input wire [HEM_SENSOR_W-1:0] pln_sensor;
    input wire pln_valid;
    input wire [GND_HELD_W-1:0] pln_held;
    input wire pln_nominal;
    input wire [GND_N_W-1:0] pln_n1;
    input wire [GND_N_W-1:0] pln_n2;
    // eh of the job words goes to the height averages, not to a read-out
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [GND_JOB_WORDS_W-1:0] pln_words;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire busy_set;
    input wire fused_done;
    input wire fused_gated;
    input wire [GND_ROAD_OUT_W-1:0] road_words;
    input wire [S*32-1:0] height_err;
    input wire [S*FLAGS_FUSED_W-1:0] fused_flags;
    input wire lab_done;
    input wire dma_wr_idle;
    output wire gnd_rec_valid;
    output wire [HEM_AXI_ADDR_W-1:0] gnd_rec_addr;
    output wire [GND_REC_BEATS_W-1:0] gnd_rec_beats;
    output wire [GND_REC_W-1:0] gnd_rec_data;
    input wire dma_gnd_rec_ready;
    input wire dma_gnd_bresp;
    input wire dma_gnd_bresp_err;
    output wire [GND_STATUS_W-1:0] gnd_status;
    output wire [GND_CNT_W-1:0] gnd_cnt_inc;
    output wire [S*GND_READOUT_W-1:0] gnd_readout;
    output wire [GND_ROAD_OUT_W-1:0] gnd_road;

    // Plane read-outs, G_HEIGHT to G_VAR with G_FLAGS bits 4:0
    reg [RO_PLANE_W-1:0] ro_plane [0:S-1];
    wire [31:0] ro_height [0:S-1];
    wire [31:0] ro_slope_x [0:S-1];
    wire [31:0] ro_slope_y [0:S-1];
    wire [31:0] ro_stat [0:S-1];
    wire [GND_FLAGS_PASS_W-1:0] ro_flags [0:S-1];
    wire [31:0] ro_var [0:S-1];

    // Status and record
    reg st_busy;
    reg st_wr_err;
    reg [LABS_W-1:0] rec_labs;
    reg rec_wait;
    reg rec_valid;
    reg [GND_REC_W-1:0] rec_data;
    wire [GND_REC_W-1:0] rec_build;
    wire [31:0] rec_road_word [0:GND_ROAD_JOB_WORDS-1];

    integer s;
    genvar gs;

    // Plane read-outs, written at the end of the sensor's passes
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (s = 0; s < S; s = s + 1) begin
                ro_plane[s] <= {RO_PLANE_W{1'b0}};
            end
        end else if (frm_commit) begin
            for (s = 0; s < S; s = s + 1) begin
                ro_plane[s] <= {RO_PLANE_W{1'b0}};
            end
        end else if (pln_write) begin
            for (s = 0; s < S; s = s + 1) begin
                if (pln_sensor == s[HEM_SENSOR_W-1:0]) begin
                    ro_plane[s] <= {
                        pln_valid ? pln_words[GND_JOB_VAR_LSB+:32] : 32'd0,
                        pln_nominal,
                        pln_held[GND_HELD_B],
                        pln_held[GND_HELD_A],
                        pln_valid,
                        1'b1,
                        3'b000,
                        pln_n1,
                        3'b000,
                        pln_n2,
                        pln_valid ? pln_words[GND_JOB_SLOPE_Y_LSB+:32] : 32'd0,
                        pln_valid ? pln_words[GND_JOB_SLOPE_X_LSB+:32] : 32'd0,
                        pln_valid ? pln_words[GND_JOB_HEIGHT_LSB+:32] : 32'd0
                    };
                end
            end
        end
    end

    generate
        for (gs = 0; gs < S; gs = gs + 1) begin : g_plane
            assign ro_height[gs]  = ro_plane[gs][RO_HEIGHT_LSB+:32];
            assign ro_slope_x[gs] = ro_plane[gs][RO_SLOPE_X_LSB+:32];
            assign ro_slope_y[gs] = ro_plane[gs][RO_SLOPE_Y_LSB+:32];
            assign ro_stat[gs]    = ro_plane[gs][RO_STAT_LSB+:32];
            assign ro_flags[gs]   = ro_plane[gs][RO_FLAGS_LSB+:GND_FLAGS_PASS_W];
            assign ro_var[gs]     = ro_plane[gs][RO_VAR_LSB+:32];
        end
    endgenerate

    // Status: busy from the first pass of the frame to the end of its fused job
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            st_busy   <= 1'b0;
            st_wr_err <= 1'b0;
        end else begin
            if (busy_set) begin
                st_busy <= 1'b1;
            end else if (fused_done) begin
                st_busy <= 1'b0;
            end
            if (frm_commit) begin
                st_wr_err <= 1'b0;
            end else if (dma_gnd_bresp && dma_gnd_bresp_err) begin
                st_wr_err <= 1'b1;
            end
        end
    end

    // Record beats, copied at the end of the fused job
    generate
        for (gs = 0; gs < GND_ROAD_JOB_WORDS; gs = gs + 1) begin : g_rec_road
            assign rec_road_word[gs] = road_words[gs*32+:32];
        end
    endgenerate

    assign rec_build[0+:GND_REC_BEAT_W] = {
        rec_road_word[GND_ROAD_STAT],
        rec_road_word[GND_ROAD_SLOPE_Y],
        rec_road_word[GND_ROAD_SLOPE_X],
        rec_road_word[GND_ROAD_HEIGHT]
    };
    assign rec_build[GND_REC_BEAT_W+:GND_REC_BEAT_W] = {
        rec_road_word[GND_ROAD_VAR_Y],
        rec_road_word[GND_ROAD_COV_XY],
        rec_road_word[GND_ROAD_VAR_X],
        rec_road_word[GND_ROAD_VAR_H]
    };

    generate
        for (gs = 0; gs < S; gs = gs + 1) begin : g_rec_sensor
            wire in_frame;
            wire plane_valid;
            assign in_frame = (gs < cfg_sensor_count);
            assign plane_valid = ro_flags[gs][GND_FLAG_VALID];
            assign rec_build[(GND_REC_ROAD_BEATS+gs)*GND_REC_BEAT_W+:GND_REC_BEAT_W] = !in_frame ? {GND_REC_BEAT_W{1'b0}} : {
                height_err[gs*32+:16],
                3'b000,
                plane_valid ? ro_stat[gs][GND_STAT_N2_LSB+:GND_REC_COUNT_W] : {GND_REC_COUNT_W{1'b0}},
                ro_slope_y[gs],
                ro_slope_x[gs],
                fused_flags[gs*FLAGS_FUSED_W+:FLAGS_FUSED_W],
                ro_flags[gs],
                ro_height[gs][GND_HEIGHT_W-1:0]
            };
        end
    endgenerate

    // Offer the record once the label writes of every sensor and relabel pass are complete
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rec_labs  <= {LABS_W{1'b0}};
            rec_wait  <= 1'b0;
            rec_valid <= 1'b0;
        end else begin
            if (frm_setup_start) begin
                rec_labs <= {LABS_W{1'b0}};
            end else if (lab_done) begin
                rec_labs <= rec_labs + 1'b1;
            end
            if (fused_done && cfg_rec_en) begin
                rec_wait <= 1'b1;
            end else if (rec_wait && !rec_valid && (rec_labs == cfg_lab_total) && dma_wr_idle) begin
                rec_wait  <= 1'b0;
                rec_valid <= 1'b1;
            end
            if (rec_valid && dma_gnd_rec_ready) begin
                rec_valid <= 1'b0;
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rec_data <= {GND_REC_W{1'b0}};
        end else if (fused_done) begin
            rec_data <= rec_build;
        end
    end

    // DMA
    assign gnd_rec_valid = rec_valid;
    assign gnd_rec_addr  = cfg_rec_addr;
    assign gnd_rec_beats = {1'b0, cfg_sensor_count} + GND_REC_ROAD_BEATS[GND_REC_BEATS_W-1:0];
    assign gnd_rec_data  = rec_data;

    // Register file
    assign gnd_status[GND_STATUS_BUSY]   = st_busy;
    assign gnd_status[GND_STATUS_WR_ERR] = st_wr_err;
    assign gnd_status[GND_STATUS_GATED]  = fused_gated;
    assign gnd_cnt_inc[GND_CNT_FRAMES]   = fused_done;
    assign gnd_cnt_inc[GND_CNT_GATED]    = fused_done && fused_gated;
    assign gnd_cnt_inc[GND_CNT_WR_ERR]   = dma_gnd_bresp && dma_gnd_bresp_err;
    assign gnd_road                      = road_words;

    generate
        for (gs = 0; gs < S; gs = gs + 1) begin : g_readout
            assign gnd_readout[gs*GND_READOUT_W+:GND_READOUT_W] = {
                height_err[gs*32+:32],
                ro_var[gs],
                {(32 - GND_FLAGS_W) {1'b0}},
                fused_flags[gs*FLAGS_FUSED_W+:FLAGS_FUSED_W],
                ro_flags[gs],
                ro_stat[gs],
                ro_slope_y[gs],
                ro_slope_x[gs],
                ro_height[gs]
            };
        end
    endgenerate

endmodule
