// Calibration unit test

`timescale 1ns / 1ps

module hem_cal_tb;

  `include "hem_params.vh"
  `include "hem_cal.vh"

  localparam int S = HEM_SENSORS;
  localparam int FW = HEM_FLT_W;
  localparam int WORDS = 7;
  localparam int MAX_FRAMES = 512;
  localparam int STEP_LIMIT = 4000;
  localparam int WAIT_LIMIT = 200000;
  localparam longint CYCLE_LIMIT = 20000000;
  localparam int REC_BEATS_W = 3;

  // Ports
  logic                       clk;
  logic                       rst_n;
  logic                       frm_setup_start;
  logic [               31:0] reg_cal_ctrl;
  logic [               31:0] reg_cal_step;
  logic [               39:0] reg_cal_rec_addr;
  logic [               23:0] reg_cal_sigma;
  logic [               23:0] reg_cal_eps;
  logic [               23:0] reg_cal_var_thr;
  logic [               15:0] reg_cal_gate;
  logic [               15:0] reg_cal_alat;
  logic [              S-1:0] reg_cal_clear;
  logic                       reg_mode_3d;
  logic [   HEM_SENSOR_W-1:0] reg_sensor_count;
  logic                       reg_prior_valid;
  logic [      HEM_VEL_W-1:0] reg_prior_speed;
  logic [      HEM_VEL_W-1:0] reg_prior_yaw;
  logic [HEM_MIN_SPEED_W-1:0] reg_min_speed;
  logic                       ref_done;
  logic [   HEM_SENSOR_W-1:0] ref_sensor;
  logic                       ref_usable;
  logic [     HEM_VEL3_W-1:0] ref_vel;
  logic [ HEM_REF_TRI*FW-1:0] ref_info;
  logic                       fus_done;
  logic [   S*CAL_PRED_W-1:0] fus_cal_pred;
  logic [   S*CAL_KIND_W-1:0] fus_cal_kind;
  logic [              S-1:0] fus_cal_vert;
  logic [   S*CAL_GEOM_W-1:0] dcu_cal_geom;
  logic                       dma_ego_done;
  logic                       cal_busy;
  logic [   S*CAL_CORR_W-1:0] cal_corr;
  logic                       cal_corr_apply;
  logic [              S-1:0] cal_misaligned;
  logic                       cal_rec_valid;
  logic [               39:0] cal_rec_addr;
  logic [    REC_BEATS_W-1:0] cal_rec_beats;
  logic [      CAL_REC_W-1:0] cal_rec_data;
  logic                       dma_cal_rec_ready;
  logic                       dma_cal_bresp;
  logic                       dma_cal_bresp_err;
  logic                       cal_done;
  logic                       cal_wr_err;
  logic                       cal_steps_inc;
  logic [                2:0] cal_status;
  logic [S*CAL_READOUT_GND_W-1:0] cal_readout;

  // Ground jobs of a ground frame, with no ground rows for the step
  logic                       gnd_job_valid;
  logic [                1:0] gnd_job_kind;
  logic [                2:0] gnd_job_sensor;
  logic [               12:0] gnd_job_count;
  logic                       gnd_job_enough;
  logic [                1:0] gnd_job_held;
  logic [              479:0] gnd_job_sums;
  logic [              S-1:0] gnd_job_planes;
  logic [            2*S-1:0] gnd_job_held_all;
  logic                       gnd_active;
  logic                       gnd_fused_done;
  wire                        cal_gjob_ready;
  wire                        cal_gjob_done;
  wire                        cal_gjob_valid;

  hem_cal u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .frm_setup_start  (frm_setup_start),
      .reg_cal_ctrl     (reg_cal_ctrl),
      .reg_cal_step     (reg_cal_step),
      .reg_cal_rec_addr (reg_cal_rec_addr),
      .reg_cal_sigma    (reg_cal_sigma),
      .reg_cal_eps      (reg_cal_eps),
      .reg_cal_var_thr  (reg_cal_var_thr),
      .reg_cal_gate     (reg_cal_gate),
      .reg_cal_alat     (reg_cal_alat),
      .reg_cal_clear    (reg_cal_clear),
      .reg_mode_3d      (reg_mode_3d),
      .reg_sensor_count (reg_sensor_count),
      .reg_prior_valid  (reg_prior_valid),
      .reg_prior_speed  (reg_prior_speed),
      .reg_prior_yaw    (reg_prior_yaw),
      .reg_min_speed    (reg_min_speed),
      .ref_done         (ref_done),
      .ref_sensor       (ref_sensor),
      .ref_usable       (ref_usable),
      .ref_vel          (ref_vel),
      .ref_info         (ref_info),
      .fus_done         (fus_done),
      .fus_cal_pred     (fus_cal_pred),
      .fus_cal_kind     (fus_cal_kind),
      .fus_cal_vert     (fus_cal_vert),
      .dcu_cal_geom     (dcu_cal_geom),
      .dma_ego_done     (dma_ego_done),
      .cal_busy         (cal_busy),
      .cal_corr         (cal_corr),
      .cal_corr_apply   (cal_corr_apply),
      .cal_misaligned   (cal_misaligned),
      .cal_rec_valid    (cal_rec_valid),
      .cal_rec_addr     (cal_rec_addr),
      .cal_rec_beats    (cal_rec_beats),
      .cal_rec_data     (cal_rec_data),
      .dma_cal_rec_ready(dma_cal_rec_ready),
      .dma_cal_bresp    (dma_cal_bresp),
      .dma_cal_bresp_err(dma_cal_bresp_err),
      .cal_done         (cal_done),
      .cal_wr_err       (cal_wr_err),
      .cal_steps_inc    (cal_steps_inc),
      .cal_status       (cal_status),
      .cal_readout      (cal_readout),
      .gnd_job_valid    (gnd_job_valid),
      .gnd_job_kind     (gnd_job_kind),
      .gnd_job_sensor   (gnd_job_sensor),
      .gnd_job_count    (gnd_job_count),
      .gnd_job_enough   (gnd_job_enough),
      .gnd_job_held     (gnd_job_held),
      .gnd_job_sums     (gnd_job_sums),
      .gnd_job_planes   (gnd_job_planes),
      .gnd_job_held_all (gnd_job_held_all),
      .cal_gjob_ready   (cal_gjob_ready),
      .cal_gjob_done    (cal_gjob_done),
      .cal_gjob_valid   (cal_gjob_valid),
      .cal_gjob_plane   (),
      .cal_gjob_held    (),
      .cal_gjob_words   (),
      .cal_gjob_road    (),
      .cal_gjob_suspect (),
      .cal_gjob_ref     (),
      .cal_gjob_rows    (),
      .gnd_active       (gnd_active),
      .gnd_fused_done   (gnd_fused_done),
      .gnd_cal_rows     ({2 * S{1'b0}}),
      .reg_gnd_noise    (32'd4),
      .reg_gnd_suspect  (32'h24),
      .reg_gnd_sigma    (24'hF60001),
      .reg_gnd_cal_gate (16'h038E),
      .reg_ground_z     (16'd0),
      .reg_mount_x      ({16 * S{1'b0}}),
      .reg_mount_y      ({16 * S{1'b0}}),
      .reg_mount_z      ({S{16'd300}})
  );

  // Test settings
  string                   scene;
  int                      seed;
  int                      frame_total;
  int                      passed;
  int                      failed;
  bit                      first_reported;
  longint                  cycles;

  // One frame of the stimulus file
  int                      frame;
  int                      fr_reset_at;
  int                      fr_ego_delay;
  int                      fr_commit_delay;
  int                      fr_rec_hold;
  int                      fr_bresp_err;
  logic   [          39:0] fr_set          [16];
  logic   [CAL_GEOM_W-1:0] fr_geom         [ S];
  logic                    fr_usable       [ S];
  logic   [HEM_VEL3_W-1:0] fr_vel          [ S];
  logic   [        FW-1:0] fr_info         [ S] [HEM_REF_TRI];
  logic   [        FW-1:0] fr_pred         [ S] [          3];
  logic   [           1:0] fr_kind         [ S];
  logic                    fr_vert         [ S];
  logic   [CAL_CORR_W-1:0] want_setup_corr [ S];
  logic                    want_apply;
  logic   [           7:0] want_misaligned;
  logic   [          31:0] want_setup_word [ S] [      WORDS];
  logic   [          31:0] want_step_word  [ S] [      WORDS];
  logic   [CAL_CORR_W-1:0] want_step_corr  [ S];
  int                      want_beats;
  logic   [         127:0] want_beat       [ S];

  // Expected results of the step that runs
  logic   [          31:0] pend_word       [ S] [      WORDS];
  logic   [          31:0] pend_before     [ S] [      WORDS];
  logic   [CAL_CORR_W-1:0] pend_corr       [ S];
  logic                    pend_apply;
  logic   [           7:0] pend_misaligned;
  bit                      pend_rec_en;
  bit                      pend_full;
  int                      pend_frame;
  bit                      checking;

  // Expected records and responses in flight
  logic   [          39:0] exp_rec_addr    [ $];
  int                      exp_rec_beats   [ $];
  logic   [ CAL_REC_W-1:0] exp_rec_data    [ $];
  bit                      exp_rec_err     [ $];
  int                      exp_rec_hold    [ $];
  string                   exp_rec_frame   [ $];

  // Observed pulses and step times
  bit                      in_reset;
  bit                      step_on;
  bit                      want_wr_err;
  int                      steps_seen;
  int                      done_seen;
  int                      wr_err_seen;
  int                      resp_seen;
  int                      records_seen;
  int                      errors_sent;
  int                      pending;
  longint                  last_due;
  int                      since_resp;
  longint                  busy_rise;
  longint                  fus_cycle;
  int                      step_cycles;
  int                      step_worst;
  int                      step_worst_6x3d;
  int                      holds;
  bit                      clean_start;
  bit                      words_in_step;

  // Clock and watchdog
  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("TEST FAILED: watchdog at %0d cycles (scene %s, seed %0d, frame %0d)", cycles,
               scene, seed, frame);
      $finish;
    end
  end

  // Report a comparison by field name
  function automatic void compare(input string where, input string field, input logic [127:0] got,
                                  input logic [127:0] want);
    if (got === want) begin
      passed++;
      return;
    end
    failed++;
    if (!first_reported) begin
      first_reported = 1'b1;
      $display(
          "FIRST MISMATCH scene %s seed %0d frame %0d: %s field %s (expected %0h, got %0h) at cycle %0d",
          scene, seed, frame, where, field, want, got, cycles);
    end else if (failed <= 40) begin
      $display(
          "MISMATCH scene %s seed %0d frame %0d: %s field %s (expected %0h, got %0h) at cycle %0d",
          scene, seed, frame, where, field, want, got, cycles);
    end
  endfunction

  function automatic void fail(input string where, input string text);
    compare(where, text, 0, 1);
  endfunction

  // Stop on an unreadable input file
  function automatic void abort(input string text);
    $display("TEST FAILED: %s", text);
    $finish;
  endfunction

  // Read the test's settings
  task automatic read_config();
    int    fd;
    string key;
    string text;
    fd = $fopen("config.txt", "r");
    if (fd == 0) abort("config.txt is missing");
    while ($fscanf(
        fd, "%s %s", key, text
    ) == 2) begin
      case (key)
        "scene":  scene = text;
        "seed":   seed = text.atoi();
        "frames": frame_total = text.atoi();
        default:  ;
      endcase
    end
    $fclose(fd);
  endtask

  // Read the next frame of stim.txt, 0 at its end
  function automatic bit read_frame(input int fd);
    string tag;
    int    count;
    int    want;
    if ($fscanf(fd, "%s", tag) != 1 || tag != "F") return 1'b0;
    count = $fscanf(
        fd,
        "%d %d %d %d %d %d",
        frame,
        fr_reset_at,
        fr_ego_delay,
        fr_commit_delay,
        fr_rec_hold,
        fr_bresp_err
    );
    void'($fscanf(fd, "%s", tag));
    for (int i = 0; i < 16; i++) count += $fscanf(fd, "%h", fr_set[i]);
    void'($fscanf(fd, "%s", tag));
    for (int s = 0; s < S; s++) count += $fscanf(fd, "%h", fr_geom[s]);
    for (int s = 0; s < S; s++) begin
      void'($fscanf(fd, "%s", tag));
      count += $fscanf(fd, "%d %h", fr_usable[s], fr_vel[s]);
      for (int i = 0; i < HEM_REF_TRI; i++) count += $fscanf(fd, "%h", fr_info[s][i]);
      for (int i = 0; i < 3; i++) count += $fscanf(fd, "%h", fr_pred[s][i]);
      count += $fscanf(fd, "%d %d", fr_kind[s], fr_vert[s]);
    end
    void'($fscanf(fd, "%s", tag));
    for (int s = 0; s < S; s++) count += $fscanf(fd, "%h", want_setup_corr[s]);
    count += $fscanf(fd, "%d %h", want_apply, want_misaligned);
    for (int s = 0; s < S; s++) begin
      for (int w = 0; w < WORDS; w++) count += $fscanf(fd, "%h", want_setup_word[s][w]);
    end
    void'($fscanf(fd, "%s", tag));
    for (int s = 0; s < S; s++) begin
      for (int w = 0; w < WORDS; w++) count += $fscanf(fd, "%h", want_step_word[s][w]);
    end
    for (int s = 0; s < S; s++) count += $fscanf(fd, "%h", want_step_corr[s]);
    count += $fscanf(fd, "%d", want_beats);
    for (int b = 0; b < want_beats; b++) count += $fscanf(fd, "%h", want_beat[b]);
    want = 6 + 16 + S + S * (2 + HEM_REF_TRI + 3 + 2) + S + 2 + S * WORDS + S * WORDS + S + 1 +
        want_beats;
    if (count != want)
      abort($sformatf("frame %0d of stim.txt has %0d of %0d fields", frame, count, want));
    return 1'b1;
  endfunction

  // Frame settings in stim.txt order
  function automatic bit cal_en();
    return fr_set[0][0];
  endfunction

  function automatic bit rec_en();
    return fr_set[0][2];
  endfunction

  function automatic int sensor_count();
    return int'(fr_set[11]);
  endfunction

  // Drive the active copies of an accepted START
  task automatic commit_settings();
    reg_cal_ctrl     = fr_set[0][31:0];
    reg_cal_step     = fr_set[1][31:0];
    reg_cal_rec_addr = fr_set[2];
    reg_cal_sigma    = fr_set[3][23:0];
    reg_cal_eps      = fr_set[4][23:0];
    reg_cal_var_thr  = fr_set[5][23:0];
    reg_cal_gate     = fr_set[6][15:0];
    reg_cal_alat     = fr_set[7][15:0];
    reg_cal_clear    = fr_set[8][S-1:0];
    reg_mode_3d      = fr_set[9][0];
    reg_sensor_count = fr_set[11][HEM_SENSOR_W-1:0];
    reg_prior_valid  = fr_set[12][0];
    reg_prior_speed  = fr_set[13][HEM_VEL_W-1:0];
    reg_prior_yaw    = fr_set[14][HEM_VEL_W-1:0];
    reg_min_speed    = fr_set[15][HEM_MIN_SPEED_W-1:0];
  endtask

  // Scramble inputs outside their valid windows
  task automatic scramble_refiner();
    ref_sensor = HEM_SENSOR_W'($urandom);
    ref_usable = 1'($urandom);
    ref_vel    = {$urandom, $urandom};
    for (int i = 0; i < HEM_REF_TRI * FW / 32 + 1; i++) ref_info[i*32+:32] = $urandom;
  endtask

  task automatic scramble_fusion();
    for (int i = 0; i < S * CAL_PRED_W / 32 + 1; i++) fus_cal_pred[i*32+:32] = $urandom;
    fus_cal_kind = (S * CAL_KIND_W)'($urandom);
    fus_cal_vert = S'($urandom);
  endtask

  task automatic scramble_geometry();
    for (int i = 0; i < S * CAL_GEOM_W / 32 + 1; i++) dcu_cal_geom[i*32+:32] = $urandom;
  endtask

  // Compare the read-out words of every sensor
  task automatic check_readouts(input string where, input logic [31:0] words[S][WORDS]);
    string names[WORDS] = '{
        "CAL_EST",
        "CAL_EST_ROLL",
        "CAL_CORR",
        "CAL_CORR_ROLL",
        "CAL_FLAGS",
        "CAL_UPDATES",
        "CAL_REJECTS"
    };
    for (int s = 0; s < S; s++) begin
      for (int w = 0; w < WORDS; w++) begin
        compare(where, $sformatf("sensor %0d %s", s, names[w]),
                cal_readout[s*CAL_READOUT_GND_W+w*32+:32], words[s][w]);
      end
    end
  endtask

  task automatic check_corr(input string where, input logic [CAL_CORR_W-1:0] corr[S]);
    for (int s = 0; s < S; s++) begin
      compare(where, $sformatf("sensor %0d cal_corr", s), cal_corr[s*CAL_CORR_W+:CAL_CORR_W],
              corr[s]);
    end
  endtask

  // A read-out word read while the step runs holds its value before or after the sensor's update
  function automatic void check_sensor_words();
    for (int s = 0; s < S; s++) begin
      for (int w = 0; w < WORDS; w++) begin
        logic [31:0] word;
        word = cal_readout[s*CAL_READOUT_GND_W+w*32+:32];
        if (word !== pend_before[s][w] && word !== pend_word[s][w]) begin
          fail($sformatf("in the step of frame %0d", pend_frame), $sformatf(
               "sensor %0d word %0d %h, before %h, after %h",
               s,
               w,
               word,
               pend_before[s][w],
               pend_word[s][w]
               ));
        end
      end
    end
  endfunction

  // Frame controller: START accepted, then the mount matrices start once no step runs
  task automatic start_frame();
    string where;
    where = "after frm_setup_start";
    repeat (fr_commit_delay) @(negedge clk);
    commit_settings();
    @(negedge clk);
    while (ground_busy) @(negedge clk);
    if (cal_busy) begin
      holds++;
      while (cal_busy) @(negedge clk);
    end
    frm_setup_start = 1'b1;
    @(negedge clk);
    frm_setup_start = 1'b0;
    check_corr(where, want_setup_corr);
    compare(where, "cal_corr_apply", cal_corr_apply, want_apply);
    compare(where, "cal_misaligned", cal_misaligned, want_misaligned[S-1:0]);
    check_readouts(where, want_setup_word);
  endtask

  // DCU geometry, then the refiner results in sensor order
  task automatic run_fit();
    scramble_geometry();
    repeat ($urandom_range(8, 120)) @(negedge clk);
    for (int s = 0; s < S; s++) dcu_cal_geom[s*CAL_GEOM_W+:CAL_GEOM_W] = fr_geom[s];
    for (int s = 0; s < sensor_count(); s++) begin
      repeat ($urandom_range(
          0, 3
      ) == 0 ? $urandom_range(
          30, 400
      ) : $urandom_range(
          1, 12
      ))
      @(negedge clk);
      ref_done   = 1'b1;
      ref_sensor = HEM_SENSOR_W'(s);
      ref_usable = fr_usable[s];
      ref_vel    = fr_vel[s];
      for (int i = 0; i < HEM_REF_TRI; i++) ref_info[i*FW+:FW] = fr_info[s][i];
      @(negedge clk);
      ref_done = 1'b0;
      scramble_refiner();
      if (s == 0) scramble_fusion();
    end
    repeat ($urandom_range(20, 300)) @(negedge clk);
  endtask

  // Fusion's references with fus_done
  task automatic finish_fusion();
    for (int s = 0; s < S; s++) begin
      for (int i = 0; i < 3; i++) fus_cal_pred[s*CAL_PRED_W+i*FW+:FW] = fr_pred[s][i];
      fus_cal_kind[s*CAL_KIND_W+:CAL_KIND_W] = fr_kind[s];
      fus_cal_vert[s] = fr_vert[s];
    end
    fus_done        = 1'b1;
    clean_start     = exp_rec_addr.size() == 0 && !cal_rec_valid;
    pend_word       = want_step_word;
    pend_before     = want_setup_word;
    pend_corr       = want_step_corr;
    pend_apply      = want_apply;
    pend_misaligned = want_misaligned;
    pend_rec_en     = rec_en();
    pend_full       = fr_set[9][0] && sensor_count() == S;
    pend_frame      = frame;
    @(negedge clk);
    fus_done = 1'b0;
  endtask

  // Queue the frame's record for the DMA model
  task automatic expect_record();
    logic [CAL_REC_W-1:0] data;
    data = '0;
    for (int b = 0; b < want_beats; b++) data[b*CAL_REC_BEAT_W+:CAL_REC_BEAT_W] = want_beat[b];
    exp_rec_addr.push_back(fr_set[2]);
    exp_rec_beats.push_back(want_beats);
    exp_rec_data.push_back(data);
    exp_rec_err.push_back(fr_bresp_err != 0);
    exp_rec_hold.push_back(fr_rec_hold);
    exp_rec_frame.push_back($sformatf("frame %0d record", frame));
  endtask

  // Wait for the end of the step and check its results
  task automatic finish_step();
    string where;
    int    waited;
    int    steps_before;
    int    done_before;
    checking     = 1'b1;
    where        = $sformatf("at the end of the step of frame %0d", pend_frame);
    steps_before = steps_seen;
    done_before  = done_seen;
    waited       = 0;
    while (!step_on && waited < 4) begin
      @(negedge clk);
      waited++;
    end
    if (!step_on) begin
      fail(where, "cal_busy did not rise after fus_done");
      checking = 1'b0;
      return;
    end
    while (cal_busy && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (cal_busy) begin
      fail(where, "cal_busy did not fall");
      checking = 1'b0;
      return;
    end

    // Read-outs before the next START can clear them
    check_readouts(where, pend_word);
    check_corr(where, pend_corr);
    compare(where, "cal_corr_apply", cal_corr_apply, pend_apply);
    compare(where, "cal_misaligned", cal_misaligned, pend_misaligned[S-1:0]);
    repeat (2) @(negedge clk);
    compare(where, "cal_steps_inc pulses", steps_seen - steps_before, 1);
    if (!pend_rec_en) compare(where, "cal_done pulses without REC_EN", done_seen - done_before, 1);
    if (clean_start) begin
      if (step_cycles > step_worst) step_worst = step_cycles;
      if (pend_full) begin
        if (step_cycles > step_worst_6x3d) step_worst_6x3d = step_cycles;
        // A step of a ground frame also waits for the fused job, so only a step without ground is timed
        if (step_cycles >= STEP_LIMIT && !ground_frames) fail(where, $sformatf("step of %0d cycles", step_cycles));
      end
    end
    checking = 1'b0;
  endtask

  // Reset the unit while the step runs
  task automatic reset_in_step();
    string where;
    where = "after a reset in the step";
    repeat (fr_reset_at) @(negedge clk);
    if (!cal_busy) fail(where, "cal_busy low at the planned reset");
    rst_n    = 1'b0;
    in_reset = 1'b1;
    @(negedge clk);
    exp_rec_addr.delete();
    exp_rec_beats.delete();
    exp_rec_data.delete();
    exp_rec_err.delete();
    exp_rec_hold.delete();
    exp_rec_frame.delete();
    repeat (3) @(negedge clk);
    compare(where, "cal_busy", cal_busy, 0);
    compare(where, "cal_rec_valid", cal_rec_valid, 0);
    compare(where, "cal_corr", cal_corr, 0);
    compare(where, "cal_corr_apply", cal_corr_apply, 0);
    compare(where, "cal_misaligned", cal_misaligned, 0);
    compare(where, "cal_status", cal_status, 0);
    compare(where, "cal_readout", |cal_readout, 0);
    rst_n       = 1'b1;
    want_wr_err = 1'b0;
    @(negedge clk);
    in_reset = 1'b0;
    $display("cal_unit: frame %0d reset %0d cycles into its step", frame, fr_reset_at);
  endtask

  // Run one frame from its START to its ego record, the step going on beside
  task automatic run_frame();
    start_frame();
    run_fit();
    finish_fusion();
    if (fr_reset_at > 0) begin
      reset_in_step();
      return;
    end
    if (cal_en()) begin
      if (rec_en()) expect_record();
      fork
        finish_step();
      join_none
    end else begin
      repeat (40) @(negedge clk);
      compare("without CAL_EN", "cal_busy", step_on, 0);
    end
    repeat (fr_ego_delay) @(negedge clk);
    dma_ego_done = 1'b1;
    @(negedge clk);
    dma_ego_done = 1'b0;
  endtask

  // Watch the step pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      step_on <= 1'b0;
    end else begin
      if (fus_done) fus_cycle <= cycles;
      if (cal_busy && !step_on) begin
        step_on   <= 1'b1;
        busy_rise <= cycles;
        if (cycles != fus_cycle + 1) fail("cal_busy", "rise not in the cycle after fus_done");
      end
      if (!cal_busy && step_on) begin
        step_on     <= 1'b0;
        step_cycles <= int'(cycles - busy_rise);
      end
      if (cal_steps_inc) steps_seen <= steps_seen + 1;
      if (cal_done && !dma_cal_bresp) done_seen <= done_seen + 1;
      if (cal_wr_err) wr_err_seen <= wr_err_seen + 1;
      if (dma_cal_bresp) begin
        compare("at dma_cal_bresp", "cal_done", cal_done, 1);
        compare("at dma_cal_bresp", "cal_wr_err", cal_wr_err, dma_cal_bresp_err);
      end else begin
        if (cal_wr_err) fail("cal_wr_err", "pulse without a write response");
        if (cal_done && !cal_steps_inc)
          fail("cal_done", "pulse without a write response or a step end");
      end
      since_resp <= dma_cal_bresp ? 0 : since_resp + 1;
      if (!dma_cal_bresp && since_resp > 2 && cal_status[2] !== want_wr_err)
        fail("cal_status", "WR_ERR differs from the last response");
      if (cal_status[0] !== cal_busy) fail("cal_status", "BUSY differs from cal_busy");
      if (cal_busy && checking && words_in_step) check_sensor_words();
      if (cal_status[1] !== 1'b0) fail("cal_status", "HOLD set");
    end
  end

  // Outputs that change only at frm_setup_start or while a step runs
  logic [   S*CAL_CORR_W-1:0] corr_q;
  logic                       apply_q;
  logic [              S-1:0] misaligned_q;
  logic [S*CAL_READOUT_GND_W-1:0] readout_q;
  logic                       setup_q;
  logic                       running_q;

  always @(posedge clk) begin
    if (rst_n && !in_reset && !setup_q) begin
      if (cal_misaligned !== misaligned_q) fail("cal_misaligned", "change without frm_setup_start");
      if (!cal_busy && !running_q) begin
        if (cal_corr !== corr_q) fail("cal_corr", "change outside a step");
        if (cal_corr_apply !== apply_q) fail("cal_corr_apply", "change outside a step");
        if (cal_readout !== readout_q) fail("cal_readout", "change outside a step");
      end
    end
    corr_q       <= cal_corr;
    apply_q      <= cal_corr_apply;
    misaligned_q <= cal_misaligned;
    readout_q    <= cal_readout;
    setup_q      <= frm_setup_start;
    running_q    <= cal_busy;
  end

  // The frame controller never starts the mount matrices while a step runs
  a_setup_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frm_setup_start |-> !cal_busy);

  // DMA record writer with held-off ready and write responses
  initial begin : dma_records
    dma_cal_rec_ready = 1'b0;
    forever begin
      @(negedge clk);
      if (cal_rec_valid && !in_reset) begin
        string where;
        int    hold;
        where = exp_rec_frame.size() > 0 ? exp_rec_frame[0] : "unexpected record";
        hold  = exp_rec_hold.size() > 0 ? exp_rec_hold[0] : 0;
        repeat (hold) begin
          @(negedge clk);
          if (!cal_rec_valid && !in_reset)
            fail(where, "cal_rec_valid fell before dma_cal_rec_ready");
        end
        if (!cal_rec_valid || in_reset) continue;
        dma_cal_rec_ready = 1'b1;
        @(posedge clk);
        if (exp_rec_addr.size() == 0) begin
          fail(where, "cal_rec_valid");
        end else begin
          compare(where, "cal_rec_addr", cal_rec_addr, exp_rec_addr[0]);
          compare(where, "cal_rec_beats", cal_rec_beats, exp_rec_beats[0]);
          for (int b = 0; b < exp_rec_beats[0]; b++) begin
            compare(where, $sformatf("beat %0d", b), cal_rec_data[b*CAL_REC_BEAT_W+:CAL_REC_BEAT_W],
                    exp_rec_data[0][b*CAL_REC_BEAT_W+:CAL_REC_BEAT_W]);
          end
          respond(exp_rec_err[0]);
          void'(exp_rec_addr.pop_front());
          void'(exp_rec_beats.pop_front());
          void'(exp_rec_data.pop_front());
          void'(exp_rec_err.pop_front());
          void'(exp_rec_hold.pop_front());
          void'(exp_rec_frame.pop_front());
        end
        records_seen++;
        @(negedge clk);
        dma_cal_rec_ready = 1'b0;
      end
    end
  end

  // Answer a taken record in write order after a random delay
  task automatic respond(input bit error);
    longint due;
    due = cycles + $urandom_range(4, 300);
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    pending++;
    fork
      begin
        while (cycles < due && !in_reset) @(negedge clk);
        if (!in_reset) begin
          dma_cal_bresp     = 1'b1;
          dma_cal_bresp_err = error;
          want_wr_err       = error;
          errors_sent += error;
          resp_seen++;
          @(negedge clk);
          dma_cal_bresp     = 1'b0;
          dma_cal_bresp_err = 1'b0;
        end
        pending--;
      end
    join_none
  endtask

  // Write-error status bit after every response has settled
  task automatic check_wr_err(input string where);
    compare(where, "CAL_STATUS.WR_ERR", cal_status[2], want_wr_err);
  endtask

  // Let every record and response of the run drain
  task automatic drain();
    int waited;
    waited = 0;
    while ((exp_rec_addr.size() > 0 || pending > 0 || cal_busy || checking) && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    if (exp_rec_addr.size() > 0)
      fail("at the end", $sformatf("%0d records not written", exp_rec_addr.size()));
    compare("at the end", "cal_rec_valid", cal_rec_valid, 0);
    check_wr_err("at the end");
  endtask

  // Ground frames: every frame offers the pass jobs and the fused job, and ends the fused job
  // before or after fus_done. Without ground rows the step must match the model as before.
  bit ground_frames;
  bit ground_busy;
  bit fus_seen;

  always @(posedge clk) begin
    if (frm_setup_start) fus_seen <= 1'b0;
    else if (fus_done) fus_seen <= 1'b1;
  end

  int ground_jobs;
  int ground_late;

  task automatic offer_job(input logic [1:0] kind, input logic [2:0] sensor, input bit enough);
    int waited;
    gnd_job_kind = kind;
    gnd_job_sensor = sensor;
    gnd_job_count = enough ? 13'($urandom_range(20, 4000)) : 13'($urandom_range(0, 3));
    gnd_job_enough = enough;
    gnd_job_held = kind == 2'd1 ? 2'($urandom_range(0, 3)) : 2'd0;
    for (int w = 0; w < 15; w++) gnd_job_sums[w*32+:32] = $urandom;
    gnd_job_sums[47:0] = 48'($urandom_range(1, 1 << 20));
    gnd_job_planes = kind == 2'd2 ? S'($urandom) : '0;
    gnd_job_held_all = kind == 2'd2 ? (2 * S)'($urandom) : '0;
    gnd_job_valid = 1'b1;
    while (!cal_gjob_ready) @(negedge clk);
    @(negedge clk);
    gnd_job_valid = 1'b0;
    waited = 0;
    while (!cal_gjob_done && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!cal_gjob_done) fail("ground job", "no cal_gjob_done");
    if (kind != 2'd2 && cal_gjob_valid !== enough) fail("ground job", "cal_gjob_valid differs from the count test");
    ground_jobs++;
  endtask

  initial begin : ground_agent
    gnd_job_valid = 1'b0;
    gnd_job_kind = '0;
    gnd_job_sensor = '0;
    gnd_job_count = '0;
    gnd_job_enough = 1'b0;
    gnd_job_held = '0;
    gnd_job_sums = '0;
    gnd_job_planes = '0;
    gnd_job_held_all = '0;
    gnd_active = 1'b0;
    gnd_fused_done = 1'b0;
    ground_jobs = 0;
    ground_late = 0;
    ground_busy = 1'b0;
    ground_frames = $test$plusargs("ground_frames");
    if (ground_frames) begin
      forever begin
        @(negedge clk);
        if (frm_setup_start) begin
          bit late;
          ground_busy = 1'b1;
          gnd_active = 1'b1;
          repeat ($urandom_range(20, 200)) @(negedge clk);
          for (int s = 0; s < S; s++) begin
            bit enough;
            enough = $urandom_range(0, 4) != 0;
            offer_job(2'd0, 3'(s), enough);
            if (enough) offer_job(2'd1, 3'(s), $urandom_range(0, 4) != 0);
          end
          late = $urandom_range(0, 3) == 0;
          if (late) begin
            while (!fus_seen) @(negedge clk);
            repeat ($urandom_range(1, 300)) @(negedge clk);
            ground_late++;
          end
          offer_job(2'd2, 3'd0, 1'b1);
          repeat ($urandom_range(1, 4)) @(negedge clk);
          gnd_fused_done = 1'b1;
          @(negedge clk);
          gnd_fused_done = 1'b0;
          ground_busy = 1'b0;
        end
      end
    end
  end

  initial begin : main
    int fd;
    int frames;
    passed            = 0;
    failed            = 0;
    frames            = 0;
    holds             = 0;
    step_worst        = 0;
    step_worst_6x3d   = 0;
    steps_seen        = 0;
    done_seen         = 0;
    wr_err_seen       = 0;
    resp_seen         = 0;
    records_seen      = 0;
    errors_sent       = 0;
    pending           = 0;
    last_due          = 0;
    dma_cal_bresp     = 1'b0;
    dma_cal_bresp_err = 1'b0;
    since_resp        = 0;
    checking          = 1'b0;
    want_wr_err       = 1'b0;
    in_reset          = 1'b0;
    fus_cycle         = -10;
    rst_n             = 1'b0;
    frm_setup_start   = 1'b0;
    ref_done          = 1'b0;
    fus_done          = 1'b0;
    dma_ego_done      = 1'b0;
    reg_cal_ctrl      = '0;
    reg_cal_step      = '0;
    reg_cal_rec_addr  = '0;
    reg_cal_sigma     = '0;
    reg_cal_eps       = '0;
    reg_cal_var_thr   = '0;
    reg_cal_gate      = '0;
    reg_cal_alat      = '0;
    reg_cal_clear     = '0;
    reg_mode_3d       = 1'b0;
    reg_sensor_count  = '0;
    reg_prior_valid   = 1'b0;
    reg_prior_speed   = '0;
    reg_prior_yaw     = '0;
    reg_min_speed     = '0;
    scramble_refiner();
    scramble_fusion();
    scramble_geometry();
    read_config();
    words_in_step = $test$plusargs("words_in_step");
    fd = $fopen("stim.txt", "r");
    if (fd == 0) abort("stim.txt is missing");
    $display("cal_unit: scene %s, seed %0d, %0d frames", scene, seed, frame_total);
    repeat (5) @(negedge clk);
    compare("in reset", "cal_busy", cal_busy, 0);
    compare("in reset", "cal_readout", |cal_readout, 0);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Frames
    while (read_frame(
        fd
    )) begin
      run_frame();
      frames++;
      if (frames % 10 == 0 || frames == frame_total) begin
        $display(
            "cal_unit: %0d of %0d frames, %0d steps, %0d records, %0d held STARTs, %0d passed, %0d failed",
            frames, frame_total, steps_seen, records_seen, holds, passed, failed);
      end
    end
    $fclose(fd);
    drain();
    compare("at the end", "frames", frames, frame_total);
    compare("at the end", "cal_wr_err pulses", wr_err_seen, errors_sent);
    if (ground_frames) $display("cal_unit: %0d ground jobs, %0d fused jobs after fus_done", ground_jobs, ground_late);
    $display("cal_unit: longest step %0d cycles, longest 6-sensor 3-D step %0d cycles (limit %0d)",
             step_worst, step_worst_6x3d, STEP_LIMIT);
    $display(
        "cal_unit: %0d frames, %0d steps, %0d records, %0d responses, %0d write errors, %0d held STARTs",
        frames, steps_seen, records_seen, resp_seen, wr_err_seen, holds);
    $display("cal_unit: %0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
