// Hronov-EME top-level testbench
module hem_tb_top;

  localparam realtime HALF_PERIOD = 1.389ns;
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_FRAME_CYCLES = 12'h018;
  localparam logic [31:0] ID_VALUE = 32'h454D_0103;
  localparam int REPORT_LIMIT = 8;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(HALF_PERIOD) clk = ~clk;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // AXI
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic irq;

  // IMU and filter streams
  logic [127:0] s_imu_tdata;
  logic s_imu_tvalid;
  logic s_imu_tready;
  logic [127:0] m_kf_tdata;
  logic m_kf_tvalid;
  logic m_kf_tready;

  hem_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .irq          (irq),
      .s_imu_tdata  (s_imu_tdata),
      .s_imu_tvalid (s_imu_tvalid),
      .s_imu_tready (s_imu_tready),
      .m_kf_tdata   (m_kf_tdata),
      .m_kf_tvalid  (m_kf_tvalid),
      .m_kf_tready  (m_kf_tready)
  );

  hem_imu_bfm u_imu (
      .clk   (clk),
      .rst_n (rst_n),
      .tdata (s_imu_tdata),
      .tvalid(s_imu_tvalid),
      .tready(s_imu_tready)
  );

  hem_kf_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tdata (m_kf_tdata),
      .tvalid(m_kf_tvalid),
      .tready(m_kf_tready)
  );

  hem_apb_master u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  hem_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready)
  );

  // Scores and run state
  int unsigned passes = 0;
  int unsigned failures = 0;
  bit aborted = 1'b0;
  longint unsigned latency = 0;
  string script_name = "script.txt";

  // Reference run for the determinism check
  logic [7:0] kept_log[longint unsigned];
  logic [31:0] kept_reads[$];
  logic [31:0] run_reads[$];
  bit have_reference = 1'b0;

  // Hand-over pulses that an access can be aimed at, in the APB master's cycle numbers
  longint unsigned start_cycle = 0;
  longint unsigned event_cycle[string];
  longint unsigned event_offset[string];
  bit aim_busy = 1'b0;
  longint unsigned aim_cycle = 0;
  string aim_event = "";

  // Internal pulses exist only in the RTL. A netlist build leaves them out, so a flow aimed at them fails
  // at its calibration.
  always @(negedge clk) begin
`ifndef HEM_NETLIST
    if (u_dut.frm_done === 1'b1) event_cycle["done"] = u_apb.cycle_count;
    if (u_dut.dma_err_rresp_inc === 1'b1) event_cycle["rresp"] = u_apb.cycle_count;
`endif
    if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1 && u_mem.hold_armed &&
        u_mem.response_queue.size() > 0 && u_mem.response_queue[0].addr == u_mem.hold_addr)
      event_cycle["held"] = u_apb.cycle_count;
  end

  // Filter records: bursts inside the record region, paired address to data in order
  longint unsigned kf_base = 0;
  longint unsigned kf_size = 0;
  longint unsigned kf_aw_addr[$];
  logic [767:0] kf_w_data[$];
  int unsigned kf_w_len[$];
  logic [767:0] kf_w_beats = '0;
  int unsigned kf_w_count = 0;
  longint unsigned kf_rec_addr[$];
  logic [511:0] kf_rec_data[$];
  int unsigned kf_responses = 0;
  int unsigned kf_response_errors = 0;
  int unsigned kf_responses_base = 0;
  int unsigned kf_aw_before[$];
  longint unsigned imu_start_cycle = 0;

  // Clear the memory's traffic counters and the record responses they include
  function automatic void clear_bus_counters();
    u_mem.clear_counters();
    kf_aw_before.delete();
    kf_responses_base = kf_responses;
    cal_clear_counters();
  endfunction

  function automatic bit in_kf_region(longint unsigned addr);
    return kf_size != 0 && addr >= kf_base && addr < kf_base + kf_size;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kf_aw_addr.delete();
      kf_w_data.delete();
      kf_w_len.delete();
      kf_w_count = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        kf_aw_addr.push_back(m_axi_awaddr);
        kf_aw_before.push_back(kf_responses - kf_responses_base);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (kf_w_count < 6) kf_w_beats[128*kf_w_count+:128] = m_axi_wdata;
        kf_w_count++;
        if (m_axi_wlast) begin
          kf_w_data.push_back(kf_w_beats);
          kf_w_len.push_back(kf_w_count);
          kf_w_beats = '0;
          kf_w_count = 0;
        end
      end
      while (kf_aw_addr.size() > 0 && kf_w_data.size() > 0) begin
        longint unsigned addr;
        logic [767:0] data;
        int unsigned beats;
        addr  = kf_aw_addr.pop_front();
        data  = kf_w_data.pop_front();
        beats = kf_w_len.pop_front();
        if (in_kf_region(addr)) begin
          kf_rec_addr.push_back(addr);
          kf_rec_data.push_back(data[511:0]);
        end else if (in_cal_region(addr)) cal_capture(addr, beats, data);
      end
    end
  end

  always @(negedge clk) begin
    if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1 && u_mem.response_queue.size() > 0 &&
        in_kf_region(u_mem.response_queue[0].addr)) begin
      kf_responses++;
      if (m_axi_bresp[1]) kf_response_errors++;
    end
  end

`include "hem_tb_cal.svh"

  // Refiner and fusion hand-overs printed with +trace_handover, for triage against the model
  bit trace_handover = 1'b0;
  initial trace_handover = $test$plusargs("trace_handover");

  logic [95:0] traced_yaw_err = '0;

`ifndef HEM_NETLIST
  always @(negedge clk) begin
    if (trace_handover && u_dut.fus_yaw_err !== traced_yaw_err) begin
      $display("[%0t] TRACE fus_yaw_err %h in cycle %0d", $time, u_dut.fus_yaw_err, u_apb.cycle_count);
      traced_yaw_err = u_dut.fus_yaw_err;
    end
    if (trace_handover && u_dut.frm_commit === 1'b1)
      $display("[%0t] TRACE frm_commit in cycle %0d", $time, u_apb.cycle_count);
    if (trace_handover && u_dut.ref_done === 1'b1)
      $display("[%0t] TRACE ref_done sensor %0d usable %0d vel %h info %h infovec %h", $time, u_dut.ref_sensor,
               u_dut.ref_usable, u_dut.ref_vel, u_dut.ref_info, u_dut.ref_infovec);
    if (trace_handover && u_dut.fus_done === 1'b1)
      $display("[%0t] TRACE fus_done twist %h cov %h status %h yaw_err %h degenerate %b misaligned %b", $time,
               u_dut.fus_twist, u_dut.fus_cov, u_dut.fus_status, u_dut.fus_yaw_err, u_dut.fus_degenerate,
               u_dut.fus_misaligned);
  end
`endif

  function automatic void score(bit ok, string text);
    if (ok) passes++;
    else begin
      failures++;
      $display("[%0t] MISMATCH %s", $time, text);
    end
  endfunction

  // Field names of a register that differ
  function automatic string register_fields(logic [11:0] addr, logic [31:0] expected,
                                            logic [31:0] got);
    string text;
    logic [31:0] diff;
    diff = expected ^ got;
    text = "";
    if (addr == 12'h008) begin
      if (diff[0]) text = {text, " BUSY"};
      if (diff[1]) text = {text, " CFG_ERR"};
      if (diff[2]) text = {text, " BUSY_ERR"};
      if (diff[3]) text = {text, " AXI_ERR"};
    end else if (addr == 12'h00C) begin
      if (diff[0]) text = {text, " FRAME_DONE"};
      if (diff[1]) text = {text, " START_ERR"};
      if (diff[2]) text = {text, " AXI_ERR"};
    end else if (addr >= 12'h800) begin
      text = cal_register_fields(addr, expected, got);
    end else if (addr >= 12'h300 && addr < 12'h3C0) begin
      case (addr[4:0])
        5'h0C: begin
          if (diff[12:0] != 0)
            text = {text, $sformatf(" inliers expected %0d got %0d", expected[12:0], got[12:0])};
          if (diff[24:16] != 0)
            text = {
              text, $sformatf(" hypotheses expected %0d got %0d", expected[24:16], got[24:16])
            };
          if (diff[31:25] != 0 || diff[15:13] != 0) text = {text, " reserved bits"};
        end
        5'h10: begin
          if (diff[10:0] != 0)
            text = {text, $sformatf(" sets expected %0d got %0d", expected[10:0], got[10:0])};
          if (diff[23:16] != 0)
            text = {
              text,
              $sformatf(
                  " flags expected 0x%02h got 0x%02h%s",
                  expected[23:16],
                  got[23:16],
                  flag_names(
                      diff[23:16]
                  )
              )
            };
          if (diff[31:24] != 0 || diff[15:11] != 0) text = {text, " reserved bits"};
        end
        5'h14: begin
          if (diff[5:0] != 0)
            text = {text, $sformatf(" AZ_SPAN expected %0d got %0d", expected[5:0], got[5:0])};
          if (diff[13:8] != 0)
            text = {text, $sformatf(" EL_SPAN expected %0d got %0d", expected[13:8], got[13:8])};
          if (diff[28:16] != 0)
            text = {text, $sformatf(" accepted expected %0d got %0d", expected[28:16], got[28:16])};
        end
        5'h00, 5'h04, 5'h08:
        text = $sformatf(" %0d against %0d (2^-11 m/s)", $signed(expected), $signed(got));
        default: text = "";
      endcase
    end
    return text;
  endfunction

  function automatic string flag_names(logic [7:0] bits);
    string text;
    text = "";
    if (bits[0]) text = {text, " DEGENERATE"};
    if (bits[1]) text = {text, " PRIOR_REJECTED"};
    if (bits[2]) text = {text, " LOW_CONSENSUS"};
    if (bits[3]) text = {text, " SENSOR_MISSING"};
    if (bits[4]) text = {text, " MOUNT_MISALIGNED"};
    if (bits[5]) text = {text, " READ_ERROR"};
    if (bits[6]) text = {text, " WRITE_ERROR"};
    if (bits[7]) text = {text, " FALLBACK_2D"};
    return text;
  endfunction

  // First differing field of a label word
  function automatic string label_fields(logic [31:0] expected, logic [31:0] got);
    if (expected[1:0] != got[1:0])
      return $sformatf("CLASS expected %0d got %0d", expected[1:0], got[1:0]);
    if (expected[7:4] != got[7:4])
      return $sformatf("UNFOLD expected %0d got %0d", $signed(expected[7:4]), $signed(got[7:4]));
    if (expected[31:16] != got[31:16])
      return $sformatf(
          "GROUND_VEL expected %0d got %0d", $signed(expected[31:16]), $signed(got[31:16])
      );
    return $sformatf("reserved bits expected 0x%08h got 0x%08h", expected, got);
  endfunction

  // First differing field of an ego-record word
  function automatic string ego_fields(int word, logic [31:0] expected, logic [31:0] got);
    string names[8];
    names = '{
        "FRAME_COUNT",
        "FRAME_FLAGS",
        "VX",
        "VY",
        "VZ",
        "YAW_RATE",
        "PITCH_RATE",
        "TWIST_STATUS"
    };
    if (word < 8) begin
      if (word == 1 || word == 7)
        return $sformatf(
            "%s expected 0x%08h got 0x%08h%s",
            names[word],
            expected,
            got,
            (word == 1) ? flag_names(
                expected[7:0] ^ got[7:0]
            ) : ""
        );
      return $sformatf("%s expected %0d got %0d", names[word], $signed(expected), $signed(got));
    end
    if (word <= 22)
      return $sformatf("COV[%0d] expected %0d got %0d", word - 8, $signed(expected), $signed(got));
    if (word <= 25) begin
      for (int half = 0; half < 2; half++)
      if (expected[16*half+:13] != got[16*half+:13])
        return $sformatf(
            "INLIERS of sensor %0d expected %0d got %0d",
            2 * (word - 23) + half,
            expected[16*half+:13],
            got[16*half+:13]
        );
    end else if (word <= 27) begin
      for (int lane = 0; lane < 4; lane++)
      if (expected[8*lane+:8] != got[8*lane+:8])
        return $sformatf(
            "SENSOR_FLAGS of sensor %0d expected 0x%02h got 0x%02h%s",
            4 * (word - 26) + lane,
            expected[8*lane+:8],
            got[8*lane+:8],
            flag_names(
                expected[8*lane+:8] ^ got[8*lane+:8]
            )
        );
    end else if (word <= 30) begin
      for (int half = 0; half < 2; half++)
      if (expected[16*half+:9] != got[16*half+:9])
        return $sformatf(
            "HYPOTHESES of sensor %0d expected %0d got %0d",
            2 * (word - 28) + half,
            expected[16*half+:9],
            got[16*half+:9]
        );
    end
    return $sformatf("word %0d expected 0x%08h got 0x%08h", word, expected, got);
  endfunction

  // Check the outputs that must be quiet in reset
  function automatic void check_quiet(string when);
    logic [6:0] outputs;
    outputs = {pready, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready, irq};
    score(
        outputs === 7'b0, $sformatf(
        "%s: pready, arvalid, awvalid, wvalid, rready, bready, irq expected 0 got %b", when, outputs
        ));
  endfunction

  // Reset the block and the memory, then access the block in its first cycle out of reset
  task automatic apply_reset(int unsigned hold);
    logic [31:0] id;
    @(negedge clk);
    #(HALF_PERIOD * $urandom_range(90, 10) / 100.0);
    rst_n = 1'b0;
    #(0.2ns);
    check_quiet("reset asserted");
    repeat (hold) begin
      @(negedge clk);
      check_quiet("in reset");
    end
    #(0.1ns);
    rst_n = 1'b1;
    @(posedge clk);
    @(negedge clk);
    check_quiet("synchronizer stage");
    @(posedge clk);
    u_apb.read(ADDR_ID, id);
    score(!u_apb.last_timeout && !u_apb.last_slverr && id === ID_VALUE, $sformatf(
          "ID read in the first cycle after reset expected 0x%08h got 0x%08h (timeout %0b slverr %b)",
          ID_VALUE,
          id,
          u_apb.last_timeout,
          u_apb.last_slverr
          ));
    $display("[%0t] reset released after %0d cycles", $time, hold);
  endtask

  // Read a register and compare it under a mask
  task automatic check_read(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask,
                            string name, bit expect_slverr);
    logic [31:0] got;
    u_apb.read(addr, got);
    run_reads.push_back(got);
    if (u_apb.last_timeout) begin
      score(1'b0, $sformatf("%s (0x%03h) read got no pready", name, addr));
      return;
    end
    if (u_apb.last_slverr !== expect_slverr) begin
      score(1'b0, $sformatf(
            "%s (0x%03h) pslverr expected %0b got %b", name, addr, expect_slverr, u_apb.last_slverr
            ));
      return;
    end
    score((got & mask) === (expected & mask), $sformatf(
          "%s (0x%03h) expected 0x%08h got 0x%08h mask 0x%08h%s",
          name,
          addr,
          expected,
          got,
          mask,
          register_fields(
              addr, expected & mask, got & mask
          )
          ));
  endtask

  // Wait for the interrupt of a frame
  task automatic wait_done(longint unsigned limit);
    longint unsigned waited;
    waited = 0;
    forever begin
      @(negedge clk);
      if (irq === 1'b1) break;
      waited++;
      if (waited > limit) begin
        score(1'b0, $sformatf(
              "no irq within %0d cycles (AR %0d, R beats %0d, AW %0d, W beats %0d, B %0d)",
              limit,
              u_mem.ar_count,
              u_mem.r_beats,
              u_mem.aw_count,
              u_mem.w_beats,
              u_mem.b_count
              ));
        aborted = 1'b1;
        @(posedge clk);
        return;
      end
    end
    if (u_mem.first_ar_seen) latency = u_mem.cycle - u_mem.first_ar_cycle;
    else latency = 0;
    score(u_mem.first_ar_seen, "frame finished without a read");
    $display(
        "[%0t] frame done: %0d cycles from the first descriptor read to irq (AR %0d, R beats %0d, AW %0d, W beats %0d, most reads outstanding %0d)",
        $time, latency, u_mem.ar_count, u_mem.r_beats, u_mem.aw_count, u_mem.w_beats,
        u_mem.max_outstanding);
    @(posedge clk);
  endtask

  // Check the bus is drained and every armed error was sent
  task automatic check_drained();
    repeat (4) @(posedge clk);
    score(
        u_mem.read_queue.size() == 0 && u_mem.write_queue.size() == 0 && u_mem.data_queue.size() == 0 &&
          u_mem.response_queue.size() == 0 && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid,
        $sformatf(
        "bus not idle after the frame (reads %0d, writes %0d, data beats %0d, responses %0d)",
        u_mem.read_queue.size(),
        u_mem.write_queue.size(),
        u_mem.data_queue.size(),
        u_mem.response_queue.size()
        ));
    score(u_mem.armed_errors() == 0, $sformatf(
          "%0d armed error responses were never sent", u_mem.armed_errors()));
  endtask

  // Load a memory image of 'address data' beat lines
  task automatic load_memory(string file);
    int fd;
    int beats;
    longint unsigned addr;
    logic [127:0] data;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      score(1'b0, $sformatf("cannot open memory image %s", file));
      aborted = 1'b1;
      return;
    end
    beats = 0;
    while ($fscanf(
        fd, "%h %h", addr, data
    ) == 2) begin
      u_mem.load_beat(addr, data);
      beats++;
    end
    $fclose(fd);
    $display("[%0t] loaded %0d beats from %s", $time, beats, file);
  endtask

  // Compare the write log with the expected words of a frame
  task automatic check_writes(string file);
    int fd;
    int words;
    int bad;
    string kind;
    int sensor;
    int index;
    longint unsigned addr;
    logic [31:0] expected;
    logic [3:0] mask;
    bit expected_byte[longint unsigned];
    int extra;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      score(1'b0, $sformatf("cannot open expected writes %s", file));
      aborted = 1'b1;
      return;
    end
    words = 0;
    bad   = 0;
    while ($fscanf(
        fd, "%s %d %d %h %h %h", kind, sensor, index, addr, expected, mask
    ) == 6) begin
      logic [31:0] got;
      bit missing;
      bit wrong;
      missing = 1'b0;
      wrong = 1'b0;
      got = '0;
      for (int lane = 0; lane < 4; lane++) begin
        if (!mask[lane]) continue;
        expected_byte[addr+lane] = 1'b1;
        if (!u_mem.write_log.exists(addr + lane)) missing = 1'b1;
        else begin
          got[8*lane+:8] = u_mem.write_log[addr+lane];
          if (got[8*lane+:8] !== expected[8*lane+:8]) wrong = 1'b1;
        end
      end
      words++;
      if (missing || wrong) begin
        bad++;
        if (bad <= REPORT_LIMIT) begin
          string where;
          string what;
          if (kind == "label") where = $sformatf("sensor %0d label %0d", sensor, index);
          else if (kind == "ground") where = $sformatf("ground record beat %0d word %0d", sensor, index);
          else where = $sformatf("ego word %0d", index);
          if (missing) what = $sformatf("not written (expected 0x%08h)", expected);
          else if (kind == "label") what = label_fields(expected, got);
          else if (kind == "ground") what = $sformatf("expected 0x%08h got 0x%08h", expected, got);
          else what = ego_fields(index, expected, got);
          $display("[%0t] MISMATCH %s at 0x%010h: %s", $time, where, addr, what);
        end
      end
    end
    $fclose(fd);

    // Bytes written outside the expected image
    extra = 0;
    foreach (u_mem.write_log[byte_addr]) begin
      if (!expected_byte.exists(byte_addr) && !in_kf_region(byte_addr) && !in_cal_region(byte_addr)) begin
        extra++;
        if (extra <= REPORT_LIMIT)
          $display(
              "[%0t] MISMATCH unexpected write of 0x%02h at 0x%010h",
              $time,
              u_mem.write_log[byte_addr],
              byte_addr
          );
      end
    end
    score(words > 0 && bad == 0 && extra == 0, $sformatf(
          "written image: %0d of %0d words wrong or missing, %0d bytes written outside the image",
          bad,
          words,
          extra
          ));
    $display("[%0t] compared %0d words of %s", $time, words, file);
  endtask

  // Compare the burst sequence with the expected one
  task automatic check_bursts(string file);
    int fd;
    string kind;
    longint unsigned addr;
    int unsigned beats;
    int reads;
    int writes;
    string problem;
    longint unsigned frame_aw[$];
    int unsigned frame_aw_len[$];
    int unsigned frame_aw_before[$];
    foreach (u_mem.aw_log[burst]) begin
      if (in_kf_region(u_mem.aw_log[burst]) || in_cal_region(u_mem.aw_log[burst])) continue;
      frame_aw.push_back(u_mem.aw_log[burst]);
      frame_aw_len.push_back(u_mem.aw_len_log[burst]);
      frame_aw_before.push_back(u_mem.aw_responses_before[burst] -
                                (burst < kf_aw_before.size() ? kf_aw_before[burst] : 0) -
                                (burst < cal_aw_before.size() ? cal_aw_before[burst] : 0));
    end
    fd = $fopen(file, "r");
    if (fd == 0) begin
      score(1'b0, $sformatf("cannot open expected bursts %s", file));
      aborted = 1'b1;
      return;
    end
    reads   = 0;
    writes  = 0;
    problem = "";
    while ($fscanf(
        fd, "%s %h %d", kind, addr, beats
    ) == 3) begin
      if (problem != "") continue;
      if (kind == "R") begin
        if (reads >= u_mem.ar_log.size())
          problem = $sformatf(
              "read burst %0d (0x%010h, %0d beats) never issued", reads, addr, beats
          );
        else if (u_mem.ar_log[reads] != addr || u_mem.ar_len_log[reads] + 1 != beats)
          problem = $sformatf(
              "read burst %0d expected 0x%010h with %0d beats got 0x%010h with %0d beats",
              reads,
              addr,
              beats,
              u_mem.ar_log[reads],
              u_mem.ar_len_log[reads] + 1
          );
        reads++;
      end else begin
        if (writes >= frame_aw.size())
          problem = $sformatf(
              "write burst %0d (0x%010h, %0d beats) never issued", writes, addr, beats
          );
        else if (frame_aw[writes] != addr || frame_aw_len[writes] + 1 != beats)
          problem = $sformatf(
              "write burst %0d expected 0x%010h with %0d beats got 0x%010h with %0d beats",
              writes,
              addr,
              beats,
              frame_aw[writes],
              frame_aw_len[writes] + 1
          );
        else if (kind == "E" && frame_aw_before[writes] != writes)
          problem = $sformatf(
              "ego record address issued after %0d of %0d label write responses",
              frame_aw_before[writes],
              writes
          );
        writes++;
      end
    end
    $fclose(fd);
    if (problem == "" && reads != u_mem.ar_log.size())
      problem = $sformatf("%0d read bursts issued, %0d expected", u_mem.ar_log.size(), reads);
    if (problem == "" && writes != frame_aw.size())
      problem = $sformatf("%0d write bursts issued, %0d expected", frame_aw.size(), writes);
    score(problem == "", problem);
    $display("[%0t] compared %0d read and %0d write bursts of %s", $time, reads, writes, file);
  endtask

  // Compare this run with the kept reference run
  task automatic check_same();
    int differ;
    if (!have_reference) begin
      score(1'b0, "no reference run kept");
      return;
    end
    differ = 0;
    foreach (kept_log[byte_addr])
      if (!u_mem.write_log.exists(byte_addr) || u_mem.write_log[byte_addr] !== kept_log[byte_addr])
        differ++;
    foreach (u_mem.write_log[byte_addr]) if (!kept_log.exists(byte_addr)) differ++;
    score(differ == 0, $sformatf("written image differs from the reference run in %0d bytes", differ
          ));
    score(run_reads == kept_reads, $sformatf(
          "register read-outs differ from the reference run (%0d against %0d reads)",
          run_reads.size(),
          kept_reads.size()
          ));
  endtask

  // Run one script line
  task automatic run_line(string line);
    string command;
    string text;
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    longint unsigned d;
    longint unsigned e;
    longint unsigned f;
    longint unsigned g;
    int count;
    while (line.len() > 0 && (line[line.len()-1] == 8'd10 || line[line.len()-1] == 8'd13))
      line = line.substr(0, line.len() - 2);
    if ($sscanf(line, "%s", command) != 1) return;
    if (command.substr(0, 0) == "#") return;
    case (command)
      "note": $display("[%0t] %s", $time, line.substr(5, line.len() - 1));
      "timing": begin
        count = $sscanf(line, "%s %d %d %d %d %d %d %d", text, a, b, c, d, e, f, g);
        u_mem.set_timing(a, b, c, d, e, f, g);
        $display(
            "[%0t] bus timing: read latency %0d to %0d, stalls AR %0d%% R %0d%% AW %0d%% W %0d%% B %0d%%",
            $time, a, b, c, d, e, f, g);
      end
      "exokay": begin
        count = $sscanf(line, "%s %d", text, a);
        u_mem.exokay_rate = int'(a);
        $display("[%0t] EXOKAY answers %0d%% of good responses", $time, a);
      end
      "reset": begin
        count = $sscanf(line, "%s %d", text, a);
        apply_reset(a);
      end
      "mem": begin
        count = $sscanf(line, "%s %s", command, text);
        load_memory(text);
      end
      "memclear": u_mem.clear_memory();
      "logclear": begin
        u_mem.clear_log();
        clear_bus_counters();
        run_reads.delete();
      end
      "keep": begin
        kept_log = u_mem.write_log;
        kept_reads = run_reads;
        have_reference = 1'b1;
      end
      "same": check_same();
      "rerr": begin
        b = 0;
        c = 0;
        count = $sscanf(line, "%s %h %d %d", text, a, b, c);
        if (count == 4) u_mem.arm_read_error(a, int'(b), int'(c));
        else if (count == 3) u_mem.arm_read_error(a, int'(b));
        else u_mem.arm_read_error(a);
      end
      "werr": begin
        b = 0;
        count = $sscanf(line, "%s %h %d", text, a, b);
        u_mem.arm_write_error(a, int'(b));
      end
      "write": begin
        b = 0;
        c = 'hF;
        count = $sscanf(line, "%s %h %h %h", text, a, b, c);
        u_apb.write(a[11:0], b[31:0], c[3:0], 1'b0);
      end
      "wbad": begin
        count = $sscanf(line, "%s %h %h", text, a, b);
        u_apb.write(a[11:0], b[31:0], 4'hF, 1'b1);
      end
      "read": begin
        count = $sscanf(line, "%s %h %h %h %s", command, a, b, c, text);
        check_read(a[11:0], b[31:0], c[31:0], text, 1'b0);
      end
      "gapread": begin
        longint unsigned previous;
        count = $sscanf(line, "%s %d %h %h %h %s", command, d, a, b, c, text);
        previous = u_apb.last_access_cycle;
        u_apb.idle(int'(d));
        check_read(a[11:0], b[31:0], c[31:0], $sformatf("%s set up after %0d idle cycles", text, d), 1'b0);
        score(u_apb.last_setup_cycle == previous + d + 1, $sformatf(
              "%s read set up %0d cycles after the access before it, planned %0d", text,
              u_apb.last_setup_cycle - previous, d + 1));
      end
      "rbad": begin
        count = $sscanf(line, "%s %h %s", command, a, text);
        check_read(a[11:0], 32'h0, 32'hFFFF_FFFF, text, 1'b1);
      end
      "start": begin
        clear_bus_counters();
        imu_start_cycle = u_imu.cycle;
        u_apb.write(ADDR_CTRL, 32'h1, 4'hF, 1'b0);
        start_cycle = u_apb.last_access_cycle;
      end
      "wait_irq": begin
        count = $sscanf(line, "%s %d", text, a);
        wait_done(a);
      end
      "calib": begin
        count = $sscanf(line, "%s %s", command, text);
        calibrate(text);
      end
      "aim": begin
        int delta;
        count = $sscanf(line, "%s %s %d %h %h", command, text, delta, a, b);
        aim_write(text, delta, a[11:0], b[31:0]);
      end
      "holdb": begin
        count = $sscanf(line, "%s %h", text, a);
        u_mem.hold_response(a);
      end
      "releaseb": begin
        count = $sscanf(line, "%s %d %d", text, a, b);
        release_response(a, b);
      end
      "calibb": calibrate_held();
      "aimb": begin
        int delta;
        count = $sscanf(line, "%s %d %h %h", command, delta, a, b);
        aim_held(delta, a[11:0], b[31:0]);
      end
      "aimcheck": begin
        int delta;
        count = $sscanf(line, "%s %d %d", text, delta, a);
        aim_check(delta, a);
      end
      "imu": begin
        count = $sscanf(line, "%s %s", command, text);
        u_imu.load(text);
      end
      "imugap": begin
        count = $sscanf(line, "%s %d %d", text, a, b);
        u_imu.set_gaps(a, b);
      end
      "imurel": begin
        count = $sscanf(line, "%s %d", text, a);
        u_imu.release_until(a);
      end
      "imustop": u_imu.stop();
      "imureset": begin
        count = $sscanf(line, "%s %d", text, a);
        u_imu.release_at_reset(a);
      end
      "imufirst": begin
        count = $sscanf(line, "%s %d", text, a);
        repeat (a + 2) @(posedge clk);
        $display("[%0t] first IMU beat after reset taken %0d cycles after the reset release", $time,
                 u_imu.first_latency);
        score(u_imu.first_latency >= 0 && u_imu.first_latency <= a, $sformatf(
              "first IMU beat after reset taken %0d cycles after the reset release, limit %0d",
              u_imu.first_latency, a));
      end
      "imustall": begin
        count = $sscanf(line, "%s %d %d %d", text, a, b, c);
        check_stalls(a, b, c);
      end
      "imustart": imu_start_cycle = u_imu.cycle;
      "kfclear": begin
        kf_rec_addr.delete();
        kf_rec_data.delete();
        kf_responses = 0;
        kf_response_errors = 0;
        kf_responses_base = 0;
        kf_aw_before.delete();
        u_sink.clear();
      end
      "readmin": begin
        logic [31:0] got;
        count = $sscanf(line, "%s %h %h %h %s", command, a, b, c, text);
        u_apb.read(a[11:0], got);
        score((got & c[31:0]) >= b, $sformatf("%s (0x%03h) expected at least %0d got %0d", text, a, b,
                                              got & c[31:0]));
      end
      "imuwait": begin
        count = $sscanf(line, "%s %d %d", text, a, b);
        wait_imu(a, b);
      end
      "kfsink": begin
        count = $sscanf(line, "%s %d", text, a);
        u_sink.set_stall(a);
      end
      "kfhold": begin
        count = $sscanf(line, "%s %d", text, a);
        u_sink.hold(a);
        $display("[%0t] m_kf_tready held low for %0d cycles", $time, a);
      end
      "kfregion": begin
        count = $sscanf(line, "%s %h %h", text, a, b);
        kf_base = a;
        kf_size = b;
      end
      "kfwait": begin
        count = $sscanf(line, "%s %d %d", text, a, b);
        wait_records(a, b);
      end
      "kfrec": begin
        count = $sscanf(line, "%s %s", command, text);
        check_records(text);
      end
      "kfbeats": begin
        count = $sscanf(line, "%s %s %d", command, text, a);
        check_beats(text, a);
      end
      "poll": begin
        count = $sscanf(line, "%s %h %h %h %d", text, a, b, c, d);
        poll(a[11:0], b[31:0], c[31:0], d);
      end
      "drained": check_drained();
      "fail": begin
        score(1'b0, line.substr(5, line.len() - 1));
      end
      "dump": begin
        count = $sscanf(line, "%s %s", command, text);
        dump_writes(text);
      end
      "done": begin
        count = $sscanf(line, "%s %d", text, a);
        wait_done(a);
        if (!aborted) check_drained();
      end
      "cycles": begin
        logic [31:0] frame_cycles;
        u_apb.read(ADDR_FRAME_CYCLES, frame_cycles);
        $display("[%0t] FRAME_CYCLES %0d, measured %0d", $time, frame_cycles, latency);
        score(frame_cycles + 2 >= latency && frame_cycles <= latency + 2, $sformatf(
              "FRAME_CYCLES %0d against %0d cycles measured from the first read handshake to irq",
              frame_cycles,
              latency
              ));
      end
      "latency": begin
        count = $sscanf(line, "%s %d", text, a);
        $display("[%0t] latency %0d cycles, limit %0d", $time, latency, a);
        score(latency <= a, $sformatf("latency %0d cycles exceeds %0d", latency, a));
      end
      "wait": begin
        count = $sscanf(line, "%s %d", text, a);
        repeat (a) @(posedge clk);
      end
      "wait_ar": begin
        count = $sscanf(line, "%s %d %d", text, a, b);
        wait_for("read bursts", a, b);
      end
      "wait_w": begin
        count = $sscanf(line, "%s %d %d", text, a, b);
        wait_for("write beats", a, b);
      end
      "idle": begin
        count = $sscanf(line, "%s %d", text, a);
        repeat (a) @(posedge clk);
        score(u_mem.ar_count == 0 && u_mem.aw_count == 0 && !m_axi_arvalid && !m_axi_awvalid,
              $sformatf(
              "bus traffic after a refused START (AR %0d, AW %0d)", u_mem.ar_count, u_mem.aw_count
              ));
      end
      "irq": begin
        count = $sscanf(line, "%s %d", text, a);
        // Allow for a registered irq output
        repeat (2) @(negedge clk);
        score(irq === a[0], $sformatf(
              "irq expected %0d got %b two cycles after the last access", a, irq));
        @(posedge clk);
      end
      "bursts": begin
        count = $sscanf(line, "%s %s", command, text);
        check_bursts(text);
      end
      "expect": begin
        count = $sscanf(line, "%s %s", command, text);
        check_writes(text);
      end
      default: begin
        if (cal_known(command)) cal_run_line(command, line);
        else begin
          score(1'b0, $sformatf("script line not understood: %s", line));
          aborted = 1'b1;
        end
      end
    endcase
  endtask

  // Cycles from the last START to an event of the frame that just ran
  task automatic calibrate(string name);
    if (!event_cycle.exists(name) || event_cycle[name] <= start_cycle) begin
      score(1'b0, $sformatf("no %s event after the START to calibrate on", name));
      aborted = 1'b1;
      return;
    end
    event_offset[name] = event_cycle[name] - start_cycle;
    $display("[%0t] %s comes %0d cycles after the START access", $time, name, event_offset[name]);
  endtask

  // Start an APB write aimed at a cycle relative to the calibrated event and go on
  task automatic aim_write(string name, int delta, logic [11:0] addr, logic [31:0] data);
    longint unsigned target;
    if (!event_offset.exists(name)) begin
      score(1'b0, $sformatf("aim at %s before any calibration", name));
      aborted = 1'b1;
      return;
    end
    target = longint'(start_cycle + event_offset[name]) + longint'(delta);
    if (target < u_apb.cycle_count + 2) begin
      score(1'b0, $sformatf("aimed write to 0x%03h at cycle %0d lies in the past", addr, target));
      aborted = 1'b1;
      return;
    end
    aim_busy  = 1'b1;
    aim_event = name;
    $display("[%0t] write 0x%08h to 0x%03h aimed %0d cycles from %s, in cycle %0d", $time, data, addr,
             delta, name, target);
    fork
      begin
        u_apb.write_in_cycle(target, addr, data);
        aim_cycle = u_apb.last_access_cycle;
        aim_busy  = 1'b0;
      end
    join_none
  endtask

  // Wait until the held write response is pending, then release it after some edges
  task automatic release_response(int unsigned edges, longint unsigned limit);
    wait_held(limit);
    if (!aborted) u_mem.release_held(edges);
  endtask

  task automatic wait_held(longint unsigned limit);
    longint unsigned waited;
    waited = 0;
    while (!u_mem.held_pending()) begin
      @(posedge clk);
      #(0.1ns);
      waited++;
      if (waited > limit) begin
        score(1'b0, $sformatf("held write response not pending within %0d cycles", limit));
        aborted = 1'b1;
        return;
      end
    end
  endtask

  // Cycles from the held response's handshake to frame done
  task automatic calibrate_held();
    if (!event_cycle.exists("held") || !event_cycle.exists("done") || event_cycle["done"] < event_cycle["held"] ||
        event_cycle["held"] <= start_cycle) begin
      score(1'b0, "no held response followed by frame done to calibrate on");
      aborted = 1'b1;
      return;
    end
    event_offset["held"] = event_cycle["done"] - event_cycle["held"];
    $display("[%0t] frame done comes %0d cycles after the held write response", $time, event_offset["held"]);
  endtask

  // Release the held response so that frame done meets a write aimed at a chosen offset
  task automatic aim_held(int delta, logic [11:0] addr, logic [31:0] data);
    if (!event_offset.exists("held")) begin
      score(1'b0, "aim at the held response before its calibration");
      aborted = 1'b1;
      return;
    end
    aim_busy  = 1'b1;
    aim_event = "done";
    fork
      begin
        longint unsigned edges;
        longint unsigned target;
        wait_held(64'd10_000_000);
        edges = 4;
        if (longint'(event_offset["held"]) + delta < 0) edges = 4 - (longint'(event_offset["held"]) + delta);
        u_mem.release_held(edges);
        target = longint'(u_apb.cycle_count + edges + event_offset["held"]) + longint'(delta);
        $display("[%0t] write 0x%08h to 0x%03h aimed %0d cycles from frame done, in cycle %0d", $time, data,
                 addr, delta, target);
        u_apb.write_in_cycle(target, addr, data);
        aim_cycle = u_apb.last_access_cycle;
        aim_busy  = 1'b0;
      end
    join_none
  endtask

  // Check that the aimed write met the event at the planned offset
  task automatic aim_check(int delta, longint unsigned limit);
    longint unsigned waited;
    longint actual;
    waited = 0;
    while (aim_busy || !event_cycle.exists(aim_event) || event_cycle[aim_event] <= start_cycle) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        score(1'b0, $sformatf("aimed write or %s event not seen within %0d cycles", aim_event, limit));
        aborted = 1'b1;
        return;
      end
    end
    actual = longint'(aim_cycle) - longint'(event_cycle[aim_event]);
    $display("[%0t] aimed write in cycle %0d, %s in cycle %0d, offset %0d", $time, aim_cycle, aim_event,
             event_cycle[aim_event], actual);
    score(actual == delta, $sformatf("aimed write landed %0d cycles from %s, planned %0d", actual,
                                     aim_event, delta));
  endtask

  // Write every written word of the log as 'address data' lines
  task automatic dump_writes(string file);
    int fd;
    int words;
    longint unsigned last;
    fd = $fopen(file, "w");
    if (fd == 0) begin
      score(1'b0, $sformatf("cannot write %s", file));
      aborted = 1'b1;
      return;
    end
    words = 0;
    last  = '1;
    foreach (u_mem.write_log[byte_addr]) begin
      logic [31:0] word;
      longint unsigned base;
      base = byte_addr & ~longint'(3);
      if (base == last) continue;
      last = base;
      word = '0;
      for (int lane = 0; lane < 4; lane++)
      if (u_mem.write_log.exists(base + lane)) word[8*lane+:8] = u_mem.write_log[base+lane];
      $fdisplay(fd, "%010h %08h", base, word);
      words++;
    end
    $fclose(fd);
    $display("[%0t] dumped %0d written words to %s", $time, words, file);
  endtask

  // Wait for bus progress with a watchdog
  task automatic wait_for(string what, longint unsigned target, longint unsigned limit);
    longint unsigned waited;
    waited = 0;
    forever begin
      if (what == "read bursts" && u_mem.ar_count >= target) break;
      if (what == "write beats" && u_mem.w_beats >= target) break;
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        score(1'b0, $sformatf("%0d %s not reached within %0d cycles", target, what, limit));
        aborted = 1'b1;
        return;
      end
    end
    $display("[%0t] %0d %s seen", $time, target, what);
  endtask

  // Wait until the IMU source has sent a number of beats
  task automatic wait_imu(longint unsigned target, longint unsigned limit);
    longint unsigned waited;
    waited = 0;
    while (u_imu.sent < target) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        score(1'b0, $sformatf("IMU beat %0d not taken within %0d cycles (%0d taken)", target, limit,
                              u_imu.sent));
        aborted = 1'b1;
        return;
      end
    end
    $display("[%0t] %0d IMU beats taken", $time, u_imu.sent);
  endtask

  // Longest hold-off of an IMU beat taken in a window of cycles after the last START
  task automatic check_stalls(longint unsigned from, longint unsigned to, longint unsigned limit);
    longint unsigned worst;
    int beats;
    worst = 0;
    beats = 0;
    while (u_imu.cycle < imu_start_cycle + to) @(posedge clk);
    foreach (u_imu.sent_cycle[index]) begin
      if (u_imu.sent_cycle[index] < imu_start_cycle + from || u_imu.sent_cycle[index] > imu_start_cycle + to)
        continue;
      beats++;
      if (u_imu.stall_cycles[index] > worst) worst = u_imu.stall_cycles[index];
    end
    $display("[%0t] %0d IMU beats taken in cycles %0d to %0d after START, longest hold-off %0d cycles", $time,
             beats, from, to, worst);
    score(beats > 0 && worst <= limit, $sformatf(
          "IMU beats in cycles %0d to %0d after START: %0d beats, longest hold-off %0d cycles, limit %0d", from,
          to, beats, worst, limit));
  endtask

  // Wait for write responses of filter records
  task automatic wait_records(longint unsigned target, longint unsigned limit);
    longint unsigned waited;
    waited = 0;
    while (kf_responses < target) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        score(1'b0, $sformatf("%0d filter record responses not seen within %0d cycles (%0d seen)", target,
                              limit, kf_responses));
        return;
      end
    end
    $display("[%0t] %0d filter record responses (%0d errors)", $time, kf_responses, kf_response_errors);
  endtask

  // Read a register until its masked value matches
  task automatic poll(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, longint unsigned limit);
    logic [31:0] got;
    longint unsigned waited;
    waited = 0;
    forever begin
      u_apb.read(addr, got);
      if ((got & mask) == (value & mask)) break;
      repeat (32) @(posedge clk);
      waited += 32;
      if (waited > limit) begin
        score(1'b0, $sformatf("register 0x%03h read 0x%08h, not 0x%08h under mask 0x%08h within %0d cycles",
                              addr, got, value, mask, limit));
        aborted = 1'b1;
        return;
      end
    end
    $display("[%0t] register 0x%03h reads 0x%08h", $time, addr, got);
  endtask

  function automatic string record_flag_names(logic [7:0] bits);
    string text;
    string names[8];
    names = '{"APPLIED", "REJECTED", "INIT", "TIMEOUT", "REINIT", "PSEUDO_VZ", "LATE", "UNINIT"};
    text = "";
    for (int bit_index = 0; bit_index < 8; bit_index++) if (bits[bit_index]) text = {text, " ", names[bit_index]};
    return text;
  endfunction

  // First differing field of a filter record word
  function automatic string record_fields(int word, logic [31:0] expected, logic [31:0] got);
    string names[16];
    names = '{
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
    if (word == 1) begin
      if (expected[7:0] != got[7:0])
        return $sformatf("KF_FLAGS outcome expected 0x%02h got 0x%02h, differing%s", expected[7:0], got[7:0],
                         record_flag_names(expected[7:0] ^ got[7:0]));
      if (expected[12:8] != got[12:8])
        return $sformatf("KF_FLAGS measured states expected 0b%05b got 0b%05b", expected[12:8], got[12:8]);
      if (expected[31:16] != got[31:16])
        return $sformatf("KF_FLAGS update count expected %0d got %0d", expected[31:16], got[31:16]);
      return $sformatf("KF_FLAGS reserved bits expected 0x%08h got 0x%08h", expected, got);
    end
    if (word >= 7 && word <= 10) begin
      string low;
      string high;
      case (word)
        7: begin
          low  = "roll";
          high = "pitch";
        end
        8: begin
          low  = "accel bias x";
          high = "accel bias y";
        end
        9: begin
          low  = "accel bias z";
          high = "pitch-rate bias";
        end
        default: begin
          low  = "yaw-rate bias";
          high = "NIS";
        end
      endcase
      if (expected[15:0] != got[15:0])
        return $sformatf("%s (%s) expected %0d got %0d", names[word], low, $signed(expected[15:0]),
                         $signed(got[15:0]));
      return $sformatf("%s (%s) expected %0d got %0d", names[word], high,
                       (word == 10) ? int'(expected[31:16]) : int'($signed(expected[31:16])),
                       (word == 10) ? int'(got[31:16]) : int'($signed(got[31:16])));
    end
    return $sformatf("%s expected %0d got %0d", names[word], $signed(expected), $signed(got));
  endfunction

  // Compare the filter records written so far with the model's, in write order
  task automatic check_records(string file);
    int fd;
    int index;
    int bad;
    longint unsigned addr;
    logic [31:0] words[16];
    fd = $fopen(file, "r");
    if (fd == 0) begin
      score(1'b0, $sformatf("cannot open expected records %s", file));
      aborted = 1'b1;
      return;
    end
    index = 0;
    bad = 0;
    while ($fscanf(fd, "%h", addr) == 1) begin
      for (int word = 0; word < 16; word++) void'($fscanf(fd, "%h", words[word]));
      if (index < kf_rec_addr.size()) begin
        string text;
        text = "";
        for (int word = 0; word < 16; word++) text = {text, $sformatf(" %08h", kf_rec_data[index][32*word+:32])};
        $display("[%0t] filter record %0d at 0x%010h:%s", $time, index, kf_rec_addr[index], text);
      end
      if (index >= kf_rec_addr.size()) begin
        bad++;
        if (bad <= REPORT_LIMIT)
          $display("[%0t] MISMATCH filter record %0d (0x%010h) not written", $time, index, addr);
      end else if (kf_rec_addr[index] != addr) begin
        bad++;
        if (bad <= REPORT_LIMIT)
          $display("[%0t] MISMATCH filter record %0d written at 0x%010h, expected 0x%010h", $time, index,
                   kf_rec_addr[index], addr);
      end else begin
        for (int word = 0; word < 16; word++) begin
          logic [31:0] got;
          got = kf_rec_data[index][32*word+:32];
          if (got !== words[word]) begin
            bad++;
            if (bad <= REPORT_LIMIT)
              $display("[%0t] MISMATCH filter record %0d (frame time %0d) word %0d: %s", $time, index,
                       words[0], word, record_fields(word, words[word], got));
            break;
          end
        end
      end
      index++;
    end
    $fclose(fd);
    if (kf_rec_addr.size() > index)
      $display("[%0t] MISMATCH %0d filter records written, %0d expected", $time, kf_rec_addr.size(), index);
    score(bad == 0 && kf_rec_addr.size() == index, $sformatf(
          "filter records: %0d of %0d wrong or missing, %0d written", bad, index, kf_rec_addr.size()));
    $display("[%0t] compared %0d filter records of %s", $time, index, file);
  endtask

  // First differing field of an output beat
  function automatic string beat_fields(logic [127:0] expected, logic [127:0] got);
    string names[5];
    names = '{"VX", "VY", "VZ", "YAW_RATE", "PITCH_RATE"};
    if (expected[31:0] != got[31:0])
      return $sformatf("TIMESTAMP expected %0d got %0d", expected[31:0], got[31:0]);
    for (int field = 0; field < 5; field++)
    if (expected[32+18*field+:18] != got[32+18*field+:18])
      return $sformatf("%s expected %0d got %0d", names[field], $signed(expected[32+18*field+:18]),
                       $signed(got[32+18*field+:18]));
    return $sformatf("UPDATES expected %0d got %0d", expected[127:122], got[127:122]);
  endfunction

  // Check every received output beat against the model's beat of its sample and UPDATES count
  task automatic check_beats(string file, int unsigned minimum);
    int fd;
    string kind;
    longint unsigned index;
    longint unsigned value;
    logic [127:0] beat;
    logic [31:0] stamps[$];
    logic [127:0] expected[longint unsigned];
    longint unsigned next;
    int bad;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      score(1'b0, $sformatf("cannot open expected beats %s", file));
      aborted = 1'b1;
      return;
    end
    while ($fscanf(fd, "%s", kind) == 1) begin
      if (kind == "s") begin
        void'($fscanf(fd, "%d %h", index, value));
        stamps.push_back(value[31:0]);
      end else begin
        void'($fscanf(fd, "%d %d %h", index, value, beat));
        expected[index*64+value] = beat;
      end
    end
    $fclose(fd);
    next = 0;
    bad = 0;
    foreach (u_sink.beats[number]) begin
      logic [127:0] got;
      longint unsigned sample;
      bit found;
      got = u_sink.beats[number];
      found = 1'b0;
      for (sample = next; sample < stamps.size(); sample++)
      if (stamps[sample] == got[31:0]) begin
        found = 1'b1;
        break;
      end
      if (!found) begin
        bad++;
        if (bad <= REPORT_LIMIT)
          $display("[%0t] MISMATCH output beat %0d (cycle %0d) has timestamp %0d of no accepted sample from sample %0d on",
                   $time, number, u_sink.beat_cycle[number], got[31:0], next);
        continue;
      end
      next = sample + 1;
      if (!expected.exists(sample * 64 + got[127:122])) begin
        bad++;
        if (bad <= REPORT_LIMIT)
          $display("[%0t] MISMATCH output beat %0d of sample %0d: the model has no beat with UPDATES %0d (beat 0x%032h)",
                   $time, number, sample, got[127:122], got);
      end else if (expected[sample*64+got[127:122]] !== got) begin
        bad++;
        if (bad <= REPORT_LIMIT)
          $display("[%0t] MISMATCH output beat %0d of sample %0d with UPDATES %0d: %s", $time, number, sample,
                   got[127:122], beat_fields(expected[sample*64+got[127:122]], got));
      end
    end
    score(bad == 0 && u_sink.beats.size() >= minimum, $sformatf(
          "output beats: %0d of %0d wrong, at least %0d expected", bad, u_sink.beats.size(), minimum));
    $display("[%0t] compared %0d output beats with %0d model beats of %0d samples", $time, u_sink.beats.size(),
             expected.num(), stamps.size());
  endtask

  // Script runner
  initial begin
    int fd;
    string line;
    void'($value$plusargs("script=%s", script_name));
    $display("[%0t] top-level testbench, script %s", $time, script_name);

    // Give the asynchronous reset an edge before the first clock edge
    #(0.1ns);
    rst_n = 1'b0;
    apply_reset(8);
    fd = $fopen(script_name, "r");
    if (fd == 0) begin
      score(1'b0, $sformatf("cannot open script %s", script_name));
      aborted = 1'b1;
    end else begin
      while (!aborted && $fgets(line, fd) > 0) run_line(line);
      $fclose(fd);
    end
    finish_test();
  end

  task automatic finish_test();
    int unsigned passed;
    int unsigned failed;
    passed = passes + u_apb.passes;
    failed = failures + u_apb.failures + u_mem.protocol_errors + u_imu.protocol_errors + u_sink.protocol_errors;
    if (failed == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "top-level test failed");
    $finish;
  endtask

endmodule
