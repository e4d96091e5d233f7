// AXI4 memory slave model
module hem_axi_mem #(
    parameter int MAX_READS = 32
) (
    input  logic         clk,
    input  logic         rst_n,
    // Read address
    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    // Read data
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready,
    // Write address
    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    // Write data
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    // Write response
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int MASTER_READS = 16;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    longint unsigned due;
    bit              error;
    int              error_beat;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    bit           last;
  } beat_t;

  // Contents and write log
  logic            [127:0] memory             [longint unsigned];
  logic            [  7:0] write_log          [longint unsigned];

  // Bus timing, percentages of cycles without a handshake offer
  int unsigned             read_latency_min;
  int unsigned             read_latency_max;
  int unsigned             ar_stall;
  int unsigned             r_gap;
  int unsigned             aw_stall;
  int unsigned             w_stall;
  int unsigned             b_gap;
  int unsigned             b_latency_max;
  int unsigned             exokay_rate;

  // Armed error responses by burst address, with the erring beat or -1 for all beats
  int                      read_error_armed   [longint unsigned];
  int unsigned             write_error_armed  [longint unsigned];

  // Bursts at an armed address that pass before the error, so that a later read or write of it errs
  int unsigned             read_error_skip    [longint unsigned];
  int unsigned             write_error_skip   [longint unsigned];

  // A write response held back until a chosen cycle, by burst address
  bit                      hold_armed;
  longint unsigned         hold_addr;
  longint unsigned         hold_release;

  // Traffic counters since the last clear
  longint unsigned         cycle;
  longint unsigned         first_ar_cycle;
  bit                      first_ar_seen;
  int unsigned             ar_count;
  int unsigned             r_beats;
  int unsigned             aw_count;
  int unsigned             w_beats;
  int unsigned             b_count;
  int unsigned             read_errors_sent;
  int unsigned             write_errors_sent;
  int unsigned             protocol_errors;
  int unsigned             max_outstanding;

  // Burst addresses and lengths in handshake order, with the write responses seen before each write
  longint unsigned         ar_log             [$];
  int unsigned             ar_len_log         [$];
  longint unsigned         aw_log             [$];
  int unsigned             aw_len_log         [$];
  int unsigned             aw_responses_before[$];

  // Transaction queues
  burst_t                  read_queue         [$];
  burst_t                  write_queue        [$];
  beat_t                   data_queue         [$];
  burst_t                  response_queue     [$];
  int unsigned             read_beat;
  int unsigned             data_bursts;

  initial begin
    read_latency_min = 1;
    read_latency_max = 64;
    ar_stall = 0;
    r_gap = 0;
    aw_stall = 0;
    w_stall = 0;
    b_gap = 0;
    b_latency_max = 8;
    exokay_rate = 0;
    void'($value$plusargs("exokay=%d", exokay_rate));
    void'($value$plusargs("rd_lat_min=%d", read_latency_min));
    void'($value$plusargs("rd_lat_max=%d", read_latency_max));
    void'($value$plusargs("ar_stall=%d", ar_stall));
    void'($value$plusargs("r_gap=%d", r_gap));
    void'($value$plusargs("aw_stall=%d", aw_stall));
    void'($value$plusargs("w_stall=%d", w_stall));
    void'($value$plusargs("b_gap=%d", b_gap));
    cycle = 0;
    hold_armed = 1'b0;
    hold_addr = 0;
    hold_release = '1;
    protocol_errors = 0;
    clear_counters();
    drop_traffic();
  end

  // Control from the testbench
  function automatic void set_timing(int unsigned latency_min, int unsigned latency_max,
                                     int unsigned ar_pct, int unsigned r_pct, int unsigned aw_pct,
                                     int unsigned w_pct, int unsigned b_pct);
    read_latency_min = latency_min;
    read_latency_max = (latency_max < latency_min) ? latency_min : latency_max;
    ar_stall = ar_pct;
    r_gap = r_pct;
    aw_stall = aw_pct;
    w_stall = w_pct;
    b_gap = b_pct;
  endfunction

  function automatic void clear_counters();
    first_ar_seen = 1'b0;
    first_ar_cycle = 0;
    ar_count = 0;
    r_beats = 0;
    aw_count = 0;
    w_beats = 0;
    b_count = 0;
    read_errors_sent = 0;
    write_errors_sent = 0;
    max_outstanding = 0;
    ar_log.delete();
    ar_len_log.delete();
    aw_log.delete();
    aw_len_log.delete();
    aw_responses_before.delete();
  endfunction

  function automatic void clear_log();
    write_log.delete();
  endfunction

  function automatic void clear_memory();
    memory.delete();
  endfunction

  function automatic void arm_read_error(longint unsigned addr, int beat = -1,
                                         int unsigned skip = 0);
    read_error_armed[addr] = beat;
    read_error_skip[addr]  = skip;
  endfunction

  function automatic void arm_write_error(longint unsigned addr, int unsigned skip = 0);
    write_error_armed[addr] = 1;
    write_error_skip[addr]  = skip;
  endfunction

  function automatic void disarm_errors();
    read_error_armed.delete();
    write_error_armed.delete();
    read_error_skip.delete();
    write_error_skip.delete();
  endfunction

  function automatic int unsigned armed_errors();
    return read_error_armed.num() + write_error_armed.num();
  endfunction

  // Hold the write response of the burst at an address until release_held
  function automatic void hold_response(longint unsigned addr);
    hold_armed = 1'b1;
    hold_addr = addr;
    hold_release = '1;
  endfunction

  function automatic bit held_pending();
    return hold_armed && response_queue.size() > 0 && response_queue[0].addr == hold_addr &&
        cycle < hold_release;
  endfunction

  // Offer the held response from the clock edge that is the given number of edges ahead
  function automatic void release_held(int unsigned edges);
    hold_release = cycle + edges;
  endfunction

  function automatic void load_beat(longint unsigned addr, logic [127:0] data);
    memory[addr>>4] = data;
  endfunction

  function automatic logic [127:0] peek_beat(longint unsigned addr);
    if (memory.exists(addr >> 4)) return memory[addr>>4];
    return '0;
  endfunction

  function automatic void drop_traffic();
    read_queue.delete();
    write_queue.delete();
    data_queue.delete();
    response_queue.delete();
    read_beat   = 0;
    data_bursts = 0;
  endfunction

  // Answer OKAY or, at the chosen rate, EXOKAY
  function automatic logic [1:0] okay_response();
    return chance(exokay_rate) ? RESP_EXOKAY : RESP_OKAY;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void protocol_error(string text);
    protocol_errors++;
    $display("[%0t] MISMATCH axi: %s", $time, text);
  endfunction

  // Pair complete write data with its address and commit it
  function automatic void commit_writes();
    while (write_queue.size() > 0 && data_bursts > 0) begin
      burst_t burst;
      int unsigned beats;
      burst = write_queue.pop_front();
      beats = 0;
      forever begin
        beat_t beat;
        beat = data_queue.pop_front();
        if (beats <= burst.len) begin
          longint unsigned beat_addr;
          logic [127:0] merged;
          beat_addr = burst.addr + 16 * beats;
          merged = memory.exists(beat_addr >> 4) ? memory[beat_addr>>4] : '0;
          for (int lane = 0; lane < 16; lane++) begin
            if (beat.strb[lane]) begin
              merged[8*lane+:8] = beat.data[8*lane+:8];
              write_log[beat_addr+lane] = beat.data[8*lane+:8];
            end
          end
          memory[beat_addr>>4] = merged;
        end
        beats++;
        if (beat.last) break;
      end
      data_bursts--;
      if (beats != burst.len + 1)
        protocol_error($sformatf(
                       "write burst at 0x%010h has awlen %0d but %0d data beats up to wlast",
                       burst.addr,
                       burst.len,
                       beats
                       ));
      burst.due = cycle + $urandom_range(b_latency_max);
      response_queue.push_back(burst);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rresp <= RESP_OKAY;
      rid <= '0;
      rdata <= '0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= RESP_OKAY;
      bid <= '0;
      drop_traffic();
    end else begin
      cycle++;

      // Accept a read burst
      if (arvalid && arready) begin
        burst_t burst;
        burst.addr = araddr;
        burst.len = arlen;
        burst.due = cycle + $urandom_range(read_latency_max, read_latency_min);
        burst.error = read_error_armed.exists(burst.addr);
        burst.error_beat = -1;
        if (burst.error && read_error_skip[burst.addr] > 0) begin
          read_error_skip[burst.addr]--;
          burst.error = 1'b0;
        end
        if (burst.error) begin
          burst.error_beat = read_error_armed[burst.addr];
          read_error_armed.delete(burst.addr);
          read_error_skip.delete(burst.addr);
          read_errors_sent++;
        end
        read_queue.push_back(burst);
        if (!first_ar_seen) begin
          first_ar_seen  = 1'b1;
          first_ar_cycle = cycle;
        end
        ar_count++;
        ar_log.push_back(burst.addr);
        ar_len_log.push_back(burst.len);
        if (read_queue.size() > max_outstanding) max_outstanding = read_queue.size();
        if (read_queue.size() > MASTER_READS)
          protocol_error(
              $sformatf(
              "%0d read bursts outstanding, the limit is %0d", read_queue.size(), MASTER_READS));
      end
      arready <= !chance(ar_stall) && read_queue.size() < MAX_READS;

      // Retire a read beat
      if (rvalid && rready) begin
        r_beats++;
        if (rlast) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end else read_beat++;
      end

      // Offer the next read beat
      if (!rvalid || rready) begin
        if (read_queue.size() > 0 && cycle >= read_queue[0].due && !chance(r_gap)) begin
          longint unsigned beat_addr;
          beat_addr = read_queue[0].addr + 16 * read_beat;
          rvalid <= 1'b1;
          rdata <= memory.exists(beat_addr >> 4) ? memory[beat_addr>>4] : '0;
          rresp <= read_queue[0].error && (read_queue[0].error_beat < 0 || read_queue[0].error_beat == read_beat) ?
              RESP_SLVERR : okay_response();
          rlast <= read_beat == read_queue[0].len;
          rid <= 4'($urandom);
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
          rdata  <= 'x;
        end
      end

      // Accept a write burst address
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr = awaddr;
        burst.len = awlen;
        burst.due = 0;
        burst.error = write_error_armed.exists(burst.addr);
        burst.error_beat = -1;
        if (burst.error && write_error_skip[burst.addr] > 0) begin
          write_error_skip[burst.addr]--;
          burst.error = 1'b0;
        end
        if (burst.error) begin
          write_error_armed.delete(burst.addr);
          write_error_skip.delete(burst.addr);
          write_errors_sent++;
        end
        write_queue.push_back(burst);
        aw_count++;
        aw_log.push_back(burst.addr);
        aw_len_log.push_back(burst.len);
        aw_responses_before.push_back(b_count + (bvalid && bready ? 1 : 0));
      end
      awready <= !chance(aw_stall);

      // Accept write data
      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        data_queue.push_back(beat);
        w_beats++;
        if (wlast) data_bursts++;
      end
      wready <= !chance(w_stall);

      commit_writes();

      // Retire and offer write responses
      if (bvalid && bready) begin
        void'(response_queue.pop_front());
        b_count++;
      end
      if (!bvalid || bready) begin
        if (response_queue.size() > 0 && hold_armed && response_queue[0].addr == hold_addr) begin
          if (cycle >= hold_release) begin
            bvalid <= 1'b1;
            bresp <= response_queue[0].error ? RESP_SLVERR : okay_response();
            bid <= 4'($urandom);
          end else bvalid <= 1'b0;
        end else if (response_queue.size() > 0 && cycle >= response_queue[0].due && !chance(b_gap)) begin
          bvalid <= 1'b1;
          bresp <= response_queue[0].error ? RESP_SLVERR : okay_response();
          bid <= 4'($urandom);
        end else bvalid <= 1'b0;
      end
    end
  end

  // Master-side protocol rules
  property p_hold(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_hold :
  assert property (p_hold(
      arvalid, arready, {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else $error("read address changed or dropped before its handshake");

  a_aw_hold :
  assert property (p_hold(
      awvalid, awready, {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else $error("write address changed or dropped before its handshake");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("write data changed or dropped before its handshake");

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arid == 4'h0 && arsize == 3'd4 && arburst == 2'b01 && arlen <= 8'd15 && araddr[3:0] == 4'h0
      && arcache == 4'b0011 && arprot == 3'b000 && {1'b0, araddr[11:0]} + {arlen + 9'd1, 4'h0} <= 13'h1000)
  else $error("read burst 0x%010h len %0d breaks the burst rules", araddr, arlen);

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == 4'h0 && awsize == 3'd4 && awburst == 2'b01 && awlen <= 8'd15 && awaddr[3:0] == 4'h0
      && awcache == 4'b0011 && awprot == 3'b000 && {1'b0, awaddr[11:0]} + {awlen + 9'd1, 4'h0} <= 13'h1000)
  else $error("write burst 0x%010h len %0d breaks the burst rules", awaddr, awlen);

  a_no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ))
  else $error("AXI valid or ready is unknown");

endmodule
