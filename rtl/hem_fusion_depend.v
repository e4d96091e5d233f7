// Fusion dependence test

module hem_fusion_depend (
    clk,
    rst_n,
    fus_dep_clear,
    fus_dep_take,
    fus_dep_pitch,
    fus_dep_held_in,
    fus_dep_failed,
    fus_dep_scratch,
    fus_dep_sums,
    fus_dep_held,
    fus_dep_kept
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_float_compare.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer ENTRIES = 20;
    localparam integer BANK_W = ENTRIES * FW;
    localparam integer SLOTS = 4;
    localparam integer ENTRY_YAW_YAW = 12;
    localparam integer ENTRY_PITCH_PITCH = 14;
    localparam integer ENTRY_LIMIT = 0;
    localparam [HEM_LDL_MAX_N-1:0] NO_STATES = 5'b00000;
    localparam [HEM_LDL_MAX_N-1:0] ZERO_USUAL = 5'b10110;

    input wire clk;
    input wire rst_n;

    // Test steps
    input wire fus_dep_clear;
    input wire fus_dep_take;
    input wire fus_dep_pitch;

    // Twist solve
    input wire [HEM_LDL_MAX_N-1:0] fus_dep_held_in;
    input wire [HEM_LDL_MAX_N-1:0] fus_dep_failed;
    // Only the limit, the shares and the diagonal entries of the failed rates are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [BANK_W-1:0] fus_dep_scratch;
    input wire [BANK_W-1:0] fus_dep_sums;
    /* verilator lint_on UNUSEDSIGNAL */

    // States held at their fallback, and states that keep their value
    output reg [HEM_LDL_MAX_N-1:0] fus_dep_held;
    output reg [HEM_LDL_MAX_N-1:0] fus_dep_kept;

    wire [           FW-1:0] fus_dep_limit;
    wire [           FW-1:0] fus_dep_diag;
    wire                     fus_dep_positive;
    wire [        SLOTS-1:0] fus_dep_share;
    wire [HEM_LDL_MAX_N-1:0] fus_dep_active;
    wire [HEM_LDL_MAX_N-1:0] fus_dep_hits;

    // Compare each state's share with 2^-4 of the rate's information
    // Slot i' of the program holds state i' for the states below the rate, and the rate's partner
    // (pitch rate for the yaw rate, yaw rate for the pitch rate) in slot 3.
    assign fus_dep_limit = fus_dep_scratch[ENTRY_LIMIT*FW+:FW];
    assign fus_dep_diag = fus_dep_pitch ? fus_dep_sums[ENTRY_PITCH_PITCH*FW+:FW] : fus_dep_sums[ENTRY_YAW_YAW*FW+:FW];
    assign fus_dep_positive = hem_float_greater(fus_dep_diag, {FW{1'b0}});

    genvar slot;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_share
            assign fus_dep_share[slot] = hem_float_greater(fus_dep_scratch[(4*slot+3)*FW+:FW], fus_dep_limit);
        end
    endgenerate

    assign fus_dep_active = ~(fus_dep_held_in | fus_dep_failed);
    assign fus_dep_hits = fus_dep_active & {
        fus_dep_pitch ? 1'b0 : fus_dep_share[3] && fus_dep_positive,
        fus_dep_pitch ? fus_dep_share[3] && fus_dep_positive : 1'b0,
        fus_dep_share[2] && fus_dep_positive,
        fus_dep_share[1] && fus_dep_positive,
        fus_dep_share[0] && fus_dep_positive
    };

    // Collect the states of both rates
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_dep_held <= NO_STATES;
            fus_dep_kept <= NO_STATES;
        end else if (fus_dep_clear) begin
            fus_dep_held <= NO_STATES;
            fus_dep_kept <= NO_STATES;
        end else if (fus_dep_take) begin
            fus_dep_held <= fus_dep_held | (fus_dep_hits & ZERO_USUAL);
            fus_dep_kept <= fus_dep_kept | (fus_dep_hits & ~ZERO_USUAL);
        end
    end

endmodule
