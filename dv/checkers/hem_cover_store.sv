// Detection store cover points

module hem_cover_store (
    input logic       clk,
    input logic       rst_n,
    input logic       dcu_ent_end,
    input logic [1:0] ing_meta_fail,
    input logic       scr_scan_valid,
    input logic       smp_rd_valid,
    input logic       ref_scan_valid,
    input logic       gnd_scan_valid,
    input logic [5:0] sto_half_state
);

  localparam logic [2:0] EMPTY = 3'd0;
  localparam logic [2:0] LOADING = 3'd1;
  localparam logic [2:0] READY = 3'd2;
  localparam logic [2:0] FITTING = 3'd3;
  localparam logic [2:0] LABELING = 3'd4;
  localparam logic [2:0] GROUND = 3'd5;
  localparam logic [2:0] REFINING = 3'd6;
  localparam logic [1:0] FAIL_NONE = 2'd0;
  localparam logic [1:0] FAIL_DESCRIPTOR = 2'd1;
  localparam logic [1:0] FAIL_READ = 2'd2;

  logic [2:0] state0;
  logic [2:0] state1;

  assign state0 = sto_half_state[2:0];
  assign state1 = sto_half_state[5:3];

  // Every state of each half
  c_half0_empty : cover property (@(posedge clk) disable iff (!rst_n) state0 == EMPTY);
  c_half0_loading : cover property (@(posedge clk) disable iff (!rst_n) state0 == LOADING);
  c_half0_ready : cover property (@(posedge clk) disable iff (!rst_n) state0 == READY);
  c_half0_fitting : cover property (@(posedge clk) disable iff (!rst_n) state0 == FITTING);
  c_half0_refining : cover property (@(posedge clk) disable iff (!rst_n) state0 == REFINING);
  c_half0_labeling : cover property (@(posedge clk) disable iff (!rst_n) state0 == LABELING);
  c_half1_empty : cover property (@(posedge clk) disable iff (!rst_n) state1 == EMPTY);
  c_half1_loading : cover property (@(posedge clk) disable iff (!rst_n) state1 == LOADING);
  c_half1_ready : cover property (@(posedge clk) disable iff (!rst_n) state1 == READY);
  c_half1_fitting : cover property (@(posedge clk) disable iff (!rst_n) state1 == FITTING);
  c_half1_refining : cover property (@(posedge clk) disable iff (!rst_n) state1 == REFINING);
  c_half1_labeling : cover property (@(posedge clk) disable iff (!rst_n) state1 == LABELING);

  // The refinement overlaps the next fit, and a refine scan meets a fit scan and a random read
  c_refine_during_fit : cover property (@(posedge clk) disable iff (!rst_n)
      (state0 == REFINING && state1 == FITTING) || (state1 == REFINING && state0 == FITTING));
  c_refine_scan_during_read : cover property (@(posedge clk) disable iff (!rst_n)
      ref_scan_valid && scr_scan_valid && smp_rd_valid);

  // Ground scans overlap the next fit, the next refinement and the last labeling
  c_half0_ground : cover property (@(posedge clk) disable iff (!rst_n) state0 == GROUND);
  c_half1_ground : cover property (@(posedge clk) disable iff (!rst_n) state1 == GROUND);
  c_ground_during_fit : cover property (@(posedge clk) disable iff (!rst_n)
      (state0 == GROUND && state1 == FITTING) || (state1 == GROUND && state0 == FITTING));
  c_ground_during_refine : cover property (@(posedge clk) disable iff (!rst_n)
      (state0 == GROUND && state1 == REFINING) || (state1 == GROUND && state0 == REFINING));
  c_ground_during_label : cover property (@(posedge clk) disable iff (!rst_n)
      (state0 == GROUND && state1 == LABELING) || (state1 == GROUND && state0 == LABELING));
  c_ground_scan : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_scan_valid && (state0 == GROUND || state1 == GROUND));
  c_ground_scan_unowned : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_scan_valid && state0 != GROUND && state1 != GROUND);

  // Loading overlaps fitting, either way round
  c_load_during_fit0 : cover property (@(posedge clk) disable iff (!rst_n)
      state0 == FITTING && state1 == LOADING);
  c_load_during_fit1 : cover property (@(posedge clk) disable iff (!rst_n)
      state1 == FITTING && state0 == LOADING);

  // A random read takes the port from a fit scan request
  c_read_hits_scan : cover property (@(posedge clk) disable iff (!rst_n) smp_rd_valid && scr_scan_valid);

  // Failure codes as the store latches them
  c_fail_none : cover property (@(posedge clk) disable iff (!rst_n) dcu_ent_end && ing_meta_fail == FAIL_NONE);
  c_fail_descriptor : cover property (@(posedge clk) disable iff (!rst_n)
      dcu_ent_end && ing_meta_fail == FAIL_DESCRIPTOR);
  c_fail_read : cover property (@(posedge clk) disable iff (!rst_n) dcu_ent_end && ing_meta_fail == FAIL_READ);

endmodule

bind hem_store hem_cover_store u_hem_cover_store (
    .clk           (clk),
    .rst_n         (rst_n),
    .dcu_ent_end   (dcu_ent_end),
    .ing_meta_fail (ing_meta_fail),
    .scr_scan_valid(scr_scan_valid),
    .smp_rd_valid  (smp_rd_valid),
    .ref_scan_valid(ref_scan_valid),
    .gnd_scan_valid(gnd_scan_valid),
    .sto_half_state(sto_half_state)
);
