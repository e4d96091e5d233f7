// Hypothesis controller proof wrapper

module hem_hypctl_prop #(
    parameter int BUDGET_MAX = 16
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
    input logic gnd_ready,
    input logic res_free,
    input logic ref_ready,
    input logic ref_done,
    input logic ref_refined,
    input logic [7:0] ref_flags,
    input logic [59:0] ref_vel,
    input logic fus_vote_valid,
    input logic fus_relabel_valid,
    input logic [359:0] fus_relabel_vel
);

    logic hyp_fit_take;
    logic hyp_fit_release;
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
    logic hyp_lab_3d;
    logic hyp_lab_relabel;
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
    logic hyp_ref_prior_rej;
    logic hyp_ref_prior_conf;
    logic hyp_ref_best_valid;
    logic [59:0] hyp_ref_best_vel;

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
        .hyp_fit_release    (hyp_fit_release),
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
        .gnd_ready          (gnd_ready),
        .hyp_lab_start      (hyp_lab_start),
        .hyp_lab_sensor     (hyp_lab_sensor),
        .hyp_lab_count      (hyp_lab_count),
        .hyp_lab_label_addr (hyp_lab_label_addr),
        .hyp_lab_skip       (hyp_lab_skip),
        .hyp_lab_vel_valid  (hyp_lab_vel_valid),
        .hyp_lab_vel        (hyp_lab_vel),
        .hyp_lab_3d         (hyp_lab_3d),
        .hyp_lab_relabel    (hyp_lab_relabel),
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
        .hyp_ref_fallback   (hyp_ref_fallback),
        .hyp_ref_prior_rej  (hyp_ref_prior_rej),
        .hyp_ref_prior_conf (hyp_ref_prior_conf),
        .hyp_ref_best_valid (hyp_ref_best_valid),
        .hyp_ref_best_vel   (hyp_ref_best_vel),
        .fus_vote_valid     (fus_vote_valid),
        .fus_relabel_valid  (fus_relabel_valid),
        .fus_relabel_vel    (fus_relabel_vel)
    );

    logic started = 1'b0;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    // Bounds, invariants and the fit as they track it
    hem_hypctl_inv u_inv (
        .clk                (clk),
        .rst_n              (rst_n),
        .reg_budget         (reg_budget),
        .hyp_fit_start      (hyp_fit_start),
        .hyp_fit_stop       (hyp_fit_stop),
        .slv_hyp_valid      (slv_hyp_valid),
        .slv_hyp_eos        (slv_hyp_eos),
        .hyp_hyp_ready      (hyp_hyp_ready),
        .hyp_batch_valid    (hyp_batch_valid),
        .hyp_batch_mask     (hyp_batch_mask),
        .scr_batch_ready    (scr_batch_ready),
        .scr_res_valid      (scr_res_valid),
        .fit_state          (u_dut.fit_state),
        .fit_wait           (u_dut.fit_wait),
        .fit_budget         (u_dut.fit_budget),
        .que_level          (u_dut.que_level),
        .que_rd_ptr         (u_dut.que_rd_ptr),
        .que_wr_ptr         (u_dut.que_wr_ptr),
        .que_eos_bits       ({u_dut.que_mem[3][62], u_dut.que_mem[2][62], u_dut.que_mem[1][62], u_dut.que_mem[0][62]}),
        .que_pop            (u_dut.que_pop),
        .bat_fill           (u_dut.bat_fill),
        .bat_closed         (u_dut.bat_closed),
        .bat_eos            (u_dut.bat_eos),
        .bat_cap            (u_dut.bat_cap),
        .bat_mask           (u_dut.bat_mask),
        .bat_dispatched_hyps(u_dut.bat_dispatched_hyps),
        .bat_dispatched     (u_dut.bat_dispatched),
        .dec_done           (u_dut.dec_done),
        .dec_state          (u_dut.dec_state),
        .dec_slot           (u_dut.dec_slot),
        .dec_step           (u_dut.dec_step),
        .dec_stop           (u_dut.dec_stop),
        .dec_stop_limit     (u_dut.dec_stop_limit),
        .flt_has_result     (u_dut.flt_has_result),
        .flt_wr_ptr         (u_dut.flt_wr_ptr),
        .flt_rd_ptr         (u_dut.flt_rd_ptr),
        .flt_res_ptr        (u_dut.flt_res_ptr),
        .end_fit_done       (u_dut.end_fit_done)
    );

    // Scorer: one result per batch in batch order, after any delay
    assign scr_res_valid = res_free && u_inv.in_flight != 0;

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
        if (slv_hyp_valid) assume (u_inv.fit_active && !hyp_fit_start && !u_inv.eos_taken);
    end

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(slv_hyp_valid && !hyp_hyp_ready) && !$past(hyp_fit_stop)) begin
            assume (slv_hyp_valid && slv_hyp_eos == $past(slv_hyp_eos) && slv_hyp_vel == $past(slv_hyp_vel));
            assume (slv_hyp_tag == $past(slv_hyp_tag) && slv_hyp_set_first == $past(slv_hyp_set_first));
        end
    end

    // The refiner, ground unit, labeler and fusion inputs stay free, so the properties hold
    // whatever they do

    // The back side holds a half from its release until, after the half's labels start, the
    // ground unit or the labeler is ready again and so has taken it out of REFINING
    logic back_held = 1'b0;
    logic back_labeled = 1'b0;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            back_held    <= 1'b0;
            back_labeled <= 1'b0;
        end else if (hyp_fit_release) begin
            back_held    <= 1'b1;
            back_labeled <= 1'b0;
        end else if (back_labeled && gnd_ready) begin
            back_held    <= 1'b0;
            back_labeled <= 1'b0;
        end else if (hyp_lab_start) begin
            back_labeled <= 1'b1;
        end
    end

    // The fit side releases a half only while the back side holds none (Unit hand-overs)
    a_release_idle : assert property (@(posedge clk) disable iff (!rst_n) !hyp_fit_release || !back_held);
    a_lab_held : assert property (@(posedge clk) disable iff (!rst_n)
        !(hyp_lab_start || hyp_ref_start || hyp_res_valid) || (back_held && !back_labeled));
    a_back_state : assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.back_state <= 3'd6 && back_held == (u_dut.back_state != 3'd0)
        && back_labeled == (u_dut.back_state == 3'd6));

    // A sensor that confirms the prior kept a valid prior (Best hypotheses)
    a_prior_conf : assert property (@(posedge clk) disable iff (!rst_n)
        !hyp_ref_prior_conf || (reg_prior_valid && !hyp_ref_prior_rej));
    a_prior_conf_fit : assert property (@(posedge clk) disable iff (!rst_n)
        !u_dut.end_confirmed || (reg_prior_valid && !u_dut.end_rejected));

    // The overall best reads zero when the fit scored no hypothesis
    a_best_zero : assert property (@(posedge clk) disable iff (!rst_n)
        hyp_ref_best_valid || hyp_ref_best_vel == 60'd0);

    // A relabel half gets no fit, refinement or result, whenever the vote comes (Unit hand-overs)
    a_relabel_no_fit : assert property (@(posedge clk) disable iff (!rst_n)
        (!hyp_lab_relabel || (!hyp_ref_start && !hyp_res_valid)) && (!u_dut.fit_relabel || !hyp_fit_start));
    a_relabel_state : assert property (@(posedge clk) disable iff (!rst_n)
        (!hyp_lab_relabel || ((u_dut.back_state == 3'd0 || u_dut.back_state >= 3'd4)
                              && !u_dut.back_ref_start && !u_dut.back_res_valid))
        && (!u_dut.fit_relabel || ((u_dut.fit_state == 3'd0 || u_dut.fit_state == 3'd1 || u_dut.fit_state == 3'd5)
                                   && !u_dut.fit_start)));

endmodule
