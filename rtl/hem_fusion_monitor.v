// Mount-yaw error averages

module hem_fusion_monitor (
    clk,
    rst_n,
    fus_yaw_check,
    reg_mount_yaw,
    reg_sensor_count,
    reg_alpha_shift,
    reg_monitor_thr,
    fus_mon_update,
    fus_mon_sensor,
    fus_mon_error,
    fus_mon_publish,
    fus_mon_busy,
    fus_mon_done,
    fus_yaw_err,
    fus_misaligned
);

    `include "hem_params.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer AVG_W = HEM_YAW_AVG_W;
    localparam integer ERR_W = HEM_YAW_ERR_W;
    localparam integer DIFF_W = AVG_W + 1;
    localparam integer ROUND_SHIFT = AVG_W - ERR_W;
    localparam [AVG_W-1:0] ROUND_HALF = 32'd1 << (ROUND_SHIFT - 1);

    input wire clk;
    input wire rst_n;

    // Configuration
    input wire fus_yaw_check;
    input wire [S*HEM_MOUNT_W-1:0] reg_mount_yaw;
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire [HEM_ALPHA_W-1:0] reg_alpha_shift;
    input wire [HEM_MONITOR_THR_W-1:0] reg_monitor_thr;

    // Sequencer
    input wire fus_mon_update;
    input wire [HEM_SENSOR_W-1:0] fus_mon_sensor;
    input wire [ERR_W-1:0] fus_mon_error;
    input wire fus_mon_publish;
    output wire fus_mon_busy;
    output reg fus_mon_done;

    // Results
    output reg [S*ERR_W-1:0] fus_yaw_err;
    output reg [S-1:0] fus_misaligned;

    reg     [      S*AVG_W-1:0] fus_avg;
    reg     [S*HEM_MOUNT_W-1:0] fus_kept_yaw;
    reg                         fus_upd_valid;
    reg     [ HEM_SENSOR_W-1:0] fus_upd_sensor;
    reg     [       DIFF_W-1:0] fus_upd_diff;
    reg     [        AVG_W-1:0] fus_avg_sel;
    reg                         fus_pub_compare;
    reg                         fus_pub_final;
    reg     [      S*ERR_W-1:0] fus_readout;
    reg     [            S-1:0] fus_over;
    // The new average lies between the old one and the error, so 32 bits of the step suffice
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [       DIFF_W-1:0] fus_upd_step;
    /* verilator lint_on UNUSEDSIGNAL */

    // Select the average of the sensor being updated
    integer                     slot;

    always @(*) begin
        fus_avg_sel = {AVG_W{1'b0}};
        for (slot = 0; slot < S; slot = slot + 1) begin
            if (fus_mon_sensor == slot[HEM_SENSOR_W-1:0]) begin
                fus_avg_sel = fus_avg[slot*AVG_W+:AVG_W];
            end
        end
    end

    // Form the distance to the new error, then step by 2^-k of it
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fus_upd_valid  <= 1'b0;
            fus_upd_sensor <= {HEM_SENSOR_W{1'b0}};
            fus_upd_diff   <= {DIFF_W{1'b0}};
        end else begin
            fus_upd_valid <= fus_mon_update;
            if (fus_mon_update) begin
                fus_upd_sensor <= fus_mon_sensor;
                fus_upd_diff <= {fus_mon_error[ERR_W-1], fus_mon_error, {(AVG_W - ERR_W) {1'b0}}}
                    - {fus_avg_sel[AVG_W-1], fus_avg_sel};
            end
        end
    end

    assign fus_upd_step = $unsigned($signed(fus_upd_diff) >>> reg_alpha_shift);
    assign fus_mon_busy = fus_upd_valid;

    // Averages and the kept mount yaws
    genvar sensor;
    generate
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin : g_avg
            localparam integer INDEX = sensor;
            localparam [HEM_SENSOR_W-1:0] SENSOR = INDEX[HEM_SENSOR_W-1:0];
            wire yaw_changed;
            wire [AVG_W-1:0] average;
            wire [ERR_W-1:0] readout;
            // Bits below the rounding point drop out
            /* verilator lint_off UNUSEDSIGNAL */
            wire [AVG_W-1:0] round_sum;
            /* verilator lint_on UNUSEDSIGNAL */

            assign yaw_changed = fus_yaw_check
                && reg_mount_yaw[sensor*HEM_MOUNT_W+:HEM_MOUNT_W] != fus_kept_yaw[sensor*HEM_MOUNT_W+:HEM_MOUNT_W];
            assign average = fus_avg[sensor*AVG_W+:AVG_W];

            // Clear on a new mount yaw, which cannot meet an update of the same frame
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    fus_avg[sensor*AVG_W+:AVG_W] <= {AVG_W{1'b0}};
                    fus_kept_yaw[sensor*HEM_MOUNT_W+:HEM_MOUNT_W] <= {HEM_MOUNT_W{1'b0}};
                end else if (yaw_changed) begin
                    fus_avg[sensor*AVG_W+:AVG_W] <= {AVG_W{1'b0}};
                    fus_kept_yaw[sensor*HEM_MOUNT_W+:HEM_MOUNT_W] <= reg_mount_yaw[sensor*HEM_MOUNT_W+:HEM_MOUNT_W];
                end else if (fus_upd_valid && fus_upd_sensor == SENSOR) begin
                    fus_avg[sensor*AVG_W+:AVG_W] <= average + fus_upd_step[AVG_W-1:0];
                end
            end

            // Round to the read-out and compare it with the threshold
            // Every average stays within the range of e 2^16, so the sum cannot
            // overflow and the rounded read-out needs no saturation.
            assign round_sum = average + ROUND_HALF;
            assign readout   = fus_readout[sensor*ERR_W+:ERR_W];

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
                    if (yaw_changed) begin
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
