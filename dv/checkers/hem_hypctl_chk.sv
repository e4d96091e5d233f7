// Hypothesis controller checker

module hem_hypctl_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        frm_commit,
    input logic [8:0]  reg_budget,
    input logic        reg_prior_valid,
    input logic        reg_mode_3d,
    input logic [5:0]  reg_el_span_min,
    input logic        sto_fit_ready,
    input logic [2:0]  sto_fit_sensor,
    input logic [12:0] sto_fit_count,
    input logic [12:0] sto_fit_accepted,
    input logic [1:0]  sto_fit_fail,
    input logic [39:0] sto_fit_label_addr,
    input logic [5:0]  sto_fit_az_span,
    input logic [5:0]  sto_fit_el_span,
    input logic        hyp_fit_take,
    input logic        hyp_fit_release,
    input logic        hyp_fit_start,
    input logic        hyp_fit_stop,
    input logic [2:0]  hyp_fit_sensor,
    input logic [12:0] hyp_fit_accepted,
    input logic        hyp_fit_3d,
    input logic        slv_hyp_valid,
    input logic        slv_hyp_eos,
    input logic        hyp_hyp_ready,
    input logic        hyp_batch_valid,
    input logic [3:0]  hyp_batch_mask,
    input logic        scr_batch_ready,
    input logic        scr_res_valid,
    input logic        gnd_ready,
    input logic        hyp_lab_start,
    input logic [2:0]  hyp_lab_sensor,
    input logic [12:0] hyp_lab_count,
    input logic [39:0] hyp_lab_label_addr,
    input logic        hyp_lab_skip,
    input logic        hyp_lab_vel_valid,
    input logic [59:0] hyp_lab_vel,
    input logic        hyp_lab_3d,
    input logic        hyp_lab_relabel,
    input logic        fus_vote_valid,
    input logic        fus_relabel_valid,
    input logic [359:0] fus_relabel_vel,
    input logic        hyp_res_valid,
    input logic [2:0]  hyp_res_sensor,
    input logic [7:0]  hyp_res_flags,
    input logic [12:0] hyp_res_accepted,
    input logic [5:0]  hyp_res_az_span,
    input logic [5:0]  hyp_res_el_span,
    input logic        hyp_ref_start,
    input logic [2:0]  hyp_ref_sensor,
    input logic        hyp_ref_run,
    input logic        hyp_ref_3d,
    input logic [12:0] hyp_ref_count,
    input logic [59:0] hyp_ref_vel,
    input logic [59:0] hyp_ref_fallback,
    input logic        hyp_ref_prior_rej,
    input logic        hyp_ref_prior_conf,
    input logic        hyp_ref_best_valid,
    input logic [59:0] hyp_ref_best_vel,
    input logic        ref_done,
    input logic [2:0]  bat_fill
);

    typedef struct packed {
        logic [2:0]  sensor;
        logic [12:0] count;
        logic [12:0] accepted;
        logic [1:0]  fail;
        logic [39:0] addr;
        logic [5:0]  az;
        logic [5:0]  el;
        logic        fit_3d;
        logic        relabel;
        logic [3:0]  since_stop;
    } half_t;

    logic        chk_fitting;
    logic [9:0]  chk_scored;
    logic [2:0]  chk_in_flight;
    logic        chk_any_result;
    logic [2:0]  chk_result_sensor;
    logic [2:0]  batch_size;
    logic        chk_eos_taken;
    logic        chk_refining;
    logic        chk_vote_seen;
    logic        chk_vel_seen;
    logic        chk_relabel_any;
    logic [2:0]  chk_relabel_sensor;

    // The half at the fit side from its take to its release
    half_t       fit_half;
    logic        fit_held;
    logic        fit_stopped;

    // The half at the back side from its release until the ground unit or the labeler has it
    half_t       back_half;
    logic        back_held;
    logic        back_refined;
    logic        back_resulted;
    logic        back_labeled;
    logic [3:0]  back_since_stop;

    assign batch_size = 3'(hyp_batch_mask[0]) + 3'(hyp_batch_mask[1]) + 3'(hyp_batch_mask[2])
                      + 3'(hyp_batch_mask[3]);

    // Track fits, batches and results
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_fitting <= 1'b0;
            chk_scored <= '0;
            chk_in_flight <= '0;
            chk_result_sensor <= '0;
            chk_any_result <= 1'b0;
        end else begin
            if (hyp_fit_start) begin
                chk_fitting <= 1'b1;
                chk_scored <= '0;
            end else if (hyp_fit_stop) begin
                chk_fitting <= 1'b0;
            end
            if (hyp_batch_valid && scr_batch_ready) begin
                chk_scored <= chk_scored + 10'(batch_size);
            end
            chk_in_flight <= chk_in_flight + 3'(hyp_batch_valid && scr_batch_ready) - 3'(scr_res_valid);
            if (hyp_res_valid) begin
                chk_result_sensor <= hyp_res_sensor;
                chk_any_result <= 1'b1;
            end
            if (frm_commit) chk_any_result <= 1'b0;
        end
    end

    // Keep the metadata of each half from its take, and pass it to the back side at its release
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fit_half <= '0;
            fit_held <= 1'b0;
            fit_stopped <= 1'b0;
            back_half <= '0;
            back_held <= 1'b0;
            back_refined <= 1'b0;
            back_resulted <= 1'b0;
            back_labeled <= 1'b0;
            back_since_stop <= 4'hF;
        end else begin
            if (fit_half.since_stop != 4'hF) fit_half.since_stop <= fit_half.since_stop + 1'b1;
            if (back_since_stop != 4'hF) back_since_stop <= back_since_stop + 1'b1;
            if (hyp_fit_stop) begin
                fit_stopped <= 1'b1;
                fit_half.since_stop <= 4'd1;
            end
            if (hyp_fit_release) begin
                fit_held <= 1'b0;
                back_half <= fit_half;
                back_since_stop <= (fit_half.since_stop == 4'hF) ? 4'hF : fit_half.since_stop + 1'b1;
                back_held <= 1'b1;
                back_refined <= 1'b0;
                back_resulted <= 1'b0;
                back_labeled <= 1'b0;
            end
            if (hyp_fit_take) begin
                fit_held <= 1'b1;
                fit_stopped <= 1'b0;
                fit_half.sensor <= sto_fit_sensor;
                fit_half.count <= sto_fit_count;
                fit_half.accepted <= sto_fit_accepted;
                fit_half.fail <= sto_fit_fail;
                fit_half.addr <= sto_fit_label_addr;
                fit_half.az <= sto_fit_az_span;
                fit_half.el <= sto_fit_el_span;
                fit_half.fit_3d <= reg_mode_3d && (sto_fit_el_span >= reg_el_span_min);
                fit_half.relabel <= chk_vote_seen;
                fit_half.since_stop <= 4'hF;
            end
            if (hyp_ref_start) back_refined <= 1'b1;
            if (hyp_res_valid) back_resulted <= 1'b1;
            if (hyp_lab_start) back_labeled <= 1'b1;
            if (back_held && back_labeled && gnd_ready && !hyp_fit_release) back_held <= 1'b0;
        end
    end

    // Note the end-of-supply marker of the fit
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_eos_taken <= 1'b0;
        end else if (hyp_fit_start) begin
            chk_eos_taken <= 1'b0;
        end else if (slv_hyp_valid && hyp_hyp_ready && slv_hyp_eos) begin
            chk_eos_taken <= 1'b1;
        end
    end

    // Note the refinement window of a sensor
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_refining <= 1'b0;
        end else if (hyp_ref_start) begin
            chk_refining <= 1'b1;
        end else if (ref_done) begin
            chk_refining <= 1'b0;
        end
    end

    // Note the vote, the relabel velocities and the relabel passes of the frame
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_vote_seen <= 1'b0;
            chk_vel_seen <= 1'b0;
            chk_relabel_any <= 1'b0;
            chk_relabel_sensor <= '0;
        end else if (frm_commit) begin
            chk_vote_seen <= 1'b0;
            chk_vel_seen <= 1'b0;
            chk_relabel_any <= 1'b0;
        end else begin
            if (fus_vote_valid) chk_vote_seen <= 1'b1;
            if (fus_relabel_valid) chk_vel_seen <= 1'b1;
            if (hyp_lab_start && hyp_lab_relabel) begin
                chk_relabel_any <= 1'b1;
                chk_relabel_sensor <= hyp_lab_sensor;
            end
        end
    end

    // Hand-over of the halves: one at the fit side, released once, and only while the back
    // side holds none, so that at most one half is REFINING
    a_take_once: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_fit_take |-> (sto_fit_ready && !fit_held))
        else $error("hem_hypctl_chk: half taken while the fit side holds one");

    a_release_taken: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_fit_release |-> (fit_held && !hyp_fit_take))
        else $error("hem_hypctl_chk: release without a taken half");

    a_release_refining: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_fit_release |-> !back_held)
        else $error("hem_hypctl_chk: release of sensor %0d while the half of sensor %0d is REFINING",
                    fit_half.sensor, back_half.sensor);

    a_release_after_fit: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_fit_release && fit_half.fail == 2'd0 && !fit_half.relabel) |-> (fit_stopped && !chk_fitting))
        else $error("hem_hypctl_chk: half of sensor %0d released before its fit stopped", fit_half.sensor);

    a_fit_of_half: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_fit_start |-> (fit_held && !fit_stopped && fit_half.fail == 2'd0 && !fit_half.relabel))
        else $error("hem_hypctl_chk: fit started without a half to fit");

    // Every field of the back side comes from the metadata of its own half
    a_lab_half: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_lab_start |-> (back_held && !back_labeled && hyp_lab_sensor == back_half.sensor
                           && hyp_lab_count == back_half.count && hyp_lab_label_addr == back_half.addr
                           && hyp_lab_skip == (back_half.fail != 2'd0) && hyp_lab_3d == back_half.fit_3d
                           && hyp_lab_relabel == back_half.relabel))
        else $error("hem_hypctl_chk: labels of sensor %0d count %0d address %h skip %0b 3-D %0b relabel %0b, taken as sensor %0d count %0d address %h fail %0d 3-D %0b relabel %0b",
                    hyp_lab_sensor, hyp_lab_count, hyp_lab_label_addr, hyp_lab_skip, hyp_lab_3d,
                    hyp_lab_relabel, back_half.sensor, back_half.count, back_half.addr, back_half.fail,
                    back_half.fit_3d, back_half.relabel);

    a_ref_half: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_ref_start |-> (back_held && !back_refined && !back_half.relabel && hyp_ref_sensor == back_half.sensor
                           && hyp_ref_count == back_half.count && hyp_ref_3d == back_half.fit_3d
                           && (!hyp_ref_run || back_half.fail == 2'd0)))
        else $error("hem_hypctl_chk: refinement of sensor %0d count %0d 3-D %0b run %0b, taken as sensor %0d count %0d 3-D %0b fail %0d",
                    hyp_ref_sensor, hyp_ref_count, hyp_ref_3d, hyp_ref_run, back_half.sensor, back_half.count,
                    back_half.fit_3d, back_half.fail);

    a_result_half: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_res_valid |-> (back_held && back_refined && !chk_refining && !back_resulted && !back_half.relabel
                           && hyp_res_sensor == back_half.sensor
                           && hyp_res_accepted == ((back_half.fail == 2'd0) ? back_half.accepted : 13'd0)
                           && hyp_res_az_span == ((back_half.fail == 2'd0) ? back_half.az : 6'd0)
                           && hyp_res_el_span == ((back_half.fail == 2'd0) ? back_half.el : 6'd0)))
        else $error("hem_hypctl_chk: result of sensor %0d accepted %0d spans %0d %0d, taken as sensor %0d accepted %0d spans %0d %0d",
                    hyp_res_sensor, hyp_res_accepted, hyp_res_az_span, hyp_res_el_span, back_half.sensor,
                    back_half.accepted, back_half.az, back_half.el);

    // The overall best of the fit, zero when there is none
    a_best_none: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_ref_start && (!hyp_ref_best_valid || back_half.fail != 2'd0))
            |-> (!hyp_ref_best_valid && hyp_ref_best_vel == 60'd0))
        else $error("hem_hypctl_chk: best hypothesis %0b %h of sensor %0d without a scored hypothesis",
                    hyp_ref_best_valid, hyp_ref_best_vel, hyp_ref_sensor);

    // Relabel passes: every half taken after the vote, labeled against fusion's velocity
    a_relabel_after_velocity: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_lab_start && hyp_lab_relabel) |-> (chk_vote_seen && chk_vel_seen))
        else $error("hem_hypctl_chk: relabel pass started before the relabel velocities");

    a_relabel_velocity: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_lab_start && hyp_lab_relabel) |-> (hyp_lab_sensor < 3'd6 && hyp_lab_vel_valid
                                                && hyp_lab_vel == fus_relabel_vel[hyp_lab_sensor*60+:60]))
        else $error("hem_hypctl_chk: relabel pass of sensor %0d labeled against %0b %h", hyp_lab_sensor,
                    hyp_lab_vel_valid, hyp_lab_vel);

    a_relabel_order: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_lab_start && hyp_lab_relabel && chk_relabel_any) |-> (hyp_lab_sensor > chk_relabel_sensor))
        else $error("hem_hypctl_chk: relabel passes out of sensor order");

    a_relabel_no_fit: assert property (@(posedge clk) disable iff (!rst_n)
        ((fit_held && fit_half.relabel) |-> !hyp_fit_start)
        and ((back_held && back_half.relabel) |-> (!hyp_ref_start && !hyp_res_valid)))
        else $error("hem_hypctl_chk: fit, refinement or result for a relabel pass");

    // A sensor confirms the prior only when the prior is valid and kept
    a_prior_conf: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_ref_start || chk_refining) |-> (!hyp_ref_prior_conf || (reg_prior_valid && !hyp_ref_prior_rej)))
        else $error("hem_hypctl_chk: sensor confirms a prior that is not valid or was rejected");

    // The refiner's and fusion's inputs hold from hyp_ref_start to ref_done, whatever the fit side does
    a_ref_stable: assert property (@(posedge clk) disable iff (!rst_n)
        chk_refining |-> ($stable(hyp_ref_prior_rej) && $stable(hyp_ref_prior_conf) && $stable(hyp_ref_sensor)
                          && $stable(hyp_ref_run) && $stable(hyp_ref_3d) && $stable(hyp_ref_count)
                          && $stable(hyp_ref_vel) && $stable(hyp_ref_fallback) && $stable(hyp_ref_best_valid)
                          && $stable(hyp_ref_best_vel)))
        else $error("hem_hypctl_chk: refiner inputs changed during the refinement");

    // The rejection handed to fusion is the sensor's PRIOR_REJECTED flag
    a_prior_rej_flag: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_res_valid |-> (hyp_res_flags[1] == hyp_ref_prior_rej))
        else $error("hem_hypctl_chk: hyp_ref_prior_rej differs from PRIOR_REJECTED");

    // Hypotheses scored never exceed the budget
    a_budget: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_batch_valid && scr_batch_ready) |-> (chk_scored + 10'(batch_size) <= 10'(reg_budget)))
        else $error("hem_hypctl_chk: budget exceeded");

    // Batches are filled from slot 0 and never empty
    a_batch_shape: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_batch_valid |-> (hyp_batch_mask == 4'b0001 || hyp_batch_mask == 4'b0011
                             || hyp_batch_mask == 4'b0111 || hyp_batch_mask == 4'b1111))
        else $error("hem_hypctl_chk: batch mask not filled from slot 0");

    // Batches only while fitting, never more than two in flight
    a_batch_in_fit: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_batch_valid |-> chk_fitting)
        else $error("hem_hypctl_chk: batch outside a fit");

    a_two_in_flight: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_batch_valid && scr_batch_ready) |-> (chk_in_flight < 3'd2 || scr_res_valid))
        else $error("hem_hypctl_chk: third batch in flight");

    // Every result answers an outstanding batch
    a_result_order: assert property (@(posedge clk) disable iff (!rst_n)
        scr_res_valid |-> (chk_in_flight != 3'd0))
        else $error("hem_hypctl_chk: result without a batch");

    // Nothing in flight when the fit stops
    a_stop_clean: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_fit_stop |-> (chk_in_flight == 3'd0 && !hyp_batch_valid))
        else $error("hem_hypctl_chk: fit stopped with batches in flight");

    // Budget held through the fit
    a_budget_stable: assert property (@(posedge clk) disable iff (!rst_n)
        chk_fitting |-> $stable(reg_budget))
        else $error("hem_hypctl_chk: budget changed during the fit");

    // Solver sends only in a fit and nothing after the marker
    a_solver_in_fit: assert property (@(posedge clk) disable iff (!rst_n)
        slv_hyp_valid |-> (chk_fitting && !hyp_fit_start && !chk_eos_taken))
        else $error("hem_hypctl_chk: hypothesis offered outside a fit or after the marker");

    // Fit parameters hold from start to stop and are those of the half taken
    a_fit_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (chk_fitting && !hyp_fit_stop) |=> ($stable(hyp_fit_sensor) && $stable(hyp_fit_accepted)
                                            && $stable(hyp_fit_3d)))
        else $error("hem_hypctl_chk: fit parameters changed during the fit");

    a_fit_fields: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_fit_start |-> (hyp_fit_sensor == fit_half.sensor && hyp_fit_accepted == fit_half.accepted
                           && hyp_fit_3d == fit_half.fit_3d))
        else $error("hem_hypctl_chk: fit of sensor %0d differs from the half taken", hyp_fit_sensor);

    a_ready_in_fit: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_hyp_ready |-> (chk_fitting || hyp_fit_start))
        else $error("hem_hypctl_chk: hypothesis ready outside a fit");

    // Labeler hand-over, at least four cycles after the fit of the same half stopped
    a_lab_ready: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_lab_start |-> gnd_ready)
        else $error("hem_hypctl_chk: labeling started while gnd_ready is low");

    a_lab_gap: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_lab_start |-> (back_since_stop >= 4'd4))
        else $error("hem_hypctl_chk: labeler started within four cycles of the sensor's stop");

    a_lab_after_result: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_lab_start && !hyp_lab_relabel) |-> back_resulted)
        else $error("hem_hypctl_chk: labeler started before the sensor's result");

    // One result per sensor, in sensor order
    a_result_sensor_order: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_res_valid && chk_any_result && !frm_commit) |-> (hyp_res_sensor > chk_result_sensor))
        else $error("hem_hypctl_chk: results out of sensor order");

    // The batch mask marks exactly the slots filled so far, so the scorer never
    // takes a slot that holds no hypothesis
    a_mask_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        hyp_batch_mask == (4'b1111 >> (3'd4 - bat_fill)))
    else $error("hem_hypctl_chk: batch mask %b does not match fill %0d", hyp_batch_mask, bat_fill);

endmodule

bind hem_hypctl hem_hypctl_inv u_hem_hypctl_inv (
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
    .fit_state          (fit_state),
    .fit_wait           (fit_wait),
    .fit_budget         (fit_budget),
    .que_level          (que_level),
    .que_rd_ptr         (que_rd_ptr),
    .que_wr_ptr         (que_wr_ptr),
    .que_eos_bits       ({que_mem[3][62], que_mem[2][62], que_mem[1][62], que_mem[0][62]}),
    .que_pop            (que_pop),
    .bat_fill           (bat_fill),
    .bat_closed         (bat_closed),
    .bat_eos            (bat_eos),
    .bat_cap            (bat_cap),
    .bat_mask           (bat_mask),
    .bat_dispatched_hyps(bat_dispatched_hyps),
    .bat_dispatched     (bat_dispatched),
    .dec_done           (dec_done),
    .dec_state          (dec_state),
    .dec_slot           (dec_slot),
    .dec_step           (dec_step),
    .dec_stop           (dec_stop),
    .dec_stop_limit     (dec_stop_limit),
    .flt_has_result     (flt_has_result),
    .flt_wr_ptr         (flt_wr_ptr),
    .flt_rd_ptr         (flt_rd_ptr),
    .flt_res_ptr        (flt_res_ptr),
    .end_fit_done       (end_fit_done)
);

bind hem_hypctl hem_hypctl_chk u_hem_hypctl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .frm_commit        (frm_commit),
    .reg_budget        (reg_budget),
    .reg_prior_valid   (reg_prior_valid),
    .reg_mode_3d       (reg_mode_3d),
    .reg_el_span_min   (reg_el_span_min),
    .sto_fit_ready     (sto_fit_ready),
    .sto_fit_sensor    (sto_fit_sensor),
    .sto_fit_count     (sto_fit_count),
    .sto_fit_accepted  (sto_fit_accepted),
    .sto_fit_fail      (sto_fit_fail),
    .sto_fit_label_addr(sto_fit_label_addr),
    .sto_fit_az_span   (sto_fit_az_span),
    .sto_fit_el_span   (sto_fit_el_span),
    .hyp_fit_take      (hyp_fit_take),
    .hyp_fit_release   (hyp_fit_release),
    .hyp_fit_start     (hyp_fit_start),
    .hyp_fit_stop      (hyp_fit_stop),
    .hyp_fit_sensor    (hyp_fit_sensor),
    .hyp_fit_accepted  (hyp_fit_accepted),
    .hyp_fit_3d        (hyp_fit_3d),
    .slv_hyp_valid     (slv_hyp_valid),
    .slv_hyp_eos       (slv_hyp_eos),
    .hyp_hyp_ready     (hyp_hyp_ready),
    .hyp_batch_valid   (hyp_batch_valid),
    .hyp_batch_mask    (hyp_batch_mask),
    .scr_batch_ready   (scr_batch_ready),
    .scr_res_valid     (scr_res_valid),
    .gnd_ready         (gnd_ready),
    .hyp_lab_start     (hyp_lab_start),
    .hyp_lab_sensor    (hyp_lab_sensor),
    .hyp_lab_count     (hyp_lab_count),
    .hyp_lab_label_addr(hyp_lab_label_addr),
    .hyp_lab_skip      (hyp_lab_skip),
    .hyp_lab_vel_valid (hyp_lab_vel_valid),
    .hyp_lab_vel       (hyp_lab_vel),
    .hyp_lab_3d        (hyp_lab_3d),
    .hyp_lab_relabel   (hyp_lab_relabel),
    .fus_vote_valid    (fus_vote_valid),
    .fus_relabel_valid (fus_relabel_valid),
    .fus_relabel_vel   (fus_relabel_vel),
    .hyp_res_valid     (hyp_res_valid),
    .hyp_res_sensor    (hyp_res_sensor),
    .hyp_res_flags     (hyp_res_flags),
    .hyp_res_accepted  (hyp_res_accepted),
    .hyp_res_az_span   (hyp_res_az_span),
    .hyp_res_el_span   (hyp_res_el_span),
    .hyp_ref_start     (hyp_ref_start),
    .hyp_ref_sensor    (hyp_ref_sensor),
    .hyp_ref_run       (hyp_ref_run),
    .hyp_ref_3d        (hyp_ref_3d),
    .hyp_ref_count     (hyp_ref_count),
    .hyp_ref_vel       (hyp_ref_vel),
    .hyp_ref_fallback  (hyp_ref_fallback),
    .hyp_ref_prior_rej (hyp_ref_prior_rej),
    .hyp_ref_prior_conf(hyp_ref_prior_conf),
    .hyp_ref_best_valid(hyp_ref_best_valid),
    .hyp_ref_best_vel  (hyp_ref_best_vel),
    .ref_done          (ref_done),
    .bat_fill          (bat_fill)
);
