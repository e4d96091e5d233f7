// Frame controller

module hem_frame_ctrl (
    clk,
    rst_n,
    reg_start,
    reg_start_busy,
    reg_cfg_legal,
    reg_sensor_count,
    reg_vunamb,
    dcu_setup_done,
    dma_desc_ar_done,
    dma_desc_done,
    dma_wr_idle,
    dma_ego_done,
    dma_bresp_err,
    dma_bresp_sensor,
    dma_bresp_ego,
    dma_err_rresp_inc,
    dma_load_end,
    dma_load_rd_err,
    dma_load_sensor,
    dma_load_relabel,
    lab_done,
    hyp_res_valid,
    hyp_res_sensor,
    hyp_res_flags,
    hyp_res_inliers,
    hyp_res_accepted,
    hyp_res_hyps,
    hyp_res_vel,
    hyp_res_az_span,
    hyp_res_el_span,
    hyp_res_sets,
    ref_done,
    ref_sensor,
    ref_refined,
    ref_usable,
    ref_vel,
    ref_var,
    ref_inliers,
    ref_fixed,
    ref_cov,
    fus_done,
    fus_twist,
    fus_cov,
    fus_status,
    fus_degenerate,
    fus_misaligned,
    fus_vote_valid,
    fus_vote_out,
    cal_busy,
    cal_misaligned,
    gnd_active,
    gnd_rec_en,
    gnd_fused_done,
    dma_gnd_bresp,
    dma_bresp_ground,
    frm_commit,
    frm_busy,
    frm_setup_start,
    frm_cal_hold,
    frm_wrap_recip,
    frm_desc_start,
    frm_ego_valid,
    frm_ego_data,
    frm_done,
    frm_err_busy,
    frm_err_config,
    frm_axi_err,
    frm_frame_count,
    frm_frame_cycles,
    frm_res_vel,
    frm_res_fit,
    frm_res_sets,
    frm_res_span,
    frm_rf_vel,
    frm_rf_var,
    frm_rf_stat,
    frm_rf_cov
);

    `include "hem_params.vh"
    `include "hem_formats.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer WORD_W = HEM_APB_DATA_W;
    localparam integer COV_W = HEM_COV_WORD_W;
    localparam integer TWIST_W = HEM_TWIST_STATES * HEM_TWIST_WORD_W;
    localparam integer TWIST_COV_W = HEM_TWIST_TRI * HEM_TWIST_WORD_W;
    localparam integer RECIP_W = HEM_WRAP_RECIP_W;
    localparam integer DIV_STEP_W = 5;
    localparam integer LAST_STEP = RECIP_W - 1;
    localparam [DIV_STEP_W-1:0] DIV_LAST_STEP = LAST_STEP[DIV_STEP_W-1:0];
    localparam integer LAST_SENSOR = S - 1;
    localparam [HEM_SENSOR_W-1:0] DIV_LAST_SENSOR = LAST_SENSOR[HEM_SENSOR_W-1:0];
    localparam [HEM_VU_W-1:0] DIV_START_REM = 16'd256;
    localparam [HEM_VU_W-1:0] VUNAMB_MIN = 16'd512;
    localparam integer FIT_HYPS_LSB = 16;
    localparam integer SETS_FLAGS_LSB = 16;
    localparam integer LAB_COUNT_W = HEM_SENSOR_W + 1;

    // Frame states
    localparam [2:0] FRM_IDLE = 3'd0;
    localparam [2:0] FRM_SETUP = 3'd1;
    localparam [2:0] FRM_RUN = 3'd2;
    localparam [2:0] FRM_EGO = 3'd3;
    localparam [2:0] FRM_DONE = 3'd4;

    input wire clk;
    input wire rst_n;

    // Registers
    input wire reg_start;
    input wire reg_start_busy;
    input wire reg_cfg_legal;
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire [S*HEM_VU_W-1:0] reg_vunamb;

    // Unit hand-overs
    input wire dcu_setup_done;
    input wire dma_desc_ar_done;
    input wire dma_desc_done;
    input wire dma_wr_idle;
    input wire dma_ego_done;
    input wire dma_bresp_err;
    input wire [HEM_SENSOR_W-1:0] dma_bresp_sensor;
    input wire dma_bresp_ego;
    input wire dma_err_rresp_inc;
    input wire dma_load_end;
    input wire dma_load_rd_err;
    input wire [HEM_SENSOR_W-1:0] dma_load_sensor;
    input wire dma_load_relabel;
    input wire lab_done;

    // Sensor results
    input wire hyp_res_valid;
    input wire [HEM_SENSOR_W-1:0] hyp_res_sensor;
    input wire [FLG_W-1:0] hyp_res_flags;
    input wire [HEM_COUNT_W-1:0] hyp_res_inliers;
    input wire [HEM_COUNT_W-1:0] hyp_res_accepted;
    input wire [HEM_BUDGET_W-1:0] hyp_res_hyps;
    input wire [HEM_VEL3_W-1:0] hyp_res_vel;
    input wire [HEM_SPAN_W-1:0] hyp_res_az_span;
    input wire [HEM_SPAN_W-1:0] hyp_res_el_span;
    input wire [HEM_SET_CAP_W-1:0] hyp_res_sets;

    // Refiner results
    input wire ref_done;
    input wire [HEM_SENSOR_W-1:0] ref_sensor;
    input wire ref_refined;
    input wire ref_usable;
    input wire [HEM_VEL3_W-1:0] ref_vel;
    input wire [HEM_VAR_W-1:0] ref_var;
    input wire [HEM_COUNT_W-1:0] ref_inliers;
    input wire [HEM_REF_STATES-1:0] ref_fixed;
    input wire [HEM_REF_TRI*COV_W-1:0] ref_cov;

    // Fusion results
    input wire fus_done;
    input wire [TWIST_W-1:0] fus_twist;
    input wire [TWIST_COV_W-1:0] fus_cov;
    input wire [HEM_TWIST_WORD_W-1:0] fus_status;
    input wire fus_degenerate;
    input wire [S-1:0] fus_misaligned;
    input wire fus_vote_valid;
    input wire [S-1:0] fus_vote_out;

    // Calibration
    input wire cal_busy;
    input wire [S-1:0] cal_misaligned;

    // Ground plane
    input wire gnd_active;
    input wire gnd_rec_en;
    input wire gnd_fused_done;
    input wire dma_gnd_bresp;
    input wire dma_bresp_ground;

    // Frame sequence
    output reg frm_commit;
    output reg frm_busy;
    output reg frm_setup_start;
    output reg frm_cal_hold;
    output reg [S*RECIP_W-1:0] frm_wrap_recip;
    output reg frm_desc_start;
    output reg frm_ego_valid;
    output wire [EGO_WORDS*WORD_W-1:0] frm_ego_data;
    output reg frm_done;
    output reg frm_err_busy;
    output reg frm_err_config;
    output reg frm_axi_err;
    output reg [WORD_W-1:0] frm_frame_count;
    output reg [WORD_W-1:0] frm_frame_cycles;

    // Read-outs
    output wire [S*HEM_VEL3_W-1:0] frm_res_vel;
    output wire [S*WORD_W-1:0] frm_res_fit;
    output wire [S*WORD_W-1:0] frm_res_sets;
    output wire [S*WORD_W-1:0] frm_res_span;
    output wire [S*HEM_VEL3_W-1:0] frm_rf_vel;
    output wire [S*HEM_VAR_W-1:0] frm_rf_var;
    output wire [S*WORD_W-1:0] frm_rf_stat;
    output wire [S*HEM_REF_TRI*COV_W-1:0] frm_rf_cov;

    reg  [               2:0] frm_state;
    reg  [              31:0] frm_frame_number;
    reg                       frm_dcu_ready;
    reg                       frm_desc_seen;
    reg                       frm_fus_seen;
    reg                       frm_gnd_fused_seen;
    reg                       frm_gnd_rec_seen;
    reg                       frm_gnd_wr_err;
    wire                      frm_gnd_ready;
    reg  [   LAB_COUNT_W-1:0] frm_lab_count;
    reg                       frm_vote_seen;
    reg  [  HEM_SENSOR_W-1:0] frm_vote_count;
    reg  [   LAB_COUNT_W-1:0] frm_lab_total;
    reg                       frm_cycles_run;
    reg  [              31:0] frm_cycles_count;
    reg                       frm_div_run;
    reg                       frm_div_ready;
    reg  [  HEM_SENSOR_W-1:0] frm_div_sensor;
    reg  [    DIV_STEP_W-1:0] frm_div_step;
    reg  [      HEM_VU_W-1:0] frm_div_rem;
    reg  [       RECIP_W-2:0] frm_div_quot;
    reg  [      HEM_VU_W-1:0] frm_div_divisor;
    wire [        HEM_VU_W:0] frm_div_shifted;
    wire                      frm_div_ge;
    wire [      HEM_VU_W-1:0] frm_div_diff;
    wire [       RECIP_W-1:0] frm_div_result;
    wire                      frm_ego_ready;
    wire [       S*FLG_W-1:0] frm_flags_all;
    wire [ S*HEM_COUNT_W-1:0] frm_inliers_all;
    wire [S*HEM_BUDGET_W-1:0] frm_hyps_all;
    wire [         FLG_W-1:0] frm_flags_or;

    // Accept or refuse START, busy as the register file judged it in the access cycle

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frm_commit     <= 1'b0;
            frm_err_busy   <= 1'b0;
            frm_err_config <= 1'b0;
        end else begin
            frm_commit     <= reg_start && !reg_start_busy && reg_cfg_legal;
            frm_err_busy   <= reg_start_busy;
            frm_err_config <= reg_start && !reg_start_busy && !reg_cfg_legal;
        end
    end

    // Sequence the frame
    // A ground frame also waits for the fused job and the ground record's response, so that
    // the record's write error is in the ego record whatever the bus timing
    assign frm_gnd_ready = !gnd_active || (frm_gnd_fused_seen && (!gnd_rec_en || frm_gnd_rec_seen));
    assign frm_ego_ready = frm_vote_seen && frm_lab_count == frm_lab_total && dma_wr_idle
        && frm_desc_seen && frm_fus_seen && frm_gnd_ready;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frm_state        <= FRM_IDLE;
            frm_busy         <= 1'b0;
            frm_setup_start  <= 1'b0;
            frm_cal_hold     <= 1'b0;
            frm_desc_start   <= 1'b0;
            frm_ego_valid    <= 1'b0;
            frm_done         <= 1'b0;
            frm_dcu_ready    <= 1'b0;
            frm_desc_seen    <= 1'b0;
            frm_fus_seen     <= 1'b0;
            frm_lab_count    <= {LAB_COUNT_W{1'b0}};
            frm_frame_number <= 32'd0;
            frm_frame_count  <= 32'd0;
        end else begin
            // Hold the mount setup of an accepted START while the last frame's calibration
            // step runs, because the step's correction and clears must come first
            frm_setup_start <= (frm_commit || frm_cal_hold) && !cal_busy;
            frm_cal_hold    <= (frm_commit || frm_cal_hold) && cal_busy;
            frm_desc_start  <= 1'b0;
            frm_ego_valid   <= 1'b0;
            frm_done        <= 1'b0;
            case (frm_state)
                FRM_IDLE: begin
                    if (reg_start && !reg_start_busy && reg_cfg_legal) begin
                        frm_state        <= FRM_SETUP;
                        frm_busy         <= 1'b1;
                        frm_dcu_ready    <= 1'b0;
                        frm_desc_seen    <= 1'b0;
                        frm_fus_seen     <= 1'b0;
                        frm_lab_count    <= {LAB_COUNT_W{1'b0}};
                        frm_frame_number <= frm_frame_count + 32'd1;
                    end
                end
                FRM_SETUP: begin
                    if (dcu_setup_done) begin
                        frm_dcu_ready <= 1'b1;
                    end
                    if (frm_dcu_ready && frm_div_ready) begin
                        frm_state      <= FRM_RUN;
                        frm_desc_start <= 1'b1;
                    end
                end
                FRM_RUN: begin
                    if (dma_desc_done) begin
                        frm_desc_seen <= 1'b1;
                    end
                    if (fus_done) begin
                        frm_fus_seen <= 1'b1;
                    end
                    if (lab_done) begin
                        frm_lab_count <= frm_lab_count + {{(LAB_COUNT_W - 1) {1'b0}}, 1'b1};
                    end
                    if (frm_ego_ready) begin
                        frm_state     <= FRM_EGO;
                        frm_ego_valid <= 1'b1;
                    end
                end
                FRM_EGO: begin
                    if (dma_ego_done) begin
                        frm_state <= FRM_DONE;
                        frm_done  <= 1'b1;
                    end
                end
                default: begin
                    frm_state       <= FRM_IDLE;
                    frm_busy        <= 1'b0;
                    frm_frame_count <= frm_frame_number;
                end
            endcase
        end
    end

    // Count the configured sensors of the vote set
    always @(*) begin : vote_count
        integer candidate;
        frm_vote_count = {HEM_SENSOR_W{1'b0}};
        for (candidate = 0; candidate < S; candidate = candidate + 1) begin
            if (fus_vote_out[candidate] && candidate[HEM_SENSOR_W-1:0] < reg_sensor_count) begin
                frm_vote_count = frm_vote_count + {{(HEM_SENSOR_W - 1) {1'b0}}, 1'b1};
            end
        end
    end

    // Expect one more label pass for each sensor of the vote set
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frm_vote_seen <= 1'b0;
            frm_lab_total <= {LAB_COUNT_W{1'b0}};
        end else if (frm_commit) begin
            frm_vote_seen <= 1'b0;
            frm_lab_total <= {LAB_COUNT_W{1'b0}};
        end else if (fus_vote_valid) begin
            frm_vote_seen <= 1'b1;
            frm_lab_total <= {1'b0, reg_sensor_count} + {1'b0, frm_vote_count};
        end
    end

    // Note the fused job, the ground record's response and its error
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frm_gnd_fused_seen <= 1'b0;
            frm_gnd_rec_seen   <= 1'b0;
            frm_gnd_wr_err     <= 1'b0;
        end else if (frm_commit) begin
            frm_gnd_fused_seen <= 1'b0;
            frm_gnd_rec_seen   <= 1'b0;
            frm_gnd_wr_err     <= 1'b0;
        end else begin
            if (gnd_fused_done) begin
                frm_gnd_fused_seen <= 1'b1;
            end
            if (dma_gnd_bresp) begin
                frm_gnd_rec_seen <= 1'b1;
            end
            if (dma_bresp_err && dma_bresp_ground) begin
                frm_gnd_wr_err <= 1'b1;
            end
        end
    end

    // Count the frame cycles
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frm_cycles_run   <= 1'b0;
            frm_cycles_count <= 32'd0;
            frm_frame_cycles <= 32'd0;
        end else begin
            if (frm_commit) begin
                frm_cycles_run   <= 1'b0;
                frm_cycles_count <= 32'd0;
            end else if (dma_desc_ar_done && !frm_cycles_run) begin
                frm_cycles_run   <= 1'b1;
                frm_cycles_count <= 32'd1;
            end else if (frm_cycles_run && frm_cycles_count != 32'hFFFF_FFFF) begin
                frm_cycles_count <= frm_cycles_count + 32'd1;
            end
            if (frm_done) begin
                frm_frame_cycles <= frm_cycles_count;
            end
        end
    end

    // Flag AXI errors
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frm_axi_err <= 1'b0;
        end else begin
            frm_axi_err <= dma_bresp_err || dma_err_rresp_inc;
        end
    end

    // Divide 2^39 by 8 VUNAMB, one quotient bit per cycle and sensor after sensor
    // The quotient is below 2^28 for VUNAMB of at least 512, so the division starts at bit 27
    // with the remainder 2^8 that the leading bits leave.
    always @(*) begin : divisor_select
        integer candidate;
        frm_div_divisor = {HEM_VU_W{1'b0}};
        for (candidate = 0; candidate < S; candidate = candidate + 1) begin
            if (frm_div_sensor == candidate[HEM_SENSOR_W-1:0]) begin
                frm_div_divisor = reg_vunamb[candidate*HEM_VU_W+:HEM_VU_W];
            end
        end
    end

    assign frm_div_shifted = {frm_div_rem, 1'b0};
    assign frm_div_diff = frm_div_shifted[HEM_VU_W-1:0] - frm_div_divisor;
    assign frm_div_ge = frm_div_shifted >= {1'b0, frm_div_divisor};
    assign frm_div_result  = (frm_div_divisor < VUNAMB_MIN) ? {RECIP_W{1'b0}}
        : {frm_div_quot, frm_div_ge};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frm_div_run    <= 1'b0;
            frm_div_ready  <= 1'b0;
            frm_div_sensor <= {HEM_SENSOR_W{1'b0}};
            frm_div_step   <= {DIV_STEP_W{1'b0}};
            frm_div_rem    <= DIV_START_REM;
            frm_div_quot   <= {(RECIP_W - 1) {1'b0}};
        end else if (frm_commit) begin
            frm_div_ready <= 1'b0;
        end else if (frm_setup_start) begin
            frm_div_run    <= 1'b1;
            frm_div_ready  <= 1'b0;
            frm_div_sensor <= {HEM_SENSOR_W{1'b0}};
            frm_div_step   <= {DIV_STEP_W{1'b0}};
            frm_div_rem    <= DIV_START_REM;
            frm_div_quot   <= {(RECIP_W - 1) {1'b0}};
        end else if (frm_div_run) begin
            frm_div_rem  <= frm_div_ge ? frm_div_diff : frm_div_shifted[HEM_VU_W-1:0];
            frm_div_quot <= {frm_div_quot[RECIP_W-3:0], frm_div_ge};
            frm_div_step <= frm_div_step + {{(DIV_STEP_W - 1) {1'b0}}, 1'b1};
            if (frm_div_step == DIV_LAST_STEP) begin
                frm_div_step <= {DIV_STEP_W{1'b0}};
                frm_div_rem  <= DIV_START_REM;
                frm_div_quot <= {(RECIP_W - 1) {1'b0}};
                if (frm_div_sensor == DIV_LAST_SENSOR) begin
                    frm_div_run   <= 1'b0;
                    frm_div_ready <= 1'b1;
                end else begin
                    frm_div_sensor <= frm_div_sensor + {{(HEM_SENSOR_W - 1) {1'b0}}, 1'b1};
                end
            end
        end
    end

    // Collect the sensor results
    genvar sensor;
    generate
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin : g_res
            localparam integer INDEX = sensor;
            localparam [HEM_SENSOR_W-1:0] SENSOR = INDEX[HEM_SENSOR_W-1:0];
            reg  [        FLG_W-1:0] flags;
            reg                      write_err;
            reg                      relabel_read_err;
            reg  [  HEM_COUNT_W-1:0] inliers;
            reg  [  HEM_COUNT_W-1:0] accepted;
            reg  [ HEM_BUDGET_W-1:0] hyps;
            reg  [HEM_SET_CAP_W-1:0] sets;
            reg  [   HEM_VEL3_W-1:0] vel;
            reg  [   HEM_SPAN_W-1:0] az_span;
            reg  [   HEM_SPAN_W-1:0] el_span;
            reg                      misaligned;
            wire [        FLG_W-1:0] flags_out;

            // Clear at commit and load at the end of the fit
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    flags    <= {FLG_W{1'b0}};
                    inliers  <= {HEM_COUNT_W{1'b0}};
                    accepted <= {HEM_COUNT_W{1'b0}};
                    hyps     <= {HEM_BUDGET_W{1'b0}};
                    sets     <= {HEM_SET_CAP_W{1'b0}};
                    vel      <= {HEM_VEL3_W{1'b0}};
                    az_span  <= {HEM_SPAN_W{1'b0}};
                    el_span  <= {HEM_SPAN_W{1'b0}};
                end else if (frm_commit) begin
                    flags    <= {FLG_W{1'b0}};
                    inliers  <= {HEM_COUNT_W{1'b0}};
                    accepted <= {HEM_COUNT_W{1'b0}};
                    hyps     <= {HEM_BUDGET_W{1'b0}};
                    sets     <= {HEM_SET_CAP_W{1'b0}};
                    vel      <= {HEM_VEL3_W{1'b0}};
                    az_span  <= {HEM_SPAN_W{1'b0}};
                    el_span  <= {HEM_SPAN_W{1'b0}};
                end else if (hyp_res_valid && hyp_res_sensor == SENSOR && SENSOR < reg_sensor_count) begin
                    flags    <= hyp_res_flags;
                    inliers  <= hyp_res_inliers;
                    accepted <= hyp_res_accepted;
                    hyps     <= hyp_res_hyps;
                    sets     <= hyp_res_sets;
                    vel      <= hyp_res_vel;
                    az_span  <= hyp_res_az_span;
                    el_span  <= hyp_res_el_span;
                end
            end

            // Mark label write errors
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    write_err <= 1'b0;
                end else if (frm_commit) begin
                    write_err <= 1'b0;
                end else if (dma_bresp_err && !dma_bresp_ego && !dma_bresp_ground && dma_bresp_sensor == SENSOR
                             && SENSOR < reg_sensor_count) begin
                    write_err <= 1'b1;
                end
            end

            // Mark a read error in the second read of the list
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    relabel_read_err <= 1'b0;
                end else if (frm_commit) begin
                    relabel_read_err <= 1'b0;
                end else if (dma_load_end && dma_load_rd_err && dma_load_relabel && dma_load_sensor == SENSOR
                             && SENSOR < reg_sensor_count) begin
                    relabel_read_err <= 1'b1;
                end
            end

            // Take the monitor verdict with the fusion results, and the calibration limit
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    misaligned <= 1'b0;
                end else if (frm_commit) begin
                    misaligned <= 1'b0;
                end else if (fus_done && SENSOR < reg_sensor_count) begin
                    misaligned <= fus_misaligned[sensor] || cal_misaligned[sensor];
                end
            end

            // Store the reciprocal at the last quotient bit
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    frm_wrap_recip[sensor*RECIP_W+:RECIP_W] <= {RECIP_W{1'b0}};
                end else if (frm_div_run && frm_div_step == DIV_LAST_STEP && frm_div_sensor == SENSOR) begin
                    frm_wrap_recip[sensor*RECIP_W+:RECIP_W] <= frm_div_result;
                end
            end

            assign flags_out = flags | ({{(FLG_W - 1) {1'b0}}, write_err} << FLG_WRITE_ERROR)
                | ({{(FLG_W - 1) {1'b0}}, relabel_read_err} << FLG_READ_ERROR)
                | ({{(FLG_W - 1) {1'b0}}, misaligned} << FLG_MOUNT_MISALIGN);

            // Pack the read-outs
            assign frm_res_vel[sensor*HEM_VEL3_W+:HEM_VEL3_W] = vel;
            assign frm_res_fit[sensor*32+:32] = {
                {(32 - FIT_HYPS_LSB - HEM_BUDGET_W) {1'b0}},
                hyps,
                {(FIT_HYPS_LSB - HEM_COUNT_W) {1'b0}},
                inliers
            };
            assign frm_res_sets[sensor*32+:32] = {
                {(32 - SETS_FLAGS_LSB - FLG_W) {1'b0}},
                flags_out,
                {(SETS_FLAGS_LSB - HEM_SET_CAP_W) {1'b0}},
                sets
            };
            assign frm_res_span[sensor*32+:32] = {3'd0, accepted, 2'd0, el_span, 2'd0, az_span};

            assign frm_flags_all[sensor*FLG_W+:FLG_W] = flags_out;
            assign frm_inliers_all[sensor*HEM_COUNT_W+:HEM_COUNT_W] = inliers;
            assign frm_hyps_all[sensor*HEM_BUDGET_W+:HEM_BUDGET_W] = hyps;
        end
    endgenerate

    // Keep the refiner results for the read-outs
    generate
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin : g_refined
            localparam integer INDEX = sensor;
            localparam [HEM_SENSOR_W-1:0] SENSOR = INDEX[HEM_SENSOR_W-1:0];
            reg                         refined;
            reg                         usable;
            reg [       HEM_VEL3_W-1:0] vel;
            reg [        HEM_VAR_W-1:0] variance;
            reg [      HEM_COUNT_W-1:0] inliers;
            reg [   HEM_REF_STATES-1:0] fixed;
            reg [HEM_REF_TRI*COV_W-1:0] cov;
            reg [           WORD_W-1:0] stat;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    refined  <= 1'b0;
                    usable   <= 1'b0;
                    vel      <= {HEM_VEL3_W{1'b0}};
                    variance <= {HEM_VAR_W{1'b0}};
                    inliers  <= {HEM_COUNT_W{1'b0}};
                    fixed    <= {HEM_REF_STATES{1'b0}};
                    cov      <= {(HEM_REF_TRI * COV_W) {1'b0}};
                end else if (frm_commit) begin
                    refined  <= 1'b0;
                    usable   <= 1'b0;
                    vel      <= {HEM_VEL3_W{1'b0}};
                    variance <= {HEM_VAR_W{1'b0}};
                    inliers  <= {HEM_COUNT_W{1'b0}};
                    fixed    <= {HEM_REF_STATES{1'b0}};
                    cov      <= {(HEM_REF_TRI * COV_W) {1'b0}};
                end else if (ref_done && ref_sensor == SENSOR && SENSOR < reg_sensor_count) begin
                    refined  <= ref_refined;
                    usable   <= ref_usable;
                    vel      <= ref_vel;
                    variance <= ref_var;
                    inliers  <= ref_inliers;
                    fixed    <= ref_fixed;
                    cov      <= ref_cov;
                end
            end

            // Pack RF_STAT
            always @(*) begin
                stat = {WORD_W{1'b0}};
                stat[RFS_INLIERS_MSB:RFS_INLIERS_LSB] = inliers;
                stat[RFS_FIXED_MSB:RFS_FIXED_LSB] = fixed;
                stat[RFS_REFINED_BIT] = refined;
                stat[RFS_USABLE_BIT] = usable;
            end

            assign frm_rf_vel[sensor*HEM_VEL3_W+:HEM_VEL3_W] = vel;
            assign frm_rf_var[sensor*HEM_VAR_W+:HEM_VAR_W] = variance;
            assign frm_rf_stat[sensor*WORD_W+:WORD_W] = stat;
            assign frm_rf_cov[sensor*HEM_REF_TRI*COV_W+:HEM_REF_TRI*COV_W] = cov;
        end
    endgenerate

    // Merge the frame flags
    assign frm_flags_or = frm_flags_all[0*FLG_W+:FLG_W] | frm_flags_all[1*FLG_W+:FLG_W]
        | frm_flags_all[2*FLG_W+:FLG_W] | frm_flags_all[3*FLG_W+:FLG_W]
        | frm_flags_all[4*FLG_W+:FLG_W] | frm_flags_all[5*FLG_W+:FLG_W];

    // Pack the ego record
    genvar word;
    generate
        for (word = 0; word < EGO_WORDS; word = word + 1) begin : g_ego
            localparam integer PAIR = word - EGO_W_INLIERS;
            localparam integer HPAIR = word - EGO_W_HYPOTHESES;
            if (word == EGO_W_FRAME_COUNT) begin : g_count
                assign frm_ego_data[word*32+:32] = frm_frame_number;
            end else if (word == EGO_W_FLAGS) begin : g_flags
                assign frm_ego_data[word*32+:32] = {
                    {(32 - FLG_W) {1'b0}},
                    frm_flags_or[FLG_W-1:FLG_WRITE_ERROR+1],
                    frm_flags_or[FLG_WRITE_ERROR] | frm_gnd_wr_err,
                    frm_flags_or[FLG_WRITE_ERROR-1:1],
                    frm_flags_or[FLG_DEGENERATE] | fus_degenerate
                };
            end else if (word >= EGO_W_VX && word < EGO_W_VX + HEM_TWIST_STATES) begin : g_twist
                assign frm_ego_data[word*32+:32] = fus_twist[(word-EGO_W_VX)*HEM_TWIST_WORD_W+:HEM_TWIST_WORD_W];
            end else if (word == EGO_W_STATUS) begin : g_status
                assign frm_ego_data[word*32+:32] = fus_status;
            end else if (word >= EGO_W_COV && word < EGO_W_COV + HEM_TWIST_TRI) begin : g_cov
                assign frm_ego_data[word*32+:32] = fus_cov[(word-EGO_W_COV)*HEM_TWIST_WORD_W+:HEM_TWIST_WORD_W];
            end else if (word >= EGO_W_INLIERS && word < EGO_W_INLIERS + S / 2) begin : g_inliers
                assign frm_ego_data[word*32+:32] = {
                    {(16 - HEM_COUNT_W) {1'b0}},
                    frm_inliers_all[(2*PAIR+1)*HEM_COUNT_W+:HEM_COUNT_W],
                    {(16 - HEM_COUNT_W) {1'b0}},
                    frm_inliers_all[(2*PAIR)*HEM_COUNT_W+:HEM_COUNT_W]
                };
            end else if (word == EGO_W_SENSOR_FLAGS) begin : g_sflags_low
                assign frm_ego_data[word*32+:32] = frm_flags_all[0+:4*FLG_W];
            end else if (word == EGO_W_SENSOR_FLAGS + 1) begin : g_sflags_high
                assign frm_ego_data[word*32+:32] = {
                    {(32 - 2 * FLG_W) {1'b0}}, frm_flags_all[4*FLG_W+:2*FLG_W]
                };
            end else if (word >= EGO_W_HYPOTHESES && word < EGO_W_HYPOTHESES + S / 2) begin : g_hyps
                assign frm_ego_data[word*32+:32] = {
                    {(16 - HEM_BUDGET_W) {1'b0}},
                    frm_hyps_all[(2*HPAIR+1)*HEM_BUDGET_W+:HEM_BUDGET_W],
                    {(16 - HEM_BUDGET_W) {1'b0}},
                    frm_hyps_all[(2*HPAIR)*HEM_BUDGET_W+:HEM_BUDGET_W]
                };
            end else begin : g_zero
                assign frm_ego_data[word*32+:32] = 32'd0;
            end
        end
    endgenerate

endmodule
