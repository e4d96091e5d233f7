// Ground pass sums against their M081 copy

module m081_miter (
    input wire clk,
    input wire rst_n,
    input wire in_clear,
    input wire in_valid,
    input wire in_last,
    input wire [3:0] in_cand,
    input wire [31:0] in_q,
    input wire [263:0] in_first,
    input wire [839:0] in_second
);

  wire out_done;
  wire [12:0] out_count_gold;
  wire [12:0] out_count_gate;
  wire [479:0] out_sums_gold;
  wire [479:0] out_sums_gate;
  wire [1:0] sum_valid_gold;
  wire [1:0] sum_valid_gate;

  m081_equiv u_equiv (
      .clk(clk),
      .rst_n(rst_n),
      .in_clear(in_clear),
      .in_valid(in_valid),
      .in_last(in_last),
      .in_cand(in_cand),
      .in_q(in_q),
      .in_first(in_first),
      .in_second(in_second),
      .out_done(out_done),
      .out_count_gold(out_count_gold),
      .out_count_gate(out_count_gate),
      .out_sums_gold(out_sums_gold),
      .out_sums_gate(out_sums_gate),
      .sum_valid_gold(sum_valid_gold),
      .sum_valid_gate(sum_valid_gate)
  );

  // Count the cycles since reset, up to three
  reg started = 1'b0;
  reg [1:0] age = 2'd0;
  reg cleared = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      age     <= 2'd0;
      cleared <= 1'b0;
    end else begin
      if (age != 2'd3) age <= age + 2'd1;
      if (in_clear) cleared <= 1'b1;
    end
  end

  // Hold reset in the first cycle, and start no pass in the first cycle after it
  always @(*) begin
    if (!started) assume (!rst_n);
    if (rst_n && age == 2'd0) assume (!in_clear);
  end

  // Compare the stage marks once the reset value has left, and the sums once a pass has cleared them
  always @(*) begin
    if (started && rst_n && age >= 2'd2) assert (sum_valid_gold == sum_valid_gate);
    if (started && cleared) assert (out_count_gold == out_count_gate);
    if (started && cleared) assert (out_sums_gold == out_sums_gate);
  end

endmodule
