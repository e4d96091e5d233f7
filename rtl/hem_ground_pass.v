// Ground pass scan and lanes

module hem_ground_pass (
    clk,
    rst_n,
    in_start,
    in_count,
    cfg_vel,
    cfg_unfold,
    cfg_period,
    cfg_recip,
    cfg_t4,
    cfg_ref_plane,
    cfg_gate_slope,
    cfg_gate_floor,
    cfg_range_lo,
    cfg_range_hi,
    cfg_kg,
    gnd_scan_valid,
    gnd_scan_row,
    sto_gscan_valid,
    sto_gscan_data,
    out_done,
    out_count,
    out_sums
);

    `include "hem_params.vh"
    `include "hem_ground.vh"

    localparam integer LANES = GND_LANES;
    localparam integer ENT_W = HEM_ENTRY_GND_W;
    localparam integer PERIOD_W = HEM_VU_W + 5;
    localparam integer T4_W = HEM_THR_W + 2;
    localparam integer QD_W = 22;
    localparam integer QDD_W = 35;
    localparam integer ROWS_W = HEM_ROW_W + 1;
    localparam integer GAP_W = 2;

    input wire clk;
    input wire rst_n;
    input wire in_start;
    input wire [HEM_COUNT_W-1:0] in_count;
    input wire [HEM_VEL3_W-1:0] cfg_vel;
    input wire cfg_unfold;
    input wire [PERIOD_W-1:0] cfg_period;
    input wire [HEM_WRAP_RECIP_W-1:0] cfg_recip;
    input wire [T4_W-1:0] cfg_t4;
    input wire [GND_PLANE_W-1:0] cfg_ref_plane;
    input wire [GND_ANGLE_SLOPE_W-1:0] cfg_gate_slope;
    input wire [GND_ANGLE_SLOPE_W-1:0] cfg_gate_floor;
    input wire [GND_RANGE_W-1:0] cfg_range_lo;
    input wire [GND_RANGE_W-1:0] cfg_range_hi;
    input wire [GND_KNEE_RECIP_W-1:0] cfg_kg;
    output wire gnd_scan_valid;
    output wire [HEM_ROW_W-1:0] gnd_scan_row;
    input wire sto_gscan_valid;
    input wire [HEM_LANES*ENT_W-1:0] sto_gscan_data;
    output wire out_done;
    output wire [GND_N_W-1:0] out_count;
    output wire [GND_SUMS_W-1:0] out_sums;

    // Pass control
    reg pas_busy;
    reg pas_empty_done;
    reg [HEM_COUNT_W-1:0] pas_count;
    reg [ROWS_W-1:0] pas_rows_left;
    reg [HEM_ROW_W-1:0] pas_req_row;
    reg [GAP_W-1:0] pas_gap;

    // Row buffer, one row held for four cycles
    reg [HEM_LANES*ENT_W-1:0] buf_row;
    reg buf_feeding;
    reg [GND_LANE_W-1:0] buf_quarter;
    reg [HEM_ROW_W-1:0] buf_row_index;
    reg [ROWS_W-1:0] buf_rows_left;

    // Lane feed
    wire fed_valid;
    wire fed_last;
    wire [HEM_COUNT_W-1:0] fed_first;
    reg [LANES*ENT_W-1:0] fed_entries;
    wire [LANES-1:0] fed_use;

    // Lane outputs
    // Every lane runs in step, so lane 0 marks the valid terms
    /* verilator lint_off UNUSEDSIGNAL */
    wire [LANES-1:0] lane_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [LANES-1:0] lane_last;
    wire [LANES-1:0] lane_cand;
    wire [LANES*GND_WEIGHT_W-1:0] lane_q;
    wire [LANES*3*QD_W-1:0] lane_first;
    wire [LANES*6*QDD_W-1:0] lane_second;

    // Rounded row count keeps its quotient bits
    /* verilator lint_off UNUSEDSIGNAL */
    wire [HEM_COUNT_W-1:0] pas_rows_up;
    /* verilator lint_on UNUSEDSIGNAL */
    wire pas_request;
    wire sum_done;

    genvar gl;

    // Request one row every four cycles
    assign pas_rows_up = in_count + 13'd15;
    assign pas_request = pas_busy && (pas_rows_left != {ROWS_W{1'b0}}) && (pas_gap == {GAP_W{1'b0}});

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pas_busy       <= 1'b0;
            pas_empty_done <= 1'b0;
            pas_count      <= {HEM_COUNT_W{1'b0}};
            pas_rows_left  <= {ROWS_W{1'b0}};
            pas_req_row    <= {HEM_ROW_W{1'b0}};
            pas_gap        <= {GAP_W{1'b0}};
        end else begin
            pas_empty_done <= 1'b0;
            if (in_start) begin
                pas_count     <= in_count;
                pas_rows_left <= pas_rows_up[HEM_COUNT_W-1:4];
                pas_req_row   <= {HEM_ROW_W{1'b0}};
                pas_gap       <= {GAP_W{1'b0}};
                if (in_count == {HEM_COUNT_W{1'b0}}) begin
                    pas_empty_done <= 1'b1;
                end else begin
                    pas_busy <= 1'b1;
                end
            end else begin
                if (pas_busy) begin
                    pas_gap <= pas_gap + 1'b1;
                end
                if (pas_request) begin
                    pas_req_row   <= pas_req_row + 1'b1;
                    pas_rows_left <= pas_rows_left - 1'b1;
                end
                if (sum_done) begin
                    pas_busy <= 1'b0;
                end
            end
        end
    end

    // Take each returning row and feed it a quarter per cycle
    always @(posedge clk) begin
        if (sto_gscan_valid && pas_busy) begin
            buf_row <= sto_gscan_data;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            buf_feeding   <= 1'b0;
            buf_quarter   <= {GND_LANE_W{1'b0}};
            buf_row_index <= {HEM_ROW_W{1'b0}};
            buf_rows_left <= {ROWS_W{1'b0}};
        end else begin
            if (in_start) begin
                buf_row_index <= {HEM_ROW_W{1'b0}};
                buf_rows_left <= pas_rows_up[HEM_COUNT_W-1:4];
                buf_feeding   <= 1'b0;
                buf_quarter   <= {GND_LANE_W{1'b0}};
            end else if (sto_gscan_valid && pas_busy) begin
                buf_feeding   <= 1'b1;
                buf_quarter   <= {GND_LANE_W{1'b0}};
                if (buf_feeding) begin
                    buf_row_index <= buf_row_index + 1'b1;
                    buf_rows_left <= buf_rows_left - 1'b1;
                end
            end else if (buf_feeding) begin
                buf_quarter <= buf_quarter + 1'b1;
                if (buf_quarter == {GND_LANE_W{1'b1}}) begin
                    buf_feeding   <= 1'b0;
                    buf_row_index <= buf_row_index + 1'b1;
                    buf_rows_left <= buf_rows_left - 1'b1;
                end
            end
        end
    end

    // Select the quarter and mask the entries past COUNT
    assign fed_valid = buf_feeding;
    assign fed_last = (buf_quarter == {GND_LANE_W{1'b1}}) && (buf_rows_left == {{(ROWS_W - 1) {1'b0}}, 1'b1});
    assign fed_first = {1'b0, buf_row_index, buf_quarter, 2'b00};
    always @(*) begin : p_quarter
        integer quarter;
        fed_entries = buf_row[0+:LANES*ENT_W];
        for (quarter = 1; quarter < HEM_LANES / LANES; quarter = quarter + 1) begin
            if (buf_quarter == quarter[GND_LANE_W-1:0]) begin
                fed_entries = buf_row[quarter*LANES*ENT_W+:LANES*ENT_W];
            end
        end
    end

    generate
        for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
            assign fed_use[gl] = (fed_first + gl[HEM_COUNT_W-1:0]) < pas_count;

            hem_ground_lane u_lane (
                .clk           (clk),
                .rst_n         (rst_n),
                .in_valid      (fed_valid),
                .in_use        (fed_use[gl]),
                .in_last       (fed_last),
                .in_entry      (fed_entries[gl*ENT_W+:ENT_W]),
                .cfg_vel       (cfg_vel),
                .cfg_unfold    (cfg_unfold),
                .cfg_period    (cfg_period),
                .cfg_recip     (cfg_recip),
                .cfg_t4        (cfg_t4),
                .cfg_ref_h     (cfg_ref_plane[GND_PLANE_H_LSB+:GND_PLANE_FIELD_W]),
                .cfg_ref_a     (cfg_ref_plane[GND_PLANE_A_LSB+:GND_PLANE_FIELD_W]),
                .cfg_ref_b     (cfg_ref_plane[GND_PLANE_B_LSB+:GND_PLANE_FIELD_W]),
                .cfg_gate_slope(cfg_gate_slope),
                .cfg_gate_floor(cfg_gate_floor),
                .cfg_range_lo  (cfg_range_lo),
                .cfg_range_hi  (cfg_range_hi),
                .cfg_kg        (cfg_kg),
                .out_valid     (lane_valid[gl]),
                .out_last      (lane_last[gl]),
                .out_cand      (lane_cand[gl]),
                .out_q         (lane_q[gl*GND_WEIGHT_W+:GND_WEIGHT_W]),
                .out_first     (lane_first[gl*3*QD_W+:3*QD_W]),
                .out_second    (lane_second[gl*6*QDD_W+:6*QDD_W])
            );
        end
    endgenerate

    hem_ground_sums u_sums (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_clear (in_start),
        .in_valid (lane_valid[0]),
        .in_last  (|lane_last),
        .in_cand  (lane_cand),
        .in_q     (lane_q),
        .in_first (lane_first),
        .in_second(lane_second),
        .out_done (sum_done),
        .out_count(out_count),
        .out_sums (out_sums)
    );

    // Outputs
    assign gnd_scan_valid = pas_request;
    assign gnd_scan_row   = pas_req_row;
    assign out_done       = sum_done || pas_empty_done;

endmodule
