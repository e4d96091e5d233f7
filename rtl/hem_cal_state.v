// Calibration state and correction

module hem_cal_state (
    clk,
    rst_n,
    cal_clear_valid,
    cal_clear,
    cal_res_valid,
    cal_res_sensor,
    cal_res_updated,
    cal_res_gated,
    cal_res_prior_ref,
    cal_res_alat_refused,
    cal_res_observed,
    cal_res_beyond,
    cal_res_target,
    cal_res_gnd_updated,
    cal_res_gnd_gated,
    cal_corr_en,
    cal_step_max,
    cal_limit,
    cal_st_corr,
    cal_st_est,
    cal_st_flags,
    cal_st_updates,
    cal_st_rejects,
    cal_st_gcal,
    cal_st_idle
);

    `include "hem_params.vh"
    `include "hem_regmap.vh"
    `include "hem_cal.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer AW = CAL_ANGLE_W;
    localparam integer DW = CAL_ANGLE_W + 1;
    localparam integer CW = CAL_CORR_W;
    localparam integer FLW = CAL_FLAGS_GND_W;
    localparam integer GW = CAL_GCAL_COUNT_W;
    localparam integer CNT_W = 32;
    localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

    input wire clk;
    input wire rst_n;

    // Clears of an accepted START
    input wire cal_clear_valid;
    input wire [S-1:0] cal_clear;

    // Engine result of one sensor
    input wire cal_res_valid;
    input wire [HEM_SENSOR_W-1:0] cal_res_sensor;
    input wire cal_res_updated;
    input wire cal_res_gated;
    input wire cal_res_prior_ref;
    input wire cal_res_alat_refused;
    input wire [CAL_AXES-1:0] cal_res_observed;
    input wire [CAL_AXES-1:0] cal_res_beyond;
    input wire [CW-1:0] cal_res_target;
    input wire cal_res_gnd_updated;
    input wire cal_res_gnd_gated;

    // Settings of the frame
    input wire cal_corr_en;
    input wire [CAL_STEP_W-1:0] cal_step_max;
    input wire [CAL_LIMIT_W-1:0] cal_limit;

    // State of every sensor
    output reg [S*CW-1:0] cal_st_corr;
    output reg [S*CW-1:0] cal_st_est;
    output reg [S*FLW-1:0] cal_st_flags;
    output reg [S*CNT_W-1:0] cal_st_updates;
    output reg [S*CNT_W-1:0] cal_st_rejects;
    output reg [S*2*GW-1:0] cal_st_gcal;
    output wire cal_st_idle;

    // Result, registered
    reg                        cal_valid_s1;
    reg     [HEM_SENSOR_W-1:0] cal_sensor_s1;
    reg                        cal_updated_s1;
    reg                        cal_gated_s1;
    reg                        cal_prior_ref_s1;
    reg                        cal_alat_refused_s1;
    reg                        cal_gnd_updated_s1;
    reg                        cal_gnd_gated_s1;
    reg     [        2*GW-1:0] cal_gcal_pick_s1;
    reg     [        2*GW-1:0] cal_gcal_s2;
    reg     [        2*GW-1:0] cal_gcal_s3;
    reg     [        2*GW-1:0] cal_gcal_s4;
    reg     [        2*GW-1:0] cal_gcal_next_s2;
    reg                        cal_gup_s2;
    reg                        cal_ggate_s2;
    reg     [    CAL_AXES-1:0] cal_observed_s1;
    reg                        cal_beyond_s1;
    reg     [          CW-1:0] cal_target_s1;

    // Clamped target, correction and counters of the sensor
    reg                        cal_valid_s2;
    reg     [HEM_SENSOR_W-1:0] cal_sensor_s2;
    reg     [    CAL_AXES-1:0] cal_move_s2;
    reg     [ CAL_AXES*DW-1:0] cal_target_s2;
    reg     [          CW-1:0] cal_corr_s2;
    reg                        cal_update_s2;
    reg                        cal_reject_s2;
    reg                        cal_beyond_s2;
    reg     [       CNT_W-1:0] cal_updates_s2;
    reg     [       CNT_W-1:0] cal_rejects_s2;
    reg     [          CW-1:0] cal_est_s2;
    reg     [         FLW-1:0] cal_flags_s2;

    // Change of the correction, cut at STEP
    reg                        cal_valid_s3;
    reg     [HEM_SENSOR_W-1:0] cal_sensor_s3;
    reg     [    CAL_AXES-1:0] cal_move_s3;
    reg     [ CAL_AXES*DW-1:0] cal_diff_s3;
    reg     [          CW-1:0] cal_corr_s3;
    reg                        cal_update_s3;
    reg                        cal_reject_s3;
    reg                        cal_beyond_s3;
    reg     [       CNT_W-1:0] cal_updates_s3;
    reg     [       CNT_W-1:0] cal_rejects_s3;
    reg     [          CW-1:0] cal_est_s3;
    reg     [         FLW-1:0] cal_flags_s3;

    // New state of the sensor, written in one cycle with the LIMIT flag
    reg                        cal_valid_s4;
    reg     [HEM_SENSOR_W-1:0] cal_sensor_s4;
    reg                        cal_update_s4;
    reg                        cal_reject_s4;
    reg                        cal_beyond_s4;
    reg     [       CNT_W-1:0] cal_updates_s4;
    reg     [       CNT_W-1:0] cal_rejects_s4;
    reg     [          CW-1:0] cal_corr_s4;
    reg     [          CW-1:0] cal_est_s4;
    reg     [         FLW-1:0] cal_flags_s4;

    reg     [          CW-1:0] cal_corr_pick_s1;
    reg     [       CNT_W-1:0] cal_updates_pick_s1;
    reg     [       CNT_W-1:0] cal_rejects_pick_s1;
    reg     [         FLW-1:0] cal_flags_pick_s1;
    reg     [         FLW-1:0] cal_flags_next_s1;
    reg     [ CAL_AXES*DW-1:0] cal_clamp_s1;
    reg     [ CAL_AXES*DW-1:0] cal_cut_s2;
    reg     [          CW-1:0] cal_sum_s3;
    wire    [         FLW-1:0] cal_flags_limit_s4;
    reg     [    CAL_AXES-1:0] cal_over_s4;
    wire    [       CNT_W-1:0] cal_updates_next_s2;
    wire    [       CNT_W-1:0] cal_rejects_next_s2;
    wire    [          DW-1:0] cal_limit_bound;
    wire    [          DW-1:0] cal_step_bound;
    integer                    sensor;
    integer                    axis;

    // Clamp a 17-bit signed value to plus or minus an unsigned bound
    function [DW-1:0] cal_clamp;
        input [DW-1:0] value;
        input [DW-1:0] bound;
        begin
            if ($signed(value) > $signed(bound)) begin
                cal_clamp = bound;
            end else if ($signed(value) < -$signed(bound)) begin
                cal_clamp = -bound;
            end else begin
                cal_clamp = value;
            end
        end
    endfunction

    // Widen a signed binary angle
    function [DW-1:0] cal_widen;
        input [AW-1:0] angle;
        begin
            cal_widen = {angle[AW-1], angle};
        end
    endfunction

    assign cal_st_idle = !(cal_valid_s1 || cal_valid_s2 || cal_valid_s3 || cal_valid_s4);
    assign cal_limit_bound = {{(DW - CAL_LIMIT_W) {1'b0}}, cal_limit};
    assign cal_step_bound = {{(DW - CAL_STEP_W) {1'b0}}, cal_step_max};

    // Register the engine result
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_valid_s1        <= 1'b0;
            cal_sensor_s1       <= {HEM_SENSOR_W{1'b0}};
            cal_updated_s1      <= 1'b0;
            cal_gated_s1        <= 1'b0;
            cal_prior_ref_s1    <= 1'b0;
            cal_alat_refused_s1 <= 1'b0;
            cal_gnd_updated_s1  <= 1'b0;
            cal_gnd_gated_s1    <= 1'b0;
            cal_observed_s1     <= {CAL_AXES{1'b0}};
            cal_beyond_s1       <= 1'b0;
            cal_target_s1       <= {CW{1'b0}};
        end else begin
            cal_valid_s1 <= cal_res_valid;
            if (cal_res_valid) begin
                cal_sensor_s1       <= cal_res_sensor;
                cal_updated_s1      <= cal_res_updated;
                cal_gated_s1        <= cal_res_gated;
                cal_prior_ref_s1    <= cal_res_prior_ref && (cal_res_updated || cal_res_gated);
                cal_alat_refused_s1 <= cal_res_alat_refused;
                cal_gnd_updated_s1  <= cal_res_gnd_updated;
                cal_gnd_gated_s1    <= cal_res_gnd_gated;
                cal_observed_s1     <= cal_res_observed;
                cal_beyond_s1       <= |cal_res_beyond;
                cal_target_s1       <= cal_res_target;
            end
        end
    end

    // Pick the state of the sensor of a stage
    always @* begin
        cal_corr_pick_s1    = {CW{1'b0}};
        cal_updates_pick_s1 = {CNT_W{1'b0}};
        cal_rejects_pick_s1 = {CNT_W{1'b0}};
        cal_flags_pick_s1   = {FLW{1'b0}};
        cal_gcal_pick_s1    = {2 * GW{1'b0}};
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin
            if (cal_sensor_s1 == sensor[HEM_SENSOR_W-1:0]) begin
                cal_corr_pick_s1    = cal_st_corr[sensor*CW+:CW];
                cal_updates_pick_s1 = cal_st_updates[sensor*CNT_W+:CNT_W];
                cal_rejects_pick_s1 = cal_st_rejects[sensor*CNT_W+:CNT_W];
                cal_flags_pick_s1   = cal_st_flags[sensor*FLW+:FLW];
                cal_gcal_pick_s1    = cal_st_gcal[sensor*2*GW+:2*GW];
            end
        end
    end

    // Form the flags of the result, LIMIT still the old one
    always @* begin
        cal_flags_next_s1                        = cal_flags_pick_s1;
        cal_flags_next_s1[CAL_FLAG_UPDATED]      = cal_updated_s1;
        cal_flags_next_s1[CAL_FLAG_GATED]        = cal_gated_s1;
        cal_flags_next_s1[CAL_FLAG_PRIOR_REF]    = cal_prior_ref_s1;
        cal_flags_next_s1[CAL_FLAG_ALAT_REFUSED] = cal_alat_refused_s1;
        cal_flags_next_s1[CAL_FLAG_GND_UPDATED]  = cal_gnd_updated_s1;
        cal_flags_next_s1[CAL_FLAG_GND_GATED]    = cal_gnd_gated_s1;
        if (cal_updated_s1) begin
            cal_flags_next_s1[CAL_FLAG_OBS_YAW+:CAL_AXES] = cal_observed_s1;
        end
    end

    // Clamp the target to LIMIT
    always @* begin
        for (axis = 0; axis < CAL_AXES; axis = axis + 1) begin
            cal_clamp_s1[axis*DW+:DW] = cal_clamp(cal_widen(cal_target_s1[axis*AW+:AW]), cal_limit_bound);
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_valid_s2    <= 1'b0;
            cal_sensor_s2   <= {HEM_SENSOR_W{1'b0}};
            cal_move_s2     <= {CAL_AXES{1'b0}};
            cal_target_s2   <= {(CAL_AXES * DW) {1'b0}};
            cal_corr_s2     <= {CW{1'b0}};
            cal_update_s2   <= 1'b0;
            cal_reject_s2   <= 1'b0;
            cal_beyond_s2   <= 1'b0;
            cal_updates_s2  <= {CNT_W{1'b0}};
            cal_rejects_s2  <= {CNT_W{1'b0}};
            cal_est_s2      <= {CW{1'b0}};
            cal_flags_s2    <= {FLW{1'b0}};
            cal_gcal_s2     <= {2 * GW{1'b0}};
            cal_gup_s2      <= 1'b0;
            cal_ggate_s2    <= 1'b0;
        end else begin
            cal_valid_s2    <= cal_valid_s1;
            cal_update_s2   <= cal_valid_s1 && cal_updated_s1;
            cal_reject_s2   <= cal_valid_s1 && cal_gated_s1;
            if (cal_valid_s1) begin
                cal_sensor_s2 <= cal_sensor_s1;
                cal_beyond_s2 <= cal_beyond_s1;
                cal_move_s2   <= cal_updated_s1 && cal_corr_en ? cal_observed_s1 : {CAL_AXES{1'b0}};
                cal_target_s2 <= cal_clamp_s1;
                cal_corr_s2   <= cal_corr_pick_s1;
                cal_updates_s2 <= cal_updates_pick_s1;
                cal_rejects_s2 <= cal_rejects_pick_s1;
                cal_est_s2    <= cal_target_s1;
                cal_flags_s2  <= cal_flags_next_s1;
                cal_gcal_s2   <= cal_gcal_pick_s1;
                cal_gup_s2    <= cal_gnd_updated_s1;
                cal_ggate_s2  <= cal_gnd_gated_s1;
            end
        end
    end

    // Count the update and the rejection of velocity rows, each saturating
    // Both can come from one result, because ground rows update a sensor whose velocity rows were gated.
    assign cal_updates_next_s2 = cal_update_s2 && !(&cal_updates_s2) ? cal_updates_s2 + CNT_ONE : cal_updates_s2;
    assign cal_rejects_next_s2 = cal_reject_s2 && !(&cal_rejects_s2) ? cal_rejects_s2 + CNT_ONE : cal_rejects_s2;

    // Count ground updates and rejections in the halves of G_CAL, each saturating
    always @* begin
        cal_gcal_next_s2 = cal_gcal_s2;
        if (cal_gup_s2 && !(&cal_gcal_s2[CAL_GCAL_UPDATES_LSB+:GW])) begin
            cal_gcal_next_s2[CAL_GCAL_UPDATES_LSB+:GW] = cal_gcal_s2[CAL_GCAL_UPDATES_LSB+:GW] + 1'b1;
        end
        if (cal_ggate_s2 && !(&cal_gcal_s2[CAL_GCAL_REJECTS_LSB+:GW])) begin
            cal_gcal_next_s2[CAL_GCAL_REJECTS_LSB+:GW] = cal_gcal_s2[CAL_GCAL_REJECTS_LSB+:GW] + 1'b1;
        end
    end

    // Take the correction from the clamped target and cut the change at STEP
    always @* begin
        for (axis = 0; axis < CAL_AXES; axis = axis + 1) begin
            cal_cut_s2[axis*DW+:DW] =
                cal_clamp(cal_target_s2[axis*DW+:DW] - cal_widen(cal_corr_s2[axis*AW+:AW]), cal_step_bound);
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_valid_s3    <= 1'b0;
            cal_sensor_s3   <= {HEM_SENSOR_W{1'b0}};
            cal_move_s3     <= {CAL_AXES{1'b0}};
            cal_diff_s3     <= {(CAL_AXES * DW) {1'b0}};
            cal_corr_s3     <= {CW{1'b0}};
            cal_update_s3   <= 1'b0;
            cal_reject_s3   <= 1'b0;
            cal_beyond_s3   <= 1'b0;
            cal_updates_s3  <= {CNT_W{1'b0}};
            cal_rejects_s3  <= {CNT_W{1'b0}};
            cal_est_s3      <= {CW{1'b0}};
            cal_flags_s3    <= {FLW{1'b0}};
            cal_gcal_s3     <= {2 * GW{1'b0}};
        end else begin
            cal_valid_s3    <= cal_valid_s2;
            cal_update_s3   <= cal_update_s2;
            cal_reject_s3   <= cal_reject_s2;
            if (cal_valid_s2) begin
                cal_sensor_s3 <= cal_sensor_s2;
                cal_beyond_s3 <= cal_beyond_s2;
                cal_move_s3   <= cal_move_s2;
                cal_diff_s3   <= cal_cut_s2;
                cal_corr_s3   <= cal_corr_s2;
                cal_updates_s3 <= cal_updates_next_s2;
                cal_rejects_s3 <= cal_rejects_next_s2;
                cal_est_s3    <= cal_est_s2;
                cal_flags_s3  <= cal_flags_s2;
                cal_gcal_s3   <= cal_gcal_next_s2;
            end
        end
    end

    // Add the change on the moving axes. The sum lies between c and the clamped target, so 16 bits hold it.
    always @* begin
        cal_sum_s3 = cal_corr_s3;
        for (axis = 0; axis < CAL_AXES; axis = axis + 1) begin
            if (cal_move_s3[axis]) begin
                cal_sum_s3[axis*AW+:AW] = cal_corr_s3[axis*AW+:AW] + cal_diff_s3[axis*DW+:AW];
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_valid_s4    <= 1'b0;
            cal_sensor_s4   <= {HEM_SENSOR_W{1'b0}};
            cal_update_s4   <= 1'b0;
            cal_reject_s4   <= 1'b0;
            cal_beyond_s4   <= 1'b0;
            cal_updates_s4  <= {CNT_W{1'b0}};
            cal_rejects_s4  <= {CNT_W{1'b0}};
            cal_corr_s4     <= {CW{1'b0}};
            cal_est_s4      <= {CW{1'b0}};
            cal_flags_s4    <= {FLW{1'b0}};
            cal_gcal_s4     <= {2 * GW{1'b0}};
        end else begin
            cal_valid_s4    <= cal_valid_s3;
            cal_update_s4   <= cal_update_s3;
            cal_reject_s4   <= cal_reject_s3;
            if (cal_valid_s3) begin
                cal_sensor_s4 <= cal_sensor_s3;
                cal_beyond_s4 <= cal_beyond_s3;
                cal_updates_s4 <= cal_updates_s3;
                cal_rejects_s4 <= cal_rejects_s3;
                cal_corr_s4   <= cal_sum_s3;
                cal_est_s4    <= cal_est_s3;
                cal_flags_s4  <= cal_flags_s3;
                cal_gcal_s4   <= cal_gcal_s3;
            end
        end
    end

    // Compare every axis of the new correction with LIMIT
    always @* begin
        for (axis = 0; axis < CAL_AXES; axis = axis + 1) begin
            cal_over_s4[axis] = cal_clamp(cal_widen(cal_corr_s4[axis*AW+:AW]), cal_limit_bound) !=
                cal_widen(cal_corr_s4[axis*AW+:AW]);
        end
    end

    // Set or clear LIMIT at an update
    assign cal_flags_limit_s4 = {
        cal_flags_s4[FLW-1:CAL_FLAG_LIMIT+1],
        cal_update_s4 ? cal_corr_en && (cal_beyond_s4 || |cal_over_s4) : cal_flags_s4[CAL_FLAG_LIMIT],
        cal_flags_s4[CAL_FLAG_LIMIT-1:0]
    };

    // Write every read-out word of a sensor in one cycle, so that a read never sees a mix
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_st_corr    <= {(S * CW) {1'b0}};
            cal_st_est     <= {(S * CW) {1'b0}};
            cal_st_flags   <= {(S * FLW) {1'b0}};
            cal_st_updates <= {(S * CNT_W) {1'b0}};
            cal_st_rejects <= {(S * CNT_W) {1'b0}};
            cal_st_gcal    <= {(S * 2 * GW) {1'b0}};
        end else begin
            for (sensor = 0; sensor < S; sensor = sensor + 1) begin
                if (cal_clear_valid && cal_clear[sensor]) begin
                    cal_st_corr[sensor*CW+:CW]          <= {CW{1'b0}};
                    cal_st_est[sensor*CW+:CW]           <= {CW{1'b0}};
                    cal_st_flags[sensor*FLW+:FLW]       <= {FLW{1'b0}};
                    cal_st_updates[sensor*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
                    cal_st_rejects[sensor*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
                    cal_st_gcal[sensor*2*GW+:2*GW]      <= {2 * GW{1'b0}};
                end else if (cal_valid_s4 && cal_sensor_s4 == sensor[HEM_SENSOR_W-1:0]) begin
                    cal_st_corr[sensor*CW+:CW]    <= cal_corr_s4;
                    cal_st_est[sensor*CW+:CW]     <= cal_est_s4;
                    cal_st_flags[sensor*FLW+:FLW] <= cal_flags_limit_s4;
                    cal_st_gcal[sensor*2*GW+:2*GW] <= cal_gcal_s4;
                    if (cal_update_s4) begin
                        cal_st_updates[sensor*CNT_W+:CNT_W] <= cal_updates_s4;
                    end
                    if (cal_reject_s4) begin
                        cal_st_rejects[sensor*CNT_W+:CNT_W] <= cal_rejects_s4;
                    end
                end
            end
        end
    end

endmodule
