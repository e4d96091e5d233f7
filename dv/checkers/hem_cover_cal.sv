// Calibration cover points

module hem_cover_cal #(
    parameter int S = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic             frm_setup_start,
    input logic [      2:0] reg_sensor_count,
    input logic             reg_mode_3d,
    input logic [     31:0] reg_cal_ctrl,
    input logic [    S-1:0] reg_cal_clear,
    input logic             fus_done,
    input logic             cal_busy,
    input logic             cal_rec_valid,
    input logic             dma_cal_rec_ready,
    input logic             cal_wr_err,
    input logic [S*224-1:0] cal_readout
);

  localparam int FLAGS = 4;
  localparam int UPDATES = 5;
  localparam int REJECTS = 6;

  logic [S*224-1:0] kept;
  logic [      2:0] count;
  logic             full;
  logic             busy_q;
  logic             step_end;
  logic [    S-1:0] rejected;
  logic [    S-1:0] updated;
  logic [    S-1:0] clamped;
  logic [    S-1:0] gained;
  logic [    S-1:0] lost;
  logic [    S-1:0] refused;
  logic [    S-1:0] stateful;

  // Keep the read-outs ahead of the step and the frame's settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept   <= '0;
      count  <= '0;
      full   <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      busy_q <= cal_busy;
      if (fus_done) kept <= cal_readout;
      if (frm_setup_start) begin
        count <= reg_sensor_count;
        full  <= reg_mode_3d && reg_sensor_count == 3'(S) && reg_cal_ctrl[0];
      end
    end
  end

  assign step_end = !cal_busy && busy_q;

  // Compare each sensor's words with those kept the step
  for (genvar s = 0; s < S; s++) begin : g_sensor
    logic [31:0] flags_now;
    logic [31:0] flags_was;
    assign flags_now   = cal_readout[s*224+FLAGS*32+:32];
    assign flags_was   = kept[s*224+FLAGS*32+:32];
    assign updated[s]  = cal_readout[s*224+UPDATES*32+:32] != kept[s*224+UPDATES*32+:32];
    assign rejected[s] = cal_readout[s*224+REJECTS*32+:32] != kept[s*224+REJECTS*32+:32];
    assign clamped[s]  = updated[s] && flags_now[3];
    assign gained[s]   = updated[s] && (flags_now[2:0] & ~flags_was[2:0]) != 3'd0;
    assign lost[s]     = updated[s] && (flags_was[2:0] & ~flags_now[2:0]) != 3'd0;
    assign refused[s]  = s < count && flags_now[7];
    assign stateful[s] = reg_cal_clear[s] && cal_readout[s*224+:224] != '0;
  end

  // Step outcomes
  c_cal_gate_reject :
  cover property (@(posedge clk) disable iff (!rst_n) step_end && |rejected);
  c_cal_clamp_limit :
  cover property (@(posedge clk) disable iff (!rst_n) step_end && |clamped);
  c_cal_axis_observed :
  cover property (@(posedge clk) disable iff (!rst_n) step_end && |gained);
  c_cal_axis_unobserved :
  cover property (@(posedge clk) disable iff (!rst_n) step_end && |lost);
  c_cal_prior_refused :
  cover property (@(posedge clk) disable iff (!rst_n) step_end && |refused);
  c_cal_full_step :
  cover property (@(posedge clk) disable iff (!rst_n) step_end && full);

  // Clears and waits
  c_cal_clear_state :
  cover property (@(posedge clk) disable iff (!rst_n) frm_setup_start && |stateful);
  c_cal_start_held :
  cover property (@(posedge clk) disable iff (!rst_n) frm_setup_start && busy_q);
  c_cal_step_waits_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      fus_done && cal_rec_valid && !dma_cal_rec_ready);
  c_cal_record_wr_err :
  cover property (@(posedge clk) disable iff (!rst_n) cal_wr_err);

endmodule

bind hem_cal hem_cover_cal u_hem_cover_cal (
    .clk              (clk),
    .rst_n            (rst_n),
    .frm_setup_start  (frm_setup_start),
    .reg_sensor_count (reg_sensor_count),
    .reg_mode_3d      (reg_mode_3d),
    .reg_cal_ctrl     (reg_cal_ctrl),
    .reg_cal_clear    (reg_cal_clear),
    .fus_done         (fus_done),
    .cal_busy         (cal_busy),
    .cal_rec_valid    (cal_rec_valid),
    .dma_cal_rec_ready(dma_cal_rec_ready),
    .cal_wr_err       (cal_wr_err),
    .cal_readout      (cal_readout)
);
