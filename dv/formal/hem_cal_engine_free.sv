// Calibration engine with free results

module hem_cal_engine (
    clk,
    rst_n,
    eng_start,
    eng_clear,
    eng_clear_valid,
    eng_sensor_count,
    eng_fit3d,
    eng_apply,
    eng_forget,
    eng_sigma,
    eng_gate,
    eng_eps,
    eng_var_thr,
    eng_alat,
    eng_min_speed,
    eng_limit,
    eng_prior_valid,
    eng_prior_speed,
    eng_prior_yaw,
    eng_usable,
    eng_vel,
    eng_info,
    eng_pred,
    eng_kind,
    eng_vert,
    eng_geom,
    eng_corr,
    eng_gjob_start,
    eng_gjob_kind,
    eng_gjob_sensor,
    eng_gjob_count,
    eng_gjob_enough,
    eng_gjob_held,
    eng_gjob_sums,
    eng_gjob_planes,
    eng_gjob_held_all,
    eng_gnd_noise,
    eng_gnd_suspect,
    eng_ground_z,
    eng_mount,
    eng_gnd_frame,
    eng_gnd_rows,
    eng_gnd_sigma,
    eng_gnd_gate,
    eng_busy,
    eng_done,
    eng_res_valid,
    eng_res_sensor,
    eng_res_updated,
    eng_res_gated,
    eng_res_prior_ref,
    eng_res_alat_refused,
    eng_res_observed,
    eng_res_beyond,
    eng_res_target,
    eng_res_gnd_updated,
    eng_res_gnd_gated,
    eng_gjob_done,
    eng_gjob_valid,
    eng_gjob_plane,
    eng_gjob_held_out,
    eng_gjob_words,
    eng_gjob_road,
    eng_gjob_suspect,
    eng_gjob_ref,
    eng_gjob_rows
);

    `include "hem_params.vh"
    `include "hem_cal.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer S = HEM_SENSORS;
    localparam integer AXES = CAL_AXES;
    localparam integer ANGLE_W = CAL_ANGLE_W;
    localparam integer INFO_W = 6 * FW;

    input wire clk;
    input wire rst_n;
    input wire eng_start;
    input wire [S-1:0] eng_clear;
    input wire eng_clear_valid;
    input wire [2:0] eng_sensor_count;
    input wire eng_fit3d;
    input wire eng_apply;
    input wire [3:0] eng_forget;
    input wire [23:0] eng_sigma;
    input wire [15:0] eng_gate;
    input wire [23:0] eng_eps;
    input wire [23:0] eng_var_thr;
    input wire [15:0] eng_alat;
    input wire [15:0] eng_min_speed;
    input wire [14:0] eng_limit;
    input wire eng_prior_valid;
    input wire [19:0] eng_prior_speed;
    input wire [19:0] eng_prior_yaw;
    input wire [S-1:0] eng_usable;
    input wire [S*3*HEM_VEL_W-1:0] eng_vel;
    input wire [S*INFO_W-1:0] eng_info;
    input wire [S*CAL_PRED_W-1:0] eng_pred;
    input wire [S*CAL_KIND_W-1:0] eng_kind;
    input wire [S-1:0] eng_vert;
    input wire [S*CAL_GEOM_W-1:0] eng_geom;
    input wire [S*CAL_CORR_W-1:0] eng_corr;
    output wire eng_busy;
    output wire eng_done;
    output wire eng_res_valid;
    output wire [2:0] eng_res_sensor;
    output wire eng_res_updated;
    output wire eng_res_gated;
    output wire eng_res_prior_ref;
    output wire eng_res_alat_refused;
    output wire [AXES-1:0] eng_res_observed;
    output wire [AXES-1:0] eng_res_beyond;
    output wire [AXES*ANGLE_W-1:0] eng_res_target;

    // Ground jobs are not offered in these proofs
    /* verilator lint_off UNUSEDSIGNAL */
    input wire eng_gjob_start;
    input wire [1:0] eng_gjob_kind;
    input wire [2:0] eng_gjob_sensor;
    input wire [12:0] eng_gjob_count;
    input wire eng_gjob_enough;
    input wire [1:0] eng_gjob_held;
    input wire [479:0] eng_gjob_sums;
    input wire [S-1:0] eng_gjob_planes;
    input wire [2*S-1:0] eng_gjob_held_all;
    input wire [15:0] eng_gnd_noise;
    input wire [11:0] eng_gnd_suspect;
    input wire [15:0] eng_ground_z;
    input wire [S*48-1:0] eng_mount;
    input wire eng_gnd_frame;
    input wire [2*S-1:0] eng_gnd_rows;
    input wire [23:0] eng_gnd_sigma;
    input wire [15:0] eng_gnd_gate;
    /* verilator lint_on UNUSEDSIGNAL */
    output wire eng_res_gnd_updated;
    output wire eng_res_gnd_gated;
    output wire eng_gjob_done;
    output wire eng_gjob_valid;
    output wire [53:0] eng_gjob_plane;
    output wire [1:0] eng_gjob_held_out;
    output wire [143:0] eng_gjob_words;
    output wire [255:0] eng_gjob_road;
    output wire [S-1:0] eng_gjob_suspect;
    output wire [S-1:0] eng_gjob_ref;
    output wire [2*S-1:0] eng_gjob_rows;

    assign eng_res_gnd_updated = 1'b0;
    assign eng_res_gnd_gated = 1'b0;
    assign eng_gjob_done = 1'b0;
    assign eng_gjob_valid = 1'b0;
    assign eng_gjob_plane = 54'd0;
    assign eng_gjob_held_out = 2'd0;
    assign eng_gjob_words = 144'd0;
    assign eng_gjob_road = 256'd0;
    assign eng_gjob_suspect = {S{1'b0}};
    assign eng_gjob_ref = {S{1'b0}};
    assign eng_gjob_rows = {2 * S{1'b0}};

    (* anyseq *) reg free_done;
    (* anyseq *) reg free_res_valid;
    (* anyseq *) reg free_updated;
    (* anyseq *) reg free_gated;
    (* anyseq *) reg free_prior_ref;
    (* anyseq *) reg free_alat_refused;
    (* anyseq *) reg [AXES-1:0] free_observed;
    (* anyseq *) reg [AXES-1:0] free_beyond;
    (* anyseq *) reg [AXES*ANGLE_W-1:0] free_target;
    reg running;
    reg [2:0] given;

    // Track the step from its start to its done and count its results
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running <= 1'b0;
            given   <= 3'd0;
        end else if (eng_start && !running) begin
            running <= 1'b1;
            given   <= 3'd0;
        end else begin
            if (free_done) begin
                running <= 1'b0;
            end
            if (free_res_valid) begin
                given <= given + 3'd1;
            end
        end
    end

    // Hand over one result per configured sensor in ascending order, then done in a later cycle
    always @* begin
        if (free_res_valid) assume (running && given < eng_sensor_count);
        if (free_done) assume (running && !free_res_valid && given == eng_sensor_count);
    end

    assign eng_busy             = running;
    assign eng_done             = free_done;
    assign eng_res_valid        = free_res_valid;
    assign eng_res_sensor       = given;
    assign eng_res_updated      = free_updated;
    assign eng_res_gated        = free_gated;
    assign eng_res_prior_ref    = free_prior_ref;
    assign eng_res_alat_refused = free_alat_refused;
    assign eng_res_observed     = free_observed;
    assign eng_res_beyond       = free_beyond;
    assign eng_res_target       = free_target;

endmodule
