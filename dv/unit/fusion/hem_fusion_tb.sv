// Fusion unit test

`timescale 1ns / 1ps

module hem_fusion_tb;

  `include "hem_params.vh"

  localparam int S = HEM_SENSORS;
  localparam int FW = HEM_FLT_W;
  localparam int DONE_LIMIT = 40000;
  localparam int RELABEL_W = S * HEM_VEL3_W;
  localparam logic [7:0] P_RELABEL = 8'd167;

  logic                                          clk;
  logic                                          rst_n;
  int                                            cyc;
  int                                            passed;
  int                                            failed;
  int                                            seed;

  // Inputs
  logic                                          frm_commit;
  logic                                          reg_mode_3d;
  logic  [                     HEM_SENSOR_W-1:0] reg_sensor_count;
  logic                                          reg_prior_valid;
  logic  [                        HEM_VEL_W-1:0] reg_prior_speed;
  logic  [                        HEM_VEL_W-1:0] reg_prior_yaw;
  logic  [                        HEM_THR_W-1:0] reg_inlier_thr;
  logic  [                    S*HEM_MOUNT_W-1:0] reg_mount_x;
  logic  [                    S*HEM_MOUNT_W-1:0] reg_mount_y;
  logic  [                    S*HEM_MOUNT_W-1:0] reg_mount_z;
  logic  [                    S*HEM_MOUNT_W-1:0] reg_mount_yaw;
  logic  [                      HEM_ALPHA_W-1:0] reg_alpha_shift;
  logic  [                  HEM_MIN_SPEED_W-1:0] reg_min_speed;
  logic  [                HEM_MONITOR_THR_W-1:0] reg_monitor_thr;
  logic                                          reg_cal_en;
  logic  [                                S-1:0] reg_cal_clear;
  logic                                          ref_done;
  logic  [                     HEM_SENSOR_W-1:0] ref_sensor;
  logic                                          ref_usable;
  logic  [                       HEM_VEL3_W-1:0] ref_vel;
  logic  [                   HEM_REF_TRI*FW-1:0] ref_info;
  logic  [                HEM_REF_STATES*FW-1:0] ref_infovec;
  logic                                          ref_prior_rej;
  logic                                          ref_prior_conf;
  logic                                          ref_best_valid;
  logic  [                       HEM_VEL3_W-1:0] ref_best_vel;

  // Outputs
  logic                                          fus_vote_valid;
  logic  [                                S-1:0] fus_vote_out;
  logic                                          fus_relabel_valid;
  logic  [                        RELABEL_W-1:0] fus_relabel_vel;
  logic                                          fus_done;
  logic  [HEM_TWIST_STATES*HEM_TWIST_WORD_W-1:0] fus_twist;
  logic  [   HEM_TWIST_TRI*HEM_TWIST_WORD_W-1:0] fus_cov;
  logic  [                 HEM_TWIST_WORD_W-1:0] fus_status;
  logic                                          fus_degenerate;
  logic  [                                S-1:0] fus_misaligned;
  logic  [                  S*HEM_YAW_ERR_W-1:0] fus_yaw_err;
  logic  [                   HEM_LDL_TRI*FW-1:0] fus_kf_info;
  logic  [                 HEM_LDL_MAX_N*FW-1:0] fus_kf_infovec;
  logic  [                    HEM_LDL_MAX_N-1:0] fus_kf_held;
  logic  [                    HEM_LDL_MAX_N-1:0] fus_kf_failed;
  logic  [                           S*3*FW-1:0] fus_cal_pred;
  logic  [                              S*2-1:0] fus_cal_kind;
  logic  [                                S-1:0] fus_cal_vert;

  // One frame of the vector file
  string                                         frame_name;
  bit                                            frame_reset;
  logic  [                                 31:0] cfg_word         [ 9];
  logic  [                                 15:0] cfg_mount        [ S] [4];
  logic                                          in_usable        [ S];
  logic                                          in_prior_rej     [ S];
  logic                                          in_prior_conf    [ S];
  logic  [                       HEM_VEL3_W-1:0] in_vel           [ S];
  logic  [                               FW-1:0] in_info          [ S] [6];
  logic  [                               FW-1:0] in_infovec       [ S] [3];
  logic                                          in_best_valid    [ S];
  logic  [                       HEM_VEL3_W-1:0] in_best_vel      [ S];
  logic  [                                 15:0] want_commit_err  [ S];
  logic  [                                 31:0] want_twist       [ 5];
  logic  [                                 31:0] want_cov         [15];
  logic  [                                 31:0] want_status;
  int                                            want_degenerate;
  logic  [                                  7:0] want_misaligned;
  logic  [                                 15:0] want_yaw_err     [ S];
  logic  [                               FW-1:0] want_kf_info     [15];
  logic  [                               FW-1:0] want_kf_infovec  [ 5];
  logic  [                                  7:0] want_kf_held;
  logic  [                                  7:0] want_kf_failed;
  logic  [                                  7:0] want_vote_out;
  logic  [                        RELABEL_W-1:0] want_relabel_vel;
  logic  [                                  7:0] want_left_out;
  logic                                          cfg_cal_en;
  logic  [                                  7:0] cfg_cal_clear;
  logic  [                                 15:0] cfg_inlier_thr;
  int                                            frames_written;
  logic  [                                  1:0] want_ref_kind    [ S];
  logic                                          want_ref_vert    [ S];
  logic  [                               FW-1:0] want_ref_pred    [ S] [3];
  logic  [                                  1:0] held_ref_kind    [ S];
  logic                                          held_ref_vert    [ S];
  logic  [                               FW-1:0] held_ref_pred    [ S] [3];
  int                                            done_count;
  int                                            last_ref_cycle;
  int                                            latency_6x3d;

  // Vote and relabel pulses of the running frame
  int                                            vote_count;
  int                                            vote_cycle;
  logic  [                                S-1:0] vote_seen;
  int                                            relabel_count;
  int                                            relabel_cycle;
  logic  [                        RELABEL_W-1:0] relabel_seen;
  int                                            done_cycle;
  int                                            vote_latency;
  int                                            candidate_start;
  int                                            candidate_cycles;

  // Monitor driven on its own
  logic                                          mon_start;
  logic  [                                S-1:0] mon_usable;
  logic                                          mon_update;
  logic                                          mon_write;
  logic  [                     HEM_SENSOR_W-1:0] mon_sensor;
  logic  [                     HEM_SENSOR_W-1:0] mon_left;
  logic                                          mon_valid;
  logic  [                    HEM_YAW_ERR_W-1:0] mon_error;
  logic                                          mon_choose;
  logic                                          mon_publish;
  logic  [                      HEM_ALPHA_W-1:0] mon_alpha_shift;
  logic                                          mon_busy;
  logic  [                     HEM_SENSOR_W-1:0] mon_suspect;
  logic  [                                S-1:0] mon_flagged;
  logic  [                                S-1:0] mon_moved;
  logic                                          mon_done;
  logic  [                  S*HEM_YAW_ERR_W-1:0] mon_yaw_err;
  logic  [                                S-1:0] mon_misaligned;

  hem_fusion u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .frm_commit      (frm_commit),
      .reg_mode_3d     (reg_mode_3d),
      .reg_sensor_count(reg_sensor_count),
      .reg_prior_valid (reg_prior_valid),
      .reg_prior_speed (reg_prior_speed),
      .reg_prior_yaw   (reg_prior_yaw),
      .reg_inlier_thr  (reg_inlier_thr),
      .reg_mount_x     (reg_mount_x),
      .reg_mount_y     (reg_mount_y),
      .reg_mount_z     (reg_mount_z),
      .reg_mount_yaw   (reg_mount_yaw),
      .reg_alpha_shift (reg_alpha_shift),
      .reg_min_speed   (reg_min_speed),
      .reg_monitor_thr (reg_monitor_thr),
      .reg_cal_en      (reg_cal_en),
      .reg_cal_clear   (reg_cal_clear),
      .ref_done        (ref_done),
      .ref_sensor      (ref_sensor),
      .ref_usable      (ref_usable),
      .ref_vel         (ref_vel),
      .ref_info        (ref_info),
      .ref_infovec     (ref_infovec),
      .hyp_ref_prior_rej (ref_prior_rej),
      .hyp_ref_prior_conf(ref_prior_conf),
      .hyp_ref_best_valid(ref_best_valid),
      .hyp_ref_best_vel(ref_best_vel),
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
      .fus_cal_vert    (fus_cal_vert)
  );

  hem_fusion_monitor u_monitor (
      .clk             (clk),
      .rst_n           (rst_n),
      .fus_yaw_check   (1'b0),
      .reg_mount_yaw   ({(S * HEM_MOUNT_W) {1'b0}}),
      .reg_sensor_count(3'd6),
      .reg_alpha_shift (mon_alpha_shift),
      .reg_monitor_thr (16'h0100),
      .reg_cal_en      (1'b0),
      .reg_cal_clear   ({S{1'b0}}),
      .fus_mon_start   (mon_start),
      .fus_mon_usable  (mon_usable),
      .fus_mon_update  (mon_update),
      .fus_mon_write   (mon_write),
      .fus_mon_sensor  (mon_sensor),
      .fus_mon_left    (mon_left),
      .fus_mon_valid   (mon_valid),
      .fus_mon_error   (mon_error),
      .fus_mon_choose  (mon_choose),
      .fus_mon_publish (mon_publish),
      .fus_mon_busy    (mon_busy),
      .fus_mon_suspect (mon_suspect),
      .fus_mon_flagged (mon_flagged),
      .fus_mon_moved   (mon_moved),
      .fus_mon_done    (mon_done),
      .fus_yaw_err     (mon_yaw_err),
      .fus_misaligned  (mon_misaligned)
  );

  // Clock and cycle count
  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (fus_done) done_count <= done_count + 1;
  end

  // Note the vote and relabel pulses with their values
  always @(posedge clk) begin
    if (frm_commit) begin
      vote_count    <= 0;
      relabel_count <= 0;
      done_cycle    <= 0;
    end else begin
      if (fus_vote_valid) begin
        vote_count <= vote_count + 1;
        vote_cycle <= cyc;
        vote_seen  <= fus_vote_out;
      end
      if (fus_relabel_valid) begin
        relabel_count <= relabel_count + 1;
        relabel_cycle <= cyc;
        relabel_seen  <= fus_relabel_vel;
      end
      if (fus_done) done_cycle <= cyc;
    end
  end

  // Measure the longest spacing of the relabel candidates' programs
  always @(posedge clk) begin
    if (u_dut.u_seq.fus_prog_start && u_dut.u_seq.fus_prog_entry == P_RELABEL) begin
      if (candidate_start > 0 && cyc - candidate_start > candidate_cycles && !frm_commit) begin
        candidate_cycles <= cyc - candidate_start;
      end
      candidate_start <= cyc;
    end else if (frm_commit || fus_relabel_valid) begin
      candidate_start <= 0;
    end
  end

  // Record a comparison
  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $display("MISMATCH %s: got %h, expected %h (cycle %0d)", what, got, want, cyc);
    end
  endtask

  // Read one frame, returning 0 at the end of the file
  function automatic bit read_frame(int file);
    string tag;
    int    count;
    frame_reset = 1'b0;
    if ($fscanf(file, "%s", tag) != 1) return 1'b0;
    if (tag == "Z") begin
      void'($fscanf(file, "%d", frames_written));
      return 1'b0;
    end
    if (tag == "R") begin
      frame_reset = 1'b1;
      void'($fscanf(file, "%s", tag));
    end
    if (tag != "N") return 1'b0;
    void'($fscanf(file, "%s", frame_name));
    void'($fscanf(file, "%s", tag));
    count = 0;
    for (int i = 0; i < 3; i++) count += $fscanf(file, "%d", cfg_word[i]);
    count += $fscanf(file, "%h", cfg_word[3]);
    count += $fscanf(file, "%h", cfg_word[4]);
    for (int i = 5; i < 8; i++) count += $fscanf(file, "%d", cfg_word[i]);
    for (int s = 0; s < S; s++) begin
      for (int f = 0; f < 4; f++) count += $fscanf(file, "%h", cfg_mount[s][f]);
    end
    void'($fscanf(file, "%s", tag));
    count += $fscanf(file, "%d", cfg_cal_en);
    count += $fscanf(file, "%h", cfg_cal_clear);
    count += $fscanf(file, "%h", cfg_inlier_thr);
    for (int s = 0; s < S; s++) begin
      void'($fscanf(file, "%s", tag));
      count += $fscanf(file, "%d", in_usable[s]);
      count += $fscanf(file, "%d", in_prior_rej[s]);
      count += $fscanf(file, "%d", in_prior_conf[s]);
      count += $fscanf(file, "%h", in_vel[s]);
      for (int i = 0; i < 6; i++) count += $fscanf(file, "%h", in_info[s][i]);
      for (int i = 0; i < 3; i++) count += $fscanf(file, "%h", in_infovec[s][i]);
      count += $fscanf(file, "%d", in_best_valid[s]);
      count += $fscanf(file, "%h", in_best_vel[s]);
    end
    void'($fscanf(file, "%s", tag));
    for (int s = 0; s < S; s++) count += $fscanf(file, "%h", want_commit_err[s]);
    void'($fscanf(file, "%s", tag));
    for (int i = 0; i < 5; i++) count += $fscanf(file, "%h", want_twist[i]);
    for (int i = 0; i < 15; i++) count += $fscanf(file, "%h", want_cov[i]);
    count += $fscanf(file, "%h", want_status);
    count += $fscanf(file, "%d", want_degenerate);
    count += $fscanf(file, "%h", want_misaligned);
    for (int s = 0; s < S; s++) count += $fscanf(file, "%h", want_yaw_err[s]);
    void'($fscanf(file, "%s", tag));
    for (int i = 0; i < 15; i++) count += $fscanf(file, "%h", want_kf_info[i]);
    for (int i = 0; i < 5; i++) count += $fscanf(file, "%h", want_kf_infovec[i]);
    count += $fscanf(file, "%h", want_kf_held);
    count += $fscanf(file, "%h", want_kf_failed);
    void'($fscanf(file, "%s", tag));
    count += $fscanf(file, "%h", want_vote_out);
    count += $fscanf(file, "%h", want_relabel_vel);
    count += $fscanf(file, "%h", want_left_out);
    void'($fscanf(file, "%s", tag));
    for (int s = 0; s < S; s++) begin
      count += $fscanf(file, "%d", want_ref_kind[s]);
      count += $fscanf(file, "%d", want_ref_vert[s]);
      for (int i = 0; i < 3; i++) count += $fscanf(file, "%h", want_ref_pred[s][i]);
    end
    if (count != 8 + 4 * S + 3 + 15 * S + S + 20 + 3 + S + 22 + 3 + 5 * S) begin
      $display("MISMATCH frame %s: %0d fields read", frame_name, count);
      failed++;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Drive the active registers as the register file does after a commit
  task automatic apply_config();
    reg_mode_3d      = cfg_word[0][0];
    reg_sensor_count = cfg_word[1][HEM_SENSOR_W-1:0];
    reg_prior_valid  = cfg_word[2][0];
    reg_prior_speed  = cfg_word[3][HEM_VEL_W-1:0];
    reg_prior_yaw    = cfg_word[4][HEM_VEL_W-1:0];
    reg_alpha_shift  = cfg_word[5][HEM_ALPHA_W-1:0];
    reg_min_speed    = cfg_word[6][HEM_MIN_SPEED_W-1:0];
    reg_monitor_thr  = cfg_word[7][HEM_MONITOR_THR_W-1:0];
    reg_cal_en       = cfg_cal_en;
    reg_cal_clear    = cfg_cal_clear[S-1:0];
    reg_inlier_thr   = cfg_inlier_thr[HEM_THR_W-1:0];
    for (int s = 0; s < S; s++) begin
      reg_mount_x[s*16+:16]   = cfg_mount[s][0];
      reg_mount_y[s*16+:16]   = cfg_mount[s][1];
      reg_mount_z[s*16+:16]   = cfg_mount[s][2];
      reg_mount_yaw[s*16+:16] = cfg_mount[s][3];
    end
  endtask

  // Scramble the refiner outputs outside their valid window
  task automatic scramble_refiner();
    ref_sensor  = HEM_SENSOR_W'($urandom);
    ref_usable  = 1'($urandom);
    ref_vel     = {$urandom, $urandom};
    ref_info    = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    ref_infovec = {$urandom, $urandom, $urandom, $urandom};
    ref_prior_rej  = 1'($urandom);
    ref_prior_conf = 1'($urandom);
    ref_best_valid = 1'($urandom);
    ref_best_vel   = {$urandom, $urandom};
  endtask

  // Pulse the commit and load the frame's configuration
  task automatic commit_frame();
    @(negedge clk);
    frm_commit = 1'b1;
    @(negedge clk);
    frm_commit = 1'b0;
    apply_config();
    repeat (2) @(negedge clk);
    for (int s = 0; s < S; s++) begin
      check($sformatf("%s yaw error %0d after commit", frame_name, s), fus_yaw_err[s*16+:16],
            want_commit_err[s]);
    end
    check_references("after commit", held_ref_kind, held_ref_vert, held_ref_pred);
    check($sformatf("%s vote cleared by the commit", frame_name), fus_vote_out, 0);
    check($sformatf("%s relabel velocities cleared by the commit", frame_name), |fus_relabel_vel, 0);
  endtask

  // Compare the calibration references of every sensor
  task automatic check_references(input string where, input logic [1:0] kind[S],
                                  input logic vert[S], input logic [FW-1:0] pred[S][3]);
    for (int s = 0; s < S; s++) begin
      check($sformatf("%s %s reference kind %0d", frame_name, where, s), fus_cal_kind[s*2+:2],
            kind[s]);
      check($sformatf("%s %s reference vertical %0d", frame_name, where, s), fus_cal_vert[s],
            vert[s]);
      for (int i = 0; i < 3; i++) begin
        check($sformatf("%s %s reference p%0d %0d", frame_name, where, i, s),
              fus_cal_pred[(3*s+i)*FW+:FW], pred[s][i]);
      end
    end
  endtask

  // Note the references that must hold into the next frame, or their reset values
  task automatic hold_references(input bit from_frame);
    for (int s = 0; s < S; s++) begin
      held_ref_kind[s] = from_frame ? want_ref_kind[s] : 2'd0;
      held_ref_vert[s] = from_frame ? want_ref_vert[s] : 1'b0;
      for (int i = 0; i < 3; i++) held_ref_pred[s][i] = from_frame ? want_ref_pred[s][i] : '0;
    end
  endtask

  // Hand over the refiner results in sensor order
  task automatic send_sensors();
    int count;
    count = cfg_word[1];
    for (int s = 0; s < count; s++) begin
      int gap;
      case ($urandom_range(
          0, 3
      ))
        0: gap = 1;
        1: gap = $urandom_range(1, 8);
        2: gap = $urandom_range(40, 200);
        default: gap = $urandom_range(1, 60);
      endcase
      repeat (gap) @(negedge clk);
      ref_done   = 1'b1;
      ref_sensor = HEM_SENSOR_W'(s);
      ref_usable = in_usable[s];
      ref_prior_rej  = in_prior_rej[s];
      ref_prior_conf = in_prior_conf[s];
      ref_best_valid = in_best_valid[s];
      ref_best_vel   = in_best_vel[s];
      ref_vel    = in_vel[s];
      for (int i = 0; i < 6; i++) ref_info[i*FW+:FW] = in_info[s][i];
      for (int i = 0; i < 3; i++) ref_infovec[i*FW+:FW] = in_infovec[s][i];
      last_ref_cycle = cyc;
      @(negedge clk);
      ref_done = 1'b0;
      scramble_refiner();
    end
  endtask

  // Compare the results of a frame
  task automatic check_results(input string where);
    for (int i = 0; i < 5; i++) begin
      check($sformatf("%s %s twist %0d", frame_name, where, i), fus_twist[i*32+:32], want_twist[i]);
    end
    for (int i = 0; i < 15; i++) begin
      check($sformatf("%s %s cov %0d", frame_name, where, i), fus_cov[i*32+:32], want_cov[i]);
    end
    check($sformatf("%s %s status", frame_name, where), {fus_status[31:8], fus_status[1:0]},
          {want_status[31:8], want_status[1:0]});
    check($sformatf("%s %s status left out", frame_name, where), fus_status[7:2], want_left_out[S-1:0]);
    check($sformatf("%s %s degenerate", frame_name, where), fus_degenerate, want_degenerate);
    check($sformatf("%s %s misaligned", frame_name, where), fus_misaligned, want_misaligned[S-1:0]);
    for (int s = 0; s < S; s++) begin
      check($sformatf("%s %s yaw error %0d", frame_name, where, s), fus_yaw_err[s*16+:16],
            want_yaw_err[s]);
    end
    for (int i = 0; i < 15; i++) begin
      check($sformatf("%s %s filter information %0d", frame_name, where, i), fus_kf_info[i*FW+:FW],
            want_kf_info[i]);
    end
    for (int i = 0; i < 5; i++) begin
      check($sformatf("%s %s filter vector %0d", frame_name, where, i), fus_kf_infovec[i*FW+:FW],
            want_kf_infovec[i]);
    end
    check($sformatf("%s %s filter input mask", frame_name, where), fus_kf_held, want_kf_held[4:0]);
    check($sformatf("%s %s filter failed pivots", frame_name, where), fus_kf_failed,
          want_kf_failed[4:0]);
    check_references(where, want_ref_kind, want_ref_vert, want_ref_pred);
    check($sformatf("%s %s vote", frame_name, where), fus_vote_out, want_vote_out[S-1:0]);
    for (int s = 0; s < S; s++) begin
      check($sformatf("%s %s relabel velocity %0d", frame_name, where, s),
            fus_relabel_vel[s*HEM_VEL3_W+:HEM_VEL3_W], want_relabel_vel[s*HEM_VEL3_W+:HEM_VEL3_W]);
    end
  endtask

  // Compare the vote and relabel pulses of a frame with its end
  task automatic check_pulses();
    check($sformatf("%s one vote pulse", frame_name), vote_count, 1);
    check($sformatf("%s one relabel pulse", frame_name), relabel_count, 1);
    check($sformatf("%s vote with the relabel velocities, before done", frame_name),
          vote_cycle == relabel_cycle && relabel_cycle < done_cycle && vote_cycle > last_ref_cycle, 1);
    check($sformatf("%s vote at its pulse", frame_name), vote_seen, want_vote_out[S-1:0]);
    check($sformatf("%s relabel velocities at their pulse", frame_name), relabel_seen == want_relabel_vel, 1);
    if (vote_cycle - last_ref_cycle > vote_latency) vote_latency = vote_cycle - last_ref_cycle;
  endtask

  // Run one frame from commit to results
  task automatic run_frame();
    int start;
    int dones;
    int latency;
    commit_frame();
    dones = done_count;
    repeat ($urandom_range(1, 30)) @(negedge clk);
    send_sensors();
    start = cyc;
    while (!fus_done && cyc - start < DONE_LIMIT) @(negedge clk);
    if (!fus_done) begin
      failed++;
      $display("MISMATCH %s: no fus_done within %0d cycles", frame_name, DONE_LIMIT);
      return;
    end
    latency = cyc - last_ref_cycle;
    if (cfg_word[0] == 1 && cfg_word[1] == 6) begin
      if (latency > latency_6x3d) latency_6x3d = latency;
    end
    check_results("at done");
    repeat ($urandom_range(1, 40)) @(negedge clk);
    check_results("held");
    check($sformatf("%s one fus_done", frame_name), done_count - dones, 1);
    check_pulses();
    hold_references(1'b1);
    $display("frame %s: %0d cycles from the last ref_done, vote at %0d, relabel at %0d, %0d passed, %0d failed",
             frame_name, latency, vote_cycle - last_ref_cycle, relabel_cycle - last_ref_cycle, passed, failed);
  endtask

  // Start a frame and reset the block in the middle of it
  task automatic interrupted_frame();
    @(negedge clk);
    frm_commit = 1'b1;
    @(negedge clk);
    frm_commit = 1'b0;
    for (int s = 0; s < 2; s++) begin
      repeat ($urandom_range(2, 20)) @(negedge clk);
      ref_done   = 1'b1;
      ref_sensor = HEM_SENSOR_W'(s);
      ref_usable = 1'b1;
      ref_prior_rej  = 1'b0;
      ref_prior_conf = 1'b0;
      ref_best_valid = 1'b1;
      @(negedge clk);
      ref_done = 1'b0;
    end
    repeat ($urandom_range(5, 60)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check("fus_done low in reset", fus_done, 0);
    check("yaw errors cleared by reset", fus_yaw_err, 0);
    check("filter hand-over cleared by reset",
          |{fus_kf_info, fus_kf_infovec, fus_kf_held, fus_kf_failed}, 0);
    check("references cleared by reset", |{fus_cal_pred, fus_cal_kind, fus_cal_vert}, 0);
    check("vote cleared by reset", |{fus_vote_valid, fus_vote_out, fus_relabel_valid, fus_relabel_vel}, 0);
    hold_references(1'b0);
    rst_n = 1'b1;
    $display("reset in mid-frame");
  endtask

  // Present one candidate or write with its payload only in the strobe cycle
  task automatic monitor_strobe(input logic write, input logic [HEM_SENSOR_W-1:0] left,
                                input logic [HEM_SENSOR_W-1:0] sensor, input logic valid,
                                input logic [HEM_YAW_ERR_W-1:0] error);
    @(negedge clk);
    mon_update = 1'b1;
    mon_write  = write;
    mon_left   = left;
    mon_sensor = sensor;
    mon_valid  = valid;
    mon_error  = error;
    @(negedge clk);
    mon_update = 1'b0;
    mon_write  = 1'($urandom);
    mon_left   = HEM_SENSOR_W'(S - 1) - left;
    mon_sensor = HEM_SENSOR_W'(S - 1) - sensor;
    mon_valid  = 1'($urandom);
    mon_error  = HEM_YAW_ERR_W'($urandom) | 16'h4000;
  endtask

  // Wait until the monitor has taken every strobe
  task automatic monitor_drain();
    int waited;
    waited = 0;
    while (mon_busy && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check("monitor drains", mon_busy, 0);
  endtask

  // Clear the scores
  task automatic monitor_begin();
    @(negedge clk);
    mon_start = 1'b1;
    @(negedge clk);
    mon_start = 1'b0;
  endtask

  // Let the candidates settle, then choose the suspect
  task automatic monitor_choose();
    monitor_drain();
    mon_choose = 1'b1;
    @(negedge clk);
    mon_choose = 1'b0;
    monitor_drain();
  endtask

  // Step the average of one sensor as its own suspect: candidate, then write
  task automatic monitor_update(input logic [HEM_SENSOR_W-1:0] sensor,
                                input logic [HEM_YAW_ERR_W-1:0] error, input logic [3:0] alpha);
    mon_alpha_shift = alpha;
    monitor_strobe(1'b0, sensor, sensor, 1'b1, error);
    monitor_strobe(1'b1, sensor, sensor, 1'b0, 16'h0000);
    monitor_drain();
  endtask

  // Publish the monitor averages and compare the read-outs of every sensor
  task automatic monitor_publish(input string what, input logic [HEM_YAW_ERR_W-1:0] want_err,
                                 input logic want_flag);
    int dones;
    dones = 0;
    mon_publish = 1'b1;
    @(negedge clk);
    mon_publish = 1'b0;
    repeat (5) begin
      @(negedge clk);
      if (mon_done) dones++;
    end
    check($sformatf("monitor %s done", what), dones, 1);
    for (int s = 0; s < S; s++) begin
      check($sformatf("monitor %s yaw error %0d", what, s), mon_yaw_err[s*16+:16],
            (s == 2) ? want_err : 16'h0000);
    end
    check($sformatf("monitor %s misaligned", what), mon_misaligned, want_flag ? 6'b000100 : 6'b0);
  endtask

  // Two updates of sensor 2, Y = 0x0123 * 2^16 with k = 0, then
  // Y + floor((-0x0041 * 2^16 - Y) / 2) = 0x0071 * 2^16 with k = 1
  task automatic monitor_case();
    $display("monitor directed case: updates with the payload only in the strobe cycle");
    mon_usable = 6'b000100;
    monitor_update(3'd2, 16'h0123, 4'd0);
    monitor_publish("first update", 16'h0123, 1'b1);
    monitor_update(3'd2, 16'hFFBF, 4'd1);
    monitor_publish("second update", 16'h0071, 1'b0);
    $display("monitor directed case: %0d passed, %0d failed", passed, failed);
  endtask

  // Candidates of sensors 0 to 2 with k = 0 and Y2 = 0x0071 * 2^16 from the case above.
  // Scores: sensor 0 max(0x10, 0x71) = 0x71 (its pair with sensor 2 holds Y2), sensor 1
  // max(|-0x10|, 0x03) = 0x10, sensor 2 max(0x05, |-2^15|) = 2^15 (in 2^16 units), so the
  // suspect is sensor 1. The writes then give Y0 = -0x10, Y1 = 0x02 and Y2 = 0x03.
  // A second round scores every sensor 0x20 and chooses the lowest, sensor 0.
  task automatic monitor_suspect_case();
    $display("monitor directed case: scores, suspect and the writes of its candidates");
    mon_alpha_shift = 4'd0;
    mon_usable = 6'b000111;
    monitor_begin();
    monitor_strobe(1'b0, 3'd0, 3'd1, 1'b1, 16'h0010);
    monitor_strobe(1'b0, 3'd1, 3'd0, 1'b1, 16'hFFF0);
    monitor_strobe(1'b0, 3'd0, 3'd2, 1'b0, 16'h0000);
    monitor_strobe(1'b0, 3'd2, 3'd0, 1'b1, 16'h0005);
    monitor_strobe(1'b0, 3'd1, 3'd2, 1'b1, 16'h0003);
    monitor_strobe(1'b0, 3'd2, 3'd1, 1'b1, 16'h8000);
    monitor_choose();
    check("monitor suspect", mon_suspect, 3'd1);
    monitor_strobe(1'b0, 3'd1, 3'd1, 1'b1, 16'h0002);
    for (int s = 0; s < 3; s++) monitor_strobe(1'b1, 3'd1, HEM_SENSOR_W'(s), 1'b0, 16'h0000);
    monitor_drain();
    mon_publish = 1'b1;
    @(negedge clk);
    mon_publish = 1'b0;
    repeat (5) @(negedge clk);
    check("monitor suspect case yaw error 0", mon_yaw_err[0+:16], 16'hFFF0);
    check("monitor suspect case yaw error 1", mon_yaw_err[16+:16], 16'h0002);
    check("monitor suspect case yaw error 2", mon_yaw_err[32+:16], 16'h0003);

    // Equal scores
    monitor_begin();
    for (int c = 0; c < 3; c++) begin
      for (int s = 0; s < 3; s++) begin
        if (c != s) monitor_strobe(1'b0, HEM_SENSOR_W'(c), HEM_SENSOR_W'(s), 1'b1, 16'h0020);
      end
    end
    monitor_choose();
    check("monitor suspect on a tie", mon_suspect, 3'd0);
    $display("monitor directed case: %0d passed, %0d failed", passed, failed);
  endtask

  initial begin
    int file;
    int frames;
    passed         = 0;
    failed         = 0;
    cyc            = 0;
    done_count     = 0;
    latency_6x3d   = 0;
    vote_latency   = 0;
    vote_count     = 0;
    relabel_count  = 0;
    last_ref_cycle = 0;
    candidate_start  = 0;
    candidate_cycles = 0;
    frames_written = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("hem_fusion_tb: seed %0d", seed);
    frm_commit       = 1'b0;
    ref_done         = 1'b0;
    reg_mode_3d      = 1'b0;
    reg_sensor_count = 3'd1;
    reg_prior_valid  = 1'b0;
    reg_prior_speed  = '0;
    reg_prior_yaw    = '0;
    reg_inlier_thr   = 14'h0080;
    reg_mount_x      = '0;
    reg_mount_y      = '0;
    reg_mount_z      = '0;
    reg_mount_yaw    = '0;
    reg_alpha_shift  = 4'd4;
    reg_min_speed    = 16'h0A00;
    reg_monitor_thr  = 16'h00B6;
    reg_cal_en       = 1'b0;
    reg_cal_clear    = '0;
    mon_start        = 1'b0;
    mon_usable       = '0;
    mon_update       = 1'b0;
    mon_write        = 1'b0;
    mon_sensor       = '0;
    mon_left         = '0;
    mon_valid        = 1'b0;
    mon_error        = '0;
    mon_choose       = 1'b0;
    mon_publish      = 1'b0;
    mon_alpha_shift  = '0;
    scramble_refiner();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check("yaw errors after reset", fus_yaw_err, 0);
    check("filter hand-over after reset",
          |{fus_kf_info, fus_kf_infovec, fus_kf_held, fus_kf_failed}, 0);
    check("misaligned after reset", fus_misaligned, 0);
    check("references after reset", |{fus_cal_pred, fus_cal_kind, fus_cal_vert}, 0);
    check("vote after reset", |{fus_vote_valid, fus_vote_out, fus_relabel_valid, fus_relabel_vel}, 0);
    hold_references(1'b0);
    monitor_case();
    monitor_suspect_case();

    file = $fopen("fusion_frames.txt", "r");
    if (file == 0) begin
      failed++;
      $display("MISMATCH fusion_frames.txt is missing");
    end else begin
      frames = 0;
      while (read_frame(
          file
      )) begin
        if (frame_reset) interrupted_frame();
        run_frame();
        frames++;
      end
      $fclose(file);
      check("frames read", frames == frames_written && frames > 0, 1);
      $display("frames: %0d", frames);
    end
    $display("latency, 6 sensors in 3-D: %0d cycles from the last ref_done to fus_done",
             latency_6x3d);
    $display("vote: at most %0d cycles from the last ref_done to fus_vote_valid and fus_relabel_valid",
             vote_latency);
    $display("relabel: at most %0d cycles from one candidate's program to the next", candidate_cycles);

    if (failed == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
