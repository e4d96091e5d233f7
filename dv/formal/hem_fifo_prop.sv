// FIFO proof wrapper

module hem_fifo_prop #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

    localparam int LEVEL_W = $clog2(DEPTH) + 1;

    logic                   full;
    logic                   empty;
    logic [WIDTH-1:0]       pop_data;
    logic [LEVEL_W-1:0]     level;

    logic [DEPTH-1:0][WIDTH-1:0] model_data;
    logic [LEVEL_W-1:0]     model_count;
    logic                   model_push;
    logic                   model_pop;
    logic                   started = 1'b0;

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

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    // Model the queue
    assign model_push = push && (model_count != DEPTH);
    assign model_pop  = pop && (model_count != 0);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            model_count <= '0;
        end else begin
            for (int slot = 0; slot < DEPTH; slot++) begin
                if (model_pop) begin
                    if (model_push && slot == model_count - 1) model_data[slot] <= push_data;
                    else if (slot < DEPTH - 1) model_data[slot] <= model_data[slot+1];
                end else if (model_push && slot == model_count) begin
                    model_data[slot] <= push_data;
                end
            end
            model_count <= model_count + LEVEL_W'(model_push) - LEVEL_W'(model_pop);
        end
    end

    // Check flags and level against the model
    a_level : assert property (@(posedge clk) disable iff (!rst_n) level == model_count);
    a_level_max : assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH);
    a_full : assert property (@(posedge clk) disable iff (!rst_n) full == (model_count == DEPTH));
    a_empty : assert property (@(posedge clk) disable iff (!rst_n) empty == (model_count == 0));

    // Check the head against the model
    a_order : assert property (@(posedge clk) disable iff (!rst_n) empty || pop_data == model_data[0]);

endmodule
