// Twist filter unit test

`timescale 1ns / 1ps

module hem_kf_tb;

  `include "hem_params.vh"
  `include "hem_kf.vh"

  localparam int FW = HEM_FLT_W;
  localparam int MAX_EVENTS = 8192;
  localparam int MAX_MEAS = 512;
  localparam int WAIT_LIMIT = 3000000;
  localparam longint CYCLE_LIMIT = 40000000;
  localparam int SETTLE = 4000;
  localparam int JOBS = 8;
  localparam int JOB_UPDATE = 4;
  localparam int JOB_COPY_CUR = 3;
  localparam int JOB_CUR_STEP = 0;
  localparam int JOB_OUT = 7;
  localparam int ANCHOR_LIMIT = 1500;
  localparam int UPDATE_LIMIT = 100000;
  localparam int AIM_LEAD = 8;
  localparam int AIM_IDLE = 2000;
  localparam int ALT_PHASE = 100;
  localparam int AIM_PAIR = 0;
  localparam int AIM_PROBE = 1;
  localparam int AIM_FUS = 2;
  localparam int SNAP_ZERO = 0;
  localparam int SNAP_STATE = 1;

  // Unit under test
  `include "hem_kf_dut.svh"

  // Test settings
  string                   scene;
  int                      seed;
  int                      phases;
  string                   sink_mode;
  int                      expect_out_drop;
  int                      expect_stall;
  int                      measure_cycles;
  string                   timing;
  int                      imu_gap;
  string                   probe_kind;
  int                      probe_index;
  int                      passed;
  int                      failed;
  bit                      first_reported;
  longint                  cycles;

  // Events
  byte                     ev_kind       [MAX_EVENTS];
  logic [           127:0] ev_beat       [MAX_EVENTS];
  int                      ev_judged     [MAX_EVENTS];
  int                      ev_taken      [MAX_EVENTS];
  int                      ev_queue      [MAX_EVENTS];
  int                      ev_value      [MAX_EVENTS];
  int                      ev_slot       [MAX_EVENTS];
  int                      ev_arg        [MAX_EVENTS] [3];
  int                      ev_mask       [MAX_EVENTS];
  int                      event_count;
  logic [            39:0] set_value     [MAX_MEAS] [20];
  logic [            31:0] meas_word     [MAX_MEAS] [23];
  logic [          FW-1:0] meas_flt      [MAX_MEAS] [20];
  int                      slot_count;

  // Progress shared by the drivers
  int                      frame_next;
  int                      current_event;
  int                      imu_taken;
  longint                  last_take;
  bit                      release_beat;
  bit                      in_reset;
  bit                      check_reset_ports;
  int                      imu_floor;
  int                      beats_before;
  int                      phase;
  bit                      rec_hold;

  // Aimed events and the probe of the first phase
  longint                  phase_start;
  longint                  probe_cycle;
  bit                      probe_found;
  int                      probe_seen;
  longint                  event_cycle;
  longint                  frame_aim;
  int                      aim_beat;
  longint                  aim_cycle;
  int                      aim_offset;
  longint                  commit_cycle;
  longint                  aim_taken;
  longint                  aim_commit;
  int                      aim_base;
  longint                  fus_cycle;
  bit                      prev_rec_valid;
  bit                      prev_init;

  // Alternative outcome of the phase that the specification leaves free
  int                      alt_counter;
  bit                      alt_armed;
  int                      alt_base;
  logic [            31:0] alt_final;
  logic [            31:0] main_final;
  int                      alt_records;

  // Expected results of the phase
  logic [            39:0] exp_rec_addr  [$];
  logic [            31:0] exp_rec_word  [$];
  logic [            31:0] exp_ts        [$];
  logic [           127:0] exp_beat      [longint];
  logic [            31:0] exp_counter   [HEM_KF_COUNTERS];
  logic [            31:0] exp_status;
  int                      exp_done;
  int                      exp_errs;
  int                      exp_beats;
  int                      exp_records;
  int                      exp_samples;
  int                      wr_err_list   [$];

  // Observed results of the phase
  int                      counter       [HEM_KF_COUNTERS];
  int                      done_count;
  int                      err_count;
  int                      rec_count;
  int                      resp_count;
  int                      beat_count;
  int                      last_beat_sample;
  int                      snap_count;
  int                      last_snap_sample;
  int                      stall;
  int                      stall_max;
  bit                      sink_release;

  // Engine job times
  longint                  job_begin;
  int                      job_code;
  int                      job_max       [JOBS];
  int                      job_min       [JOBS];
  int                      job_runs      [JOBS];
  longint                  update_begin;
  int                      update_steps;
  bit                      update_copied;
  int                      update_worst;
  int                      update_worst_steps;

  // Clock and watchdog
  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("TEST FAILED: watchdog at %0d cycles (scene %s, seed %0d)", cycles, scene, seed);
      $finish;
    end
  end

  // Report a comparison by field name
  task automatic compare(input string where, input string field, input logic [127:0] got,
                         input logic [127:0] want);
    if (got === want) begin
      passed++;
      return;
    end
    failed++;
    if (!first_reported) begin
      first_reported = 1'b1;
      $display("FIRST MISMATCH scene %s seed %0d: %s field %s (expected %0h, got %0h) at cycle %0d",
               scene, seed, where, field, want, got, cycles);
    end else if (failed <= 20) begin
      $display("MISMATCH scene %s seed %0d: %s field %s (expected %0h, got %0h) at cycle %0d", scene,
               seed, where, field, want, got, cycles);
    end
  endtask

  task automatic fail(input string text);
    compare(text, "condition", 0, 1);
  endtask

  // Wait for a condition with a cycle limit
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Read the test's settings
  task automatic read_config();
    int    fd;
    string key;
    string text;
    fd = $fopen("config.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: config.txt is missing");
      $finish;
    end
    while ($fscanf(fd, "%s %s", key, text) == 2) begin
      case (key)
        "scene": scene = text;
        "seed": seed = text.atoi();
        "phases": phases = text.atoi();
        "sink": sink_mode = text;
        "expect_out_drop": expect_out_drop = text.atoi();
        "expect_stall": expect_stall = text.atoi();
        "cycles": measure_cycles = text.atoi();
        "timing": timing = text;
        "imu_gap": imu_gap = text.atoi();
        "probe": probe_kind = text;
        "probe_index": probe_index = text.atoi();
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  // Read the event list
  task automatic read_events();
    int    fd;
    string tag;
    int    count;
    fd = $fopen("stim.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: stim.txt is missing");
      $finish;
    end
    event_count = 0;
    slot_count  = 0;
    while ($fscanf(fd, "%s", tag) == 1) begin
      int n;
      n = event_count;
      if (n >= MAX_EVENTS) begin
        $display("TEST FAILED: more than %0d events", MAX_EVENTS);
        $finish;
      end
      ev_kind[n] = tag.getc(0);
      count = 0;
      if (tag == "I") begin
        count = $fscanf(fd, "%h", ev_beat[n]) - 1;
      end else if (tag == "S" || tag == "F" || tag == "E" || tag == "T" || tag == "A" ||
                   tag == "Q" || tag == "H" || tag == "U" || tag == "W" || tag == "N" ||
                   tag == "K") begin
        count = $fscanf(fd, "%d %d %d", ev_judged[n], ev_taken[n], ev_queue[n]) - 3;
        ev_slot[n] = slot_count;
        if (tag == "S") begin
          for (int i = 0; i < 20; i++) count += $fscanf(fd, "%h", set_value[slot_count][i]) - 1;
          slot_count++;
        end else if (tag == "F") begin
          for (int i = 0; i < 3; i++) count += $fscanf(fd, "%h", meas_word[slot_count][i]) - 1;
          for (int i = 0; i < 20; i++) count += $fscanf(fd, "%h", meas_flt[slot_count][i]) - 1;
          for (int i = 3; i < 23; i++) count += $fscanf(fd, "%h", meas_word[slot_count][i]) - 1;
          slot_count++;
        end else if (tag == "T" || tag == "Q" || tag == "H" || tag == "W") begin
          count = $fscanf(fd, "%d", ev_value[n]) - 1;
        end else if (tag == "A") begin
          for (int i = 0; i < 3; i++) count += $fscanf(fd, "%d", ev_arg[n][i]) - 1;
        end else if (tag == "K") begin
          count = $fscanf(fd, "%h %h", ev_mask[n], ev_value[n]) - 2;
        end
      end else if (tag != "C" && tag != "P" && tag != "R") begin
        $display("TEST FAILED: unknown event '%s' in stim.txt", tag);
        $finish;
      end
      if (count != 0 || slot_count >= MAX_MEAS) begin
        $display("TEST FAILED: event %0d '%s' is short in stim.txt", n, tag);
        $finish;
      end
      event_count++;
    end
    $fclose(fd);
    $display("kf_unit: %0d events, %0d frame payloads", event_count, slot_count);
  endtask

  // Read the expected results of a phase
  task automatic read_expected(input int number);
    int               fd;
    logic [     39:0] address;
    logic [     31:0] word;
    logic [    127:0] beat;
    longint           index;
    int               updates;
    int               value;
    exp_rec_addr.delete();
    exp_rec_word.delete();
    exp_ts.delete();
    exp_beat.delete();
    wr_err_list.delete();

    fd = $fopen($sformatf("records_%0d.txt", number), "r");
    while ($fscanf(fd, "%h", address) == 1) begin
      exp_rec_addr.push_back(address);
      for (int w = 0; w < 16; w++) begin
        void'($fscanf(fd, "%h", word));
        exp_rec_word.push_back(word);
      end
    end
    $fclose(fd);

    fd = $fopen($sformatf("samples_%0d.txt", number), "r");
    while ($fscanf(fd, "%h", word) == 1) exp_ts.push_back(word);
    $fclose(fd);

    fd = $fopen($sformatf("beats_%0d.txt", number), "r");
    while ($fscanf(fd, "%d %d %h", index, updates, beat) == 3) begin
      exp_beat[index*64+(updates%64)] = beat;
    end
    $fclose(fd);

    fd = $fopen($sformatf("final_%0d.txt", number), "r");
    for (int i = 0; i < HEM_KF_COUNTERS; i++) void'($fscanf(fd, "%h", exp_counter[i]));
    void'($fscanf(fd, "%h %d %d %d %d %d", exp_status, exp_done, exp_errs, exp_beats, exp_records,
                  exp_samples));
    while ($fscanf(fd, "%d", value) == 1 && value >= 0) wr_err_list.push_back(value);
    $fclose(fd);

    // Note the phase's other outcome, if the model gives one
    alt_counter = -1;
    alt_armed   = 1'b0;
    fd = $fopen($sformatf("alt_%0d.txt", number), "r");
    if (fd != 0) begin
      void'($fscanf(fd, "%d", alt_counter));
      $fclose(fd);
      main_final = exp_counter[alt_counter];
      fd = $fopen($sformatf("final_%0d.txt", number + ALT_PHASE), "r");
      for (int i = 0; i <= alt_counter; i++) void'($fscanf(fd, "%h", alt_final));
      $fclose(fd);
      alt_records = 0;
      fd = $fopen($sformatf("records_%0d.txt", number + ALT_PHASE), "r");
      while ($fscanf(fd, "%h", address) == 1) begin
        alt_records++;
        for (int w = 0; w < 16; w++) void'($fscanf(fd, "%h", word));
      end
      $fclose(fd);
    end
    $display("kf_unit: phase %0d expects %0d records, %0d samples, %0d beat values", number,
             exp_rec_addr.size(), exp_ts.size(), exp_beat.num());
  endtask

  string counter_names[HEM_KF_COUNTERS] = '{
      "KF_SAMPLES",
      "KF_DROP_SAMPLE",
      "KF_TB_RESET",
      "KF_RING_ADV",
      "KF_REJECT",
      "KF_LATE",
      "KF_MEAS_DROP",
      "KF_OUT_DROP",
      "KF_UPDATES",
      "KF_FLUSH",
      "KF_TIMEOUTS",
      "KF_WR_ERR"
  };

  // Switch to the model's other outcome when the filter has taken it
  task automatic decide_outcome();
    alt_armed = 1'b0;
    if (counter[alt_counter] == alt_final && alt_final != main_final) begin
      $display("kf_unit: phase %0d takes the model's other outcome (%s %0d) at cycle %0d", phase,
               counter_names[alt_counter], counter[alt_counter], cycles);
      read_expected(phase + ALT_PHASE);
    end else begin
      $display("kf_unit: phase %0d takes the model's first outcome (%s %0d, other %0d) at cycle %0d",
               phase, counter_names[alt_counter], counter[alt_counter], alt_final, cycles);
    end
  endtask

  always @(negedge clk) begin
    if (alt_armed && !in_reset && counter[alt_counter] != alt_base) decide_outcome();
  end

  // Note the probed event: a record offered, or the last cycle with the filter initialized
  task automatic note_event(input longint cycle);
    if (probe_seen++ != probe_index) return;
    event_cycle = cycle - phase_start;
    if (phase == 0) begin
      probe_cycle = event_cycle;
      probe_found = 1'b1;
    end
    $display("kf_unit: phase %0d: %s event %0d at cycle %0d of the phase", phase, probe_kind,
             probe_index, event_cycle);
  endtask

  always @(posedge clk) begin
    if (in_reset) begin
      prev_rec_valid = 1'b0;
      prev_init      = 1'b0;
    end else begin
      if (probe_kind == "record" && kf_rec_valid && !prev_rec_valid) note_event(cycles);
      if (probe_kind == "uninit" && prev_init && !kf_status[KFS_INIT]) note_event(cycles - 1);
      prev_rec_valid = kf_rec_valid;
      prev_init      = kf_status[KFS_INIT];
    end
  end

  // Clear what the testbench counts in a phase
  task automatic clear_counts();
    for (int i = 0; i < HEM_KF_COUNTERS; i++) counter[i] = 0;
    done_count       = 0;
    err_count        = 0;
    rec_count        = 0;
    resp_count       = 0;
    beat_count       = 0;
    last_beat_sample = -1;
    last_snap_sample = -1;
    imu_taken        = 0;
  endtask

  // Fill the fusion outputs with noise outside their valid window
  task automatic scramble_fusion();
    fus_twist      = {5{$urandom}};
    fus_cov        = {15{$urandom}};
    fus_status     = $urandom;
    fus_kf_info    = {20{$urandom}};
    fus_kf_infovec = {7{$urandom}};
    fus_kf_held    = 5'($urandom);
    fus_kf_failed  = 5'($urandom);
  endtask

  // Commit a START with its active filter settings
  task automatic do_start(input int slot);
    @(negedge clk);
    commit_start(slot);
  endtask

  task automatic commit_start(input int slot);
    commit_cycle = cycles;
    frm_commit   = 1'b1;
    @(negedge clk);
    frm_commit        = 1'b0;
    reg_kf_en         = set_value[slot][0][0];
    reg_kf_out_en     = set_value[slot][1][0];
    reg_kf_reject_max = set_value[slot][2][3:0];
    reg_kf_frame_time = set_value[slot][3][31:0];
    reg_kf_rec_addr   = set_value[slot][4];
    reg_kf_tick       = set_value[slot][5][31:0];
    reg_kf_gap        = set_value[slot][6][31:0];
    reg_kf_timeout    = set_value[slot][7][31:0];
    reg_kf_gate       = set_value[slot][8][23:0];
    reg_kf_q_acc      = set_value[slot][9][23:0];
    reg_kf_q_att      = set_value[slot][10][23:0];
    reg_kf_q_abias    = set_value[slot][11][23:0];
    reg_kf_q_gbias    = set_value[slot][12][23:0];
    reg_kf_r_gyro     = set_value[slot][13][23:0];
    reg_kf_r_vz       = set_value[slot][14][23:0];
    reg_kf_p0_vel     = set_value[slot][15][23:0];
    reg_kf_p0_att     = set_value[slot][16][23:0];
    reg_kf_p0_abias   = set_value[slot][17][23:0];
    reg_kf_p0_gbias   = set_value[slot][18][23:0];
    reg_kf_att_init   = set_value[slot][19][31:0];
    scramble_fusion();
  endtask

  // Hand over the frame's twist solve
  task automatic do_fus_done(input int slot);
    @(negedge clk);
    fus_cycle     = cycles;
    fus_done      = 1'b1;
    fus_kf_held   = meas_word[slot][0][4:0];
    fus_kf_failed = meas_word[slot][1][4:0];
    fus_status    = meas_word[slot][2];
    for (int i = 0; i < 15; i++) fus_kf_info[i*FW+:FW] = meas_flt[slot][i];
    for (int i = 0; i < 5; i++) fus_kf_infovec[i*FW+:FW] = meas_flt[slot][15+i];
    for (int i = 0; i < 5; i++) fus_twist[i*32+:32] = meas_word[slot][3+i];
    for (int i = 0; i < 15; i++) fus_cov[i*32+:32] = meas_word[slot][8+i];
    @(negedge clk);
    fus_done = 1'b0;
  endtask

  task automatic do_ego_done();
    @(negedge clk);
    dma_ego_done = 1'b1;
    @(negedge clk);
    dma_ego_done = 1'b0;
  endtask

  // Wait until the filter has judged what the model had judged before the event
  task automatic sync_event(input int n);
    int waited;
    waited = 0;
    while (!(imu_taken >= ev_taken[n] &&
             counter[KFC_SAMPLES] + counter[KFC_DROP_SAMPLE] + counter[KFC_TB_RESET] >= ev_judged[n] &&
             int'(kf_status[KFS_QUEUE_LSB+:2]) == ev_queue[n] && cycles - last_take >= 64)) begin
      @(negedge clk);
      waited++;
      if (waited == WAIT_LIMIT) begin
        fail($sformatf(
             "event %0d '%c' waits: taken %0d of %0d, judged %0d of %0d, queue %0d of %0d", n,
             ev_kind[n], imu_taken, ev_taken[n],
             counter[KFC_SAMPLES] + counter[KFC_DROP_SAMPLE] + counter[KFC_TB_RESET], ev_judged[n],
             kf_status[KFS_QUEUE_LSB+:2], ev_queue[n]));
        finish_test();
      end
    end
  endtask

  // Wait until KF_STATUS shows the model's bits
  task automatic wait_status(input int n);
    int waited;
    waited = 0;
    while ((kf_status & ev_mask[n]) != ev_value[n] && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    compare($sformatf("phase %0d status event %0d", phase, n), "KF_STATUS", kf_status & ev_mask[n],
            ev_value[n]);
    $display("kf_unit: phase %0d: KF_STATUS %0h at cycle %0d", phase, kf_status, cycles);
  endtask

  // Let the filter finish its work
  task automatic settle(input int quiet);
    int     still;
    int     waited;
    logic [31:0] seen;
    still  = 0;
    waited = 0;
    seen   = kf_status;
    while (still < quiet) begin
      @(negedge clk);
      waited++;
      if (u_dut.eng_start || kf_status !== seen || kf_rec_valid || m_kf_tvalid) begin
        still = 0;
        seen  = kf_status;
      end else begin
        still++;
      end
      if (waited > WAIT_LIMIT) begin
        fail("filter does not settle");
        finish_test();
      end
    end
  endtask

  // Compare a record with the model's
  task automatic check_record(input logic [39:0] address, input logic [511:0] data);
    string names[16] = '{
        "FRAME_TIME",
        "KF_FLAGS",
        "VX",
        "VY",
        "VZ",
        "YAW_RATE",
        "PITCH_RATE",
        "ATTITUDE",
        "BIAS_XY",
        "BIAS_ZP",
        "BIAS_Y_NIS",
        "COV_VX",
        "COV_VY",
        "COV_VZ",
        "COV_YAW_RATE",
        "COV_PITCH_RATE"
    };
    string where;
    where = $sformatf("phase %0d record %0d", phase, rec_count);
    if (rec_count >= exp_rec_addr.size()) begin
      compare(where, "record count", rec_count + 1, exp_rec_addr.size());
      return;
    end
    compare(where, "address", address, exp_rec_addr[rec_count]);
    for (int w = 0; w < 16; w++) begin
      compare(where, names[w], data[w*32+:32], exp_rec_word[rec_count*16+w]);
    end
    $display("kf_unit: record %0d at %0h, frame time %0h, flags %0h, cycle %0d", rec_count, address,
             data[31:0], data[63:32], cycles);
  endtask

  // Saturate a 32-bit word to an 18-bit beat field
  function automatic logic [17:0] sat18(input logic [31:0] word);
    if ($signed(word) > 32'sd131071) return 18'h1FFFF;
    if ($signed(word) < -32'sd131072) return 18'h20000;
    return word[17:0];
  endfunction

  // Compare an output beat with the model's beat for its sample and update count
  task automatic check_beat(input logic [127:0] beat);
    string      names[6] = '{"TIMESTAMP", "VX", "VY", "VZ", "YAW_RATE", "PITCH_RATE"};
    int         index;
    int         count;
    longint     key;
    logic [127:0] want;
    string      where;
    index = last_beat_sample + 1;
    while (index < exp_ts.size() && exp_ts[index] != beat[31:0]) index++;
    where = $sformatf("phase %0d beat %0d (time %0h)", phase, beat_count, beat[31:0]);
    beat_count++;
    if (index >= exp_ts.size()) begin
      compare(where, "TIMESTAMP", beat[31:0], last_beat_sample + 1 < exp_ts.size() ?
              exp_ts[last_beat_sample+1] : 0);
      return;
    end
    last_beat_sample = index;
    count = int'(beat[KFO_UPD_LSB+:KFO_UPD_W]);
    key = longint'(index) * 64 + count;
    if (!exp_beat.exists(key)) begin
      compare($sformatf("%s sample %0d", where, index), "UPDATES", count, 0);
      return;
    end
    want = exp_beat[key];
    compare(where, names[0], beat[31:0], want[31:0]);
    for (int f = 0; f < 5; f++) begin
      compare($sformatf("%s sample %0d updates %0d", where, index, count), names[f+1],
              beat[32+18*f+:18], want[32+18*f+:18]);
    end
  endtask

  // Compare a snapshot taken at a frame time with the record of that frame. After a timeout
  // with no later sample the current state is the anchor copy, and its rates are those of the
  // record's frame-time sample, which is the newest sample.
  task automatic snapshot_at_frame(input logic [7*32-1:0] live, output bit found);
    string names[5] = '{"VX", "VY", "VZ", "YAW_RATE", "PITCH_RATE"};
    found = 1'b0;
    for (int r = 0; r < exp_rec_addr.size(); r++) begin
      logic [31:0] flags;
      flags = exp_rec_word[r*16+KFR_FLAGS];
      if (exp_rec_word[r*16+KFR_FRAME_TIME] == live[31:0] && flags[KFF_APPLIED] && flags[KFF_TIMEOUT] &&
          flags[31:16] == live[6*32+:16]) begin
        for (int f = 0; f < 5; f++) begin
          compare($sformatf("snapshot %0d at frame time %0h", snap_count, live[31:0]), names[f],
                  live[32+32*f+:32], exp_rec_word[r*16+KFR_VX+f]);
        end
        found = 1'b1;
        return;
      end
    end
  endtask

  // Compare a snapshot with the model's beat for the newest sample
  task automatic check_snapshot(input logic [7*32-1:0] live);
    string  names[5] = '{"VX", "VY", "VZ", "YAW_RATE", "PITCH_RATE"};
    int     index;
    int     count;
    longint key;
    logic [127:0] want;
    bit     zero;
    bit     at_frame;
    if (kf_snap !== live) begin
      compare("snapshot", "latched words", kf_snap, live);
      return;
    end
    zero = live[32+:5*32] == '0;
    snap_count++;
    if (zero) return;
    index = last_snap_sample < 0 ? 0 : last_snap_sample;
    while (index < counter[KFC_SAMPLES] && exp_ts[index] != live[31:0]) index++;
    count = int'(live[6*32+:32]) % 64;
    key = longint'(index) * 64 + count;
    if (index >= counter[KFC_SAMPLES]) begin
      snapshot_at_frame(live, at_frame);
      if (at_frame) return;
    end
    if (index >= counter[KFC_SAMPLES] || !exp_beat.exists(key)) begin
      compare($sformatf("snapshot %0d time %0h", snap_count, live[31:0]), "UPDATES", count, 0);
      return;
    end
    last_snap_sample = index;
    want = exp_beat[key];
    for (int f = 0; f < 5; f++) begin
      compare($sformatf("snapshot %0d sample %0d updates %0d", snap_count, index, count), names[f],
              sat18(live[32+32*f+:32]), want[32+18*f+:18]);
    end
  endtask

  // Count the filter's pulses
  always @(posedge clk) begin
    if (!in_reset) begin
      for (int i = 0; i < HEM_KF_COUNTERS; i++) if (kf_cnt_inc[i]) counter[i] = counter[i] + 1;
      if (kf_done) done_count = done_count + 1;
      if (kf_err) err_count = err_count + 1;
      if (s_imu_tvalid && s_imu_tready) begin
        imu_taken = imu_taken + 1;
        last_take = cycles;
      end
    end
  end

  // Check the stream ports in reset
  always @(negedge clk) begin
    if (check_reset_ports && !rst_n) begin
      if (s_imu_tready !== 1'b0) fail("s_imu_tready high in reset");
      if (m_kf_tvalid !== 1'b0) fail("m_kf_tvalid high in reset");
    end
  end

  // Measure how long the stream is held off
  always @(posedge clk) begin
    if (s_imu_tvalid && !s_imu_tready && rst_n && reg_kf_en) begin
      stall = stall + 1;
      if (stall > stall_max) stall_max = stall;
    end else begin
      stall = 0;
    end
  end

  // Time the engine jobs
  always @(posedge clk) begin
    if (rst_n && u_dut.eng_done) begin
      int took;
      took = int'(cycles - job_begin);
      if (took > job_max[job_code]) job_max[job_code] = took;
      if (took < job_min[job_code] || job_runs[job_code] == 0) job_min[job_code] = took;
      job_runs[job_code] = job_runs[job_code] + 1;
      if (job_code == JOB_OUT && update_copied) begin
        update_copied = 1'b0;
        if (update_steps > update_worst_steps ||
            (update_steps == update_worst_steps && int'(cycles - update_begin) > update_worst)) begin
          update_worst       = int'(cycles - update_begin);
          update_worst_steps = update_steps;
        end
      end
    end
    if (rst_n && u_dut.eng_start) begin
      job_begin = cycles;
      job_code  = int'(u_dut.eng_job);
      if (job_code == JOB_UPDATE) begin
        update_begin  = cycles;
        update_steps  = 0;
        update_copied = 1'b0;
      end else if (job_code == JOB_COPY_CUR) begin
        update_copied = 1'b1;
      end else if (job_code == JOB_CUR_STEP && update_copied) begin
        update_steps = update_steps + 1;
      end
    end
  end

  // IMU stream driver with random gaps
  initial begin : imu_driver
    s_imu_tvalid = 1'b0;
    s_imu_tdata  = '0;
    wait (event_count > 0 && rst_n);
    for (int n = 0; n < event_count; n++) begin
      int gap;
      int taken_then;
      if (ev_kind[n] != "I") continue;
      wait (frame_next > n);
      if (n < imu_floor) continue;
      if (release_beat) begin
        release_beat = 1'b0;
      end else if (n == aim_beat) begin
        while (cycles < aim_cycle && !in_reset) @(negedge clk);
        if (cycles != aim_cycle) begin
          fail($sformatf("aimed beat offered at cycle %0d, not %0d", cycles, aim_cycle));
        end
      end else begin
        if (timing == "fixed") begin
          gap = imu_gap;
        end else begin
          case ($urandom_range(0, 19))
            0, 1, 2, 3, 4, 5, 6, 7, 8, 9: gap = $urandom_range(0, 12);
            10, 11, 12, 13, 14, 15, 16: gap = $urandom_range(100, 900);
            default: gap = $urandom_range(1000, 4000);
          endcase
        end
        repeat (gap) begin
          @(negedge clk);
          if (in_reset) break;
        end
        if (n < imu_floor) continue;
      end
      s_imu_tvalid = 1'b1;
      s_imu_tdata  = ev_beat[n];
      taken_then   = imu_taken;
      do @(negedge clk); while (imu_taken == taken_then && !in_reset);
      s_imu_tvalid = 1'b0;
      s_imu_tdata  = {4{$urandom}};
      if (n == aim_beat) begin
        compare($sformatf("phase %0d aimed beat", phase), "handshake cycle", last_take, aim_cycle);
        $display("kf_unit: phase %0d: aimed beat taken in cycle %0d of the phase", phase,
                 last_take - phase_start);
        aim_taken = last_take;
        aim_beat  = -1;
      end
    end
  end

  // Output sink with random backpressure
  initial begin : sink
    m_kf_tready = 1'b0;
    forever begin
      if (sink_release || timing == "fixed") begin
        m_kf_tready = 1'b1;
        @(negedge clk);
      end else if (sink_mode == "hold") begin
        m_kf_tready = 1'b1;
        repeat ($urandom_range(2000, 12000)) @(negedge clk);
        m_kf_tready = 1'b0;
        repeat ($urandom_range(20000, 90000)) begin
          @(negedge clk);
          if (sink_release) break;
        end
      end else begin
        m_kf_tready = $urandom_range(0, 9) < 7;
        repeat ($urandom_range(1, 40)) @(negedge clk);
      end
    end
  end

  always @(posedge clk) begin
    if (!in_reset && m_kf_tvalid && m_kf_tready) check_beat(m_kf_tdata);
  end

  // DMA record writer with random ready delay and write responses
  int  resp_due [$];
  bit  resp_err [$];
  initial begin : dma_records
    dma_kf_rec_ready = 1'b0;
    forever begin
      @(negedge clk);
      if (kf_rec_valid && !in_reset) begin
        int delay;
        if (timing == "fixed") delay = 2;
        else delay = $urandom_range(0, 9) == 0 ? $urandom_range(1500, 6000) : $urandom_range(0, 200);
        repeat (delay) @(negedge clk);
        while (rec_hold && !in_reset) @(negedge clk);
        if (!kf_rec_valid || in_reset) begin
          if (!in_reset) fail("kf_rec_valid fell before dma_kf_rec_ready");
          continue;
        end
        dma_kf_rec_ready = 1'b1;
        @(posedge clk);
        check_record(kf_rec_addr, kf_rec_data);
        resp_err.push_back(1'b0);
        foreach (wr_err_list[i]) if (wr_err_list[i] == rec_count) resp_err[resp_err.size()-1] = 1'b1;
        resp_due.push_back(int'(cycles) + (timing == "fixed" ? 8 : $urandom_range(4, 300)));
        rec_count++;
        @(negedge clk);
        dma_kf_rec_ready = 1'b0;
      end
    end
  end

  initial begin : dma_responses
    dma_kf_bresp     = 1'b0;
    dma_kf_bresp_err = 1'b0;
    forever begin
      @(negedge clk);
      dma_kf_bresp     = 1'b0;
      dma_kf_bresp_err = 1'b0;
      if (in_reset) begin
        resp_due.delete();
        resp_err.delete();
      end else if (resp_due.size() > 0 && cycles >= resp_due[0]) begin
        void'(resp_due.pop_front());
        dma_kf_bresp     = 1'b1;
        dma_kf_bresp_err = resp_err.pop_front();
        resp_count++;
      end
    end
  end

  // Read KF_SNAP_TIME from this negedge and check the latched words
  task automatic read_snapshot(input int outcome);
    logic [7*32-1:0] live;
    longint          cycle;
    string           where;
    bit              zero;
    cycle           = cycles;
    reg_kf_snap_req = 1'b1;
    @(posedge clk);
    live = kf_snap_live;
    @(negedge clk);
    reg_kf_snap_req = 1'b0;
    @(negedge clk);
    if (in_reset) return;
    zero  = live[32+:5*32] == '0;
    where = $sformatf("phase %0d snapshot read in cycle %0d of the phase", phase,
                      cycle - phase_start);
    if (outcome == SNAP_ZERO) compare(where, "state words zero", zero, 1);
    if (outcome == SNAP_STATE) compare(where, "state words of the last state", zero, 0);
    if (outcome >= 0) begin
      $display("kf_unit: %s: time %0h, %s", where, live[31:0], zero ? "zeros" : "a state");
    end
    check_snapshot(live);
  endtask

  // Register-side reads of KF_SNAP_TIME at random times
  initial begin : snapshots
    reg_kf_snap_req = 1'b0;
    forever begin
      repeat ($urandom_range(3000, 25000)) @(negedge clk);
      if (in_reset || timing == "fixed") continue;
      read_snapshot(-1);
    end
  end

  // End-of-phase checks
  task automatic check_phase(input bit whole);
    string where;
    int    waited;
    where = $sformatf("phase %0d end", phase);
    waited = 0;
    while (whole && imu_taken < beats_before && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!whole) begin
      compare(where, "records before the reset", rec_count <= exp_rec_addr.size(), 1);
      $display("kf_unit: phase %0d ends in a reset after %0d of %0d records and %0d beats", phase,
               rec_count, exp_rec_addr.size(), beat_count);
      return;
    end

    // Drain the records, responses and output FIFO, up to the records of the other outcome first
    sink_release = 1'b1;
    if (alt_armed) begin
      drain(alt_records < exp_rec_addr.size() ? alt_records : exp_rec_addr.size());
      settle(SETTLE);
      if (alt_armed) decide_outcome();
    end
    drain(exp_rec_addr.size());
    settle(SETTLE);
    sink_release = 1'b0;
    if (aim_base == AIM_PAIR) begin
      compare(where, "aimed beat cycle less START cycle", aim_taken - aim_commit, aim_offset);
    end
    if (probe_kind != "none" && phase > 0 && (probe_kind == "uninit" || aim_offset >= 0)) begin
      compare(where, {probe_kind, " event at the cycle of the first phase"}, event_cycle,
              probe_cycle);
    end

    compare(where, "record count", rec_count, exp_rec_addr.size());
    for (int i = 0; i < HEM_KF_COUNTERS; i++) begin
      if (i != KFC_OUT_DROP) compare(where, counter_names[i], counter[i], exp_counter[i]);
    end
    compare(where, "KF_STATUS", kf_status, exp_status);
    compare(where, "FILTER_DONE pulses", done_count, exp_done);
    compare(where, "FILTER_ERR pulses", err_count, exp_errs);
    compare(where, "beats and dropped beats within the accepted samples",
            beat_count + counter[KFC_OUT_DROP] <= counter[KFC_SAMPLES], 1);
    if (expect_out_drop) compare(where, "KF_OUT_DROP above zero", counter[KFC_OUT_DROP] > 0, 1);
    if (expect_stall) compare(where, "s_imu_tready held low over 10,000 cycles", stall_max > 10000, 1);
    $display("kf_unit: phase %0d: %0d records, %0d samples, %0d beats received, %0d dropped (model %0d beats), %0d snapshots, longest IMU stall %0d cycles",
             phase, rec_count, counter[KFC_SAMPLES], beat_count, counter[KFC_OUT_DROP], exp_beats,
             snap_count, stall_max);
  endtask

  // Start the phase's cycle count and aims
  task automatic start_phase();
    phase_start = cycles;
    probe_seen  = 0;
    event_cycle = -1;
    frame_aim   = -1;
    aim_beat    = -1;
    aim_offset  = 0;
    aim_base    = -1;
    rec_hold    = 1'b0;
  endtask

  // Wait from a negedge until the aimed cycle
  task automatic wait_aim(input longint target);
    if (cycles > target) fail($sformatf("aimed cycle %0d passed at %0d", target, cycles));
    while (cycles < target) @(negedge clk);
  endtask

  // Aim the next START or snapshot read, or the next IMU beat, at a cycle
  task automatic aim_event(input int n);
    int base;
    base       = ev_arg[n][0];
    aim_base   = base;
    aim_offset = ev_arg[n][1];
    if (base == AIM_PAIR) begin
      sync_event(n);
      while (cycles - last_take < AIM_IDLE) @(negedge clk);
      frame_aim = cycles + AIM_LEAD;
      aim_beat_at(n, frame_aim + aim_offset);
    end else if (base == AIM_PROBE) begin
      if (!probe_found) begin
        fail("no probed event in the first phase");
        finish_test();
      end
      frame_aim = phase_start + probe_cycle + aim_offset;
    end else begin
      aim_beat_at(n, fus_cycle + ev_arg[n][2] + aim_offset);
    end
    if (alt_counter >= 0) begin
      alt_armed = 1'b1;
      alt_base  = counter[alt_counter];
    end
    $display("kf_unit: phase %0d aims at offset %0d: %s at cycle %0d of the phase", phase, aim_offset,
             base == AIM_PAIR ? "START" : base == AIM_PROBE ? "next event" : "IMU beat",
             (base == AIM_FUS ? aim_cycle : frame_aim) - phase_start);
  endtask

  task automatic aim_beat_at(input int n, input longint cycle);
    aim_beat = n + 1;
    while (aim_beat < event_count && ev_kind[aim_beat] != "I") aim_beat++;
    aim_cycle  = cycle;
    aim_taken  = -1;
    if (frame_next <= aim_beat) frame_next = aim_beat + 1;
  endtask

  task automatic drain(input int records);
    int waited;
    waited = 0;
    while ((rec_count < records || resp_count < rec_count || resp_due.size() > 0) &&
           waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Reset the filter in the middle of the stream
  task automatic do_reset();
    @(negedge clk);
    imu_floor         = current_event;
    in_reset          = 1'b1;
    rst_n             = 1'b0;
    reset_registers();
    @(negedge clk);
    check_reset_ports = 1'b1;
    repeat (5) @(negedge clk);
    check_reset_ports = 1'b0;
    phase++;
    beats_before = 0;
    rec_hold     = 1'b0;
    clear_counts();
    read_expected(phase);
    release_beat = 1'b1;
    rst_n        = 1'b1;
    in_reset     = 1'b0;
    start_phase();
    if (ev_kind[current_event+1] == "I") begin
      fork
        begin
          @(posedge clk);
          compare("reset", "IMU beat offered in the first cycle after reset", s_imu_tvalid, 1);
        end
      join_none
    end
  endtask

  // Print the engine job times and check the specification's limits
  task automatic report_cycles();
    string job_names[JOBS] = '{
        "CUR_STEP",
        "ANC_STEP",
        "ANC_PART",
        "COPY_CUR",
        "UPDATE",
        "EXTRAP",
        "UNINIT",
        "OUT"
    };
    for (int j = 0; j < JOBS; j++) begin
      if (job_runs[j] > 0) begin
        $display("kf_cycles: %s: %0d runs, %0d to %0d cycles from eng_start to eng_done",
                 job_names[j], job_runs[j], job_min[j], job_max[j]);
      end
    end
    $display("kf_cycles: anchor step (ANC_STEP) worst %0d cycles, limit %0d", job_max[1], ANCHOR_LIMIT);
    $display("kf_cycles: update with %0d re-propagated steps, %0d cycles from UPDATE's eng_start to the closing OUT's eng_done, limit %0d for 512",
             update_worst_steps, update_worst, UPDATE_LIMIT);
    if (measure_cycles) begin
      compare("cycles", "anchor steps measured", job_runs[1] > 0, 1);
      compare("cycles", "ANC_STEP under 1,500 cycles", job_max[1] < ANCHOR_LIMIT, 1);
      compare("cycles", "ANC_PART under 1,500 cycles", job_max[2] < ANCHOR_LIMIT, 1);
      compare("cycles", "update re-propagates 512 samples", update_worst_steps, 512);
      compare("cycles", "update with 512 steps under 100,000 cycles", update_worst < UPDATE_LIMIT, 1);
    end
  endtask

  task automatic finish_test();
    report_cycles();
    $display("kf_unit: scene %s seed %0d: %0d checks passed, %0d failed", scene, seed, passed,
             failed);
    if (failed == 0 && passed > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // Frame driver: STARTs, twist hand-overs, ego records, timeouts and phase ends
  initial begin : frame_driver
    int seed_arg;
    bit aimed;
    scene           = "unknown";
    seed            = 1;
    phases          = 1;
    sink_mode       = "random";
    expect_out_drop = 0;
    expect_stall    = 0;
    measure_cycles  = 0;
    timing          = "random";
    imu_gap         = 300;
    probe_kind      = "none";
    probe_index     = 0;
    probe_found     = 1'b0;
    probe_cycle     = 0;
    aim_beat        = -1;
    frame_aim       = -1;
    rec_hold        = 1'b0;
    alt_counter     = -1;
    alt_armed       = 1'b0;
    passed          = 0;
    failed          = 0;
    first_reported  = 1'b0;
    frame_next      = 0;
    event_count     = 0;
    release_beat    = 1'b0;
    phase           = 0;
    imu_floor       = 0;
    beats_before    = 0;
    check_reset_ports = 1'b0;
    snap_count      = 0;
    stall           = 0;
    stall_max       = 0;
    sink_release    = 1'b0;
    last_take       = 0;
    update_worst    = 0;
    update_worst_steps = 0;
    update_copied   = 1'b0;
    for (int j = 0; j < JOBS; j++) begin
      job_max[j]  = 0;
      job_min[j]  = 0;
      job_runs[j] = 0;
    end
    clear_counts();
    if ($value$plusargs("seed=%d", seed_arg)) void'($urandom(seed_arg));
    read_config();
    read_events();
    read_expected(0);

    // Reset with the registers at their reset values
    in_reset     = 1'b1;
    rst_n        = 1'b0;
    frm_commit   = 1'b0;
    fus_done     = 1'b0;
    dma_ego_done = 1'b0;
    reset_registers();
    scramble_fusion();
    repeat (5) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    start_phase();
    $display("kf_unit: scene %s, seed %0d, %0d phases, sink %s", scene, seed, phases, sink_mode);

    // Start the first phase as the later ones start after their reset
    if (timing == "fixed") release_beat = 1'b1;
    else repeat (3) @(negedge clk);

    for (int n = 0; n < event_count; n++) begin
      current_event = n;
      if (ev_kind[n] == "I") begin
        beats_before++;
        if (frame_next <= n) frame_next = n + 1;
        continue;
      end
      aimed = frame_aim >= 0 && (ev_kind[n] == "S" || ev_kind[n] == "Q");
      case (ev_kind[n])
        "S", "F", "E", "T", "Q", "H", "U", "W", "K": begin
          if (aimed) begin
            wait_aim(frame_aim);
            frame_aim = -1;
          end else begin
            sync_event(n);
            if (timing != "fixed") repeat ($urandom_range(0, 24)) @(negedge clk);
          end
        end
        default: ;
      endcase
      case (ev_kind[n])
        "S": begin
          if (aimed) begin
            commit_start(ev_slot[n]);
            aim_commit = commit_cycle;
            $display("kf_unit: phase %0d: START committed in cycle %0d of the phase", phase,
                     commit_cycle - phase_start);
          end else begin
            do_start(ev_slot[n]);
          end
        end
        "Q": begin
          if (!aimed) @(negedge clk);
          read_snapshot(ev_value[n]);
        end
        "A": aim_event(n);
        "H": begin
          int waited;
          waited = 0;
          while (rec_count < ev_value[n] && waited < WAIT_LIMIT) begin
            @(negedge clk);
            waited++;
          end
          rec_hold = 1'b1;
        end
        "U": rec_hold = 1'b0;
        "W": repeat (ev_value[n]) @(negedge clk);
        "F": do_fus_done(ev_slot[n]);
        "E": do_ego_done();
        "K": wait_status(n);
        "T": begin
          int waited;
          waited = 0;
          while (counter[KFC_TIMEOUTS] < ev_value[n] && waited < WAIT_LIMIT) begin
            @(negedge clk);
            waited++;
          end
          compare($sformatf("timeout event %0d", n), "KF_TIMEOUTS", counter[KFC_TIMEOUTS],
                  ev_value[n]);
        end
        "C": check_phase(1'b1);
        "P": check_phase(1'b0);
        "R": do_reset();
        default: ;
      endcase
      if (frame_next <= n) frame_next = n + 1;
    end
    finish_test();
  end

endmodule
