// Scorer checker

module hem_scorer_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         hyp_batch_valid,
    input logic [239:0] hyp_batch_vel,
    input logic [3:0]   hyp_batch_mask,
    input logic [12:0]  hyp_batch_count,
    input logic [2:0]   hyp_batch_sensor,
    input logic         scr_batch_ready,
    input logic         scr_scan_valid,
    input logic [7:0]   scr_scan_row,
    input logic         sto_fscan_ready,
    input logic         sto_fscan_valid,
    input logic         scr_res_valid,
    input logic [191:0] scr_res_cost,
    input logic [51:0]  scr_res_inliers
);

    logic [15:0] chk_batches_taken;
    logic [15:0] chk_results;
    logic        chk_request_d1;
    logic        chk_request_d2;

    // Count batches and results
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_batches_taken <= '0;
            chk_results <= '0;
            chk_request_d1 <= 1'b0;
            chk_request_d2 <= 1'b0;
        end else begin
            if (hyp_batch_valid && scr_batch_ready) chk_batches_taken <= chk_batches_taken + 1'b1;
            if (scr_res_valid) chk_results <= chk_results + 1'b1;
            chk_request_d1 <= scr_scan_valid && sto_fscan_ready;
            chk_request_d2 <= chk_request_d1;
        end
    end

    // A batch stays offered and unchanged until it is taken
    a_batch_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_batch_valid && !scr_batch_ready) |=>
            (hyp_batch_valid && $stable(hyp_batch_vel) && $stable(hyp_batch_mask)
             && $stable(hyp_batch_count) && $stable(hyp_batch_sensor)))
        else $error("hem_scorer_chk: batch changed while stalled");

    // A row request stays up until the store takes it
    a_scan_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (scr_scan_valid && !sto_fscan_ready) |=> (scr_scan_valid && $stable(scr_scan_row)))
        else $error("hem_scorer_chk: row request withdrawn");

    // Every result belongs to an earlier batch, one result per batch
    a_result_order: assert property (@(posedge clk) disable iff (!rst_n)
        scr_res_valid |-> (chk_results < chk_batches_taken))
        else $error("hem_scorer_chk: result without an outstanding batch");

    // Rows return two cycles after their request
    a_row_return: assert property (@(posedge clk) disable iff (!rst_n)
        sto_fscan_valid == chk_request_d2)
        else $error("hem_scorer_chk: row returned out of step with its request");

    // Nothing unknown on the outputs
    a_known: assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown({scr_batch_ready, scr_scan_valid, scr_res_valid}))
        else $error("hem_scorer_chk: unknown control output");

    a_result_known: assert property (@(posedge clk) disable iff (!rst_n)
        scr_res_valid |-> !$isunknown({scr_res_cost, scr_res_inliers}))
        else $error("hem_scorer_chk: unknown result");

endmodule

bind hem_scorer hem_scorer_chk u_hem_scorer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .hyp_batch_valid(hyp_batch_valid),
    .hyp_batch_vel  (hyp_batch_vel),
    .hyp_batch_mask (hyp_batch_mask),
    .hyp_batch_count(hyp_batch_count),
    .hyp_batch_sensor(hyp_batch_sensor),
    .scr_batch_ready(scr_batch_ready),
    .scr_scan_valid (scr_scan_valid),
    .scr_scan_row   (scr_scan_row),
    .sto_fscan_ready(sto_fscan_ready),
    .sto_fscan_valid(sto_fscan_valid),
    .scr_res_valid  (scr_res_valid),
    .scr_res_cost   (scr_res_cost),
    .scr_res_inliers(scr_res_inliers)
);
