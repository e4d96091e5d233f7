// Mount autocalibration checker

module hem_cal_chk #(
    parameter int S = 6,
    // Set where the DMA takes every calibration record before the next fus_done, as the whole
    // block's DMA does. Clear it in a testbench that holds records back for longer, where a step
    // may start and wait with a record still pending.
    parameter bit REC_TAKEN_BEFORE_NEXT_STEP = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             frm_setup_start,
    input logic [     31:0] reg_cal_ctrl,
    input logic [     31:0] reg_cal_step,
    input logic [  S - 1:0] reg_cal_clear,
    input logic [      2:0] reg_sensor_count,
    input logic             fus_done,
    input logic             dma_ego_done,
    input logic             cal_busy,
    input logic [      1:0] cal_state,
    input logic [ 48*S-1:0] cal_corr,
    input logic             cal_corr_apply,
    input logic [  S - 1:0] cal_misaligned,
    input logic             cal_rec_valid,
    input logic [     39:0] cal_rec_addr,
    input logic [      2:0] cal_rec_beats,
    input logic [    767:0] cal_rec_data,
    input logic             dma_cal_rec_ready,
    input logic             dma_cal_bresp,
    input logic             dma_cal_bresp_err,
    input logic             cal_done,
    input logic             cal_wr_err,
    input logic [      2:0] cal_status,
    input logic [256*S-1:0] cal_readout,
    input logic             eng_res_valid,
    input logic [      2:0] eng_res_sensor,
    input logic             eng_res_updated,
    input logic [      2:0] eng_res_observed,
    input logic [     47:0] eng_res_target,
    input logic             eng_res_gnd_updated,
    input logic             eng_res_gnd_gated,
    input logic             cal_eng_start,
    input logic             gnd_job_valid,
    input logic             cal_gjob_ready,
    input logic             cal_gjob_start,
    input logic             cal_gjob_busy,
    input logic             cal_gjob_done,
    input logic [2*S-1:0]   cal_gjob_rows,
    input logic             cal_fused_seen,
    input logic             gnd_active,
    input logic             gnd_fused_done,
    input logic [2*S-1:0]   gnd_cal_rows
);

  localparam int ANGLE_W = 16;
  localparam int AXES = 3;
  localparam int WORD_EST = 0;
  localparam int WORD_EST_ROLL = 1;
  localparam int WORD_CORR = 2;
  localparam int WORD_CORR_ROLL = 3;
  localparam int WORD_FLAGS = 4;
  localparam int WORD_UPDATES = 5;
  localparam int WORD_REJECTS = 6;
  localparam int FLAG_LIMIT = 3;
  localparam int FLAG_UPDATED = 4;
  localparam int FLAG_GATED = 5;

  // Reset checks start at the second edge in reset, because a flop that starts random with its
  // reset already low is cleared only by the first edge
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  // Settings of the frame whose step runs or comes next
  logic [31:0] frame_ctrl;
  logic [15:0] frame_step;
  logic [14:0] frame_limit;
  logic [ 2:0] frame_count;
  logic [ 2:0] step_count;
  logic [ 2:0] rec_count;
  logic        step_corr_en;
  logic [15:0] step_max;
  logic [14:0] step_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ctrl  <= '0;
      frame_step  <= '0;
      frame_limit <= '0;
      frame_count <= '0;
    end else if (frm_setup_start) begin
      frame_ctrl  <= reg_cal_ctrl;
      frame_step  <= reg_cal_step[15:0];
      frame_limit <= reg_cal_step[30:16];
      frame_count <= reg_sensor_count;
    end
  end

  // Step boundaries and the read-outs before the step
  logic             busy_before;
  logic             step_ended;
  logic             ego_since_step;
  logic [256*S-1:0] readout_before;

  assign step_ended = busy_before && !cal_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_before    <= 1'b0;
      ego_since_step <= 1'b0;
      readout_before <= '0;
      step_count     <= '0;
      step_corr_en   <= 1'b0;
      step_max       <= '0;
      step_limit     <= '0;
      rec_count      <= '0;
    end else begin
      busy_before <= cal_busy;
      if (step_ended) rec_count <= step_count;
      if (cal_busy && !busy_before) ego_since_step <= 1'b0;
      else if (dma_ego_done) ego_since_step <= 1'b1;
      if (cal_busy && !busy_before) begin
        readout_before <= cal_readout;
        step_count     <= frame_count;
        step_corr_en   <= frame_ctrl[1];
        step_max       <= frame_step;
        step_limit     <= frame_limit;
      end
    end
  end

  // Result of every sensor in the step, as the engine handed it over
  logic [   S-1:0] res_seen;
  logic [ 3*S-1:0] res_move;
  logic [48*S-1:0] res_target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_seen   <= '0;
      res_move   <= '0;
      res_target <= '0;
    end else if (cal_busy && !busy_before) begin
      res_seen <= '0;
    end else if (eng_res_valid && eng_res_sensor < 3'(S)) begin
      res_seen[eng_res_sensor]          <= 1'b1;
      res_move[3*eng_res_sensor+:3]     <= eng_res_observed & {3{eng_res_updated}};
      res_target[48*eng_res_sensor+:48] <= eng_res_target;
    end
  end

  `include "hem_cal_moved.svh"

  function automatic logic [31:0] word_of(logic [256*S-1:0] words, int sensor, int index);
    return words[256*sensor+32*index+:32];
  endfunction

  function automatic logic flag_of(logic [256*S-1:0] words, int sensor, int index);
    return words[256*sensor+32*WORD_FLAGS+index];
  endfunction

  function automatic logic signed [ANGLE_W:0] angle_of(logic [48*S-1:0] corr, int sensor, int axis);
    return (ANGLE_W + 1)'($signed(corr[48*sensor+ANGLE_W*axis+:ANGLE_W]));
  endfunction

  function automatic logic [ANGLE_W:0] magnitude(logic signed [ANGLE_W:0] value);
    return value < 0 ? -value : value;
  endfunction

  // Quiet in reset
  a_busy_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !cal_busy && !cal_rec_valid)
  else $error("hem_cal_chk: step or record request in reset in %m");

  // No mount matrix while a step runs
  a_setup_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frm_setup_start |-> !cal_busy)
  else $error("hem_cal_chk: mount matrices started while a step runs in %m");

  // Nor in the cycle of fusion's done, the only cycle from which a step starts
  a_setup_no_step :
  assert property (@(posedge clk) disable iff (!rst_n) frm_setup_start |-> cal_state == 2'd0 && !fus_done)
  else
    $error(
        "hem_cal_chk: mount matrices started in step state %0d or with fusion done in %m", cal_state
    );

  a_busy_state :
  assert property (@(posedge clk) disable iff (!rst_n) cal_busy == (cal_state != 2'd0))
  else $error("hem_cal_chk: cal_busy %b in step state %0d in %m", cal_busy, cal_state);

  // A step starts only after fusion of a frame with CAL_EN
  a_step_start :
  assert property (@(posedge clk) disable iff (!rst_n) cal_busy && !busy_before |-> $past(
      fus_done
  ) && frame_ctrl[0])
  else $error("hem_cal_chk: step started without fusion done of a calibrating frame in %m");

  a_status_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cal_status[0] == cal_busy && !cal_status[1])
  else
    $error(
        "hem_cal_chk: CAL_STATUS bits 1:0 0b%02b with cal_busy %b in %m", cal_status[1:0], cal_busy
    );

  // The correction moves only at a setup or at the end of a step
  a_corr_when :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      {cal_corr, cal_corr_apply}
  ) && !$past(
      frm_setup_start
  ) && !step_ended |-> cal_busy ##1 !cal_busy)
  else $error("hem_cal_chk: correction changed outside a setup and the end of a step in %m");

  // The same, in the cycle of the change: at a setup, or at the end of a step with the apply bit kept
  a_corr_moment :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      {cal_corr, cal_corr_apply}
  ) |-> $past(
      frm_setup_start
  ) || (step_ended && $stable(
      cal_corr_apply
  )))
  else $error("hem_cal_chk: correction changed outside a setup and the end of a step in %m");

  a_apply_when :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      frm_setup_start
  ) |-> $stable(
      cal_misaligned
  ))
  else $error("hem_cal_chk: misaligned bits changed outside a setup in %m");

  a_apply_value :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      frm_setup_start
  ) |-> cal_corr_apply == ($past(
      reg_cal_ctrl[0]
  ) && $past(
      reg_cal_ctrl[1]
  )))
  else
    $error(
        "hem_cal_chk: cal_corr_apply %b against CAL_CTRL 0x%08h of the setup in %m",
        cal_corr_apply,
        $past(
            reg_cal_ctrl
        )
    );

  // Record request held until taken, never while a step runs
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cal_rec_valid && !dma_cal_rec_ready |=>
      cal_rec_valid && $stable(
      cal_rec_addr
  ) && $stable(
      cal_rec_beats
  ) && $stable(
      cal_rec_data
  ))
  else $error("hem_cal_chk: record request changed before it was taken in %m");

  if (REC_TAKEN_BEFORE_NEXT_STEP) begin : g_rec_taken
    a_rec_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n) !(cal_rec_valid && cal_busy))
    else $error("hem_cal_chk: record request while a step runs in %m");
  end

  // A step with a record still pending stays in its wait state
  a_rec_step_waits :
  assert property (@(posedge clk) disable iff (!rst_n) cal_rec_valid |-> cal_state inside {2'd0, 2'd1})
  else $error("hem_cal_chk: step state %0d with a record request in %m", cal_state);

  a_rec_after_ego :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cal_rec_valid
  ) |-> ego_since_step || dma_ego_done)
  else $error("hem_cal_chk: record request before the ego record's response in %m");

  // Beats of the step that made the record, which the next step may already have replaced
  a_rec_beats :
  assert property (@(posedge clk) disable iff (!rst_n) cal_rec_valid |->
      cal_rec_beats == rec_count && cal_rec_addr[6:0] == 7'd0)
  else
    $error(
        "hem_cal_chk: record of %0d beats at 0x%010h after a step of %0d sensors in %m",
        cal_rec_beats,
        cal_rec_addr,
        rec_count
    );

  // Record responses
  a_done_at_response :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cal_bresp |-> cal_done)
  else $error("hem_cal_chk: record response without CAL_DONE in %m");

  a_wr_err_response :
  assert property (@(posedge clk) disable iff (!rst_n) cal_wr_err |->
      (dma_cal_bresp && dma_cal_bresp_err) || $past(
      dma_cal_bresp && dma_cal_bresp_err
  ))
  else $error("hem_cal_chk: record write error without an error response in %m");

  for (genvar sensor = 0; sensor < S; sensor++) begin : g_sensor
    // Each misaligned bit follows the LIMIT flag of a frame that applies corrections
    a_misaligned :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        frm_setup_start
    ) |-> cal_misaligned[sensor] == (cal_corr_apply && flag_of(
        cal_readout, sensor, FLAG_LIMIT
    )))
    else
      $error(
          "hem_cal_chk: sensor %0d misaligned bit %b against its LIMIT flag in %m",
          sensor,
          cal_misaligned[sensor]
      );

    // A cleared sensor reads zero
    a_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        frm_setup_start && reg_cal_clear[sensor]
    ) |-> cal_readout[256*sensor+:256] == '0 && cal_corr[48*sensor+:48] == '0)
    else $error("hem_cal_chk: sensor %0d not zero after its clear in %m", sensor);

    // A setup keeps the correction or clears it to zero, as its START asked
    a_corr_setup :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        frm_setup_start
    ) |-> cal_corr[48*sensor+:48] == ($past(
        reg_cal_clear[sensor]
    ) ? 48'd0 : $past(
        cal_corr[48*sensor+:48]
    )))
    else
      $error(
          "hem_cal_chk: sensor %0d correction changed at a setup without its clear in %m", sensor
      );

    // The correction port follows the read-outs once a step and a setup are over
    a_corr_readout :
    assert property (@(posedge clk) disable iff (!rst_n) !cal_busy && !busy_before && !$past(
        frm_setup_start
    ) && !$past(
        frm_setup_start, 2
    ) |-> cal_corr[48*sensor+:32] == word_of(
        cal_readout, sensor, WORD_CORR
    ) && cal_corr[48*sensor+32+:16] == cal_readout[256*sensor+32*WORD_CORR_ROLL+:16])
    else $error("hem_cal_chk: sensor %0d correction port against CAL_CORR in %m", sensor);

    // A sensor without an update keeps its state, a sensor above the count every read-out
    a_kept :
    assert property (@(posedge clk) disable iff (!rst_n) step_ended && !flag_of(
        cal_readout, sensor, FLAG_UPDATED
    ) |-> word_of(
        cal_readout, sensor, WORD_EST
    ) == word_of(
        readout_before, sensor, WORD_EST
    ) && word_of(
        cal_readout, sensor, WORD_EST_ROLL
    ) == word_of(
        readout_before, sensor, WORD_EST_ROLL
    ) && word_of(
        cal_readout, sensor, WORD_CORR
    ) == word_of(
        readout_before, sensor, WORD_CORR
    ) && word_of(
        cal_readout, sensor, WORD_CORR_ROLL
    ) == word_of(
        readout_before, sensor, WORD_CORR_ROLL
    ) && word_of(
        cal_readout, sensor, WORD_UPDATES
    ) == word_of(
        readout_before, sensor, WORD_UPDATES
    ) && cal_readout[256*sensor+32*WORD_FLAGS+:4] == readout_before[256*sensor+32*WORD_FLAGS+:4])
    else
      $error("hem_cal_chk: sensor %0d changed its state in a step without an update in %m", sensor);

    a_kept_above_count :
    assert property (@(posedge clk) disable iff (!rst_n) step_ended && sensor >= step_count |->
        cal_readout[256*sensor+:256] == readout_before[256*sensor+:256])
    else
      $error(
          "hem_cal_chk: sensor %0d above the step's sensor count changed a read-out in %m", sensor
      );

    a_counts :
    assert property (@(posedge clk) disable iff (!rst_n) step_ended && sensor < step_count |->
        word_of(
        cal_readout, sensor, WORD_UPDATES
    ) == word_of(
        readout_before, sensor, WORD_UPDATES
    ) + ((flag_of(
        cal_readout, sensor, FLAG_UPDATED
    ) && word_of(
        readout_before, sensor, WORD_UPDATES
    ) != '1) ? 32'd1 : 32'd0) && word_of(
        cal_readout, sensor, WORD_REJECTS
    ) == word_of(
        readout_before, sensor, WORD_REJECTS
    ) + ((flag_of(
        cal_readout, sensor, FLAG_GATED
    ) && word_of(
        readout_before, sensor, WORD_REJECTS
    ) != '1) ? 32'd1 : 32'd0))
    else
      $error(
          "hem_cal_chk: sensor %0d update or reject count does not follow its flags in %m", sensor
      );

    for (genvar axis = 0; axis < AXES; axis++) begin : g_axis
      // At the end of a step an axis moves by at most STEP, only when observed, and ends within LIMIT
      // unless it comes back from above a lowered LIMIT
      a_step_size :
      assert property (@(posedge clk) disable iff (!rst_n) $changed(
          cal_corr[48*sensor+ANGLE_W*axis+:ANGLE_W]
      ) && !$past(
          frm_setup_start
      ) |-> step_corr_en && magnitude(
          angle_of(cal_corr, sensor, axis) - angle_of($past(cal_corr), sensor, axis)
      ) <= {1'b0, step_max} && (magnitude(
          angle_of(cal_corr, sensor, axis)
      ) <= {2'b0, step_limit} || magnitude(
          angle_of(cal_corr, sensor, axis)
      ) < magnitude(
          angle_of($past(cal_corr), sensor, axis)
      )) && flag_of(
          cal_readout, sensor, axis
      ) && flag_of(
          cal_readout, sensor, FLAG_UPDATED
      ))
      else
        $error(
            "hem_cal_chk: sensor %0d axis %0d correction moved from %0d to %0d (STEP %0d, LIMIT %0d, flags 0x%02h) in %m",
            sensor,
            axis,
            angle_of(
                $past(cal_corr), sensor, axis
            ),
            angle_of(
                cal_corr, sensor, axis
            ),
            step_max,
            step_limit,
            cal_readout[256*sensor+32*WORD_FLAGS+:8]
        );

      // At the end of a step every axis holds exactly the value of its move
      a_corr_value :
      assert property (@(posedge clk) disable iff (!rst_n) step_ended |->
          cal_corr[48*sensor+ANGLE_W*axis+:ANGLE_W] == moved(
          $past(
              cal_corr[48*sensor+ANGLE_W*axis+:ANGLE_W]
          ),
          res_target[48*sensor+ANGLE_W*axis+:ANGLE_W],
          step_corr_en && res_seen[sensor] && res_move[3*sensor+axis],
          step_max,
          step_limit
      ))
      else
        $error(
            "hem_cal_chk: sensor %0d axis %0d correction %0d after the step, not the value of its move in %m",
            sensor,
            axis,
            angle_of(
                cal_corr, sensor, axis
            )
        );
    end
  end

  // A ground job and a step are never in the engine together
  a_gjob_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_gjob_ready |-> !cal_gjob_busy && (cal_state == 2'd0 || cal_state == 2'd1))
  else $error("hem_cal_chk: ground job taken while the engine is busy in %m");

  a_gjob_not_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) cal_gjob_start |-> cal_state == 2'd0 || cal_state == 2'd1)
  else $error("hem_cal_chk: ground job started during a step in %m");

  a_step_not_in_gjob :
  assert property (@(posedge clk) disable iff (!rst_n) cal_eng_start |-> !cal_gjob_busy)
  else $error("hem_cal_chk: step started while a ground job runs in %m");

  // The step of a ground frame starts after its fused job
  a_step_after_fused :
  assert property (@(posedge clk) disable iff (!rst_n) cal_eng_start && gnd_active |-> cal_fused_seen)
  else $error("hem_cal_chk: step of a ground frame started before its fused job ended in %m");

  // Ground rows of a step: used, gated, and refused by the frame gate
  c_ground_rows_used :
  cover property (@(posedge clk) disable iff (!rst_n) eng_res_valid && eng_res_gnd_updated);

  c_ground_rows_gated :
  cover property (@(posedge clk) disable iff (!rst_n) eng_res_valid && eng_res_gnd_gated);

  c_ground_rows_refused :
  cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && cal_gjob_rows != '0 && gnd_cal_rows == '0);

  c_ground_job_in_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cal_gjob_start && cal_state == 2'd1);

  // G_CAL moves only with a written ground bit: the update half with GND_UPDATED, the rejection half with
  // GND_GATED, each by one and saturating
  function automatic logic [31:0] gcal_next(logic [31:0] gcal, logic updated, logic gated);
    gcal_next = gcal;
    if (updated && gcal[15:0] != 16'hFFFF) gcal_next[15:0] = gcal[15:0] + 16'd1;
    if (gated && gcal[31:16] != 16'hFFFF) gcal_next[31:16] = gcal[31:16] + 16'd1;
  endfunction

  for (genvar sensor = 0; sensor < S; sensor++) begin : g_gcal
    a_gcal_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        !$past(frm_setup_start && reg_cal_clear[sensor]) && $past(rst_n)
            && cal_readout[256*sensor+:256] != $past(cal_readout[256*sensor+:256])
        |-> cal_readout[256*sensor+224+:32] == gcal_next(
            $past(cal_readout[256*sensor+224+:32]),
            cal_readout[256*sensor+32*WORD_FLAGS+8],
            cal_readout[256*sensor+32*WORD_FLAGS+9]
        ))
    else $error("hem_cal_chk: G_CAL of sensor %0d does not follow its ground flags in %m", sensor);
  end

endmodule
