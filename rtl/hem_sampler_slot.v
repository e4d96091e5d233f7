// Sampler draw slot

module hem_sampler_slot #(
    parameter [31:0] POLY    = 32'h0040_0007,
    parameter [31:0] SALT    = 32'h6A09_E667,
    parameter [31:0] ZERO    = 32'h510E_527F,
    parameter integer EARLIER = 0
) (
    clk,
    rst_n,
    smp_clear,
    smp_seed,
    smp_mask,
    smp_accepted,
    smp_in_valid,
    smp_in_eos,
    smp_earlier_index,
    smp_move,
    smp_next_space,
    smp_retire,
    smp_index
);

    `include "hem_params.vh"

    localparam integer IDX_W = HEM_INDEX_W;
    localparam integer LFSR_W = 32;
    localparam integer COUNT_W = 4;
    localparam [COUNT_W-1:0] CANDIDATE_LAST = 4'd15;
    // Earlier slots whose indices a candidate must not repeat
    localparam [1:0] EARLIER_USED = (EARLIER >= 2) ? 2'b11 : (EARLIER == 1) ? 2'b01 : 2'b00;

    input wire clk;
    input wire rst_n;

    // Fit
    input wire smp_clear;
    input wire [LFSR_W-1:0] smp_seed;
    input wire [IDX_W-1:0] smp_mask;
    input wire [HEM_COUNT_W-1:0] smp_accepted;

    // Attempt from the slot before
    input wire smp_in_valid;
    input wire smp_in_eos;
    input wire [2*IDX_W-1:0] smp_earlier_index;

    // Hand-over to the slot after
    output wire smp_move;
    input wire smp_next_space;
    output wire smp_retire;
    output wire [IDX_W-1:0] smp_index;

    // Sixteen Galois steps, flattened to an XOR matrix by synthesis
    function [LFSR_W-1:0] leap16;
        input [LFSR_W-1:0] state;
        integer step;
        reg [LFSR_W-1:0] next;
        begin
            next = state;
            for (step = 0; step < 16; step = step + 1) begin
                next = {next[LFSR_W-2:0], 1'b0} ^ (next[LFSR_W-1] ? POLY : {LFSR_W{1'b0}});
            end
            leap16 = next;
        end
    endfunction

    reg  [ LFSR_W-1:0] smp_lfsr;
    reg  [COUNT_W-1:0] smp_count;
    reg                smp_done;
    reg  [  IDX_W-1:0] smp_result;
    wire [ LFSR_W-1:0] smp_leap;
    wire [ LFSR_W-1:0] smp_reseed;
    wire [  IDX_W-1:0] smp_candidate;
    wire               smp_distinct;
    wire               smp_draw;
    wire               smp_ok;
    wire               smp_giveup;
    wire               smp_out;

    // Draw a candidate and reject it when out of range or repeated
    assign smp_leap = leap16(smp_lfsr);
    assign smp_reseed = smp_seed ^ SALT;
    assign smp_candidate = smp_leap[IDX_W-1:0] & smp_mask;
    assign smp_distinct = (!EARLIER_USED[0] || (smp_candidate != smp_earlier_index[0+:IDX_W])) &&
                          (!EARLIER_USED[1] || (smp_candidate != smp_earlier_index[IDX_W+:IDX_W]));
    assign smp_draw = smp_in_valid && !smp_in_eos && !smp_done;
    assign smp_ok = ({1'b0, smp_candidate} < smp_accepted) && smp_distinct;
    assign smp_giveup = smp_draw && !smp_ok && (smp_count == CANDIDATE_LAST);
    assign smp_out = smp_in_valid && (smp_in_eos || smp_done || (smp_draw && smp_ok));
    assign smp_move = smp_out && smp_next_space;
    assign smp_retire = smp_move || smp_giveup;
    assign smp_index = smp_done ? smp_result : smp_candidate;

    // Step the LFSR and hold a found index until the next slot has room
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_lfsr   <= ZERO;
            smp_count  <= {COUNT_W{1'b0}};
            smp_done   <= 1'b0;
            smp_result <= {IDX_W{1'b0}};
        end else if (smp_clear) begin
            smp_lfsr  <= (smp_reseed == {LFSR_W{1'b0}}) ? ZERO : smp_reseed;
            smp_count <= {COUNT_W{1'b0}};
            smp_done  <= 1'b0;
        end else begin
            if (smp_draw) begin
                smp_lfsr  <= smp_leap;
                smp_count <= smp_retire ? {COUNT_W{1'b0}} : smp_count + 1'b1;
            end else if (smp_retire) begin
                smp_count <= {COUNT_W{1'b0}};
            end
            if (smp_draw && smp_ok && !smp_move) begin
                smp_done   <= 1'b1;
                smp_result <= smp_candidate;
            end else if (smp_move) begin
                smp_done <= 1'b0;
            end
        end
    end

endmodule
