// Residual lane unit test

`timescale 1ns / 1ps

module hem_residual_tb;

    localparam int TAG_W = 16;
    localparam int LATENCY = 8;
    localparam int VECTORS = 40000;
    localparam int CYCLE_LIMIT = 200000;

    logic             clk;
    logic             rst_n;
    logic             in_valid;
    logic [TAG_W-1:0] in_tag;
    logic [17:0]      in_ux;
    logic [17:0]      in_uy;
    logic [17:0]      in_uz;
    logic [15:0]      in_doppler;
    logic [19:0]      in_vx;
    logic [19:0]      in_vy;
    logic [19:0]      in_vz;
    logic             in_unfold;
    logic [20:0]      in_period;
    logic [27:0]      in_recip;
    logic             out_valid;
    logic [TAG_W-1:0] out_tag;
    logic [23:0]      out_residual;
    logic [11:0]      out_unfold;
    logic             out_in_range;
    logic [25:0]      out_fine;

    typedef struct {
        logic [TAG_W-1:0] tag;
        longint           residual;
        longint           unfold;
        bit               in_range;
        longint           fine;
    } expect_t;

    expect_t expect_queue[$];
    int      seed;
    int      passed;
    int      failed;
    longint  cycles;
    int      sent;
    int      issue_cycle[$];
    bit      fine_due;
    longint  fine_expected;

    hem_residual #(
        .TAG_W(TAG_W)
    ) u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (in_valid),
        .in_tag      (in_tag),
        .in_ux       (in_ux),
        .in_uy       (in_uy),
        .in_uz       (in_uz),
        .in_doppler  (in_doppler),
        .in_vx       (in_vx),
        .in_vy       (in_vy),
        .in_vz       (in_vz),
        .in_unfold   (in_unfold),
        .in_period   (in_period),
        .in_recip    (in_recip),
        .out_valid   (out_valid),
        .out_tag     (out_tag),
        .out_residual(out_residual),
        .out_unfold  (out_unfold),
        .out_in_range(out_in_range),
        .out_fine(out_fine)
    );

    // Clock and watchdog
    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycles)
    );

    // Floor division for a positive divisor
    function automatic longint floor_div(input longint a, input longint b);
        longint q;
        q = a / b;
        if ((a % b != 0) && (a < 0)) q = q - 1;
        return q;
    endfunction

    // Residual and wrap from the specification
    function automatic expect_t reference(input logic [TAG_W-1:0] tag);
        expect_t e;
        longint  p;
        longint  r;
        longint  fine;
        longint  n;
        longint  period;
        p = longint'($signed(in_ux)) * longint'($signed(in_vx))
          + longint'($signed(in_uy)) * longint'($signed(in_vy))
          + longint'($signed(in_uz)) * longint'($signed(in_vz));
        r = 4 * longint'($signed(in_doppler)) + floor_div(p + 65536, 131072);
        fine = 16 * longint'($signed(in_doppler)) + floor_div(p + 16384, 32768);
        e.tag = tag;
        if (in_unfold) begin
            period = longint'(in_period);
            n = floor_div(r + period / 2, period);
            e.residual = r - n * period;
            e.fine = fine - 4 * n * period;
            e.unfold = -n;
            e.in_range = (-n >= -7) && (-n <= 7);
        end else begin
            e.residual = r;
            e.fine = fine;
            e.unfold = 0;
            e.in_range = 1'b1;
        end
        return e;
    endfunction

    // Pick an operand, often at the extremes
    function automatic logic [19:0] pick(input int width);
        int choice;
        logic [19:0] value;
        choice = $urandom_range(0, 9);
        value = $urandom;
        case (choice)
            0: value = 20'(1) << (width - 1);
            1: value = (20'(1) << (width - 1)) - 1;
            2: value = 20'hFFFFF;
            3: value = 20'd0;
            default: value = value;
        endcase
        return value & ((20'(1) << width) - 1);
    endfunction

    // Draw a sensor period and its reciprocal
    task automatic new_period();
        int vunamb;
        case ($urandom_range(0, 3))
            0: vunamb = 512;
            1: vunamb = 65535;
            2: vunamb = $urandom_range(512, 2000);
            default: vunamb = $urandom_range(512, 65535);
        endcase
        in_period = 21'(8 * vunamb);
        in_recip  = 28'((64'd1 << 39) / (8 * vunamb));
    endtask

    // Compare one output, and its fine residual one cycle later
    always @(posedge clk) begin
        if (rst_n && fine_due && $signed(out_fine) != fine_expected) begin
            failed = failed + 1;
            if (failed < 10)
                $display("ERROR: fine residual %0d, expected %0d", $signed(out_fine),
                         fine_expected);
        end
        fine_due = 1'b0;
        if (rst_n && out_valid) begin
            expect_t e;
            if (expect_queue.size() == 0) begin
                $display("ERROR: output with nothing expected");
                failed = failed + 1;
            end else begin
                e = expect_queue.pop_front();
                fine_due = 1'b1;
                fine_expected = e.fine;
                if (out_tag !== e.tag || $signed(out_residual) != e.residual
                    || $signed(out_unfold) != e.unfold || out_in_range !== e.in_range) begin
                    failed = failed + 1;
                    if (failed < 10)
                        $display("ERROR: tag %0d got r %0d k %0d in %0b, expected tag %0d r %0d k %0d in %0b",
                                 out_tag, $signed(out_residual), $signed(out_unfold), out_in_range,
                                 e.tag, e.residual, e.unfold, e.in_range);
                end else begin
                    passed = passed + 1;
                end
                if (cycles - issue_cycle.pop_front() != LATENCY) begin
                    failed = failed + 1;
                    $display("ERROR: latency is not %0d cycles", LATENCY);
                end
            end
        end
    end

    initial begin
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        $display("hem_residual_tb: seed %0d, %0d vectors", seed, VECTORS);
        passed = 0;
        failed = 0;
        fine_due = 1'b0;
        rst_n = 1'b0;
        in_valid = 1'b0;
        in_tag = '0;
        in_unfold = 1'b0;
        new_period();
        repeat (4) @(posedge clk);
        rst_n = 1'b1;
        repeat (2) @(posedge clk);

        // Random vectors in bursts, the period changing between bursts
        sent = 0;
        while (sent < VECTORS) begin
            @(negedge clk);
            in_valid = 1'b0;
            if ($urandom_range(0, 499) == 0) begin
                repeat (LATENCY + 1) @(negedge clk);
                new_period();
                in_unfold = $urandom_range(0, 3) != 0;
            end
            if ($urandom_range(0, 7) != 0) begin
                in_valid = 1'b1;
                in_tag = TAG_W'(sent);
                in_ux = pick(18);
                in_uy = pick(18);
                in_uz = pick(18);
                in_doppler = pick(16);
                in_vx = pick(20);
                in_vy = pick(20);
                in_vz = pick(20);
                expect_queue.push_back(reference(in_tag));
                issue_cycle.push_back(cycles);
                sent = sent + 1;
                if (sent % 10000 == 0) $display("sent %0d vectors, %0d checked", sent, passed);
            end
        end
        @(negedge clk);
        in_valid = 1'b0;
        repeat (LATENCY + 4) @(posedge clk);
        if (expect_queue.size() != 0) begin
            $display("ERROR: %0d outputs missing", expect_queue.size());
            failed = failed + expect_queue.size();
        end
        $display("%0d passed, %0d failed", passed, failed);
        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
