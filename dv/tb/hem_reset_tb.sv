// Control outputs out of reset
module hem_reset_tb;

  localparam realtime HALF_PERIOD = 1.389ns;
  localparam int RESET_CYCLES = 4;
  localparam int SETTLE_CYCLES = 4;
  localparam int CHECK_CYCLES = 400;
  localparam int READ_EVERY = 32;
  localparam logic [31:0] ID_VALUE = 32'h454D_0103;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  // Inputs held idle, apart from ID reads
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic [11:0] paddr = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire irq;
  wire s_imu_tready;
  wire m_kf_tvalid;

  hem_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (1'b0),
      .paddr        (paddr),
      .pwdata       (32'd0),
      .pstrb        (4'd0),
      .pprot        (3'd0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_arid   (),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid    (4'd0),
      .m_axi_rdata  (128'd0),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_bid    (4'd0),
      .m_axi_bresp  (2'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .irq          (irq),
      .s_imu_tdata  (128'd0),
      .s_imu_tvalid (1'b0),
      .s_imu_tready (s_imu_tready),
      .m_kf_tdata   (),
      .m_kf_tvalid  (m_kf_tvalid),
      .m_kf_tready  (1'b1)
  );

  int unsigned cycle = 0;
  int unsigned unknown = 0;
  int unsigned wrong = 0;
  int unsigned reads = 0;

  // Report an output that is X or Z in this cycle
  task automatic check_known(string name, logic value);
    if ($isunknown(value)) begin
      unknown++;
      if (unknown <= 20) $display("[%0t] cycle %0d: %s is %b", $time, cycle, name, value);
    end
  endtask

  // Report a request or interrupt without a START, which a random start state could leave behind
  task automatic check_idle(string name, logic value);
    if (value === 1'b1) begin
      wrong++;
      if (wrong <= 20) $display("[%0t] cycle %0d: %s is high without a START", $time, cycle, name);
    end
  endtask

  // Report an output that is not low while the reset is asserted
  task automatic check_low(string name, logic value);
    if (value !== 1'b0) begin
      wrong++;
      if (wrong <= 20) $display("[%0t] cycle %0d: %s is %b in reset", $time, cycle, name, value);
    end
  endtask

  // Sample just before the rising edge
  always @(negedge clk) begin
    if (cycle >= 1 && cycle <= RESET_CYCLES) begin
      check_low("m_axi_arvalid", m_axi_arvalid);
      check_low("m_axi_awvalid", m_axi_awvalid);
      check_low("m_axi_wvalid", m_axi_wvalid);
      check_low("m_axi_rready", m_axi_rready);
      check_low("m_axi_bready", m_axi_bready);
      check_low("pready", pready);
      check_low("irq", irq);
      check_low("s_imu_tready", s_imu_tready);
      check_low("m_kf_tvalid", m_kf_tvalid);
    end
    if (cycle > RESET_CYCLES) begin
      check_known("m_axi_arvalid", m_axi_arvalid);
      check_known("m_axi_awvalid", m_axi_awvalid);
      check_known("m_axi_wvalid", m_axi_wvalid);
      check_known("m_axi_rready", m_axi_rready);
      check_known("m_axi_bready", m_axi_bready);
      check_known("pready", pready);
      check_known("pslverr", pslverr);
      check_known("irq", irq);
      check_known("s_imu_tready", s_imu_tready);
      check_known("m_kf_tvalid", m_kf_tvalid);
      check_idle("m_axi_arvalid", m_axi_arvalid);
      check_idle("m_axi_awvalid", m_axi_awvalid);
      check_idle("m_axi_wvalid", m_axi_wvalid);
      check_idle("irq", irq);
      check_idle("m_kf_tvalid", m_kf_tvalid);
    end
    // The disabled filter takes and drops every IMU beat once the synchronized reset has ended
    if (cycle > RESET_CYCLES + SETTLE_CYCLES && s_imu_tready !== 1'b1) begin
      wrong++;
      if (wrong <= 20) $display("[%0t] cycle %0d: s_imu_tready is %b with the filter disabled", $time, cycle,
                                s_imu_tready);
    end
  end

  // Read ID so that pready and pslverr also answer an access
  task automatic read_id();
    @(posedge clk);
    psel  <= 1'b1;
    paddr <= 12'h000;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) begin
      if (cycle > RESET_CYCLES + CHECK_CYCLES) return;
      @(posedge clk);
    end
    if (prdata !== ID_VALUE || pslverr !== 1'b0) begin
      wrong++;
      $display("[%0t] cycle %0d: ID read 0x%08h with pslverr %b, expected 0x%08h without error", $time, cycle,
               prdata, pslverr, ID_VALUE);
    end
    reads++;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    $display("[%0t] reset held for %0d cycles", $time, RESET_CYCLES);
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    rst_n <= 1'b1;
    $display("[%0t] reset released, checking outputs for %0d cycles", $time, CHECK_CYCLES);
    fork
      while (cycle <= RESET_CYCLES + CHECK_CYCLES) begin
        @(posedge clk);
        cycle++;
      end
      begin
        repeat (8) @(posedge clk);
        while (cycle + READ_EVERY < RESET_CYCLES + CHECK_CYCLES) begin
          read_id();
          repeat (READ_EVERY) @(posedge clk);
        end
      end
    join
    $display("[%0t] %0d ID reads, %0d unknown outputs, %0d wrong values", $time, reads, unknown, wrong);
    if (unknown == 0 && wrong == 0 && reads > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
