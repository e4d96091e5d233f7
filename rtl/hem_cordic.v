// Pipelined CORDIC

module hem_cordic (
    clk,
    rst_n,
    in_valid,
    in_angle,
    out_valid,
    out_cos,
    out_sin
);

    `include "hem_params.vh"

    localparam integer ITERATIONS = 22;
    localparam integer FRAC_W = 26;
    localparam integer RESULT_W = FRAC_W + 2;
    localparam integer Z_W = 28;
    localparam integer Z_SHIFT = Z_W - HEM_ANGLE_W;

    localparam signed [RESULT_W-1:0] X_START = 28'sd40752055;

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    input wire [HEM_ANGLE_W-1:0] in_angle;
    output wire out_valid;
    output wire [RESULT_W-1:0] out_cos;
    output wire [RESULT_W-1:0] out_sin;

    // Arctangent of 2^-i, 2^28 per turn
    function automatic [Z_W-1:0] atan_entry;
        input integer i;
        begin
            case (i)
                0:       atan_entry = 28'd33554432;
                1:       atan_entry = 28'd19808338;
                2:       atan_entry = 28'd10466182;
                3:       atan_entry = 28'd5312797;
                4:       atan_entry = 28'd2666708;
                5:       atan_entry = 28'd1334654;
                6:       atan_entry = 28'd667490;
                7:       atan_entry = 28'd333765;
                8:       atan_entry = 28'd166885;
                9:       atan_entry = 28'd83443;
                10:      atan_entry = 28'd41722;
                11:      atan_entry = 28'd20861;
                12:      atan_entry = 28'd10430;
                13:      atan_entry = 28'd5215;
                14:      atan_entry = 28'd2608;
                15:      atan_entry = 28'd1304;
                16:      atan_entry = 28'd652;
                17:      atan_entry = 28'd326;
                18:      atan_entry = 28'd163;
                19:      atan_entry = 28'd81;
                20:      atan_entry = 28'd41;
                default: atan_entry = 28'd20;
            endcase
        end
    endfunction

    wire       [HEM_ANGLE_W-1:0] dcu_fold_angle;
    wire                         dcu_fold_neg;

    reg                          dcu_valid      [0:ITERATIONS];
    reg                          dcu_neg        [0:ITERATIONS];
    reg signed [   RESULT_W-1:0] dcu_x          [0:ITERATIONS];
    reg signed [   RESULT_W-1:0] dcu_y          [0:ITERATIONS];
    reg signed [        Z_W-1:0] dcu_z          [0:ITERATIONS];

    reg                          dcu_valid_out;
    reg signed [   RESULT_W-1:0] dcu_cos_out;
    reg signed [   RESULT_W-1:0] dcu_sin_out;


    // Fold the left half plane onto the right
    assign dcu_fold_neg   = in_angle[HEM_ANGLE_W-1] ^ in_angle[HEM_ANGLE_W-2];
    assign dcu_fold_angle = {in_angle[HEM_ANGLE_W-1] ^ dcu_fold_neg, in_angle[HEM_ANGLE_W-2:0]};

    // Load the start vector
    always @(*) begin
        dcu_valid[0] = in_valid;
        dcu_neg[0]   = dcu_fold_neg;
        dcu_x[0]     = X_START;
        dcu_y[0]     = {RESULT_W{1'b0}};
        dcu_z[0]     = $signed({dcu_fold_angle, {Z_SHIFT{1'b0}}});
    end

    // Rotate one micro-step per stage
    genvar stage;
    generate
        for (stage = 0; stage < ITERATIONS; stage = stage + 1) begin : g_iter
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    dcu_valid[stage+1] <= 1'b0;
                end else begin
                    dcu_valid[stage+1] <= dcu_valid[stage];
                end
            end

            always @(posedge clk) begin
                dcu_neg[stage+1] <= dcu_neg[stage];
                if (!dcu_z[stage][Z_W-1]) begin
                    dcu_x[stage+1] <= dcu_x[stage] - (dcu_y[stage] >>> stage);
                    dcu_y[stage+1] <= dcu_y[stage] + (dcu_x[stage] >>> stage);
                    dcu_z[stage+1] <= dcu_z[stage] - $signed(atan_entry(stage));
                end else begin
                    dcu_x[stage+1] <= dcu_x[stage] + (dcu_y[stage] >>> stage);
                    dcu_y[stage+1] <= dcu_y[stage] - (dcu_x[stage] >>> stage);
                    dcu_z[stage+1] <= dcu_z[stage] + $signed(atan_entry(stage));
                end
            end
        end
    endgenerate

    // Undo the fold
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dcu_valid_out <= 1'b0;
        end else begin
            dcu_valid_out <= dcu_valid[ITERATIONS];
        end
    end

    always @(posedge clk) begin
        if (dcu_neg[ITERATIONS]) begin
            dcu_cos_out <= -dcu_x[ITERATIONS];
            dcu_sin_out <= -dcu_y[ITERATIONS];
        end else begin
            dcu_cos_out <= dcu_x[ITERATIONS];
            dcu_sin_out <= dcu_y[ITERATIONS];
        end
    end

    assign out_valid = dcu_valid_out;
    assign out_cos   = $unsigned(dcu_cos_out);
    assign out_sin   = $unsigned(dcu_sin_out);

endmodule
