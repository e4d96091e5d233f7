// Mount-yaw error averages

module hem_fusion_monitor (
    clk,
    rst_n,
    fus_yaw_check,
    reg_mount_yaw,
    reg_sensor_count,
    reg_alpha_shift,
    reg_monitor_thr,
    reg_cal_en,
    reg_cal_clear,
    fus_mon_start,
    fus_mon_usable,
    fus_mon_update,
    fus_mon_write,
    fus_mon_sensor,
    fus_mon_left,
    fus_mon_valid,
    fus_mon_error,
    fus_mon_choose,
    fus_mon_publish,
    fus_mon_busy,
    fus_mon_suspect,
    fus_mon_flagged,
    fus_mon_moved,
    fus_mon_done,
    fus_yaw_err,
    fus_misaligned
);

    `include "hem_params.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer AVG_W = HEM_YAW_AVG_W;
    localparam integer ERR_W = HEM_YAW_ERR_W;
    localparam integer DIFF_W = AVG_W + 1;
    localparam integer ENTRY_W = ERR_W + 1;
    localparam integer PAIRS = S * S;
    localparam integer ROUND_SHIFT = AVG_W - ERR_W;
    localparam [AVG_W-1:0] ROUND_HALF = 32'd1 << (ROUND_SHIFT - 1);
    localparam integer LAST = S - 1;
    localparam [HEM_SENSOR_W-1:0] LAST_SENSOR = LAST[HEM_SENSOR_W-1:0];

    input wire clk;
    input wire rst_n;

    // Configuration
    input wire fus_yaw_check;
    input wire [S*HEM_MOUNT_W-1:0] reg_mount_yaw;
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire [HEM_ALPHA_W-1:0] reg_alpha_shift;
    input wire [HEM_MONITOR_THR_W-1:0] reg_monitor_thr;
    input wire reg_cal_en;
    input wire [S-1:0] reg_cal_clear;

    // Sequencer
    // A candidate (update without write) gives the error of sensor with left out, and an
    // update with write sets the sensor's average from the candidate kept for that pair.
    input wire fus_mon_start;
    input wire [S-1:0] fus_mon_usable;
    input wire fus_mon_update;
    input wire fus_mon_write;
    input wire [HEM_SENSOR_W-1:0] fus_mon_sensor;
    input wire [HEM_SENSOR_W-1:0] fus_mon_left;
    input wire fus_mon_valid;
    input wire [ERR_W-1:0] fus_mon_error;
    input wire fus_mon_choose;
    input wire fus_mon_publish;
    output wire fus_mon_busy;
    output reg [HEM_SENSOR_W-1:0] fus_mon_suspect;
    output wire [S-1:0] fus_mon_flagged;
    output wire [S-1:0] fus_mon_moved;
    output reg fus_mon_done;

    // Results
    output reg [S*ERR_W-1:0] fus_yaw_err;
    output reg [S-1:0] fus_misaligned;

    reg     [          S*AVG_W-1:0] fus_avg;
    reg     [    S*HEM_MOUNT_W-1:0] fus_kept_yaw;
    reg     [    PAIRS*ENTRY_W-1:0] fus_pair_error;
    reg     [          S*AVG_W-1:0] fus_score;
    reg     [          ENTRY_W-1:0] fus_upd_entry;
    reg                             fus_upd_valid;
    reg                             fus_upd_write;
    reg                             fus_upd_moved;
    reg     [     HEM_SENSOR_W-1:0] fus_upd_sensor;
    reg     [     HEM_SENSOR_W-1:0] fus_upd_left;
    reg     [           DIFF_W-1:0] fus_upd_diff;
    reg     [            AVG_W-1:0] fus_upd_avg;
    reg                             fus_step_valid;
    reg                             fus_step_write;
    reg                             fus_step_moved;
    reg                             fus_step_scored;
    reg     [     HEM_SENSOR_W-1:0] fus_step_sensor;
    reg     [     HEM_SENSOR_W-1:0] fus_step_left;
    reg     [            AVG_W-1:0] fus_step_avg;
    reg     [            AVG_W-1:0] fus_step;
    wire    [            AVG_W-1:0] fus_step_sum;
    wire    [(1<<HEM_SENSOR_W)-1:0] fus_usable_pad;
    reg                             fus_cand_valid;
    reg     [     HEM_SENSOR_W-1:0] fus_cand_left;
    reg     [            AVG_W-1:0] fus_cand;
    reg                             fus_mag_valid;
    reg     [     HEM_SENSOR_W-1:0] fus_mag_left;
    reg     [            AVG_W-1:0] fus_mag;
    reg     [            AVG_W-1:0] fus_score_sel;
    reg                             fus_scan;
    reg     [     HEM_SENSOR_W-1:0] fus_scan_sensor;
    reg                             fus_scan_found;
    reg     [            AVG_W-1:0] fus_scan_best;
    reg     [            AVG_W-1:0] fus_scan_score;
    reg     [            AVG_W-1:0] fus_avg_sel;
    reg     [          ENTRY_W-1:0] fus_entry_sel;
    reg                             fus_pub_compare;
    reg                             fus_pub_final;
    reg     [          S*ERR_W-1:0] fus_readout;
    reg     [                S-1:0] fus_over;
    // The new average lies between the old one and the error, so 32 bits of the step suffice
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [           DIFF_W-1:0] fus_upd_shifted;
    /* verilator lint_on UNUSEDSIGNAL */

    // Select the average and the kept candidate error of the pair being presented
    integer                         slot;
    integer                         left;

    always @(*) begin
        fus_avg_sel   = {AVG_W{1'b0}};
        fus_entry_sel = {ENTRY_W{1'b0}};
        for (slot = 0; slot < S; slot = slot + 1) begin
            if (fus_mon_sensor == slot[HEM_SENSOR_W-1:0]) begin
                fus_avg_sel = fus_avg[slot*AVG_W+:AVG_W];
                for (left = 0; left < S; left = left + 1) begin
                    if (fus_mon_left == left[HEM_SENSOR_W-1:0]) begin
                        fus_entry_sel = fus_pair_error[(left*S+slot)*ENTRY_W+:ENTRY_W];
                    end
                end
            end
        end
    end

    always @(*) begin
        fus_upd_entry = fus_mon_write ? fus_entry_sel : {fus_mon_valid, fus_mon_error};
    end

    // Keep every candidate error for the update after the suspect is known
    // The table is written before it is read in every frame, so it has no reset.
    genvar pair;
    generate
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
            localparam integer LEFT = pair / S;
            localparam integer SENSOR = pair % S;
            localparam [HEM_SENSOR_W-1:0] LEFT_CODE = LEFT[HEM_SENSOR_W-1:0];
            localparam [HEM_SENSOR_W-1:0] SENSOR_CODE = SENSOR[HEM_SENSOR_W-1:0];

            always @(posedge clk) begin
                if (fus_mon_update && !fus_mon_write
                    && fus_mon_left == LEFT_CODE && fus_mon_sensor == SENSOR_CODE) begin
                    fus_pair_error[pair*ENTRY_W+:ENTRY_W] <= {fus_mon_valid, fus_mon_error};
                end
            end
        end
    endgenerate

    // Form the distance to the new error, then step by 2^-k of it
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_upd_valid  <= 1'b0;
            fus_upd_write  <= 1'b0;
            fus_upd_moved  <= 1'b0;
            fus_upd_sensor <= {HEM_SENSOR_W{1'b0}};
            fus_upd_left   <= {HEM_SENSOR_W{1'b0}};
            fus_upd_diff   <= {DIFF_W{1'b0}};
            fus_upd_avg    <= {AVG_W{1'b0}};
        end else begin
            fus_upd_valid <= fus_mon_update;
            if (fus_mon_update) begin
                fus_upd_write  <= fus_mon_write;
                fus_upd_moved  <= fus_upd_entry[ERR_W];
                fus_upd_sensor <= fus_mon_sensor;
                fus_upd_left   <= fus_mon_left;
                fus_upd_avg    <= fus_avg_sel;
                // Without an error the candidate is the average itself
                if (fus_upd_entry[ERR_W]) begin
                    fus_upd_diff <= {fus_upd_entry[ERR_W-1], fus_upd_entry[ERR_W-1:0], {(AVG_W - ERR_W) {1'b0}}}
                        - {fus_avg_sel[AVG_W-1], fus_avg_sel};
                end else begin
                    fus_upd_diff <= {DIFF_W{1'b0}};
                end
            end
        end
    end

    // Register the shifted step, then add it in the next cycle
    assign fus_upd_shifted = $unsigned($signed(fus_upd_diff) >>> reg_alpha_shift);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_step_valid  <= 1'b0;
            fus_step_write  <= 1'b0;
            fus_step_moved  <= 1'b0;
            fus_step_scored <= 1'b0;
            fus_step_sensor <= {HEM_SENSOR_W{1'b0}};
            fus_step_left   <= {HEM_SENSOR_W{1'b0}};
            fus_step_avg    <= {AVG_W{1'b0}};
            fus_step        <= {AVG_W{1'b0}};
        end else begin
            fus_step_valid <= fus_upd_valid;
            if (fus_upd_valid) begin
                fus_step_write  <= fus_upd_write;
                fus_step_moved  <= fus_upd_moved;
                fus_step_scored <= !fus_upd_write && fus_upd_left != fus_upd_sensor;
                fus_step_sensor <= fus_upd_sensor;
                fus_step_left   <= fus_upd_left;
                fus_step_avg    <= fus_upd_avg;
                fus_step        <= fus_upd_shifted[AVG_W-1:0];
            end
        end
    end

    assign fus_step_sum = fus_step_avg + fus_step;
    assign fus_mon_moved = {S{fus_step_valid && fus_step_write && fus_step_moved}}
        & ({{(S - 1) {1'b0}}, 1'b1} << fus_step_sensor);

    // Score each left-out sensor by the largest candidate magnitude of the others
    always @(*) begin
        fus_score_sel  = {AVG_W{1'b0}};
        fus_scan_score = {AVG_W{1'b0}};
        for (slot = 0; slot < S; slot = slot + 1) begin
            if (fus_mag_left == slot[HEM_SENSOR_W-1:0]) begin
                fus_score_sel = fus_score[slot*AVG_W+:AVG_W];
            end
            if (fus_scan_sensor == slot[HEM_SENSOR_W-1:0]) begin
                fus_scan_score = fus_score[slot*AVG_W+:AVG_W];
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_cand_valid <= 1'b0;
            fus_cand_left  <= {HEM_SENSOR_W{1'b0}};
            fus_cand       <= {AVG_W{1'b0}};
            fus_mag_valid  <= 1'b0;
            fus_mag_left   <= {HEM_SENSOR_W{1'b0}};
            fus_mag        <= {AVG_W{1'b0}};
            fus_score      <= {(S * AVG_W) {1'b0}};
        end else begin
            fus_cand_valid <= fus_step_valid && fus_step_scored;
            if (fus_step_valid) begin
                fus_cand_left <= fus_step_left;
                fus_cand      <= fus_step_sum;
            end

            // Take -2^31 as 2^31 by negating in 32 unsigned bits
            fus_mag_valid <= fus_cand_valid;
            if (fus_cand_valid) begin
                fus_mag_left <= fus_cand_left;
                fus_mag      <= fus_cand[AVG_W-1] ? ~fus_cand + 1'b1 : fus_cand;
            end

            if (fus_mon_start) begin
                fus_score <= {(S * AVG_W) {1'b0}};
            end else if (fus_mag_valid && fus_mag > fus_score_sel) begin
                for (slot = 0; slot < S; slot = slot + 1) begin
                    if (fus_mag_left == slot[HEM_SENSOR_W-1:0]) begin
                        fus_score[slot*AVG_W+:AVG_W] <= fus_mag;
                    end
                end
            end
        end
    end

    // Choose the usable sensor of the smallest score, the lowest on a tie
    assign fus_usable_pad = {{((1 << HEM_SENSOR_W) - S) {1'b0}}, fus_mon_usable};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_scan        <= 1'b0;
            fus_scan_sensor <= {HEM_SENSOR_W{1'b0}};
            fus_scan_found  <= 1'b0;
            fus_scan_best   <= {AVG_W{1'b0}};
            fus_mon_suspect <= {HEM_SENSOR_W{1'b0}};
        end else if (fus_mon_choose) begin
            fus_scan        <= 1'b1;
            fus_scan_sensor <= {HEM_SENSOR_W{1'b0}};
            fus_scan_found  <= 1'b0;
        end else if (fus_scan) begin
            if (fus_usable_pad[fus_scan_sensor] && (!fus_scan_found || fus_scan_score < fus_scan_best)) begin
                fus_scan_found  <= 1'b1;
                fus_scan_best   <= fus_scan_score;
                fus_mon_suspect <= fus_scan_sensor;
            end
            fus_scan_sensor <= fus_scan_sensor + {{(HEM_SENSOR_W - 1) {1'b0}}, 1'b1};
            if (fus_scan_sensor == LAST_SENSOR) begin
                fus_scan <= 1'b0;
            end
        end
    end

    assign fus_mon_busy = fus_mon_update || fus_mon_choose || fus_upd_valid || fus_step_valid
        || fus_cand_valid || fus_mag_valid || fus_scan;

    // Averages and the kept mount yaws
    genvar sensor;
    generate
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin : g_avg
            localparam integer INDEX = sensor;
            localparam [HEM_SENSOR_W-1:0] SENSOR = INDEX[HEM_SENSOR_W-1:0];
            wire yaw_changed;
            wire cleared;
            wire [AVG_W-1:0] average;
            wire [ERR_W-1:0] readout;
            wire [ERR_W-1:0] published;
            // Bits below the rounding point drop out
            /* verilator lint_off UNUSEDSIGNAL */
            wire [AVG_W-1:0] round_sum;
            /* verilator lint_on UNUSEDSIGNAL */

            assign yaw_changed = fus_yaw_check
                && reg_mount_yaw[sensor*HEM_MOUNT_W+:HEM_MOUNT_W] != fus_kept_yaw[sensor*HEM_MOUNT_W+:HEM_MOUNT_W];
            assign cleared = yaw_changed || (fus_yaw_check && reg_cal_en && reg_cal_clear[sensor]);
            assign average = fus_avg[sensor*AVG_W+:AVG_W];

            // Clear on a new mount yaw or a calibration clear, which cannot meet an update of the same frame
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    fus_avg[sensor*AVG_W+:AVG_W] <= {AVG_W{1'b0}};
                    fus_kept_yaw[sensor*HEM_MOUNT_W+:HEM_MOUNT_W] <= {HEM_MOUNT_W{1'b0}};
                end else if (cleared) begin
                    fus_avg[sensor*AVG_W+:AVG_W] <= {AVG_W{1'b0}};
                    fus_kept_yaw[sensor*HEM_MOUNT_W+:HEM_MOUNT_W] <= reg_mount_yaw[sensor*HEM_MOUNT_W+:HEM_MOUNT_W];
                end else if (fus_step_valid && fus_step_write && fus_step_sensor == SENSOR) begin
                    fus_avg[sensor*AVG_W+:AVG_W] <= fus_step_sum;
                end
            end

            // Round to the read-out and compare it with the threshold
            // Every average stays within the range of e 2^16, so the sum cannot
            // overflow and the rounded read-out needs no saturation.
            assign round_sum = average + ROUND_HALF;
            assign readout = fus_readout[sensor*ERR_W+:ERR_W];
            assign published = fus_yaw_err[sensor*ERR_W+:ERR_W];

            // The published read-out is the rounded average until the monitor writes it again
            assign fus_mon_flagged[sensor] = magnitude_of(published) > {1'b0, reg_monitor_thr};

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    fus_readout[sensor*ERR_W+:ERR_W] <= {ERR_W{1'b0}};
                    fus_over[sensor] <= 1'b0;
                    fus_yaw_err[sensor*ERR_W+:ERR_W] <= {ERR_W{1'b0}};
                    fus_misaligned[sensor] <= 1'b0;
                end else begin
                    if (fus_mon_publish) begin
                        fus_readout[sensor*ERR_W+:ERR_W] <= round_sum[AVG_W-1:ROUND_SHIFT];
                    end
                    if (fus_pub_compare) begin
                        fus_over[sensor] <= SENSOR < reg_sensor_count &&
                            magnitude_of(readout) > {1'b0, reg_monitor_thr};
                    end
                    if (cleared) begin
                        fus_yaw_err[sensor*ERR_W+:ERR_W] <= {ERR_W{1'b0}};
                    end else if (fus_pub_final) begin
                        fus_yaw_err[sensor*ERR_W+:ERR_W] <= readout;
                        fus_misaligned[sensor] <= fus_over[sensor];
                    end
                end
            end
        end
    endgenerate

    // Magnitude of a read-out, 2^15 included
    function [ERR_W:0] magnitude_of;
        input [ERR_W-1:0] value;
        begin
            magnitude_of = value[ERR_W-1] ? -{value[ERR_W-1], value} : {1'b0, value};
        end
    endfunction

    // Publish sequence
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_pub_compare <= 1'b0;
            fus_pub_final   <= 1'b0;
            fus_mon_done    <= 1'b0;
        end else begin
            fus_pub_compare <= fus_mon_publish;
            fus_pub_final   <= fus_pub_compare;
            fus_mon_done    <= fus_pub_final;
        end
    end

endmodule
