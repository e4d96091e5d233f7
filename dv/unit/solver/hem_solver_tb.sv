// Solver unit test

`timescale 1ns / 1ps

module hem_solver_tb;

  localparam int CYCLE_LIMIT = 2000000;
  localparam int MAX_FITS = 64;
  localparam int MAX_SETS = 8192;
  localparam int MAX_EXPECT = 65536;
  localparam int HYP_TIMEOUT = 5000;

  logic           clk;
  logic           rst_n;
  logic           reg_prior_valid;
  logic   [ 19:0] reg_prior_speed;
  logic   [ 19:0] reg_prior_yaw;
  logic   [ 95:0] reg_mount_x;
  logic   [ 95:0] reg_mount_y;
  logic   [ 19:0] reg_envelope;
  logic           reg_unfold_en;
  logic   [  1:0] reg_alias_k;
  logic   [ 15:0] reg_alias_step;
  logic   [ 95:0] reg_vunamb;
  logic   [ 15:0] reg_cond_thr;
  logic   [167:0] frm_wrap_recip;
  logic           hyp_fit_start;
  logic           hyp_fit_stop;
  logic   [  2:0] hyp_fit_sensor;
  logic           hyp_fit_3d;
  logic           smp_set_valid;
  logic           smp_set_eos;
  logic   [ 10:0] smp_set_ordinal;
  logic   [161:0] smp_set_u;
  logic   [ 47:0] smp_set_doppler;
  logic           slv_set_ready;
  logic           slv_hyp_valid;
  logic   [ 59:0] slv_hyp_vel;
  logic           slv_hyp_tag;
  logic           slv_hyp_set_first;
  logic           slv_hyp_eos;
  logic           hyp_hyp_ready;
  logic   [ 59:0] slv_prior_vel;

  logic   [191:0] fit_mem           [  0:MAX_FITS-1];
  logic   [239:0] set_mem           [  0:MAX_SETS-1];
  logic   [ 63:0] expect_mem        [0:MAX_EXPECT-1];

  int             seed;
  int             ready_pct;
  int             valid_pct;
  int             passed;
  int             failed;
  longint         cycles;
  int             set_ptr;
  int             expect_ptr;
  longint         busy_cycles;
  int             hyp_total;

  hem_solver u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_prior_valid  (reg_prior_valid),
      .reg_prior_speed  (reg_prior_speed),
      .reg_prior_yaw    (reg_prior_yaw),
      .reg_mount_x      (reg_mount_x),
      .reg_mount_y      (reg_mount_y),
      .reg_envelope     (reg_envelope),
      .reg_unfold_en    (reg_unfold_en),
      .reg_alias_k      (reg_alias_k),
      .reg_alias_step   (reg_alias_step),
      .reg_vunamb       (reg_vunamb),
      .reg_cond_thr     (reg_cond_thr),
      .frm_wrap_recip   (frm_wrap_recip),
      .hyp_fit_start    (hyp_fit_start),
      .hyp_fit_stop     (hyp_fit_stop),
      .hyp_fit_sensor   (hyp_fit_sensor),
      .hyp_fit_3d       (hyp_fit_3d),
      .smp_set_valid    (smp_set_valid),
      .smp_set_eos      (smp_set_eos),
      .smp_set_ordinal  (smp_set_ordinal),
      .smp_set_u        (smp_set_u),
      .smp_set_doppler  (smp_set_doppler),
      .slv_set_ready    (slv_set_ready),
      .slv_hyp_valid    (slv_hyp_valid),
      .slv_hyp_vel      (slv_hyp_vel),
      .slv_hyp_tag      (slv_hyp_tag),
      .slv_hyp_set_first(slv_hyp_set_first),
      .slv_hyp_eos      (slv_hyp_eos),
      .hyp_hyp_ready    (hyp_hyp_ready),
      .slv_prior_vel    (slv_prior_vel)
  );

  // Clock and watchdog
  hem_tb_clock #(
    .CYCLE_LIMIT(CYCLE_LIMIT)
  ) u_clock (
    .clk   (clk),
    .cycles(cycles)
  );

  // Random readiness of the hypothesis controller
  always @(posedge clk) begin
    hyp_hyp_ready <= ($urandom_range(99) < ready_pct);
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL: %s", what);
    end
  endtask

  // Sampler model: present the fit's sets in order, then the marker
  int feed_count;
  bit feed_run;
  int feed_index;

  always @(posedge clk) begin
    if (!feed_run) begin
      smp_set_valid <= 1'b0;
    end else if (!smp_set_valid || slv_set_ready) begin
      if (smp_set_valid && slv_set_ready) feed_index = feed_index + 1;
      if (feed_index <= feed_count && $urandom_range(99) < valid_pct) begin
        smp_set_valid <= 1'b1;
        smp_set_eos   <= (feed_index == feed_count);
        if (feed_index < feed_count) begin
          smp_set_ordinal <= set_mem[set_ptr+feed_index][10:0];
          smp_set_u <= set_mem[set_ptr+feed_index][172:11];
          smp_set_doppler <= set_mem[set_ptr+feed_index][220:173];
        end else begin
          smp_set_ordinal <= 'x;
          smp_set_u <= 'x;
          smp_set_doppler <= 'x;
        end
      end else begin
        smp_set_valid <= 1'b0;
      end
    end
  end

  function automatic logic [27:0] wrap_recip(input logic [15:0] vunamb);
    longint period;
    period = 8 * longint'(vunamb);
    return (vunamb >= 512) ? 28'((64'd1 << 39) / period) : 28'd0;
  endfunction

  // Run one fit and compare every transfer
  task automatic run_fit(input int fit_id, input logic [191:0] word);
    int            sets;
    int            transfers;
    int            seen;
    int            idle;
    logic   [63:0] want;
    longint        first_cycle;
    longint        last_cycle;
    hyp_fit_3d      = word[0];
    hyp_fit_sensor  = word[3:1];
    reg_prior_valid = word[4];
    reg_unfold_en   = word[5];
    reg_alias_k     = word[7:6];
    reg_prior_speed = word[27:8];
    reg_prior_yaw   = word[47:28];
    reg_envelope    = word[99:80];
    reg_alias_step  = word[115:100];
    reg_cond_thr    = word[147:132];
    sets            = word[159:148];
    transfers       = word[175:160];
    for (int sensor = 0; sensor < 6; sensor++) begin
      reg_mount_x[16*sensor+:16] = (sensor == hyp_fit_sensor) ? word[63:48] : 16'($urandom);
      reg_mount_y[16*sensor+:16] = (sensor == hyp_fit_sensor) ? word[79:64] : 16'($urandom);
      reg_vunamb[16*sensor+:16] = (sensor == hyp_fit_sensor) ? word[131:116] : 16'($urandom);
      frm_wrap_recip[28*sensor+:28] = wrap_recip(reg_vunamb[16*sensor+:16]);
    end
    $display(
        "fit %0d: %0d-D sensor %0d prior %0d unfold %0d K %0d cond %0d, %0d sets, %0d transfers",
        fit_id, hyp_fit_3d ? 3 : 2, hyp_fit_sensor, reg_prior_valid, reg_unfold_en, reg_alias_k,
        reg_cond_thr, sets, transfers);
    @(negedge clk);
    hyp_fit_start = 1'b1;
    @(negedge clk);
    hyp_fit_start = 1'b0;
    feed_count = sets;
    feed_index = 0;
    feed_run = 1;
    seen = 0;
    idle = 0;
    first_cycle = cycles;
    last_cycle = cycles;
    while (seen < transfers && idle < HYP_TIMEOUT) begin
      @(posedge clk);
      #0.1;
      idle++;
      if (cycles - first_cycle == 16) begin
        want = expect_mem[expect_ptr];
        if (reg_prior_valid) begin
          check(slv_prior_vel[39:0] == want[39:0] && slv_prior_vel[59:40] == 20'd0, $sformatf(
                "fit %0d: prior velocity %h, expected %h", fit_id, slv_prior_vel, want[59:0]));
        end
      end
      if (slv_hyp_valid && hyp_hyp_ready) begin
        idle = 0;
        want = expect_mem[expect_ptr+seen];
        if (want[62]) begin
          check(slv_hyp_eos, $sformatf("fit %0d transfer %0d: expected the marker", fit_id, seen));
        end else begin
          check(
              !slv_hyp_eos && slv_hyp_vel == want[59:0] && slv_hyp_tag == want[60] &&
                          slv_hyp_set_first == want[61],
              $sformatf(
              "fit %0d transfer %0d: got %h tag %0d first %0d eos %0d, expected %h tag %0d first %0d",
              fit_id,
              seen,
              slv_hyp_vel,
              slv_hyp_tag,
              slv_hyp_set_first,
              slv_hyp_eos,
              want[59:0],
              want[60],
              want[61]
              ));
          hyp_total++;
        end
        seen++;
        last_cycle = cycles;
      end
    end
    check(seen == transfers, $sformatf(
          "fit %0d: %0d transfers, expected %0d", fit_id, seen, transfers));
    busy_cycles += last_cycle - first_cycle;
    feed_run = 0;
    @(negedge clk);
    hyp_fit_stop = 1'b1;
    @(negedge clk);
    hyp_fit_stop = 1'b0;
    for (int wait_cycle = 0; wait_cycle < 8; wait_cycle++) begin
      @(posedge clk);
      #0.1;
      check(!slv_hyp_valid, $sformatf("fit %0d: output after stop", fit_id));
    end
    set_ptr += sets;
    expect_ptr += transfers;
  endtask

  initial begin
    int fit_id;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 80;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    set_ptr = 0;
    expect_ptr = 0;
    busy_cycles = 0;
    hyp_total = 0;
    feed_run = 0;
    feed_count = 0;
    feed_index = 0;
    $readmemh("fits.hex", fit_mem);
    $readmemh("sets.hex", set_mem);
    $readmemh("expect.hex", expect_mem);
    if ($isunknown(fit_mem[0]) || $isunknown(expect_mem[0])) begin
      $display("TEST FAILED: input files missing, run the preparation script first");
      $fatal(1, "no input");
    end
    $display("solver test: seed %0d, sets valid %0d%%, controller ready %0d%%", seed, valid_pct,
             ready_pct);

    rst_n = 1'b0;
    hyp_fit_start = 1'b0;
    hyp_fit_stop = 1'b0;
    hyp_fit_sensor = '0;
    hyp_fit_3d = 1'b0;
    smp_set_valid = 1'b0;
    smp_set_eos = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fit_id = 0;
    while (fit_id < MAX_FITS && fit_mem[fit_id] !== {192{1'b1}}) begin
      run_fit(fit_id, fit_mem[fit_id]);
      fit_id++;
    end
    if (hyp_total > 0) begin
      $display("throughput: %0d hypotheses in %0d cycles, %0.2f cycles per solution", hyp_total,
               busy_cycles, real'(busy_cycles) / hyp_total);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
