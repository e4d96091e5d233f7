// Refiner unit test

`timescale 1ns / 1ps

module hem_refiner_tb;

    localparam int LANES = 16;
    localparam int ENTRY_W = 79;
    localparam int MAX_DET = 4096;
    localparam int FLT_W = 41;
    localparam int CYCLE_LIMIT = 4000000;
    localparam int CASE_LIMIT = 200000;

    logic              clk;
    logic              rst_n;
    logic [13:0]       reg_inlier_thr;
    logic [13:0]       reg_huber;
    logic [15:0]       reg_noise_var;
    logic [12:0]       reg_min_inliers;
    logic              reg_unfold_en;
    logic              reg_prior_valid;
    logic [95:0]       reg_vunamb;
    logic [167:0]      frm_wrap_recip;
    logic              hyp_ref_start;
    logic [2:0]        hyp_ref_sensor;
    logic              hyp_ref_run;
    logic              hyp_ref_3d;
    logic [12:0]       hyp_ref_count;
    logic [59:0]       hyp_ref_vel;
    logic [59:0]       hyp_ref_fallback;
    logic              ref_ready;
    logic              ref_done;
    logic [2:0]        ref_sensor;
    logic              ref_refined;
    logic              ref_usable;
    logic [7:0]        ref_flags;
    logic [59:0]       ref_vel;
    logic [12:0]       ref_inliers;
    logic [31:0]       ref_var;
    logic [2:0]        ref_fixed;
    logic [191:0]      ref_cov;
    logic [245:0]      ref_info;
    logic [122:0]      ref_infovec;
    logic              ref_scan_valid;
    logic [7:0]        ref_scan_row;
    logic              sto_fscan_ready;
    logic              sto_fscan_valid;
    logic [1263:0]     sto_fscan_data;

    typedef struct {
        logic        refined;
        logic        usable;
        logic [7:0]  flags;
        logic [59:0] vel;
        logic [12:0] inliers;
        logic [31:0] var_value;
        logic [2:0]  fixed;
        logic [191:0] cov;
        logic [245:0] info;
        logic [122:0] infovec;
    } result_t;

    logic [ENTRY_W-1:0] store_mem[0:MAX_DET-1];
    logic [12:0]        pass_inliers[1:3];
    logic [47:0]        pass_square[1:3];
    logic [47:0]        pass_normal[1:3][0:5];
    logic [49:0]        pass_gradient[1:3][0:2];
    logic [5:0]         pass_normal_known[1:3];
    logic [2:0]         pass_gradient_known[1:3];
    int                 passes_expected;
    logic [7:0]         row_d1;
    logic [7:0]         row_d2;
    logic               req_d1;
    logic               req_d2;
    logic               stall_mode;
    int                 seed;
    int                 passed;
    int                 failed;
    int                 cycles;
    int                 done_count;
    int                 case_number;

    hem_refiner u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .reg_inlier_thr  (reg_inlier_thr),
        .reg_huber       (reg_huber),
        .reg_noise_var   (reg_noise_var),
        .reg_min_inliers (reg_min_inliers),
        .reg_unfold_en   (reg_unfold_en),
        .reg_prior_valid (reg_prior_valid),
        .reg_vunamb      (reg_vunamb),
        .frm_wrap_recip  (frm_wrap_recip),
        .hyp_ref_start   (hyp_ref_start),
        .hyp_ref_sensor  (hyp_ref_sensor),
        .hyp_ref_run     (hyp_ref_run),
        .hyp_ref_3d      (hyp_ref_3d),
        .hyp_ref_count   (hyp_ref_count),
        .hyp_ref_vel     (hyp_ref_vel),
        .hyp_ref_fallback(hyp_ref_fallback),
        .ref_ready       (ref_ready),
        .ref_done        (ref_done),
        .ref_sensor      (ref_sensor),
        .ref_refined     (ref_refined),
        .ref_usable      (ref_usable),
        .ref_flags       (ref_flags),
        .ref_vel         (ref_vel),
        .ref_inliers     (ref_inliers),
        .ref_var         (ref_var),
        .ref_fixed       (ref_fixed),
        .ref_cov         (ref_cov),
        .ref_info        (ref_info),
        .ref_infovec     (ref_infovec),
        .ref_scan_valid  (ref_scan_valid),
        .ref_scan_row    (ref_scan_row),
        .sto_fscan_ready (sto_fscan_ready),
        .sto_fscan_valid (sto_fscan_valid),
        .sto_fscan_data  (sto_fscan_data)
    );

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

    // Fit scan port of the store, with random-read bubbles
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sto_fscan_ready <= 1'b1;
            req_d1 <= 1'b0;
            req_d2 <= 1'b0;
        end else begin
            sto_fscan_ready <= !stall_mode || ($urandom_range(0, 3) != 0);
            req_d1 <= ref_scan_valid && sto_fscan_ready;
            req_d2 <= req_d1;
            row_d1 <= ref_scan_row;
            row_d2 <= row_d1;
        end
    end

    always @(*) begin
        sto_fscan_valid = req_d2;
        for (int lane = 0; lane < LANES; lane++) begin
            sto_fscan_data[lane*ENTRY_W+:ENTRY_W] = req_d2 ? store_mem[{row_d2, 4'(lane)}] : 'x;
        end
    end

    // Count completions
    always @(posedge clk) begin
        if (rst_n && ref_done) done_count = done_count + 1;
    end

    // Accumulators at the end of every scan
    always @(posedge clk) begin
        if (rst_n && u_dut.ctl_state == 2'd1 && u_dut.scn_finished && passes_expected > 0) begin
            int    pass;
            string field;
            pass = int'(u_dut.ctl_pass);
            field = "";
            if (u_dut.acc_inliers !== pass_inliers[pass]) begin
                field = $sformatf("n %0d, expected %0d", u_dut.acc_inliers, pass_inliers[pass]);
            end else if (u_dut.acc_square !== pass_square[pass]) begin
                field = $sformatf("S %0d, expected %0d", u_dut.acc_square, pass_square[pass]);
            end
            for (int pair = 0; pair < 6 && field == ""; pair++) begin
                if (pass_normal_known[pass][pair] && u_dut.acc_normal[pair*48+:48] !== pass_normal[pass][pair]) begin
                    field = $sformatf("N[%0d] %0d, expected %0d", pair, $signed(u_dut.acc_normal[pair*48+:48]),
                                      $signed(pass_normal[pass][pair]));
                end
            end
            for (int state = 0; state < 3 && field == ""; state++) begin
                if (pass_gradient_known[pass][state] && u_dut.acc_gradient[state*50+:50] !== pass_gradient[pass][state]) begin
                    field = $sformatf("g[%0d] %0d, expected %0d", state, $signed(u_dut.acc_gradient[state*50+:50]),
                                      $signed(pass_gradient[pass][state]));
                end
            end
            if (field != "") begin
                $display("ERROR: case %0d pass %0d: %s", case_number, pass, field);
                failed = failed + 1;
            end else begin
                passed = passed + 1;
            end
        end
    end

    // Report the first field that differs
    task automatic compare(input string name, input result_t e);
        string field;
        field = "";
        if (ref_refined !== e.refined) field = $sformatf("refined %0d, expected %0d", ref_refined, e.refined);
        else if (ref_usable !== e.usable) field = $sformatf("usable %0d, expected %0d", ref_usable, e.usable);
        else if (ref_flags !== e.flags) field = $sformatf("flags %02x, expected %02x", ref_flags, e.flags);
        else if (ref_inliers !== e.inliers) field = $sformatf("inliers %0d, expected %0d", ref_inliers, e.inliers);
        else if (ref_fixed !== e.fixed) field = $sformatf("fixed %0d, expected %0d", ref_fixed, e.fixed);
        else begin
            for (int state = 0; state < 3 && field == ""; state++) begin
                if (ref_vel[state*20+:20] !== e.vel[state*20+:20]) begin
                    field = $sformatf("vel[%0d] %0d, expected %0d", state,
                                      $signed(ref_vel[state*20+:20]), $signed(e.vel[state*20+:20]));
                end
            end
            if (field == "" && ref_var !== e.var_value) field = $sformatf("var %0d, expected %0d", ref_var, e.var_value);
            for (int pair = 0; pair < 6 && field == ""; pair++) begin
                if (ref_info[pair*FLT_W+:FLT_W] !== e.info[pair*FLT_W+:FLT_W]) begin
                    field = $sformatf("info[%0d] %011x, expected %011x", pair,
                                      ref_info[pair*FLT_W+:FLT_W], e.info[pair*FLT_W+:FLT_W]);
                end
            end
            for (int state = 0; state < 3 && field == ""; state++) begin
                if (ref_infovec[state*FLT_W+:FLT_W] !== e.infovec[state*FLT_W+:FLT_W]) begin
                    field = $sformatf("infovec[%0d] %011x, expected %011x", state,
                                      ref_infovec[state*FLT_W+:FLT_W], e.infovec[state*FLT_W+:FLT_W]);
                end
            end
            for (int pair = 0; pair < 6 && field == ""; pair++) begin
                if (ref_cov[pair*32+:32] !== e.cov[pair*32+:32]) begin
                    field = $sformatf("cov[%0d] %08x, expected %08x", pair, ref_cov[pair*32+:32], e.cov[pair*32+:32]);
                end
            end
        end
        if (field != "") begin
            $display("ERROR: case %0d (%s): %s", case_number, name, field);
            failed = failed + 1;
        end else begin
            passed = passed + 1;
        end
    endtask

    initial begin
        int          fd;
        string       token;
        int          number;
        int          sensor;
        int          run;
        int          three_d;
        int          count;
        int          t_value;
        int          huber;
        int          noise_var;
        int          min_inliers;
        int          unfold;
        int          vunamb;
        int          recip;
        int          prior_valid;
        logic [19:0] component;
        logic [78:0] word;
        logic [40:0] value;
        logic [31:0] cov_word;
        result_t     e;
        int          start_cycle;
        int          wait_cycles;
        int          dones_before;
        string       name;
        bit          stale_unknown;

        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        passed = 0;
        failed = 0;
        cycles = 0;
        done_count = 0;
        passes_expected = 0;
        stall_mode = 1'b0;
        rst_n = 1'b0;
        hyp_ref_start = 1'b0;
        hyp_ref_sensor = '0;
        hyp_ref_run = 1'b0;
        hyp_ref_3d = 1'b0;
        hyp_ref_count = '0;
        hyp_ref_vel = '0;
        hyp_ref_fallback = '0;
        reg_inlier_thr = '0;
        reg_huber = '0;
        reg_noise_var = '0;
        reg_min_inliers = '0;
        reg_unfold_en = 1'b0;
        reg_prior_valid = 1'b0;
        reg_vunamb = '0;
        frm_wrap_recip = '0;
        fd = $fopen("refiner_vectors.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: refiner_vectors.txt is missing");
            $fatal(1, "no vectors");
        end
        $display("hem_refiner_tb: seed %0d", seed);
        repeat (4) @(posedge clk);
        rst_n = 1'b1;
        repeat (2) @(posedge clk);

        forever begin
            void'($fscanf(fd, " %s", token));
            if (token != "S") break;
            void'($fscanf(fd, " %d %d %d %d %h %h %h %h %h %d %h %h %d", number, sensor, run, three_d, count,
                          t_value, huber, noise_var, min_inliers, unfold, vunamb, recip, prior_valid));
            reg_prior_valid = (prior_valid != 0);
            case_number = number;
            name = $sformatf("sensor %0d count %0d 3d %0d unfold %0d run %0d", sensor, count, three_d, unfold, run);
            for (int state = 0; state < 3; state++) begin
                void'($fscanf(fd, " %h", component));
                hyp_ref_vel[state*20+:20] = component;
            end
            for (int state = 0; state < 3; state++) begin
                void'($fscanf(fd, " %h", component));
                hyp_ref_fallback[state*20+:20] = component;
            end

            // Load the half, with stale or unknown data past the count
            stale_unknown = ($urandom_range(0, 1) == 1);
            for (int index = 0; index < MAX_DET; index++) begin
                store_mem[index] = stale_unknown ? 'x : {$urandom, $urandom, $urandom};
            end
            for (int index = 0; index < count; index++) begin
                void'($fscanf(fd, " %h", word));
                store_mem[index] = word;
            end

            // Expected accumulators of every pass, then the results
            passes_expected = 0;
            forever begin
                string text;
                void'($fscanf(fd, " %s", token));
                if (token != "P") break;
                passes_expected++;
                void'($fscanf(fd, " %h %h", pass_inliers[passes_expected], pass_square[passes_expected]));
                for (int pair = 0; pair < 6; pair++) begin
                    void'($fscanf(fd, " %s", text));
                    pass_normal_known[passes_expected][pair] = (text != "x");
                    void'($sscanf(text, "%h", pass_normal[passes_expected][pair]));
                end
                for (int state = 0; state < 3; state++) begin
                    void'($fscanf(fd, " %s", text));
                    pass_gradient_known[passes_expected][state] = (text != "x");
                    void'($sscanf(text, "%h", pass_gradient[passes_expected][state]));
                end
            end
            void'($fscanf(fd, " %d %d %h", e.refined, e.usable, e.flags));
            for (int state = 0; state < 3; state++) begin
                void'($fscanf(fd, " %h", component));
                e.vel[state*20+:20] = component;
            end
            void'($fscanf(fd, " %h %h %h", e.inliers, e.var_value, e.fixed));
            for (int pair = 0; pair < 6; pair++) begin
                void'($fscanf(fd, " %h", cov_word));
                e.cov[pair*32+:32] = cov_word;
            end
            for (int pair = 0; pair < 6; pair++) begin
                void'($fscanf(fd, " %h", value));
                e.info[pair*FLT_W+:FLT_W] = value;
            end
            for (int state = 0; state < 3; state++) begin
                void'($fscanf(fd, " %h", value));
                e.infovec[state*FLT_W+:FLT_W] = value;
            end

            // Configuration, other sensors with noise
            reg_inlier_thr = 14'(t_value);
            reg_huber = 14'(huber);
            reg_noise_var = 16'(noise_var);
            reg_min_inliers = 13'(min_inliers);
            reg_unfold_en = unfold[0];
            reg_vunamb = {$urandom, $urandom, $urandom};
            frm_wrap_recip = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
            reg_vunamb[sensor*16+:16] = 16'(vunamb);
            frm_wrap_recip[sensor*28+:28] = 28'(recip);
            stall_mode = ($urandom_range(0, 1) == 1);

            // Hand over and wait for the result
            while (!ref_ready) @(posedge clk);
            repeat ($urandom_range(0, 3)) @(posedge clk);
            @(negedge clk);
            hyp_ref_sensor = 3'(sensor);
            hyp_ref_run = run[0];
            hyp_ref_3d = three_d[0];
            hyp_ref_count = 13'(count);
            hyp_ref_start = 1'b1;
            dones_before = done_count;
            start_cycle = cycles;
            @(negedge clk);
            hyp_ref_start = 1'b0;
            wait_cycles = 0;
            while (!ref_done) begin
                @(posedge clk);
                #0.1;
                wait_cycles++;
                if (wait_cycles > CASE_LIMIT) begin
                    $display("TEST FAILED: case %0d never finished", number);
                    $fatal(1, "no ref_done");
                end
            end
            if (ref_sensor !== 3'(sensor)) begin
                $display("ERROR: case %0d: sensor %0d, expected %0d", number, ref_sensor, sensor);
                failed = failed + 1;
            end
            compare(name, e);
            $display("hem_refiner_tb: case %0d done after %0d cycles (%s)", number, cycles - start_cycle, name);

            // Results hold until the next start
            repeat ($urandom_range(1, 5)) begin
                @(posedge clk);
                #0.1;
                if (ref_done) begin
                    $display("ERROR: case %0d: second ref_done", number);
                    failed = failed + 1;
                end
            end
            compare(name, e);
            hyp_ref_vel = {$urandom, $urandom};
            hyp_ref_fallback = {$urandom, $urandom};
            reg_prior_valid = $urandom_range(0, 1);
        end

        repeat (10) @(posedge clk);
        $display("hem_refiner_tb: %0d checks passed, %0d failed, %0d results", passed, failed, done_count);
        if (failed == 0 && passed > 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
