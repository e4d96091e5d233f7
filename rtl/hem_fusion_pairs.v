// Monitor pair sequencing

module hem_fusion_pairs (
    clk,
    rst_n,
    reg_sensor_count,
    reg_prior_valid,
    fus_usable,
    fus_used_count,
    fus_mon_flagged,
    fus_mon_suspect,
    fus_mon_bank,
    fus_speed_square,
    fus_floor_square,
    fus_dot,
    fus_pair_take,
    fus_pair_begin,
    fus_pair_advance,
    fus_pair_suspect,
    fus_sum_step,
    fus_mon_run,
    fus_first_pair,
    fus_next_pair,
    fus_pair_left,
    fus_pair_sensor,
    fus_pair_members,
    fus_mon_last,
    fus_sum_sensor,
    fus_sum_bank,
    fus_sum_member,
    fus_sums_done,
    fus_fast,
    fus_ahead
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_float_compare.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer FW = HEM_FLT_W;
    localparam integer COUNT_W = HEM_SENSOR_W;
    localparam [COUNT_W-1:0] MONITOR_MIN_COUNT = 3'd4;

    input wire clk;
    input wire rst_n;
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire reg_prior_valid;

    // Sensors of the frame and the monitor's choice
    input wire [S-1:0] fus_usable;
    input wire [COUNT_W-1:0] fus_used_count;
    input wire [S-1:0] fus_mon_flagged;
    input wire [HEM_SENSOR_W-1:0] fus_mon_suspect;
    input wire fus_mon_bank;
    input wire [FW-1:0] fus_speed_square;
    input wire [FW-1:0] fus_floor_square;
    input wire [FW-1:0] fus_dot;

    // Steps of the sequencer
    input wire fus_pair_take;
    input wire fus_pair_begin;
    input wire fus_pair_advance;
    input wire fus_pair_suspect;
    input wire fus_sum_step;

    // Run condition of the monitor
    output reg fus_mon_run;

    // Pair and prediction set
    output wire fus_first_pair;
    output wire fus_next_pair;
    output reg [HEM_SENSOR_W-1:0] fus_pair_left;
    output reg [HEM_SENSOR_W-1:0] fus_pair_sensor;
    output wire [S-1:0] fus_pair_members;
    output reg fus_mon_last;
    output reg [HEM_SENSOR_W-1:0] fus_sum_sensor;
    output reg fus_sum_bank;
    output wire fus_sum_member;
    output wire fus_sums_done;

    // Update condition of a prediction
    output wire fus_fast;
    output wire fus_ahead;

    reg  [                S-1:0] fus_flagged;
    reg  [                S-1:0] fus_sum_members;
    wire [(1<<HEM_SENSOR_W)-1:0] fus_sum_members_pad;
    wire [                S-1:0] fus_unflagged;

    // Pairs of usable sensors, left out sensor below the predicted one
    // A first pair implies a first sensor
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire                         fus_first_found;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire [     HEM_SENSOR_W-1:0] fus_first_left;
    wire [     HEM_SENSOR_W-1:0] fus_first_sensor;
    wire                         fus_after_sensor_found;
    wire [     HEM_SENSOR_W-1:0] fus_after_sensor;
    wire                         fus_after_left_found;
    wire [     HEM_SENSOR_W-1:0] fus_after_left;
    wire                         fus_after_new_found;
    wire [     HEM_SENSOR_W-1:0] fus_after_new;
    wire [     HEM_SENSOR_W-1:0] fus_next_left;
    wire [     HEM_SENSOR_W-1:0] fus_next_sensor;

    // Find the first pair of usable sensors, and the pair after the one in the sum bank
    assign {fus_first_found, fus_first_left} = first_set(fus_usable);
    assign {fus_first_pair, fus_first_sensor} = first_set(fus_usable & above(fus_first_left));
    assign {fus_after_sensor_found, fus_after_sensor} = first_set(
        fus_usable & above(fus_pair_sensor)
    );
    assign {fus_after_left_found, fus_after_left} = first_set(fus_usable & above(fus_pair_left));
    assign {fus_after_new_found, fus_after_new} = first_set(fus_usable & above(fus_after_left));

    assign fus_next_pair = !fus_mon_last && (fus_after_sensor_found || (fus_after_left_found && fus_after_new_found));
    assign fus_next_left = fus_after_sensor_found ? fus_pair_left : fus_after_left;
    assign fus_next_sensor = fus_after_sensor_found ? fus_after_sensor : fus_after_new;

    // Predict from the usable sensors other than the pair and the flagged ones
    assign fus_unflagged = fus_usable & ~fus_flagged;
    assign fus_pair_members = members(fus_unflagged, fus_pair_left, fus_pair_sensor);
    assign fus_sum_members_pad = {{((1 << HEM_SENSOR_W) - S) {1'b0}}, fus_sum_members};
    assign fus_sum_member = fus_sum_members_pad[fus_sum_sensor];
    assign fus_sums_done = fus_sum_sensor == reg_sensor_count;

    // Sensors above one sensor number
    function [S-1:0] above;
        input [HEM_SENSOR_W-1:0] base;
        integer bit_index;
        begin
            above = {S{1'b0}};
            for (bit_index = 0; bit_index < S; bit_index = bit_index + 1) begin
                above[bit_index] = bit_index[HEM_SENSOR_W-1:0] > base;
            end
        end
    endfunction

    // Usable sensors that are neither flagged nor one of two sensors
    function [S-1:0] members;
        input [S-1:0] unflagged;
        input [HEM_SENSOR_W-1:0] left;
        input [HEM_SENSOR_W-1:0] predicted;
        integer bit_index;
        begin
            members = {S{1'b0}};
            for (bit_index = 0; bit_index < S; bit_index = bit_index + 1) begin
                members[bit_index] = unflagged[bit_index]
                    && bit_index[HEM_SENSOR_W-1:0] != left && bit_index[HEM_SENSOR_W-1:0] != predicted;
            end
        end
    endfunction

    // Lowest set bit of a sensor mask, with a found flag
    function [HEM_SENSOR_W:0] first_set;
        input [S-1:0] mask;
        integer bit_index;
        begin
            first_set = {(HEM_SENSOR_W + 1) {1'b0}};
            for (bit_index = S - 1; bit_index >= 0; bit_index = bit_index - 1) begin
                if (mask[bit_index]) begin
                    first_set = {1'b1, bit_index[HEM_SENSOR_W-1:0]};
                end
            end
        end
    endfunction

    // Step the pair, its prediction set and the summing position
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_mon_run     <= 1'b0;
            fus_flagged     <= {S{1'b0}};
            fus_pair_left   <= {HEM_SENSOR_W{1'b0}};
            fus_pair_sensor <= {HEM_SENSOR_W{1'b0}};
            fus_mon_last    <= 1'b0;
            fus_sum_sensor  <= {HEM_SENSOR_W{1'b0}};
            fus_sum_members <= {S{1'b0}};
            fus_sum_bank    <= 1'b0;
        end else begin
            // Take the flagged sensors and the run condition at the monitor's start
            if (fus_pair_take) begin
                fus_mon_run <= fus_used_count != {COUNT_W{1'b0}}
                    && (reg_prior_valid || fus_used_count >= MONITOR_MIN_COUNT);
                fus_flagged <= fus_usable & fus_mon_flagged;
            end

            // Sum the first pair's set into bank 1 beside the twist solve
            if (fus_pair_begin) begin
                fus_mon_last <= 1'b0;
                if (fus_mon_run && fus_first_pair) begin
                    fus_pair_left <= fus_first_left;
                    fus_pair_sensor <= fus_first_sensor;
                    fus_sum_sensor <= {HEM_SENSOR_W{1'b0}};
                    fus_sum_members <= members(fus_unflagged, fus_first_left, fus_first_sensor);
                    fus_sum_bank <= 1'b1;
                end
            end

            // Sum the next pair's set into the other bank
            if (fus_pair_advance) begin
                fus_pair_left <= fus_next_left;
                fus_pair_sensor <= fus_next_sensor;
                fus_sum_sensor <= {HEM_SENSOR_W{1'b0}};
                fus_sum_members <= members(fus_unflagged, fus_next_left, fus_next_sensor);
                fus_sum_bank <= !fus_mon_bank;
            end

            // Sum the suspect's own set last
            if (fus_pair_suspect) begin
                fus_pair_left <= fus_mon_suspect;
                fus_pair_sensor <= fus_mon_suspect;
                fus_mon_last <= 1'b1;
                fus_sum_sensor <= {HEM_SENSOR_W{1'b0}};
                fus_sum_members <= members(fus_unflagged, fus_mon_suspect, fus_mon_suspect);
                fus_sum_bank <= !fus_mon_bank;
            end

            if (fus_sum_step) begin
                fus_sum_sensor <= fus_sum_sensor + {{(HEM_SENSOR_W - 1) {1'b0}}, 1'b1};
            end
        end
    end

    // Judge the monitor's update condition from its temporaries
    assign fus_fast  = hem_float_greater(fus_speed_square, fus_floor_square);
    assign fus_ahead = hem_float_greater(fus_dot, {FW{1'b0}});

endmodule
