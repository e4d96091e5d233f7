// Carry-select adder unit test

`timescale 1ns / 1ps

module hem_add_cs_tb;

    localparam int WIDTH = 48;
    localparam int SPLIT = 24;
    localparam int ODD_WIDTH = 37;
    localparam int ODD_SPLIT = 13;
    localparam int RANDOM_COUNT = 20000;

    logic [WIDTH-1:0]     a;
    logic [WIDTH-1:0]     b;
    logic [WIDTH-1:0]     sum;
    logic [ODD_WIDTH-1:0] odd_a;
    logic [ODD_WIDTH-1:0] odd_b;
    logic [ODD_WIDTH-1:0] odd_sum;

    integer seed;
    int     passed;
    int     failed;

    hem_add_cs #(
        .WIDTH(WIDTH),
        .SPLIT(SPLIT)
    ) u_dut (
        .a  (a),
        .b  (b),
        .sum(sum)
    );

    hem_add_cs #(
        .WIDTH(ODD_WIDTH),
        .SPLIT(ODD_SPLIT)
    ) u_dut_odd (
        .a  (odd_a),
        .b  (odd_b),
        .sum(odd_sum)
    );

    // Draw a 64-bit random word
    function automatic logic [63:0] draw64();
        logic [63:0] word;
        word[31:0]  = $random(seed);
        word[63:32] = $random(seed);
        return word;
    endfunction

    // Apply one operand pair to both adders and compare with 64-bit sums
    task automatic check_pair(input logic [63:0] left, input logic [63:0] right);
        logic [63:0] expect_sum;
        logic [63:0] expect_odd;
        a     = left[WIDTH-1:0];
        b     = right[WIDTH-1:0];
        odd_a = left[ODD_WIDTH-1:0];
        odd_b = right[ODD_WIDTH-1:0];
        #1;
        expect_sum = (64'(a) + 64'(b)) & ((64'd1 << WIDTH) - 1);
        expect_odd = (64'(odd_a) + 64'(odd_b)) & ((64'd1 << ODD_WIDTH) - 1);
        if (64'(sum) === expect_sum) begin
            passed++;
        end else begin
            failed++;
            $display("Error: %0d-bit %h + %h gave %h, expected %h", WIDTH, a, b, sum, expect_sum[WIDTH-1:0]);
        end
        if (64'(odd_sum) === expect_odd) begin
            passed++;
        end else begin
            failed++;
            $display("Error: %0d-bit %h + %h gave %h, expected %h", ODD_WIDTH, odd_a, odd_b, odd_sum,
                     expect_odd[ODD_WIDTH-1:0]);
        end
    endtask

    initial begin
        logic [63:0] ones;
        logic [63:0] low_ones;
        passed = 0;
        failed = 0;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        $display("hem_add_cs_tb: seed %0d", seed);

        // Corner operands around the split and the top
        ones = '1;
        for (int split = 0; split < 2; split++) begin
            low_ones = (64'd1 << (split == 0 ? SPLIT : ODD_SPLIT)) - 1;
            check_pair(0, 0);
            check_pair(ones, 1);
            check_pair(ones, ones);
            check_pair(low_ones, 1);
            check_pair(low_ones, low_ones);
            check_pair(low_ones + 1, ones);
            check_pair(64'h8000_0000_0000, 64'h8000_0000_0000);
            check_pair(ones >> 1, 1);
        end
        $display("corners: %0d passed, %0d failed", passed, failed);

        // Signed sums as used by accumulators
        for (int i = 0; i < RANDOM_COUNT / 4; i++) begin
            logic signed [63:0] left;
            logic signed [63:0] right;
            left  = $signed(draw64()) >>> (16 + ($unsigned($random(seed)) % 40));
            right = $signed(draw64()) >>> (16 + ($unsigned($random(seed)) % 40));
            check_pair(left, right);
        end
        $display("signed: %0d passed, %0d failed", passed, failed);

        // Random operands, with low halves forced to carry half the time
        for (int i = 0; i < RANDOM_COUNT; i++) begin
            logic [63:0] left;
            logic [63:0] right;
            left  = draw64();
            right = draw64();
            if ($random(seed) & 1) begin
                right[SPLIT-1:0]     = ~left[SPLIT-1:0] + ($random(seed) & 3);
                right[ODD_SPLIT-1:0] = ~left[ODD_SPLIT-1:0] + ($random(seed) & 3);
            end
            check_pair(left, right);
        end
        $display("random: %0d passed, %0d failed", passed, failed);

        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
