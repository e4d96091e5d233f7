// Mount autocalibration

module hem_cal (
    clk,
    rst_n,
    frm_setup_start,
    reg_cal_ctrl,
    reg_cal_step,
    reg_cal_rec_addr,
    reg_cal_sigma,
    reg_cal_eps,
    reg_cal_var_thr,
    reg_cal_gate,
    reg_cal_alat,
    reg_cal_clear,
    reg_mode_3d,
    reg_sensor_count,
    reg_prior_valid,
    reg_prior_speed,
    reg_prior_yaw,
    reg_min_speed,
    ref_done,
    ref_sensor,
    ref_usable,
    ref_vel,
    ref_info,
    fus_done,
    fus_cal_pred,
    fus_cal_kind,
    fus_cal_vert,
    dcu_cal_geom,
    dma_ego_done,
    cal_busy,
    cal_corr,
    cal_corr_apply,
    cal_misaligned,
    cal_rec_valid,
    cal_rec_addr,
    cal_rec_beats,
    cal_rec_data,
    dma_cal_rec_ready,
    dma_cal_bresp,
    dma_cal_bresp_err,
    cal_done,
    cal_wr_err,
    cal_steps_inc,
    cal_status,
    cal_readout,
    gnd_job_valid,
    gnd_job_kind,
    gnd_job_sensor,
    gnd_job_count,
    gnd_job_enough,
    gnd_job_held,
    gnd_job_sums,
    gnd_job_planes,
    gnd_job_held_all,
    cal_gjob_ready,
    cal_gjob_done,
    cal_gjob_valid,
    cal_gjob_plane,
    cal_gjob_held,
    cal_gjob_words,
    cal_gjob_road,
    cal_gjob_suspect,
    cal_gjob_ref,
    cal_gjob_rows,
    gnd_active,
    gnd_fused_done,
    gnd_cal_rows,
    reg_gnd_noise,
    reg_gnd_suspect,
    reg_gnd_sigma,
    reg_gnd_cal_gate,
    reg_ground_z,
    reg_mount_x,
    reg_mount_y,
    reg_mount_z
);

    `include "hem_params.vh"
    `include "hem_regmap.vh"
    `include "hem_cal.vh"
    `include "hem_ground.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer FW = HEM_FLT_W;
    localparam integer AW = HEM_AXI_ADDR_W;
    localparam integer SW = HEM_RES_W;
    localparam integer AXIS_W = CAL_ANGLE_W;
    localparam integer CW = CAL_CORR_W;
    localparam integer FLW = CAL_FLAGS_GND_W;
    localparam integer READ_W = CAL_READOUT_GND_W;
    localparam integer SUMS_W = 10 * 48;
    localparam integer MOUNT_W = 16;
    localparam integer INFO_W = HEM_REF_TRI * FW;
    localparam integer CNT_W = 32;
    localparam integer WORD_W = 32;
    localparam integer BEAT_W = CAL_REC_BEAT_W;
    localparam integer UPD_REC_W = BEAT_W - CAL_REC_UPDATES_LSB;
    localparam integer BEATS_W = 3;

    // Step states
    localparam integer STATE_W = 2;
    localparam [STATE_W-1:0] ST_IDLE = 2'd0;
    localparam [STATE_W-1:0] ST_WAIT = 2'd1;
    localparam [STATE_W-1:0] ST_RUN = 2'd2;
    localparam [STATE_W-1:0] ST_DRAIN = 2'd3;

    input wire clk;
    input wire rst_n;

    // Active copies, taken at the mount-matrix start
    input wire frm_setup_start;
    // Reserved bits of the control and step words are not used
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [WORD_W-1:0] reg_cal_ctrl;
    input wire [WORD_W-1:0] reg_cal_step;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [AW-1:0] reg_cal_rec_addr;
    input wire [SW-1:0] reg_cal_sigma;
    input wire [SW-1:0] reg_cal_eps;
    input wire [SW-1:0] reg_cal_var_thr;
    input wire [CAL_ANGLE_W-1:0] reg_cal_gate;
    input wire [CAL_ANGLE_W-1:0] reg_cal_alat;
    input wire [S-1:0] reg_cal_clear;
    input wire reg_mode_3d;
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire reg_prior_valid;
    input wire [HEM_VEL_W-1:0] reg_prior_speed;
    input wire [HEM_VEL_W-1:0] reg_prior_yaw;
    input wire [HEM_MIN_SPEED_W-1:0] reg_min_speed;

    // Refiner results
    input wire ref_done;
    input wire [HEM_SENSOR_W-1:0] ref_sensor;
    input wire ref_usable;
    input wire [HEM_VEL3_W-1:0] ref_vel;
    input wire [INFO_W-1:0] ref_info;

    // References and geometry, held through the step
    input wire fus_done;
    input wire [S*CAL_PRED_W-1:0] fus_cal_pred;
    input wire [S*CAL_KIND_W-1:0] fus_cal_kind;
    input wire [S-1:0] fus_cal_vert;
    input wire [S*CAL_GEOM_W-1:0] dcu_cal_geom;
    input wire dma_ego_done;

    // Step and correction
    output reg cal_busy;
    output reg [S*CW-1:0] cal_corr;
    output reg cal_corr_apply;
    output reg [S-1:0] cal_misaligned;

    // Record to the DMA
    output reg cal_rec_valid;
    output reg [AW-1:0] cal_rec_addr;
    output reg [BEATS_W-1:0] cal_rec_beats;
    output reg [CAL_REC_W-1:0] cal_rec_data;
    input wire dma_cal_rec_ready;
    input wire dma_cal_bresp;
    input wire dma_cal_bresp_err;

    // Register file
    output wire cal_done;
    output wire cal_wr_err;
    output reg cal_steps_inc;
    output wire [2:0] cal_status;
    output wire [S*READ_W-1:0] cal_readout;

    // Ground jobs and the ground rows of the step
    input wire gnd_job_valid;
    input wire [GND_JOB_KIND_W-1:0] gnd_job_kind;
    input wire [HEM_SENSOR_W-1:0] gnd_job_sensor;
    input wire [12:0] gnd_job_count;
    input wire gnd_job_enough;
    input wire [1:0] gnd_job_held;
    input wire [SUMS_W-1:0] gnd_job_sums;
    input wire [S-1:0] gnd_job_planes;
    input wire [2*S-1:0] gnd_job_held_all;
    output wire cal_gjob_ready;
    output wire cal_gjob_done;
    output wire cal_gjob_valid;
    output wire [GND_PLANE_W-1:0] cal_gjob_plane;
    output wire [1:0] cal_gjob_held;
    output wire [GND_JOB_WORDS_W-1:0] cal_gjob_words;
    output wire [GND_ROAD_JOB_W-1:0] cal_gjob_road;
    output wire [S-1:0] cal_gjob_suspect;
    output wire [S-1:0] cal_gjob_ref;
    output wire [2*S-1:0] cal_gjob_rows;
    input wire gnd_active;
    input wire gnd_fused_done;
    input wire [2*S-1:0] gnd_cal_rows;
    // Only the fields of the jobs are used from the noise and suspect words
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [WORD_W-1:0] reg_gnd_noise;
    input wire [WORD_W-1:0] reg_gnd_suspect;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [SW-1:0] reg_gnd_sigma;
    input wire [15:0] reg_gnd_cal_gate;
    input wire [15:0] reg_ground_z;
    input wire [S*MOUNT_W-1:0] reg_mount_x;
    input wire [S*MOUNT_W-1:0] reg_mount_y;
    input wire [S*MOUNT_W-1:0] reg_mount_z;

    // Settings of the frame
    reg                             cal_cfg_en;
    reg                             cal_cfg_corr_en;
    reg                             cal_cfg_rec_en;
    reg     [CAL_CTRL_FORGET_W-1:0] cal_cfg_forget;
    reg     [               AW-1:0] cal_cfg_rec_addr;
    reg     [               SW-1:0] cal_cfg_sigma;
    reg     [               SW-1:0] cal_cfg_eps;
    reg     [               SW-1:0] cal_cfg_var_thr;
    reg     [      CAL_ANGLE_W-1:0] cal_cfg_gate;
    reg     [      CAL_ANGLE_W-1:0] cal_cfg_alat;
    reg     [       CAL_STEP_W-1:0] cal_cfg_step;
    reg     [      CAL_LIMIT_W-1:0] cal_cfg_limit;
    reg                             cal_cfg_fit3d;
    reg     [     HEM_SENSOR_W-1:0] cal_cfg_count;
    reg                             cal_cfg_prior_valid;
    reg     [        HEM_VEL_W-1:0] cal_cfg_prior_speed;
    reg     [        HEM_VEL_W-1:0] cal_cfg_prior_yaw;
    reg     [  HEM_MIN_SPEED_W-1:0] cal_cfg_min_speed;
    reg     [                 15:0] cal_cfg_gnd_noise;
    reg     [                 11:0] cal_cfg_gnd_suspect;
    reg     [               SW-1:0] cal_cfg_gnd_sigma;
    reg     [                 15:0] cal_cfg_gnd_gate;
    reg     [                 15:0] cal_cfg_ground_z;
    reg     [      S*3*MOUNT_W-1:0] cal_cfg_mount;

    // Ground job in the engine, and the end of the frame's fused job
    reg                             cal_gjob_busy;
    reg                             cal_gjob_start;
    reg     [   GND_JOB_KIND_W-1:0] cal_gjob_kind;
    reg     [     HEM_SENSOR_W-1:0] cal_gjob_sensor;
    reg     [                 12:0] cal_gjob_count;
    reg                             cal_gjob_enough;
    reg     [                  1:0] cal_gjob_held_in;
    reg     [           SUMS_W-1:0] cal_gjob_sums;
    reg     [                S-1:0] cal_gjob_planes;
    reg     [              2*S-1:0] cal_gjob_held_all;
    reg                             cal_fused_seen;
    wire                            cal_step_go;
    wire                            cal_gjob_accept;

    // Refiner results of the frame
    reg     [                S-1:0] cal_usable;
    reg     [     S*HEM_VEL3_W-1:0] cal_vel;
    reg     [         S*INFO_W-1:0] cal_info;

    // Sequencing
    reg     [          STATE_W-1:0] cal_state;
    reg                             cal_eng_start;
    reg                             cal_ego_seen;
    reg                             cal_rec_wait;
    reg                             cal_done_step;
    reg                             cal_wr_err_flag;
    wire                            cal_step_end;
    wire                            cal_rec_pending;
    wire                            cal_apply_next;

    // State of every sensor
    wire    [             S*CW-1:0] cal_st_corr;
    wire    [             S*CW-1:0] cal_st_est;
    wire    [            S*FLW-1:0] cal_st_flags;
    wire    [          S*CNT_W-1:0] cal_st_updates;
    wire    [          S*CNT_W-1:0] cal_st_rejects;
    wire    [          S*WORD_W-1:0] cal_st_gcal;
    wire                            cal_st_idle;
    reg     [             S*CW-1:0] cal_corr_cleared;
    reg     [                S-1:0] cal_limit_cleared;
    reg     [        CAL_REC_W-1:0] cal_beats;

    // Engine. The step ends on the done pulse, not on the busy flag.
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire                            eng_busy;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire                            eng_done;
    wire                            eng_res_valid;
    wire    [     HEM_SENSOR_W-1:0] eng_res_sensor;
    wire                            eng_res_updated;
    wire                            eng_res_gated;
    wire                            eng_res_prior_ref;
    wire                            eng_res_alat_refused;
    wire    [         CAL_AXES-1:0] eng_res_observed;
    wire    [         CAL_AXES-1:0] eng_res_beyond;
    wire    [               CW-1:0] eng_res_target;
    wire                            eng_res_gnd_updated;
    wire                            eng_res_gnd_gated;

    integer                         sensor;

    // Take the frame's settings with the clears
    assign cal_apply_next = reg_cal_ctrl[CAL_CTRL_EN] && reg_cal_ctrl[CAL_CTRL_CORR_EN];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_cfg_en          <= 1'b0;
            cal_cfg_corr_en     <= 1'b0;
            cal_cfg_rec_en      <= 1'b0;
            cal_cfg_forget      <= {CAL_CTRL_FORGET_W{1'b0}};
            cal_cfg_rec_addr    <= {AW{1'b0}};
            cal_cfg_sigma       <= {SW{1'b0}};
            cal_cfg_eps         <= {SW{1'b0}};
            cal_cfg_var_thr     <= {SW{1'b0}};
            cal_cfg_gate        <= {CAL_ANGLE_W{1'b0}};
            cal_cfg_alat        <= {CAL_ANGLE_W{1'b0}};
            cal_cfg_step        <= {CAL_STEP_W{1'b0}};
            cal_cfg_limit       <= {CAL_LIMIT_W{1'b0}};
            cal_cfg_fit3d       <= 1'b0;
            cal_cfg_count       <= {HEM_SENSOR_W{1'b0}};
            cal_cfg_prior_valid <= 1'b0;
            cal_cfg_prior_speed <= {HEM_VEL_W{1'b0}};
            cal_cfg_prior_yaw   <= {HEM_VEL_W{1'b0}};
            cal_cfg_min_speed   <= {HEM_MIN_SPEED_W{1'b0}};
            cal_cfg_gnd_noise   <= 16'd0;
            cal_cfg_gnd_suspect <= 12'd0;
            cal_cfg_gnd_sigma   <= {SW{1'b0}};
            cal_cfg_gnd_gate    <= 16'd0;
            cal_cfg_ground_z    <= 16'd0;
            cal_cfg_mount       <= {(S * 3 * MOUNT_W) {1'b0}};
        end else if (frm_setup_start) begin
            cal_cfg_en          <= reg_cal_ctrl[CAL_CTRL_EN];
            cal_cfg_corr_en     <= reg_cal_ctrl[CAL_CTRL_CORR_EN];
            cal_cfg_rec_en      <= reg_cal_ctrl[CAL_CTRL_REC_EN];
            cal_cfg_forget      <= reg_cal_ctrl[CAL_CTRL_FORGET_LSB+:CAL_CTRL_FORGET_W];
            cal_cfg_rec_addr    <= reg_cal_rec_addr;
            cal_cfg_sigma       <= reg_cal_sigma;
            cal_cfg_eps         <= reg_cal_eps;
            cal_cfg_var_thr     <= reg_cal_var_thr;
            cal_cfg_gate        <= reg_cal_gate;
            cal_cfg_alat        <= reg_cal_alat;
            cal_cfg_step        <= reg_cal_step[CAL_STEP_LSB+:CAL_STEP_W];
            cal_cfg_limit       <= reg_cal_step[CAL_LIMIT_LSB+:CAL_LIMIT_W];
            cal_cfg_fit3d       <= reg_mode_3d;
            cal_cfg_count       <= reg_sensor_count;
            cal_cfg_prior_valid <= reg_prior_valid;
            cal_cfg_prior_speed <= reg_prior_speed;
            cal_cfg_prior_yaw   <= reg_prior_yaw;
            cal_cfg_min_speed   <= reg_min_speed;
            cal_cfg_gnd_noise   <= reg_gnd_noise[15:0];
            cal_cfg_gnd_suspect <= reg_gnd_suspect[11:0];
            cal_cfg_gnd_sigma   <= reg_gnd_sigma;
            cal_cfg_gnd_gate    <= reg_gnd_cal_gate;
            cal_cfg_ground_z    <= reg_ground_z;
            for (sensor = 0; sensor < S; sensor = sensor + 1) begin
                cal_cfg_mount[(3*sensor+0)*MOUNT_W+:MOUNT_W] <= reg_mount_x[sensor*MOUNT_W+:MOUNT_W];
                cal_cfg_mount[(3*sensor+1)*MOUNT_W+:MOUNT_W] <= reg_mount_y[sensor*MOUNT_W+:MOUNT_W];
                cal_cfg_mount[(3*sensor+2)*MOUNT_W+:MOUNT_W] <= reg_mount_z[sensor*MOUNT_W+:MOUNT_W];
            end
        end
    end

    // Take a ground job while the engine runs neither a job nor a step
    assign cal_gjob_ready = !cal_gjob_busy && (cal_state == ST_IDLE || (cal_state == ST_WAIT && !cal_step_go));
    assign cal_gjob_accept = gnd_job_valid && cal_gjob_ready;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_gjob_busy  <= 1'b0;
            cal_gjob_start <= 1'b0;
        end else begin
            cal_gjob_start <= cal_gjob_accept;
            if (cal_gjob_accept) begin
                cal_gjob_busy <= 1'b1;
            end else if (cal_gjob_done) begin
                cal_gjob_busy <= 1'b0;
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_gjob_kind     <= {GND_JOB_KIND_W{1'b0}};
            cal_gjob_sensor   <= {HEM_SENSOR_W{1'b0}};
            cal_gjob_count    <= 13'd0;
            cal_gjob_enough   <= 1'b0;
            cal_gjob_held_in  <= 2'd0;
            cal_gjob_sums     <= {SUMS_W{1'b0}};
            cal_gjob_planes   <= {S{1'b0}};
            cal_gjob_held_all <= {2 * S{1'b0}};
        end else if (cal_gjob_accept) begin
            cal_gjob_kind     <= gnd_job_kind;
            cal_gjob_sensor   <= gnd_job_sensor;
            cal_gjob_count    <= gnd_job_count;
            cal_gjob_enough   <= gnd_job_enough || gnd_job_kind == GND_JOB_FUSED;
            cal_gjob_held_in  <= gnd_job_held;
            cal_gjob_sums     <= gnd_job_sums;
            cal_gjob_planes   <= gnd_job_planes;
            cal_gjob_held_all <= gnd_job_held_all;
        end
    end

    // Note the end of the fused job of a ground frame
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_fused_seen <= 1'b0;
        end else if (frm_setup_start) begin
            cal_fused_seen <= 1'b0;
        end else if (gnd_fused_done) begin
            cal_fused_seen <= 1'b1;
        end
    end

    // Capture each sensor's refiner result
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_usable <= {S{1'b0}};
            cal_vel    <= {(S * HEM_VEL3_W) {1'b0}};
            cal_info   <= {(S * INFO_W) {1'b0}};
        end else begin
            for (sensor = 0; sensor < S; sensor = sensor + 1) begin
                if (frm_setup_start) begin
                    cal_usable[sensor] <= 1'b0;
                end else if (ref_done && ref_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                    cal_usable[sensor] <= ref_usable;
                    cal_vel[sensor*HEM_VEL3_W+:HEM_VEL3_W] <= ref_vel;
                    cal_info[sensor*INFO_W+:INFO_W] <= ref_info;
                end
            end
        end
    end

    // Show the correction of a START with its clears
    always @* begin
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin
            cal_corr_cleared[sensor*CW+:CW] = reg_cal_clear[sensor] ? {CW{1'b0}} : cal_st_corr[sensor*CW+:CW];
            cal_limit_cleared[sensor] = !reg_cal_clear[sensor] && cal_st_flags[sensor*FLW+CAL_FLAG_LIMIT];
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_corr       <= {(S * CW) {1'b0}};
            cal_corr_apply <= 1'b0;
            cal_misaligned <= {S{1'b0}};
        end else if (frm_setup_start) begin
            cal_corr       <= cal_corr_cleared;
            cal_corr_apply <= cal_apply_next;
            cal_misaligned <= cal_apply_next ? cal_limit_cleared : {S{1'b0}};
        end else if (cal_step_end) begin
            cal_corr <= cal_st_corr;
        end
    end

    // Run the step once the last record is handed over
    assign cal_rec_pending = cal_rec_valid || cal_rec_wait;
    assign cal_step_end = cal_state == ST_DRAIN && cal_st_idle;
    assign cal_step_go = !cal_rec_pending && !cal_gjob_busy && (!gnd_active || cal_fused_seen);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_state     <= ST_IDLE;
            cal_busy      <= 1'b0;
            cal_eng_start <= 1'b0;
            cal_steps_inc <= 1'b0;
            cal_done_step <= 1'b0;
        end else begin
            cal_eng_start <= 1'b0;
            cal_steps_inc <= 1'b0;
            cal_done_step <= 1'b0;
            case (cal_state)
                ST_IDLE: begin
                    if (fus_done && cal_cfg_en) begin
                        cal_state <= ST_WAIT;
                        cal_busy  <= 1'b1;
                    end
                end
                ST_WAIT: begin
                    if (cal_step_go) begin
                        cal_state     <= ST_RUN;
                        cal_eng_start <= 1'b1;
                    end
                end
                ST_RUN: begin
                    if (eng_done) begin
                        cal_state <= ST_DRAIN;
                    end
                end
                default: begin
                    if (cal_st_idle) begin
                        cal_state     <= ST_IDLE;
                        cal_busy      <= 1'b0;
                        cal_steps_inc <= 1'b1;
                        cal_done_step <= !cal_cfg_rec_en;
                    end
                end
            endcase
        end
    end

    // Form the record beats of the configured sensors
    always @* begin
        cal_beats = {CAL_REC_W{1'b0}};
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin
            if (sensor[HEM_SENSOR_W-1:0] < cal_cfg_count) begin
                cal_beats[sensor*BEAT_W+CAL_REC_EST_LSB+:CW] = cal_st_est[sensor*CW+:CW];
                cal_beats[sensor*BEAT_W+CAL_REC_CORR_LSB+:CW] = cal_st_corr[sensor*CW+:CW];
                cal_beats[sensor*BEAT_W+CAL_REC_FLAGS_LSB+:FLW] = cal_st_flags[sensor*FLW+:FLW];
                cal_beats[sensor*BEAT_W+CAL_REC_UPDATES_LSB+:UPD_REC_W] =
                    |cal_st_updates[sensor*CNT_W+UPD_REC_W+:CNT_W-UPD_REC_W]
                    ? {UPD_REC_W{1'b1}} : cal_st_updates[sensor*CNT_W+:UPD_REC_W];
            end
        end
    end

    // Copy the record at the end of the step and raise it after the ego record
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_ego_seen <= 1'b0;
        end else if (dma_ego_done) begin
            cal_ego_seen <= 1'b1;
        end else if (fus_done) begin
            cal_ego_seen <= 1'b0;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_rec_valid <= 1'b0;
            cal_rec_wait  <= 1'b0;
            cal_rec_addr  <= {AW{1'b0}};
            cal_rec_beats <= {BEATS_W{1'b0}};
            cal_rec_data  <= {CAL_REC_W{1'b0}};
        end else begin
            if (cal_step_end && cal_cfg_rec_en) begin
                cal_rec_wait  <= 1'b1;
                cal_rec_addr  <= cal_cfg_rec_addr;
                cal_rec_beats <= cal_cfg_count;
                cal_rec_data  <= cal_beats;
            end else if (cal_rec_wait && cal_ego_seen) begin
                cal_rec_wait  <= 1'b0;
                cal_rec_valid <= 1'b1;
            end else if (cal_rec_valid && dma_cal_rec_ready) begin
                cal_rec_valid <= 1'b0;
            end
        end
    end

    // Report the record's response
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_wr_err_flag <= 1'b0;
        end else if (dma_cal_bresp) begin
            cal_wr_err_flag <= dma_cal_bresp_err;
        end
    end

    assign cal_done   = dma_cal_bresp || cal_done_step;
    assign cal_wr_err = dma_cal_bresp && dma_cal_bresp_err;
    assign cal_status = {cal_wr_err_flag, 1'b0, cal_busy};

    // Lay out the read-out words
    genvar readout;
    generate
        for (readout = 0; readout < S; readout = readout + 1) begin : g_readout
            localparam integer BASE = readout * READ_W;
            localparam integer ANGLES = readout * CW;

            assign cal_readout[BASE+0*WORD_W+:WORD_W] = cal_st_est[ANGLES+:2*AXIS_W];
            assign cal_readout[BASE+1*WORD_W+:WORD_W] = {
                {(WORD_W - AXIS_W) {1'b0}}, cal_st_est[ANGLES+2*AXIS_W+:AXIS_W]
            };
            assign cal_readout[BASE+2*WORD_W+:WORD_W] = cal_st_corr[ANGLES+:2*AXIS_W];
            assign cal_readout[BASE+3*WORD_W+:WORD_W] = {
                {(WORD_W - AXIS_W) {1'b0}}, cal_st_corr[ANGLES+2*AXIS_W+:AXIS_W]
            };
            assign cal_readout[BASE+4*WORD_W+:WORD_W] = {{(WORD_W - FLW) {1'b0}}, cal_st_flags[readout*FLW+:FLW]};
            assign cal_readout[BASE+5*WORD_W+:WORD_W] = cal_st_updates[readout*CNT_W+:CNT_W];
            assign cal_readout[BASE+6*WORD_W+:WORD_W] = cal_st_rejects[readout*CNT_W+:CNT_W];
            assign cal_readout[BASE+7*WORD_W+:WORD_W] = cal_st_gcal[readout*WORD_W+:WORD_W];
        end
    endgenerate

    hem_cal_state u_state (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cal_clear_valid     (frm_setup_start),
        .cal_clear           (reg_cal_clear),
        .cal_res_valid       (eng_res_valid),
        .cal_res_sensor      (eng_res_sensor),
        .cal_res_updated     (eng_res_updated),
        .cal_res_gated       (eng_res_gated),
        .cal_res_prior_ref   (eng_res_prior_ref),
        .cal_res_alat_refused(eng_res_alat_refused),
        .cal_res_observed    (eng_res_observed),
        .cal_res_beyond      (eng_res_beyond),
        .cal_res_target      (eng_res_target),
        .cal_res_gnd_updated (eng_res_gnd_updated),
        .cal_res_gnd_gated   (eng_res_gnd_gated),
        .cal_corr_en         (cal_cfg_corr_en),
        .cal_step_max        (cal_cfg_step),
        .cal_limit           (cal_cfg_limit),
        .cal_st_corr         (cal_st_corr),
        .cal_st_est          (cal_st_est),
        .cal_st_flags        (cal_st_flags),
        .cal_st_updates      (cal_st_updates),
        .cal_st_rejects      (cal_st_rejects),
        .cal_st_gcal         (cal_st_gcal),
        .cal_st_idle         (cal_st_idle)
    );

    hem_cal_engine u_engine (
        .clk                 (clk),
        .rst_n               (rst_n),
        .eng_start           (cal_eng_start),
        .eng_clear           (reg_cal_clear),
        .eng_clear_valid     (frm_setup_start),
        .eng_sensor_count    (cal_cfg_count),
        .eng_fit3d           (cal_cfg_fit3d),
        .eng_apply           (cal_corr_apply),
        .eng_forget          (cal_cfg_forget),
        .eng_sigma           (cal_cfg_sigma),
        .eng_gate            (cal_cfg_gate),
        .eng_eps             (cal_cfg_eps),
        .eng_var_thr         (cal_cfg_var_thr),
        .eng_alat            (cal_cfg_alat),
        .eng_min_speed       (cal_cfg_min_speed),
        .eng_limit           (cal_cfg_limit),
        .eng_prior_valid     (cal_cfg_prior_valid),
        .eng_prior_speed     (cal_cfg_prior_speed),
        .eng_prior_yaw       (cal_cfg_prior_yaw),
        .eng_usable          (cal_usable),
        .eng_vel             (cal_vel),
        .eng_info            (cal_info),
        .eng_pred            (fus_cal_pred),
        .eng_kind            (fus_cal_kind),
        .eng_vert            (fus_cal_vert),
        .eng_geom            (dcu_cal_geom),
        .eng_corr            (cal_corr),
        .eng_gjob_start      (cal_gjob_start),
        .eng_gjob_kind       (cal_gjob_kind),
        .eng_gjob_sensor     (cal_gjob_sensor),
        .eng_gjob_count      (cal_gjob_count),
        .eng_gjob_enough     (cal_gjob_enough),
        .eng_gjob_held       (cal_gjob_held_in),
        .eng_gjob_sums       (cal_gjob_sums),
        .eng_gjob_planes     (cal_gjob_planes),
        .eng_gjob_held_all   (cal_gjob_held_all),
        .eng_gnd_noise       (cal_cfg_gnd_noise),
        .eng_gnd_suspect     (cal_cfg_gnd_suspect),
        .eng_ground_z        (cal_cfg_ground_z),
        .eng_mount           (cal_cfg_mount),
        .eng_gnd_frame       (gnd_active),
        .eng_gnd_rows        (gnd_cal_rows),
        .eng_gnd_sigma       (cal_cfg_gnd_sigma),
        .eng_gnd_gate        (cal_cfg_gnd_gate),
        .eng_busy            (eng_busy),
        .eng_done            (eng_done),
        .eng_res_valid       (eng_res_valid),
        .eng_res_sensor      (eng_res_sensor),
        .eng_res_updated     (eng_res_updated),
        .eng_res_gated       (eng_res_gated),
        .eng_res_prior_ref   (eng_res_prior_ref),
        .eng_res_alat_refused(eng_res_alat_refused),
        .eng_res_observed    (eng_res_observed),
        .eng_res_beyond      (eng_res_beyond),
        .eng_res_target      (eng_res_target),
        .eng_res_gnd_updated (eng_res_gnd_updated),
        .eng_res_gnd_gated   (eng_res_gnd_gated),
        .eng_gjob_done       (cal_gjob_done),
        .eng_gjob_valid      (cal_gjob_valid),
        .eng_gjob_plane      (cal_gjob_plane),
        .eng_gjob_held_out   (cal_gjob_held),
        .eng_gjob_words      (cal_gjob_words),
        .eng_gjob_road       (cal_gjob_road),
        .eng_gjob_suspect    (cal_gjob_suspect),
        .eng_gjob_ref        (cal_gjob_ref),
        .eng_gjob_rows       (cal_gjob_rows)
    );

endmodule
