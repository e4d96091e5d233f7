// Solver determinants and numerators

module hem_solver_cramer (
    clk,
    rst_n,
    slv_clear,
    slv_3d,
    reg_cond_thr,
    slv_row_valid,
    slv_row_op,
    slv_row_meta,
    slv_row_u,
    slv_row_b,
    slv_num_valid,
    slv_num_phase,
    slv_num_meta,
    slv_num_n,
    slv_det_valid,
    slv_det_neg,
    slv_det_drop,
    slv_det_msb,
    slv_det_abs,
    slv_det_mant
);

    `include "hem_params.vh"

    localparam integer COS_W = HEM_COS_W;
    localparam integer U_W = HEM_U3_W;
    localparam integer B_W = 24;
    localparam integer C_W = 2 * COS_W;
    localparam integer N_W = 62;
    localparam integer DET_W = 56;
    localparam integer LOW_W = 38;
    localparam integer MID_W = 41;
    localparam integer HIGH_W = 26;
    localparam integer UP_W = N_W - 18;
    localparam integer COND_W = 16;
    localparam integer OP_W = 2;
    localparam integer META_W = 3;
    localparam integer MSB_W = 6;
    localparam integer MANT_W = 32;

    input wire clk;
    input wire rst_n;
    input wire slv_clear;
    input wire slv_3d;
    input wire [COND_W-1:0] reg_cond_thr;
    input wire slv_row_valid;
    input wire [OP_W-1:0] slv_row_op;
    input wire [META_W-1:0] slv_row_meta;
    input wire [HEM_U3_W-1:0] slv_row_u;
    input wire [B_W-1:0] slv_row_b;
    output reg slv_num_valid;
    output reg [OP_W-1:0] slv_num_phase;
    output reg [META_W-1:0] slv_num_meta;
    output reg [N_W-1:0] slv_num_n;
    output wire slv_det_valid;
    output wire slv_det_neg;
    output wire slv_det_drop;
    output wire [MSB_W-1:0] slv_det_msb;
    output wire [DET_W-1:0] slv_det_abs;
    output wire [MANT_W-1:0] slv_det_mant;

    // Matrix entry u[row][column]
    function [COS_W-1:0] entry;
        input [3*U_W-1:0] rows;
        input [1:0] row;
        input [1:0] column;
        reg [U_W-1:0] picked;
        begin
            picked = (row == 2'd0) ? rows[0+:U_W] : (row == 2'd1) ? rows[U_W+:U_W] : rows[2*U_W+:U_W];
            entry = (column == 2'd0) ? picked[0+:COS_W] :
              (column == 2'd1) ? picked[COS_W+:COS_W] : picked[2*COS_W+:COS_W];
        end
    endfunction

    function [1:0] next_column;
        input [1:0] column;
        input [1:0] step;
        reg [2:0] sum;
        begin
            sum = {1'b0, column} + {1'b0, step};
            next_column = (sum >= 3'd3) ? sum[1:0] + 2'd1 : sum[1:0];
        end
    endfunction

    // Signed product of two cosines
    function signed [2*COS_W-1:0] cos_product;
        input [COS_W-1:0] a;
        input [COS_W-1:0] b;
        begin
            cos_product = $signed(a) * $signed(b);
        end
    endfunction

    reg  [  U_W-1:0] slv_row_u0;
    reg  [  U_W-1:0] slv_row_u1;
    reg  [  B_W-1:0] slv_row_b0;
    reg  [  B_W-1:0] slv_row_b1;
    reg              slv_q0_valid;
    reg  [      1:0] slv_q0_phase;
    reg  [      1:0] slv_q0_col_a;
    reg  [      1:0] slv_q0_col_b;
    reg  [      2:0] slv_q0_meta;
    reg  [3*U_W-1:0] slv_q0_u;
    reg  [3*B_W-1:0] slv_q0_b;
    wire             slv_q0_load;

    assign slv_q0_load = slv_row_valid && slv_row_op == 2'd2;

    // Column c of the cofactor matrix, one column per cycle
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_q0_valid <= 1'b0;
            slv_q0_phase <= 2'd0;
            slv_q0_col_a <= 2'd1;
            slv_q0_col_b <= 2'd2;
            slv_q0_meta  <= 3'd0;
        end else begin
            if (slv_clear) begin
                slv_q0_valid <= 1'b0;
                slv_q0_phase <= 2'd0;
                slv_q0_col_a <= next_column(2'd0, 2'd1);
                slv_q0_col_b <= next_column(2'd0, 2'd2);
            end else if (slv_q0_load) begin
                slv_q0_valid <= 1'b1;
                slv_q0_phase <= 2'd0;
                slv_q0_col_a <= next_column(2'd0, 2'd1);
                slv_q0_col_b <= next_column(2'd0, 2'd2);
                slv_q0_meta  <= slv_row_meta;
            end else if (slv_q0_valid) begin
                slv_q0_valid <= (slv_q0_phase != 2'd2);
                slv_q0_phase <= slv_q0_phase + 2'd1;
                slv_q0_col_a <= next_column(slv_q0_col_a, 2'd1);
                slv_q0_col_b <= next_column(slv_q0_col_b, 2'd1);
            end
        end
    end

    // Collect the three rows of a hypothesis
    always @(posedge clk) begin
        if (slv_row_valid && slv_row_op == 2'd0) begin
            slv_row_u0 <= slv_row_u;
            slv_row_b0 <= slv_row_b;
        end
        if (slv_row_valid && slv_row_op == 2'd1) begin
            slv_row_u1 <= slv_row_u;
            slv_row_b1 <= slv_row_b;
        end
        if (slv_q0_load && !slv_clear) begin
            slv_q0_u <= {slv_row_u, slv_row_u1, slv_row_u0};
            slv_q0_b <= {slv_row_b, slv_row_b1, slv_row_b0};
        end
    end

    // Register the column entries ahead of the multipliers, one pair per product
    // Keep the pairs apart, so that each entry loads only one multiplier.
    reg                 slv_pick_valid;
    reg     [      1:0] slv_pick_phase;
    reg     [      2:0] slv_pick_meta;
    reg     [3*B_W-1:0] slv_pick_b;
    reg     [COS_W-1:0] slv_pick_u0c;
    (* keep = "true" *)reg     [COS_W-1:0] slv_pick_left  [0:5];
    (* keep = "true" *)reg     [COS_W-1:0] slv_pick_right [0:5];
    wire    [COS_W-1:0] slv_entry_a    [0:2];
    wire    [COS_W-1:0] slv_entry_b    [0:2];
    integer             product;

    assign slv_entry_a[0] = entry(slv_q0_u, 2'd0, slv_q0_col_a);
    assign slv_entry_a[1] = entry(slv_q0_u, 2'd1, slv_q0_col_a);
    assign slv_entry_a[2] = entry(slv_q0_u, 2'd2, slv_q0_col_a);
    assign slv_entry_b[0] = entry(slv_q0_u, 2'd0, slv_q0_col_b);
    assign slv_entry_b[1] = entry(slv_q0_u, 2'd1, slv_q0_col_b);
    assign slv_entry_b[2] = entry(slv_q0_u, 2'd2, slv_q0_col_b);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_pick_valid <= 1'b0;
            slv_pick_phase <= 2'd0;
            slv_pick_meta  <= 3'd0;
        end else begin
            slv_pick_valid <= slv_q0_valid && !slv_clear;
            slv_pick_phase <= slv_q0_phase;
            slv_pick_meta  <= slv_q0_meta;
        end
    end

    // Products pa_j = u[j+1][a] u[j+2][b] and pb_j = u[j+1][b] u[j+2][a], rows mod 3
    always @(posedge clk) begin
        slv_pick_b   <= slv_q0_b;
        slv_pick_u0c <= entry(slv_q0_u, 2'd0, slv_q0_phase);
        for (product = 0; product < 3; product = product + 1) begin
            slv_pick_left[2*product]    <= slv_entry_a[(product+1)%3];
            slv_pick_right[2*product]   <= slv_entry_b[(product+2)%3];
            slv_pick_left[2*product+1]  <= slv_entry_b[(product+1)%3];
            slv_pick_right[2*product+1] <= slv_entry_a[(product+2)%3];
        end
    end

    reg                      slv_q1_valid;
    reg        [        1:0] slv_q1_phase;
    reg        [        2:0] slv_q1_meta;
    reg        [  3*B_W-1:0] slv_q1_b;
    reg        [  COS_W-1:0] slv_q1_u0c;
    reg signed [2*COS_W-1:0] slv_q1_pa0;
    reg signed [2*COS_W-1:0] slv_q1_pb0;
    reg signed [2*COS_W-1:0] slv_q1_pa1;
    reg signed [2*COS_W-1:0] slv_q1_pb1;
    reg signed [2*COS_W-1:0] slv_q1_pa2;
    reg signed [2*COS_W-1:0] slv_q1_pb2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_q1_valid <= 1'b0;
            slv_q1_phase <= 2'd0;
            slv_q1_meta  <= 3'd0;
        end else begin
            slv_q1_valid <= slv_pick_valid && !slv_clear;
            slv_q1_phase <= slv_pick_phase;
            slv_q1_meta  <= slv_pick_meta;
        end
    end

    always @(posedge clk) begin
        slv_q1_b   <= slv_pick_b;
        slv_q1_u0c <= slv_pick_u0c;
        slv_q1_pa0 <= cos_product(slv_pick_left[0], slv_pick_right[0]);
        slv_q1_pb0 <= cos_product(slv_pick_left[1], slv_pick_right[1]);
        slv_q1_pa1 <= cos_product(slv_pick_left[2], slv_pick_right[2]);
        slv_q1_pb1 <= cos_product(slv_pick_left[3], slv_pick_right[3]);
        slv_q1_pa2 <= cos_product(slv_pick_left[4], slv_pick_right[4]);
        slv_q1_pb2 <= cos_product(slv_pick_left[5], slv_pick_right[5]);
    end

    // Cofactors C[j][c] = pa - pb, as pa + not pb + 1 through the carry-select adder
    // Each product lies in [-(2^34 - 2^17), 2^34], so |C| < 2^35 and C fits
    // 36 bits exactly. Its upper part C[35:18] then fits an 18-bit operand.
    wire [2*C_W-1:0] slv_cs_c0;
    wire [2*C_W-1:0] slv_cs_c1;
    wire [2*C_W-1:0] slv_cs_c2;
    wire [  C_W-1:0] slv_c0;
    wire [  C_W-1:0] slv_c1;
    wire [  C_W-1:0] slv_c2;

    hem_csa #(
        .WIDTH(C_W)
    ) u_cs_c0 (
        .a    (slv_q1_pa0[C_W-1:0]),
        .b    (~slv_q1_pb0[C_W-1:0]),
        .c    ({{(C_W - 1) {1'b0}}, 1'b1}),
        .sum  (slv_cs_c0[C_W-1:0]),
        .carry(slv_cs_c0[2*C_W-1:C_W])
    );

    hem_csa #(
        .WIDTH(C_W)
    ) u_cs_c1 (
        .a    (slv_q1_pa1[C_W-1:0]),
        .b    (~slv_q1_pb1[C_W-1:0]),
        .c    ({{(C_W - 1) {1'b0}}, 1'b1}),
        .sum  (slv_cs_c1[C_W-1:0]),
        .carry(slv_cs_c1[2*C_W-1:C_W])
    );

    hem_csa #(
        .WIDTH(C_W)
    ) u_cs_c2 (
        .a    (slv_q1_pa2[C_W-1:0]),
        .b    (~slv_q1_pb2[C_W-1:0]),
        .c    ({{(C_W - 1) {1'b0}}, 1'b1}),
        .sum  (slv_cs_c2[C_W-1:0]),
        .carry(slv_cs_c2[2*C_W-1:C_W])
    );

    hem_add_cs #(
        .WIDTH(C_W),
        .SPLIT(C_W / 2)
    ) u_c0 (
        .a  (slv_cs_c0[C_W-1:0]),
        .b  (slv_cs_c0[2*C_W-1:C_W]),
        .sum(slv_c0)
    );

    hem_add_cs #(
        .WIDTH(C_W),
        .SPLIT(C_W / 2)
    ) u_c1 (
        .a  (slv_cs_c1[C_W-1:0]),
        .b  (slv_cs_c1[2*C_W-1:C_W]),
        .sum(slv_c1)
    );

    hem_add_cs #(
        .WIDTH(C_W),
        .SPLIT(C_W / 2)
    ) u_c2 (
        .a  (slv_cs_c2[C_W-1:0]),
        .b  (slv_cs_c2[2*C_W-1:C_W]),
        .sum(slv_c2)
    );

    reg             slv_q2_valid;
    reg [      1:0] slv_q2_phase;
    reg [      2:0] slv_q2_meta;
    reg [3*B_W-1:0] slv_q2_b;
    reg [COS_W-1:0] slv_q2_u0c;
    reg [  C_W-1:0] slv_q2_c0;
    reg [  C_W-1:0] slv_q2_c1;
    reg [  C_W-1:0] slv_q2_c2;
    (* keep = "true" *)reg [3*B_W-1:0] slv_q2_b_copy;
    (* keep = "true" *)reg [  C_W-1:0] slv_q2_c_copy [0:2];
    (* keep = "true" *)reg [  C_W-1:0] slv_q2_c0_det;
    (* keep = "true" *)reg [COS_W-1:0] slv_q2_u0c_low;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_q2_valid <= 1'b0;
            slv_q2_phase <= 2'd0;
            slv_q2_meta  <= 3'd0;
        end else begin
            slv_q2_valid <= slv_q1_valid && !slv_clear;
            slv_q2_phase <= slv_q1_phase;
            slv_q2_meta  <= slv_q1_meta;
        end
    end

    always @(posedge clk) begin
        slv_q2_b   <= slv_q1_b;
        slv_q2_u0c <= slv_q1_u0c;
        slv_q2_c0  <= slv_c0;
        slv_q2_c1  <= slv_c1;
        slv_q2_c2  <= slv_c2;

        // Copies for the cross products and the determinant terms, so that each
        // operand loads one multiplier
        slv_q2_b_copy    <= slv_q1_b;
        slv_q2_c_copy[0] <= slv_c0;
        slv_q2_c_copy[1] <= slv_c1;
        slv_q2_c_copy[2] <= slv_c2;
        slv_q2_c0_det    <= slv_c0;
        slv_q2_u0c_low   <= slv_q1_u0c;
    end

    // Partial products of b[j] C[j][c] and u[0][c] C[0][c], b and C split at bit 18
    function signed [37:0] mul_low_high;
        input [17:0] low;
        input [17:0] high;
        begin
            mul_low_high = $signed({1'b0, low}) * $signed({high[17], high});
        end
    endfunction

    function signed [24:0] mul_top;
        input [5:0] top;
        input [18:0] other;
        begin
            mul_top = $signed({{13{top[5]}}, top}) * $signed(other);
        end
    endfunction

    function [35:0] mul_low_low;
        input [17:0] a;
        input [17:0] b;
        begin
            mul_low_low = a * b;
        end
    endfunction

    reg                  slv_q3_valid;
    reg        [    1:0] slv_q3_phase;
    reg        [    2:0] slv_q3_meta;
    reg        [   35:0] slv_q3_ll     [0:2];
    reg signed [   37:0] slv_q3_lh     [0:2];
    reg signed [   24:0] slv_q3_hl     [0:2];
    reg signed [   24:0] slv_q3_hh     [0:2];
    reg signed [   37:0] slv_q3_dh;
    reg signed [   37:0] slv_q3_dl;
    wire       [B_W-1:0] slv_q2_bj     [0:2];
    wire       [B_W-1:0] slv_q2_bj_copy[0:2];
    wire       [C_W-1:0] slv_q2_cj     [0:2];
    integer              term;

    assign slv_q2_bj[0] = slv_q2_b[0*B_W+:B_W];
    assign slv_q2_bj[1] = slv_q2_b[1*B_W+:B_W];
    assign slv_q2_bj[2] = slv_q2_b[2*B_W+:B_W];
    assign slv_q2_bj_copy[0] = slv_q2_b_copy[0*B_W+:B_W];
    assign slv_q2_bj_copy[1] = slv_q2_b_copy[1*B_W+:B_W];
    assign slv_q2_bj_copy[2] = slv_q2_b_copy[2*B_W+:B_W];
    assign slv_q2_cj[0] = slv_q2_c0;
    assign slv_q2_cj[1] = slv_q2_c1;
    assign slv_q2_cj[2] = slv_q2_c2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_q3_valid <= 1'b0;
            slv_q3_phase <= 2'd0;
            slv_q3_meta  <= 3'd0;
        end else begin
            slv_q3_valid <= slv_q2_valid && !slv_clear;
            slv_q3_phase <= slv_q2_phase;
            slv_q3_meta  <= slv_q2_meta;
        end
    end

    always @(posedge clk) begin
        for (term = 0; term < 3; term = term + 1) begin
            slv_q3_ll[term] <= mul_low_low(slv_q2_bj[term][17:0], slv_q2_cj[term][17:0]);
            slv_q3_lh[term] <= mul_low_high(
                slv_q2_bj_copy[term][17:0], slv_q2_c_copy[term][C_W-1:18]
            );
            slv_q3_hl[term] <= mul_top(
                slv_q2_bj_copy[term][B_W-1:18], {1'b0, slv_q2_c_copy[term][17:0]}
            );
            slv_q3_hh[term] <= mul_top(
                slv_q2_bj[term][B_W-1:18], {slv_q2_cj[term][C_W-1], slv_q2_cj[term][C_W-1:18]}
            );
        end
        slv_q3_dh <= $signed(slv_q2_u0c) * $signed(slv_q2_c0_det[C_W-1:18]);
        slv_q3_dl <= $signed(
            {1'b0, slv_q2_c0_det[17:0]}
        ) * $signed(
            {slv_q2_u0c_low[COS_W-1], slv_q2_u0c_low}
        );
    end

    // Sum the partial products in columns of weight 1, 2^18 and 2^36
    function [LOW_W-1:0] ext_ll;
        input [35:0] value;
        begin
            ext_ll = {{(LOW_W - 36) {1'b0}}, value};
        end
    endfunction

    function [MID_W-1:0] ext_lh;
        input [37:0] value;
        begin
            ext_lh = {{(MID_W - 38) {value[37]}}, value};
        end
    endfunction

    function [MID_W-1:0] ext_hl;
        input [24:0] value;
        begin
            ext_hl = {{(MID_W - 25) {value[24]}}, value};
        end
    endfunction

    function [HIGH_W-1:0] ext_hh;
        input [24:0] value;
        begin
            ext_hh = {{(HIGH_W - 25) {value[24]}}, value};
        end
    endfunction

    wire [2*LOW_W-1:0] slv_cs_low;
    wire [2*MID_W-1:0] slv_cs_lh;
    wire [2*MID_W-1:0] slv_cs_hl;
    wire [2*MID_W-1:0] slv_cs_mix;
    wire [2*MID_W-1:0] slv_cs_mid;
    wire [  LOW_W-1:0] slv_low_sum;
    wire [  MID_W-1:0] slv_mid_sum;
    wire [       37:0] slv_td_upper;

    hem_csa #(
        .WIDTH(LOW_W)
    ) u_cs_low (
        .a    (ext_ll(slv_q3_ll[0])),
        .b    (ext_ll(slv_q3_ll[1])),
        .c    (ext_ll(slv_q3_ll[2])),
        .sum  (slv_cs_low[LOW_W-1:0]),
        .carry(slv_cs_low[2*LOW_W-1:LOW_W])
    );

    hem_csa #(
        .WIDTH(MID_W)
    ) u_cs_lh (
        .a    (ext_lh(slv_q3_lh[0][37:0])),
        .b    (ext_lh(slv_q3_lh[1][37:0])),
        .c    (ext_lh(slv_q3_lh[2][37:0])),
        .sum  (slv_cs_lh[MID_W-1:0]),
        .carry(slv_cs_lh[2*MID_W-1:MID_W])
    );

    hem_csa #(
        .WIDTH(MID_W)
    ) u_cs_hl (
        .a    (ext_hl(slv_q3_hl[0][24:0])),
        .b    (ext_hl(slv_q3_hl[1][24:0])),
        .c    (ext_hl(slv_q3_hl[2][24:0])),
        .sum  (slv_cs_hl[MID_W-1:0]),
        .carry(slv_cs_hl[2*MID_W-1:MID_W])
    );

    hem_csa #(
        .WIDTH(MID_W)
    ) u_cs_mix (
        .a    (slv_cs_lh[MID_W-1:0]),
        .b    (slv_cs_lh[2*MID_W-1:MID_W]),
        .c    (slv_cs_hl[MID_W-1:0]),
        .sum  (slv_cs_mix[MID_W-1:0]),
        .carry(slv_cs_mix[2*MID_W-1:MID_W])
    );

    hem_csa #(
        .WIDTH(MID_W)
    ) u_cs_mid (
        .a    (slv_cs_mix[MID_W-1:0]),
        .b    (slv_cs_mix[2*MID_W-1:MID_W]),
        .c    (slv_cs_hl[2*MID_W-1:MID_W]),
        .sum  (slv_cs_mid[MID_W-1:0]),
        .carry(slv_cs_mid[2*MID_W-1:MID_W])
    );

    hem_add_cs #(
        .WIDTH(LOW_W),
        .SPLIT(19)
    ) u_low_sum (
        .a  (slv_cs_low[LOW_W-1:0]),
        .b  (slv_cs_low[2*LOW_W-1:LOW_W]),
        .sum(slv_low_sum)
    );

    hem_add_cs #(
        .WIDTH(MID_W),
        .SPLIT(20)
    ) u_mid_sum (
        .a  (slv_cs_mid[MID_W-1:0]),
        .b  (slv_cs_mid[2*MID_W-1:MID_W]),
        .sum(slv_mid_sum)
    );

    // Upper bits of u[0][c] C[0][c]
    hem_add_cs #(
        .WIDTH(38),
        .SPLIT(19)
    ) u_td_upper (
        .a  (slv_q3_dh[37:0]),
        .b  ({{18{slv_q3_dl[37]}}, slv_q3_dl[37:18]}),
        .sum(slv_td_upper)
    );

    reg              slv_q4_valid;
    reg [       1:0] slv_q4_phase;
    reg [       2:0] slv_q4_meta;
    reg [ LOW_W-1:0] slv_q4_low;
    reg [ MID_W-1:0] slv_q4_mid;
    reg [HIGH_W-1:0] slv_q4_high;
    reg [ DET_W-1:0] slv_q4_td;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_q4_valid <= 1'b0;
            slv_q4_phase <= 2'd0;
            slv_q4_meta  <= 3'd0;
        end else begin
            slv_q4_valid <= slv_q3_valid && !slv_clear;
            slv_q4_phase <= slv_q3_phase;
            slv_q4_meta  <= slv_q3_meta;
        end
    end

    always @(posedge clk) begin
        slv_q4_low <= slv_low_sum;
        slv_q4_mid <= slv_mid_sum;
        slv_q4_high <= ext_hh(
            slv_q3_hh[0][24:0]
        ) + ext_hh(
            slv_q3_hh[1][24:0]
        ) + ext_hh(
            slv_q3_hh[2][24:0]
        );
        slv_q4_td <= {slv_td_upper[DET_W-19:0], slv_q3_dl[17:0]};
    end

    // Reduce the columns of N above bit 18 and accumulate D over the columns
    wire [2*UP_W-1:0] slv_cs_up;
    wire [ DET_W-1:0] slv_det_sum;
    wire [  UP_W-1:0] slv_up_sum;

    hem_csa #(
        .WIDTH(UP_W)
    ) u_cs_up (
        .a    ({slv_q4_high[UP_W-19:0], 18'd0}),
        .b    ({{(UP_W - MID_W) {slv_q4_mid[MID_W-1]}}, slv_q4_mid}),
        .c    ({{(UP_W - LOW_W + 18) {1'b0}}, slv_q4_low[LOW_W-1:18]}),
        .sum  (slv_cs_up[UP_W-1:0]),
        .carry(slv_cs_up[2*UP_W-1:UP_W])
    );

    reg              slv_q5_valid;
    reg [       1:0] slv_q5_phase;
    reg [       2:0] slv_q5_meta;
    reg [2*UP_W-1:0] slv_q5_up;
    reg [      17:0] slv_q5_low;
    reg [ DET_W-1:0] slv_q5_det;

    hem_add_cs #(
        .WIDTH(DET_W),
        .SPLIT(28)
    ) u_det_sum (
        .a  (slv_q5_det),
        .b  (slv_q4_td),
        .sum(slv_det_sum)
    );

    hem_add_cs #(
        .WIDTH(UP_W),
        .SPLIT(22)
    ) u_up_sum (
        .a  (slv_q5_up[UP_W-1:0]),
        .b  (slv_q5_up[2*UP_W-1:UP_W]),
        .sum(slv_up_sum)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slv_q5_valid  <= 1'b0;
            slv_q5_phase  <= 2'd0;
            slv_q5_meta   <= 3'd0;
            slv_num_valid <= 1'b0;
            slv_num_phase <= 2'd0;
            slv_num_meta  <= 3'd0;
        end else begin
            slv_q5_valid  <= slv_q4_valid && !slv_clear;
            slv_q5_phase  <= slv_q4_phase;
            slv_q5_meta   <= slv_q4_meta;
            slv_num_valid <= slv_q5_valid && !slv_clear;
            slv_num_phase <= slv_q5_phase;
            slv_num_meta  <= slv_q5_meta;
        end
    end

    // Column 0 starts the determinant sum
    always @(posedge clk) begin
        slv_q5_up  <= slv_cs_up;
        slv_q5_low <= slv_q4_low[17:0];
        if (slv_q4_valid) begin
            slv_q5_det <= (slv_q4_phase == 2'd0) ? slv_q4_td : slv_det_sum;
        end
        slv_num_n <= {slv_up_sum, slv_q5_low};
    end

    // Determinant: sign, magnitude, conditioning and normalization
    hem_solver_det u_det (
        .clk          (clk),
        .rst_n        (rst_n),
        .slv_clear    (slv_clear),
        .slv_3d       (slv_3d),
        .reg_cond_thr (reg_cond_thr),
        .slv_sum_valid(slv_q5_valid && slv_q5_phase == 2'd2),
        .slv_sum_det  (slv_q5_det),
        .slv_det_valid(slv_det_valid),
        .slv_det_neg  (slv_det_neg),
        .slv_det_drop (slv_det_drop),
        .slv_det_msb  (slv_det_msb),
        .slv_det_abs  (slv_det_abs),
        .slv_det_mant (slv_det_mant)
    );

endmodule
