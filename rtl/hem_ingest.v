// Record ingest

module hem_ingest (
    clk,
    rst_n,
    frm_commit,
    reg_range_min,
    reg_range_max,
    reg_snr_min,
    reg_elev_max,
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
    ing_det_valid,
    ing_det_end,
    ing_det_sensor,
    ing_det_index,
    ing_det_az,
    ing_det_el,
    ing_det_doppler,
    ing_det_weight,
    ing_det_accepted,
    ing_det_range,
    ing_cmp_valid,
    ing_cmp_addr,
    ing_cmp_data,
    ing_meta_sensor,
    ing_meta_count,
    ing_meta_accepted,
    ing_meta_fail,
    ing_meta_label_addr,
    ing_meta_az_span,
    ing_meta_el_span,
    ing_drop_invalid,
    ing_drop_range,
    ing_drop_snr,
    ing_drop_elev
);

    `include "hem_params.vh"
    `include "hem_formats.vh"

    localparam integer BINS = HEM_SPAN_BINS;
    localparam integer BIN_W = HEM_SPAN_W;
    localparam integer HIST_W = HEM_COUNT_W;
    localparam integer TRIM_W = HEM_COUNT_W - 5;
    localparam integer GRIDS = 2;
    localparam integer HALF_W = BIN_W + 1;

    // Span search states
    localparam [1:0] ING_IDLE = 2'd0;
    localparam [1:0] ING_FLUSH = 2'd1;
    localparam [1:0] ING_SCAN = 2'd2;
    localparam [1:0] ING_SPAN = 2'd3;

    // Port widths
    localparam integer FIELD_W = REC_RANGE_MSB - REC_RANGE_LSB + 1;
    localparam integer DROP_W = 16;
    localparam integer FAIL_W = 2;

    input wire clk;
    input wire rst_n;
    input wire frm_commit;

    // Gates
    input wire [FIELD_W-1:0] reg_range_min;
    input wire [FIELD_W-1:0] reg_range_max;
    input wire [FIELD_W-1:0] reg_snr_min;
    input wire [FIELD_W-1:0] reg_elev_max;

    // Lists from the DMA
    input wire dma_load_start;
    input wire [HEM_SENSOR_W-1:0] dma_load_sensor;
    input wire [HEM_COUNT_W-1:0] dma_load_count;
    input wire [FAIL_W-1:0] dma_load_fail;
    input wire [HEM_AXI_ADDR_W-1:0] dma_load_label_addr;
    input wire dma_load_relabel;
    input wire dma_rec_valid;
    input wire [HEM_AXI_DATA_W-1:0] dma_rec_data;
    input wire dma_load_end;
    input wire dma_load_rd_err;

    // Detections
    output reg ing_det_valid;
    output reg ing_det_end;
    output reg [HEM_SENSOR_W-1:0] ing_det_sensor;
    output reg [HEM_INDEX_W-1:0] ing_det_index;
    output reg [HEM_ANGLE_W-1:0] ing_det_az;
    output reg [HEM_ANGLE_W-1:0] ing_det_el;
    output reg [HEM_DOPPLER_W-1:0] ing_det_doppler;
    output reg [HEM_WEIGHT_W-1:0] ing_det_weight;
    output reg ing_det_accepted;
    output reg [FIELD_W-1:0] ing_det_range;

    // Compaction index and list results
    output reg ing_cmp_valid;
    output reg [HEM_CMP_ADDR_W-1:0] ing_cmp_addr;
    output reg [HEM_CMP_W-1:0] ing_cmp_data;
    output reg [HEM_SENSOR_W-1:0] ing_meta_sensor;
    output reg [HEM_COUNT_W-1:0] ing_meta_count;
    output reg [HEM_COUNT_W-1:0] ing_meta_accepted;
    output reg [FAIL_W-1:0] ing_meta_fail;
    output reg [HEM_AXI_ADDR_W-1:0] ing_meta_label_addr;
    output reg [HEM_SPAN_W-1:0] ing_meta_az_span;
    output reg [HEM_SPAN_W-1:0] ing_meta_el_span;

    // Drop counts
    output reg [DROP_W-1:0] ing_drop_invalid;
    output reg [DROP_W-1:0] ing_drop_range;
    output reg [DROP_W-1:0] ing_drop_snr;
    output reg [DROP_W-1:0] ing_drop_elev;

    // Unpacked record
    reg                         ing_valid_s1;
    reg                         ing_end_s1;
    reg     [  HEM_INDEX_W-1:0] ing_index_s1;
    reg     [             15:0] ing_range_s1;
    reg     [  HEM_ANGLE_W-1:0] ing_az_s1;
    reg     [  HEM_ANGLE_W-1:0] ing_el_s1;
    reg     [HEM_DOPPLER_W-1:0] ing_doppler_s1;
    reg     [             15:0] ing_snr_s1;
    reg                         ing_invalid_s1;
    reg     [  HEM_INDEX_W-1:0] ing_rec_count;

    // Gated record
    reg                         ing_valid_s2;
    reg                         ing_end_s2;
    reg     [  HEM_INDEX_W-1:0] ing_index_s2;
    reg     [  HEM_ANGLE_W-1:0] ing_az_s2;
    reg     [  HEM_ANGLE_W-1:0] ing_el_s2;
    reg     [HEM_DOPPLER_W-1:0] ing_doppler_s2;
    reg     [             15:0] ing_range_s2;
    reg                         ing_gate_invalid_s2;
    reg                         ing_gate_range_s2;
    reg                         ing_gate_snr_s2;
    reg                         ing_gate_elev_s2;
    reg     [              7:0] ing_snr_step_s2;

    wire                        ing_gate_elev_s1;
    wire    [              7:0] ing_snr_step_s1;
    wire                        ing_accept_s2;
    wire    [              7:0] ing_weight_s2;

    // List state
    reg     [              1:0] ing_state;
    reg     [  HEM_COUNT_W-1:0] ing_ordinal;
    reg     [  HEM_INDEX_W-1:0] ing_even_index;
    reg     [              1:0] ing_fail;
    reg                         ing_rd_err;
    reg     [       HIST_W-1:0] ing_az_hist         [0:GRIDS*BINS-1];
    reg     [       HIST_W-1:0] ing_el_hist         [0:GRIDS*BINS-1];
    reg     [        BIN_W-1:0] ing_az_half_bin_s2;
    reg     [        BIN_W-1:0] ing_el_half_bin_s2;
    wire    [        BIN_W-1:0] ing_az_bin_s2;
    wire    [        BIN_W-1:0] ing_el_bin_s2;
    wire    [       HALF_W-1:0] ing_az_half_s1;
    wire    [       HALF_W-1:0] ing_el_half_s1;

    // Span search
    reg     [        BIN_W-1:0] ing_scan_step;
    reg                         ing_scan_valid;
    reg     [        BIN_W-1:0] ing_scan_bin;
    reg     [       HIST_W-1:0] ing_az_low_count    [0:GRIDS-1];
    reg     [       HIST_W-1:0] ing_az_high_count   [0:GRIDS-1];
    reg     [       HIST_W-1:0] ing_el_low_count    [0:GRIDS-1];
    reg     [       HIST_W-1:0] ing_el_high_count   [0:GRIDS-1];
    reg     [       HIST_W-1:0] ing_az_low_sum      [0:GRIDS-1];
    reg     [       HIST_W-1:0] ing_az_high_sum     [0:GRIDS-1];
    reg     [       HIST_W-1:0] ing_el_low_sum      [0:GRIDS-1];
    reg     [       HIST_W-1:0] ing_el_high_sum     [0:GRIDS-1];
    reg     [        GRIDS-1:0] ing_az_low_found;
    reg     [        GRIDS-1:0] ing_az_high_found;
    reg     [        GRIDS-1:0] ing_el_low_found;
    reg     [        GRIDS-1:0] ing_el_high_found;
    reg     [        BIN_W-1:0] ing_az_lo           [0:GRIDS-1];
    reg     [        BIN_W-1:0] ing_az_hi           [0:GRIDS-1];
    reg     [        BIN_W-1:0] ing_el_lo           [0:GRIDS-1];
    reg     [        BIN_W-1:0] ing_el_hi           [0:GRIDS-1];
    wire    [       HIST_W-1:0] ing_trim;
    wire    [       HIST_W-1:0] ing_az_low_next     [0:GRIDS-1];
    wire    [       HIST_W-1:0] ing_az_high_next    [0:GRIDS-1];
    wire    [       HIST_W-1:0] ing_el_low_next     [0:GRIDS-1];
    wire    [       HIST_W-1:0] ing_el_high_next    [0:GRIDS-1];
    wire    [        BIN_W-1:0] ing_az_span_grid    [0:GRIDS-1];
    wire    [        BIN_W-1:0] ing_el_span_grid    [0:GRIDS-1];
    wire                        ing_empty;

    integer                     bin;
    genvar                      grid;

    // Saturating drop count
    function automatic [15:0] bump;
        input [15:0] count;
        begin
            bump = (count == 16'hFFFF) ? count : count + 16'd1;
        end
    endfunction

    // Span from the trimmed bounds
    function automatic [BIN_W-1:0] span_of;
        input [BIN_W-1:0] lo;
        input [BIN_W-1:0] hi;
        input empty;
        begin
            span_of = (empty || hi < lo) ? {BIN_W{1'b0}} : hi - lo;
        end
    endfunction

    // Unpack one record per cycle
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ing_valid_s1  <= 1'b0;
            ing_end_s1    <= 1'b0;
            ing_rec_count <= {HEM_INDEX_W{1'b0}};
        end else begin
            ing_valid_s1 <= dma_rec_valid;
            ing_end_s1   <= dma_load_end;
            if (dma_load_start) begin
                ing_rec_count <= {HEM_INDEX_W{1'b0}};
            end else if (dma_rec_valid) begin
                ing_rec_count <= ing_rec_count + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        ing_index_s1   <= ing_rec_count;
        ing_range_s1   <= dma_rec_data[REC_RANGE_MSB:REC_RANGE_LSB];
        ing_az_s1      <= dma_rec_data[REC_AZ_MSB:REC_AZ_LSB];
        ing_el_s1      <= dma_rec_data[REC_EL_MSB:REC_EL_LSB];
        ing_doppler_s1 <= dma_rec_data[REC_DOPPLER_MSB:REC_DOPPLER_LSB];
        ing_snr_s1     <= dma_rec_data[REC_SNR_MSB:REC_SNR_LSB];
        ing_invalid_s1 <= dma_rec_data[REC_FLAG_INVALID];
    end

    // Judge the gates, a negative elevation failing when its sum with ELEV_MAX does not carry
    assign ing_gate_elev_s1 = ing_el_s1[15] ? (({1'b0, ing_el_s1} + {1'b0, reg_elev_max}) < 17'h10000) :
                              (ing_el_s1 > reg_elev_max);
    assign ing_snr_step_s1  = ing_snr_s1[15:8] - reg_snr_min[15:8] - {7'd0, ing_snr_s1[7:0] < reg_snr_min[7:0]};

    // Round each angle up by half a bin for grid 1, bits 15:9 of a + 0x200
    assign ing_az_half_s1   = ing_az_s1[15:9] + 1'b1;
    assign ing_el_half_s1   = ing_el_s1[15:9] + 1'b1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ing_valid_s2 <= 1'b0;
            ing_end_s2   <= 1'b0;
        end else begin
            ing_valid_s2 <= ing_valid_s1;
            ing_end_s2   <= ing_end_s1;
        end
    end

    always @(posedge clk) begin
        ing_index_s2        <= ing_index_s1;
        ing_az_s2           <= ing_az_s1;
        ing_el_s2           <= ing_el_s1;
        ing_doppler_s2      <= ing_doppler_s1;
        ing_range_s2        <= ing_range_s1;
        ing_gate_invalid_s2 <= ing_invalid_s1;
        ing_gate_range_s2   <= (ing_range_s1 < reg_range_min) || (ing_range_s1 > reg_range_max);
        ing_gate_snr_s2     <= (ing_snr_s1 < reg_snr_min);
        ing_gate_elev_s2    <= ing_gate_elev_s1;
        ing_snr_step_s2     <= ing_snr_step_s1;
        ing_az_half_bin_s2  <= {~ing_az_half_s1[BIN_W], ing_az_half_s1[BIN_W-1:1]};
        ing_el_half_bin_s2  <= {~ing_el_half_s1[BIN_W], ing_el_half_s1[BIN_W-1:1]};
    end

    // Accept and weigh
    assign ing_accept_s2 = !(ing_gate_invalid_s2 || ing_gate_range_s2 || ing_gate_snr_s2 || ing_gate_elev_s2);
    assign ing_weight_s2 = (ing_snr_step_s2 == 8'hFF) ? 8'hFF : ing_snr_step_s2 + 8'd1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ing_det_valid <= 1'b0;
        end else begin
            ing_det_valid <= ing_valid_s2;
        end
    end

    always @(posedge clk) begin
        ing_det_index    <= ing_index_s2;
        ing_det_az       <= ing_az_s2;
        ing_det_el       <= ing_el_s2;
        ing_det_doppler  <= ing_doppler_s2;
        ing_det_accepted <= ing_accept_s2;
        ing_det_range    <= ing_range_s2;
        ing_det_weight   <= ing_accept_s2 ? ing_weight_s2 : 8'd0;
    end

    // Count drops by the first failing gate, none in a relabel load
    // The relabel flag holds until the next load start, so it still covers the last records here.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ing_drop_invalid <= 16'd0;
            ing_drop_range   <= 16'd0;
            ing_drop_snr     <= 16'd0;
            ing_drop_elev    <= 16'd0;
        end else if (frm_commit) begin
            ing_drop_invalid <= 16'd0;
            ing_drop_range   <= 16'd0;
            ing_drop_snr     <= 16'd0;
            ing_drop_elev    <= 16'd0;
        end else if (ing_valid_s2 && !dma_load_relabel) begin
            if (ing_gate_invalid_s2) begin
                ing_drop_invalid <= bump(ing_drop_invalid);
            end else if (ing_gate_range_s2) begin
                ing_drop_range <= bump(ing_drop_range);
            end else if (ing_gate_snr_s2) begin
                ing_drop_snr <= bump(ing_drop_snr);
            end else if (ing_gate_elev_s2) begin
                ing_drop_elev <= bump(ing_drop_elev);
            end
        end
    end

    // Number accepted records and pack two ordinals per compaction word
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ing_ordinal    <= {HEM_COUNT_W{1'b0}};
            ing_even_index <= {HEM_INDEX_W{1'b0}};
            ing_cmp_valid  <= 1'b0;
            ing_cmp_addr   <= {HEM_CMP_ADDR_W{1'b0}};
            ing_cmp_data   <= {HEM_CMP_W{1'b0}};
        end else begin
            ing_cmp_valid <= 1'b0;
            if (dma_load_start) begin
                ing_ordinal <= {HEM_COUNT_W{1'b0}};
            end else if (ing_valid_s2 && ing_accept_s2) begin
                ing_ordinal <= ing_ordinal + 1'b1;
                if (!ing_ordinal[0]) begin
                    ing_even_index <= ing_index_s2;
                end else begin
                    ing_cmp_valid <= 1'b1;
                    ing_cmp_addr <= ing_ordinal[HEM_CMP_ADDR_W:1];
                    ing_cmp_data <= {
                        {(HEM_CMP_W - 2 * HEM_INDEX_W) {1'b0}}, ing_index_s2, ing_even_index
                    };
                end
            end else if (ing_state == ING_FLUSH && ing_ordinal[0]) begin
                ing_cmp_valid <= 1'b1;
                ing_cmp_addr  <= ing_ordinal[HEM_CMP_ADDR_W:1];
                ing_cmp_data  <= {{(HEM_CMP_W - HEM_INDEX_W) {1'b0}}, ing_even_index};
            end
        end
    end

    // Histograms of accepted angles on both grids, grid 0 in the low half
    assign ing_az_bin_s2 = {~ing_az_s2[15], ing_az_s2[14:10]};
    assign ing_el_bin_s2 = {~ing_el_s2[15], ing_el_s2[14:10]};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (bin = 0; bin < GRIDS * BINS; bin = bin + 1) begin
                ing_az_hist[bin] <= {HIST_W{1'b0}};
                ing_el_hist[bin] <= {HIST_W{1'b0}};
            end
        end else if (dma_load_start) begin
            for (bin = 0; bin < GRIDS * BINS; bin = bin + 1) begin
                ing_az_hist[bin] <= {HIST_W{1'b0}};
                ing_el_hist[bin] <= {HIST_W{1'b0}};
            end
        end else if (ing_valid_s2 && ing_accept_s2) begin
            ing_az_hist[{1'b0, ing_az_bin_s2}] <= ing_az_hist[{1'b0, ing_az_bin_s2}] + 1'b1;
            ing_el_hist[{1'b0, ing_el_bin_s2}] <= ing_el_hist[{1'b0, ing_el_bin_s2}] + 1'b1;
            ing_az_hist[{1'b1, ing_az_half_bin_s2}] <= ing_az_hist[{1'b1, ing_az_half_bin_s2}] + 1'b1;
            ing_el_hist[{1'b1, ing_el_half_bin_s2}] <= ing_el_hist[{1'b1, ing_el_half_bin_s2}] + 1'b1;
        end
    end

    // Latch the list constants
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ing_det_sensor      <= {HEM_SENSOR_W{1'b0}};
            ing_meta_sensor     <= {HEM_SENSOR_W{1'b0}};
            ing_meta_count      <= {HEM_COUNT_W{1'b0}};
            ing_meta_label_addr <= {HEM_AXI_ADDR_W{1'b0}};
            ing_fail            <= FAIL_NONE;
            ing_rd_err          <= 1'b0;
        end else begin
            if (dma_load_start) begin
                ing_det_sensor      <= dma_load_sensor;
                ing_meta_sensor     <= dma_load_sensor;
                ing_meta_count      <= dma_load_count;
                ing_meta_label_addr <= dma_load_label_addr;
                ing_fail            <= dma_load_fail;
                ing_rd_err          <= 1'b0;
            end else if (dma_load_end && dma_load_rd_err) begin
                ing_rd_err <= 1'b1;
            end
        end
    end

    // Search the trimmed spans after the list, from both ends at once
    assign ing_trim  = {{(HIST_W - TRIM_W) {1'b0}}, ing_ordinal[HEM_COUNT_W-1:5]};
    assign ing_empty = ing_ordinal == {HEM_COUNT_W{1'b0}};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ing_state      <= ING_IDLE;
            ing_scan_step  <= {BIN_W{1'b0}};
            ing_scan_valid <= 1'b0;
            ing_det_end    <= 1'b0;
        end else begin
            ing_det_end    <= 1'b0;
            ing_scan_valid <= 1'b0;
            case (ing_state)
                ING_IDLE: begin
                    if (ing_end_s2) begin
                        ing_state <= ING_FLUSH;
                    end
                end
                ING_FLUSH: begin
                    ing_state     <= ING_SCAN;
                    ing_scan_step <= {BIN_W{1'b0}};
                end
                ING_SCAN: begin
                    ing_scan_valid <= 1'b1;
                    ing_scan_step  <= ing_scan_step + 1'b1;
                    if (ing_scan_step == {BIN_W{1'b1}}) begin
                        ing_state <= ING_SPAN;
                    end
                end
                default: begin
                    if (!ing_scan_valid) begin
                        ing_state   <= ING_IDLE;
                        ing_det_end <= 1'b1;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        ing_scan_bin <= ing_scan_step;
    end

    generate
        for (grid = 0; grid < GRIDS; grid = grid + 1) begin : g_grid
            localparam [0:0] GRID_INDEX = grid;

            // Read both ends of the grid's histograms
            always @(posedge clk) begin
                ing_az_low_count[grid]  <= ing_az_hist[{GRID_INDEX, ing_scan_step}];
                ing_az_high_count[grid] <= ing_az_hist[{GRID_INDEX, ~ing_scan_step}];
                ing_el_low_count[grid]  <= ing_el_hist[{GRID_INDEX, ing_scan_step}];
                ing_el_high_count[grid] <= ing_el_hist[{GRID_INDEX, ~ing_scan_step}];
            end

            assign ing_az_low_next[grid]  = ing_az_low_sum[grid] + ing_az_low_count[grid];
            assign ing_az_high_next[grid] = ing_az_high_sum[grid] + ing_az_high_count[grid];
            assign ing_el_low_next[grid]  = ing_el_low_sum[grid] + ing_el_low_count[grid];
            assign ing_el_high_next[grid] = ing_el_high_sum[grid] + ing_el_high_count[grid];

            // Find the first bin past the trim from each end
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    ing_az_low_sum[grid]    <= {HIST_W{1'b0}};
                    ing_az_high_sum[grid]   <= {HIST_W{1'b0}};
                    ing_el_low_sum[grid]    <= {HIST_W{1'b0}};
                    ing_el_high_sum[grid]   <= {HIST_W{1'b0}};
                    ing_az_low_found[grid]  <= 1'b0;
                    ing_az_high_found[grid] <= 1'b0;
                    ing_el_low_found[grid]  <= 1'b0;
                    ing_el_high_found[grid] <= 1'b0;
                    ing_az_lo[grid]         <= {BIN_W{1'b0}};
                    ing_az_hi[grid]         <= {BIN_W{1'b0}};
                    ing_el_lo[grid]         <= {BIN_W{1'b0}};
                    ing_el_hi[grid]         <= {BIN_W{1'b0}};
                end else if (ing_state == ING_FLUSH) begin
                    ing_az_low_sum[grid]    <= {HIST_W{1'b0}};
                    ing_az_high_sum[grid]   <= {HIST_W{1'b0}};
                    ing_el_low_sum[grid]    <= {HIST_W{1'b0}};
                    ing_el_high_sum[grid]   <= {HIST_W{1'b0}};
                    ing_az_low_found[grid]  <= 1'b0;
                    ing_az_high_found[grid] <= 1'b0;
                    ing_el_low_found[grid]  <= 1'b0;
                    ing_el_high_found[grid] <= 1'b0;
                end else if (ing_scan_valid) begin
                    ing_az_low_sum[grid]  <= ing_az_low_next[grid];
                    ing_az_high_sum[grid] <= ing_az_high_next[grid];
                    ing_el_low_sum[grid]  <= ing_el_low_next[grid];
                    ing_el_high_sum[grid] <= ing_el_high_next[grid];
                    if (!ing_az_low_found[grid] && ing_az_low_next[grid] > ing_trim) begin
                        ing_az_low_found[grid] <= 1'b1;
                        ing_az_lo[grid]        <= ing_scan_bin;
                    end
                    if (!ing_az_high_found[grid] && ing_az_high_next[grid] > ing_trim) begin
                        ing_az_high_found[grid] <= 1'b1;
                        ing_az_hi[grid]         <= ~ing_scan_bin;
                    end
                    if (!ing_el_low_found[grid] && ing_el_low_next[grid] > ing_trim) begin
                        ing_el_low_found[grid] <= 1'b1;
                        ing_el_lo[grid]        <= ing_scan_bin;
                    end
                    if (!ing_el_high_found[grid] && ing_el_high_next[grid] > ing_trim) begin
                        ing_el_high_found[grid] <= 1'b1;
                        ing_el_hi[grid]         <= ~ing_scan_bin;
                    end
                end
            end

            assign ing_az_span_grid[grid] = span_of(ing_az_lo[grid], ing_az_hi[grid], ing_empty);
            assign ing_el_span_grid[grid] = span_of(ing_el_lo[grid], ing_el_hi[grid], ing_empty);
        end
    endgenerate

    // Publish the list results with the end marker, each span the smaller of its grids
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ing_meta_accepted <= {HEM_COUNT_W{1'b0}};
            ing_meta_fail     <= FAIL_NONE;
            ing_meta_az_span  <= {BIN_W{1'b0}};
            ing_meta_el_span  <= {BIN_W{1'b0}};
        end else if (ing_state == ING_SPAN && !ing_scan_valid) begin
            ing_meta_accepted <= ing_ordinal;
            ing_meta_fail <= (ing_fail != FAIL_NONE) ? ing_fail : (ing_rd_err ? FAIL_READ : FAIL_NONE);
            ing_meta_az_span <= (ing_az_span_grid[1] < ing_az_span_grid[0]) ? ing_az_span_grid[1]
                                                                             : ing_az_span_grid[0];
            ing_meta_el_span <= (ing_el_span_grid[1] < ing_el_span_grid[0]) ? ing_el_span_grid[1]
                                                                             : ing_el_span_grid[0];
        end
    end

endmodule
