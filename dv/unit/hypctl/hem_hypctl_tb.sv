// Hypothesis controller unit test

`timescale 1ns / 1ps

module hem_hypctl_tb;

    localparam int MAX_HYPS = 1024;
    localparam int CYCLE_LIMIT = 3000000;

    logic         clk;
    logic         rst_n;
    logic         frm_commit;
    logic         reg_mode_3d;
    logic         reg_early_stop_en;
    logic         reg_prior_valid;
    logic [8:0]   reg_budget;
    logic [7:0]   reg_prior_reject;
    logic [7:0]   reg_low_cons;
    logic [12:0]  reg_min_inliers;
    logic [5:0]   reg_az_span_min;
    logic [5:0]   reg_el_span_min;
    logic         sto_fit_ready;
    logic [2:0]   sto_fit_sensor;
    logic [12:0]  sto_fit_count;
    logic [12:0]  sto_fit_accepted;
    logic [1:0]   sto_fit_fail;
    logic [39:0]  sto_fit_label_addr;
    logic [5:0]   sto_fit_az_span;
    logic [5:0]   sto_fit_el_span;
    logic         hyp_fit_take;
    logic         hyp_fit_release;
    logic         hyp_fit_start;
    logic         hyp_fit_stop;
    logic [2:0]   hyp_fit_sensor;
    logic [12:0]  hyp_fit_accepted;
    logic         hyp_fit_3d;
    logic         slv_hyp_valid;
    logic [59:0]  slv_hyp_vel;
    logic         slv_hyp_tag;
    logic         slv_hyp_set_first;
    logic         slv_hyp_eos;
    logic         hyp_hyp_ready;
    logic [59:0]  slv_prior_vel;
    logic         hyp_batch_valid;
    logic [239:0] hyp_batch_vel;
    logic [3:0]   hyp_batch_mask;
    logic [12:0]  hyp_batch_count;
    logic [2:0]   hyp_batch_sensor;
    logic         scr_batch_ready;
    logic         scr_res_valid;
    logic [191:0] scr_res_cost;
    logic [51:0]  scr_res_inliers;
    logic         gnd_ready;
    logic         hyp_lab_start;
    logic [2:0]   hyp_lab_sensor;
    logic [12:0]  hyp_lab_count;
    logic [39:0]  hyp_lab_label_addr;
    logic         hyp_lab_skip;
    logic         hyp_lab_vel_valid;
    logic [59:0]  hyp_lab_vel;
    logic         hyp_lab_3d;
    logic         hyp_res_valid;
    logic [2:0]   hyp_res_sensor;
    logic [7:0]   hyp_res_flags;
    logic [12:0]  hyp_res_inliers;
    logic [12:0]  hyp_res_accepted;
    logic [8:0]   hyp_res_hyps;
    logic [10:0]  hyp_res_sets;
    logic [59:0]  hyp_res_vel;
    logic [5:0]   hyp_res_az_span;
    logic [5:0]   hyp_res_el_span;
    logic         ref_ready;
    logic         ref_done;
    logic         ref_refined;
    logic [7:0]   ref_flags;
    logic [59:0]  ref_vel;
    logic         hyp_ref_start;
    logic [2:0]   hyp_ref_sensor;
    logic         hyp_ref_run;
    logic         hyp_ref_3d;
    logic [12:0]  hyp_ref_count;
    logic [59:0]  hyp_ref_vel;
    logic [59:0]  hyp_ref_fallback;
    logic         hyp_ref_prior_rej;
    logic         hyp_ref_prior_conf;
    logic         hyp_ref_best_valid;
    logic [59:0]  hyp_ref_best_vel;
    logic         fus_vote_valid;
    logic         fus_relabel_valid;
    logic [359:0] fus_relabel_vel;
    logic         hyp_lab_relabel;

    typedef struct {
        int          sensor;
        int          count;
        int          accepted;
        int          fail;
        int          az;
        int          el;
        logic [39:0] addr;
        logic [59:0] vp;
        int          length;
        logic [59:0] vel[MAX_HYPS];
        bit          tag[MAX_HYPS];
        bit          first[MAX_HYPS];
        logic [47:0] cost[MAX_HYPS];
        logic [12:0] inliers[MAX_HYPS];
        logic [7:0]  x_flags;
        int          x_inliers;
        int          x_accepted;
        int          x_hyps;
        int          x_sets;
        logic [59:0] x_vel;
        bit          x_lab_valid;
        logic [59:0] x_lab_vel;
        int          x_az;
        int          x_el;
        bit          x_skip;
        bit          x_3d;
        bit          y_run;
        logic [7:0]  y_flags;
        logic [59:0] y_vel;
        logic [59:0] y_fallback;
        bit          y_prior_rej;
        bit          y_prior_conf;
        bit          y_best_valid;
        logic [59:0] y_best_vel;
        bit          relabel;
    } sensor_t;

    typedef struct {
        logic [191:0] cost;
        logic [51:0]  inliers;
        int           due;
    } result_t;

    sensor_t store_queue[$];
    sensor_t fit_queue[$];
    sensor_t res_queue[$];
    sensor_t lab_queue[$];
    sensor_t ref_queue[$];
    sensor_t rel_queue[$];
    sensor_t rel_pending[$];
    logic [5:0]   vote_out;
    logic [359:0] vote_vel;
    int      frame_sensors;
    int      refs_seen;
    int      relabels_seen;
    int      vote_due;
    int      relabel_due;
    int      early_relabels;
    bit      vote_sent;
    bit      relabel_sent;
    sensor_t refining;
    int      ref_busy;
    sensor_t fitting;
    bit      fitting_valid;
    result_t result_queue[$];
    int      dispatched_queue[$];
    int      seed;
    int      passed;
    int      failed;
    int      cycles;
    int      labs_seen;
    int      next_index;
    int      dispatched;
    int      sent;
    int      start_cycle;
    int      lab_busy;
    sensor_t taken;
    bit      taken_valid;
    bit      refining_valid;
    int      refining_hold;
    int      halves_used;
    int      takes;
    int      releases;
    int      overlap_cycles;

    hem_hypctl u_dut (.*);

    // Clock and watchdog
    initial clk = 1'b0;
    always #1.389 clk = ~clk;

    always @(posedge clk) begin
        cycles <= cycles + 1;
        if (cycles > CYCLE_LIMIT) begin
            $display("TEST FAILED: watchdog at %0d cycles", cycles);
            $fatal(1, "watchdog");
        end
    end

    task automatic check(input bit ok, input string what);
        if (ok) passed = passed + 1;
        else begin
            failed = failed + 1;
            $display("ERROR: %s", what);
        end
    endtask

    // Store: offer two halves in load order, FITTING from the take to the release and REFINING
    // from the release until the labeler model takes them
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sto_fit_ready <= 1'b0;
            taken_valid = 1'b0;
            refining_valid = 1'b0;
            halves_used = 0;
            takes = 0;
            releases = 0;
        end else begin
            if (hyp_fit_release) begin
                check(taken_valid && !refining_valid && !hyp_fit_take,
                      $sformatf("release of sensor %0d with a half FITTING %0b and REFINING %0b", taken.sensor,
                                taken_valid, refining_valid));
                taken_valid = 1'b0;
                refining_valid = 1'b1;
                releases = releases + 1;

                // Show no metadata once the half is released
                sto_fit_sensor     <= 3'($urandom);
                sto_fit_count      <= 13'($urandom);
                sto_fit_accepted   <= 13'($urandom);
                sto_fit_fail       <= 2'($urandom);
                sto_fit_label_addr <= {$urandom, $urandom};
                sto_fit_az_span    <= 6'($urandom);
                sto_fit_el_span    <= 6'($urandom);
            end
            if (hyp_fit_take) begin
                check(sto_fit_ready && !taken_valid, "take without a ready half");
                sto_fit_ready <= 1'b0;
                check(store_queue[0].relabel == vote_sent, "half taken as a relabel pass before the vote");
                if (store_queue[0].fail == 0 && !store_queue[0].relabel) fit_queue.push_back(store_queue[0]);
                taken = store_queue.pop_front();
                taken_valid = 1'b1;
                takes = takes + 1;
            end else if (!sto_fit_ready && !taken_valid && halves_used < 2 && store_queue.size() > 0
                         && $urandom_range(0, 3) == 0) begin
                sto_fit_ready      <= 1'b1;
                halves_used = halves_used + 1;
                sto_fit_sensor     <= 3'(store_queue[0].sensor);
                sto_fit_count      <= 13'(store_queue[0].count);
                sto_fit_accepted   <= 13'(store_queue[0].accepted);
                sto_fit_fail       <= 2'(store_queue[0].fail);
                sto_fit_label_addr <= store_queue[0].addr;
                sto_fit_az_span    <= 6'(store_queue[0].az);
                sto_fit_el_span    <= 6'(store_queue[0].el);
            end
        end
    end

    // Solver: the sensor's hypotheses, then the end-of-supply marker
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_hyp_valid <= 1'b0;
            fitting_valid <= 1'b0;
            slv_prior_vel <= 'x;
        end else begin
            if (hyp_fit_start) begin
                check(fit_queue.size() > 0, "fit started with no sensor to fit");
                fitting = fit_queue.pop_front();
                fitting_valid <= 1'b1;
                check(hyp_fit_sensor == 3'(fitting.sensor) && hyp_fit_accepted == 13'(fitting.accepted)
                      && hyp_fit_3d == fitting.x_3d, $sformatf("fit start fields of sensor %0d", fitting.sensor));
                sent = 0;
                next_index = 0;
                dispatched = 0;
                start_cycle = cycles;
                slv_hyp_valid <= 1'b0;
            end else if (hyp_fit_stop) begin
                dispatched_queue.push_back(dispatched);
                fitting_valid <= 1'b0;
                slv_hyp_valid <= 1'b0;
                slv_prior_vel <= 'x;
            end else if (fitting_valid) begin
                if (cycles - start_cycle >= 15) slv_prior_vel <= fitting.vp;
                if (slv_hyp_valid && hyp_hyp_ready) begin
                    sent = sent + 1;
                    slv_hyp_valid <= 1'b0;
                end
                if ((!slv_hyp_valid || hyp_hyp_ready) && sent <= fitting.length
                    && cycles - start_cycle > 3 && $urandom_range(0, 2) == 0) begin
                    slv_hyp_valid <= 1'b1;
                    slv_hyp_eos <= (sent == fitting.length);
                    slv_hyp_vel <= (sent < fitting.length) ? fitting.vel[sent] : 'x;
                    slv_hyp_tag <= (sent < fitting.length) ? fitting.tag[sent] : 1'bx;
                    slv_hyp_set_first <= (sent < fitting.length) ? fitting.first[sent] : 1'bx;
                end
            end
        end
    end

    // Scorer: look up each hypothesis by its index, return results in order
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            scr_batch_ready <= 1'b0;
            scr_res_valid <= 1'b0;
        end else begin
            scr_batch_ready <= $urandom_range(0, 3) != 0;
            scr_res_valid <= 1'b0;
            if (hyp_batch_valid && scr_batch_ready) begin
                result_t r;
                int size;
                size = 0;
                for (int slot = 0; slot < 4; slot++) size += hyp_batch_mask[slot];
                check(hyp_batch_mask == 4'((1 << size) - 1), "batch not filled from slot 0");
                check(hyp_batch_count == 13'(fitting.count) && hyp_batch_sensor == 3'(fitting.sensor),
                      "batch count or sensor");
                r.cost = '0;
                r.inliers = '0;
                for (int slot = 0; slot < size; slot++) begin
                    if (next_index >= fitting.length || hyp_batch_vel[slot*60+:60] !== fitting.vel[next_index]) begin
                        check(0, $sformatf("sensor %0d batch slot %0d holds the wrong hypothesis", fitting.sensor, slot));
                    end
                    if (next_index < MAX_HYPS) begin
                        r.cost[slot*48+:48] = fitting.cost[next_index];
                        r.inliers[slot*13+:13] = fitting.inliers[next_index];
                    end
                    next_index = next_index + 1;
                end
                dispatched = dispatched + size;
                r.due = cycles + $urandom_range(1, 40);
                result_queue.push_back(r);
            end
            if (result_queue.size() > 0 && result_queue[0].due <= cycles) begin
                result_t r;
                r = result_queue.pop_front();
                scr_res_valid <= 1'b1;
                scr_res_cost <= r.cost;
                scr_res_inliers <= r.inliers;
            end
        end
    end

    // Ground unit and labeler: busy for a while after every start
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            gnd_ready <= 1'b1;
            lab_busy = 0;
            refining_hold = 0;
        end else begin
            if (hyp_lab_start) begin
                check(refining_valid, "labeling start without a REFINING half");
                lab_busy = $urandom_range(1, 60);

                // Take the half at once, or hold it a while as the ground unit does
                refining_hold = $urandom_range(0, 1) ? $urandom_range(1, lab_busy) : 0;
                if (refining_hold == 0) refining_valid = 1'b0;
            end
            if (hyp_lab_start && hyp_lab_relabel) begin
                sensor_t e;
                check(gnd_ready, "labeling start while the ground unit or labeler is not ready");
                check(rel_queue.size() > 0 && labs_seen >= frame_sensors && relabel_sent,
                      $sformatf("relabel start with %0d passes due, %0d of %0d sensors labeled, velocities %0b",
                                rel_queue.size(), labs_seen, frame_sensors, relabel_sent));
                if (rel_queue.size() > 0) begin
                    e = rel_queue.pop_front();
                    check(hyp_lab_sensor == 3'(e.sensor) && hyp_lab_count == 13'(e.count)
                          && hyp_lab_label_addr == e.addr && hyp_lab_skip == e.x_skip && hyp_lab_3d == e.x_3d
                          && hyp_lab_vel_valid && hyp_lab_vel == e.x_lab_vel,
                          $sformatf("relabel start of sensor %0d: sensor %0d count %0d skip %0b 3-D %0b vel %0b %h",
                                    e.sensor, hyp_lab_sensor, hyp_lab_count, hyp_lab_skip, hyp_lab_3d,
                                    hyp_lab_vel_valid, hyp_lab_vel));
                end
                relabels_seen = relabels_seen + 1;
                gnd_ready <= 1'b0;
            end else if (hyp_lab_start) begin
                sensor_t e;
                check(gnd_ready, "labeling start while the ground unit or labeler is not ready");
                check(lab_queue.size() > 0, "labeler start with no sensor result");
                e = lab_queue.pop_front();
                check(hyp_lab_sensor == 3'(e.sensor) && hyp_lab_count == 13'(e.count)
                      && hyp_lab_label_addr == e.addr && hyp_lab_skip == e.x_skip,
                      $sformatf("labeler start fields of sensor %0d", e.sensor));
                if (!e.x_skip) begin
                    check(hyp_lab_vel_valid == e.x_lab_valid
                          && (!e.x_lab_valid || hyp_lab_vel == e.x_lab_vel),
                          $sformatf("labeling velocity of sensor %0d: %0b %h, expected %0b %h", e.sensor,
                                    hyp_lab_vel_valid, hyp_lab_vel, e.x_lab_valid, e.x_lab_vel));
                    check(hyp_lab_3d == e.x_3d, $sformatf("labeling mode of sensor %0d: %0b, expected %0b",
                                                           e.sensor, hyp_lab_3d, e.x_3d));
                end
                labs_seen = labs_seen + 1;
                gnd_ready <= 1'b0;
            end else if (lab_busy > 0) begin
                lab_busy = lab_busy - 1;
                if (refining_hold > 0) begin
                    refining_hold = refining_hold - 1;
                    if (refining_hold == 0) refining_valid = 1'b0;
                end
                if (lab_busy == 0) begin
                    gnd_ready <= 1'b1;
                    halves_used = halves_used - 1;
                end
            end else begin
                gnd_ready <= $urandom_range(0, 9) != 0;
            end
        end
    end

    // Refiner: busy for a while after every start, then the prepared answer
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ref_ready <= 1'b1;
            ref_done <= 1'b0;
            ref_refined <= 1'b0;
            ref_flags <= '0;
            ref_vel <= '0;
            ref_busy = 0;
        end else begin
            ref_done <= 1'b0;
            if (hyp_ref_start) begin
                check(ref_ready && ref_busy == 0 && ref_queue.size() > 0 && refining_valid,
                      "refiner start while not ready, unexpected or without a REFINING half");
                refining = ref_queue.pop_front();
                check(hyp_ref_sensor == 3'(refining.sensor) && hyp_ref_run == refining.y_run
                      && (!refining.y_run || (hyp_ref_3d == refining.x_3d && hyp_ref_count == 13'(refining.count)
                                             && hyp_ref_vel == refining.x_vel
                                             && hyp_ref_fallback == refining.y_fallback)),
                      $sformatf("refiner start fields of sensor %0d: run %0b 3d %0b count %0d vel %h fallback %h",
                                refining.sensor, hyp_ref_run, hyp_ref_3d, hyp_ref_count, hyp_ref_vel,
                                hyp_ref_fallback));
                check(hyp_ref_prior_rej == refining.y_prior_rej && hyp_ref_prior_conf == refining.y_prior_conf,
                      $sformatf("prior vote of sensor %0d: rejected %0b confirmed %0b, expected %0b %0b",
                                refining.sensor, hyp_ref_prior_rej, hyp_ref_prior_conf, refining.y_prior_rej,
                                refining.y_prior_conf));
                check(hyp_ref_best_valid == refining.y_best_valid && hyp_ref_best_vel == refining.y_best_vel,
                      $sformatf("best hypothesis of sensor %0d: %0b %h, expected %0b %h", refining.sensor,
                                hyp_ref_best_valid, hyp_ref_best_vel, refining.y_best_valid, refining.y_best_vel));
                ref_ready <= 1'b0;

                // Take 100 to 1,500 cycles in one refinement of three, so that the next fit runs beside it
                ref_busy = ($urandom_range(0, 2) == 0) ? $urandom_range(100, 1500) : $urandom_range(1, 80);
            end else if (ref_busy > 0) begin
                check($stable(hyp_ref_run) && $stable(hyp_ref_vel) && $stable(hyp_ref_fallback)
                      && $stable(hyp_ref_count) && $stable(hyp_ref_3d) && $stable(hyp_ref_sensor)
                      && $stable(hyp_ref_prior_rej) && $stable(hyp_ref_prior_conf)
                      && $stable(hyp_ref_best_valid) && $stable(hyp_ref_best_vel),
                      "refiner inputs changed before done");
                ref_busy = ref_busy - 1;
                if (ref_busy == 0) begin
                    refs_seen = refs_seen + 1;
                    ref_ready <= 1'b1;
                    ref_done <= 1'b1;
                    ref_refined <= refining.y_run;
                    ref_flags <= refining.y_flags;
                    ref_vel <= refining.y_vel;
                end
            end
        end
    end

    // Results, once per sensor in order
    always @(posedge clk) begin
        if (rst_n && hyp_res_valid) begin
            sensor_t e;
            check(res_queue.size() > 0, "result with no sensor due");
            e = res_queue.pop_front();
            lab_queue.push_back(e);
            check(hyp_res_sensor == 3'(e.sensor) && hyp_res_flags == e.x_flags
                  && hyp_res_inliers == 13'(e.x_inliers) && hyp_res_accepted == 13'(e.x_accepted)
                  && hyp_res_hyps == 9'(e.x_hyps) && hyp_res_sets == 11'(e.x_sets)
                  && hyp_res_vel == e.x_vel && hyp_res_az_span == 6'(e.x_az)
                  && hyp_res_el_span == 6'(e.x_el),
                  $sformatf({"sensor %0d result flags %h inliers %0d accepted %0d hyps %0d sets %0d vel %h spans %0d %0d, ",
                             "expected %h %0d %0d %0d %0d %h %0d %0d"},
                            e.sensor, hyp_res_flags, hyp_res_inliers, hyp_res_accepted, hyp_res_hyps,
                            hyp_res_sets, hyp_res_vel, hyp_res_az_span, hyp_res_el_span, e.x_flags,
                            e.x_inliers, e.x_accepted, e.x_hyps, e.x_sets, e.x_vel, e.x_az, e.x_el));
            if (e.fail == 0) begin
                int sent_hyps;
                sent_hyps = (dispatched_queue.size() > 0) ? dispatched_queue.pop_front() : -1;
                check(sent_hyps == e.x_hyps, $sformatf("sensor %0d: %0d hypotheses sent to the scorer, expected %0d",
                                                       e.sensor, sent_hyps, e.x_hyps));
            end
        end
    end

    // Fusion: the vote 3 cycles after the last sensor's ref_done, the relabel velocities after the solve
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_vote_valid <= 1'b0;
            fus_relabel_valid <= 1'b0;
            fus_relabel_vel <= '0;
        end else begin
            fus_vote_valid <= 1'b0;
            fus_relabel_valid <= 1'b0;
            if (frm_commit) begin
                fus_relabel_vel <= '0;
            end else if (frame_sensors > 0 && refs_seen == frame_sensors && !vote_sent) begin
                // Set the pulse two cycles after the one that sees ref_done, so that it is seen in the third
                if (vote_due < 0) begin
                    if (ref_done) vote_due = cycles + 2;
                end else if (cycles >= vote_due) begin
                    fus_vote_valid <= 1'b1;
                    vote_sent = 1'b1;
                end
            end else if (fus_vote_valid) begin
                // Load the relabel halves only once the controller has the vote
                foreach (rel_pending[index]) begin
                    store_queue.push_back(rel_pending[index]);
                    rel_queue.push_back(rel_pending[index]);
                end
                rel_pending.delete();

                // Send the velocities soon, or late enough for a relabel half to be taken before them
                relabel_due = cycles + (($urandom_range(0, 1) == 0) ? $urandom_range(1, 8)
                                                                   : $urandom_range(300, 2000));
            end else if (vote_sent && !relabel_sent && cycles >= relabel_due) begin
                fus_relabel_valid <= 1'b1;
                fus_relabel_vel <= vote_vel;
                relabel_sent = 1'b1;
            end
        end
    end

    // Count the relabel halves taken between the vote and the relabel velocities
    always @(posedge clk) begin
        if (rst_n && hyp_fit_take && vote_sent && !relabel_sent) early_relabels <= early_relabels + 1;
    end

    // Count the cycles in which a fit runs beside a refinement
    always @(posedge clk) begin
        if (rst_n && fitting_valid && ref_busy > 0) overlap_cycles <= overlap_cycles + 1;
    end

    // A sensor's own result never carries the relabel flag
    always @(posedge clk) begin
        if (rst_n && hyp_res_valid) check(!hyp_lab_relabel, "relabel flag on a sensor's result");
    end

    function automatic logic [59:0] read_vel(input int fd);
        logic [19:0] c0;
        logic [19:0] c1;
        logic [19:0] c2;
        void'($fscanf(fd, " %h %h %h", c0, c1, c2));
        return {c2, c1, c0};
    endfunction

    initial begin
        int      fd;
        string   token;
        int      mode_3d;
        int      early_stop;
        int      prior_valid;
        int      budget;
        int      prior_reject;
        int      low_cons;
        int      min_inliers;
        int      az_min;
        int      el_min;
        int      frame;
        int      sensors;
        int      relabels;
        int      value;
        sensor_t s;

        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        passed = 0;
        failed = 0;
        cycles = 0;
        labs_seen = 0;
        relabels_seen = 0;
        refs_seen = 0;
        overlap_cycles = 0;
        early_relabels = 0;
        frame_sensors = 0;
        vote_sent = 1'b0;
        relabel_sent = 1'b1;
        vote_due = -1;
        frame = 0;
        rst_n = 1'b0;
        frm_commit = 1'b0;
        fd = $fopen("hypctl_vectors.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: hypctl_vectors.txt is missing");
            $fatal(1, "no vectors");
        end
        $display("hem_hypctl_tb: seed %0d", seed);
        repeat (4) @(posedge clk);
        rst_n = 1'b1;
        repeat (2) @(posedge clk);

        forever begin
            void'($fscanf(fd, " %s", token));
            if (token != "F") break;
            void'($fscanf(fd, " %d %d %d %d %d %d %d %d %d", mode_3d, early_stop, prior_valid, budget,
                          prior_reject, low_cons, min_inliers, az_min, el_min));

            // Commit the frame configuration
            @(negedge clk);
            frm_commit = 1'b1;
            @(negedge clk);
            frm_commit = 1'b0;
            reg_mode_3d = mode_3d[0];
            reg_early_stop_en = early_stop[0];
            reg_prior_valid = prior_valid[0];
            reg_budget = 9'(budget);
            reg_prior_reject = 8'(prior_reject);
            reg_low_cons = 8'(low_cons);
            reg_min_inliers = 13'(min_inliers);
            reg_az_span_min = 6'(az_min);
            reg_el_span_min = 6'(el_min);

            // Queue the frame's sensors
            sensors = 0;
            forever begin
                void'($fscanf(fd, " %s", token));
                if (token != "S") break;
                void'($fscanf(fd, " %d %h %h %d %d %d %h %d", s.sensor, s.count, s.accepted, s.fail, s.az,
                              s.el, s.addr, s.length));
                s.vp = read_vel(fd);
                if (s.length > MAX_HYPS) begin
                    $fatal(1, "sensor %0d stream of %0d hypotheses exceeds the testbench's %0d", s.sensor, s.length,
                           MAX_HYPS);
                end
                for (int index = 0; index < s.length; index++) begin
                    s.vel[index] = read_vel(fd);
                    void'($fscanf(fd, " %d %d %h %h", s.tag[index], s.first[index], s.cost[index], s.inliers[index]));
                end
                void'($fscanf(fd, " %s %d %h", token, value, s.y_flags));
                s.y_run = value[0];
                s.y_vel = read_vel(fd);
                s.y_fallback = read_vel(fd);
                void'($fscanf(fd, " %d %d %d", s.y_prior_rej, s.y_prior_conf, value));
                s.y_best_valid = value[0];
                s.y_best_vel = read_vel(fd);
                void'($fscanf(fd, " %s %h %h %h %h %h", token, s.x_flags, s.x_inliers, s.x_accepted, s.x_hyps, s.x_sets));
                s.x_vel = read_vel(fd);
                void'($fscanf(fd, " %d", value));
                s.x_lab_valid = value[0];
                s.x_lab_vel = read_vel(fd);
                void'($fscanf(fd, " %d %d %d %d", s.x_az, s.x_el, value, s.x_3d));
                s.x_skip = value[0];
                s.relabel = 1'b0;
                store_queue.push_back(s);
                res_queue.push_back(s);
                ref_queue.push_back(s);
                sensors = sensors + 1;
            end

            // Vote and the relabel halves behind it
            if (token != "V") $fatal(1, "expected the vote of the frame, got '%s'", token);
            void'($fscanf(fd, " %h", vote_out));
            for (int index = 0; index < 6; index++) vote_vel[index*60+:60] = read_vel(fd);
            forever begin
                void'($fscanf(fd, " %s", token));
                if (token != "R") break;
                void'($fscanf(fd, " %d %h %d %d %d %h %d %d", s.sensor, s.count, s.fail, s.az, s.el, s.addr,
                              s.x_3d, value));
                s.x_skip = value[0];
                s.x_lab_vel = read_vel(fd);
                s.x_lab_valid = 1'b1;
                s.accepted = s.count;
                s.length = 0;
                s.relabel = 1'b1;
                check(vote_out[s.sensor] && s.x_lab_vel == vote_vel[s.sensor*60+:60], "relabel vector outside the vote");
                rel_pending.push_back(s);
            end
            relabels = rel_pending.size();
            frame_sensors = sensors;
            refs_seen = 0;
            vote_sent = 1'b0;
            relabel_sent = 1'b0;
            vote_due = -1;

            // Wait for every sensor of the frame to reach the labeler
            while (labs_seen < sensors || relabels_seen < relabels || !relabel_sent) @(posedge clk);
            repeat (80) @(posedge clk);
            check(relabels_seen == relabels && rel_queue.size() == 0 && store_queue.size() == 0,
                  $sformatf("frame %0d: %0d relabel passes labeled, %0d expected", frame, relabels_seen, relabels));
            check(takes == releases && takes == sensors + relabels && !taken_valid && !refining_valid,
                  $sformatf("frame %0d: %0d halves taken, %0d released, %0d expected", frame, takes, releases,
                            sensors + relabels));
            takes = 0;
            releases = 0;
            labs_seen = 0;
            relabels_seen = 0;
            frame_sensors = 0;
            $display("frame %0d: %0d sensors, %0d relabel passes, budget %0d, early stop %0d, prior %0d, 3-D %0d, %0d passed, %0d failed so far",
                     frame, sensors, relabels, budget, early_stop, prior_valid, mode_3d, passed, failed);
            frame = frame + 1;
        end
        $fclose(fd);

        repeat (20) @(posedge clk);
        $display("hem_hypctl_tb: %0d cycles of a fit beside a refinement", overlap_cycles);
        $display("hem_hypctl_tb: %0d relabel halves taken before their velocities", early_relabels);
        check(overlap_cycles > 0, "no fit ran beside a refinement");
        check(early_relabels > 0, "no relabel half was taken before its velocities");
        $display("%0d passed, %0d failed", passed, failed);
        if (failed == 0 && frame > 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
