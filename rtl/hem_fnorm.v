// Leading-zero normalizer

module hem_fnorm #(
    parameter integer WIDTH  = 31,
    parameter integer FINE_W = 5,
    parameter integer EXP_W  = 12,
    parameter integer EXPS   = 1
) (
    clk,
    in_mag,
    in_exp,
    out_zeros,
    out_mag,
    out_exp
);

    localparam integer ZERO_W = $clog2(WIDTH + 1);
    localparam integer TOP = WIDTH - 1;

    input wire clk;
    input wire [WIDTH-1:0] in_mag;
    input wire [EXPS*EXP_W-1:0] in_exp;
    output wire [ZERO_W-1:0] out_zeros;
    output wire [WIDTH-1:0] out_mag;
    output wire [EXPS*EXP_W-1:0] out_exp;

    // Encode the position of the top set bit, WIDTH for zero
    function [ZERO_W-1:0] leading_zeros;
        input [WIDTH-1:0] value;
        integer position;
        begin
            leading_zeros = WIDTH[ZERO_W-1:0];
            for (position = 0; position < WIDTH; position = position + 1) begin
                if (value[position]) leading_zeros = TOP[ZERO_W-1:0] - position[ZERO_W-1:0];
            end
        end
    endfunction

    wire [    ZERO_W-1:0] norm_zeros;
    reg  [    ZERO_W-1:0] norm_zeros_s1;
    reg  [     WIDTH-1:0] norm_mag_s1;
    reg  [EXPS*EXP_W-1:0] norm_exp_s1;

    // Count leading zeros and shift by the count's upper bits. The low FINE_W
    // bits are shifted after the register, which splits the shifter between the
    // two stages.
    assign norm_zeros = leading_zeros(in_mag);

    always @(posedge clk) begin
        norm_zeros_s1 <= norm_zeros;
        norm_exp_s1   <= in_exp;
    end

    generate
        if (FINE_W < ZERO_W) begin : g_coarse
            always @(posedge clk) begin
                norm_mag_s1 <= in_mag << {norm_zeros[ZERO_W-1:FINE_W], {FINE_W{1'b0}}};
            end
        end else begin : g_fine_only
            always @(posedge clk) begin
                norm_mag_s1 <= in_mag;
            end
        end
    endgenerate

    // Finish the shift and lower each exponent by the count
    assign out_zeros = norm_zeros_s1;
    assign out_mag   = norm_mag_s1 << norm_zeros_s1[FINE_W-1:0];

    genvar exp_index;
    generate
        for (exp_index = 0; exp_index < EXPS; exp_index = exp_index + 1) begin : g_exp
            assign out_exp[exp_index*EXP_W+:EXP_W] = norm_exp_s1[exp_index*EXP_W+:EXP_W]
                                                   - {{(EXP_W - ZERO_W) {1'b0}}, norm_zeros_s1};
        end
    endgenerate

endmodule
