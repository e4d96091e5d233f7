// Solver cover points

module hem_cover_solver (
    input logic clk,
    input logic rst_n,
    input logic reg_prior_valid,
    input logic hyp_fit_start,
    input logic hyp_fit_stop,
    input logic smp_set_valid,
    input logic smp_set_eos,
    input logic slv_set_ready,
    input logic slv_hyp_valid,
    input logic slv_hyp_set_first,
    input logic slv_hyp_eos,
    input logic hyp_hyp_ready
);

  logic        set_fire;
  logic        hyp_fire;
  logic        prior_due;
  logic        stopped;
  logic [15:0] sets_in;
  logic [15:0] sets_out;

  assign set_fire = smp_set_valid && slv_set_ready && !smp_set_eos;
  assign hyp_fire = slv_hyp_valid && hyp_hyp_ready && !slv_hyp_eos;

  // Count sets taken and sets that gave a hypothesis, leaving out the prior
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_due <= 1'b0;
      stopped <= 1'b0;
      sets_in <= '0;
      sets_out <= '0;
    end else if (hyp_fit_start) begin
      prior_due <= reg_prior_valid;
      stopped <= 1'b0;
      sets_in <= '0;
      sets_out <= '0;
    end else begin
      if (set_fire) sets_in <= sets_in + 16'd1;
      if (hyp_fire && prior_due) prior_due <= 1'b0;
      else if (hyp_fire && slv_hyp_set_first) sets_out <= sets_out + 16'd1;
      if (hyp_fit_stop) stopped <= 1'b1;
    end
  end

  // A set dropped by the determinant and conditioning test
  c_set_dropped_condition : cover property (@(posedge clk) disable iff (!rst_n)
      slv_hyp_valid && hyp_hyp_ready && slv_hyp_eos && !stopped && sets_out < sets_in);

endmodule

bind hem_solver hem_cover_solver u_hem_cover_solver (
    .clk              (clk),
    .rst_n            (rst_n),
    .reg_prior_valid  (reg_prior_valid),
    .hyp_fit_start    (hyp_fit_start),
    .hyp_fit_stop     (hyp_fit_stop),
    .smp_set_valid    (smp_set_valid),
    .smp_set_eos      (smp_set_eos),
    .slv_set_ready    (slv_set_ready),
    .slv_hyp_valid    (slv_hyp_valid),
    .slv_hyp_set_first(slv_hyp_set_first),
    .slv_hyp_eos      (slv_hyp_eos),
    .hyp_hyp_ready    (hyp_hyp_ready)
);
