// Floating-point reciprocal

module hem_frecip (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_a,
    out_valid,
    out_value
);

    `include "hem_params.vh"

    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer REM_W = MAG_W + 1;
    localparam integer QUO_W = MAG_W + 1;
    localparam integer XEXP_W = EXP_W + 2;
    localparam integer COUNT_W = 5;
    localparam integer LAST_STEP = QUO_W - 1;
    localparam signed [XEXP_W-1:0] EXP_MAX = $signed(HEM_FLT_EXP_MAX[XEXP_W-1:0]);
    localparam signed [XEXP_W-1:0] EXP_MIN = $signed(HEM_FLT_EXP_MIN[XEXP_W-1:0]);
    localparam signed [XEXP_W-1:0] EXP_BASE = -12'sd59;

    input wire clk;
    input wire rst_n;
    input wire in_valid;
    output wire in_ready;
    input wire [HEM_FLT_W-1:0] in_a;
    output wire out_valid;
    output wire [HEM_FLT_W-1:0] out_value;

    reg                         rcp_busy;
    reg                         rcp_finish;
    reg                         rcp_done;
    reg         [  COUNT_W-1:0] rcp_step;
    reg                         rcp_sign;
    reg                         rcp_zero;
    reg signed  [   XEXP_W-1:0] rcp_exp;
    reg         [    MAG_W-1:0] rcp_divisor;
    reg         [    REM_W-1:0] rcp_rem;
    reg         [    QUO_W-1:0] rcp_quo;
    reg         [HEM_FLT_W-1:0] rcp_value;

    wire        [   XEXP_W-1:0] rcp_exp_in;
    wire        [      REM_W:0] rcp_trial;
    wire                        rcp_fits;
    wire        [    MAG_W-1:0] rcp_rem_next;
    wire signed [   XEXP_W-1:0] rcp_exp_out;

    assign in_ready     = ~rcp_busy;
    assign rcp_exp_in   = {{2{in_a[HEM_FLT_W-2]}}, in_a[HEM_FLT_W-2:MAG_W]};

    // Restoring step of 2^59 / m, one quotient bit a cycle. The remainder stays
    // below m, so its doubled value fits in 31 bits.
    assign rcp_trial    = {1'b0, rcp_rem} - {2'b00, rcp_divisor};
    assign rcp_fits     = ~rcp_trial[REM_W];
    assign rcp_rem_next = rcp_fits ? rcp_trial[MAG_W-1:0] : rcp_rem[MAG_W-1:0];

    // Control
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rcp_busy   <= 1'b0;
            rcp_finish <= 1'b0;
            rcp_done   <= 1'b0;
            rcp_step   <= {COUNT_W{1'b0}};
        end else begin
            rcp_done   <= rcp_finish;
            rcp_finish <= 1'b0;
            if (in_valid && !rcp_busy) begin
                rcp_busy <= 1'b1;
                rcp_step <= {COUNT_W{1'b0}};
            end else if (rcp_busy && !rcp_finish) begin
                if (rcp_step == LAST_STEP[COUNT_W-1:0]) rcp_finish <= 1'b1;
                else rcp_step <= rcp_step + 1'b1;
            end else if (rcp_finish) begin
                rcp_busy <= 1'b0;
            end
        end
    end

    // Load the operand, then divide
    always @(posedge clk) begin
        if (in_valid && !rcp_busy) begin
            rcp_sign    <= in_a[HEM_FLT_W-1];
            rcp_zero    <= ~|in_a[MAG_W-1:0];
            rcp_exp     <= EXP_BASE - $signed(rcp_exp_in);
            rcp_divisor <= in_a[MAG_W-1:0];
            rcp_rem     <= {2'b01, {(REM_W - 2) {1'b0}}};
        end else if (rcp_busy && !rcp_finish) begin
            rcp_rem <= {rcp_rem_next, 1'b0};
            rcp_quo <= {rcp_quo[QUO_W-2:0], rcp_fits};
        end
    end

    // Normalize the quotient, which is 2^30 only for m = 2^29
    assign rcp_exp_out = rcp_exp + $signed({{(XEXP_W - 1) {1'b0}}, rcp_quo[QUO_W-1]});

    always @(posedge clk) begin
        if (rcp_finish) begin
            if (rcp_zero) begin
                rcp_value <= {rcp_sign, EXP_MAX[EXP_W-1:0], {MAG_W{1'b1}}};
            end else if (rcp_exp_out < EXP_MIN) begin
                rcp_value <= HEM_FLT_ZERO;
            end else if (rcp_quo[QUO_W-1]) begin
                rcp_value <= {rcp_sign, rcp_exp_out[EXP_W-1:0], 1'b1, {(MAG_W - 1) {1'b0}}};
            end else begin
                rcp_value <= {rcp_sign, rcp_exp_out[EXP_W-1:0], rcp_quo[MAG_W-1:0]};
            end
        end
    end

    assign out_valid = rcp_done;
    assign out_value = rcp_value;

endmodule
