// LDL engine checker

module hem_ldl_chk #(
    parameter int N = 5,
    parameter int TRI = 15,
    parameter int FLT_W = 41,
    parameter int N_W = 3,
    parameter int REG_COUNT = 58,
    parameter int ADDR_W = 7,
    parameter int PC_W = 9,
    parameter int PROG_LEN = 463
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_start,
    input logic [      N_W-1:0] in_n,
    input logic [        N-1:0] in_held,
    input logic                 in_inverse,
    input logic [TRI*FLT_W-1:0] in_matrix,
    input logic [  N*FLT_W-1:0] in_rhs,
    input logic [  N*FLT_W-1:0] in_fallback,
    input logic [    FLT_W-1:0] ldl_floor,
    input logic                 out_ready,
    input logic                 out_done,
    input logic [        N-1:0] out_failed,
    input logic [        N-1:0] ldl_present,
    input logic [        N-1:0] ldl_active,
    input logic [REG_COUNT-1:0] ldl_pending,
    input logic                 ldl_mul_valid,
    input logic [   ADDR_W-1:0] ldl_mul_dst,
    input logic                 ldl_add_valid,
    input logic [   ADDR_W-1:0] ldl_add_dst,
    input logic                 ldl_rcp_valid,
    input logic [   ADDR_W-1:0] ldl_rcp_tag,
    input logic                 ldl_rcp_start,
    input logic                 ldl_rcp_ready,
    input logic [     PC_W-1:0] ldl_fetch_pc
);

  // Longest run, with room over the worst case of the program
  localparam int RUN_LIMIT = 2 * PROG_LEN + 40 * N + 200;

  int run_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_cycles <= 0;
    else if (out_ready) run_cycles <= 0;
    else run_cycles <= run_cycles + 1;
  end

  // Start and done handshake
  a_start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> out_ready)
  else $error("hem_ldl_chk: start while busy in %m");

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |=> !out_ready)
  else $error("hem_ldl_chk: start did not begin a run in %m");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) out_done |=> !out_done)
  else $error("hem_ldl_chk: done held for more than a cycle in %m");

  a_done_ends_run :
  assert property (@(posedge clk) disable iff (!rst_n) out_done |-> out_ready && !$past(out_ready))
  else $error("hem_ldl_chk: done without the end of a run in %m");

  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) run_cycles <= RUN_LIMIT)
  else $error("hem_ldl_chk: run longer than %0d cycles in %m", RUN_LIMIT);

  // The user holds every input during a run
  a_inputs_held :
  assert property (@(posedge clk) disable iff (!rst_n) !out_ready |-> $stable(
      in_n
  ) && $stable(
      in_held
  ) && $stable(
      in_inverse
  ) && $stable(
      in_matrix
  ) && $stable(
      in_rhs
  ) && $stable(
      in_fallback
  ))
  else $error("hem_ldl_chk: an input changed during a run in %m");

  // Failed states are present states that were active
  a_failed_present :
  assert property (@(posedge clk) disable iff (!rst_n) (out_failed & ~ldl_present) == '0)
  else $error("hem_ldl_chk: failed state at or above n in %m");

  a_failed_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) (out_failed & ldl_active) == '0)
  else $error("hem_ldl_chk: failed state still active in %m");

  // Every result lands in a register that waits for it
  a_mul_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
        ldl_mul_valid |-> ldl_mul_dst < REG_COUNT && ldl_pending[ldl_mul_dst])
  else $error("hem_ldl_chk: product for a register not in flight in %m");

  a_add_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
        ldl_add_valid |-> ldl_add_dst < REG_COUNT && ldl_pending[ldl_add_dst])
  else $error("hem_ldl_chk: difference for a register not in flight in %m");

  a_rcp_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
        ldl_rcp_valid |-> ldl_rcp_tag < REG_COUNT && ldl_pending[ldl_rcp_tag])
  else $error("hem_ldl_chk: reciprocal for a register not in flight in %m");

  a_rcp_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) ldl_rcp_start |-> ldl_rcp_ready)
  else $error("hem_ldl_chk: reciprocal started while busy in %m");

  a_results_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
        !(ldl_mul_valid && ldl_add_valid && ldl_mul_dst == ldl_add_dst) &&
            !(ldl_mul_valid && ldl_rcp_valid && ldl_mul_dst == ldl_rcp_tag) &&
            !(ldl_add_valid && ldl_rcp_valid && ldl_add_dst == ldl_rcp_tag))
  else $error("hem_ldl_chk: two results for one register in %m");

  // Nothing in flight between runs
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready && !out_done |-> ldl_pending == '0)
  else $error("hem_ldl_chk: register in flight while idle in %m");

  a_pc_range :
  assert property (@(posedge clk) disable iff (!rst_n) ldl_fetch_pc <= PROG_LEN)
  else $error("hem_ldl_chk: fetch past the program in %m");

  c_pivot_failed :
  cover property (@(posedge clk) disable iff (!rst_n) out_done && out_failed != '0);
  c_inverse :
  cover property (@(posedge clk) disable iff (!rst_n) in_start && in_inverse && in_n == N);

  // Take only a non-negative floor
  a_floor_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) in_start && out_ready |-> !ldl_floor[FLT_W-1])
  else $error("hem_ldl_chk: negative pivot floor at start in %m");

endmodule

bind hem_ldl hem_ldl_chk #(
    .N        (HEM_LDL_MAX_N),
    .TRI      (HEM_LDL_TRI),
    .FLT_W    (HEM_FLT_W),
    .N_W      (HEM_LDL_N_W),
    .REG_COUNT(LDL_REG_COUNT),
    .ADDR_W   (LDL_ADDR_W),
    .PC_W     (LDL_PC_W),
    .PROG_LEN (LDL_PROG_LEN)
) u_hem_ldl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_start     (in_start),
    .in_n         (in_n),
    .in_held      (in_held),
    .in_inverse   (in_inverse),
    .in_matrix    (in_matrix),
    .in_rhs       (in_rhs),
    .in_fallback  (in_fallback),
    .ldl_floor    (ldl_floor),
    .out_ready    (out_ready),
    .out_done     (out_done),
    .out_failed   (out_failed),
    .ldl_present  (ldl_present),
    .ldl_active   (ldl_active),
    .ldl_pending  (ldl_pending),
    .ldl_mul_valid(ldl_mul_valid),
    .ldl_mul_dst  (ldl_mul_tag[HEM_FMUL_LAT-1]),
    .ldl_add_valid(ldl_add_valid),
    .ldl_add_dst  (ldl_add_tag[HEM_FADD_LAT-1]),
    .ldl_rcp_valid(ldl_rcp_valid),
    .ldl_rcp_tag  (ldl_rcp_tag),
    .ldl_rcp_start(ldl_rcp_start),
    .ldl_rcp_ready(ldl_rcp_ready),
    .ldl_fetch_pc (ldl_fetch_pc)
);
