// Fusion engine checker

module hem_fusion_engine_chk #(
    parameter int MUL_LAT  = 4,
    parameter int ADD_LAT  = 4,
    parameter int CONV_LAT = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                fus_prog_start,
    input logic                fus_acc_start,
    input logic                fus_idle,
    input logic                fus_free,
    input logic                fus_mul_valid,
    input logic [ MUL_LAT-1:0] fus_mul_pending,
    input logic                fus_add_valid,
    input logic [ ADD_LAT-1:0] fus_add_pending,
    input logic                fus_cin_valid,
    input logic [CONV_LAT-1:0] fus_cin_pending,
    input logic                fus_cout_valid,
    input logic [CONV_LAT-1:0] fus_cout_pending,
    input logic                fus_recip_valid,
    input logic                fus_recip_pending
);

  // Programs and sums start only on a free engine, and never together
  a_prog_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) fus_prog_start |-> $past(
      fus_free
  ) && !fus_acc_start)
  else $error("hem_fusion_engine_chk: program started on a busy engine in %m");

  a_acc_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) fus_acc_start |-> $past(fus_free))
  else $error("hem_fusion_engine_chk: sum started on a busy engine in %m");

  // Units answer exactly when the destination pipelines expect
  a_mul_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fus_mul_valid == fus_mul_pending[MUL_LAT-1])
  else $error("hem_fusion_engine_chk: multiplier latency differs from its tag pipeline in %m");

  a_add_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fus_add_valid == fus_add_pending[ADD_LAT-1])
  else $error("hem_fusion_engine_chk: adder latency differs from its tag pipeline in %m");

  a_cin_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fus_cin_valid == fus_cin_pending[CONV_LAT-1])
  else $error("hem_fusion_engine_chk: conversion latency differs from its tag pipeline in %m");

  a_cout_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fus_cout_valid == fus_cout_pending[CONV_LAT-1])
  else $error("hem_fusion_engine_chk: conversion latency differs from its tag pipeline in %m");

  a_recip_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fus_recip_valid |-> fus_recip_pending)
  else $error("hem_fusion_engine_chk: reciprocal result without a request in %m");

  // An idle engine has nothing in flight
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
        fus_idle |-> !fus_recip_pending && fus_mul_pending == '0 && fus_add_pending == '0
        && fus_cin_pending == '0 && fus_cout_pending == '0)
  else $error("hem_fusion_engine_chk: idle with results in flight in %m");

endmodule

bind hem_fusion_engine hem_fusion_engine_chk #(
    .MUL_LAT (MUL_LAT),
    .ADD_LAT (ADD_LAT),
    .CONV_LAT(CONV_LAT)
) u_hem_fusion_engine_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fus_prog_start   (fus_prog_start),
    .fus_acc_start    (fus_acc_start),
    .fus_idle         (fus_idle),
    .fus_free         (fus_free),
    .fus_mul_valid    (fus_mul_valid),
    .fus_mul_pending  (fus_mul_pending),
    .fus_add_valid    (fus_add_valid),
    .fus_add_pending  (fus_add_pending),
    .fus_cin_valid    (fus_cin_valid),
    .fus_cin_pending  (fus_cin_pending),
    .fus_cout_valid   (fus_cout_valid),
    .fus_cout_pending (fus_cout_pending),
    .fus_recip_valid  (fus_recip_valid),
    .fus_recip_pending(fus_recip_pending)
);
