// Direction-cosine unit test

`timescale 1ns / 1ps

module hem_dcu_tb;

    localparam int CYCLE_LIMIT = 2000000;
    localparam int SETUP_LIMIT = 1000;
    localparam longint BOUND_FRAC = 4 * 1024;

    logic        clk;
    logic        rst_n;
    logic        frm_setup_start;
    logic [95:0] reg_mount_yaw;
    logic [95:0] reg_mount_pitch;
    logic [95:0] reg_mount_roll;
    logic [287:0] cal_corr;
    logic        cal_corr_apply;
    logic [599:0] dcu_cal_geom;
    logic        ing_det_valid;
    logic        ing_det_end;
    logic [ 2:0] ing_det_sensor;
    logic [11:0] ing_det_index;
    logic [15:0] ing_det_az;
    logic [15:0] ing_det_el;
    logic [15:0] ing_det_doppler;
    logic [ 7:0] ing_det_weight;
    logic        ing_det_accepted;
    logic [15:0] ing_det_range;
    logic        dcu_setup_done;
    logic        dcu_ent_valid;
    logic        dcu_ent_end;
    logic [11:0] dcu_ent_index;
    logic [94:0] dcu_ent_data;

    typedef struct {
        bit          is_end;
        logic [11:0] index;
        logic [94:0] entry;
        longint      ref_u[3];
        int          cycle;
    } item_t;

    item_t  expect_queue [$];
    integer seed;
    int     passed;
    int     failed;
    longint cycles;
    int     latency;
    int     entries_seen;
    int     ends_seen;
    longint worst_frac;
    bit     driving_done;
    int     geom_want [6][5];

    hem_dcu u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .frm_setup_start (frm_setup_start),
        .reg_mount_yaw   (reg_mount_yaw),
        .reg_mount_pitch (reg_mount_pitch),
        .reg_mount_roll  (reg_mount_roll),
        .cal_corr        (cal_corr),
        .cal_corr_apply  (cal_corr_apply),
        .ing_det_valid   (ing_det_valid),
        .ing_det_end     (ing_det_end),
        .ing_det_sensor  (ing_det_sensor),
        .ing_det_index   (ing_det_index),
        .ing_det_az      (ing_det_az),
        .ing_det_el      (ing_det_el),
        .ing_det_doppler (ing_det_doppler),
        .ing_det_weight  (ing_det_weight),
        .ing_det_accepted(ing_det_accepted),
        .ing_det_range   (ing_det_range),
        .dcu_setup_done  (dcu_setup_done),
        .dcu_cal_geom    (dcu_cal_geom),
        .dcu_ent_valid   (dcu_ent_valid),
        .dcu_ent_end     (dcu_ent_end),
        .dcu_ent_index   (dcu_ent_index),
        .dcu_ent_data    (dcu_ent_data)
    );

    // Clock and watchdog
    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycles)
    );

    function automatic longint abs_diff(input longint a, input longint b);
        return (a > b) ? a - b : b - a;
    endfunction

    // Compare every output with the next expected item
    always @(posedge clk) begin
        item_t  want;
        longint got_u;
        longint error_frac;
        if (rst_n && (dcu_ent_valid || dcu_ent_end)) begin
            if (dcu_ent_valid && dcu_ent_end) begin
                failed++;
                $display("Error: entry and end marker in the same cycle at %0d", cycles);
            end else if (expect_queue.size() == 0) begin
                failed++;
                $display("Error: unexpected output at cycle %0d", cycles);
            end else begin
                want = expect_queue.pop_front();
                if (latency < 0) latency = cycles - want.cycle;
                if (cycles - want.cycle != latency) begin
                    failed++;
                    $display("Error: latency %0d, earlier %0d", cycles - want.cycle, latency);
                end
                if (want.is_end) begin
                    ends_seen++;
                    if (dcu_ent_end) passed++;
                    else begin
                        failed++;
                        $display("Error: expected end marker, got entry %0d", dcu_ent_index);
                    end
                end else begin
                    entries_seen++;
                    if (dcu_ent_valid && dcu_ent_index === want.index && dcu_ent_data === want.entry) begin
                        passed++;
                    end else begin
                        failed++;
                        if (failed < 20) begin
                            $display("Error: index %0d entry %h, expected index %0d entry %h",
                                     dcu_ent_index, dcu_ent_data, want.index, want.entry);
                        end
                    end
                    for (int k = 0; k < 3; k++) begin
                        got_u = longint'($signed(dcu_ent_data[18*k+:18])) * 1024;
                        error_frac = abs_diff(got_u, want.ref_u[k]);
                        if (error_frac > worst_frac) worst_frac = error_frac;
                    end
                end
            end
        end
    end

    // Load the mount angles, the corrections and the geometry of the angles in use
    task automatic load_mounts();
        int fd;
        int yaw;
        int pitch;
        int roll;
        int corr[3];
        int apply;
        fd = $fopen("mount.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: mount.txt is missing");
            $fatal(1, "no mount.txt");
        end
        for (int s = 0; s < 6; s++) begin
            if ($fscanf(fd, "%d %d %d %d %d %d", yaw, pitch, roll, corr[0], corr[1], corr[2]) != 6) begin
                $display("TEST FAILED: mount.txt line %0d unreadable", s);
                $fatal(1, "bad mount.txt");
            end
            reg_mount_yaw[16*s+:16]   = yaw[15:0];
            reg_mount_pitch[16*s+:16] = pitch[15:0];
            reg_mount_roll[16*s+:16]  = roll[15:0];
            for (int a = 0; a < 3; a++) cal_corr[48*s+16*a+:16] = corr[a][15:0];
        end
        if ($fscanf(fd, "%d", apply) != 1) begin
            $display("TEST FAILED: mount.txt has no apply line");
            $fatal(1, "bad mount.txt");
        end
        cal_corr_apply = apply[0];
        $fclose(fd);
        fd = $fopen("geom.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: geom.txt is missing");
            $fatal(1, "no geom.txt");
        end
        for (int s = 0; s < 6; s++) begin
            if ($fscanf(fd, "%d %d %d %d %d", geom_want[s][0], geom_want[s][1], geom_want[s][2],
                        geom_want[s][3], geom_want[s][4]) != 5) begin
                $display("TEST FAILED: geom.txt line %0d unreadable", s);
                $fatal(1, "bad geom.txt");
            end
        end
        $fclose(fd);
        $display("mounts: corrections %s", cal_corr_apply ? "applied" : "offered unapplied");
    endtask

    // Compare the calibration geometry with the angles in use
    task automatic check_geom(input string when);
        string names[5] = '{"sy", "cy", "r00", "r10", "r20"};
        for (int s = 0; s < 6; s++) begin
            for (int f = 0; f < 5; f++) begin
                if ($signed(dcu_cal_geom[100*s+20*f+:20]) == geom_want[s][f]) begin
                    passed++;
                end else begin
                    failed++;
                    $display("Error: %s, sensor %0d %s is %0d, expected %0d", when, s, names[f],
                             $signed(dcu_cal_geom[100*s+20*f+:20]), geom_want[s][f]);
                end
            end
        end
    endtask

    // Compute the mount matrices
    task automatic run_setup();
        int wait_cycles;
        @(posedge clk);
        frm_setup_start <= 1'b1;
        @(posedge clk);
        frm_setup_start <= 1'b0;
        wait_cycles = 0;
        while (!dcu_setup_done) begin
            @(posedge clk);
            wait_cycles++;
            if (wait_cycles > SETUP_LIMIT) begin
                $display("TEST FAILED: no setup done after %0d cycles", SETUP_LIMIT);
                $fatal(1, "setup");
            end
        end
        $display("setup: mount matrices ready after %0d cycles", wait_cycles);
    endtask

    // Stream the vectors with random bubbles
    task automatic drive_vectors();
        int            fd;
        int            fields;
        int            kind;
        int            sensor;
        int            index;
        int            azimuth;
        int            elevation;
        int            doppler;
        int            weight;
        int            accepted;
        int            distance;
        logic   [95:0] entry;
        longint        ref_x;
        longint        ref_y;
        longint        ref_z;
        item_t         item;
        int            lines;
        fd = $fopen("vectors.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: vectors.txt is missing");
            $fatal(1, "no vectors.txt");
        end
        lines = 0;
        while (!$feof(
            fd
        )) begin
            fields = $fscanf(
                fd,
                "%d %d %d %d %d %d %d %d %d %h %d %d %d\n",
                kind,
                sensor,
                index,
                azimuth,
                elevation,
                doppler,
                weight,
                accepted,
                distance,
                entry,
                ref_x,
                ref_y,
                ref_z
            );
            if (fields <= 0) break;
            if (fields != 13) begin
                failed++;
                $display("Error: vectors.txt line %0d has %0d fields", lines + 1, fields);
                break;
            end
            while (($unsigned(
                $random(seed)
            ) % 8) == 0) begin
                ing_det_valid <= 1'b0;
                ing_det_end   <= 1'b0;
                @(posedge clk);
            end
            ing_det_valid    <= (kind == 0);
            ing_det_end      <= (kind == 1);
            ing_det_sensor   <= sensor[2:0];
            ing_det_index    <= index[11:0];
            ing_det_az       <= azimuth[15:0];
            ing_det_el       <= elevation[15:0];
            ing_det_doppler  <= doppler[15:0];
            ing_det_weight   <= weight[7:0];
            ing_det_accepted <= accepted[0];
            ing_det_range    <= distance[15:0];
            item.is_end = (kind == 1);
            item.index = index[11:0];
            item.entry = entry[94:0];
            item.ref_u[0] = ref_x;
            item.ref_u[1] = ref_y;
            item.ref_u[2] = ref_z;
            item.cycle = cycles;
            expect_queue.push_back(item);
            @(posedge clk);
            lines++;
            if (lines % 100000 == 0)
                $display("drive: %0d vectors sent, %0d passed, %0d failed", lines, passed, failed);
        end
        ing_det_valid <= 1'b0;
        ing_det_end   <= 1'b0;
        $fclose(fd);
        $display("drive: %0d vectors sent", lines);
    endtask

    initial begin
        passed       = 0;
        failed       = 0;
        latency      = -1;
        entries_seen = 0;
        ends_seen    = 0;
        worst_frac   = 0;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        $display("hem_dcu_tb: seed %0d", seed);
        rst_n            = 1'b0;
        frm_setup_start  = 1'b0;
        ing_det_valid    = 1'b0;
        ing_det_end      = 1'b0;
        ing_det_sensor   = '0;
        ing_det_index    = '0;
        ing_det_az       = '0;
        ing_det_el       = '0;
        ing_det_doppler  = '0;
        ing_det_weight   = '0;
        ing_det_accepted = 1'b0;
        ing_det_range    = '0;
        reg_mount_yaw    = '0;
        reg_mount_pitch  = '0;
        reg_mount_roll   = '0;
        cal_corr         = '0;
        cal_corr_apply   = 1'b0;
        load_mounts();
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);

        run_setup();
        check_geom("after setup");
        drive_vectors();
        repeat (100) @(posedge clk);
        check_geom("after the detections");

        if (expect_queue.size() != 0) begin
            failed++;
            $display("Error: %0d expected outputs never came", expect_queue.size());
        end
        $display("entries: %0d, end markers: %0d, latency %0d cycles", entries_seen, ends_seen,
                 latency);
        $display(
            "accuracy: worst vehicle-frame cosine error %0d.%03d LSB against float64 (bound 4 LSB)",
            worst_frac / 1024, (worst_frac % 1024) * 1000 / 1024);
        if (worst_frac > BOUND_FRAC) begin
            failed++;
            $display("Error: worst cosine error above the bound");
        end
        $display("%0d passed, %0d failed", passed, failed);
        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
