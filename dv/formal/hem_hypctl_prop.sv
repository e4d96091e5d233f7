// Hypothesis controller proof wrapper

module hem_hypctl_prop #(
    parameter int BUDGET_MAX   = 16,
    parameter int FINISH_WORK  = 81,
    parameter int FIT_BASE     = 48,
    parameter int FIT_PER_HYP  = 6
) (
    input logic clk,
    input logic rst_n,
    input logic frm_commit,
    input logic reg_mode_3d,
    input logic reg_early_stop_en,
    input logic reg_prior_valid,
    input logic [8:0] reg_budget,
    input logic [7:0] reg_prior_reject,
    input logic [7:0] reg_low_cons,
    input logic [12:0] reg_min_inliers,
    input logic [5:0] reg_az_span_min,
    input logic [5:0] reg_el_span_min,
    input logic sto_fit_ready,
    input logic [2:0] sto_fit_sensor,
    input logic [12:0] sto_fit_count,
    input logic [12:0] sto_fit_accepted,
    input logic [1:0] sto_fit_fail,
    input logic [39:0] sto_fit_label_addr,
    input logic [5:0] sto_fit_az_span,
    input logic [5:0] sto_fit_el_span,
    input logic slv_hyp_valid,
    input logic [59:0] slv_hyp_vel,
    input logic slv_hyp_tag,
    input logic slv_hyp_set_first,
    input logic slv_hyp_eos,
    input logic [59:0] slv_prior_vel,
    input logic scr_batch_ready,
    input logic [191:0] scr_res_cost,
    input logic [51:0] scr_res_inliers,
    input logic lab_ready,
    input logic res_free,
    input logic ref_ready,
    input logic ref_done,
    input logic ref_refined,
    input logic [7:0] ref_flags,
    input logic [59:0] ref_vel
);

    logic hyp_fit_take;
    logic hyp_fit_start;
    logic hyp_fit_stop;
    logic [2:0] hyp_fit_sensor;
    logic [12:0] hyp_fit_accepted;
    logic hyp_fit_3d;
    logic hyp_hyp_ready;
    logic hyp_batch_valid;
    logic [239:0] hyp_batch_vel;
    logic [3:0] hyp_batch_mask;
    logic [12:0] hyp_batch_count;
    logic [2:0] hyp_batch_sensor;
    logic scr_res_valid;
    logic hyp_lab_start;
    logic [2:0] hyp_lab_sensor;
    logic [12:0] hyp_lab_count;
    logic [39:0] hyp_lab_label_addr;
    logic hyp_lab_skip;
    logic hyp_lab_vel_valid;
    logic [59:0] hyp_lab_vel;
    logic hyp_res_valid;
    logic [2:0] hyp_res_sensor;
    logic [7:0] hyp_res_flags;
    logic [12:0] hyp_res_inliers;
    logic [12:0] hyp_res_accepted;
    logic [8:0] hyp_res_hyps;
    logic [10:0] hyp_res_sets;
    logic [59:0] hyp_res_vel;
    logic [5:0] hyp_res_az_span;
    logic [5:0] hyp_res_el_span;
    logic hyp_ref_start;
    logic [2:0] hyp_ref_sensor;
    logic hyp_ref_run;
    logic hyp_ref_3d;
    logic [12:0] hyp_ref_count;
    logic [59:0] hyp_ref_vel;
    logic [59:0] hyp_ref_fallback;

    hem_hypctl u_dut (
        .clk                (clk),
        .rst_n              (rst_n),
        .frm_commit         (frm_commit),
        .reg_mode_3d        (reg_mode_3d),
        .reg_early_stop_en  (reg_early_stop_en),
        .reg_prior_valid    (reg_prior_valid),
        .reg_budget         (reg_budget),
        .reg_prior_reject   (reg_prior_reject),
        .reg_low_cons       (reg_low_cons),
        .reg_min_inliers    (reg_min_inliers),
        .reg_az_span_min    (reg_az_span_min),
        .reg_el_span_min    (reg_el_span_min),
        .sto_fit_ready      (sto_fit_ready),
        .sto_fit_sensor     (sto_fit_sensor),
        .sto_fit_count      (sto_fit_count),
        .sto_fit_accepted   (sto_fit_accepted),
        .sto_fit_fail       (sto_fit_fail),
        .sto_fit_label_addr (sto_fit_label_addr),
        .sto_fit_az_span    (sto_fit_az_span),
        .sto_fit_el_span    (sto_fit_el_span),
        .hyp_fit_take       (hyp_fit_take),
        .hyp_fit_start      (hyp_fit_start),
        .hyp_fit_stop       (hyp_fit_stop),
        .hyp_fit_sensor     (hyp_fit_sensor),
        .hyp_fit_accepted   (hyp_fit_accepted),
        .hyp_fit_3d         (hyp_fit_3d),
        .slv_hyp_valid      (slv_hyp_valid),
        .slv_hyp_vel        (slv_hyp_vel),
        .slv_hyp_tag        (slv_hyp_tag),
        .slv_hyp_set_first  (slv_hyp_set_first),
        .slv_hyp_eos        (slv_hyp_eos),
        .hyp_hyp_ready      (hyp_hyp_ready),
        .slv_prior_vel      (slv_prior_vel),
        .hyp_batch_valid    (hyp_batch_valid),
        .hyp_batch_vel      (hyp_batch_vel),
        .hyp_batch_mask     (hyp_batch_mask),
        .hyp_batch_count    (hyp_batch_count),
        .hyp_batch_sensor   (hyp_batch_sensor),
        .scr_batch_ready    (scr_batch_ready),
        .scr_res_valid      (scr_res_valid),
        .scr_res_cost       (scr_res_cost),
        .scr_res_inliers    (scr_res_inliers),
        .lab_ready          (lab_ready),
        .hyp_lab_start      (hyp_lab_start),
        .hyp_lab_sensor     (hyp_lab_sensor),
        .hyp_lab_count      (hyp_lab_count),
        .hyp_lab_label_addr (hyp_lab_label_addr),
        .hyp_lab_skip       (hyp_lab_skip),
        .hyp_lab_vel_valid  (hyp_lab_vel_valid),
        .hyp_lab_vel        (hyp_lab_vel),
        .hyp_res_valid      (hyp_res_valid),
        .hyp_res_sensor     (hyp_res_sensor),
        .hyp_res_flags      (hyp_res_flags),
        .hyp_res_inliers    (hyp_res_inliers),
        .hyp_res_accepted   (hyp_res_accepted),
        .hyp_res_hyps       (hyp_res_hyps),
        .hyp_res_sets       (hyp_res_sets),
        .hyp_res_vel        (hyp_res_vel),
        .hyp_res_az_span    (hyp_res_az_span),
        .hyp_res_el_span    (hyp_res_el_span),
        .ref_ready          (ref_ready),
        .ref_done           (ref_done),
        .ref_refined        (ref_refined),
        .ref_flags          (ref_flags),
        .ref_vel            (ref_vel),
        .hyp_ref_start      (hyp_ref_start),
        .hyp_ref_sensor     (hyp_ref_sensor),
        .hyp_ref_run        (hyp_ref_run),
        .hyp_ref_3d         (hyp_ref_3d),
        .hyp_ref_count      (hyp_ref_count),
        .hyp_ref_vel        (hyp_ref_vel),
        .hyp_ref_fallback   (hyp_ref_fallback)
    );

    // Controller states
    localparam logic [3:0] SEQ_TAKE  = 4'd1;
    localparam logic [3:0] SEQ_FIT   = 4'd2;
    localparam logic [3:0] SEQ_STOP  = 4'd3;
    localparam logic [2:0] DEC_IDLE  = 3'd0;
    localparam logic [2:0] DEC_SLOT  = 3'd1;
    localparam logic [2:0] DEC_LOAD  = 3'd2;
    localparam logic [2:0] DEC_RATIO = 3'd3;
    localparam logic [2:0] DEC_CHECK = 3'd4;

    logic       started = 1'b0;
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

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    assign hyp_take   = slv_hyp_valid && hyp_hyp_ready;
    assign batch_take = hyp_batch_valid && scr_batch_ready;
    assign mask_count = 3'(hyp_batch_mask[0]) + 3'(hyp_batch_mask[1]) + 3'(hyp_batch_mask[2]) + 3'(hyp_batch_mask[3]);

    // Scorer: one result per batch in batch order, after any delay
    assign scr_res_valid = res_free && in_flight != 0;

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
            if (fit_active && !scorer_owned && !solver_owned && (u_dut.seq_state != SEQ_FIT || u_dut.end_fit_done) && stop_work != 2'd3)
                stop_work <= stop_work + 1'b1;
        end
    end

    assign fit_work_max = 12'(FIT_BASE) + 12'(FIT_PER_HYP) * 12'(reg_budget);

    // Register file: legal budget, stable configuration (Legal configuration)
    always_comb begin
        assume (reg_budget >= 9'd1 && reg_budget <= 9'(BUDGET_MAX));
        assume (sto_fit_count <= 13'd8 && sto_fit_accepted <= sto_fit_count);
    end

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n)) begin
            assume (reg_budget == $past(reg_budget) && reg_mode_3d == $past(reg_mode_3d));
            assume (reg_early_stop_en == $past(reg_early_stop_en) && reg_prior_valid == $past(reg_prior_valid));
        end
    end

    // Solver: hypotheses only during a fit, one end-of-supply marker, payload held (Unit hand-overs)
    always_comb begin
        if (slv_hyp_valid) assume (fit_active && !hyp_fit_start && !eos_taken);
    end

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(slv_hyp_valid && !hyp_hyp_ready) && !$past(hyp_fit_stop)) begin
            assume (slv_hyp_valid && slv_hyp_eos == $past(slv_hyp_eos) && slv_hyp_vel == $past(slv_hyp_vel));
            assume (slv_hyp_tag == $past(slv_hyp_tag) && slv_hyp_set_first == $past(slv_hyp_set_first));
        end
    end

    // The refiner inputs stay free, so the properties below hold whatever the refiner does

    // Scored hypotheses never above BUDGET
    a_budget_batched : assert property (@(posedge clk) disable iff (!rst_n) hyps_batched <= 10'(reg_budget));

    // At most two batches in flight
    a_in_flight : assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 3'd2);

    // A fit ends within FINISH_WORK cycles of its own after the end-of-supply marker, and
    // within FIT_BASE + FIT_PER_HYP BUDGET cycles of its own in all
    a_finish : assert property (@(posedge clk) disable iff (!rst_n) eos_work < 8'(FINISH_WORK));
    a_fit_work : assert property (@(posedge clk) disable iff (!rst_n) 12'(fit_work) < fit_work_max);

    // A fit lasts at least 17 cycles, which the sampler relies on
    a_fit_length : assert property (@(posedge clk) disable iff (!rst_n) !hyp_fit_stop || fit_cycles >= 5'd16);

    // Invariants that make the proof inductive. Every cycle of the controller's own in a fit
    // advances one of its counters, whose sum the budget limits, and the counters taken at
    // the marker limit what is left after it.
    logic [3:0]  seq_state;
    logic [4:0]  seq_wait;
    logic [2:0]  que_level;
    logic [2:0]  fill;
    logic [8:0]  batched;
    logic [7:0]  batches;
    logic [7:0]  decided;
    logic [2:0]  dec_state;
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

    assign seq_state  = u_dut.seq_state;
    assign seq_wait   = u_dut.seq_wait;
    assign que_level  = u_dut.que_level;
    assign fill       = u_dut.bat_fill;
    assign batched    = u_dut.bat_dispatched_hyps;
    assign batches    = u_dut.bat_dispatched;
    assign decided    = u_dut.dec_done;
    assign dec_state  = u_dut.dec_state;
    assign has_result = u_dut.flt_has_result;
    assign results    = 2'(has_result[0]) + 2'(has_result[1]);
    assign dec_work   = dec_state != DEC_IDLE || has_result[u_dut.flt_rd_ptr];
    assign own        = fit_active && !scorer_owned && !solver_owned;
    assign que_last   = u_dut.que_wr_ptr - 2'd1;

    // End-of-supply markers held in the queue
    for (genvar slot = 0; slot < 4; slot++) begin : g_que_eos
        assign que_eos[slot] = {1'b0, 2'(slot) - u_dut.que_rd_ptr} < que_level && u_dut.que_mem[slot][62];
    end

    // Cycles of the decision in progress
    always_comb begin
        case (dec_state)
            DEC_SLOT:  dec_step_count = 4'd1 + 4'(u_dut.dec_slot);
            DEC_LOAD:  dec_step_count = 4'd5;
            DEC_RATIO: dec_step_count = 4'd6 + 4'(u_dut.dec_step);
            DEC_CHECK: dec_step_count = 4'd13;
            default:   dec_step_count = 4'd0;
        endcase
    end

    assign work_done = 11'(seq_wait) + 11'd14 * 11'(decided) + 11'(dec_step_count) + 11'(batched) + 11'(fill)
                     + 11'(u_dut.bat_eos) + 11'(hyps_taken) + 11'(eos_taken) + 11'(batches) + 11'(stop_work);

    // Take the counters when the marker is in, for the work that remains after it
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            eos_snapped <= 1'b0;
        end else if (hyp_fit_start) begin
            eos_snapped <= 1'b0;
        end else if (eos_taken && !eos_snapped) begin
            eos_snapped  <= 1'b1;
            snap_work    <= work_done;
            snap_wait    <= seq_wait;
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
                                      && seq_wait >= snap_wait && decided >= snap_decided && batches >= snap_batches
                                      && snap_batches - snap_decided <= 8'd2 && snap_batches <= batches
                                      && stop_work >= snap_stop && hyps_taken == snap_hyps && snap_level <= 3'd4
                                      && que_level <= snap_level && snap_step <= 4'd13
                                      && (snap_step == 4'd0 || snap_decided != snap_batches)
                                      && 11'(snap_hyps) + 11'd1 <= 11'd4 * 11'(snap_batches) + 11'd5 + 11'(snap_level)
                                      && snap_work == 11'(snap_wait) + 11'd14 * 11'(snap_decided) + 11'(snap_step)
                                         + 11'd2 * (11'(snap_hyps) + 11'd1) - 11'(snap_level) + 11'(snap_batches) + 11'(snap_stop)
                                    : eos_work == 8'd0));

    a_work_step : assert property (@(posedge clk) disable iff (!rst_n)
        !own || (seq_state == SEQ_FIT && seq_wait != 5'd16) || dec_work || u_dut.que_pop || hyp_take || batch_take
        || seq_state != SEQ_FIT || u_dut.end_fit_done);
    a_work_sum : assert property (@(posedge clk) disable iff (!rst_n) !fit_active || fit_work <= work_done);
    a_fit_state : assert property (@(posedge clk) disable iff (!rst_n)
        !fit_active || (((seq_state == SEQ_FIT && !hyp_fit_stop) || (seq_state == SEQ_STOP && hyp_fit_stop)) && !hyp_fit_start
                        && u_dut.seq_budget == reg_budget && seq_wait <= 5'd16
                        && (seq_state != SEQ_FIT ? fit_cycles >= 5'd16
                            : seq_wait == 5'd16 ? fit_cycles >= 5'd15 : 6'(fit_cycles) + 6'd1 == 6'(seq_wait))
                        && (seq_state == SEQ_FIT ? stop_work == 2'd0 : stop_work <= 2'd1)
                        && (seq_state == SEQ_FIT || (decided == batches && dec_state == DEC_IDLE
                                                     && has_result == 2'b00 && in_flight == 3'd0
                                                     && (!u_dut.bat_closed || (u_dut.dec_stop && batches >= u_dut.dec_stop_limit))))));
    a_queue : assert property (@(posedge clk) disable iff (!rst_n)
        que_level <= 3'd4 && u_dut.que_wr_ptr == 2'(u_dut.que_rd_ptr + que_level[1:0])
        && (!fit_active || 11'(hyps_taken) + 11'(eos_taken) == 11'(batched) + 11'(fill) + 11'(u_dut.bat_eos) + 11'(que_level)));
    a_queue_eos : assert property (@(posedge clk) disable iff (!rst_n)
        !fit_active || (que_eos == ((eos_taken && !u_dut.bat_eos) ? 4'(5'd1 << que_last) : 4'd0)));
    a_batch : assert property (@(posedge clk) disable iff (!rst_n)
        !fit_active || (10'(batched) + 10'(fill) <= 10'(reg_budget) && hyps_batched == 10'(batched)
                        && fill <= 3'd4 && u_dut.bat_mask == 4'((5'd1 << fill) - 5'd1)
                        && u_dut.bat_closed == (fill != 3'd0 && (fill == u_dut.bat_cap || u_dut.bat_eos))
                        && (!u_dut.bat_eos || eos_taken)
                        && 10'(batched) <= 10'd4 * 10'(batches) && 10'd4 * 10'(batches) <= 10'(batched) + 10'd3
                        && (10'd4 * 10'(batches) == 10'(batched)
                            || ((u_dut.bat_eos || batched == reg_budget) && fill == 3'd0 && !u_dut.bat_closed))));
    a_between_fits : assert property (@(posedge clk) disable iff (!rst_n)
        fit_active || (in_flight == 3'd0 && (!hyp_hyp_ready || hyp_fit_start) && !hyp_fit_stop
                       && (seq_state == SEQ_FIT) == hyp_fit_start && que_level == 3'd0
                       && (!hyp_fit_start || seq_wait == 5'd0)
                       && (seq_state != SEQ_TAKE && seq_state != SEQ_FIT || u_dut.seq_budget == reg_budget)
                       && (!u_dut.bat_closed || (u_dut.dec_stop && batches >= u_dut.dec_stop_limit))
                       && decided == batches && dec_state == DEC_IDLE && has_result == 2'b00));
    a_results : assert property (@(posedge clk) disable iff (!rst_n)
        !fit_active || (8'(batches - decided) == 8'(in_flight) + 8'(results) && 8'(batches - decided) <= 8'd2
                        && decided <= batches
                        && u_dut.flt_wr_ptr == batches[0] && u_dut.flt_rd_ptr == decided[0]
                        && u_dut.flt_res_ptr == 1'(2'(decided[0]) + results)
                        && (results == 2'd0 || has_result[u_dut.flt_rd_ptr])
                        && (dec_state == DEC_IDLE || has_result[u_dut.flt_rd_ptr])
                        && dec_state <= DEC_CHECK && (dec_state != DEC_RATIO || u_dut.dec_step <= 3'd6)
                        && (!u_dut.dec_stop || u_dut.dec_stop_limit >= batches)));

    // Reach the end of a fit after the marker and after the budget
    c_finish : cover property (@(posedge clk) disable iff (!rst_n) hyp_fit_stop && eos_taken && hyps_batched != 0);
    c_budget : cover property (@(posedge clk) disable iff (!rst_n) hyp_fit_stop && !eos_taken && hyps_batched == 10'(reg_budget));

endmodule
