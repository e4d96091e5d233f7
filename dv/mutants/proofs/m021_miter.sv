// Cramer stage against its M021 copy

module m021_miter (
    input wire clk,
    input wire rst_n,
    input wire slv_clear,
    input wire slv_3d,
    input wire [15:0] reg_cond_thr,
    input wire slv_row_valid,
    input wire [1:0] slv_row_op,
    input wire [2:0] slv_row_meta,
    input wire [53:0] slv_row_u,
    input wire [23:0] slv_row_b
);

  wire [1:0] slv_num_phase_gold;
  wire [1:0] slv_num_phase_gate;
  wire slv_num_valid;

  m021_equiv u_equiv (
      .clk(clk),
      .rst_n(rst_n),
      .slv_clear(slv_clear),
      .slv_3d(slv_3d),
      .reg_cond_thr(reg_cond_thr),
      .slv_row_valid(slv_row_valid),
      .slv_row_op(slv_row_op),
      .slv_row_meta(slv_row_meta),
      .slv_row_u(slv_row_u),
      .slv_row_b(slv_row_b),
      .slv_num_valid(slv_num_valid),
      .slv_num_phase_gold(slv_num_phase_gold),
      .slv_num_phase_gate(slv_num_phase_gate)
  );

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Compare the remaining outputs while they are valid
  always @(*) begin
    if (rst_n && slv_num_valid) assert (slv_num_phase_gold == slv_num_phase_gate);
  end

endmodule
