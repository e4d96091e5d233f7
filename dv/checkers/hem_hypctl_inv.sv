// Hypothesis controller bounds and their invariants

module hem_hypctl_inv #(
    parameter int FINISH_WORK = 81,
    parameter int FIT_BASE    = 48,
    parameter int FIT_PER_HYP = 6
) (
    input logic       clk,
    input logic       rst_n,
    input logic [8:0] reg_budget,
    input logic       hyp_fit_start,
    input logic       hyp_fit_stop,
    input logic       slv_hyp_valid,
    input logic       slv_hyp_eos,
    input logic       hyp_hyp_ready,
    input logic       hyp_batch_valid,
    input logic [3:0] hyp_batch_mask,
    input logic       scr_batch_ready,
    input logic       scr_res_valid,
    input logic [2:0] fit_state,
    input logic [4:0] fit_wait,
    input logic [8:0] fit_budget,
    input logic [2:0] que_level,
    input logic [1:0] que_rd_ptr,
    input logic [1:0] que_wr_ptr,
    input logic [3:0] que_eos_bits,
    input logic       que_pop,
    input logic [2:0] bat_fill,
    input logic       bat_closed,
    input logic       bat_eos,
    input logic [2:0] bat_cap,
    input logic [3:0] bat_mask,
    input logic [8:0] bat_dispatched_hyps,
    input logic [7:0] bat_dispatched,
    input logic [7:0] dec_done,
    input logic [2:0] dec_state,
    input logic [1:0] dec_slot,
    input logic [2:0] dec_step,
    input logic       dec_stop,
    input logic [7:0] dec_stop_limit,
    input logic [1:0] flt_has_result,
    input logic       flt_wr_ptr,
    input logic       flt_rd_ptr,
    input logic       flt_res_ptr,
    input logic       end_fit_done
);

    // Fit side states
    localparam logic [2:0] FIT_TAKE  = 3'd1;
    localparam logic [2:0] FIT_FIT   = 3'd2;
    localparam logic [2:0] FIT_STOP  = 3'd3;
    localparam logic [2:0] DEC_IDLE  = 3'd0;
    localparam logic [2:0] DEC_SLOT  = 3'd1;
    localparam logic [2:0] DEC_LOAD  = 3'd2;
    localparam logic [2:0] DEC_RATIO = 3'd3;
    localparam logic [2:0] DEC_CHECK = 3'd4;

    logic       fit_active;
    logic       eos_taken;
    logic       hyp_take;
    logic       batch_take;
    logic [9:0] hyps_taken;
    logic [9:0] hyps_batched;
    logic [2:0] in_flight;
    logic [2:0] mask_count;
    logic       scorer_owned;
    logic       solver_owned;
    logic [7:0] eos_work;
    logic [10:0] fit_work;
    logic [11:0] fit_work_max;
    logic [1:0] stop_work;
    logic [4:0] fit_cycles;

    assign hyp_take   = slv_hyp_valid && hyp_hyp_ready;
    assign batch_take = hyp_batch_valid && scr_batch_ready;
    assign mask_count = 3'(hyp_batch_mask[0]) + 3'(hyp_batch_mask[1]) + 3'(hyp_batch_mask[2]) + 3'(hyp_batch_mask[3]);

    // Count batches at the scorer
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) in_flight <= '0;
        else in_flight <= in_flight + 3'(batch_take) - 3'(scr_res_valid);
    end

    // Cycles spent on a neighbour: a batch at the scorer, or a hypothesis still to come
    // while the budget and the supply last
    assign scorer_owned = in_flight != 0 || (hyp_batch_valid && !scr_batch_ready);
    assign solver_owned = hyp_hyp_ready && !slv_hyp_valid && !eos_taken && hyps_taken < 10'(reg_budget);

    // Track the fit and count the controller's own cycles
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fit_active   <= 1'b0;
            eos_taken    <= 1'b0;
            hyps_taken   <= '0;
            hyps_batched <= '0;
            eos_work     <= '0;
            fit_work     <= '0;
            stop_work    <= '0;
            fit_cycles   <= '0;
        end else if (hyp_fit_start) begin
            fit_active   <= 1'b1;
            eos_taken    <= 1'b0;
            hyps_taken   <= '0;
            hyps_batched <= '0;
            eos_work     <= '0;
            fit_work     <= '0;
            stop_work    <= '0;
            fit_cycles   <= '0;
        end else begin
            if (hyp_fit_stop) fit_active <= 1'b0;
            if (hyp_take && slv_hyp_eos) eos_taken <= 1'b1;
            if (hyp_take && !slv_hyp_eos) hyps_taken <= hyps_taken + 1'b1;
            if (batch_take) hyps_batched <= hyps_batched + 10'(mask_count);
            if (fit_active && eos_taken && !scorer_owned && eos_work != 8'hFF) eos_work <= eos_work + 1'b1;
            if (fit_active && !scorer_owned && !solver_owned && fit_work != 11'h7FF) fit_work <= fit_work + 1'b1;
            if (fit_active && fit_cycles != 5'h1F) fit_cycles <= fit_cycles + 1'b1;
            if (fit_active && !scorer_owned && !solver_owned && (fit_state != FIT_FIT || end_fit_done) && stop_work != 2'd3)
                stop_work <= stop_work + 1'b1;
        end
    end

    assign fit_work_max = 12'(FIT_BASE) + 12'(FIT_PER_HYP) * 12'(reg_budget);

    // Scored hypotheses never above BUDGET
    a_budget_batched : assert property (@(posedge clk) disable iff (!rst_n) !fit_active || hyps_batched <= 10'(reg_budget));

    // At most two batches in flight
    a_in_flight : assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 3'd2);

    // A fit ends within FINISH_WORK cycles of its own after the end-of-supply marker, and
    // within FIT_BASE + FIT_PER_HYP BUDGET cycles of its own in all
    a_finish : assert property (@(posedge clk) disable iff (!rst_n) eos_work < 8'(FINISH_WORK));
    a_fit_work : assert property (@(posedge clk) disable iff (!rst_n) !fit_active || 12'(fit_work) < fit_work_max);

    // A fit lasts at least 17 cycles, which the sampler relies on
    a_fit_length : assert property (@(posedge clk) disable iff (!rst_n) !hyp_fit_stop || fit_cycles >= 5'd16);

    // Invariants that make the proof inductive. Every cycle of the controller's own in a fit
    // advances one of its counters, whose sum the budget limits, and the counters taken at
    // the marker limit what is left after it.
    logic [2:0]  fill;
    logic [8:0]  batched;
    logic [7:0]  batches;
    logic [7:0]  decided;
    logic [1:0]  has_result;
    logic [1:0]  results;
    logic [3:0]  dec_step_count;
    logic [10:0] work_done;
    logic        dec_work;
    logic        own;
    logic        eos_snapped;
    logic [10:0] snap_work;
    logic [4:0]  snap_wait;
    logic [7:0]  snap_decided;
    logic [7:0]  snap_batches;
    logic [2:0]  snap_level;
    logic [1:0]  snap_stop;
    logic [9:0]  snap_hyps;
    logic [3:0]  snap_step;
    logic [3:0]  que_eos;
    logic [1:0]  que_last;

    assign fill       = bat_fill;
    assign batched    = bat_dispatched_hyps;
    assign batches    = bat_dispatched;
    assign decided    = dec_done;
    assign has_result = flt_has_result;
    assign results    = 2'(has_result[0]) + 2'(has_result[1]);
    assign dec_work   = dec_state != DEC_IDLE || has_result[flt_rd_ptr];
    assign own        = fit_active && !scorer_owned && !solver_owned;
    assign que_last   = que_wr_ptr - 2'd1;

    // End-of-supply markers held in the queue
    for (genvar slot = 0; slot < 4; slot++) begin : g_que_eos
        assign que_eos[slot] = {1'b0, 2'(slot) - que_rd_ptr} < que_level && que_eos_bits[slot];
    end

    // Cycles of the decision in progress
    always_comb begin
        case (dec_state)
            DEC_SLOT:  dec_step_count = 4'd1 + 4'(dec_slot);
            DEC_LOAD:  dec_step_count = 4'd5;
            DEC_RATIO: dec_step_count = 4'd6 + 4'(dec_step);
            DEC_CHECK: dec_step_count = 4'd13;
            default:   dec_step_count = 4'd0;
        endcase
    end

    assign work_done = 11'(fit_wait) + 11'd14 * 11'(decided) + 11'(dec_step_count) + 11'(batched) + 11'(fill)
                     + 11'(bat_eos) + 11'(hyps_taken) + 11'(eos_taken) + 11'(batches) + 11'(stop_work);

    // Take the counters when the marker is in, for the work that remains after it
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            eos_snapped  <= 1'b0;
            snap_work    <= '0;
            snap_wait    <= '0;
            snap_decided <= '0;
            snap_batches <= '0;
            snap_level   <= '0;
            snap_stop    <= '0;
            snap_hyps    <= '0;
            snap_step    <= '0;
        end else if (hyp_fit_start) begin
            eos_snapped <= 1'b0;
        end else if (eos_taken && !eos_snapped) begin
            eos_snapped  <= 1'b1;
            snap_work    <= work_done;
            snap_wait    <= fit_wait;
            snap_decided <= decided;
            snap_batches <= batches;
            snap_level   <= que_level;
            snap_stop    <= stop_work;
            snap_hyps    <= hyps_taken;
            snap_step    <= dec_step_count;
        end
    end

    a_eos_snap : assert property (@(posedge clk) disable iff (!rst_n)
        !fit_active || (eos_snapped ? eos_taken && eos_work <= 8'(work_done - snap_work) && snap_work <= work_done
                                      && fit_wait >= snap_wait && decided >= snap_decided && batches >= snap_batches
                                      && snap_batches - snap_decided <= 8'd2 && snap_batches <= batches
                                      && stop_work >= snap_stop && hyps_taken == snap_hyps && snap_level <= 3'd4
                                      && que_level <= snap_level && snap_step <= 4'd13
                                      && (snap_step == 4'd0 || snap_decided != snap_batches)
                                      && 11'(snap_hyps) + 11'd1 <= 11'd4 * 11'(snap_batches) + 11'd5 + 11'(snap_level)
                                      && snap_work == 11'(snap_wait) + 11'd14 * 11'(snap_decided) + 11'(snap_step)
                                         + 11'd2 * (11'(snap_hyps) + 11'd1) - 11'(snap_level) + 11'(snap_batches) + 11'(snap_stop)
                                    : eos_work == 8'd0));

    a_work_step : assert property (@(posedge clk) disable iff (!rst_n)
        !own || (fit_state == FIT_FIT && fit_wait != 5'd16) || dec_work || que_pop || hyp_take || batch_take
        || fit_state != FIT_FIT || end_fit_done);
    a_work_sum : assert property (@(posedge clk) disable iff (!rst_n) !fit_active || fit_work <= work_done);
    a_fit_state : assert property (@(posedge clk) disable iff (!rst_n)
        !fit_active || (((fit_state == FIT_FIT && !hyp_fit_stop) || (fit_state == FIT_STOP && hyp_fit_stop)) && !hyp_fit_start
                        && fit_budget == reg_budget && fit_wait <= 5'd16
                        && (fit_state != FIT_FIT ? fit_cycles >= 5'd16
                            : fit_wait == 5'd16 ? fit_cycles >= 5'd15 : 6'(fit_cycles) + 6'd1 == 6'(fit_wait))
                        && (fit_state == FIT_FIT ? stop_work == 2'd0 : stop_work <= 2'd1)
                        && (fit_state == FIT_FIT || (decided == batches && dec_state == DEC_IDLE
                                                     && has_result == 2'b00 && in_flight == 3'd0
                                                     && (!bat_closed || (dec_stop && batches >= dec_stop_limit))))));
    a_queue : assert property (@(posedge clk) disable iff (!rst_n)
        que_level <= 3'd4 && que_wr_ptr == 2'(que_rd_ptr + que_level[1:0])
        && (!fit_active || 11'(hyps_taken) + 11'(eos_taken) == 11'(batched) + 11'(fill) + 11'(bat_eos) + 11'(que_level)));
    a_queue_eos : assert property (@(posedge clk) disable iff (!rst_n)
        !fit_active || (que_eos == ((eos_taken && !bat_eos) ? 4'(5'd1 << que_last) : 4'd0)));
    a_batch : assert property (@(posedge clk) disable iff (!rst_n)
        !fit_active || (10'(batched) + 10'(fill) <= 10'(reg_budget) && hyps_batched == 10'(batched)
                        && fill <= 3'd4 && bat_mask == 4'((5'd1 << fill) - 5'd1)
                        && bat_closed == (fill != 3'd0 && (fill == bat_cap || bat_eos))
                        && (!bat_eos || eos_taken)
                        && 10'(batched) <= 10'd4 * 10'(batches) && 10'd4 * 10'(batches) <= 10'(batched) + 10'd3
                        && (10'd4 * 10'(batches) == 10'(batched)
                            || ((bat_eos || batched == reg_budget) && fill == 3'd0 && !bat_closed))));
    a_between_fits : assert property (@(posedge clk) disable iff (!rst_n)
        fit_active || (in_flight == 3'd0 && (!hyp_hyp_ready || hyp_fit_start) && !hyp_fit_stop
                       && (fit_state == FIT_FIT) == hyp_fit_start && que_level == 3'd0
                       && (!hyp_fit_start || fit_wait == 5'd0)
                       && (fit_state != FIT_TAKE && fit_state != FIT_FIT || fit_budget == reg_budget)
                       && (!bat_closed || (dec_stop && batches >= dec_stop_limit))
                       && decided == batches && dec_state == DEC_IDLE && has_result == 2'b00));
    a_results : assert property (@(posedge clk) disable iff (!rst_n)
        !fit_active || (8'(batches - decided) == 8'(in_flight) + 8'(results) && 8'(batches - decided) <= 8'd2
                        && decided <= batches
                        && flt_wr_ptr == batches[0] && flt_rd_ptr == decided[0]
                        && flt_res_ptr == 1'(2'(decided[0]) + results)
                        && (results == 2'd0 || has_result[flt_rd_ptr])
                        && (dec_state == DEC_IDLE || has_result[flt_rd_ptr])
                        && dec_state <= DEC_CHECK && (dec_state != DEC_RATIO || dec_step <= 3'd6)
                        && (!dec_stop || dec_stop_limit >= batches)));

    // Reach the end of a fit after the marker and after the budget
    c_finish : cover property (@(posedge clk) disable iff (!rst_n) hyp_fit_stop && eos_taken && hyps_batched != 0);
    c_budget : cover property (@(posedge clk) disable iff (!rst_n) hyp_fit_stop && !eos_taken && hyps_batched == 10'(reg_budget));

endmodule
