// Synchronous FIFO

module hem_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   push,
    input  wire [      WIDTH-1:0] push_data,
    output wire                   full,
    input  wire                   pop,
    output wire [      WIDTH-1:0] pop_data,
    output wire                   empty,
    output wire [$clog2(DEPTH):0] level
);

    localparam integer ADDR_W = $clog2(DEPTH);

    reg  [ WIDTH-1:0] fifo_mem    [0:DEPTH-1];
    reg  [ADDR_W-1:0] fifo_wr_ptr;
    reg  [ADDR_W-1:0] fifo_rd_ptr;
    reg  [  ADDR_W:0] fifo_level;
    wire              fifo_wr_en;
    wire              fifo_rd_en;

    // Refuse a depth that is not a power of two
    generate
        if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
            hem_fifo_depth_not_power_of_two u_depth_error ();
        end
    endgenerate

    // Gate requests by state
    assign fifo_wr_en = push && !full;
    assign fifo_rd_en = pop && !empty;

    // Write storage
    always @(posedge clk) begin
        if (fifo_wr_en) begin
            fifo_mem[fifo_wr_ptr] <= push_data;
        end
    end

    // Advance pointers and level
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fifo_wr_ptr <= {ADDR_W{1'b0}};
            fifo_rd_ptr <= {ADDR_W{1'b0}};
            fifo_level  <= {(ADDR_W + 1) {1'b0}};
        end else begin
            if (fifo_wr_en) begin
                fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
            end
            if (fifo_rd_en) begin
                fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
            end
            if (fifo_wr_en && !fifo_rd_en) begin
                fifo_level <= fifo_level + 1'b1;
            end else if (fifo_rd_en && !fifo_wr_en) begin
                fifo_level <= fifo_level - 1'b1;
            end
        end
    end

    // Show the head entry
    assign pop_data = fifo_mem[fifo_rd_ptr];
    assign full     = fifo_level[ADDR_W];
    assign empty    = (fifo_level == {(ADDR_W + 1) {1'b0}});
    assign level    = fifo_level;

endmodule
