// Refiner sequential divider

module hem_refiner_div #(
    parameter integer NUM_W   = 48,
    parameter integer DEN_W   = 13,
    parameter integer COUNT_W = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_start,
    input  wire [NUM_W-1:0] in_numerator,
    input  wire [DEN_W-1:0] in_denominator,
    output wire             out_done,
    output wire [NUM_W-1:0] out_quotient
);

    reg                div_busy;
    reg                div_done;
    reg  [COUNT_W-1:0] div_step;
    reg  [  DEN_W-1:0] div_rem;
    reg  [  NUM_W-1:0] div_shift;
    reg  [  DEN_W-1:0] div_den;

    wire [    DEN_W:0] div_trial;
    wire [    DEN_W:0] div_diff;
    wire               div_fits;

    // Restoring division, one quotient bit per cycle from the top
    assign div_trial = {div_rem, div_shift[NUM_W-1]};
    assign div_diff  = div_trial - {1'b0, div_den};
    assign div_fits  = !div_diff[DEN_W];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            div_busy <= 1'b0;
            div_done <= 1'b0;
            div_step <= {COUNT_W{1'b0}};
        end else begin
            div_done <= 1'b0;
            if (in_start) begin
                div_busy <= 1'b1;
                div_step <= {COUNT_W{1'b0}};
            end else if (div_busy) begin
                div_step <= div_step + 1'b1;
                if (div_step == NUM_W[COUNT_W-1:0] - 1'b1) begin
                    div_busy <= 1'b0;
                    div_done <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (in_start) begin
            div_rem   <= {DEN_W{1'b0}};
            div_shift <= in_numerator;
            div_den   <= in_denominator;
        end else if (div_busy) begin
            div_rem   <= div_fits ? div_diff[DEN_W-1:0] : div_trial[DEN_W-1:0];
            div_shift <= {div_shift[NUM_W-2:0], div_fits};
        end
    end

    assign out_done     = div_done;
    assign out_quotient = div_shift;

endmodule
