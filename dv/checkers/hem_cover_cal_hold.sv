// Calibration hold cover point

module hem_cover_cal_hold (
    input logic clk,
    input logic rst_n,
    input logic frm_commit,
    input logic frm_cal_hold,
    input logic cal_busy,
    input logic frm_setup_start
);

  logic waiting;
  logic held;
  logic ended;

  // Follow a START accepted during a step up to its mount setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      held    <= 1'b0;
      ended   <= 1'b0;
    end else if (frm_setup_start) begin
      waiting <= 1'b0;
      held    <= 1'b0;
      ended   <= 1'b0;
    end else if (frm_commit) begin
      waiting <= cal_busy;
      held    <= 1'b0;
      ended   <= 1'b0;
    end else if (waiting) begin
      if (frm_cal_hold) held <= 1'b1;
      if (!cal_busy) ended <= 1'b1;
    end
  end

  // A START held by a step, set up once the step has ended
  c_cal_start_waits_step :
  cover property (@(posedge clk) disable iff (!rst_n) frm_setup_start && waiting && held && ended);

endmodule

bind hem_frame_ctrl hem_cover_cal_hold u_hem_cover_cal_hold (
    .clk            (clk),
    .rst_n          (rst_n),
    .frm_commit     (frm_commit),
    .frm_cal_hold   (frm_cal_hold),
    .cal_busy       (cal_busy),
    .frm_setup_start(frm_setup_start)
);
