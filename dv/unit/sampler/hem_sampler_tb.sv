// Sampler unit test

`timescale 1ns / 1ps

module hem_sampler_tb;

  localparam int CYCLE_LIMIT = 2000000;
  localparam int MAX_CASES = 128;
  localparam int MAX_SETS = 65536;
  localparam int HIST_BINS = 64;
  localparam int SET_TIMEOUT = 20000;

  logic           clk;
  logic           rst_n;
  logic   [ 31:0] reg_seed;
  logic   [  8:0] reg_budget;
  logic   [ 17:0] reg_spread_cos;
  logic           hyp_fit_start;
  logic           hyp_fit_stop;
  logic   [  2:0] hyp_fit_sensor;
  logic   [ 12:0] hyp_fit_accepted;
  logic           hyp_fit_3d;
  logic           smp_cmp_valid;
  logic   [ 10:0] smp_cmp_addr;
  logic           sto_cmp_valid;
  logic   [ 38:0] sto_cmp_data;
  logic           smp_rd_valid;
  logic   [ 11:0] smp_rd_index;
  logic           sto_rd_valid;
  logic   [ 78:0] sto_rd_data;
  logic           smp_set_valid;
  logic           smp_set_eos;
  logic   [ 10:0] smp_set_ordinal;
  logic   [ 35:0] smp_set_index;
  logic   [161:0] smp_set_u;
  logic   [ 47:0] smp_set_doppler;
  logic           slv_set_ready;

  logic   [ 78:0] store_mem        [       0:4095];
  logic   [ 38:0] cmp_mem          [       0:2047];
  logic   [127:0] case_mem         [0:MAX_CASES-1];
  logic   [ 35:0] expect_mem       [ 0:MAX_SETS-1];
  logic   [ 31:0] hist_model       [0:HIST_BINS-1];
  int             hist_rtl         [    HIST_BINS];

  int             seed;
  int             ready_pct;
  int             passed;
  int             failed;
  longint         cycles;
  int             expect_ptr;
  int             set_cycles;
  int             set_count_total;

  hem_sampler u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_seed        (reg_seed),
      .reg_budget      (reg_budget),
      .reg_spread_cos  (reg_spread_cos),
      .hyp_fit_start   (hyp_fit_start),
      .hyp_fit_stop    (hyp_fit_stop),
      .hyp_fit_sensor  (hyp_fit_sensor),
      .hyp_fit_accepted(hyp_fit_accepted),
      .hyp_fit_3d      (hyp_fit_3d),
      .smp_cmp_valid   (smp_cmp_valid),
      .smp_cmp_addr    (smp_cmp_addr),
      .sto_cmp_valid   (sto_cmp_valid),
      .sto_cmp_data    (sto_cmp_data),
      .smp_rd_valid    (smp_rd_valid),
      .smp_rd_index    (smp_rd_index),
      .sto_rd_valid    (sto_rd_valid),
      .sto_rd_data     (sto_rd_data),
      .smp_set_valid   (smp_set_valid),
      .smp_set_eos     (smp_set_eos),
      .smp_set_ordinal (smp_set_ordinal),
      .smp_set_index   (smp_set_index),
      .smp_set_u       (smp_set_u),
      .smp_set_doppler (smp_set_doppler),
      .slv_set_ready   (slv_set_ready)
  );

  // Clock and watchdog
  hem_tb_clock #(
    .CYCLE_LIMIT(CYCLE_LIMIT)
  ) u_clock (
    .clk   (clk),
    .cycles(cycles)
  );

  // Store model, both ports return two cycles after the request
  logic        cmp_valid_d1;
  logic [10:0] cmp_addr_d1;
  logic        rd_valid_d1;
  logic [11:0] rd_index_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_d1  <= 1'b0;
      cmp_addr_d1   <= '0;
      sto_cmp_valid <= 1'b0;
      sto_cmp_data  <= '0;
      rd_valid_d1   <= 1'b0;
      rd_index_d1   <= '0;
      sto_rd_valid  <= 1'b0;
      sto_rd_data   <= '0;
    end else begin
      cmp_valid_d1  <= smp_cmp_valid;
      cmp_addr_d1   <= smp_cmp_addr;
      sto_cmp_valid <= cmp_valid_d1;
      sto_cmp_data  <= cmp_valid_d1 ? cmp_mem[cmp_addr_d1] : 39'h55_5555_5555;
      rd_valid_d1   <= smp_rd_valid;
      rd_index_d1   <= smp_rd_index;
      sto_rd_valid  <= rd_valid_d1;
      sto_rd_data   <= rd_valid_d1 ? store_mem[rd_index_d1] : {79{1'b1}};
    end
  end

  // Random backpressure from the solver side
  always @(posedge clk) begin
    slv_set_ready <= ($urandom_range(99) < ready_pct);
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL: %s", what);
    end
  endtask

  // Compare one delivered set with the model and the store image
  task automatic check_set(input int case_id, input int number, input bit dims3, input bit hist);
    logic [35:0] want;
    logic [11:0] index;
    logic [11:0] entry;
    bit          ok;
    int          slots;
    want = expect_mem[expect_ptr];
    slots = dims3 ? 3 : 2;
    ok = (smp_set_ordinal == number[10:0]) && (smp_set_index[23:0] == want[23:0]) &&
             (!dims3 || smp_set_index[35:24] == want[35:24]);
    for (int slot = 0; slot < slots; slot++) begin
      index = smp_set_index[12*slot+:12];
      entry = index[0] ? cmp_mem[index>>1][23:12] : cmp_mem[index>>1][11:0];
      if (smp_set_u[54*slot+:54] !== store_mem[entry][53:0]) ok = 0;
      if (smp_set_doppler[16*slot+:16] !== store_mem[entry][69:54]) ok = 0;
      if (hist) hist_rtl[index*HIST_BINS/3072]++;
    end
    check(ok, $sformatf(
          "case %0d set %0d: got ordinal %0d indices %h, expected %h",
          case_id,
          number,
          smp_set_ordinal,
          smp_set_index,
          want
          ));
    expect_ptr++;
  endtask

  // Run one fit and collect its sets
  task automatic run_case(input int case_id, input logic [127:0] word);
    int sets_expected;
    int sets_seen;
    int eos_seen;
    int idle;
    bit dims3;
    bit stop_early;
    bit hist;
    longint start_cycle;
    reg_seed         = word[31:0];
    hyp_fit_sensor   = word[34:32];
    hyp_fit_accepted = word[48:36];
    dims3            = word[52];
    hyp_fit_3d       = dims3;
    reg_budget       = word[64:56];
    reg_spread_cos   = word[85:68];
    sets_expected    = word[98:88];
    stop_early       = word[100];
    hist             = word[101];
    $display("case %0d: seed %h sensor %0d A %0d %0d-D budget %0d, %0d sets expected%s", case_id,
             reg_seed, hyp_fit_sensor, hyp_fit_accepted, dims3 ? 3 : 2, reg_budget, sets_expected,
             stop_early ? ", stopped early" : "");
    @(negedge clk);
    hyp_fit_start = 1'b1;
    @(negedge clk);
    hyp_fit_start = 1'b0;
    start_cycle = cycles;
    sets_seen = 0;
    eos_seen = 0;
    idle = 0;
    while (eos_seen == 0 && idle < SET_TIMEOUT && !(stop_early && sets_seen == sets_expected)) begin
      @(posedge clk);
      #0.1;
      idle++;
      if (smp_set_valid && slv_set_ready) begin
        idle = 0;
        if (smp_set_eos) begin
          eos_seen++;
        end else if (sets_seen < sets_expected) begin
          check_set(case_id, sets_seen, dims3, hist);
          sets_seen++;
        end else begin
          check(0, $sformatf("case %0d: extra set %0d", case_id, sets_seen));
          sets_seen++;
        end
      end
    end
    if (!stop_early) begin
      check(eos_seen == 1, $sformatf("case %0d: no end-of-supply marker", case_id));
      check(sets_seen == sets_expected, $sformatf(
            "case %0d: %0d sets, expected %0d", case_id, sets_seen, sets_expected));
      set_cycles += int'(cycles - start_cycle);
      set_count_total += sets_seen;
    end
    // Stop and make sure nothing more comes out
    @(negedge clk);
    hyp_fit_stop = 1'b1;
    @(negedge clk);
    hyp_fit_stop = 1'b0;
    for (int wait_cycle = 0; wait_cycle < 12; wait_cycle++) begin
      @(posedge clk);
      #0.1;
      check(!smp_set_valid && !smp_cmp_valid && !smp_rd_valid, $sformatf(
            "case %0d: activity after stop", case_id));
    end
  endtask

  initial begin
    string plusarg_path;
    int    case_id;
    real   chi2;
    real   expected_count;
    int    draws;
    bit    hist_match;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    expect_ptr = 0;
    set_cycles = 0;
    set_count_total = 0;
    foreach (hist_rtl[bin]) hist_rtl[bin] = 0;
    $readmemh("store.hex", store_mem);
    $readmemh("cmp.hex", cmp_mem);
    $readmemh("cases.hex", case_mem);
    $readmemh("expect.hex", expect_mem);
    $readmemh("hist.hex", hist_model);
    if ($isunknown(case_mem[0]) || $isunknown(store_mem[0])) begin
      $display("TEST FAILED: input files missing, run the preparation script first");
      $fatal(1, "no input");
    end
    $display("sampler test: seed %0d, solver ready %0d%% of cycles", seed, ready_pct);

    rst_n = 1'b0;
    hyp_fit_start = 1'b0;
    hyp_fit_stop = 1'b0;
    reg_seed = '0;
    reg_budget = 9'd1;
    reg_spread_cos = '0;
    hyp_fit_sensor = '0;
    hyp_fit_accepted = '0;
    hyp_fit_3d = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case_id = 0;
    while (case_id < MAX_CASES && case_mem[case_id] !== {128{1'b1}}) begin
      run_case(case_id, case_mem[case_id]);
      case_id++;
    end

    // Histogram at A = 3,072 against the model
    hist_match = 1;
    draws = 0;
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      draws += hist_rtl[bin];
      if (hist_rtl[bin] != hist_model[bin]) hist_match = 0;
    end
    expected_count = real'(draws) / HIST_BINS;
    chi2 = 0.0;
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      chi2 += (hist_rtl[bin] - expected_count) ** 2 / expected_count;
    end
    $display(
        "histogram at A = 3072: %0d draws in %0d bins, chi-square %0.1f for %0d degrees of freedom",
        draws, HIST_BINS, chi2, HIST_BINS - 1);
    check(hist_match, "histogram differs from the model");
    check(draws > 0 && chi2 < 110.0, "histogram chi-square above the 0.01 percent point");
    if (set_count_total > 0) begin
      $display("throughput: %0d sets in %0d cycles, %0.2f cycles per set at %0d%% ready",
               set_count_total, set_cycles, real'(set_cycles) / set_count_total, ready_pct);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
