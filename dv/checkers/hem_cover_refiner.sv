// Refiner cover points

module hem_cover_refiner (
    input logic       clk,
    input logic       rst_n,
    input logic       ref_done,
    input logic       ref_refined,
    input logic       ref_usable,
    input logic [7:0] ref_flags,
    input logic [2:0] ref_fixed
);

  localparam int LOW_CONSENSUS = 2;

  // Outcome of one sensor
  c_ref_skipped : cover property (@(posedge clk) disable iff (!rst_n) ref_done && !ref_refined);
  c_ref_usable : cover property (@(posedge clk) disable iff (!rst_n) ref_done && ref_usable);
  c_ref_low_consensus : cover property (@(posedge clk) disable iff (!rst_n)
      ref_done && ref_refined && ref_flags[LOW_CONSENSUS]);
  c_ref_state_held : cover property (@(posedge clk) disable iff (!rst_n)
      ref_done && ref_refined && ref_fixed != 3'd0);

endmodule

// Refiner solve cover points

module hem_cover_refiner_solve (
    input logic       clk,
    input logic       rst_n,
    input logic       out_done,
    input logic [2:0] out_held
);

  // A pivot fails in any pass
  c_pass_pivot_failed : cover property (@(posedge clk) disable iff (!rst_n) out_done && out_held != 3'd0);

endmodule

bind hem_refiner hem_cover_refiner u_hem_cover_refiner (
    .clk        (clk),
    .rst_n      (rst_n),
    .ref_done   (ref_done),
    .ref_refined(ref_refined),
    .ref_usable (ref_usable),
    .ref_flags  (ref_flags),
    .ref_fixed  (ref_fixed)
);

bind hem_refiner_solve hem_cover_refiner_solve u_hem_cover_refiner_solve (
    .clk     (clk),
    .rst_n   (rst_n),
    .out_done(out_done),
    .out_held(out_held)
);
