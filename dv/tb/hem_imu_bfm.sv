// IMU stream source
module hem_imu_bfm (
    input  logic         clk,
    input  logic         rst_n,
    output logic [127:0] tdata,
    output logic         tvalid,
    input  logic         tready
);

  // Beats to send and how far the source may go
  logic [127:0] beats[$];
  int unsigned released;
  int unsigned sent;
  int unsigned gap_min;
  int unsigned gap_max;
  int unsigned wait_left;
  int unsigned protocol_errors;
  longint unsigned cycle;
  longint unsigned sent_cycle[$];
  longint unsigned stall_cycles[$];
  longint unsigned stalled;
  int unsigned reset_release;
  bit reset_armed;
  longint unsigned reset_cycle;
  longint signed first_latency;

  initial begin
    released = 0;
    sent = 0;
    gap_min = 0;
    gap_max = 0;
    wait_left = 0;
    protocol_errors = 0;
    cycle = 0;
    stalled = 0;
    reset_armed = 1'b0;
    reset_release = 0;
    reset_cycle = 0;
    first_latency = -1;
    tvalid = 1'b0;
    tdata = '0;
  end

  // Load one 128-bit hex beat a line
  task automatic load(string file);
    int fd;
    logic [127:0] beat;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      protocol_errors++;
      $display("[%0t] MISMATCH imu: cannot open %s", $time, file);
      return;
    end
    beats.delete();
    while ($fscanf(fd, "%h", beat) == 1) beats.push_back(beat);
    $fclose(fd);
    released = 0;
    sent = 0;
    sent_cycle.delete();
    stall_cycles.delete();
    $display("[%0t] imu: loaded %0d beats from %s", $time, beats.size(), file);
  endtask

  function automatic void set_gaps(int unsigned low, int unsigned high);
    gap_min = low;
    gap_max = (high < low) ? low : high;
  endfunction

  // Let the source send beats up to index count - 1
  function automatic void release_until(int unsigned count);
    released = (count > beats.size()) ? beats.size() : count;
  endfunction

  // Stop after the beat now offered
  function automatic void stop();
    released = sent + (tvalid ? 1 : 0);
  endfunction

  // Let the source send beats up to index count - 1 from the next reset on
  function automatic void release_at_reset(int unsigned count);
    reset_armed   = 1'b1;
    reset_release = count;
  endfunction

  function automatic int unsigned pick_gap();
    return (gap_max == 0) ? 0 : $urandom_range(gap_max, gap_min);
  endfunction

  // Offer beats in order, a random gap after each handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      stalled = 0;
      reset_cycle = cycle;
      first_latency = -1;
      if (reset_armed) begin
        released = (reset_release > beats.size()) ? beats.size() : reset_release;
        reset_armed = 1'b0;
      end
    end else begin
      cycle++;
      if (tvalid && !tready) stalled++;
      if (tvalid && tready) begin
        sent++;
        sent_cycle.push_back(cycle);
        stall_cycles.push_back(stalled);
        if (first_latency < 0) first_latency = cycle - reset_cycle;
        stalled = 0;
        wait_left = pick_gap();
      end
      if (!tvalid || tready) begin
        if (wait_left > 0) begin
          wait_left--;
          tvalid <= 1'b0;
        end else if (sent < released && sent < beats.size()) begin
          tvalid <= 1'b1;
          tdata  <= beats[sent];
        end else tvalid <= 1'b0;
      end
    end
  end

  // The block must keep tready low in reset
  always @(negedge clk) begin
    if (!rst_n && tready !== 1'b0) begin
      protocol_errors++;
      $display("[%0t] MISMATCH imu: s_imu_tready %b in reset", $time, tready);
    end
  end

endmodule
