// Testbench clock and watchdog

`timescale 1ns / 1ps

module hem_tb_clock #(
    parameter longint CYCLE_LIMIT = 2000000
) (
    output logic   clk,
    output longint cycles
);

    // Run the 360 MHz clock
    initial clk = 1'b0;
    always #1.389 clk = ~clk;

    // Count cycles and stop a test that hangs
    initial cycles = 0;
    always @(posedge clk) begin
        cycles <= cycles + 1;
        if (cycles > CYCLE_LIMIT) begin
            $display("TEST FAILED: watchdog at %0d cycles", cycles);
            $fatal(1, "watchdog");
        end
    end

endmodule
