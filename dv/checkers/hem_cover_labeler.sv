// Labeler cover points

module hem_cover_labeler (
    input logic         clk,
    input logic         rst_n,
    input logic         lab_wr_start,
    input logic [ 12:0] lab_wr_count,
    input logic         lab_beat_valid,
    input logic [127:0] lab_beat_data,
    input logic         dma_lbl_ready
);

  localparam logic [1:0] STATIONARY = 2'd0;
  localparam logic [1:0] MOVING = 2'd1;
  localparam logic [1:0] AMBIGUOUS = 2'd2;
  localparam logic [1:0] GATED = 2'd3;
  localparam logic [3:0] UNFOLD_INVALID = 4'b1000;

  logic        beat_fire;
  logic [13:0] labels_left;
  logic [ 3:0] lane_used;
  logic [ 3:0] lane_class [4];
  logic [ 3:0] lane_unfold_pos;
  logic [ 3:0] lane_unfold_neg;
  logic [ 3:0] lane_unfold_invalid;
  logic [ 3:0] lane_ground;

  assign beat_fire = lab_beat_valid && dma_lbl_ready;

  // Count the labels still due, so padding lanes are not counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      labels_left <= '0;
    end else if (lab_wr_start) begin
      labels_left <= {1'b0, lab_wr_count};
    end else if (beat_fire) begin
      labels_left <= labels_left > 14'd4 ? labels_left - 14'd4 : '0;
    end
  end

  // Decode the lanes of a beat
  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    logic [31:0] label;
    logic [ 3:0] unfold;

    assign label = lab_beat_data[32*lane+:32];
    assign unfold = label[7:4];
    assign lane_used[lane] = beat_fire && labels_left > 14'(lane);
    for (genvar cls = 0; cls < 4; cls++) begin : g_class
      assign lane_class[cls][lane] = lane_used[lane] && label[1:0] == 2'(cls);
    end
    assign lane_unfold_pos[lane] = lane_used[lane] && !unfold[3] && unfold != 4'd0;
    assign lane_unfold_neg[lane] = lane_used[lane] && unfold[3] && unfold != UNFOLD_INVALID;
    assign lane_unfold_invalid[lane] = lane_used[lane] && unfold == UNFOLD_INVALID;
    assign lane_ground[lane] = lane_used[lane] && label[2];
  end

  // Label classes
  c_class_stationary : cover property (@(posedge clk) disable iff (!rst_n) |lane_class[STATIONARY]);
  c_class_moving : cover property (@(posedge clk) disable iff (!rst_n) |lane_class[MOVING]);
  c_class_ambiguous : cover property (@(posedge clk) disable iff (!rst_n) |lane_class[AMBIGUOUS]);
  c_class_gated : cover property (@(posedge clk) disable iff (!rst_n) |lane_class[GATED]);

  // Unfolding indices
  c_unfold_positive : cover property (@(posedge clk) disable iff (!rst_n) |lane_unfold_pos);
  c_unfold_negative : cover property (@(posedge clk) disable iff (!rst_n) |lane_unfold_neg);
  c_unfold_out_of_range : cover property (@(posedge clk) disable iff (!rst_n) |lane_unfold_invalid);

  // Road returns
  c_label_ground : cover property (@(posedge clk) disable iff (!rst_n) |lane_ground);

endmodule

bind hem_labeler hem_cover_labeler u_hem_cover_labeler (
    .clk           (clk),
    .rst_n         (rst_n),
    .lab_wr_start  (lab_wr_start),
    .lab_wr_count  (lab_wr_count),
    .lab_beat_valid(lab_beat_valid),
    .lab_beat_data (lab_beat_data),
    .dma_lbl_ready (dma_lbl_ready)
);
