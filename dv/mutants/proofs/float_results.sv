// Float results that depend only on the operands of their own job

module float_results (
    clk,
    rst_n,
    in_a,
    in_b,
    in_twin_a,
    in_twin_b,
    in_subtract
);

  `include "hem_params.vh"

  localparam integer FLT_W = HEM_FLT_W;

  input wire clk;
  input wire rst_n;
  input wire [FLT_W-1:0] in_a;
  input wire [FLT_W-1:0] in_b;
  input wire [FLT_W-1:0] in_twin_a;
  input wire [FLT_W-1:0] in_twin_b;
  input wire in_subtract;

  wire [FLT_W-1:0] mul_value;
  wire [FLT_W-1:0] mul_twin_value;
  wire [FLT_W-1:0] add_value;
  wire [FLT_W-1:0] add_twin_value;

  // Two copies of each unit, from any state
  hem_fmul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .in_a     (in_a),
      .in_b     (in_b),
      .out_valid(),
      .out_value(mul_value)
  );

  hem_fmul u_mul_twin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .in_a     (in_twin_a),
      .in_b     (in_twin_b),
      .out_valid(),
      .out_value(mul_twin_value)
  );

  hem_fadd u_add (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (1'b0),
      .in_a       (in_a),
      .in_b       (in_b),
      .in_subtract(in_subtract),
      .out_valid  (),
      .out_value  (add_value)
  );

  hem_fadd u_add_twin (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (1'b0),
      .in_a       (in_twin_a),
      .in_b       (in_twin_b),
      .in_subtract(in_subtract),
      .out_valid  (),
      .out_value  (add_twin_value)
  );

  reg [3:0] age = 4'd0;

  always @(posedge clk) begin
    if (age != 4'd15) age <= age + 4'd1;
  end

  // Give both copies the same operands in cycle 1 only, and compare the results of that job
  always @(*) begin
    if (age == 4'd1) assume ((in_twin_a == in_a) && (in_twin_b == in_b));
    if (age == 4'd1 + HEM_FMUL_LAT) assert (mul_value == mul_twin_value);
    if (age == 4'd1 + HEM_FADD_LAT) assert (add_value == add_twin_value);
  end

endmodule
