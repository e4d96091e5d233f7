// Sampler against its M016 copy

module m016_miter (
    input wire clk,
    input wire rst_n,
    input wire [31:0] reg_seed,
    input wire [8:0] reg_budget,
    input wire [17:0] reg_spread_cos,
    input wire hyp_fit_start,
    input wire hyp_fit_stop,
    input wire [2:0] hyp_fit_sensor,
    input wire [12:0] hyp_fit_accepted,
    input wire hyp_fit_3d,
    input wire sto_cmp_valid,
    input wire [38:0] sto_cmp_data,
    input wire sto_rd_valid,
    input wire [78:0] sto_rd_data,
    input wire slv_set_ready
);


  m016_equiv u_equiv (
      .clk(clk),
      .rst_n(rst_n),
      .reg_seed(reg_seed),
      .reg_budget(reg_budget),
      .reg_spread_cos(reg_spread_cos),
      .hyp_fit_start(hyp_fit_start),
      .hyp_fit_stop(hyp_fit_stop),
      .hyp_fit_sensor(hyp_fit_sensor),
      .hyp_fit_accepted(hyp_fit_accepted),
      .hyp_fit_3d(hyp_fit_3d),
      .sto_cmp_valid(sto_cmp_valid),
      .sto_cmp_data(sto_cmp_data),
      .sto_rd_valid(sto_rd_valid),
      .sto_rd_data(sto_rd_data),
      .slv_set_ready(slv_set_ready)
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
