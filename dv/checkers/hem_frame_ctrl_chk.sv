// Frame controller checker

module hem_frame_ctrl_chk #(
    parameter int S = 6
) (
    input logic            clk,
    input logic            rst_n,
    input logic            reg_start,
    input logic            reg_start_busy,
    input logic            frm_commit,
    input logic            frm_busy,
    input logic            frm_setup_start,
    input logic            frm_cal_hold,
    input logic            cal_busy,
    input logic            frm_desc_start,
    input logic            frm_ego_valid,
    input logic            frm_done,
    input logic            frm_err_busy,
    input logic            frm_err_config,
    input logic [S*28-1:0] frm_wrap_recip,
    input logic            dcu_setup_done,
    input logic            dma_desc_done,
    input logic            dma_ego_done,
    input logic            dma_wr_idle,
    input logic            lab_done,
    input logic            fus_done,
    input logic            fus_vote_valid,
    input logic [   S-1:0] fus_vote_out,
    input logic [     2:0] reg_sensor_count
);

  int labs_done;
  int labs_due;
  bit vote_seen;
  bit setup_seen;
  bit dcu_seen;
  bit desc_seen;
  bit ego_seen;
  bit fus_seen;
  bit desc_done_seen;
  bit ego_answered;

  // Track the frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      labs_done  <= 0;
      labs_due   <= 0;
      vote_seen  <= 1'b0;
      setup_seen <= 1'b0;
      dcu_seen   <= 1'b0;
      desc_seen  <= 1'b0;
      ego_seen   <= 1'b0;
      fus_seen   <= 1'b0;
      desc_done_seen <= 1'b0;
      ego_answered <= 1'b0;
    end else if (frm_commit) begin
      labs_done  <= 0;
      labs_due   <= 0;
      vote_seen  <= 1'b0;
      setup_seen <= 1'b0;
      dcu_seen   <= 1'b0;
      desc_seen  <= 1'b0;
      ego_seen   <= 1'b0;
      fus_seen   <= 1'b0;
      desc_done_seen <= 1'b0;
      ego_answered <= 1'b0;
    end else begin
      if (dma_desc_done) desc_done_seen <= 1'b1;
      if (dma_ego_done) ego_answered <= 1'b1;
      if (fus_done) fus_seen <= 1'b1;
      if (lab_done) labs_done <= labs_done + 1;
      if (fus_vote_valid) begin
        vote_seen <= 1'b1;
        labs_due  <= int'(reg_sensor_count) + $countones(fus_vote_out);
      end
      if (frm_setup_start) setup_seen <= 1'b1;
      if (dcu_setup_done) dcu_seen <= 1'b1;
      if (frm_desc_start) desc_seen <= 1'b1;
      if (frm_ego_valid) ego_seen <= 1'b1;
    end
  end

  // Commit only from idle
  a_commit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frm_commit |-> !$past(frm_busy) && frm_busy)
  else $error("hem_frame_ctrl_chk: commit while busy in %m");

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) frm_commit |=> !frm_commit)
  else $error("hem_frame_ctrl_chk: commit longer than one cycle in %m");

  // Judge a START by the busy flag of its access cycle, one cycle before reg_start
  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
        reg_start && $past(frm_busy) |=> frm_err_busy && !frm_commit && !frm_err_config)
  else $error("hem_frame_ctrl_chk: START in a busy access cycle not ignored in %m");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
        reg_start && !$past(frm_busy) && !frm_busy |=> !frm_err_busy)
  else $error("hem_frame_ctrl_chk: START in an idle access cycle counted as busy in %m");

  // Ignore a START whose access meets frame done
  a_start_at_done :
  assert property (@(posedge clk) disable iff (!rst_n)
        reg_start && $past(frm_done) |=> frm_err_busy && !frm_commit)
  else $error("hem_frame_ctrl_chk: START in the frame-done cycle accepted in %m");

  // START outcomes are exclusive
  a_start_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {frm_commit, frm_err_busy, frm_err_config}
  ))
  else $error("hem_frame_ctrl_chk: more than one START outcome in %m");

  // Setup follows commit by one cycle, or the end of a calibration step after it
  a_setup_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
        (frm_commit || frm_cal_hold) && !cal_busy |=> frm_setup_start && !frm_cal_hold)
  else $error("hem_frame_ctrl_chk: setup did not follow commit in %m");

  a_setup_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        (frm_commit || frm_cal_hold) && cal_busy |=> frm_cal_hold && !frm_setup_start)
  else $error("hem_frame_ctrl_chk: setup not held for the calibration step in %m");

  a_setup_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
        frm_setup_start |-> $past((frm_commit || frm_cal_hold) && !cal_busy))
  else $error("hem_frame_ctrl_chk: setup without commit in %m");

  a_hold_cause :
  assert property (@(posedge clk) disable iff (!rst_n) frm_cal_hold |-> $past(frm_commit || frm_cal_hold))
  else $error("hem_frame_ctrl_chk: setup held without commit in %m");

  // Descriptor read only after the setup
  a_desc_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
        frm_desc_start |-> setup_seen && dcu_seen && !desc_seen && frm_busy)
  else $error("hem_frame_ctrl_chk: descriptor start before the setup in %m");

  // Reciprocals stay stable through the frame
  a_recip_stable :
  assert property (@(posedge clk) disable iff (!rst_n) desc_seen && !frm_commit |-> $stable(
      frm_wrap_recip
  ))
  else $error("hem_frame_ctrl_chk: wrap reciprocals changed during the frame in %m");

  // Ego record only after every sensor and every relabel pass is labeled and written
  a_ego_after_labels :
  assert property (@(posedge clk) disable iff (!rst_n)
        frm_ego_valid |-> desc_seen && !ego_seen && vote_seen && labs_done == labs_due
        && dma_wr_idle && fus_seen)
  else $error("hem_frame_ctrl_chk: ego record before the labels or the twist in %m");

  // Frame done only after the ego response
  a_done_after_ego :
  assert property (@(posedge clk) disable iff (!rst_n) frm_done |-> ego_seen && $past(
      dma_ego_done
  ) && frm_busy)
  else $error("hem_frame_ctrl_chk: frame done without the ego response in %m");

  a_busy_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(frm_busy) |-> $past(frm_done))
  else $error("hem_frame_ctrl_chk: busy fell without frame done in %m");

  // Neighbours: START judged one cycle ahead, hand-overs once per frame and in their phase
  a_start_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
        reg_start |-> reg_start_busy == $past(frm_busy) && !$past(reg_start))
  else $error("hem_frame_ctrl_chk: START busy flag disagrees with its access cycle in %m");

  a_start_busy_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_start_busy |-> reg_start)
  else $error("hem_frame_ctrl_chk: busy flag without START in %m");

  a_count_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
        !$past(frm_commit) |-> $stable(reg_sensor_count) && reg_sensor_count >= 3'd1 && reg_sensor_count <= 3'd6)
  else $error("hem_frame_ctrl_chk: sensor count %0d changed or out of range in %m", reg_sensor_count);

  a_dcu_once :
  assert property (@(posedge clk) disable iff (!rst_n) dcu_setup_done |-> setup_seen && !dcu_seen && !frm_commit)
  else $error("hem_frame_ctrl_chk: DCU setup done outside the setup in %m");

  a_desc_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) dma_desc_done |-> desc_seen && !desc_done_seen && !frm_commit)
  else $error("hem_frame_ctrl_chk: descriptor done outside the frame or repeated in %m");

  a_fus_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) fus_done |-> desc_seen && !fus_seen && vote_seen && !frm_commit)
  else $error("hem_frame_ctrl_chk: fusion done outside the frame, before the vote or repeated in %m");

  a_vote_once :
  assert property (@(posedge clk) disable iff (!rst_n)
        fus_vote_valid |-> desc_seen && !vote_seen && !fus_seen && !frm_commit
        && (fus_vote_out >> reg_sensor_count) == '0)
  else $error("hem_frame_ctrl_chk: vote outside the frame, repeated or naming sensors %b in %m", fus_vote_out);

  // Relabel passes label after the vote only
  a_lab_done_count :
  assert property (@(posedge clk) disable iff (!rst_n)
        lab_done |-> desc_seen && (labs_done < int'(reg_sensor_count) || (vote_seen && labs_done < labs_due))
        && !frm_commit)
  else $error("hem_frame_ctrl_chk: labeler done outside the frame or past the sensor count in %m");

  a_ego_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) dma_ego_done |-> ego_seen && !ego_answered && !frm_commit)
  else $error("hem_frame_ctrl_chk: ego write answered twice or before its request in %m");

endmodule

bind hem_frame_ctrl hem_frame_ctrl_inv u_hem_frame_ctrl_inv (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_start       (reg_start),
    .reg_sensor_count(reg_sensor_count),
    .dcu_setup_done  (dcu_setup_done),
    .dma_desc_done   (dma_desc_done),
    .dma_wr_idle     (dma_wr_idle),
    .dma_ego_done    (dma_ego_done),
    .lab_done        (lab_done),
    .fus_done        (fus_done),
    .fus_vote_valid  (fus_vote_valid),
    .fus_vote_out    (fus_vote_out),
    .gnd_active      (gnd_active),
    .gnd_rec_en      (gnd_rec_en),
    .gnd_fused_done  (gnd_fused_done),
    .dma_gnd_bresp   (dma_gnd_bresp),
    .frm_commit      (frm_commit),
    .frm_busy        (frm_busy),
    .frm_setup_start (frm_setup_start),
    .frm_cal_hold    (frm_cal_hold),
    .frm_desc_start  (frm_desc_start),
    .frm_ego_valid   (frm_ego_valid),
    .frm_done        (frm_done),
    .frm_state       (frm_state),
    .frm_dcu_ready   (frm_dcu_ready),
    .frm_desc_seen   (frm_desc_seen),
    .frm_fus_seen    (frm_fus_seen),
    .frm_lab_count   (frm_lab_count),
    .frm_vote_seen   (frm_vote_seen),
    .frm_lab_total   (frm_lab_total),
    .frm_gnd_fused_seen(frm_gnd_fused_seen),
    .frm_gnd_rec_seen(frm_gnd_rec_seen),
    .frm_div_run     (frm_div_run),
    .frm_div_ready   (frm_div_ready),
    .frm_div_sensor  (frm_div_sensor),
    .frm_div_step    (frm_div_step)
);

bind hem_frame_ctrl hem_frame_ctrl_chk #(
    .S(S)
) u_hem_frame_ctrl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_start       (reg_start),
    .reg_start_busy  (reg_start_busy),
    .frm_commit      (frm_commit),
    .frm_busy        (frm_busy),
    .frm_setup_start (frm_setup_start),
    .frm_cal_hold    (frm_cal_hold),
    .cal_busy        (cal_busy),
    .frm_desc_start  (frm_desc_start),
    .frm_ego_valid   (frm_ego_valid),
    .frm_done        (frm_done),
    .frm_err_busy    (frm_err_busy),
    .frm_err_config  (frm_err_config),
    .frm_wrap_recip  (frm_wrap_recip),
    .dcu_setup_done  (dcu_setup_done),
    .dma_desc_done   (dma_desc_done),
    .dma_ego_done    (dma_ego_done),
    .dma_wr_idle     (dma_wr_idle),
    .lab_done        (lab_done),
    .fus_done        (fus_done),
    .fus_vote_valid  (fus_vote_valid),
    .fus_vote_out    (fus_vote_out),
    .reg_sensor_count(reg_sensor_count)
);
