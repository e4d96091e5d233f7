// APB4 master model
module hem_apb_master #(
    parameter int      TIMEOUT = 64,
    parameter realtime SKEW    = 0.2ns
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  // Outcome of the last transfer
  logic        [31:0] last_rdata;
  logic               last_slverr;
  bit                 last_timeout;
  int unsigned        passes;
  int unsigned        failures;

  // Cycle number, stable between rising edges, and the access cycle of the last transfer
  longint unsigned    cycle_count;
  longint unsigned    last_access_cycle;
  longint unsigned    last_setup_cycle;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    last_rdata = '0;
    last_slverr = 1'b0;
    last_timeout = 1'b0;
    passes = 0;
    failures = 0;
    cycle_count = 0;
    last_access_cycle = 0;
    last_setup_cycle = 0;
  end

  // Run one transfer, driven a little after the rising edges
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb);
    int waited;
    #(SKEW);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'h0;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom_range(7));
    last_setup_cycle = cycle_count;
    @(posedge clk);
    #(SKEW);
    penable = 1'b1;
    waited = 0;
    last_timeout = 1'b0;

    // Sample the slave at the falling edge, away from the edge that moves it
    forever begin
      @(negedge clk);
      if (pready === 1'b1) begin
        last_rdata  = prdata;
        last_slverr = pslverr;
        last_access_cycle = cycle_count;
        @(posedge clk);
        break;
      end
      @(posedge clk);
      waited++;
      if (waited >= TIMEOUT) begin
        last_timeout = 1'b1;
        last_rdata   = 'x;
        last_slverr  = 1'bx;
        break;
      end
    end
    #(SKEW);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = 4'h0;
  endtask

  // Count one check and report it when it fails
  function automatic void score(bit ok, string text);
    if (ok) passes++;
    else begin
      failures++;
      $display("[%0t] MISMATCH apb: %s", $time, text);
    end
  endfunction

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input bit expect_slverr = 1'b0);
    transfer(1'b1, addr, data, strb);
    if (last_timeout)
      score(1'b0, $sformatf("write 0x%03h got no pready in %0d cycles", addr, TIMEOUT));
    else
      score(last_slverr === expect_slverr, $sformatf(
            "write 0x%03h pslverr expected %0b got %b", addr, expect_slverr, last_slverr));
  endtask

  // Write with the access phase in a chosen cycle, which must lie at least two cycles ahead
  task automatic write_in_cycle(input longint unsigned access_cycle, input logic [11:0] addr,
                                input logic [31:0] data, input logic [3:0] strb = 4'hF);
    forever begin
      @(posedge clk);
      #(SKEW / 2);
      if (cycle_count + 1 >= access_cycle) break;
    end
    write(addr, data, strb);
  endtask

  // Hold psel low for a number of whole cycles before the next transfer
  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    transfer(1'b0, addr, 32'h0, 4'h0);
    data = last_rdata;
  endtask

  // Read and compare under a mask, naming the register
  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string name = "",
                            input bit expect_slverr = 1'b0);
    logic [31:0] data;
    read(addr, data);
    if (last_timeout) begin
      score(1'b0, $sformatf("read %s (0x%03h) got no pready in %0d cycles", name, addr, TIMEOUT));
      return;
    end
    if (last_slverr !== expect_slverr) begin
      score(1'b0, $sformatf(
            "read %s (0x%03h) pslverr expected %0b got %b", name, addr, expect_slverr, last_slverr
            ));
      return;
    end
    score(
        (data & mask) === (expected & mask), $sformatf(
        "read %s (0x%03h) expected 0x%08h got 0x%08h mask 0x%08h", name, addr, expected, data, mask
        ));
  endtask

endmodule
