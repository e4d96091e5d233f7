// Refiner checker

module hem_refiner_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         hyp_ref_start,
    input logic         ref_ready,
    input logic         ref_done,
    input logic [2:0]   ref_sensor,
    input logic         ref_refined,
    input logic         ref_usable,
    input logic [7:0]   ref_flags,
    input logic [59:0]  ref_vel,
    input logic [12:0]  ref_inliers,
    input logic [31:0]  ref_var,
    input logic [2:0]   ref_fixed,
    input logic [191:0] ref_cov,
    input logic [245:0] ref_info,
    input logic [122:0] ref_infovec,
    input logic         ref_scan_valid,
    input logic [7:0]   ref_scan_row,
    input logic         sto_fscan_ready,
    input logic         sto_fscan_valid
);

    logic       chk_busy;
    logic [8:0] chk_outstanding;

    // Track the refinement window from start to done
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_busy <= 1'b0;
        end else if (hyp_ref_start && ref_ready) begin
            chk_busy <= 1'b1;
        end else if (ref_done) begin
            chk_busy <= 1'b0;
        end
    end

    // Count rows requested and not yet returned
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_outstanding <= '0;
        end else begin
            chk_outstanding <= chk_outstanding + 9'(ref_scan_valid && sto_fscan_ready)
                             - 9'(chk_busy && sto_fscan_valid && chk_outstanding != '0);
        end
    end

    // A start only while idle, and never twice before its done
    a_start_ready: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_ref_start |-> (ref_ready && !chk_busy))
        else $error("hem_refiner_chk: start while the refiner is busy");

    // One done per start, at least one cycle after it
    a_done_once: assert property (@(posedge clk) disable iff (!rst_n)
        ref_done |-> chk_busy)
        else $error("hem_refiner_chk: done without a start");

    a_busy_not_ready: assert property (@(posedge clk) disable iff (!rst_n)
        (chk_busy && !ref_done) |-> !ref_ready)
        else $error("hem_refiner_chk: ready before done");

    // No scan request outside the window
    a_scan_window: assert property (@(posedge clk) disable iff (!rst_n)
        ref_scan_valid |-> (chk_busy && !ref_done))
        else $error("hem_refiner_chk: scan request outside the refinement");

    // A row request stays up until the store takes it
    a_scan_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (ref_scan_valid && !sto_fscan_ready) |=> (ref_scan_valid && $stable(ref_scan_row)))
        else $error("hem_refiner_chk: row request withdrawn");

    // Every row returned in the window is one the refiner asked for
    a_rows_own: assert property (@(posedge clk) disable iff (!rst_n)
        (chk_busy && sto_fscan_valid) |-> (chk_outstanding != '0))
        else $error("hem_refiner_chk: row returned that the refiner did not request");

    a_rows_back: assert property (@(posedge clk) disable iff (!rst_n)
        ref_done |-> (chk_outstanding == '0))
        else $error("hem_refiner_chk: done with rows outstanding");

    // Results change only with done
    a_outputs_stable: assert property (@(posedge clk) disable iff (!rst_n)
        !ref_done |-> $stable({ref_sensor, ref_refined, ref_usable, ref_flags, ref_vel, ref_inliers,
                               ref_var, ref_fixed, ref_cov, ref_info, ref_infovec}))
        else $error("hem_refiner_chk: result changed outside done");

    // Only DEGENERATE and LOW_CONSENSUS, and only for a refined sensor
    a_flags: assert property (@(posedge clk) disable iff (!rst_n)
        ref_done |-> ((ref_flags & 8'hFA) == 8'h00) && (ref_refined || (ref_flags == 8'h00))
                     && (!ref_usable || ref_refined))
        else $error("hem_refiner_chk: flag outside the refiner's set");

    // Nothing unknown on the outputs
    a_known: assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown({ref_ready, ref_done, ref_scan_valid}))
        else $error("hem_refiner_chk: unknown control output");

    a_result_known: assert property (@(posedge clk) disable iff (!rst_n)
        ref_done |-> !$isunknown({ref_sensor, ref_refined, ref_usable, ref_flags, ref_vel, ref_inliers,
                                  ref_var, ref_fixed, ref_cov, ref_info, ref_infovec}))
        else $error("hem_refiner_chk: unknown result");

endmodule

bind hem_refiner hem_refiner_chk u_hem_refiner_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .hyp_ref_start  (hyp_ref_start),
    .ref_ready      (ref_ready),
    .ref_done       (ref_done),
    .ref_sensor     (ref_sensor),
    .ref_refined    (ref_refined),
    .ref_usable     (ref_usable),
    .ref_flags      (ref_flags),
    .ref_vel        (ref_vel),
    .ref_inliers    (ref_inliers),
    .ref_var        (ref_var),
    .ref_fixed      (ref_fixed),
    .ref_cov        (ref_cov),
    .ref_info       (ref_info),
    .ref_infovec    (ref_infovec),
    .ref_scan_valid (ref_scan_valid),
    .ref_scan_row   (ref_scan_row),
    .sto_fscan_ready(sto_fscan_ready),
    .sto_fscan_valid(sto_fscan_valid)
);

// Refiner solve checker

module hem_refiner_solve_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       in_load,
    input logic       in_3d,
    input logic [4:0] sol_state
);

    `include "hem_refiner_solve_states.vh"

    // Keep the estimate and the mode while a solve runs
    a_solve_no_load: assert property (@(posedge clk) disable iff (!rst_n)
        (sol_state != SOL_IDLE) |-> !in_load)
        else $error("hem_refiner_solve_chk: estimate loaded during a solve in %m");

    a_solve_mode_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (sol_state != SOL_IDLE) |-> $stable(in_3d))
        else $error("hem_refiner_solve_chk: mode changed during a solve in %m");

endmodule

bind hem_refiner_solve hem_refiner_solve_chk u_hem_refiner_solve_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_load  (in_load),
    .in_3d    (in_3d),
    .sol_state(sol_state)
);
