// LDL engine against its M038 copy

module m038_miter (
    input wire clk,
    input wire rst_n,
    input wire in_start,
    input wire [2:0] in_n,
    input wire [4:0] in_held,
    input wire in_inverse,
    input wire ldl_rel_off,
    input wire [40:0] ldl_floor,
    input wire [614:0] in_matrix,
    input wire [204:0] in_rhs,
    input wire [204:0] in_fallback,
    input wire mul_valid,
    input wire [40:0] mul_value,
    input wire [40:0] mul_other,
    input wire add_valid,
    input wire [40:0] add_value,
    input wire [40:0] add_other
);

  `include "hem_params.vh"
  `include "hem_ldl_program.vh"

  wire [40:0] gold_reg30;
  wire [40:0] gate_reg30;
  wire [40:0] gold_operand_a;
  wire [40:0] gold_operand_b;
  wire [40:0] gate_operand_a;
  wire [40:0] gate_operand_b;
  wire ldl_busy;
  wire [8:0] ldl_fetch_pc;
  wire [47:0] ldl_inst;
  wire ldl_inst_valid;
  wire [4:0] ldl_active;
  wire [57:0] ldl_pending;
  wire ldl_mul_issue;
  wire ldl_sub_issue;

  // Feed both copies the same unit results, which differ only while not valid
  m038_equiv u_equiv (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_start      (in_start),
      .in_n          (in_n),
      .in_held       (in_held),
      .in_inverse    (in_inverse),
      .ldl_rel_off   (ldl_rel_off),
      .ldl_floor     (ldl_floor),
      .in_matrix     (in_matrix),
      .in_rhs        (in_rhs),
      .in_fallback   (in_fallback),
      .ldl_mul_valid (mul_valid),
      .ldl_mul_value (mul_value),
      .gate_mul_value(mul_valid ? mul_value : mul_other),
      .ldl_add_valid (add_valid),
      .ldl_add_value (add_value),
      .gate_add_value(add_valid ? add_value : add_other),
      .probe_reg30_gold    (gold_reg30),
      .probe_reg30_gate    (gate_reg30),
      .probe_operand_a_gold(gold_operand_a),
      .probe_operand_b_gold(gold_operand_b),
      .probe_operand_a_gate(gate_operand_a),
      .probe_operand_b_gate(gate_operand_b),
      .ldl_busy      (ldl_busy),
      .ldl_fetch_pc  (ldl_fetch_pc),
      .ldl_inst      (ldl_inst),
      .ldl_inst_valid(ldl_inst_valid),
      .ldl_active    (ldl_active),
      .ldl_pending   (ldl_pending),
      .ldl_mul_issue (ldl_mul_issue),
      .ldl_sub_issue (ldl_sub_issue)
  );

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Check that an issued operation has the same operands in both copies
  always @(*) begin
    if (started && (ldl_mul_issue || ldl_sub_issue)) begin
      assert ((gold_operand_a == gate_operand_a) && (gold_operand_b == gate_operand_b));
    end
  end

  // Check that the held instruction is the program's
  always @(*) begin
    if (started && ldl_inst_valid) assert (ldl_inst == hem_ldl_fetch(ldl_fetch_pc - 1'b1));
    if (started && ldl_busy && !ldl_inst_valid) assert ((ldl_fetch_pc == 9'd0) || (ldl_fetch_pc > 9'd5));
  end

  // Check that L[1][0] differs only before its product is written in a run with states 0 and 1
  always @(*) begin
    if (started && (gold_reg30 != gate_reg30)) begin
      assert (!ldl_busy || (ldl_fetch_pc <= 9'd5) || ldl_pending[30] || !(ldl_active[0] && ldl_active[1]));
    end
  end

endmodule
