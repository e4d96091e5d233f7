// Detection labeler

module hem_labeler (
    clk,
    rst_n,
    reg_inlier_thr,
    reg_move_thr,
    reg_unfold_en,
    reg_vunamb,
    frm_wrap_recip,
    gnd_lab_start,
    gnd_lab_sensor,
    gnd_lab_count,
    gnd_lab_label_addr,
    gnd_lab_skip,
    gnd_lab_vel_valid,
    gnd_lab_vel,
    gnd_lab_plane,
    gnd_lab_ground_valid,
    gnd_lab_band,
    gnd_lab_window,
    lab_ready,
    lab_done,
    lab_scan_valid,
    lab_scan_row,
    sto_lscan_valid,
    sto_lscan_data,
    lab_wr_start,
    lab_wr_sensor,
    lab_wr_addr,
    lab_wr_count,
    lab_beat_valid,
    lab_beat_data,
    dma_lbl_ready
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_regmap.vh"
    `include "hem_ground.vh"

    input wire clk;
    input wire rst_n;
    input wire [HEM_THR_W-1:0] reg_inlier_thr;
    input wire [HEM_THR_W-1:0] reg_move_thr;
    input wire reg_unfold_en;
    input wire [HEM_SENSORS*HEM_VU_W-1:0] reg_vunamb;
    input wire [HEM_SENSORS*HEM_WRAP_RECIP_W-1:0] frm_wrap_recip;
    input wire gnd_lab_start;
    input wire [HEM_SENSOR_W-1:0] gnd_lab_sensor;
    input wire [HEM_COUNT_W-1:0] gnd_lab_count;
    input wire [HEM_AXI_ADDR_W-1:0] gnd_lab_label_addr;
    input wire gnd_lab_skip;
    input wire gnd_lab_vel_valid;
    input wire [HEM_VEL3_W-1:0] gnd_lab_vel;
    input wire [GND_PLANE_W-1:0] gnd_lab_plane;
    input wire gnd_lab_ground_valid;
    input wire [GND_TOL_W-1:0] gnd_lab_band;
    input wire [GND_TOL_W-1:0] gnd_lab_window;
    output wire lab_ready;
    output wire lab_done;
    output wire lab_scan_valid;
    output wire [HEM_ROW_W-1:0] lab_scan_row;
    input wire sto_lscan_valid;
    input wire [HEM_LANES*HEM_ENTRY_GND_W-1:0] sto_lscan_data;
    output wire lab_wr_start;
    output wire [HEM_SENSOR_W-1:0] lab_wr_sensor;
    output wire [HEM_AXI_ADDR_W-1:0] lab_wr_addr;
    output wire [HEM_COUNT_W-1:0] lab_wr_count;
    output wire lab_beat_valid;
    output wire [HEM_AXI_DATA_W-1:0] lab_beat_data;
    input wire dma_lbl_ready;

    localparam integer LANES = HEM_LANES;
    localparam integer LABEL_W = 32;
    localparam integer ROW_LABELS_W = LANES * LABEL_W;
    localparam integer BUF_ROWS = 4;
    localparam integer BUF_LEVEL_W = 3;
    localparam [BUF_LEVEL_W:0] BUF_CREDITS = 4'd4;
    localparam integer BUF_W = ROW_LABELS_W + 2;
    localparam integer ROWS_W = HEM_ROW_W + 1;
    localparam integer BEATS_W = HEM_COUNT_W - 2;
    localparam integer THR4_W = HEM_THR_W + 2;
    localparam integer ROW_TAG_W = 2;
    localparam integer LANE_TAG_W = 2;
    localparam integer FIRST_TAG_W = LANE_TAG_W + ROW_TAG_W;
    localparam integer GROUP_LANES = 2;
    localparam integer GROUPS = LANES / GROUP_LANES;
    localparam integer PERIOD_W = HEM_VU_W + 5;
    localparam integer TOL_FIELD_W = GND_TOL_W / 2;

    // Sensor job
    reg                          lab_busy;
    reg                          lab_scanning;
    reg                          lab_start_pulse;
    reg                          lab_done_pulse;
    reg  [     HEM_SENSOR_W-1:0] lab_sensor;
    reg  [      HEM_COUNT_W-1:0] lab_count;
    reg  [   HEM_AXI_ADDR_W-1:0] lab_addr;
    reg                          lab_vel_valid;
    reg  [           THR4_W-1:0] lab_thr4;
    reg  [           THR4_W-1:0] lab_move4;

    // Row requests
    reg  [        HEM_ROW_W-1:0] lab_row;
    reg  [           ROWS_W-1:0] lab_rows_left;
    reg  [      BUF_LEVEL_W-1:0] lab_in_flight;
    reg  [            LANES-1:0] lab_lanes_d1;
    reg  [            LANES-1:0] lab_lanes_d2;
    reg  [        ROW_TAG_W-1:0] lab_row_tag_d1;
    reg  [        ROW_TAG_W-1:0] lab_row_tag_d2;
    reg                          lab_valid_d3;
    reg  [        ROW_TAG_W-1:0] lab_row_tag_d3;
    wire                         lab_request;
    wire [        BUF_LEVEL_W:0] lab_rows_held;
    wire [            LANES-1:0] lab_lanes;
    wire [        ROW_TAG_W-1:0] lab_row_tag;
    wire [      HEM_COUNT_W-1:0] lab_row_first;
    wire [      HEM_COUNT_W-1:0] lab_row_remaining;
    // Rounded counts keep only their quotient bits
    /* verilator lint_off UNUSEDSIGNAL */
    wire [      HEM_COUNT_W-1:0] lab_rows_up;
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the beat count of a partial row is read from the rounded remainder
    /* verilator lint_off UNUSEDSIGNAL */
    wire [      HEM_COUNT_W-1:0] lab_row_beats_up;
    /* verilator lint_on UNUSEDSIGNAL */

    // Residual bank outputs
    wire [LANES*FIRST_TAG_W-1:0] lane_tag;
    wire [  LANES*HEM_RES_W-1:0] lane_residual;
    wire [         LANES*12-1:0] lane_unfold;
    // The row tag rides on lane 0 only, so the other lanes' valid outputs are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    wire [            LANES-1:0] lane_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [            LANES-1:0] lane_in_range;
    wire [            LANES-1:0] lane_on_road;

    // Plane, band and window of the GROUND bit
    reg                          lab_ground_valid;
    reg  [          GND_PLANE_W-1:0] lab_plane;
    reg  [          TOL_FIELD_W-1:0] lab_band_slope;
    reg  [          TOL_FIELD_W-1:0] lab_band_floor;
    reg  [          TOL_FIELD_W-1:0] lab_range_lo;
    reg  [          TOL_FIELD_W-1:0] lab_range_hi;

    // Classified row
    reg                          cls_valid;
    reg  [     ROW_LABELS_W-1:0] cls_labels;
    reg  [                  1:0] cls_beats_m1;

    // Label buffer
    reg  [            BUF_W-1:0] buf_rows          [0:BUF_ROWS-1];
    reg  [                  1:0] buf_wr_ptr;
    reg  [                  1:0] buf_rd_ptr;
    reg  [      BUF_LEVEL_W-1:0] buf_level;
    wire                         buf_empty;
    wire [            BUF_W-1:0] buf_head;
    wire                         buf_pop;
    reg  [                  1:0] buf_beat;
    reg  [          BEATS_W-1:0] buf_beats_left;
    wire                         buf_beat_fire;

    // The beat count keeps only the quotient bits of the rounded count
    /* verilator lint_off UNUSEDSIGNAL */
    wire [      HEM_COUNT_W-1:0] lab_beats_up;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [         HEM_VU_W-1:0] lab_vu_pick;
    reg  [ HEM_WRAP_RECIP_W-1:0] lab_recip_pick;

    wire [       HEM_VEL3_W-1:0] lab_vel_group     [  0:GROUPS-1];
    wire [         PERIOD_W-1:0] lab_period_group  [  0:GROUPS-1];
    wire [ HEM_WRAP_RECIP_W-1:0] lab_recip_group   [  0:GROUPS-1];

    genvar gl;
    genvar gg;

    // Row geometry
    assign lab_rows_up = gnd_lab_count + 13'd15;
    assign lab_row_first = {1'b0, lab_row, 4'd0};
    assign lab_row_remaining = lab_count - lab_row_first;
    assign lab_row_beats_up = lab_row_remaining + 13'd3;
    assign lab_lanes         = (lab_row_remaining >= 13'd16) ? {LANES{1'b1}} :
                               ~({LANES{1'b1}} << lab_row_remaining[3:0]);
    assign lab_row_tag = (lab_row_remaining >= 13'd16) ? 2'd3 : lab_row_beats_up[3:2] - 2'd1;

    assign lab_rows_held = {1'b0, buf_level} + {1'b0, lab_in_flight};

    // Request a row only when the buffer can take every row in flight
    assign lab_request    = lab_scanning && (lab_rows_left != {ROWS_W{1'b0}})
                          && (lab_rows_held < BUF_CREDITS);
    assign lab_scan_valid = lab_request;
    assign lab_scan_row = lab_row;

    // Sensor job control
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lab_busy        <= 1'b0;
            lab_scanning    <= 1'b0;
            lab_start_pulse <= 1'b0;
            lab_done_pulse  <= 1'b0;
            lab_sensor      <= {HEM_SENSOR_W{1'b0}};
            lab_count       <= {HEM_COUNT_W{1'b0}};
            lab_vel_valid   <= 1'b0;
            lab_ground_valid <= 1'b0;
            lab_row         <= {HEM_ROW_W{1'b0}};
            lab_rows_left   <= {ROWS_W{1'b0}};
            buf_beats_left  <= {BEATS_W{1'b0}};
        end else begin
            lab_start_pulse <= 1'b0;
            lab_done_pulse  <= 1'b0;

            if (gnd_lab_start && !lab_busy) begin
                lab_sensor     <= gnd_lab_sensor;
                lab_count      <= gnd_lab_count;
                lab_vel_valid  <= gnd_lab_vel_valid;
                lab_ground_valid <= gnd_lab_ground_valid;
                lab_row        <= {HEM_ROW_W{1'b0}};
                lab_rows_left  <= lab_rows_up[HEM_COUNT_W-1:4];
                buf_beats_left <= lab_beats_up[HEM_COUNT_W-1:2];
                lab_busy       <= 1'b1;
                if (gnd_lab_skip || gnd_lab_count == {HEM_COUNT_W{1'b0}}) begin
                    lab_done_pulse <= 1'b1;
                end else begin
                    lab_scanning    <= 1'b1;
                    lab_start_pulse <= 1'b1;
                end
            end

            if (lab_request) begin
                lab_row       <= lab_row + 1'b1;
                lab_rows_left <= lab_rows_left - 1'b1;
                if (lab_rows_left == {{(ROWS_W - 1) {1'b0}}, 1'b1}) begin
                    lab_scanning <= 1'b0;
                end
            end

            if (buf_beat_fire) begin
                buf_beats_left <= buf_beats_left - 1'b1;
                if (buf_beats_left == {{(BEATS_W - 1) {1'b0}}, 1'b1}) begin
                    lab_done_pulse <= 1'b1;
                end
            end

            if (lab_done_pulse) begin
                lab_busy <= 1'b0;
            end
        end
    end

    assign lab_beats_up = gnd_lab_count + 13'd3;

    // Pick the wrap constants of the sensor, zero past the last sensor
    always @(*) begin : p_sensor
        integer sensor;
        lab_vu_pick    = {HEM_VU_W{1'b0}};
        lab_recip_pick = {HEM_WRAP_RECIP_W{1'b0}};
        for (sensor = 0; sensor < HEM_SENSORS; sensor = sensor + 1) begin
            if (gnd_lab_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                lab_vu_pick    = reg_vunamb[sensor*HEM_VU_W+:HEM_VU_W];
                lab_recip_pick = frm_wrap_recip[sensor*HEM_WRAP_RECIP_W+:HEM_WRAP_RECIP_W];
            end
        end
    end

    // Hold the job constants
    always @(posedge clk) begin
        lab_thr4  <= {reg_inlier_thr, 2'b00};
        lab_move4 <= {reg_move_thr, 2'b00};
        if (gnd_lab_start && !lab_busy) begin
            lab_addr       <= gnd_lab_label_addr;
            lab_plane      <= gnd_lab_plane;
            lab_band_slope <= gnd_lab_band[GND_TOL_SLOPE_LSB+:TOL_FIELD_W];
            lab_band_floor <= gnd_lab_band[GND_TOL_FLOOR_LSB+:TOL_FIELD_W];
            lab_range_lo   <= gnd_lab_window[GND_WINDOW_MIN_LSB+:TOL_FIELD_W];
            lab_range_hi   <= gnd_lab_window[GND_WINDOW_MAX_LSB+:TOL_FIELD_W];
        end
    end

    // Rows in flight between request and buffer
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lab_in_flight  <= {BUF_LEVEL_W{1'b0}};
            lab_lanes_d1   <= {LANES{1'b0}};
            lab_lanes_d2   <= {LANES{1'b0}};
            lab_row_tag_d1 <= {ROW_TAG_W{1'b0}};
            lab_row_tag_d2 <= {ROW_TAG_W{1'b0}};
            lab_valid_d3   <= 1'b0;
            lab_row_tag_d3 <= {ROW_TAG_W{1'b0}};
        end else begin
            if (lab_request && !cls_valid) begin
                lab_in_flight <= lab_in_flight + 1'b1;
            end else if (cls_valid && !lab_request) begin
                lab_in_flight <= lab_in_flight - 1'b1;
            end
            lab_lanes_d1   <= lab_lanes;
            lab_lanes_d2   <= lab_lanes_d1;
            lab_row_tag_d1 <= lab_row_tag;
            lab_row_tag_d2 <= lab_row_tag_d1;
            lab_valid_d3   <= sto_lscan_valid;
            lab_row_tag_d3 <= lab_row_tag_d2;
        end
    end

    // Labeling velocity and wrap constants, one copy per group of two lanes
    // Keep these copies apart and never merge them, because a single register
    // would load the multipliers and wrap adders of all 16 lanes.
    generate
        for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group
            (* keep = "true" *) reg [HEM_VEL3_W-1:0] lab_vel;
            (* keep = "true" *) reg [PERIOD_W-1:0] lab_period;
            (* keep = "true" *) reg [HEM_WRAP_RECIP_W-1:0] lab_recip;

            always @(posedge clk) begin
                if (gnd_lab_start && !lab_busy) begin
                    lab_vel    <= gnd_lab_vel_valid ? gnd_lab_vel : {HEM_VEL3_W{1'b0}};
                    lab_period <= {2'b00, lab_vu_pick, 3'b000};
                    lab_recip  <= lab_recip_pick;
                end
            end

            assign lab_vel_group[gg]    = lab_vel;
            assign lab_period_group[gg] = lab_period;
            assign lab_recip_group[gg]  = lab_recip;
        end
    endgenerate

    // Residual bank against the labeling velocity
    generate
        for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
            wire [HEM_ENTRY_GND_W-1:0] entry;
            reg [GND_RANGE_W-1:0] lab_range_d3;
            reg [HEM_COS_W-1:0] lab_ux_d3;
            reg [HEM_COS_W-1:0] lab_uy_d3;
            reg [HEM_COS_W-1:0] lab_uz_d3;
            reg [HEM_DOPPLER_W-1:0] lab_doppler_d3;
            reg [LANE_TAG_W-1:0] lab_flags_d3;

            assign entry = sto_lscan_data[gl*HEM_ENTRY_GND_W+:HEM_ENTRY_GND_W];

            // Register the entry in front of the multipliers
            always @(posedge clk) begin
                if (sto_lscan_valid) begin
                    lab_ux_d3      <= entry[ENT_UX_MSB:ENT_UX_LSB];
                    lab_uy_d3      <= entry[ENT_UY_MSB:ENT_UY_LSB];
                    lab_uz_d3      <= entry[ENT_UZ_MSB:ENT_UZ_LSB];
                    lab_doppler_d3 <= entry[ENT_DOPPLER_MSB:ENT_DOPPLER_LSB];
                    lab_flags_d3   <= {lab_lanes_d2[gl], entry[ENT_ACCEPTED_BIT]};
                    lab_range_d3   <= entry[ENT_RANGE_MSB:ENT_RANGE_LSB];
                end
            end

            hem_labeler_ground u_ground (
                .clk        (clk),
                .lab_range  (lab_range_d3),
                .lab_ux     (lab_ux_d3),
                .lab_uy     (lab_uy_d3),
                .lab_uz     (lab_uz_d3),
                .lab_plane  (lab_plane),
                .lab_slope  (lab_band_slope),
                .lab_floor  (lab_band_floor),
                .lab_lo     (lab_range_lo),
                .lab_hi     (lab_range_hi),
                .lab_on_road(lane_on_road[gl])
            );

            if (gl == 0) begin : g_first
                hem_residual #(
                    .TAG_W(FIRST_TAG_W)
                ) u_residual (
                    .clk         (clk),
                    .rst_n       (rst_n),
                    .in_valid    (lab_valid_d3),
                    .in_tag      ({lab_row_tag_d3, lab_flags_d3}),
                    .in_ux       (lab_ux_d3),
                    .in_uy       (lab_uy_d3),
                    .in_uz       (lab_uz_d3),
                    .in_doppler  (lab_doppler_d3),
                    .in_vx       (lab_vel_group[gl/GROUP_LANES][0+:HEM_VEL_W]),
                    .in_vy       (lab_vel_group[gl/GROUP_LANES][HEM_VEL_W+:HEM_VEL_W]),
                    .in_vz       (lab_vel_group[gl/GROUP_LANES][2*HEM_VEL_W+:HEM_VEL_W]),
                    .in_unfold   (reg_unfold_en),
                    .in_period   (lab_period_group[gl/GROUP_LANES]),
                    .in_recip    (lab_recip_group[gl/GROUP_LANES]),
                    .out_valid   (lane_valid[gl]),
                    .out_tag     (lane_tag[gl*FIRST_TAG_W+:FIRST_TAG_W]),
                    .out_residual(lane_residual[gl*HEM_RES_W+:HEM_RES_W]),
                    .out_unfold  (lane_unfold[gl*12+:12]),
                    .out_in_range(lane_in_range[gl]),
                    // slang lint_off empty-output-connection
                    /* verilator lint_off PINCONNECTEMPTY */
                    .out_fine    ()
                    /* verilator lint_on PINCONNECTEMPTY */
                    // slang lint_on empty-output-connection
                );
            end else begin : g_other
                hem_residual #(
                    .TAG_W(LANE_TAG_W)
                ) u_residual (
                    .clk         (clk),
                    .rst_n       (rst_n),
                    .in_valid    (lab_valid_d3),
                    .in_tag      (lab_flags_d3),
                    .in_ux       (lab_ux_d3),
                    .in_uy       (lab_uy_d3),
                    .in_uz       (lab_uz_d3),
                    .in_doppler  (lab_doppler_d3),
                    .in_vx       (lab_vel_group[gl/GROUP_LANES][0+:HEM_VEL_W]),
                    .in_vy       (lab_vel_group[gl/GROUP_LANES][HEM_VEL_W+:HEM_VEL_W]),
                    .in_vz       (lab_vel_group[gl/GROUP_LANES][2*HEM_VEL_W+:HEM_VEL_W]),
                    .in_unfold   (reg_unfold_en),
                    .in_period   (lab_period_group[gl/GROUP_LANES]),
                    .in_recip    (lab_recip_group[gl/GROUP_LANES]),
                    .out_valid   (lane_valid[gl]),
                    .out_tag     (lane_tag[gl*FIRST_TAG_W+:LANE_TAG_W]),
                    .out_residual(lane_residual[gl*HEM_RES_W+:HEM_RES_W]),
                    .out_unfold  (lane_unfold[gl*12+:12]),
                    .out_in_range(lane_in_range[gl]),
                    // slang lint_off empty-output-connection
                    /* verilator lint_off PINCONNECTEMPTY */
                    .out_fine    ()
                    /* verilator lint_on PINCONNECTEMPTY */
                    // slang lint_on empty-output-connection
                );
                assign lane_tag[gl*FIRST_TAG_W+LANE_TAG_W+:ROW_TAG_W] = {ROW_TAG_W{1'b0}};
            end
        end
    endgenerate

    // Classify each lane and pack its label
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cls_valid <= 1'b0;
        end else begin
            cls_valid <= lane_valid[0];
        end
    end

    always @(posedge clk) begin : p_classify
        integer                 lane;
        reg     [HEM_RES_W-1:0] residual;
        // The two rounded-off bits of the ground velocity are dropped
        /* verilator lint_off UNUSEDSIGNAL */
        reg     [HEM_RES_W-1:0] rounded;
        /* verilator lint_on UNUSEDSIGNAL */
        reg     [HEM_RES_W-1:0] thr4;
        reg     [HEM_RES_W-1:0] move4;
        reg     [         15:0] ground;
        reg                     stationary;
        reg                     moving;
        reg     [          1:0] label_class;
        reg     [          3:0] label_unfold;
        reg     [         15:0] label_ground;
        reg                     label_road;
        if (lane_valid[0]) begin
            cls_beats_m1 <= lane_tag[LANE_TAG_W+:2];
            thr4  = {{(HEM_RES_W - THR4_W) {1'b0}}, lab_thr4};
            move4 = {{(HEM_RES_W - THR4_W) {1'b0}}, lab_move4};
            for (lane = 0; lane < LANES; lane = lane + 1) begin
                residual = lane_residual[lane*HEM_RES_W+:HEM_RES_W];
                rounded  = residual + 24'd2;
                if ($signed(rounded[HEM_RES_W-1:2]) > 22'sd32767) begin
                    ground = 16'h7FFF;
                end else if ($signed(rounded[HEM_RES_W-1:2]) < -22'sd32768) begin
                    ground = 16'h8000;
                end else begin
                    ground = rounded[17:2];
                end
                stationary = ($signed(residual) <= $signed(thr4)) &&
                    ($signed(residual) >= -$signed(thr4));
                moving = ($signed(residual) > $signed(move4)) ||
                    ($signed(residual) < -$signed(move4));
                if (!lane_tag[lane*FIRST_TAG_W]) begin
                    label_class  = LBL_GATED;
                    label_unfold = 4'd0;
                    label_ground = 16'd0;
                end else if (!lab_vel_valid) begin
                    label_class  = LBL_AMBIGUOUS;
                    label_unfold = 4'd0;
                    label_ground = 16'd0;
                end else if (!lane_in_range[lane]) begin
                    label_class  = LBL_AMBIGUOUS;
                    label_unfold = LBL_UNFOLD_INVALID;
                    label_ground = ground;
                end else begin
                    label_unfold = lane_unfold[lane*12+:4];
                    label_ground = ground;
                    if (stationary) begin
                        label_class = LBL_STATIONARY;
                    end else if (moving) begin
                        label_class = LBL_MOVING;
                    end else begin
                        label_class = LBL_AMBIGUOUS;
                    end
                end
                label_road = lab_ground_valid && (label_class == LBL_STATIONARY) && lane_on_road[lane];
                if (!lane_tag[lane*FIRST_TAG_W+1]) begin
                    cls_labels[lane*LABEL_W+:LABEL_W] <= {LABEL_W{1'b0}};
                end else begin
                    cls_labels[lane*LABEL_W+:LABEL_W] <= {
                        label_ground, 8'd0, label_unfold, 1'b0, label_road, label_class
                    };
                end
            end
        end
    end

    // Label buffer, one row of four beats per entry
    // Requests hold a credit for every row in flight, so a push never finds
    // the buffer full
    always @(posedge clk) begin
        if (cls_valid) begin
            buf_rows[buf_wr_ptr] <= {cls_beats_m1, cls_labels};
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            buf_wr_ptr <= 2'd0;
            buf_rd_ptr <= 2'd0;
            buf_level  <= {BUF_LEVEL_W{1'b0}};
        end else begin
            if (cls_valid) begin
                buf_wr_ptr <= buf_wr_ptr + 1'b1;
            end
            if (buf_pop) begin
                buf_rd_ptr <= buf_rd_ptr + 1'b1;
            end
            if (cls_valid && !buf_pop) begin
                buf_level <= buf_level + 1'b1;
            end else if (buf_pop && !cls_valid) begin
                buf_level <= buf_level - 1'b1;
            end
        end
    end

    assign buf_head       = buf_rows[buf_rd_ptr];
    assign buf_empty      = (buf_level == {BUF_LEVEL_W{1'b0}});

    // Hand out beats of four labels
    assign lab_beat_valid = !buf_empty;
    assign lab_beat_data  = buf_head[{1'b0, buf_beat, 7'd0}+:HEM_AXI_DATA_W];
    assign buf_beat_fire  = lab_beat_valid && dma_lbl_ready;
    assign buf_pop        = buf_beat_fire && (buf_beat == buf_head[BUF_W-1:BUF_W-2]);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            buf_beat <= 2'd0;
        end else if (buf_beat_fire) begin
            buf_beat <= buf_pop ? 2'd0 : buf_beat + 1'b1;
        end
    end

    // Outputs
    assign lab_ready     = !lab_busy;
    assign lab_done      = lab_done_pulse;
    assign lab_wr_start  = lab_start_pulse;
    assign lab_wr_sensor = lab_sensor;
    assign lab_wr_addr   = lab_addr;
    assign lab_wr_count  = lab_count;

endmodule
