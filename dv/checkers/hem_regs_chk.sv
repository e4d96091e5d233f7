// Register file checker

module hem_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        reg_start,
    input logic [31:0] reg_status_word,
    input logic        frm_commit,
    input logic [ 5:0] reg_irq_status,
    input logic [ 5:0] reg_irq_enable,
    input logic        irq,
    input logic        frm_done,
    input logic        frm_err_busy,
    input logic        frm_err_config,
    input logic        frm_axi_err,
    input logic        kf_done,
    input logic        kf_err,
    input logic        cal_done,
    input logic        reg_kf_snap_req
);

  // Check from the second clock edge in reset. A flop that starts in a random
  // state while its reset is already low sees no reset edge in simulation and
  // takes its reset value only at the first clock edge.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  // Quiet outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held |-> !pready && !pslverr && !irq)
  else $error("hem_regs_chk: pready, pslverr or irq high in reset in %m");

  // Completion only in an access phase
  a_ready_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("hem_regs_chk: pready outside an access phase in %m");

  a_error_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("hem_regs_chk: pslverr without pready in %m");

  // Two cycles per access
  a_setup_then_ready :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> pready)
  else $error("hem_regs_chk: access phase after a setup phase not completed in %m");

  // Read data only for a read that completes
  a_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !pwrite) |-> prdata == 32'd0)
  else $error("hem_regs_chk: prdata not zero outside a read completion in %m");

  // START is a pulse
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_start |=> !reg_start)
  else $error("hem_regs_chk: reg_start longer than one cycle in %m");

  // STATUS shows a START's outcome from the access right after the CTRL write and keeps it.
  // The status word is what a read set up in the cycle returns. Its error bits change only
  // with a START, AXI_ERR also rises after an AXI error, and BUSY rises only with a START.
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_CFG_ERR = 1;
  localparam int STATUS_BUSY_ERR = 2;
  localparam int STATUS_AXI_ERR = 3;

  a_status_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
        !reg_start |-> reg_status_word[STATUS_BUSY_ERR:STATUS_CFG_ERR]
        == $past(reg_status_word[STATUS_BUSY_ERR:STATUS_CFG_ERR]))
  else $error("hem_regs_chk: STATUS.CFG_ERR or BUSY_ERR changed without a START in %m");

  a_status_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
        $rose(reg_status_word[STATUS_BUSY]) |-> reg_start)
  else $error("hem_regs_chk: STATUS.BUSY rose without a START in %m");

  a_status_axi_held :
  assert property (@(posedge clk) disable iff (!rst_n)
        !reg_start && !$past(frm_axi_err) |-> reg_status_word[STATUS_AXI_ERR]
        == $past(reg_status_word[STATUS_AXI_ERR]))
  else $error("hem_regs_chk: STATUS.AXI_ERR changed without a START or an AXI error in %m");

  // The frame controller's outcome, registered a cycle after the START, is already in STATUS
  a_status_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
        frm_err_config |-> reg_status_word[STATUS_CFG_ERR])
  else $error("hem_regs_chk: refused START not in STATUS.CFG_ERR in %m");

  a_status_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
        frm_err_busy |-> reg_status_word[STATUS_BUSY_ERR])
  else $error("hem_regs_chk: ignored START not in STATUS.BUSY_ERR in %m");

  a_status_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
        frm_commit |-> reg_status_word[STATUS_AXI_ERR:STATUS_BUSY] == 4'b0001)
  else $error("hem_regs_chk: accepted START not in STATUS in %m");

  // Hardware sets always land
  a_irq_set :
  assert property (@(posedge clk) disable iff (!rst_n) frm_done |=> reg_irq_status[0])
  else $error("hem_regs_chk: FRAME_DONE not set in %m");

  a_irq_start_err :
  assert property (@(posedge clk) disable iff (!rst_n)
        frm_err_busy || frm_err_config |=> reg_irq_status[1])
  else $error("hem_regs_chk: START_ERR not set in %m");

  a_irq_axi_err :
  assert property (@(posedge clk) disable iff (!rst_n) frm_axi_err |=> reg_irq_status[2])
  else $error("hem_regs_chk: AXI_ERR not set in %m");

  a_irq_filter_done :
  assert property (@(posedge clk) disable iff (!rst_n) kf_done |=> reg_irq_status[3])
  else $error("hem_regs_chk: FILTER_DONE not set in %m");

  a_irq_filter_err :
  assert property (@(posedge clk) disable iff (!rst_n) kf_err |=> reg_irq_status[4])
  else $error("hem_regs_chk: FILTER_ERR not set in %m");

  a_irq_cal_done :
  assert property (@(posedge clk) disable iff (!rst_n) cal_done |=> reg_irq_status[5])
  else $error("hem_regs_chk: CAL_DONE not set in %m");

  // The snapshot request is a pulse in the setup phase of a read
  a_snap_req :
  assert property (@(posedge clk) disable iff (!rst_n)
        reg_kf_snap_req |-> psel && !pwrite && !pready ##1 pready && !reg_kf_snap_req)
  else $error("hem_regs_chk: snapshot request outside the setup phase of a read in %m");

  // Interrupt line follows the enabled status
  a_irq_line :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq == |($past(
      reg_irq_status
  ) & $past(
      reg_irq_enable
  )))
  else $error("hem_regs_chk: irq disagrees with the enabled status in %m");

endmodule

bind hem_regs hem_regs_chk u_hem_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .reg_start      (reg_start),
    .reg_status_word(reg_status_word),
    .frm_commit     (frm_commit),
    .reg_irq_status (reg_irq_status),
    .reg_irq_enable (reg_irq_enable),
    .irq            (irq),
    .frm_done       (frm_done),
    .frm_err_busy   (frm_err_busy),
    .frm_err_config (frm_err_config),
    .frm_axi_err    (frm_axi_err),
    .kf_done        (kf_done),
    .kf_err         (kf_err),
    .cal_done       (cal_done),
    .reg_kf_snap_req(reg_kf_snap_req)
);
