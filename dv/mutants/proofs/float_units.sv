// Float units as the mutant proofs model them

module float_units (
    clk,
    rst_n,
    in_valid,
    in_a,
    in_b,
    in_value,
    in_exp
);

  `include "hem_params.vh"

  localparam integer FLT_W = HEM_FLT_W;
  localparam integer MAG_W = HEM_FLT_MAG_W;
  localparam integer EXP_W = HEM_FLT_EXP_W;

  input wire clk;
  input wire rst_n;
  input wire [3:0] in_valid;
  input wire [FLT_W-1:0] in_a;
  input wire [FLT_W-1:0] in_b;
  input wire [HEM_ACC_W-1:0] in_value;
  input wire [EXP_W-1:0] in_exp;

  wire mul_valid;
  wire [FLT_W-1:0] mul_value;
  wire add_valid;
  wire [FLT_W-1:0] add_value;
  wire cvi_valid;
  wire [FLT_W-1:0] cvi_value;
  wire cvo_valid;
  wire [HEM_COV_WORD_W-1:0] cvo_value;

  hem_fmul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[0]),
      .in_a     (in_a),
      .in_b     (in_b),
      .out_valid(mul_valid),
      .out_value(mul_value)
  );

  hem_fadd u_add (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid[1]),
      .in_a       (in_a),
      .in_b       (in_b),
      .in_subtract(in_exp[0]),
      .out_valid  (add_valid),
      .out_value  (add_value)
  );

  hem_fconv_in #(
      .IN_W(HEM_ACC_W)
  ) u_cvi (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[2]),
      .in_value (in_value),
      .in_exp   (in_exp),
      .out_valid(cvi_valid),
      .out_value(cvi_value)
  );

  hem_fconv_out #(
      .OUT_W(HEM_COV_WORD_W)
  ) u_cvo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[3]),
      .in_value (in_a),
      .in_exp   (in_exp),
      .out_valid(cvo_valid),
      .out_value(cvo_value)
  );

  // Track each job from its issue
  reg [HEM_FMUL_LAT-1:0] mul_pipe;
  reg [HEM_FADD_LAT-1:0] add_pipe;
  reg [HEM_FCONV_LAT-1:0] cvi_pipe;
  reg [HEM_FCONV_LAT-1:0] cvo_pipe;
  reg [HEM_FMUL_LAT-1:0] mul_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_pipe <= {HEM_FMUL_LAT{1'b0}};
      add_pipe <= {HEM_FADD_LAT{1'b0}};
      cvi_pipe <= {HEM_FCONV_LAT{1'b0}};
      cvo_pipe <= {HEM_FCONV_LAT{1'b0}};
    end else begin
      mul_pipe <= {mul_pipe[HEM_FMUL_LAT-2:0], in_valid[0]};
      add_pipe <= {add_pipe[HEM_FADD_LAT-2:0], in_valid[1]};
      cvi_pipe <= {cvi_pipe[HEM_FCONV_LAT-2:0], in_valid[2]};
      cvo_pipe <= {cvo_pipe[HEM_FCONV_LAT-2:0], in_valid[3]};
    end
  end

  always @(posedge clk) begin
    mul_zero <= {mul_zero[HEM_FMUL_LAT-2:0], ~|in_a[MAG_W-1:0] | ~|in_b[MAG_W-1:0]};
  end

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Check the latencies and the zero product
  always @(*) begin
    if (started) begin
      assert (mul_valid == mul_pipe[HEM_FMUL_LAT-1]);
      assert (add_valid == add_pipe[HEM_FADD_LAT-1]);
      assert (cvi_valid == cvi_pipe[HEM_FCONV_LAT-1]);
      assert (cvo_valid == cvo_pipe[HEM_FCONV_LAT-1]);
    end
    if (started && mul_pipe[HEM_FMUL_LAT-1] && mul_zero[HEM_FMUL_LAT-1]) assert (mul_value == HEM_FLT_ZERO);
  end

endmodule
