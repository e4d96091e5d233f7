// Fusion cover points

module hem_cover_fusion (
    input logic        clk,
    input logic        rst_n,
    input logic        frm_commit,
    input logic [ 2:0] reg_sensor_count,
    input logic        ref_done,
    input logic [ 2:0] ref_sensor,
    input logic        ref_usable,
    input logic        fus_done,
    input logic [31:0] fus_status,
    input logic [ 5:0] fus_misaligned,
    input logic [ 5:0] fus_mon_moved,
    input logic        fus_vote_valid,
    input logic [ 5:0] fus_vote_out,
    input logic        fus_dep_take,
    input logic        fus_dep_pitch,
    input logic [ 4:0] fus_dep_held,
    input logic        reg_prior_valid,
    input logic [ 5:0] fus_left_out,
    input logic [ 5:0] fus_low_set,
    input logic [ 5:0] fus_relabel_own,
    input logic [ 5:0] fus_usable,
    input logic [ 5:0] fus_fitted,
    input logic [ 5:0] fus_rejected,
    input logic [ 5:0] fus_confirmed,
    input logic        fus_vote_reject
);

  localparam int TWIST_VALID = 0;

  logic [5:0] usable;
  logic [5:0] updated;

  // Sensors usable in this frame and sensors whose average moved
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usable <= '0;
      updated <= '0;
    end else if (frm_commit) begin
      usable <= '0;
      updated <= '0;
    end else begin
      if (ref_done && ref_usable && ref_sensor < reg_sensor_count) usable[ref_sensor] <= 1'b1;
      updated <= updated | fus_mon_moved;
    end
  end

  // Twist solve
  c_fus_no_usable : cover property (@(posedge clk) disable iff (!rst_n) fus_done && !fus_status[TWIST_VALID]);
  c_fus_pivot_failed : cover property (@(posedge clk) disable iff (!rst_n)
      fus_done && fus_status[TWIST_VALID] && fus_status[20:16] != 5'd0);
  c_fus_misaligned : cover property (@(posedge clk) disable iff (!rst_n) fus_done && fus_misaligned != 6'd0);

  // Prior vote and relabel set
  c_fus_vote_left_out : cover property (@(posedge clk) disable iff (!rst_n) fus_vote_valid && fus_left_out != 6'd0);
  c_fus_vote_left_five : cover property (@(posedge clk) disable iff (!rst_n) fus_vote_valid && $countones(fus_vote_out) == 5);
  c_fus_relabel_left_turned : cover property (@(posedge clk) disable iff (!rst_n)
      fus_vote_valid && (fus_left_out & ~fus_vote_out) != 6'd0);
  c_fus_relabel_left_again : cover property (@(posedge clk) disable iff (!rst_n)
      fus_vote_valid && (fus_left_out & fus_vote_out) != 6'd0);
  c_fus_relabel_low_own : cover property (@(posedge clk) disable iff (!rst_n)
      fus_vote_valid && (fus_low_set & fus_relabel_own) != 6'd0);
  c_fus_relabel_low_predicted : cover property (@(posedge clk) disable iff (!rst_n)
      fus_vote_valid && (fus_low_set & ~fus_relabel_own) != 6'd0);
  c_fus_relabel_low_unconfirmed : cover property (@(posedge clk) disable iff (!rst_n)
      fus_vote_valid && reg_prior_valid && fus_status[TWIST_VALID] && fus_vote_reject
      && (fus_usable & fus_confirmed) == 6'd0 && (fus_fitted & ~fus_usable & ~fus_rejected) != 6'd0);

  // Dependence on a failed rate without a prior
  c_fus_dep_held : cover property (@(posedge clk) disable iff (!rst_n) fus_done && fus_dep_held != 5'd0);
  c_fus_dep_kept : cover property (@(posedge clk) disable iff (!rst_n) fus_done && fus_status[21]);
  c_fus_dep_pitch : cover property (@(posedge clk) disable iff (!rst_n) fus_dep_take && fus_dep_pitch);

  // Mount-yaw monitor
  c_monitor_update : cover property (@(posedge clk) disable iff (!rst_n) fus_done && updated != 6'd0);
  c_monitor_hold : cover property (@(posedge clk) disable iff (!rst_n) fus_done && (usable & ~updated) != 6'd0);

endmodule

bind hem_fusion hem_cover_fusion u_hem_cover_fusion (
    .clk             (clk),
    .rst_n           (rst_n),
    .frm_commit      (frm_commit),
    .reg_sensor_count(reg_sensor_count),
    .ref_done        (ref_done),
    .ref_sensor      (ref_sensor),
    .ref_usable      (ref_usable),
    .fus_done        (fus_done),
    .fus_status      (fus_status),
    .fus_misaligned  (fus_misaligned),
    .fus_mon_moved   (fus_mon_moved),
    .fus_vote_valid  (fus_vote_valid),
    .fus_vote_out    (fus_vote_out),
    .fus_dep_take    (fus_dep_take),
    .fus_dep_pitch   (fus_dep_pitch),
    .fus_dep_held    (fus_dep_held),
    .reg_prior_valid (reg_prior_valid),
    .fus_left_out    (u_seq.fus_left_out),
    .fus_low_set     (u_seq.fus_low_set),
    .fus_relabel_own (u_seq.fus_relabel_own),
    .fus_usable      (fus_usable),
    .fus_fitted      (u_seq.fus_fitted),
    .fus_rejected    (u_seq.fus_rejected),
    .fus_confirmed   (u_seq.fus_confirmed),
    .fus_vote_reject (u_seq.fus_vote_reject)
);
