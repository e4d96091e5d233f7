// Sampler checker

module hem_sampler_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  8:0] reg_budget,
    input logic         hyp_fit_start,
    input logic         hyp_fit_3d,
    input logic         hyp_fit_stop,
    input logic         smp_active,
    input logic         smp_3d,
    input logic [ 12:0] smp_accepted,
    input logic [ 10:0] smp_att_count,
    input logic [ 10:0] smp_limit,
    input logic         smp_cmp_valid,
    input logic         smp_rd_valid,
    input logic         smp_set_valid,
    input logic         smp_set_eos,
    input logic [ 10:0] smp_set_ordinal,
    input logic [ 35:0] smp_set_index,
    input logic [161:0] smp_set_u,
    input logic [ 47:0] smp_set_doppler,
    input logic         slv_set_ready,
    input logic         smp_marker_push,
    input logic         smp_out_empty
);

  logic [11:0] index0;
  logic [11:0] index1;
  logic [11:0] index2;
  logic        take;
  logic        fit_open;
  int          eos_count;
  int          pushed_count;
  int          sets_taken;
  int          reads_made;
  int          reads_max;

  assign index0 = smp_set_index[11:0];
  assign index1 = smp_set_index[23:12];
  assign index2 = smp_set_index[35:24];
  assign take   = smp_set_valid && slv_set_ready;

  // Count markers made and delivered per fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eos_count    <= 0;
      pushed_count <= 0;
      fit_open     <= 1'b0;
    end else if (hyp_fit_start || hyp_fit_stop) begin
      eos_count    <= 0;
      pushed_count <= 0;
      fit_open     <= hyp_fit_start;
    end else begin
      if (take && smp_set_eos) eos_count <= eos_count + 1;
      if (smp_marker_push) pushed_count <= pushed_count + 1;
    end
  end

  // Count sets and random reads in each fit, at most 4 BUDGET attempts of m reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sets_taken <= 0;
      reads_made <= 0;
      reads_max  <= 0;
    end else if (hyp_fit_start) begin
      sets_taken <= 0;
      reads_made <= 0;
      reads_max  <= 4 * (hyp_fit_3d ? 3 : 2) * int'(reg_budget);
    end else begin
      if (take && !smp_set_eos) sets_taken <= sets_taken + 1;
      if (smp_rd_valid) reads_made <= reads_made + 1;
    end
  end

  // Sets are numbered from 0 in each fit
  a_ordinal :
  assert property (@(posedge clk) disable iff (!rst_n)
        smp_set_valid && !smp_set_eos |-> int'(smp_set_ordinal) == sets_taken)
  else $error("hem_sampler_chk: set ordinal %0d, expected %0d in %m", $sampled(smp_set_ordinal), $sampled(sets_taken));

  a_reads_max :
  assert property (@(posedge clk) disable iff (!rst_n) reads_made <= reads_max)
  else $error("hem_sampler_chk: %0d random reads in a fit, limit %0d in %m", $sampled(reads_made), $sampled(reads_max));

  // Indices of a set are below A and distinct
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
        smp_set_valid && !smp_set_eos |->
            {1'b0, index0} < smp_accepted && {1'b0, index1} < smp_accepted &&
            (!smp_3d || {1'b0, index2} < smp_accepted))
  else $error("hem_sampler_chk: index not below A in %m");

  a_index_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
        smp_set_valid && !smp_set_eos |->
            index0 != index1 && (!smp_3d || (index2 != index0 && index2 != index1)))
  else $error("hem_sampler_chk: repeated index in a set in %m");

  // Attempts stay within four times the budget
  a_attempt_cap :
  assert property (@(posedge clk) disable iff (!rst_n) smp_att_count <= smp_limit)
  else $error("hem_sampler_chk: attempts above the cap in %m");

  // One marker per fit, and nothing after it
  a_one_marker :
  assert property (@(posedge clk) disable iff (!rst_n) eos_count <= 1)
  else $error("hem_sampler_chk: more than one end-of-supply marker in %m");

  // A fit ended by a start or stop has delivered exactly one marker, unless it was
  // cut short while the sampler still drew or still held undelivered sets
  a_marker_per_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_fit_start || hyp_fit_stop) && fit_open && pushed_count == 1 && smp_out_empty |->
            eos_count == 1)
  else $error("hem_sampler_chk: fit ended without its end-of-supply marker in %m");

  a_marker_made_once :
  assert property (@(posedge clk) disable iff (!rst_n) pushed_count <= 1)
  else $error("hem_sampler_chk: more than one end-of-supply marker made in %m");

  a_marker_delivered_only_if_made :
  assert property (@(posedge clk) disable iff (!rst_n) eos_count <= pushed_count)
  else $error("hem_sampler_chk: marker delivered that was not made in %m");

  a_nothing_after_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
        eos_count == 1 && !hyp_fit_start |-> !smp_set_valid)
  else $error("hem_sampler_chk: set after the end-of-supply marker in %m");

  // Held sets stay stable
  a_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
        smp_set_valid && !slv_set_ready && !hyp_fit_stop |=>
            smp_set_valid && $stable(
      smp_set_eos
  ) && $stable(
      smp_set_ordinal
  ) && $stable(
      smp_set_index
  ) && $stable(
      smp_set_u
  ) && $stable(
      smp_set_doppler
  ))
  else $error("hem_sampler_chk: set changed while held in %m");

  // No store request or set outside a fit
  a_quiet_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
        !smp_active |-> !smp_cmp_valid && !smp_rd_valid && !smp_set_valid)
  else $error("hem_sampler_chk: activity outside a fit in %m");

  c_marker :
  cover property (@(posedge clk) disable iff (!rst_n) take && smp_set_eos);
  c_cap_reached :
  cover property (@(posedge clk) disable iff (!rst_n) smp_att_count == smp_limit && smp_limit != 0);

endmodule

bind hem_sampler hem_sampler_chk u_hem_sampler_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_budget     (reg_budget),
    .hyp_fit_start  (hyp_fit_start),
    .hyp_fit_3d     (hyp_fit_3d),
    .hyp_fit_stop   (hyp_fit_stop),
    .smp_active     (smp_active),
    .smp_3d         (smp_3d),
    .smp_accepted   (smp_accepted),
    .smp_att_count  (smp_att_count),
    .smp_limit      (smp_limit),
    .smp_cmp_valid  (smp_cmp_valid),
    .smp_rd_valid   (smp_rd_valid),
    .smp_set_valid  (smp_set_valid),
    .smp_set_eos    (smp_set_eos),
    .smp_set_ordinal(smp_set_ordinal),
    .smp_set_index  (smp_set_index),
    .smp_set_u      (smp_set_u),
    .smp_set_doppler(smp_set_doppler),
    .slv_set_ready  (slv_set_ready),
    .smp_marker_push(smp_push && smp_x2_eos),
    .smp_out_empty  (smp_out_empty)
);
