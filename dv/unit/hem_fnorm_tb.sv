// Normalizer unit test

`timescale 1ns / 1ps

module hem_fnorm_tb;

    localparam int RANDOM_COUNT = 20000;
    localparam longint CYCLE_LIMIT = 100000;
    localparam int UNITS = 3;

    // Shapes of the adder and of the two fixed-point conversions
    localparam int SUM_W = 31;
    localparam int SUM_FINE_W = 5;
    localparam int SUM_EXP_W = 12;
    localparam int WIDE_W = 48;
    localparam int WIDE_FINE_W = 3;
    localparam int NARROW_W = 31;
    localparam int CONV_EXP_W = 13;

    logic clk;
    longint cycles;
    logic [SUM_W-1:0] sum_mag;
    logic [SUM_EXP_W-1:0] sum_exp;
    logic [4:0] sum_zeros;
    logic [SUM_W-1:0] sum_norm;
    logic [SUM_EXP_W-1:0] sum_exp_norm;
    logic [WIDE_W-1:0] wide_mag;
    logic [2*CONV_EXP_W-1:0] wide_exp;
    logic [5:0] wide_zeros;
    logic [WIDE_W-1:0] wide_norm;
    logic [2*CONV_EXP_W-1:0] wide_exp_norm;
    logic [NARROW_W-1:0] narrow_mag;
    logic [2*CONV_EXP_W-1:0] narrow_exp;
    logic [4:0] narrow_zeros;
    logic [NARROW_W-1:0] narrow_norm;
    logic [2*CONV_EXP_W-1:0] narrow_exp_norm;

    integer seed;
    int passed;
    int failed;

    hem_fnorm #(
        .WIDTH (SUM_W),
        .FINE_W(SUM_FINE_W),
        .EXP_W (SUM_EXP_W),
        .EXPS  (1)
    ) u_sum (
        .clk      (clk),
        .in_mag   (sum_mag),
        .in_exp   (sum_exp),
        .out_zeros(sum_zeros),
        .out_mag  (sum_norm),
        .out_exp  (sum_exp_norm)
    );

    hem_fnorm #(
        .WIDTH (WIDE_W),
        .FINE_W(WIDE_FINE_W),
        .EXP_W (CONV_EXP_W),
        .EXPS  (2)
    ) u_wide (
        .clk      (clk),
        .in_mag   (wide_mag),
        .in_exp   (wide_exp),
        .out_zeros(wide_zeros),
        .out_mag  (wide_norm),
        .out_exp  (wide_exp_norm)
    );

    hem_fnorm #(
        .WIDTH (NARROW_W),
        .FINE_W(WIDE_FINE_W),
        .EXP_W (CONV_EXP_W),
        .EXPS  (2)
    ) u_narrow (
        .clk      (clk),
        .in_mag   (narrow_mag),
        .in_exp   (narrow_exp),
        .out_zeros(narrow_zeros),
        .out_mag  (narrow_norm),
        .out_exp  (narrow_exp_norm)
    );

    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycles)
    );

    // Shift one bit at a time until the top bit is set, counting the steps
    task automatic reference(input logic [63:0] value, input int width, output int zeros,
                             output logic [63:0] norm);
        zeros = 0;
        norm  = value;
        while (zeros < width && !norm[width-1]) begin
            norm = norm << 1;
            zeros++;
        end
        norm = norm & ((64'd1 << width) - 1);
    endtask

    // Compare one unit with the reference, each exponent lowered by the count
    task automatic compare(input int unit, input logic [63:0] value, input logic [63:0] exps,
                           input logic [63:0] got_zeros, input logic [63:0] got_norm,
                           input logic [63:0] got_exps);
        int width;
        int exp_w;
        int count;
        int zeros;
        logic [63:0] norm;
        logic [63:0] want_exps;
        logic [63:0] exp_mask;
        width = (unit == 1) ? WIDE_W : SUM_W;
        exp_w = (unit == 0) ? SUM_EXP_W : CONV_EXP_W;
        count = (unit == 0) ? 1 : 2;
        exp_mask = (64'd1 << exp_w) - 1;
        reference(value, width, zeros, norm);
        want_exps = 0;
        for (int index = 0; index < count; index++) begin
            want_exps |= (((exps >> (index * exp_w)) - zeros) & exp_mask) << (index * exp_w);
        end
        if (got_zeros === 64'(zeros) && got_norm === norm && got_exps === want_exps) begin
            passed++;
        end else begin
            failed++;
            if (failed < 30) begin
                $display("Error: unit %0d value %h exponents %h gave %0d %h %h, expected %0d %h %h",
                         unit, value, exps, got_zeros, got_norm, got_exps, zeros, norm, want_exps);
            end
        end
    endtask

    // Apply one magnitude to all units and check them after the register
    task automatic check_value(input logic [63:0] value);
        logic [63:0] exps;
        @(negedge clk);
        exps       = {$random(seed), $random(seed)};
        sum_mag    = value[SUM_W-1:0];
        sum_exp    = exps[SUM_EXP_W-1:0];
        wide_mag   = value[WIDE_W-1:0];
        wide_exp   = exps[2*CONV_EXP_W-1:0];
        narrow_mag = value[NARROW_W-1:0];
        narrow_exp = exps[2*CONV_EXP_W-1:0];
        @(posedge clk);
        #0.1;
        compare(0, 64'(sum_mag), 64'(sum_exp), 64'(sum_zeros), 64'(sum_norm), 64'(sum_exp_norm));
        compare(1, 64'(wide_mag), 64'(wide_exp), 64'(wide_zeros), 64'(wide_norm),
                64'(wide_exp_norm));
        compare(2, 64'(narrow_mag), 64'(narrow_exp), 64'(narrow_zeros), 64'(narrow_norm),
                64'(narrow_exp_norm));
    endtask

    initial begin
        passed = 0;
        failed = 0;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        $display("hem_fnorm_tb: seed %0d, %0d units", seed, UNITS);

        // Check zero, all ones and every single bit
        check_value(0);
        check_value('1);
        for (int position = 0; position < 64; position++) begin
            check_value(64'd1 << position);
            check_value((64'd1 << position) - 1);
        end
        $display("corners: %0d passed, %0d failed", passed, failed);

        // Check random magnitudes with a random count of leading zeros
        for (int i = 0; i < RANDOM_COUNT; i++) begin
            check_value({$random(seed), $random(seed)} >> ($unsigned($random(seed)) % 64));
        end
        $display("random: %0d passed, %0d failed", passed, failed);

        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
