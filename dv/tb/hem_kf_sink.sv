// Filter output stream sink
module hem_kf_sink (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [127:0] tdata,
    input  logic         tvalid,
    output logic         tready
);

  // Received beats with their cycles
  logic [127:0] beats[$];
  longint unsigned beat_cycle[$];
  int unsigned stall;
  longint unsigned hold_until;
  longint unsigned cycle;
  int unsigned protocol_errors;

  logic [127:0] offered;
  bit waiting;
  bit trace;

  initial trace = $test$plusargs("trace_kf");

  initial begin
    stall = 0;
    hold_until = 0;
    cycle = 0;
    protocol_errors = 0;
    waiting = 1'b0;
    offered = '0;
    tready = 1'b1;
  end

  function automatic void set_stall(int unsigned percent);
    stall = percent;
  endfunction

  // Keep tready low for the given number of cycles from now
  function automatic void hold(longint unsigned cycles);
    hold_until = cycle + cycles;
  endfunction

  function automatic void clear();
    beats.delete();
    beat_cycle.delete();
  endfunction

  function automatic void protocol_error(string text);
    protocol_errors++;
    $display("[%0t] MISMATCH kf stream: %s", $time, text);
  endfunction

  // Take beats and vary tready
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (waiting && !(tvalid === 1'b1))
        protocol_error("m_kf_tvalid dropped before its handshake");
      else if (waiting && tdata !== offered)
        protocol_error($sformatf(
                       "m_kf_tdata changed before its handshake (0x%032h to 0x%032h)", offered, tdata));
      if (tvalid === 1'b1 && tready) begin
        beats.push_back(tdata);
        beat_cycle.push_back(cycle);
        if (trace) $display("[%0t] TRACE kf beat %0d: time %0d UPDATES %0d", $time, beats.size() - 1, tdata[31:0],
                            tdata[127:122]);
      end
      waiting = tvalid === 1'b1 && !tready;
      offered = tdata;
    end else waiting = 1'b0;
    tready <= cycle + 1 >= hold_until && !($urandom_range(99) < stall);
  end

  // The block must keep tvalid low in reset
  always @(negedge clk) begin
    if (!rst_n && tvalid !== 1'b0) protocol_error($sformatf("m_kf_tvalid %b in reset", tvalid));
    if (rst_n && $isunknown(tvalid)) protocol_error("m_kf_tvalid is unknown");
  end

endmodule
