// Saturating event counter

module hem_regs_count (
    clk,
    rst_n,
    clear,
    inc,
    count
);

    input wire clk;
    input wire rst_n;
    input wire clear;
    input wire inc;
    output reg [31:0] count;

    // Clear on any write, which wins over an increment, and hold at the maximum
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            count <= 32'd0;
        end else if (clear) begin
            count <= 32'd0;
        end else if (inc && count != 32'hFFFF_FFFF) begin
            count <= count + 32'd1;
        end
    end

endmodule
