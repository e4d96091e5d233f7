// Pipelined CORDIC

module hem_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [15:0] in_angle,
    output wire        out_valid,
    output wire [17:0] out_cos,
    output wire [17:0] out_sin
);

    `include "hem_params.vh"

    localparam integer ITERATIONS = 18;
    localparam integer XY_W = 24;
    localparam integer Z_W = 25;

    localparam signed [XY_W-1:0] X_START = 24'sd1273502;
    localparam signed [HEM_COS_W-1:0] COS_MAX = 18'sh1FFFF;
    localparam signed [HEM_COS_W-1:0] COS_MIN = -18'sh20000;

    // Arctangent of 2^-i, 2^24 per turn
    function automatic [Z_W-1:0] atan_entry;
        input integer i;
        begin
            case (i)
                0:       atan_entry = 25'd2097152;
                1:       atan_entry = 25'd1238021;
                2:       atan_entry = 25'd654136;
                3:       atan_entry = 25'd332050;
                4:       atan_entry = 25'd166669;
                5:       atan_entry = 25'd83416;
                6:       atan_entry = 25'd41718;
                7:       atan_entry = 25'd20860;
                8:       atan_entry = 25'd10430;
                9:       atan_entry = 25'd5215;
                10:      atan_entry = 25'd2608;
                11:      atan_entry = 25'd1304;
                12:      atan_entry = 25'd652;
                13:      atan_entry = 25'd326;
                14:      atan_entry = 25'd163;
                15:      atan_entry = 25'd81;
                16:      atan_entry = 25'd41;
                default: atan_entry = 25'd20;
            endcase
        end
    endfunction

    // Round off four fraction bits and clamp to Q1.17
    function automatic signed [HEM_COS_W-1:0] round_cos;
        input signed [XY_W-1:0] value;
        reg signed [XY_W-1:0] rounded;
        begin
            rounded = (value + 24'sd8) >>> 4;
            if (rounded > 24'sd131071) begin
                round_cos = COS_MAX;
            end else if (rounded < -24'sd131072) begin
                round_cos = COS_MIN;
            end else begin
                round_cos = $signed(rounded[HEM_COS_W-1:0]);
            end
        end
    endfunction

    wire        [         15:0] dcu_fold_angle;
    wire                        dcu_fold_neg;
    wire signed [      Z_W-1:0] dcu_z_start;

    reg                         dcu_valid      [0:ITERATIONS];
    reg                         dcu_neg        [0:ITERATIONS];
    reg signed  [     XY_W-1:0] dcu_x          [0:ITERATIONS];
    reg signed  [     XY_W-1:0] dcu_y          [0:ITERATIONS];
    reg signed  [      Z_W-1:0] dcu_z          [0:ITERATIONS];

    reg                         dcu_valid_rnd;
    reg                         dcu_neg_rnd;
    reg signed  [HEM_COS_W-1:0] dcu_cos_rnd;
    reg signed  [HEM_COS_W-1:0] dcu_sin_rnd;
    reg                         dcu_valid_out;
    reg signed  [HEM_COS_W-1:0] dcu_cos_out;
    reg signed  [HEM_COS_W-1:0] dcu_sin_out;


    // Fold the left half plane onto the right
    assign dcu_fold_neg   = in_angle[15] ^ in_angle[14];
    assign dcu_fold_angle = {in_angle[15] ^ dcu_fold_neg, in_angle[14:0]};
    assign dcu_z_start    = $signed({dcu_fold_angle[15], dcu_fold_angle, 8'd0});

    // Load the start vector
    always @(*) begin
        dcu_valid[0] = in_valid;
        dcu_neg[0]   = dcu_fold_neg;
        dcu_x[0]     = X_START;
        dcu_y[0]     = {XY_W{1'b0}};
        dcu_z[0]     = dcu_z_start;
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

    // Round to Q1.17
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dcu_valid_rnd <= 1'b0;
            dcu_valid_out <= 1'b0;
        end else begin
            dcu_valid_rnd <= dcu_valid[ITERATIONS];
            dcu_valid_out <= dcu_valid_rnd;
        end
    end

    always @(posedge clk) begin
        dcu_neg_rnd <= dcu_neg[ITERATIONS];
        dcu_cos_rnd <= round_cos(dcu_x[ITERATIONS]);
        dcu_sin_rnd <= round_cos(dcu_y[ITERATIONS]);
    end

    // Undo the fold
    always @(posedge clk) begin
        if (dcu_neg_rnd) begin
            dcu_cos_out <= (dcu_cos_rnd == COS_MIN) ? COS_MAX : -dcu_cos_rnd;
            dcu_sin_out <= (dcu_sin_rnd == COS_MIN) ? COS_MAX : -dcu_sin_rnd;
        end else begin
            dcu_cos_out <= dcu_cos_rnd;
            dcu_sin_out <= dcu_sin_rnd;
        end
    end

    assign out_valid = dcu_valid_out;
    assign out_cos   = $unsigned(dcu_cos_out);
    assign out_sin   = $unsigned(dcu_sin_out);

endmodule
