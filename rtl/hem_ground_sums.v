// Ground pass sums

module hem_ground_sums (
    clk,
    rst_n,
    in_clear,
    in_valid,
    in_last,
    in_cand,
    in_q,
    in_first,
    in_second,
    out_done,
    out_count,
    out_sums
);

    `include "hem_params.vh"
    `include "hem_ground.vh"

    localparam integer LANES = GND_LANES;
    localparam integer Q_W = GND_WEIGHT_W;
    localparam integer QD_W = 22;
    localparam integer QDD_W = 35;
    localparam integer SUM_W = GND_SUM_W;
    localparam integer N_W = GND_N_W;

    input wire clk;
    input wire rst_n;
    input wire in_clear;
    input wire in_valid;
    input wire in_last;
    input wire [LANES-1:0] in_cand;
    input wire [LANES*Q_W-1:0] in_q;
    input wire [LANES*3*QD_W-1:0] in_first;
    input wire [LANES*6*QDD_W-1:0] in_second;
    output wire out_done;
    output wire [N_W-1:0] out_count;
    output wire [GND_SUMS_W-1:0] out_sums;

    // Stage valid and last marks
    reg [1:0] sum_valid;
    reg [1:0] sum_last;
    reg sum_done;

    // Candidate counts
    reg [1:0] sum_pair_n [0:1];
    reg [2:0] sum_row_n;
    reg [N_W-1:0] sum_n;

    // Lane terms of every sum, sign-extended
    wire [SUM_W-1:0] trm_lane [0:GND_SUMS*LANES-1];

    genvar gs;
    genvar gl;

    // Extend the lane terms
    generate
        for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
            wire [Q_W-1:0] q;
            assign q = in_q[gl*Q_W+:Q_W];
            assign trm_lane[GND_SUM_S0*LANES+gl] = {{(SUM_W - Q_W) {1'b0}}, q};
            for (gs = 0; gs < 3; gs = gs + 1) begin : g_first
                wire [QD_W-1:0] term;
                assign term = in_first[(gl*3+gs)*QD_W+:QD_W];
                assign trm_lane[(GND_SUM_SX+gs)*LANES+gl] = {{(SUM_W - QD_W) {term[QD_W-1]}}, term};
            end
            for (gs = 0; gs < 6; gs = gs + 1) begin : g_second
                wire [QDD_W-1:0] term;
                assign term = in_second[(gl*6+gs)*QDD_W+:QDD_W];
                assign trm_lane[(GND_SUM_SXX+gs)*LANES+gl] = {{(SUM_W - QDD_W) {term[QDD_W-1]}}, term};
            end
        end
    endgenerate

    // Marks through the two tree stages
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sum_valid <= 2'b00;
            sum_last  <= 2'b00;
            sum_done  <= 1'b0;
        end else begin
            sum_valid <= {sum_valid[0], in_valid};
            sum_last  <= {sum_last[0], in_valid && in_last};
            sum_done  <= sum_valid[1] && sum_last[1];
        end
    end

    // Count the candidates, pairs first
    always @(posedge clk) begin
        sum_pair_n[0] <= {1'b0, in_cand[0]} + {1'b0, in_cand[1]};
        sum_pair_n[1] <= {1'b0, in_cand[2]} + {1'b0, in_cand[3]};
        sum_row_n     <= {1'b0, sum_pair_n[0]} + {1'b0, sum_pair_n[1]};
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sum_n <= {N_W{1'b0}};
        end else if (in_clear) begin
            sum_n <= {N_W{1'b0}};
        end else if (sum_valid[1]) begin
            sum_n <= sum_n + {{(N_W - 3) {1'b0}}, sum_row_n};
        end
    end

    // Add the pairs, the row and the accumulator of every sum
    generate
        for (gs = 0; gs < GND_SUMS; gs = gs + 1) begin : g_sum
            wire [SUM_W-1:0] pair_low;
            wire [SUM_W-1:0] pair_high;
            wire [SUM_W-1:0] row;
            wire [SUM_W-1:0] next;
            reg [SUM_W-1:0] pair_low_s1;
            reg [SUM_W-1:0] pair_high_s1;
            reg [SUM_W-1:0] row_s2;
            reg [SUM_W-1:0] total;

            hem_add_cs #(
                .WIDTH(SUM_W),
                .SPLIT(SUM_W / 2)
            ) u_pair_low (
                .a  (trm_lane[gs*LANES+0]),
                .b  (trm_lane[gs*LANES+1]),
                .sum(pair_low)
            );

            hem_add_cs #(
                .WIDTH(SUM_W),
                .SPLIT(SUM_W / 2)
            ) u_pair_high (
                .a  (trm_lane[gs*LANES+2]),
                .b  (trm_lane[gs*LANES+3]),
                .sum(pair_high)
            );

            hem_add_cs #(
                .WIDTH(SUM_W),
                .SPLIT(SUM_W / 2)
            ) u_row (
                .a  (pair_low_s1),
                .b  (pair_high_s1),
                .sum(row)
            );

            hem_add_cs #(
                .WIDTH(SUM_W),
                .SPLIT(SUM_W / 2)
            ) u_acc (
                .a  (total),
                .b  (row_s2),
                .sum(next)
            );

            always @(posedge clk) begin
                pair_low_s1  <= pair_low;
                pair_high_s1 <= pair_high;
                row_s2       <= row;
            end

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    total <= {SUM_W{1'b0}};
                end else if (in_clear) begin
                    total <= {SUM_W{1'b0}};
                end else if (sum_valid[1]) begin
                    total <= next;
                end
            end

            assign out_sums[gs*SUM_W+:SUM_W] = total;
        end
    endgenerate

    // Outputs
    assign out_done  = sum_done;
    assign out_count = sum_n;

endmodule
