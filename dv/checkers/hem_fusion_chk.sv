// Fusion checker

module hem_fusion_chk #(
    parameter int S = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic             frm_commit,
    input logic [      2:0] reg_sensor_count,
    input logic             reg_prior_valid,
    input logic             ref_done,
    input logic [      2:0] ref_sensor,
    input logic             ref_usable,
    input logic             hyp_ref_prior_rej,
    input logic             hyp_ref_prior_conf,
    input logic             hyp_ref_best_valid,
    input logic [     59:0] hyp_ref_best_vel,
    input logic             reg_mode_3d,
    input logic             fus_vote_valid,
    input logic [    S-1:0] fus_vote_out,
    input logic             fus_relabel_valid,
    input logic [ S*60-1:0] fus_relabel_vel,
    input logic             fus_done,
    input logic [ 5*32-1:0] fus_twist,
    input logic [15*32-1:0] fus_cov,
    input logic [     31:0] fus_status,
    input logic             fus_degenerate,
    input logic [    S-1:0] fus_misaligned,
    input logic [ S*16-1:0] fus_yaw_err,
    input logic [15*41-1:0] fus_kf_info,
    input logic [ 5*41-1:0] fus_kf_infovec,
    input logic [      4:0] fus_kf_held,
    input logic [      4:0] fus_kf_failed,
    input logic [S*123-1:0] fus_cal_pred,
    input logic [  S*2-1:0] fus_cal_kind,
    input logic [    S-1:0] fus_cal_vert,
    input logic             fus_ldl_start,
    input logic             fus_ldl_ready,
    input logic             fus_ldl_done,
    input logic             fus_ldl_inverse,
    input logic             fus_ldl_reject,
    input logic             fus_acc_start,
    input logic [      2:0] fus_acc_sensor,
    input logic             fus_acc_bank,
    input logic             fus_acc_reject,
    input logic [      4:0] fus_held,
    input logic             fus_mon_prior,
    input logic [    S-1:0] fus_usable,
    input logic             fus_mon_run,
    input logic             fus_mon_update,
    input logic             fus_mon_write,
    input logic [      2:0] fus_mon_sensor,
    input logic             fus_mon_busy,
    input logic [      2:0] fus_mon_suspect,
    input logic [      4:0] fus_dep_held,
    input logic [      4:0] fus_dep_kept,
    input logic [    S-1:0] fus_relabel_own,
    input logic [      4:0] fus_state
);

  localparam logic [4:0] ST_IDLE = 5'd0;
  localparam logic [4:0] ST_FUSE_ADD = 5'd4;
  localparam logic [4:0] ST_POST = 5'd11;
  localparam logic [4:0] ST_RECIP = 5'd12;
  localparam logic [4:0] ST_NEXT = 5'd13;
  localparam logic [4:0] ST_SUSPECT = 5'd17;

  int refs_seen;
  bit done_seen;
  bit solving;
  int solves;
  logic [S-1:0] written;
  int usable_count;
  bit references_held;
  logic [S-1:0] vote_usable;
  logic [S-1:0] vote_rejected;
  logic [S-1:0] vote_confirmed;
  logic [S-1:0] vote_fitted;
  logic [S*60-1:0] vote_best_vel;
  logic [S-1:0] left_out;
  logic [S-1:0] prior_labeled;
  logic [S-1:0] summed_keep;
  logic [S-1:0] summed_reject;
  logic [S-1:0] twist_members;
  int reject_count;
  int confirm_count;
  int member_count;
  bit vote_reject;
  bit vote_seen;
  bit relabel_seen;
  bit twist_solved;

  // Count the usable sensors
  always_comb begin
    usable_count = 0;
    for (int s = 0; s < S; s++) usable_count += int'(fus_usable[s]);
  end

  // Count the prior vote from the hand-overs
  always_comb begin
    reject_count  = 0;
    confirm_count = 0;
    for (int s = 0; s < S; s++) begin
      reject_count += int'(vote_usable[s] && vote_rejected[s]);
      confirm_count += int'(vote_usable[s] && vote_confirmed[s]);
    end
    vote_reject   = reject_count > 2 * confirm_count;
    twist_members = vote_usable & (vote_reject ? vote_rejected : ~vote_rejected);
    member_count  = 0;
    for (int s = 0; s < S; s++) member_count += int'(twist_members[s]);
  end

  // Candidates of the relabel set: O, and L beside a twist that has a sensor and is not an unconfirmed reject group's
  always_comb begin
    left_out = vote_usable & ~twist_members;
    prior_labeled = '0;
    if (reg_prior_valid && member_count != 0 && (!vote_reject || confirm_count != 0)) begin
      prior_labeled = vote_fitted & ~vote_usable & ~vote_rejected;
    end
  end

  // Note each sensor's vote and the twist sum it entered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_usable    <= '0;
      vote_rejected  <= '0;
      vote_confirmed <= '0;
      vote_fitted    <= '0;
      vote_best_vel  <= '0;
      summed_keep    <= '0;
      summed_reject  <= '0;
    end else if (frm_commit) begin
      vote_usable    <= '0;
      vote_rejected  <= '0;
      vote_confirmed <= '0;
      vote_fitted    <= '0;
      summed_keep    <= '0;
      summed_reject  <= '0;
    end else begin
      if (ref_done && ref_sensor < reg_sensor_count) begin
        vote_usable[ref_sensor]    <= ref_usable;
        vote_rejected[ref_sensor]  <= hyp_ref_prior_rej;
        vote_confirmed[ref_sensor] <= hyp_ref_prior_conf;
        vote_fitted[ref_sensor]    <= hyp_ref_best_valid;
        vote_best_vel[60*ref_sensor+:60] <= hyp_ref_best_vel;
      end
      if (fus_acc_start && fus_state == ST_FUSE_ADD) begin
        if (fus_acc_reject) summed_reject[fus_acc_sensor] <= 1'b1;
        else summed_keep[fus_acc_sensor] <= 1'b1;
      end
    end
  end

  // Track the frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refs_seen <= 0;
      done_seen <= 1'b0;
      solving   <= 1'b0;
      solves    <= 0;
      written   <= '0;
      vote_seen <= 1'b0;
      relabel_seen <= 1'b0;
      twist_solved <= 1'b0;
    end else if (frm_commit) begin
      refs_seen <= 0;
      done_seen <= 1'b0;
      solves    <= 0;
      written   <= '0;
      vote_seen <= 1'b0;
      relabel_seen <= 1'b0;
      twist_solved <= 1'b0;
    end else begin
      if (fus_vote_valid) vote_seen <= 1'b1;
      if (fus_relabel_valid) relabel_seen <= 1'b1;
      if (fus_ldl_done && fus_ldl_inverse) twist_solved <= 1'b1;
      if (ref_done && ref_sensor < reg_sensor_count) refs_seen <= refs_seen + 1;
      if (fus_done) done_seen <= 1'b1;
      if (fus_ldl_start) solving <= 1'b1;
      else if (fus_ldl_done) solving <= 1'b0;
      if (fus_ldl_start) solves <= solves + 1;
      if (fus_mon_update && fus_mon_write) written[fus_mon_sensor] <= 1'b1;
    end
  end

  // The calibration references hold from fus_done to the next frame's first refiner result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) references_held <= 1'b0;
    else if (fus_done) references_held <= 1'b1;
    else if (ref_done) references_held <= 1'b0;
  end

  a_references_stable :
  assert property (@(posedge clk) disable iff (!rst_n) references_held |-> $stable(
      fus_cal_pred
  ) && $stable(
      fus_cal_kind
  ) && $stable(
      fus_cal_vert
  ))
  else $error("hem_fusion_chk: references changed before the next accumulation in %m");

  // A reference without a kind is zero, and only a reference from sensors is vertical
  for (genvar s = 0; s < S; s++) begin : g_reference
    a_reference_kind :
    assert property (@(posedge clk) disable iff (!rst_n) fus_done |->
        fus_cal_kind[2*s+:2] != 2'd3
        && (fus_cal_kind[2*s+:2] != 2'd0 || (fus_cal_pred[123*s+:123] == '0 && !fus_cal_vert[s]))
        && (!fus_cal_vert[s] || fus_cal_kind[2*s+:2] == 2'd1))
    else $error("hem_fusion_chk: reference of sensor %0d malformed in %m", s);
  end

  // Each usable sensor enters the sum of its own group, once, and a confirming sensor keeps the prior
  a_group_sum :
  assert property (@(posedge clk) disable iff (!rst_n) fus_acc_start && fus_state == ST_FUSE_ADD |->
      !fus_acc_bank && vote_usable[fus_acc_sensor] && fus_acc_reject == vote_rejected[fus_acc_sensor]
      && !summed_keep[fus_acc_sensor] && !summed_reject[fus_acc_sensor])
  else $error("hem_fusion_chk: sensor %0d summed into the wrong group in %m", fus_acc_sensor);

  a_confirm_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) (vote_confirmed & vote_rejected) == '0)
  else $error("hem_fusion_chk: a sensor both confirms and rejects the prior in %m");

  a_monitor_sum :
  assert property (@(posedge clk) disable iff (!rst_n) fus_acc_start && fus_state != ST_FUSE_ADD |->
      !fus_acc_reject)
  else $error("hem_fusion_chk: monitor sum written to the reject group in %m");

  // The twist is solved from exactly one group, the one the vote chose
  a_twist_group :
  assert property (@(posedge clk) disable iff (!rst_n) fus_ldl_start && fus_ldl_inverse |->
      fus_ldl_reject == vote_reject && summed_keep == (vote_usable & ~vote_rejected)
      && summed_reject == (vote_usable & vote_rejected))
  else
    $error(
        "hem_fusion_chk: twist group wrong, reject %0d confirm %0d, keep sums %b, reject sums %b in %m",
        reject_count, confirm_count, summed_keep, summed_reject
    );

  a_monitor_group :
  assert property (@(posedge clk) disable iff (!rst_n) fus_ldl_start && !fus_ldl_inverse |->
      !fus_ldl_reject)
  else $error("hem_fusion_chk: monitor solve read the reject group in %m");

  a_twist_count :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |->
      fus_status[14:12] == 3'(member_count) && fus_status[0] == (member_count != 0))
  else $error("hem_fusion_chk: TWIST_STATUS counts %0d sensors, the vote chose %0d in %m",
              fus_status[14:12], member_count);

  // One fus_done per frame, after the last refiner result
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |-> !done_seen && !frm_commit)
  else $error("hem_fusion_chk: second fus_done in a frame in %m");

  a_done_after_refs :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |-> refs_seen == int'(reg_sensor_count))
  else $error("hem_fusion_chk: fus_done before the last ref_done in %m");

  a_no_ref_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) ref_done |-> !done_seen)
  else $error("hem_fusion_chk: ref_done after fus_done in %m");

  // Results stay put from fus_done to the next commit
  a_results_stable :
  assert property (@(posedge clk) disable iff (!rst_n) done_seen && !frm_commit |-> $stable(
      fus_twist
  ) && $stable(
      fus_cov
  ) && $stable(
      fus_status
  ) && $stable(
      fus_degenerate
  ) && $stable(
      fus_misaligned
  ) && $stable(
      fus_kf_info
  ) && $stable(
      fus_kf_infovec
  ) && $stable(
      fus_kf_held
  ) && $stable(
      fus_kf_failed
  ))
  else $error("hem_fusion_chk: results changed before the next commit in %m");

  // The filter's copy of the twist solve and the dependence test give the states of TWIST_STATUS
  a_kf_status :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |->
      fus_status[20:16] == (fus_kf_failed | fus_dep_held | (fus_status[1] ? fus_kf_held : 5'b00000))
      && fus_status[21] == (fus_dep_kept != 5'b00000))
  else $error("hem_fusion_chk: filter copy of the twist solve disagrees with TWIST_STATUS in %m");

  // The dependence test acts only without a prior, holds only vy, vz and pitch rate, and keeps vx and yaw rate
  a_dependence :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |->
      (fus_dep_held & 5'b01001) == 5'b00000 && (fus_dep_kept & 5'b10110) == 5'b00000
      && (!reg_prior_valid || (fus_dep_held | fus_dep_kept) == 5'b00000)
      && ((fus_dep_held | fus_dep_kept) & (fus_kf_failed | fus_kf_held)) == 5'b00000
      && ((fus_dep_held | fus_dep_kept) == 5'b00000 || (fus_kf_failed & 5'b11000) != 5'b00000))
  else $error("hem_fusion_chk: dependence test held %b and kept %b in %m", fus_dep_held, fus_dep_kept);

  // The relabel set and its velocities come once per frame, together, after the twist solve and before the monitor
  a_vote_with_relabel :
  assert property (@(posedge clk) disable iff (!rst_n) fus_vote_valid == fus_relabel_valid)
  else $error("hem_fusion_chk: vote and relabel velocities in different cycles in %m");

  a_relabel_once :
  assert property (@(posedge clk) disable iff (!rst_n) fus_relabel_valid |->
      !relabel_seen && !frm_commit && refs_seen == int'(reg_sensor_count) && twist_solved && solves == 1
      && !solving && !done_seen)
  else $error("hem_fusion_chk: relabel set out of turn in %m");

  a_relabel_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |-> relabel_seen)
  else $error("hem_fusion_chk: fus_done without the relabel set in %m");

  a_monitor_after_relabel :
  assert property (@(posedge clk) disable iff (!rst_n) (fus_ldl_start && !fus_ldl_inverse) || fus_mon_update |->
      relabel_seen)
  else $error("hem_fusion_chk: monitor step before the relabel set in %m");

  // S lies within O and L and holds every sensor of L, whose velocity is the prediction or its own bundle
  a_relabel_set :
  assert property (@(posedge clk) disable iff (!rst_n) fus_vote_valid |->
      (fus_vote_out & ~(left_out | prior_labeled)) == '0 && (prior_labeled & ~fus_vote_out) == '0)
  else $error("hem_fusion_chk: relabel set %b outside O %b and L %b in %m", fus_vote_out, left_out, prior_labeled);

  for (genvar s = 0; s < S; s++) begin : g_relabel
    a_relabel_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !fus_vote_out[s] |-> fus_relabel_vel[60*s+:60] == '0)
    else $error("hem_fusion_chk: relabel velocity of sensor %0d outside the relabel set in %m", s);

    a_relabel_flat :
    assert property (@(posedge clk) disable iff (!rst_n) !reg_mode_3d && !fus_relabel_own[s] |->
        fus_relabel_vel[60*s+40+:20] == '0)
    else $error("hem_fusion_chk: relabel vz of sensor %0d in 2-D mode in %m", s);

    a_relabel_own :
    assert property (@(posedge clk) disable iff (!rst_n) fus_vote_valid && fus_relabel_own[s] |->
        prior_labeled[s] && fus_vote_out[s] && fus_relabel_vel[60*s+:60] == vote_best_vel[60*s+:60])
    else $error("hem_fusion_chk: sensor %0d labeled against a velocity other than its best hypothesis in %m", s);
  end

  // The set reads zero until its pulse and then holds to the next commit, as do the velocities
  a_vote_window :
  assert property (@(posedge clk) disable iff (!rst_n) !vote_seen && !fus_vote_valid |->
      fus_vote_out == '0 && fus_relabel_vel == '0)
  else $error("hem_fusion_chk: relabel set or velocities before their pulse in %m");

  a_vote_stable :
  assert property (@(posedge clk) disable iff (!rst_n) vote_seen && !frm_commit |-> $stable(fus_vote_out))
  else $error("hem_fusion_chk: relabel set changed before the next commit in %m");

  a_relabel_stable :
  assert property (@(posedge clk) disable iff (!rst_n) relabel_seen && !frm_commit |-> $stable(fus_relabel_vel))
  else $error("hem_fusion_chk: relabel velocities changed before the next commit in %m");

  a_vote_status :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |->
      fus_status[29:24] == fus_vote_out && fus_status[7:2] == left_out)
  else $error("hem_fusion_chk: TWIST_STATUS bits 29:24 or 7:2 differ from S or O in %m");

  // The yaw read-outs change only with fus_done or two cycles after a commit
  a_yaw_err_changes :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      fus_yaw_err
  ) |-> fus_done || $past(
      frm_commit, 2
  ))
  else $error("hem_fusion_chk: yaw read-out changed outside its update points in %m");

  // A commit finds fusion idle
  a_commit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frm_commit |-> fus_state == ST_IDLE && !solving)
  else $error("hem_fusion_chk: commit while fusion runs in %m");

  // Solves start only on a ready engine, one at a time
  a_ldl_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fus_ldl_start |-> fus_ldl_ready && !solving)
  else $error("hem_fusion_chk: solve started while the engine was busy in %m");

  // The input mask holds vz and pitch rate together, and stays put during a solve
  a_held_pair :
  assert property (@(posedge clk) disable iff (!rst_n) fus_held == 5'b00000 || fus_held == 5'b10100)
  else $error("hem_fusion_chk: input mask other than none or vz with pitch rate in %m");

  a_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n) solving |-> $stable(fus_held))
  else $error("hem_fusion_chk: input mask changed during a solve in %m");

  // DEGENERATE flags exactly the states that hold their fallback, never vz or pitch rate in 2-D
  a_degenerate_status :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |->
      fus_degenerate == (fus_status[20:16] != 5'b00000))
  else $error("hem_fusion_chk: DEGENERATE disagrees with TWIST_STATUS in %m");

  a_flat_status :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done && !fus_status[1] |->
      !fus_status[18] && !fus_status[20])
  else $error("hem_fusion_chk: vz or pitch rate flagged in 2-D mode in %m");

  // The prior replaces the twist only for a monitor prediction
  a_prior_in_monitor :
  assert property (@(posedge clk) disable iff (!rst_n) fus_mon_prior |->
      reg_prior_valid && fus_state inside {ST_POST, ST_RECIP, ST_NEXT})
  else $error("hem_fusion_chk: prior twist selected outside a monitor prediction in %m");

  // The monitor runs with a usable sensor and either a prior or four usable sensors
  a_monitor_run :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |->
      fus_mon_run == (usable_count > 0 && (reg_prior_valid || usable_count >= 4)))
  else $error("hem_fusion_chk: monitor run condition wrong in %m");

  // Every usable sensor's average is written exactly once in a frame whose monitor runs
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) fus_mon_update && fus_mon_write |->
      fus_mon_run && fus_usable[fus_mon_sensor] && !written[fus_mon_sensor])
  else $error("hem_fusion_chk: average written twice or for a sensor that is not usable in %m");

  a_written_all :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |->
      written == (fus_mon_run ? fus_usable : '0))
  else $error("hem_fusion_chk: a usable sensor's average was not written in %m");

  // The suspect is a usable sensor
  a_suspect_usable :
  assert property (@(posedge clk) disable iff (!rst_n) fus_state == ST_SUSPECT && !fus_mon_busy |->
      fus_usable[fus_mon_suspect])
  else $error("hem_fusion_chk: suspect is not a usable sensor in %m");

  // One solve for the twist, one per pair of usable sensors and one for the suspect
  a_solve_count :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |->
      solves == (fus_mon_run ? 2 + usable_count * (usable_count - 1) / 2 : 1))
  else
    $error(
        "hem_fusion_chk: %0d solves in a frame with %0d usable sensors in %m", solves, usable_count
    );

endmodule

bind hem_fusion hem_fusion_chk #(
    .S(S)
) u_hem_fusion_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .frm_commit      (frm_commit),
    .reg_sensor_count(reg_sensor_count),
    .reg_prior_valid (reg_prior_valid),
    .ref_done        (ref_done),
    .ref_sensor      (ref_sensor),
    .ref_usable      (ref_usable),
    .hyp_ref_prior_rej(hyp_ref_prior_rej),
    .hyp_ref_prior_conf(hyp_ref_prior_conf),
    .hyp_ref_best_valid(hyp_ref_best_valid),
    .hyp_ref_best_vel(hyp_ref_best_vel),
    .reg_mode_3d     (reg_mode_3d),
    .fus_vote_valid  (fus_vote_valid),
    .fus_vote_out    (fus_vote_out),
    .fus_relabel_valid(fus_relabel_valid),
    .fus_relabel_vel (fus_relabel_vel),
    .fus_done        (fus_done),
    .fus_twist       (fus_twist),
    .fus_cov         (fus_cov),
    .fus_status      (fus_status),
    .fus_degenerate  (fus_degenerate),
    .fus_misaligned  (fus_misaligned),
    .fus_yaw_err     (fus_yaw_err),
    .fus_kf_info     (fus_kf_info),
    .fus_kf_infovec  (fus_kf_infovec),
    .fus_kf_held     (fus_kf_held),
    .fus_kf_failed   (fus_kf_failed),
    .fus_cal_pred    (fus_cal_pred),
    .fus_cal_kind    (fus_cal_kind),
    .fus_cal_vert    (fus_cal_vert),
    .fus_ldl_start   (fus_ldl_start),
    .fus_ldl_ready   (fus_ldl_ready),
    .fus_ldl_done    (fus_ldl_done),
    .fus_ldl_inverse (fus_ldl_inverse),
    .fus_ldl_reject  (fus_ldl_reject),
    .fus_acc_start   (fus_acc_start),
    .fus_acc_sensor  (fus_acc_sensor),
    .fus_acc_bank    (fus_acc_bank),
    .fus_acc_reject  (fus_acc_reject),
    .fus_held        (fus_held),
    .fus_mon_prior   (fus_mon_prior),
    .fus_usable      (fus_usable),
    .fus_mon_run     (fus_mon_run),
    .fus_mon_update  (fus_mon_update),
    .fus_mon_write   (fus_mon_write),
    .fus_mon_sensor  (fus_mon_sensor),
    .fus_mon_busy    (fus_mon_busy),
    .fus_mon_suspect (fus_mon_suspect),
    .fus_dep_held    (fus_dep_held),
    .fus_dep_kept    (fus_dep_kept),
    .fus_relabel_own (u_seq.fus_relabel_own),
    .fus_state       (u_seq.fus_state)
);
