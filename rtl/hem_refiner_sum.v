// Refiner lane sum and accumulator

module hem_refiner_sum #(
    parameter integer IN_W   = 36,
    parameter integer SIGNED = 1,
    parameter integer ACC_W  = 48,
    parameter integer LANES  = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_clear,
    input  wire                  in_valid,
    input  wire [LANES*IN_W-1:0] in_terms,
    output wire                  out_valid,
    output wire [     ACC_W-1:0] out_total
);

    // The tree below is laid out for 16 lanes
    localparam integer LEVELS = 4;
    localparam integer NODES = LANES - 1;
    localparam integer NODE_W = IN_W + LEVELS;
    localparam integer WIDE_ADD = 32;

    reg  [      LEVELS-1:0] sum_valid;
    wire [NODES*NODE_W-1:0] sum_node;
    wire [LANES*NODE_W-1:0] sum_leaf;
    reg  [       ACC_W-1:0] sum_total;
    reg                     sum_done;
    wire [       ACC_W-1:0] sum_next;
    wire [       ACC_W-1:0] sum_root;

    genvar gl;
    genvar gn;

    // Extend every lane term to the node width
    generate
        for (gl = 0; gl < LANES; gl = gl + 1) begin : g_leaf
            wire extend_bit;
            assign extend_bit = (SIGNED != 0) && in_terms[gl*IN_W+IN_W-1];
            assign sum_leaf[gl*NODE_W+:NODE_W] = {{LEVELS{extend_bit}}, in_terms[gl*IN_W+:IN_W]};
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sum_valid <= {LEVELS{1'b0}};
        end else begin
            sum_valid <= {sum_valid[LEVELS-2:0], in_valid};
        end
    end

    // Add pairs, one tree level per stage, level l from node LANES - (LANES >> l)
    generate
        for (gn = 0; gn < NODES; gn = gn + 1) begin : g_node
            localparam integer LEVEL = (gn < 8) ? 0 : (gn < 12) ? 1 : (gn < 14) ? 2 : 3;
            localparam integer BASE = LANES - (LANES >> LEVEL);
            localparam integer PREV = LANES - (LANES >> (LEVEL - 1 + (LEVEL == 0)));
            localparam integer SLOT = gn - BASE;
            wire [NODE_W-1:0] left;
            wire [NODE_W-1:0] right;
            wire [NODE_W-1:0] total;
            reg  [NODE_W-1:0] node;

            if (LEVEL == 0) begin : g_from_leaf
                assign left  = sum_leaf[(2*SLOT)*NODE_W+:NODE_W];
                assign right = sum_leaf[(2*SLOT+1)*NODE_W+:NODE_W];
            end else begin : g_from_node
                assign left  = sum_node[(PREV+2*SLOT)*NODE_W+:NODE_W];
                assign right = sum_node[(PREV+2*SLOT+1)*NODE_W+:NODE_W];
            end

            if (NODE_W > WIDE_ADD) begin : g_wide
                hem_add_cs #(
                    .WIDTH(NODE_W),
                    .SPLIT(NODE_W / 2)
                ) u_add (
                    .a  (left),
                    .b  (right),
                    .sum(total)
                );
            end else begin : g_narrow
                assign total = left + right;
            end

            always @(posedge clk) begin
                if ((LEVEL == 0) ? in_valid : sum_valid[LEVEL-1+(LEVEL==0)]) begin
                    node <= total;
                end
            end

            assign sum_node[gn*NODE_W+:NODE_W] = node;
        end
    endgenerate

    // Accumulate row totals
    assign sum_root = {
        {(ACC_W - NODE_W) {(SIGNED != 0) && sum_node[NODES*NODE_W-1]}},
        sum_node[(NODES-1)*NODE_W+:NODE_W]
    };

    generate
        if (ACC_W > WIDE_ADD) begin : g_acc_wide
            hem_add_cs #(
                .WIDTH(ACC_W),
                .SPLIT(ACC_W / 2)
            ) u_acc (
                .a  (sum_total),
                .b  (sum_root),
                .sum(sum_next)
            );
        end else begin : g_acc_narrow
            assign sum_next = sum_total + sum_root;
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sum_done <= 1'b0;
        end else begin
            sum_done <= sum_valid[LEVELS-1] && !in_clear;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sum_total <= {ACC_W{1'b0}};
        end else if (in_clear) begin
            sum_total <= {ACC_W{1'b0}};
        end else if (sum_valid[LEVELS-1]) begin
            sum_total <= sum_next;
        end
    end

    assign out_valid = sum_done;
    assign out_total = sum_total;

endmodule
