// Detection store unit test

`timescale 1ns / 1ps

module hem_store_tb;

    localparam int CYCLE_LIMIT = 400000;
    localparam int LANES = 16;
    localparam int FIT_W = 79;
    localparam int ENT_W = 95;
    localparam int MAX_SENSORS = 6;
    localparam int REFINE_PASSES = 3;

    `include "hem_states.vh"

    logic          clk;
    logic          rst_n;
    logic          frm_commit;
    logic          dma_load_start;
    logic          dcu_ent_valid;
    logic          dcu_ent_end;
    logic [  11:0] dcu_ent_index;
    logic [  94:0] dcu_ent_data;
    logic          ing_cmp_valid;
    logic [  10:0] ing_cmp_addr;
    logic [  38:0] ing_cmp_data;
    logic [   2:0] ing_meta_sensor;
    logic [  12:0] ing_meta_count;
    logic [  12:0] ing_meta_accepted;
    logic [   1:0] ing_meta_fail;
    logic [  39:0] ing_meta_label_addr;
    logic [   5:0] ing_meta_az_span;
    logic [   5:0] ing_meta_el_span;
    logic          hyp_fit_take;
    logic          hyp_fit_release;
    logic          gnd_half_take;
    logic          gnd_lab_start;
    logic          lab_done;
    logic          scr_scan_valid;
    logic [   7:0] scr_scan_row;
    logic          smp_rd_valid;
    logic [  11:0] smp_rd_index;
    logic          smp_cmp_valid;
    logic [  10:0] smp_cmp_addr;
    logic          ref_scan_valid;
    logic [   7:0] ref_scan_row;
    logic          lab_scan_valid;
    logic [   7:0] lab_scan_row;
    logic          gnd_scan_valid;
    logic [   7:0] gnd_scan_row;
    logic          sto_load_ready;
    logic          sto_fit_ready;
    logic [   2:0] sto_fit_sensor;
    logic [  12:0] sto_fit_count;
    logic [  12:0] sto_fit_accepted;
    logic [   1:0] sto_fit_fail;
    logic [  39:0] sto_fit_label_addr;
    logic [   5:0] sto_fit_az_span;
    logic [   5:0] sto_fit_el_span;
    logic          sto_fscan_ready;
    logic          sto_fscan_valid;
    logic [1263:0] sto_fscan_data;
    logic          sto_rd_valid;
    logic [  78:0] sto_rd_data;
    logic          sto_cmp_valid;
    logic [  38:0] sto_cmp_data;
    logic          sto_rscan_valid;
    logic [1263:0] sto_rscan_data;
    logic          sto_lscan_valid;
    logic [1519:0] sto_lscan_data;
    logic          sto_gscan_valid;
    logic [1519:0] sto_gscan_data;
    logic [   5:0] sto_half_state;

    typedef struct {
        int sensor;
        int key;
        int cycle;
    } request_t;

    // Model of what was loaded, per sensor of the running frame
    logic     [94:0] model_entry    [MAX_SENSORS] [4096];
    logic     [38:0] model_cmp      [MAX_SENSORS] [2048];
    int              model_count    [MAX_SENSORS];
    int              model_words    [MAX_SENSORS];
    logic     [82:0] model_meta     [MAX_SENSORS];

    request_t        fscan_q        [          $];
    request_t        rscan_q        [          $];
    request_t        rd_q           [          $];
    request_t        cmp_q          [          $];
    request_t        lscan_q        [          $];
    request_t        gscan_q        [          $];

    integer          seed;
    int              passed;
    int              failed;
    longint          cycles;
    int              sensor_count;
    int              bubbles;
    int              fit_sensor_now;
    int              ref_sensor_now;
    int              lab_sensor_now;
    int              lab_pending;
    bit              lab_busy;
    int              fscan_accepts;
    int              rd_stalls;
    int              rscan_accepts;
    int              rscan_beside_fscan;
    int              rscan_beside_read;
    int              ground_frames;
    bit              ground_frame;
    bit              ground_take    [MAX_SENSORS];
    bit              handed         [MAX_SENSORS];
    bit              fitted         [MAX_SENSORS];
    bit              refined        [MAX_SENSORS];
    bit              wait_next      [MAX_SENSORS];
    bit              taken          [MAX_SENSORS];
    bit              released       [MAX_SENSORS];
    bit              fit_scanning;
    bit              gnd_holding;
    int              gnd_sensor_now;
    int              gscan_accepts;
    int              gscan_strays;
    int              range_checks;

    hem_store u_dut (.*);

    // Clock and watchdog
    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycles)
    );

    function automatic int draw(input int range);
        return $unsigned($random(seed)) % range;
    endfunction

    function automatic logic [2:0] half_state(input int half);
        return sto_half_state[3*half+:3];
    endfunction

    task automatic check(input bit ok, input string what);
        if (ok) passed++;
        else begin
            failed++;
            $display("Error: %s at cycle %0d", what, cycles);
        end
    endtask

    // Compare a row with the model, lanes of lane_w bits (the fit side's lanes drop the range)
    task automatic check_scan(ref request_t queue[$], input logic [LANES*ENT_W-1:0] data, input int lane_w,
                              input string port);
        request_t         req;
        int               index;
        logic [ENT_W-1:0] mask;
        if (queue.size() == 0) begin
            check(0, $sformatf("%s scan answer without request", port));
            return;
        end
        req  = queue.pop_front();
        mask = (lane_w == ENT_W) ? '1 : ENT_W'((96'd1 << lane_w) - 96'd1);
        check(cycles == req.cycle + 2, $sformatf("%s scan answer timing", port));
        for (int lane = 0; lane < LANES; lane++) begin
            index = req.key * LANES + lane;
            if (index < model_count[req.sensor]) begin
                check((ENT_W'(data >> (lane * lane_w)) & mask) === (model_entry[req.sensor][index] & mask),
                      $sformatf("%s scan sensor %0d entry %0d", port, req.sensor, index));
                if (lane_w == ENT_W) range_checks++;
            end
        end
    endtask

    // Record accepted requests and check the answers two cycles later
    always @(posedge clk) begin
        request_t req;
        if (rst_n) begin
            if (scr_scan_valid && sto_fscan_ready) begin
                fscan_q.push_back('{fit_sensor_now, scr_scan_row, cycles});
                fscan_accepts++;
            end
            if (scr_scan_valid && !sto_fscan_ready) rd_stalls++;
            if (smp_rd_valid) rd_q.push_back('{fit_sensor_now, smp_rd_index, cycles});
            if (smp_cmp_valid) cmp_q.push_back('{fit_sensor_now, smp_cmp_addr, cycles});
            if (ref_scan_valid) begin
                rscan_q.push_back('{ref_sensor_now, ref_scan_row, cycles});
                rscan_accepts++;
                if (scr_scan_valid && sto_fscan_ready) rscan_beside_fscan++;
                if (smp_rd_valid) rscan_beside_read++;
            end
            if (lab_scan_valid) lscan_q.push_back('{lab_sensor_now, lab_scan_row, cycles});
            if (gnd_scan_valid && (half_state(0) == HALF_GROUND || half_state(1) == HALF_GROUND)) begin
                gscan_q.push_back('{gnd_sensor_now, gnd_scan_row, cycles});
                gscan_accepts++;
            end else if (gnd_scan_valid) begin
                gscan_strays++;
            end

            if (sto_fscan_valid) check_scan(fscan_q, (LANES * ENT_W)'(sto_fscan_data), FIT_W, "fit");
            if (sto_rscan_valid) check_scan(rscan_q, (LANES * ENT_W)'(sto_rscan_data), FIT_W, "refine");
            if (sto_lscan_valid) check_scan(lscan_q, sto_lscan_data, ENT_W, "label");
            if (sto_gscan_valid) check_scan(gscan_q, sto_gscan_data, ENT_W, "ground");
            if (sto_rd_valid) begin
                if (rd_q.size() == 0) check(0, "random read answer without request");
                else begin
                    req = rd_q.pop_front();
                    check(cycles == req.cycle + 2, "random read answer timing");
                    check(sto_rd_data === model_entry[req.sensor][req.key][FIT_W-1:0], $sformatf(
                          "random read sensor %0d entry %0d", req.sensor, req.key));
                end
            end
            if (sto_cmp_valid) begin
                if (cmp_q.size() == 0) check(0, "compaction answer without request");
                else begin
                    req = cmp_q.pop_front();
                    check(cycles == req.cycle + 2, "compaction answer timing");
                    check(sto_cmp_data === model_cmp[req.sensor][req.key], $sformatf(
                          "compaction read sensor %0d word %0d", req.sensor, req.key));
                end
            end
        end
    end

    // Request rows 0 to rows - 1 in order, with bubbles
    // Driven at the falling edge with blocking writes, since a ref argument takes no nonblocking write.
    task automatic scan_rows(ref logic valid, ref logic [7:0] row, input int rows);
        int next_row;
        next_row = 0;
        while (next_row < rows) begin
            valid = (draw(100) >= bubbles);
            row   = 8'(next_row);
            @(posedge clk);
            if (valid) next_row++;
            @(negedge clk);
        end
        valid = 1'b0;
    endtask

    // Pass sensor s to the labeler once it is free
    task automatic start_labeling(input int s);
        while (lab_busy) @(negedge clk);
        lab_pending = s;
        gnd_lab_start <= 1'b1;
        @(negedge clk);
        gnd_lab_start <= 1'b0;
        lab_busy = 1'b1;
        check(half_state(s % 2) == HALF_LABELING, $sformatf("half %0d LABELING after label start", s % 2));
    endtask

    // Ingest side: load every sensor of the frame in order
    task automatic load_frame();
        int count;
        int accepted;
        int words;
        int next_word;
        for (int s = 0; s < sensor_count; s++) begin
            case (s)
                0:       count = 4096;
                1:       count = 0;
                2:       count = 17;
                3:       count = 300 + draw(300);
                default: count = 1 + draw(600);
            endcase
            accepted = (count == 0) ? 0 : draw(count + 1);
            words = (accepted + 1) / 2;
            model_count[s] = count;
            model_words[s] = words;
            for (int i = 0; i < count; i++) begin
                model_entry[s][i] = {$random(seed), $random(seed), $random(seed)};
            end
            for (int w = 0; w < words; w++) begin
                model_cmp[s][w] = {15'd0, 24'($random(seed))};
            end
            model_meta[s] = {
                3'(s),
                13'(count),
                13'(accepted),
                2'(draw(3)),
                40'({$random(seed), $random(seed)}),
                6'(draw(64)),
                6'(draw(64))
            };

            while (!sto_load_ready) @(negedge clk);
            check(half_state(s % 2) == HALF_EMPTY, "next half EMPTY at load start");
            dma_load_start <= 1'b1;
            @(negedge clk);
            dma_load_start <= 1'b0;
            check(half_state(s % 2) == HALF_LOADING, $sformatf("half %0d LOADING after load start", s % 2));
            check(!sto_load_ready, "load not ready while LOADING");

            // Entries in index order, compaction words alongside
            next_word = 0;
            for (int i = 0; i < count || next_word < words;) begin
                dcu_ent_valid <= 1'b0;
                ing_cmp_valid <= 1'b0;
                if (draw(100) >= bubbles) begin
                    if (i < count) begin
                        dcu_ent_valid <= 1'b1;
                        dcu_ent_index <= 12'(i);
                        dcu_ent_data  <= model_entry[s][i];
                        i++;
                    end
                    if (next_word < words && draw(2) == 0) begin
                        ing_cmp_valid <= 1'b1;
                        ing_cmp_addr  <= 11'(next_word);
                        ing_cmp_data  <= model_cmp[s][next_word];
                        next_word++;
                    end
                end
                @(negedge clk);
            end
            dcu_ent_valid <= 1'b0;
            ing_cmp_valid <= 1'b0;
            {ing_meta_sensor, ing_meta_count, ing_meta_accepted, ing_meta_fail, ing_meta_label_addr,
             ing_meta_az_span, ing_meta_el_span} <= model_meta[s];
            repeat (draw(3)) @(negedge clk);
            dcu_ent_end <= 1'b1;
            @(negedge clk);
            dcu_ent_end <= 1'b0;
            repeat (2) @(negedge clk);
            check(half_state(s % 2) inside {HALF_READY, HALF_FITTING, HALF_REFINING}, $sformatf(
                  "half %0d READY after the end marker", s % 2));
            $display("load: sensor %0d, %0d entries, %0d compaction words, %0d passed, %0d failed",
                     s, count, words, passed, failed);
        end
    endtask

    // Fit side: scans with random and compaction reads in between, then the release
    // A sensor that is not fitted is taken and released without reads, as a missing
    // sensor or a relabel pass is.
    task automatic fit_frame();
        int rows;
        int next_row;
        for (int s = 0; s < sensor_count; s++) begin
            while (!sto_fit_ready) @(negedge clk);
            check(sto_fit_sensor == 3'(s), $sformatf("fit sensor %0d shown", s));
            check(
                {sto_fit_sensor, sto_fit_count, sto_fit_accepted, sto_fit_fail, sto_fit_label_addr,
                   sto_fit_az_span, sto_fit_el_span} == model_meta[s],
                $sformatf("metadata of sensor %0d", s));
            fit_sensor_now = s;
            hyp_fit_take <= 1'b1;
            @(negedge clk);
            hyp_fit_take <= 1'b0;
            taken[s] = 1'b1;
            check(half_state(s % 2) == HALF_FITTING, $sformatf("half %0d FITTING after take", s % 2));
            check({sto_fit_sensor, sto_fit_count} == model_meta[s][82:67],
                  "metadata kept while FITTING");

            // Two scan passes, the second with heavy random reads
            rows = (model_count[s] + LANES - 1) / LANES;
            fit_scanning = fitted[s] && rows > 0;
            for (int pass = 0; pass < (fitted[s] ? 2 : 0); pass++) begin
                next_row = 0;
                while (next_row < rows) begin
                    smp_rd_valid   <= (model_count[s] > 0) && (draw(100) < (pass == 0 ? 20 : 60));
                    smp_rd_index   <= 12'(draw(model_count[s] > 0 ? model_count[s] : 1));
                    smp_cmp_valid  <= (model_words[s] > 0) && (draw(100) < 30);
                    smp_cmp_addr   <= 11'(draw(model_words[s] > 0 ? model_words[s] : 1));
                    scr_scan_valid <= (draw(100) >= bubbles);
                    scr_scan_row   <= 8'(next_row);
                    @(posedge clk);
                    if (scr_scan_valid && sto_fscan_ready) next_row++;
                    @(negedge clk);
                end
                scr_scan_valid <= 1'b0;
                smp_rd_valid   <= 1'b0;
                smp_cmp_valid  <= 1'b0;
                @(negedge clk);
            end
            fit_scanning = 1'b0;

            // Release the half once the refiner has handed on the one before
            repeat (draw(4)) @(negedge clk);
            while (half_state(0) == HALF_REFINING || half_state(1) == HALF_REFINING) @(negedge clk);
            hyp_fit_release <= 1'b1;
            @(negedge clk);
            hyp_fit_release <= 1'b0;
            released[s] = 1'b1;
            check(half_state(s % 2) == HALF_REFINING, $sformatf("half %0d REFINING after release", s % 2));
            check(!sto_fit_ready || sto_fit_sensor == 3'(s + 1), "next sensor shown after release");
            $display("fit: sensor %0d, %0d rows %0d times, %0d passed, %0d failed", s, rows,
                     fitted[s] ? 2 : 0, passed, failed);
        end
    endtask

    // Refiner: scan the REFINING half, then hand it to the ground unit or the labeler
    // Some refinements wait for the next take and scan on until its fit scans end, so that
    // they run beside the scorer and the random reads of the other half.
    task automatic refine_frame();
        int rows;
        int passes;
        for (int s = 0; s < sensor_count; s++) begin
            while (!released[s]) @(negedge clk);
            if (wait_next[s] && s + 1 < sensor_count) begin
                while (!taken[s+1]) @(negedge clk);
            end
            ref_sensor_now = s;
            rows = (model_count[s] + LANES - 1) / LANES;
            passes = 0;
            while (refined[s] && rows > 0 && (passes < REFINE_PASSES || (wait_next[s] && fit_scanning))) begin
                scan_rows(ref_scan_valid, ref_scan_row, rows);
                passes++;
            end
            check(half_state(s % 2) == HALF_REFINING, $sformatf("half %0d REFINING through its scans", s % 2));
            repeat (2 + draw(3)) @(negedge clk);

            // The ground unit holds one sensor and passes the labels on in order
            while (gnd_holding) @(negedge clk);
            if (ground_take[s]) begin
                gnd_sensor_now = s;
                gnd_holding = 1'b1;
                gnd_half_take <= 1'b1;
                @(negedge clk);
                gnd_half_take <= 1'b0;
                check(half_state(s % 2) == HALF_GROUND, $sformatf("half %0d GROUND after ground take", s % 2));
            end else begin
                start_labeling(s);
            end
            handed[s] = 1'b1;
            $display("refine: sensor %0d, %0d rows %0d times, %0d passed, %0d failed", s, rows, passes,
                     passed, failed);
        end
    endtask

    // Labeler: one scan of the labeling half
    task automatic label_frame();
        int rows;
        for (int s = 0; s < sensor_count; s++) begin
            while (!lab_busy || lab_pending != s) @(negedge clk);
            lab_sensor_now = s;
            rows = (model_count[s] + LANES - 1) / LANES;
            scan_rows(lab_scan_valid, lab_scan_row, rows);
            repeat (3) @(negedge clk);
            lab_done <= 1'b1;
            @(negedge clk);
            lab_done <= 1'b0;
            check(half_state(s % 2) == HALF_EMPTY, $sformatf("half %0d EMPTY after label done", s % 2));
            lab_busy = 1'b0;
            $display("label: sensor %0d, %0d rows, %0d passed, %0d failed", s, rows, passed,
                     failed);
        end
    endtask

    // Ground unit: scan the GROUND half, then pass it to the labeler
    task automatic ground_frame_side();
        int rows;
        int passes;
        for (int s = 0; s < sensor_count; s++) begin
            // Requests while no half is GROUND must not be answered
            while (!handed[s]) begin
                gnd_scan_valid <= ground_frame && !gnd_holding && (draw(100) < 10);
                gnd_scan_row   <= 8'(draw(256));
                @(negedge clk);
            end
            gnd_scan_valid <= 1'b0;
            if (!ground_take[s]) continue;
            rows = (model_count[s] + LANES - 1) / LANES;
            passes = 1 + draw(2);
            for (int pass = 0; pass < passes; pass++) begin
                scan_rows(gnd_scan_valid, gnd_scan_row, rows);
                @(negedge clk);
            end
            check(half_state(s % 2) == HALF_GROUND, $sformatf("half %0d GROUND through its scans", s % 2));
            start_labeling(s);
            gnd_holding = 1'b0;
            $display("ground: sensor %0d, %0d rows %0d times, %0d passed, %0d failed", s, rows, passes,
                     passed, failed);
        end
    endtask

    task automatic run_frame(input int count, input bit ground);
        sensor_count = count;
        lab_busy     = 1'b0;
        lab_pending  = -1;
        ground_frame = ground;
        gnd_holding  = 1'b0;
        for (int s = 0; s < MAX_SENSORS; s++) begin
            ground_take[s] = ground && (s == 0 || s == 1 || draw(2) == 0);
            fitted[s]      = (s <= 3) || (draw(6) != 0);
            refined[s]     = fitted[s] && (s == 2 || draw(4) != 0);
            wait_next[s]   = (s == 2) || (draw(4) != 0);
            handed[s]      = 1'b0;
            taken[s]       = 1'b0;
            released[s]    = 1'b0;
        end
        @(negedge clk);
        frm_commit <= 1'b1;
        @(negedge clk);
        frm_commit <= 1'b0;
        fork
            load_frame();
            fit_frame();
            refine_frame();
            label_frame();
            ground_frame_side();
        join
        repeat (4) @(negedge clk);
        check(sto_half_state == 6'd0, "both halves EMPTY at frame end");
        check(fscan_q.size() == 0 && rscan_q.size() == 0 && rd_q.size() == 0 && cmp_q.size() == 0 &&
              lscan_q.size() == 0 && gscan_q.size() == 0,
              "every request answered");
    endtask

    initial begin
        passed         = 0;
        failed         = 0;
        fscan_accepts  = 0;
        rd_stalls      = 0;
        fit_sensor_now = 0;
        ref_sensor_now = 0;
        rscan_accepts  = 0;
        rscan_beside_fscan = 0;
        rscan_beside_read = 0;
        lab_sensor_now = 0;
        gnd_sensor_now = 0;
        gscan_accepts  = 0;
        gscan_strays   = 0;
        range_checks   = 0;
        ground_frame   = 1'b0;
        fit_scanning   = 1'b0;
        gnd_holding    = 1'b0;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        if (!$value$plusargs("bubbles=%d", bubbles)) bubbles = 20;
        if (!$value$plusargs("ground=%d", ground_frames)) ground_frames = 1;
        $display("hem_store_tb: seed %0d, bubbles %0d%%", seed, bubbles);
        rst_n               = 1'b0;
        frm_commit          = 1'b0;
        dma_load_start      = 1'b0;
        dcu_ent_valid       = 1'b0;
        dcu_ent_end         = 1'b0;
        dcu_ent_index       = '0;
        dcu_ent_data        = '0;
        ing_cmp_valid       = 1'b0;
        ing_cmp_addr        = '0;
        ing_cmp_data        = '0;
        ing_meta_sensor     = '0;
        ing_meta_count      = '0;
        ing_meta_accepted   = '0;
        ing_meta_fail       = '0;
        ing_meta_label_addr = '0;
        ing_meta_az_span    = '0;
        ing_meta_el_span    = '0;
        hyp_fit_take        = 1'b0;
        hyp_fit_release     = 1'b0;
        gnd_half_take       = 1'b0;
        gnd_lab_start       = 1'b0;
        lab_done            = 1'b0;
        scr_scan_valid      = 1'b0;
        scr_scan_row        = '0;
        smp_rd_valid        = 1'b0;
        smp_rd_index        = '0;
        smp_cmp_valid       = 1'b0;
        smp_cmp_addr        = '0;
        ref_scan_valid      = 1'b0;
        ref_scan_row        = '0;
        lab_scan_valid      = 1'b0;
        lab_scan_row        = '0;
        gnd_scan_valid      = 1'b0;
        gnd_scan_row        = '0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        repeat (2) @(negedge clk);
        check(sto_half_state == 6'd0 && sto_load_ready && !sto_fit_ready, "idle after reset");

        // An odd count leaves the next half at 1, so the second frame checks the restart at half 0
        run_frame(3, 1'b0);
        $display("frame 1: %0d passed, %0d failed", passed, failed);
        run_frame(2 + draw(5), 1'b0);
        $display("frame 2: %0d passed, %0d failed", passed, failed);

        // Ground frames: sensors 0 and 1 always go through GROUND, the others at random
        for (int frame = 0; frame < ground_frames; frame++) begin
            run_frame(frame == 0 ? MAX_SENSORS : 2 + draw(5), 1'b1);
            $display("ground frame %0d: %0d passed, %0d failed", frame + 1, passed, failed);
        end
        $display("ground scan rows accepted %0d, requests with no GROUND half %0d, full entries with range compared %0d",
                 gscan_accepts, gscan_strays, range_checks);
        if (ground_frames > 0) begin
            check(gscan_accepts > 0, "ground scan rows answered");
            check(gscan_strays > 0, "ground scan requested while no half is GROUND");
        end
        $display("fit scan rows accepted %0d, refused in random-read cycles %0d", fscan_accepts,
                 rd_stalls);
        check(rd_stalls > 0, "scan refused at least once for a random read");
        $display("refine scan rows %0d, beside an accepted fit scan %0d, beside a random read %0d",
                 rscan_accepts, rscan_beside_fscan, rscan_beside_read);
        check(rscan_beside_fscan > 0, "refine scan beside a fit scan of the other half");
        check(rscan_beside_read > 0, "refine scan beside a random read of the other half");

        $display("%0d passed, %0d failed", passed, failed);
        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
