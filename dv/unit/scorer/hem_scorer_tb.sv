// Scorer unit test

`timescale 1ns / 1ps

module hem_scorer_tb;

    localparam int LANES = 16;
    localparam int ENTRY_W = 79;
    localparam int MAX_DET = 4096;
    localparam int CYCLE_LIMIT = 2000000;

    logic            clk;
    logic            rst_n;
    logic [13:0]     reg_inlier_thr;
    logic            reg_unfold_en;
    logic [95:0]     reg_vunamb;
    logic [167:0]    frm_wrap_recip;
    logic            hyp_batch_valid;
    logic [239:0]    hyp_batch_vel;
    logic [3:0]      hyp_batch_mask;
    logic [12:0]     hyp_batch_count;
    logic [2:0]      hyp_batch_sensor;
    logic            scr_batch_ready;
    logic            scr_scan_valid;
    logic [7:0]      scr_scan_row;
    logic            sto_fscan_ready;
    logic            sto_fscan_valid;
    logic [1263:0]   sto_fscan_data;
    logic            scr_res_valid;
    logic [191:0]    scr_res_cost;
    logic [51:0]     scr_res_inliers;

    typedef struct {
        logic [3:0]   mask;
        logic [239:0] vel;
        logic [191:0] cost;
        logic [51:0]  inliers;
    } batch_t;

    batch_t             send_queue[$];
    batch_t             expect_queue[$];
    logic               fast_mode;
    logic               batch_fire;
    int                 seed;
    int                 passed;
    int                 failed;
    longint             cycles;
    int                 group_count;
    int                 first_request;
    int                 last_request;
    int                 requests;

    hem_scorer u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .reg_inlier_thr  (reg_inlier_thr),
        .reg_unfold_en   (reg_unfold_en),
        .reg_vunamb      (reg_vunamb),
        .frm_wrap_recip  (frm_wrap_recip),
        .hyp_batch_valid (hyp_batch_valid),
        .hyp_batch_vel   (hyp_batch_vel),
        .hyp_batch_mask  (hyp_batch_mask),
        .hyp_batch_count (hyp_batch_count),
        .hyp_batch_sensor(hyp_batch_sensor),
        .scr_batch_ready (scr_batch_ready),
        .scr_scan_valid  (scr_scan_valid),
        .scr_scan_row    (scr_scan_row),
        .sto_fscan_ready (sto_fscan_ready),
        .sto_fscan_valid (sto_fscan_valid),
        .sto_fscan_data  (sto_fscan_data),
        .scr_res_valid   (scr_res_valid),
        .scr_res_cost    (scr_res_cost),
        .scr_res_inliers (scr_res_inliers)
    );

    // Clock and watchdog
    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycles)
    );

    // Fit scan port of the store, with random-read bubbles
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sto_fscan_ready <= 1'b1;
        end else begin
            sto_fscan_ready <= fast_mode || ($urandom_range(0, 4) != 0);
        end
    end

    hem_tb_scan #(
        .LANES  (LANES),
        .ENTRY_W(ENTRY_W)
    ) u_store (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(scr_scan_valid && sto_fscan_ready),
        .row    (scr_scan_row),
        .valid  (sto_fscan_valid),
        .data   (sto_fscan_data)
    );

    // Request timing of back-to-back batches
    always @(posedge clk) begin
        if (rst_n && scr_scan_valid && sto_fscan_ready) begin
            if (requests == 0) first_request = cycles;
            last_request = cycles;
            requests = requests + 1;
        end
    end

    // Batch driver with random gaps
    initial begin
        hyp_batch_valid = 1'b0;
        forever begin
            @(negedge clk);
            if (batch_fire) begin
                void'(send_queue.pop_front());
                hyp_batch_valid = 1'b0;
            end
            if (!hyp_batch_valid && send_queue.size() > 0 && (fast_mode || $urandom_range(0, 2) == 0)) begin
                hyp_batch_valid = 1'b1;
                hyp_batch_vel = send_queue[0].vel;
                hyp_batch_mask = send_queue[0].mask;
            end
        end
    end

    always @(posedge clk) batch_fire <= hyp_batch_valid && scr_batch_ready;

    // Payload stability while the scorer stalls the batch
    always @(posedge clk) begin
        if (hyp_batch_valid && !scr_batch_ready && send_queue.size() > 0) begin
            if (hyp_batch_vel !== send_queue[0].vel) begin
                $display("ERROR: driver changed a stalled batch");
                failed = failed + 1;
            end
        end
    end

    // Compare results in batch order
    always @(posedge clk) begin
        if (rst_n && scr_res_valid) begin
            batch_t e;
            if (expect_queue.size() == 0) begin
                $display("ERROR: result with no batch outstanding");
                failed = failed + 1;
            end else begin
                e = expect_queue.pop_front();
                if (scr_res_cost !== e.cost || scr_res_inliers !== e.inliers) begin
                    failed = failed + 1;
                    for (int slot = 0; slot < 4; slot++) begin
                        $display("ERROR: list %0d slot %0d cost %0d inliers %0d, expected %0d and %0d",
                                 group_count, slot, scr_res_cost[slot*48+:48], scr_res_inliers[slot*13+:13],
                                 e.cost[slot*48+:48], e.inliers[slot*13+:13]);
                    end
                end else begin
                    passed = passed + 1;
                end
            end
        end
    end

    initial begin
        int        fd;
        string     token;
        int        sensor;
        int        count;
        int        vunamb;
        int        recip;
        int        batches;
        int        fast;
        int        rows;
        int        t_value;
        int        unfold;
        logic [78:0] word;
        batch_t    b;
        logic [19:0] component;
        logic [47:0] cost;
        logic [12:0] inliers;

        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        passed = 0;
        failed = 0;
        group_count = 0;
        fast_mode = 1'b0;
        rst_n = 1'b0;
        reg_vunamb = '0;
        frm_wrap_recip = '0;
        hyp_batch_count = '0;
        hyp_batch_sensor = '0;
        fd = $fopen("scorer_vectors.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: scorer_vectors.txt is missing");
            $fatal(1, "no vectors");
        end
        void'($fscanf(fd, " %s %h %d", token, t_value, unfold));
        reg_inlier_thr = 14'(t_value);
        reg_unfold_en = unfold[0];
        $display("hem_scorer_tb: seed %0d, T %0d, unfold %0d", seed, t_value, unfold);
        repeat (4) @(posedge clk);
        rst_n = 1'b1;
        repeat (2) @(posedge clk);

        forever begin
            void'($fscanf(fd, " %s", token));
            if (token != "G") break;
            void'($fscanf(fd, " %d %h %h %h %h %d", sensor, count, vunamb, recip, batches, fast));

            // Load the half, with stale data past the count
            for (int index = 0; index < MAX_DET; index++) begin
                u_store.mem[index] = {$urandom, $urandom, $urandom};
            end
            for (int index = 0; index < count; index++) begin
                void'($fscanf(fd, " %h", word));
                u_store.mem[index] = word;
            end
            reg_vunamb = {$urandom, $urandom, $urandom};
            frm_wrap_recip = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
            reg_vunamb[sensor*16+:16] = 16'(vunamb);
            frm_wrap_recip[sensor*28+:28] = 28'(recip);
            hyp_batch_sensor = 3'(sensor);
            hyp_batch_count = 13'(count);
            fast_mode = fast[0];
            requests = 0;

            // Queue the batches of this list
            for (int batch = 0; batch < batches; batch++) begin
                void'($fscanf(fd, " %s %h", token, b.mask));
                for (int slot = 0; slot < 12; slot++) begin
                    void'($fscanf(fd, " %h", component));
                    b.vel[slot*20+:20] = component;
                end
                for (int slot = 0; slot < 4; slot++) begin
                    void'($fscanf(fd, " %h %h", cost, inliers));
                    b.cost[slot*48+:48] = cost;
                    b.inliers[slot*13+:13] = inliers;
                end
                send_queue.push_back(b);
                expect_queue.push_back(b);
            end

            // Wait for every result of the list
            while (expect_queue.size() > 0) @(posedge clk);
            rows = batches * ((count + 15) / 16);
            if (fast_mode && rows > 0) begin
                if (requests != rows || last_request - first_request != rows - 1) begin
                    $display("ERROR: %0d rows took %0d request cycles", rows, last_request - first_request + 1);
                    failed = failed + 1;
                end else begin
                    passed = passed + 1;
                end
            end
            $display("list %0d: count %0d, %0d batches, %0d passed, %0d failed so far",
                     group_count, count, batches, passed, failed);
            group_count = group_count + 1;
            repeat ($urandom_range(1, 20)) @(posedge clk);
        end
        $fclose(fd);

        repeat (40) @(posedge clk);
        $display("%0d passed, %0d failed", passed, failed);
        if (failed == 0 && group_count > 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
