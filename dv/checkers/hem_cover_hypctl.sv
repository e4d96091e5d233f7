// Hypothesis controller cover points

module hem_cover_hypctl (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_prior_valid,
    input logic [8:0] reg_budget,
    input logic       hyp_fit_start,
    input logic       hyp_fit_stop,
    input logic       slv_hyp_valid,
    input logic       slv_hyp_eos,
    input logic       hyp_hyp_ready,
    input logic       hyp_batch_valid,
    input logic [3:0] hyp_batch_mask,
    input logic       scr_batch_ready,
    input logic       hyp_res_valid,
    input logic [7:0] hyp_res_flags,
    input logic [8:0] hyp_res_hyps,
    input logic       frm_commit,
    input logic       hyp_fit_take,
    input logic       hyp_lab_start,
    input logic       hyp_lab_skip,
    input logic       hyp_lab_relabel,
    input logic       hyp_ref_start,
    input logic       hyp_ref_run,
    input logic       ref_done,
    input logic       fus_vote_valid,
    input logic       fus_relabel_valid
);

  localparam int PRIOR_REJECTED = 1;
  localparam int SENSOR_MISSING = 3;

  logic       hyp_fire;
  logic       eos_fire;
  logic       batch_fire;
  logic [2:0] batch_size;
  logic [9:0] taken;
  logic [9:0] sent;
  logic [9:0] pending;
  logic       eos_seen;
  logic       fitted;
  logic       prior_rejected;

  assign hyp_fire = slv_hyp_valid && hyp_hyp_ready;
  assign eos_fire = hyp_fire && slv_hyp_eos;
  assign batch_fire = hyp_batch_valid && scr_batch_ready;
  assign batch_size = 3'(hyp_batch_mask[0]) + 3'(hyp_batch_mask[1]) + 3'(hyp_batch_mask[2]) + 3'(hyp_batch_mask[3]);

  // Count hypotheses taken and sent in batches over one fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= '0;
      sent <= '0;
      eos_seen <= 1'b0;
    end else if (hyp_fit_start) begin
      taken <= '0;
      sent <= '0;
      eos_seen <= 1'b0;
    end else begin
      if (hyp_fire && !slv_hyp_eos) taken <= taken + 10'd1;
      if (batch_fire) sent <= sent + 10'(batch_size);
      if (eos_fire) eos_seen <= 1'b1;
    end
  end

  assign pending = taken - sent;

  // How the fit ended
  c_early_stop : cover property (@(posedge clk) disable iff (!rst_n)
      hyp_fit_stop && !eos_seen && !eos_fire && sent != 10'(reg_budget) && sent != 10'd0);
  c_budget_exhausted : cover property (@(posedge clk) disable iff (!rst_n)
      hyp_fit_stop && sent == 10'(reg_budget));
  // Batches fill from the start of the fit, so the hypotheses left over a multiple of four form the last one
  c_supply_partial_batch : cover property (@(posedge clk) disable iff (!rst_n)
      eos_fire && pending[1:0] != 2'd0 && taken != 10'(reg_budget));
  c_supply_empty_batch : cover property (@(posedge clk) disable iff (!rst_n)
      eos_fire && pending[1:0] == 2'd0 && taken != 10'(reg_budget) && taken != 10'd0);

  // Prior and the tracker of the winner
  assign fitted = hyp_res_valid && !hyp_res_flags[SENSOR_MISSING] && hyp_res_hyps != 9'd0;
  assign prior_rejected = hyp_res_flags[PRIOR_REJECTED];

  // The winner comes from the in-envelope tracker exactly when the prior is accepted
  c_prior_accepted : cover property (@(posedge clk) disable iff (!rst_n)
      fitted && reg_prior_valid && !prior_rejected);
  c_prior_rejected : cover property (@(posedge clk) disable iff (!rst_n)
      fitted && reg_prior_valid && prior_rejected);
  c_winner_no_prior : cover property (@(posedge clk) disable iff (!rst_n) fitted && !reg_prior_valid);

  // The fit of the next sensor beside the refinement of the one before
  logic fitting;
  logic refining;
  logic label_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fitting <= 1'b0;
      refining <= 1'b0;
      label_due <= 1'b0;
    end else begin
      if (hyp_fit_start) fitting <= 1'b1;
      else if (hyp_fit_stop) fitting <= 1'b0;
      if (hyp_ref_start && hyp_ref_run) refining <= 1'b1;
      else if (ref_done) refining <= 1'b0;
      if (hyp_ref_start) label_due <= 1'b1;
      else if (hyp_lab_start) label_due <= 1'b0;
    end
  end

  c_fit_beside_refine : cover property (@(posedge clk) disable iff (!rst_n) fitting && refining);
  // The fit ends first, so its half waits for the back side before its release
  c_release_waits : cover property (@(posedge clk) disable iff (!rst_n) hyp_fit_stop && refining);

  // Relabel passes of the relabel set
  logic vote_seen;
  logic velocity_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_seen <= 1'b0;
      velocity_seen <= 1'b0;
    end else if (frm_commit) begin
      vote_seen <= 1'b0;
      velocity_seen <= 1'b0;
    end else begin
      if (fus_vote_valid) vote_seen <= 1'b1;
      if (fus_relabel_valid) velocity_seen <= 1'b1;
    end
  end

  c_relabel : cover property (@(posedge clk) disable iff (!rst_n)
      hyp_lab_start && hyp_lab_relabel && !hyp_lab_skip);
  c_relabel_skip : cover property (@(posedge clk) disable iff (!rst_n)
      hyp_lab_start && hyp_lab_relabel && hyp_lab_skip);
  // The vote comes before the last sensor's labels start, which still belong to its first pass
  c_vote_before_label : cover property (@(posedge clk) disable iff (!rst_n) fus_vote_valid && label_due);
  // The half is taken before fusion has the velocity, and its labels wait for it
  c_relabel_wait : cover property (@(posedge clk) disable iff (!rst_n)
      hyp_fit_take && vote_seen && !velocity_seen);

endmodule

bind hem_hypctl hem_cover_hypctl u_hem_cover_hypctl (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_prior_valid(reg_prior_valid),
    .reg_budget     (reg_budget),
    .hyp_fit_start  (hyp_fit_start),
    .hyp_fit_stop   (hyp_fit_stop),
    .slv_hyp_valid  (slv_hyp_valid),
    .slv_hyp_eos    (slv_hyp_eos),
    .hyp_hyp_ready  (hyp_hyp_ready),
    .hyp_batch_valid(hyp_batch_valid),
    .hyp_batch_mask (hyp_batch_mask),
    .scr_batch_ready(scr_batch_ready),
    .hyp_res_valid  (hyp_res_valid),
    .hyp_res_flags  (hyp_res_flags),
    .hyp_res_hyps   (hyp_res_hyps),
    .frm_commit     (frm_commit),
    .hyp_fit_take   (hyp_fit_take),
    .hyp_lab_start  (hyp_lab_start),
    .hyp_lab_skip   (hyp_lab_skip),
    .hyp_lab_relabel(hyp_lab_relabel),
    .hyp_ref_start  (hyp_ref_start),
    .hyp_ref_run    (hyp_ref_run),
    .ref_done       (ref_done),
    .fus_vote_valid (fus_vote_valid),
    .fus_relabel_valid(fus_relabel_valid)
);
