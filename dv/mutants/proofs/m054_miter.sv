// Calibration state against its M054 copy

module m054_miter (
    input wire clk,
    input wire rst_n,
    input wire cal_clear_valid,
    input wire [5:0] cal_clear,
    input wire cal_res_valid,
    input wire [2:0] cal_res_sensor,
    input wire cal_res_updated,
    input wire cal_res_gated,
    input wire cal_res_prior_ref,
    input wire cal_res_alat_refused,
    input wire [2:0] cal_res_observed,
    input wire [2:0] cal_res_beyond,
    input wire [47:0] cal_res_target,
    input wire cal_corr_en,
    input wire [15:0] cal_step_max,
    input wire [14:0] cal_limit
);

  m054_equiv u_equiv (
      .clk(clk),
      .rst_n(rst_n),
      .cal_clear_valid(cal_clear_valid),
      .cal_clear(cal_clear),
      .cal_res_valid(cal_res_valid),
      .cal_res_sensor(cal_res_sensor),
      .cal_res_updated(cal_res_updated),
      .cal_res_gated(cal_res_gated),
      .cal_res_prior_ref(cal_res_prior_ref),
      .cal_res_alat_refused(cal_res_alat_refused),
      .cal_res_observed(cal_res_observed),
      .cal_res_beyond(cal_res_beyond),
      .cal_res_target(cal_res_target),
      .cal_corr_en(cal_corr_en),
      .cal_step_max(cal_step_max),
      .cal_limit(cal_limit)
  );

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

endmodule
