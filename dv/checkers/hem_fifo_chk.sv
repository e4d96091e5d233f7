// FIFO safety checker

module hem_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   pop,
    input logic [      WIDTH-1:0] push_data,
    input logic                   full,
    input logic                   empty,
    input logic [      WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH):0] level
);

    logic [WIDTH-1:0] ref_queue[$];
    logic [WIDTH-1:0] ref_head;
    int               ref_count;

    // Model the queue from accepted traffic
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ref_queue.delete();
            ref_head  <= '0;
            ref_count <= 0;
        end else begin
            if (pop && ref_queue.size() != 0) void'(ref_queue.pop_front());
            if (push && ref_count != DEPTH) ref_queue.push_back(push_data);
            ref_head  <= ref_queue.size() != 0 ? ref_queue[0] : '0;
            ref_count <= ref_queue.size();
        end
    end

    // Flow control
    a_no_push_full : assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
    else $error("hem_fifo_chk: push while full in %m");

    a_no_pop_empty : assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
    else $error("hem_fifo_chk: pop while empty in %m");

    // Level bounds and flags
    a_level_max : assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH)
    else $error("hem_fifo_chk: level %0d above depth in %m", level);

    a_full_flag : assert property (@(posedge clk) disable iff (!rst_n) full == (level == DEPTH))
    else $error("hem_fifo_chk: full flag disagrees with level in %m");

    a_empty_flag : assert property (@(posedge clk) disable iff (!rst_n) empty == (level == 0))
    else $error("hem_fifo_chk: empty flag disagrees with level in %m");

    // Level follows accepted traffic
    a_level_step : assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> level == $past(level) + ($past(push && !full) ? 1 : 0) - ($past(pop && !empty) ? 1 : 0))
    else $error("hem_fifo_chk: level stepped wrongly in %m");

    // Data leaves in the order it came
    a_order : assert property (@(posedge clk) disable iff (!rst_n) ref_count != 0 |-> pop_data === ref_head)
    else $error("hem_fifo_chk: head %h, expected %h in %m", $sampled(pop_data), $sampled(ref_head));

endmodule

bind hem_fifo hem_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_hem_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop      (pop),
    .push_data(push_data),
    .full     (full),
    .empty    (empty),
    .pop_data (pop_data),
    .level    (level)
);
