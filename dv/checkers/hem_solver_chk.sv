// Solver checker

module hem_solver_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        hyp_fit_start,
    input logic        hyp_fit_stop,
    input logic        reg_prior_valid,
    input logic        reg_unfold_en,
    input logic        smp_set_valid,
    input logic        smp_set_eos,
    input logic        smp_set_odd,
    input logic        slv_set_ready,
    input logic [ 1:0] reg_alias_k,
    input logic        slv_active,
    input logic        slv_hyp_valid,
    input logic [59:0] slv_hyp_vel,
    input logic        slv_hyp_tag,
    input logic        slv_hyp_set_first,
    input logic        slv_hyp_eos,
    input logic        hyp_hyp_ready
);

  logic take;
  logic group_ok;
  int   group_count;
  int   trial_count;
  int   expected[$];

  assign take = slv_hyp_valid && hyp_hyp_ready;
  assign trial_count = 2 * reg_alias_k + 1;

  // Count the hypotheses of the current set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_count <= 0;
    else if (hyp_fit_start) group_count <= 0;
    else if (take && (slv_hyp_set_first || slv_hyp_eos)) group_count <= slv_hyp_eos ? 0 : 1;
    else if (take) group_count <= group_count + 1;
  end

  // Queue the count each taken set must give: one for the prior, for a set without
  // unfolding and for an even set unfolded against the prior, else 2K + 1 trials.
  // A closed group matches the first queued count equal to it, and the sets before
  // it in the queue count as dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      group_ok <= 1'b1;
    end else if (hyp_fit_start) begin
      expected.delete();
      if (reg_prior_valid) expected.push_back(1);
      group_ok <= 1'b1;
    end else begin
      group_ok <= 1'b1;
      if (take && (slv_hyp_set_first || slv_hyp_eos) && group_count != 0) begin
        while (expected.size() > 0 && expected[0] != group_count) void'(expected.pop_front());
        if (expected.size() == 0) group_ok <= 1'b0;
        else void'(expected.pop_front());
      end
      if (smp_set_valid && slv_set_ready && !smp_set_eos) begin
        if (!reg_unfold_en || (reg_prior_valid && !smp_set_odd)) expected.push_back(1);
        else expected.push_back(trial_count);
      end
    end
  end

  a_set_count :
  assert property (@(posedge clk) disable iff (!rst_n) group_ok)
  else $error("hem_solver_chk: a set gave a hypothesis count that fits no taken set in %m");

  a_group_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
        take && !slv_hyp_set_first && !slv_hyp_eos |-> group_count < trial_count)
  else $error("hem_solver_chk: set continues past 2K + 1 hypotheses in %m");

  // Held hypotheses stay stable
  a_hyp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
        slv_hyp_valid && !hyp_hyp_ready && !hyp_fit_stop |=>
            slv_hyp_valid && $stable(
      slv_hyp_vel
  ) && $stable(
      slv_hyp_tag
  ) && $stable(
      slv_hyp_set_first
  ) && $stable(
      slv_hyp_eos
  ))
  else $error("hem_solver_chk: hypothesis changed while held in %m");

  // Nothing between a stop and the next start
  a_quiet_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !slv_active |-> !slv_hyp_valid)
  else $error("hem_solver_chk: hypothesis outside a fit in %m");

  c_trials :
  cover property (@(posedge clk) disable iff (!rst_n)
        take && slv_hyp_set_first && group_count == 7);
  c_tagged :
  cover property (@(posedge clk) disable iff (!rst_n) take && slv_hyp_tag);

endmodule

bind hem_solver hem_solver_chk u_hem_solver_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .hyp_fit_start    (hyp_fit_start),
    .hyp_fit_stop     (hyp_fit_stop),
    .reg_prior_valid  (reg_prior_valid),
    .reg_unfold_en    (reg_unfold_en),
    .smp_set_valid    (smp_set_valid),
    .smp_set_eos      (smp_set_eos),
    .smp_set_odd      (smp_set_ordinal[0]),
    .slv_set_ready    (slv_set_ready),
    .reg_alias_k      (reg_alias_k),
    .slv_active       (slv_active),
    .slv_hyp_valid    (slv_hyp_valid),
    .slv_hyp_vel      (slv_hyp_vel),
    .slv_hyp_tag      (slv_hyp_tag),
    .slv_hyp_set_first(slv_hyp_set_first),
    .slv_hyp_eos      (slv_hyp_eos),
    .hyp_hyp_ready    (hyp_hyp_ready)
);

// Quotient checker

module hem_solver_div_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        slv_quot_valid,
    input logic [ 2:0] slv_quot_meta,
    input logic        slv_quot_drop,
    input logic        slv_quot_sat,
    input logic [59:0] slv_quot_rem,
    input logic [55:0] slv_quot_abs
);

  logic signed [61:0] remainder;
  logic signed [61:0] two_d;

  assign remainder = {{2{slv_quot_rem[59]}}, slv_quot_rem};
  assign two_d = {5'd0, slv_quot_abs, 1'b0};

  // The estimate needed at most one correction step: -2 D <= rem < 4 D
  a_quotient_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
        slv_quot_valid && slv_quot_meta[2:1] == 2'b00 && !slv_quot_drop && !slv_quot_sat |->
            remainder >= -two_d && remainder < 2 * two_d)
  else $error("hem_solver_div_chk: quotient estimate outside the correction range in %m");

endmodule

bind hem_solver_div hem_solver_div_chk u_hem_solver_div_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .slv_quot_valid(slv_z_valid[9]),
    .slv_quot_meta (slv_z_meta[9]),
    .slv_quot_drop (slv_z_drop[9]),
    .slv_quot_sat  (slv_z9_sat_hi || slv_z9_sat_lo),
    .slv_quot_rem  (slv_z9_rem),
    .slv_quot_abs  (slv_z_abs[9])
);
