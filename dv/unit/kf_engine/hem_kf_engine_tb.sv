// Twist filter engine unit test

`timescale 1ns / 1ps

module hem_kf_engine_tb;

  `include "hem_params.vh"
  `include "hem_formats.vh"
  `include "hem_kf.vh"

  localparam int FW = HEM_FLT_W;
  localparam int CFG_W = 2 * 32 + 11 * 24 + 4;
  localparam int WORD_W = 32;
  localparam int JOBS = 8;
  localparam int JOB_WAIT = 200000;
  localparam longint CYCLE_LIMIT = 50000000;
  localparam int ANCHOR_LIMIT = 1500;
  localparam int UPDATE_LIMIT = 100000;
  localparam int JOB_CUR_STEP = 0;
  localparam int JOB_ANC_STEP = 1;
  localparam int JOB_ANC_PART = 2;
  localparam int JOB_UPDATE = 4;
  localparam int JOB_EXTRAP = 5;

  // Ports
  logic                               clk;
  logic                               rst_n;
  logic                               eng_start;
  logic [                        2:0] eng_job;
  logic [          HEM_KF_TIME_W-1:0] eng_dt;
  logic [          HEM_KF_BEAT_W-1:0] eng_sample;
  logic [                  CFG_W-1:0] eng_cfg;
  logic [         HEM_LDL_TRI*FW-1:0] eng_meas_info;
  logic [       HEM_LDL_MAX_N*FW-1:0] eng_meas_vec;
  logic [          HEM_LDL_MAX_N-1:0] eng_meas_held;
  logic [          HEM_LDL_MAX_N-1:0] eng_meas_failed;
  logic [HEM_KF_VEL_WORDS*WORD_W-1:0] eng_meas_twist;
  logic                               eng_meas_twist_valid;
  wire                                eng_busy;
  wire                                eng_done;
  wire                                eng_initialized;
  wire  [    HEM_KF_TWIST*WORD_W-1:0] eng_cur_words;
  wire  [           HEM_KF_REC_W-1:0] eng_rec_words;
  wire  [                       15:0] eng_flags;

  hem_kf_engine u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_start           (eng_start),
      .eng_job             (eng_job),
      .eng_dt              (eng_dt),
      .eng_sample          (eng_sample),
      .eng_cfg             (eng_cfg),
      .eng_meas_info       (eng_meas_info),
      .eng_meas_vec        (eng_meas_vec),
      .eng_meas_held       (eng_meas_held),
      .eng_meas_failed     (eng_meas_failed),
      .eng_meas_twist      (eng_meas_twist),
      .eng_meas_twist_valid(eng_meas_twist_valid),
      .eng_busy            (eng_busy),
      .eng_done            (eng_done),
      .eng_initialized     (eng_initialized),
      .eng_cur_words       (eng_cur_words),
      .eng_rec_words       (eng_rec_words),
      .eng_flags           (eng_flags)
  );

  // Clock at 360 MHz and a cycle watchdog
  longint cycles;
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("TEST FAILED: watchdog at %0d cycles", cycles);
      $finish;
    end
  end

  // One job of jobs.txt: inputs, then the expected words, flags and state
  logic [1023:0] field[15];
  int worst[JOBS];
  longint total[JOBS];
  int runs[JOBS];
  int passed;
  int failed;
  int budget;
  int unscheduled;
  longint update_span;

  function automatic bit read_job(int fd);
    int code;
    for (int w = 0; w < 15; w++) begin
      code = $fscanf(fd, "%h", field[w]);
      if (code != 1) begin
        if (w > 0) begin
          $display("TEST FAILED: short line in jobs.txt");
          $finish;
        end
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic check(input int index, input string what, input bit ok, input logic [511:0] got,
                       input logic [511:0] want);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10)
        $display(
            "Error: job %0d (code %0d) %s: got %h expected %h",
            index,
            field[0][2:0],
            what,
            got,
            want
        );
    end
  endtask

  task automatic run_job(input int index);
    int spent;
    int code;
    eng_start <= 1'b1;
    eng_job <= field[0][2:0];
    eng_dt <= field[1][HEM_KF_TIME_W-1:0];
    eng_sample <= field[2][HEM_KF_BEAT_W-1:0];
    eng_cfg <= field[3][CFG_W-1:0];
    eng_meas_info <= field[4][HEM_LDL_TRI*FW-1:0];
    eng_meas_vec <= field[5][HEM_LDL_MAX_N*FW-1:0];
    eng_meas_held <= field[6][HEM_LDL_MAX_N-1:0];
    eng_meas_failed <= field[7][HEM_LDL_MAX_N-1:0];
    // Drive the velocity words and the valid bit, all the engine reads of the twist and status
    eng_meas_twist <= field[8][HEM_KF_VEL_WORDS*WORD_W-1:0];
    eng_meas_twist_valid <= field[10][TWS_VALID_BIT];
    @(posedge clk);

    // The engine takes its operands at the start, so change them while it runs
    eng_start <= 1'b0;
    eng_cfg <= {CFG_W{1'b1}} ^ field[3][CFG_W-1:0];
    eng_sample <= ~field[2][HEM_KF_BEAT_W-1:0];
    eng_meas_info <= '0;
    eng_meas_vec <= '0;
    eng_meas_twist <= '0;
    spent = 0;
    do begin
      @(posedge clk);
      spent++;
      if (spent > JOB_WAIT) begin
        $display("TEST FAILED: job %0d never done", index);
        $finish;
      end
    end while (!eng_done);
    code = int'(field[0][2:0]);
    if (spent > worst[code]) worst[code] = spent;
    total[code] += spent;
    runs[code]++;
    if (budget && code == JOB_UPDATE) update_span = 0;
    if (budget) update_span += spent;

    check(index, "current words", eng_cur_words === field[11][HEM_KF_TWIST*WORD_W-1:0],
          eng_cur_words, field[11][HEM_KF_TWIST*WORD_W-1:0]);
    check(index, "record words",
          eng_rec_words[HEM_KF_REC_W-1:2*WORD_W] === field[12][HEM_KF_REC_W-1:2*WORD_W],
          eng_rec_words[HEM_KF_REC_W-1:2*WORD_W], field[12][HEM_KF_REC_W-1:2*WORD_W]);
    check(index, "flags", eng_flags === field[13][15:0], eng_flags, field[13][15:0]);
    check(index, "initialized", eng_initialized === field[14][0], eng_initialized, field[14][0]);
    repeat ($urandom_range(0, 3)) @(posedge clk);
  endtask

  task automatic report();
    string names[JOBS] = '{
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
      if (runs[j] > 0)
        $display(
            "kf_engine: %s: %0d runs, worst %0d cycles, mean %0d",
            names[j],
            runs[j],
            worst[j],
            total[j] / runs[j]
        );
    end
    // Skip the anchor cycle limit for a program that is not scheduled
    if (unscheduled) begin
      $display("kf_engine: program in written order, anchor cycle limit not checked");
    end else begin
      check(-1, "anchor step under 1,500 cycles",
            worst[JOB_ANC_STEP] < ANCHOR_LIMIT && worst[JOB_ANC_PART] < ANCHOR_LIMIT &&
            worst[JOB_EXTRAP] < ANCHOR_LIMIT,
            '0, '0);
    end
    if (budget) begin
      $display("kf_engine: UPDATE + COPY_CUR + %0d CUR_STEP + OUT: %0d cycles, limit %0d for 512",
               runs[JOB_CUR_STEP], update_span, UPDATE_LIMIT);
      check(-1, "512 re-propagated steps", runs[JOB_CUR_STEP] == 512, '0, '0);
      check(-1, "update with 512 steps under 100,000 cycles", update_span < UPDATE_LIMIT,
            update_span, '0);
    end
  endtask

  initial begin : driver
    int fd;
    int index;
    cycles = 0;
    passed = 0;
    failed = 0;
    update_span = 0;
    budget = $test$plusargs("budget");
    unscheduled = $test$plusargs("unscheduled");
    rst_n = 1'b0;
    eng_start = 1'b0;
    eng_job = '0;
    eng_dt = '0;
    eng_sample = '0;
    eng_cfg = '0;
    eng_meas_info = '0;
    eng_meas_vec = '0;
    eng_meas_held = '0;
    eng_meas_failed = '0;
    eng_meas_twist = '0;
    eng_meas_twist_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fd = $fopen("jobs.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: jobs.txt is missing");
      $finish;
    end
    index = 0;
    while (read_job(
        fd
    )) begin
      run_job(index);
      index++;
      if (index % 500 == 0) $display("kf_engine: %0d jobs at cycle %0d", index, cycles);
    end
    $fclose(fd);
    report();
    $display("kf_engine: %0d jobs, %0d checks passed, %0d failed", index, passed, failed);
    if (failed == 0 && index > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
