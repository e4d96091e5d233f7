// Ingest unit test

`timescale 1ns / 1ps

module hem_ingest_tb;

    localparam int CYCLE_LIMIT = 200000;
    localparam int END_LIMIT = 200;

    logic         clk;
    logic         rst_n;
    logic         frm_commit;
    logic [ 15:0] reg_range_min;
    logic [ 15:0] reg_range_max;
    logic [ 15:0] reg_snr_min;
    logic [ 15:0] reg_elev_max;
    logic         dma_load_start;
    logic [  2:0] dma_load_sensor;
    logic [ 12:0] dma_load_count;
    logic [  1:0] dma_load_fail;
    logic [ 39:0] dma_load_label_addr;
    logic         dma_load_relabel;
    logic         dma_rec_valid;
    logic [127:0] dma_rec_data;
    logic         dma_load_end;
    logic         dma_load_rd_err;
    logic         ing_det_valid;
    logic         ing_det_end;
    logic [  2:0] ing_det_sensor;
    logic [ 11:0] ing_det_index;
    logic [ 15:0] ing_det_az;
    logic [ 15:0] ing_det_el;
    logic [ 15:0] ing_det_doppler;
    logic [  7:0] ing_det_weight;
    logic         ing_det_accepted;
    logic [ 15:0] ing_det_range;
    logic         ing_cmp_valid;
    logic [ 10:0] ing_cmp_addr;
    logic [ 38:0] ing_cmp_data;
    logic [  2:0] ing_meta_sensor;
    logic [ 12:0] ing_meta_count;
    logic [ 12:0] ing_meta_accepted;
    logic [  1:0] ing_meta_fail;
    logic [ 39:0] ing_meta_label_addr;
    logic [  5:0] ing_meta_az_span;
    logic [  5:0] ing_meta_el_span;
    logic [ 15:0] ing_drop_invalid;
    logic [ 15:0] ing_drop_range;
    logic [ 15:0] ing_drop_snr;
    logic [ 15:0] ing_drop_elev;

    typedef struct {
        logic [127:0] record;
        int           index;
        int           accepted;
        int           weight;
        int           range;
    } det_t;

    typedef struct {
        int          addr;
        logic [38:0] data;
    } word_t;

    det_t   det_q      [$];
    word_t  word_q     [$];
    det_t   list_recs  [$];
    integer seed;
    int     passed;
    int     range_checks;
    int     failed;
    longint cycles;
    int     bubbles;
    int     sensor_now;
    int     ends_seen;

    hem_ingest u_dut (.*);

    // Clock and watchdog
    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycles)
    );

    task automatic check(input bit ok, input string what);
        if (ok) passed++;
        else begin
            failed++;
            if (failed < 30) $display("Error: %s at cycle %0d", what, cycles);
        end
    endtask

    // Compare the detection stream and compaction writes in order
    always @(posedge clk) begin
        det_t  want;
        word_t word;
        if (rst_n) begin
            if (ing_det_valid) begin
                if (det_q.size() == 0) check(0, "detection without a record");
                else begin
                    want = det_q.pop_front();
                    check(
                        ing_det_index == 12'(want.index) && ing_det_accepted == want.accepted[0] &&
                          ing_det_weight == 8'(want.weight) && ing_det_sensor == 3'(sensor_now) &&
                          ing_det_az == want.record[31:16] && ing_det_el == want.record[47:32] &&
                          ing_det_doppler == want.record[63:48],
                        $sformatf(
                        "detection %0d: index %0d accepted %0b weight %0d, expected %0d %0b %0d",
                        want.index,
                        ing_det_index,
                        ing_det_accepted,
                        ing_det_weight,
                        want.index,
                        want.accepted,
                        want.weight
                        ));
                    check(ing_det_range == 16'(want.range), $sformatf(
                          "detection %0d: range %0d, expected %0d", want.index, ing_det_range, want.range));
                    range_checks++;
                end
            end
            if (ing_cmp_valid) begin
                if (word_q.size() == 0) check(0, "compaction write not expected");
                else begin
                    word = word_q.pop_front();
                    check(ing_cmp_addr == 11'(word.addr) && ing_cmp_data == word.data, $sformatf(
                          "compaction word %0d = %h, expected %0d = %h",
                          ing_cmp_addr,
                          ing_cmp_data,
                          word.addr,
                          word.data
                          ));
                end
            end
            if (ing_det_end) begin
                ends_seen++;
                check(!ing_det_valid, "end marker with a detection");
                check(det_q.size() == 0 && word_q.size() == 0,
                      "every detection and word before the end marker");
            end
        end
    end

    // Drive one list and check its results
    task automatic run_list(input int fd);
        int           code;
        int           sensor;
        int           count;
        int           fail;
        int           read_error;
        int           delivered;
        logic [ 39:0] label;
        logic [127:0] record;
        int           index;
        int           accepted;
        int           weight;
        int           range;
        int           addr;
        logic [ 38:0] data;
        int           want_accepted;
        int           want_fail;
        int           want_az;
        int           want_el;
        int           wait_cycles;
        int           ends_before;
        int           relabel;
        logic [ 63:0] drops_before;
        void'($fscanf(
            fd, "%d %d %d %d %d %h %d\n", sensor, count, fail, read_error, delivered, label, relabel
        ));
        list_recs.delete();
        for (int i = 0; i < delivered; i++) begin
            void'($fscanf(fd, "%d %h %d %d %d %d\n", code, record, index, accepted, weight, range));
            list_recs.push_back('{record, index, accepted, weight, range});
        end
        forever begin
            void'($fscanf(fd, "%d", code));
            if (code == 3) begin
                void'($fscanf(fd, "%d %h\n", addr, data));
                word_q.push_back('{addr, data});
            end else begin
                void'($fscanf(fd, "%d %d %d %d\n", want_accepted, want_fail, want_az, want_el));
                break;
            end
        end

        // Start the list
        @(negedge clk);
        dma_load_start      <= 1'b1;
        dma_load_sensor     <= 3'(sensor);
        dma_load_count      <= 13'(count);
        dma_load_fail       <= 2'(fail);
        dma_load_label_addr <= label;
        dma_load_relabel    <= relabel[0];
        drops_before = {ing_drop_invalid, ing_drop_range, ing_drop_snr, ing_drop_elev};
        @(negedge clk);
        dma_load_start <= 1'b0;
        sensor_now = sensor;
        foreach (list_recs[i]) det_q.push_back(list_recs[i]);

        // Records with gaps, then the end pulse
        foreach (list_recs[i]) begin
            while (($unsigned(
                $random(seed)
            ) % 100) < bubbles) begin
                dma_rec_valid <= 1'b0;
                @(negedge clk);
            end
            dma_rec_valid <= 1'b1;
            dma_rec_data  <= list_recs[i].record;
            if (i == list_recs.size() - 1 && read_error == 0 && ($unsigned(
                    $random(seed)
                ) % 2) == 0) begin
                dma_load_end <= 1'b1;
            end
            @(negedge clk);
            if (dma_load_end) break;
        end
        dma_rec_valid <= 1'b0;
        if (!dma_load_end) begin
            repeat ($unsigned($random(seed)) % 4) @(negedge clk);
            dma_load_end <= 1'b1;
            dma_load_rd_err <= read_error[0];
            @(negedge clk);
        end
        dma_load_end    <= 1'b0;
        dma_load_rd_err <= 1'b0;

        // Wait for the end marker
        ends_before = ends_seen;
        wait_cycles = 0;
        while (ends_seen == ends_before) begin
            @(negedge clk);
            wait_cycles++;
            if (wait_cycles > END_LIMIT) begin
                check(0, $sformatf("no end marker within %0d cycles", END_LIMIT));
                break;
            end
        end
        check(
            ing_meta_sensor == 3'(sensor) && ing_meta_count == 13'(count) && ing_meta_label_addr == label,
            $sformatf("list %0d constants", sensor));
        check(ing_meta_accepted == 13'(want_accepted), $sformatf(
              "list %0d accepted %0d, expected %0d", sensor, ing_meta_accepted, want_accepted));
        check(ing_meta_fail == 2'(want_fail), $sformatf(
              "list %0d failure code %0d, expected %0d", sensor, ing_meta_fail, want_fail));
        check(ing_meta_az_span == 6'(want_az) && ing_meta_el_span == 6'(want_el), $sformatf(
              "list %0d spans %0d %0d, expected %0d %0d",
              sensor,
              ing_meta_az_span,
              ing_meta_el_span,
              want_az,
              want_el
              ));
        repeat (1 + $unsigned($random(seed)) % 5) @(negedge clk);
        check(ing_meta_accepted == 13'(want_accepted), "results held until the next list");
        if (relabel != 0) begin
            check({ing_drop_invalid, ing_drop_range, ing_drop_snr, ing_drop_elev} == drops_before,
                  $sformatf("list %0d: drops counted in a relabel load", sensor));
        end
        $display(
            "list %0d%s: %0d records, %0d accepted, spans %0d %0d, %0d cycles to the end marker, %0d passed, %0d failed",
            sensor, relabel != 0 ? " relabel" : "", delivered, want_accepted, want_az, want_el, wait_cycles, passed,
            failed);
    endtask

    initial begin
        int fd;
        int code;
        int values[4];
        passed    = 0;
        range_checks = 0;
        failed    = 0;
        ends_seen = 0;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        if (!$value$plusargs("bubbles=%d", bubbles)) bubbles = 15;
        $display("hem_ingest_tb: seed %0d, bubbles %0d%%", seed, bubbles);
        rst_n               = 1'b0;
        frm_commit          = 1'b0;
        dma_load_start      = 1'b0;
        dma_load_sensor     = '0;
        dma_load_count      = '0;
        dma_load_fail       = '0;
        dma_load_label_addr = '0;
        dma_load_relabel    = 1'b0;
        dma_rec_valid       = 1'b0;
        dma_rec_data        = '0;
        dma_load_end        = 1'b0;
        dma_load_rd_err     = 1'b0;
        fd                  = $fopen("ingest.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: ingest.txt is missing");
            $fatal(1, "no ingest.txt");
        end
        if ($fscanf(
                fd, "%d %d %d %d %d\n", code, values[0], values[1], values[2], values[3]
            ) != 5 || code != 0) begin
            $display("TEST FAILED: ingest.txt has no configuration line");
            $fatal(1, "bad ingest.txt");
        end
        reg_range_min = 16'(values[0]);
        reg_range_max = 16'(values[1]);
        reg_snr_min   = 16'(values[2]);
        reg_elev_max  = 16'(values[3]);
        repeat (3) @(negedge clk);
        rst_n = 1'b1;

        // Stale counts from an earlier frame are cleared at the commit
        @(negedge clk);
        frm_commit <= 1'b1;
        @(negedge clk);
        frm_commit <= 1'b0;

        forever begin
            if ($fscanf(fd, "%d", code) != 1) begin
                check(0, "ingest.txt ends without drop counts");
                break;
            end
            if (code == 1) begin
                run_list(fd);
            end else begin
                void'($fscanf(fd, "%d %d %d %d\n", values[0], values[1], values[2], values[3]));
                check(
                    ing_drop_invalid == 16'(values[0]) && ing_drop_range == 16'(values[1]) &&
                      ing_drop_snr == 16'(values[2]) && ing_drop_elev == 16'(values[3]),
                    $sformatf(
                    "drop counts %0d %0d %0d %0d, expected %0d %0d %0d %0d",
                    ing_drop_invalid,
                    ing_drop_range,
                    ing_drop_snr,
                    ing_drop_elev,
                    values[0],
                    values[1],
                    values[2],
                    values[3]
                    ));
                break;
            end
        end
        $fclose(fd);

        // Counts clear at the next commit
        @(negedge clk);
        frm_commit <= 1'b1;
        @(negedge clk);
        frm_commit <= 1'b0;
        check(
            ing_drop_invalid == 0 && ing_drop_range == 0 && ing_drop_snr == 0 && ing_drop_elev == 0,
            "drop counts cleared at commit");

        $display("ranges compared %0d", range_checks);
        check(range_checks > 0, "ranges compared");
        $display("%0d passed, %0d failed", passed, failed);
        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
