// Twist filter drive player

`timescale 1ns / 1ps

module hem_kf_drive_tb;

  `include "hem_params.vh"
  `include "hem_kf.vh"

  localparam int FW = HEM_FLT_W;
  localparam int SETTINGS = 20;
  localparam int WAIT_LIMIT = 4000000;
  localparam int FRAME_CYCLES = 400;
  localparam int EGO_CYCLES = 40;

  // Unit under test
  `include "hem_kf_dut.svh"

  // Results
  logic   [ 39:0] rec_addr   [              $];
  logic   [511:0] rec_data   [              $];
  longint         counter    [HEM_KF_COUNTERS];
  longint         cycles;
  longint         taken;
  longint         beats;
  int             done_count;
  int             resp_due   [              $];
  int             errors;
  int             expected;
  longint         wanted     [HEM_KF_COUNTERS];
  int             expect_fd;

  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst_n) begin
      for (int i = 0; i < HEM_KF_COUNTERS; i++) counter[i] <= counter[i] + kf_cnt_inc[i];
      if (s_imu_tvalid && s_imu_tready && reg_kf_en) taken <= taken + 1;
      if (m_kf_tvalid && m_kf_tready) beats <= beats + 1;
      if (kf_done) done_count <= done_count + 1;
    end
  end

  // Take records as the DMA would, with a write response a few cycles later
  initial begin : dma_records
    dma_kf_rec_ready = 1'b0;
    forever begin
      @(negedge clk);
      dma_kf_rec_ready = 1'b0;
      if (rst_n && kf_rec_valid) begin
        repeat (3) @(negedge clk);
        dma_kf_rec_ready = 1'b1;
        rec_addr.push_back(kf_rec_addr);
        rec_data.push_back(kf_rec_data);
        resp_due.push_back(int'(cycles) + 20);
      end
    end
  end

  initial begin : dma_responses
    dma_kf_bresp     = 1'b0;
    dma_kf_bresp_err = 1'b0;
    forever begin
      @(negedge clk);
      dma_kf_bresp = 1'b0;
      if (resp_due.size() > 0 && cycles >= resp_due[0]) begin
        void'(resp_due.pop_front());
        dma_kf_bresp = 1'b1;
      end
    end
  end

  // Stop a wait that the filter never ends
  task automatic wait_limit(input string what, input longint begin_cycle);
    if (cycles - begin_cycle > WAIT_LIMIT) begin
      $display("TEST FAILED: no progress for %0d cycles while waiting for %s at cycle %0d",
               WAIT_LIMIT, what, cycles);
      $display(
          "kf_drive: KF_STATUS %08h, %0d beats taken, %0d accepted, %0d dropped, %0d time-base resets",
          kf_status, taken, counter[KFC_SAMPLES], counter[KFC_DROP_SAMPLE], counter[KFC_TB_RESET]);
      $display("kf_drive: %0d records taken, %0d write responses, kf_rec_valid %b",
               rec_addr.size(), done_count, kf_rec_valid);
      $finish;
    end
  endtask

  // Wait until every taken beat is judged and no measurement is queued
  task automatic settle();
    longint begin_cycle;
    begin_cycle = cycles;
    while (taken > 0 &&
           counter[KFC_SAMPLES] + counter[KFC_DROP_SAMPLE] + counter[KFC_TB_RESET] + 1 < taken ||
           kf_status[3:2] != 0) begin
      @(negedge clk);
      wait_limit("the queue", begin_cycle);
    end
  endtask

  task automatic send_imu(input logic [127:0] beat);
    longint begin_cycle;
    begin_cycle = cycles;
    @(negedge clk);
    s_imu_tdata  = beat;
    s_imu_tvalid = 1'b1;
    do begin
      @(posedge clk);
      wait_limit("s_imu_tready", begin_cycle);
    end while (!s_imu_tready);
    @(negedge clk);
    s_imu_tvalid = 1'b0;
  endtask

  task automatic do_start(input logic [39:0] value[SETTINGS]);
    settle();
    @(negedge clk);
    frm_commit = 1'b1;
    @(negedge clk);
    frm_commit        = 1'b0;
    reg_kf_en         = value[0][0];
    reg_kf_out_en     = value[1][0];
    reg_kf_reject_max = value[2][3:0];
    reg_kf_frame_time = value[3][31:0];
    reg_kf_rec_addr   = value[4];
    reg_kf_tick       = value[5][31:0];
    reg_kf_gap        = value[6][31:0];
    reg_kf_timeout    = value[7][31:0];
    reg_kf_gate       = value[8][23:0];
    reg_kf_q_acc      = value[9][23:0];
    reg_kf_q_att      = value[10][23:0];
    reg_kf_q_abias    = value[11][23:0];
    reg_kf_q_gbias    = value[12][23:0];
    reg_kf_r_gyro     = value[13][23:0];
    reg_kf_r_vz       = value[14][23:0];
    reg_kf_p0_vel     = value[15][23:0];
    reg_kf_p0_att     = value[16][23:0];
    reg_kf_p0_abias   = value[17][23:0];
    reg_kf_p0_gbias   = value[18][23:0];
    reg_kf_att_init   = value[19][31:0];
  endtask

  task automatic pulse_ego_done();
    repeat (EGO_CYCLES) @(negedge clk);
    dma_ego_done = 1'b1;
    @(negedge clk);
    dma_ego_done = 1'b0;
  endtask

  // Play the drive file
  task automatic play(input string path, output int events);
    int             fd;
    string          tag;
    int             got;
    logic  [ 127:0] beat;
    logic  [  39:0] value  [SETTINGS];
    logic  [  31:0] word;
    logic  [FW-1:0] number;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: %s is missing", path);
      $finish;
    end
    events = 0;
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      got = 0;
      case (tag)
        "I": begin
          got = $fscanf(fd, "%h", beat) - 1;
          send_imu(beat);
        end
        "S": begin
          for (int i = 0; i < SETTINGS; i++) got += $fscanf(fd, "%h", value[i]) - 1;
          do_start(value);
        end
        "F": begin
          // A frame takes far longer than this from START to the twist solve
          repeat (FRAME_CYCLES) @(negedge clk);
          got += $fscanf(fd, "%h", word) - 1;
          fus_kf_held = word[4:0];
          got += $fscanf(fd, "%h", word) - 1;
          fus_kf_failed = word[4:0];
          got += $fscanf(fd, "%h", fus_status) - 1;
          for (int i = 0; i < 5; i++) begin
            got += $fscanf(fd, "%h", word) - 1;
            fus_twist[i*32+:32] = word;
          end
          for (int i = 0; i < 15; i++) begin
            got += $fscanf(fd, "%h", word) - 1;
            fus_cov[i*32+:32] = word;
          end
          for (int i = 0; i < 15; i++) begin
            got += $fscanf(fd, "%h", number) - 1;
            fus_kf_info[i*FW+:FW] = number;
          end
          for (int i = 0; i < 5; i++) begin
            got += $fscanf(fd, "%h", number) - 1;
            fus_kf_infovec[i*FW+:FW] = number;
          end
          fus_done = 1'b1;
          @(negedge clk);
          fus_done = 1'b0;
        end
        "E": pulse_ego_done();
        default: begin
          $display("TEST FAILED: unknown event '%s' in %s", tag, path);
          $finish;
        end
      endcase
      if (got != 0) begin
        $display("TEST FAILED: event %0d '%s' is short in %s", events, tag, path);
        $finish;
      end
      events++;
      if (events % 10000 == 0) $display("kf_drive: %0d events at cycle %0d", events, cycles);
    end
    $fclose(fd);
  endtask

  // Read the model's record count and counters
  task automatic read_expect_header(input string path);
    int got;
    expect_fd = $fopen(path, "r");
    if (expect_fd == 0) begin
      $display("TEST FAILED: %s is missing", path);
      $finish;
    end
    got = $fscanf(expect_fd, "%d", expected);
    for (int i = 0; i < HEM_KF_COUNTERS; i++) got += $fscanf(expect_fd, "%d", wanted[i]);
    if (got != HEM_KF_COUNTERS + 1) begin
      $display("TEST FAILED: the header of %s is short", path);
      $finish;
    end
  endtask

  // Compare the records with the model's and write them out
  task automatic check_records(input string out_path);
    int          fd;
    int          out;
    logic [39:0] address;
    logic [31:0] word;
    int          index;
    fd = expect_fd;
    out = $fopen(out_path, "w");
    index = 0;
    while ($fscanf(
        fd, "%h", address
    ) == 1) begin
      if (index >= rec_addr.size()) begin
        index++;
        for (int w = 0; w < 16; w++) void'($fscanf(fd, "%h", word));
        continue;
      end
      if (rec_addr[index] !== address) begin
        errors++;
        if (errors <= 20)
          $display(
              "MISMATCH record %0d address: expected %0h, got %0h", index, address, rec_addr[index]
          );
      end
      for (int w = 0; w < 16; w++) begin
        void'($fscanf(fd, "%h", word));
        if (rec_data[index][32*w+:32] !== word) begin
          errors++;
          if (errors <= 20)
            $display(
                "MISMATCH record %0d word %0d (frame time %0h): expected %08h, got %08h",
                index,
                w,
                rec_data[index][31:0],
                word,
                rec_data[index][32*w+:32]
            );
        end
      end
      index++;
    end
    $fclose(fd);
    for (int r = 0; r < rec_addr.size(); r++)
      for (int w = 0; w < 16; w++) $fdisplay(out, "%08h", rec_data[r][32*w+:32]);
    $fclose(out);
    if (index != rec_addr.size()) begin
      errors++;
      $display("MISMATCH %0d records written, the model writes %0d", rec_addr.size(), index);
    end
    if (index != expected) begin
      errors++;
      $display("MISMATCH expect.txt holds %0d records, its header says %0d", index, expected);
    end
    for (int i = 0; i < HEM_KF_COUNTERS; i++) begin
      if (counter[i] != wanted[i]) begin
        errors++;
        $display("MISMATCH counter %0d: expected %0d, got %0d", i, wanted[i], counter[i]);
      end
    end
    $display("kf_drive: %0d records compared with the model, %0d of them with a write response",
             rec_addr.size(), done_count);
  endtask

  initial begin : main
    int     events;
    longint begin_cycle;
    rst_n             = 1'b0;
    cycles            = 0;
    taken             = 0;
    beats             = 0;
    done_count        = 0;
    errors            = 0;
    s_imu_tdata       = '0;
    s_imu_tvalid      = 1'b0;
    m_kf_tready       = 1'b1;
    frm_commit        = 1'b0;
    reset_registers();
    reg_kf_snap_req   = 1'b0;
    fus_done          = 1'b0;
    fus_twist         = '0;
    fus_cov           = '0;
    fus_status        = '0;
    fus_kf_info       = '0;
    fus_kf_infovec    = '0;
    fus_kf_held       = '0;
    fus_kf_failed     = '0;
    dma_ego_done      = 1'b0;
    for (int i = 0; i < HEM_KF_COUNTERS; i++) counter[i] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Play, then wait for every record and its response
    read_expect_header("expect.txt");
    play("drive.txt", events);
    settle();
    begin_cycle = cycles;
    while (done_count < expected || resp_due.size() > 0 || kf_rec_valid) begin
      @(negedge clk);
      wait_limit("the last records", begin_cycle);
    end
    repeat (100) @(negedge clk);

    $display("kf_drive: %0d events, %0d beats taken, %0d output beats, %0d cycles", events, taken,
             beats, cycles);
    check_records("records.hex");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
