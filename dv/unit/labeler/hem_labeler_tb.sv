// Labeler unit test

`timescale 1ns / 1ps

module hem_labeler_tb;

    localparam int LANES = 16;
    localparam int ENTRY_W = 95;
    localparam int MAX_DET = 4096;
    localparam int CYCLE_LIMIT = 2000000;

    logic          clk;
    logic          rst_n;
    logic [13:0]   reg_inlier_thr;
    logic [13:0]   reg_move_thr;
    logic          reg_unfold_en;
    logic [95:0]   reg_vunamb;
    logic [167:0]  frm_wrap_recip;
    logic          gnd_lab_start;
    logic [2:0]    gnd_lab_sensor;
    logic [12:0]   gnd_lab_count;
    logic [39:0]   gnd_lab_label_addr;
    logic          gnd_lab_skip;
    logic          gnd_lab_vel_valid;
    logic [59:0]   gnd_lab_vel;
    logic [53:0]   gnd_lab_plane;
    logic          gnd_lab_ground_valid;
    logic [31:0]   gnd_lab_band;
    logic [31:0]   gnd_lab_window;
    logic          lab_ready;
    logic          lab_done;
    logic          lab_scan_valid;
    logic [7:0]    lab_scan_row;
    logic          sto_lscan_valid;
    logic [1519:0] sto_lscan_data;
    logic          lab_wr_start;
    logic [2:0]    lab_wr_sensor;
    logic [39:0]   lab_wr_addr;
    logic [12:0]   lab_wr_count;
    logic          lab_beat_valid;
    logic [127:0]  lab_beat_data;
    logic          dma_lbl_ready;

    logic [31:0]        expect_label[0:MAX_DET-1];
    int                 seed;
    int                 passed;
    int                 failed;
    longint             cycles;
    int                 job_count;
    int                 ground_labels;
    int                 beats_seen;
    int                 starts_seen;
    int                 dones_seen;
    int                 last_beat_cycle;
    int                 ready_pressure;
    logic [2:0]         job_sensor;
    logic [39:0]        job_address;

    hem_labeler u_dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .reg_inlier_thr    (reg_inlier_thr),
        .reg_move_thr      (reg_move_thr),
        .reg_unfold_en     (reg_unfold_en),
        .reg_vunamb        (reg_vunamb),
        .frm_wrap_recip    (frm_wrap_recip),
        .gnd_lab_start     (gnd_lab_start),
        .gnd_lab_sensor    (gnd_lab_sensor),
        .gnd_lab_count     (gnd_lab_count),
        .gnd_lab_label_addr(gnd_lab_label_addr),
        .gnd_lab_skip      (gnd_lab_skip),
        .gnd_lab_vel_valid (gnd_lab_vel_valid),
        .gnd_lab_vel       (gnd_lab_vel),
        .gnd_lab_plane     (gnd_lab_plane),
        .gnd_lab_ground_valid(gnd_lab_ground_valid),
        .gnd_lab_band      (gnd_lab_band),
        .gnd_lab_window    (gnd_lab_window),
        .lab_ready         (lab_ready),
        .lab_done          (lab_done),
        .lab_scan_valid    (lab_scan_valid),
        .lab_scan_row      (lab_scan_row),
        .sto_lscan_valid   (sto_lscan_valid),
        .sto_lscan_data    (sto_lscan_data),
        .lab_wr_start      (lab_wr_start),
        .lab_wr_sensor     (lab_wr_sensor),
        .lab_wr_addr       (lab_wr_addr),
        .lab_wr_count      (lab_wr_count),
        .lab_beat_valid    (lab_beat_valid),
        .lab_beat_data     (lab_beat_data),
        .dma_lbl_ready     (dma_lbl_ready)
    );

    // Clock and watchdog
    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycles)
    );

    // Label scan port of the store
    hem_tb_scan #(
        .LANES  (LANES),
        .ENTRY_W(ENTRY_W)
    ) u_store (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(lab_scan_valid),
        .row    (lab_scan_row),
        .valid  (sto_lscan_valid),
        .data   (sto_lscan_data)
    );

    // Write side of the DMA with random back-pressure
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dma_lbl_ready <= 1'b0;
        else dma_lbl_ready <= ($urandom_range(0, 99) >= ready_pressure);
    end

    // Check every beat against the expected labels
    always @(posedge clk) begin
        if (rst_n && lab_beat_valid && dma_lbl_ready) begin
            if (starts_seen != 1) begin
                $display("ERROR: beat before lab_wr_start");
                failed = failed + 1;
            end
            for (int slot = 0; slot < 4; slot++) begin
                int index;
                logic [31:0] expected;
                index = 4 * beats_seen + slot;
                expected = (index < gnd_lab_count) ? expect_label[index] : 32'd0;
                if (lab_beat_data[32*slot+:32] !== expected) begin
                    failed = failed + 1;
                    if (failed < 20)
                        $display("ERROR: sensor job %0d label %0d is %08h, expected %08h",
                                 job_count, index, lab_beat_data[32*slot+:32], expected);
                end else if (index < gnd_lab_count) begin
                    passed = passed + 1;
                    if (expected[2]) ground_labels = ground_labels + 1;
                end
            end
            beats_seen = beats_seen + 1;
            last_beat_cycle = cycles;
        end
        if (rst_n && lab_wr_start) begin
            starts_seen = starts_seen + 1;
            if (lab_wr_sensor !== job_sensor || lab_wr_addr !== job_address
                || lab_wr_count !== gnd_lab_count) begin
                $display("ERROR: lab_wr_start with sensor %0d address %h count %0d", lab_wr_sensor,
                         lab_wr_addr, lab_wr_count);
                failed = failed + 1;
            end
        end
        if (rst_n && lab_done) begin
            dones_seen = dones_seen + 1;
            if (beats_seen > 0 && last_beat_cycle >= cycles) begin
                $display("ERROR: lab_done in the cycle of the last beat");
                failed = failed + 1;
            end
        end
    end

    initial begin
        int          fd;
        string       token;
        int          sensor;
        int          count;
        int          vunamb;
        int          recip;
        int          skip;
        int          vel_valid;
        logic [19:0] component;
        logic [39:0] address;
        int          t_value;
        int          move_value;
        int          unfold;
        int          beats;
        logic [94:0] word;
        int          ground_valid;
        logic [17:0] plane_h;
        logic [17:0] plane_a;
        logic [17:0] plane_b;
        int          band_slope;
        int          band_floor;
        int          range_lo;
        int          range_hi;
        logic [31:0] label;

        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        passed = 0;
        failed = 0;
        job_count = 0;
        ground_labels = 0;
        ready_pressure = 20;
        rst_n = 1'b0;
        gnd_lab_start = 1'b0;
        gnd_lab_skip = 1'b0;
        gnd_lab_count = '0;
        gnd_lab_ground_valid = 1'b0;
        gnd_lab_plane = '0;
        gnd_lab_band = '0;
        gnd_lab_window = '0;
        reg_vunamb = '0;
        frm_wrap_recip = '0;
        fd = $fopen("labeler_vectors.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: labeler_vectors.txt is missing");
            $fatal(1, "no vectors");
        end
        void'($fscanf(fd, " %s %h %h %d", token, t_value, move_value, unfold));
        reg_inlier_thr = 14'(t_value);
        reg_move_thr = 14'(move_value);
        reg_unfold_en = unfold[0];
        $display("hem_labeler_tb: seed %0d, T %0d, T_MOVE %0d, unfold %0d", seed, t_value, move_value, unfold);
        repeat (4) @(posedge clk);
        rst_n = 1'b1;
        repeat (2) @(posedge clk);

        forever begin
            void'($fscanf(fd, " %s", token));
            if (token != "J") break;
            void'($fscanf(fd, " %d %h %h %h %d %d", sensor, count, vunamb, recip, skip, vel_valid));
            for (int slot = 0; slot < 3; slot++) begin
                void'($fscanf(fd, " %h", component));
                gnd_lab_vel[slot*20+:20] = component;
            end
            void'($fscanf(fd, " %h", address));
            void'($fscanf(fd, " %d %h %h %h %h %h %h %h", ground_valid, plane_h, plane_a, plane_b, band_slope,
                          band_floor, range_lo, range_hi));

            // Load the half, with stale data past the count
            for (int index = 0; index < MAX_DET; index++) begin
                u_store.mem[index] = {$urandom, $urandom, $urandom};
            end
            for (int index = 0; index < count; index++) begin
                void'($fscanf(fd, " %h %h", word, label));
                u_store.mem[index] = word;
                expect_label[index] = label;
            end
            reg_vunamb = {$urandom, $urandom, $urandom};
            frm_wrap_recip = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
            reg_vunamb[sensor*16+:16] = 16'(vunamb);
            frm_wrap_recip[sensor*28+:28] = 28'(recip);
            ready_pressure = $urandom_range(0, 3) * 25;
            beats_seen = 0;
            starts_seen = 0;
            dones_seen = 0;

            // Start the sensor when the labeler is ready
            @(negedge clk);
            while (!lab_ready) @(negedge clk);
            gnd_lab_start = 1'b1;
            gnd_lab_sensor = 3'(sensor);
            gnd_lab_count = 13'(count);
            gnd_lab_label_addr = address;
            job_sensor = 3'(sensor);
            job_address = address;
            gnd_lab_skip = skip[0];
            gnd_lab_vel_valid = vel_valid[0];
            gnd_lab_ground_valid = ground_valid[0];
            gnd_lab_plane = {plane_b, plane_a, plane_h};
            gnd_lab_band = {16'(band_floor), 16'(band_slope)};
            gnd_lab_window = {16'(range_hi), 16'(range_lo)};
            @(negedge clk);
            gnd_lab_start = 1'b0;
            gnd_lab_sensor = 3'($urandom);
            gnd_lab_label_addr = {$urandom, $urandom};
            gnd_lab_vel = {$urandom, $urandom};
            gnd_lab_plane = {$urandom, $urandom};
            gnd_lab_band = $urandom;
            gnd_lab_window = $urandom;
            gnd_lab_ground_valid = 1'($urandom);
            while (dones_seen == 0) @(negedge clk);
            repeat ($urandom_range(0, 6)) @(negedge clk);

            // Whole job accounted for
            beats = (skip != 0) ? 0 : (count + 3) / 4;
            if (beats_seen != beats || starts_seen != (beats > 0 ? 1 : 0) || dones_seen != 1) begin
                $display("ERROR: job %0d count %0d skip %0d: %0d beats, %0d starts, %0d dones",
                         job_count, count, skip, beats_seen, starts_seen, dones_seen);
                failed = failed + 1;
            end
            $display("sensor job %0d: count %0d, skip %0d, velocity %0d, plane %0d, %0d beats, %0d passed, %0d failed so far",
                     job_count, count, skip, vel_valid, ground_valid, beats_seen, passed, failed);
            job_count = job_count + 1;
        end
        $fclose(fd);

        repeat (20) @(posedge clk);
        $display("%0d passed (%0d with GROUND), %0d failed", passed, ground_labels, failed);
        if (failed == 0 && job_count > 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
