// Solver checker

module hem_solver_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        hyp_fit_start,
    input logic        hyp_fit_stop,
    input logic        reg_unfold_en,
    input logic [ 1:0] reg_alias_k,
    input logic        slv_active,
    input logic        slv_hyp_valid,
    input logic [59:0] slv_hyp_vel,
    input logic        slv_hyp_tag,
    input logic        slv_hyp_set_first,
    input logic        slv_hyp_eos,
    input logic        hyp_hyp_ready,
    input logic        slv_quot_valid,
    input logic [ 2:0] slv_quot_meta,
    input logic        slv_quot_drop,
    input logic        slv_quot_in_bound
);

  logic take;
  int   group_count;
  int   trial_count;

  assign take = slv_hyp_valid && hyp_hyp_ready;
  assign trial_count = 2 * reg_alias_k + 1;

  // Count the hypotheses of the current set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) group_count <= 0;
    else if (hyp_fit_start) group_count <= 0;
    else if (take && (slv_hyp_set_first || slv_hyp_eos)) group_count <= slv_hyp_eos ? 0 : 1;
    else if (take) group_count <= group_count + 1;
  end

  // A set gives none, one or 2K + 1 hypotheses
  a_set_count :
  assert property (@(posedge clk) disable iff (!rst_n)
        take && (slv_hyp_set_first || slv_hyp_eos) && group_count != 0 |->
            group_count == 1 || (reg_unfold_en && group_count == trial_count))
  else $error("hem_solver_chk: %0d hypotheses from one set in %m", group_count);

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

  // The quotient estimate needed at most one correction step
  a_quotient_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
        slv_quot_valid && slv_quot_meta[2:1] == 2'b00 && !slv_quot_drop |-> slv_quot_in_bound)
  else $error("hem_solver_chk: quotient estimate outside the correction range in %m");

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
    .reg_unfold_en    (reg_unfold_en),
    .reg_alias_k      (reg_alias_k),
    .slv_active       (slv_active),
    .slv_hyp_valid    (slv_hyp_valid),
    .slv_hyp_vel      (slv_hyp_vel),
    .slv_hyp_tag      (slv_hyp_tag),
    .slv_hyp_set_first(slv_hyp_set_first),
    .slv_hyp_eos      (slv_hyp_eos),
    .hyp_hyp_ready    (hyp_hyp_ready),
    .slv_quot_valid   (slv_z_valid[10]),
    .slv_quot_meta    (slv_z_meta[10]),
    .slv_quot_drop    (slv_z_drop[10]),
    .slv_quot_in_bound(slv_z10_in_bound)
);
