// Hypothesis controller proof wrapper

module hem_hypctl_prop #(
    parameter int BUDGET_MAX  = 6,
    parameter int RESULT_WAIT = 4,
    parameter int FINISH_MAX  = 24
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

    logic       started = 1'b0;
    logic       fit_active;
    logic       eos_taken;
    logic       hyp_take;
    logic       batch_take;
    logic [9:0] hyps_taken;
    logic [9:0] hyps_batched;
    logic [2:0] in_flight;
    logic [3:0] oldest_age;
    logic [5:0] since_eos;
    logic [2:0] mask_count;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    assign hyp_take   = slv_hyp_valid && hyp_hyp_ready;
    assign batch_take = hyp_batch_valid && scr_batch_ready;
    assign mask_count = 3'(hyp_batch_mask[0]) + 3'(hyp_batch_mask[1]) + 3'(hyp_batch_mask[2]) + 3'(hyp_batch_mask[3]);

    // Scorer: one result per batch in batch order, within RESULT_WAIT cycles of the oldest batch
    assign scr_res_valid = (res_free && in_flight != 0) || oldest_age == 4'(RESULT_WAIT);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_flight  <= '0;
            oldest_age <= '0;
        end else begin
            in_flight <= in_flight + 3'(batch_take) - 3'(scr_res_valid);
            if (scr_res_valid || in_flight == 0) oldest_age <= '0;
            else oldest_age <= oldest_age + 1'b1;
        end
    end

    // Track the fit
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fit_active   <= 1'b0;
            eos_taken    <= 1'b0;
            hyps_taken   <= '0;
            hyps_batched <= '0;
            since_eos    <= '0;
        end else if (hyp_fit_start) begin
            fit_active   <= 1'b1;
            eos_taken    <= 1'b0;
            hyps_taken   <= '0;
            hyps_batched <= '0;
            since_eos    <= '0;
        end else begin
            if (hyp_fit_stop) fit_active <= 1'b0;
            if (hyp_take && slv_hyp_eos) eos_taken <= 1'b1;
            if (hyp_take && !slv_hyp_eos) hyps_taken <= hyps_taken + 1'b1;
            if (batch_take) hyps_batched <= hyps_batched + 10'(mask_count);
            if (eos_taken && fit_active && since_eos != 6'h3f) since_eos <= since_eos + 1'b1;
        end
    end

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
        if (scr_batch_ready == 1'b0 && in_flight == 0) assume (1'b0);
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

    // A fit ends within FINISH_MAX cycles of the end-of-supply marker
    a_finish : assert property (@(posedge clk) disable iff (!rst_n) since_eos < 6'(FINISH_MAX));

    // Reach the end of a fit after the marker
    c_finish : cover property (@(posedge clk) disable iff (!rst_n) hyp_fit_stop && eos_taken && hyps_batched != 0);

endmodule
