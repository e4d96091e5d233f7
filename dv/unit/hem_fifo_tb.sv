// FIFO unit test

`timescale 1ns / 1ps

module hem_fifo_tb;

    localparam int WIDTH = 16;
    localparam int DEPTH = 8;
    localparam int CYCLE_LIMIT = 200000;

    logic                   clk;
    logic                   rst_n;
    logic                   push;
    logic [WIDTH-1:0]       push_data;
    logic                   full;
    logic                   pop;
    logic [WIDTH-1:0]       pop_data;
    logic                   empty;
    logic [$clog2(DEPTH):0] level;

    logic [WIDTH-1:0] model_queue[$];
    integer           seed;
    int               passed;
    int               failed;
    longint           cycles;

    hem_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(push_data),
        .full     (full),
        .pop      (pop),
        .pop_data (pop_data),
        .empty    (empty),
        .level    (level)
    );

    // Clock and watchdog
    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycles)
    );

    // Compare outputs with the model
    task automatic check_outputs(input string where);
        logic ok;
        ok = 1'b1;
        if (level !== model_queue.size()) ok = 1'b0;
        if (empty !== (model_queue.size() == 0)) ok = 1'b0;
        if (full !== (model_queue.size() == DEPTH)) ok = 1'b0;
        if (model_queue.size() != 0 && pop_data !== model_queue[0]) ok = 1'b0;
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $display("Error: %s level %0d empty %0b full %0b pop_data %h, model size %0d head %h", where,
                     level, empty, full, pop_data, model_queue.size(),
                     model_queue.size() != 0 ? model_queue[0] : '0);
        end
    endtask

    // Run random traffic with given push and pop odds in percent
    task automatic run_traffic(input int count, input int push_odds, input int pop_odds, input string name);
        int draw;
        for (int i = 0; i < count; i++) begin
            draw = $unsigned($random(seed)) % 100;
            push      <= (draw < push_odds) && !full;
            push_data <= $random(seed);
            draw = $unsigned($random(seed)) % 100;
            pop       <= (draw < pop_odds) && !empty;
            @(posedge clk);
            if (push && !full) model_queue.push_back(push_data);
            if (pop && !empty) void'(model_queue.pop_front());
            #0.1;
            check_outputs(name);
        end
        push <= 1'b0;
        pop  <= 1'b0;
    endtask

    // Assert reset for a few cycles
    task automatic apply_reset();
        rst_n <= 1'b0;
        push  <= 1'b0;
        pop   <= 1'b0;
        repeat (3) @(posedge clk);
        model_queue.delete();
        #0.1;
        check_outputs("in reset");
        rst_n <= 1'b1;
        @(posedge clk);
        #0.1;
        check_outputs("after reset");
    endtask

    initial begin
        passed = 0;
        failed = 0;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        $display("hem_fifo_tb: seed %0d, width %0d, depth %0d", seed, WIDTH, DEPTH);
        push      = 1'b0;
        pop       = 1'b0;
        push_data = '0;
        rst_n     = 1'b0;
        #0.5;

        // Reset release
        apply_reset();
        $display("reset: %0d passed, %0d failed", passed, failed);

        // Fill to full and drain to empty
        run_traffic(4 * DEPTH, 100, 0, "fill");
        run_traffic(4 * DEPTH, 0, 100, "drain");
        $display("fill and drain: %0d passed, %0d failed", passed, failed);

        // Random mixes
        run_traffic(3000, 50, 50, "balanced");
        run_traffic(3000, 80, 30, "fill-heavy");
        run_traffic(3000, 30, 80, "drain-heavy");
        run_traffic(3000, 100, 100, "streaming");
        $display("random traffic: %0d passed, %0d failed", passed, failed);

        // Reset in mid-traffic
        run_traffic(DEPTH / 2 + 1, 100, 10, "before reset");
        apply_reset();
        run_traffic(2000, 60, 60, "after reset");
        $display("reset under traffic: %0d passed, %0d failed", passed, failed);

        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
