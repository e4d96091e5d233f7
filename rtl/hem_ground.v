// Ground plane unit

module hem_ground (
    clk,
    rst_n,
    frm_commit,
    frm_setup_start,
    reg_gnd_ctrl,
    reg_gnd_window,
    reg_gnd_gate1,
    reg_gnd_gate2,
    reg_gnd_band,
    reg_gnd_fit,
    reg_gnd_stray,
    reg_gnd_frame_gate,
    reg_gnd_rec_addr,
    reg_ground_z,
    reg_mount_z,
    reg_gnd_clear,
    reg_gnd_clear_z,
    cal_corr,
    cal_corr_apply,
    reg_mode_3d,
    reg_sensor_count,
    reg_unfold_en,
    reg_inlier_thr,
    reg_vunamb,
    frm_wrap_recip,
    hyp_lab_start,
    hyp_lab_sensor,
    hyp_lab_count,
    hyp_lab_label_addr,
    hyp_lab_skip,
    hyp_lab_vel_valid,
    hyp_lab_vel,
    hyp_lab_3d,
    hyp_lab_relabel,
    fus_vote_valid,
    fus_vote_out,
    gnd_ready,
    gnd_half_take,
    gnd_scan_valid,
    gnd_scan_row,
    sto_gscan_valid,
    sto_gscan_data,
    gnd_lab_start,
    gnd_lab_sensor,
    gnd_lab_count,
    gnd_lab_label_addr,
    gnd_lab_skip,
    gnd_lab_vel_valid,
    gnd_lab_vel,
    gnd_lab_plane,
    gnd_lab_ground_valid,
    gnd_lab_band,
    gnd_lab_window,
    lab_ready,
    lab_done,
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
    gnd_rec_en,
    gnd_fused_done,
    gnd_cal_rows,
    dma_wr_idle,
    gnd_rec_valid,
    gnd_rec_addr,
    gnd_rec_beats,
    gnd_rec_data,
    dma_gnd_rec_ready,
    dma_gnd_bresp,
    dma_gnd_bresp_err,
    gnd_status,
    gnd_cnt_inc,
    gnd_readout,
    gnd_road
);

    `include "hem_params.vh"
    `include "hem_regmap.vh"
    `include "hem_ground.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer ENT_W = HEM_ENTRY_GND_W;
    localparam integer PERIOD_W = HEM_VU_W + 5;
    localparam integer T4_W = HEM_THR_W + 2;
    localparam integer FIELD_W = GND_PLANE_FIELD_W;
    localparam integer SLOPE_W = GND_ANGLE_SLOPE_W;
    localparam integer ANGLE_W = GND_CFG_ANGLE_W;
    localparam integer ANGLE_PROD_W = ANGLE_W + SLOPE_W;
    localparam integer ANGLES = 5;
    localparam integer CORR_W = 48;
    localparam integer HDIFF_W = HEM_MOUNT_W + 1;
    localparam integer HN_W = HDIFF_W - 2;
    localparam [SLOPE_W-1:0] ANGLE_SLOPE = GND_ANGLE_SLOPE[SLOPE_W-1:0];
    localparam integer DH_W = FIELD_W + 1;
    localparam integer FLAGS_FUSED_W = GND_FLAGS_W - GND_FLAGS_PASS_W;
    localparam integer LABS_W = 4;

    // Angle fields whose slope is formed at the START
    localparam integer ANG_GATE1 = 0;
    localparam integer ANG_GATE2 = 1;
    localparam integer ANG_BAND = 2;
    localparam integer ANG_STRAY = 3;
    localparam integer ANG_FRAME = 4;

    // Sensor sequence
    localparam [3:0] ST_IDLE = 4'd0;
    localparam [3:0] ST_PREP = 4'd1;
    localparam [3:0] ST_SCAN1 = 4'd2;
    localparam [3:0] ST_JOB1 = 4'd3;
    localparam [3:0] ST_WAIT1 = 4'd4;
    localparam [3:0] ST_SCAN2 = 4'd5;
    localparam [3:0] ST_JOB2 = 4'd6;
    localparam [3:0] ST_WAIT2 = 4'd7;
    localparam [3:0] ST_FINAL = 4'd8;
    localparam [3:0] ST_LAB = 4'd9;
    localparam [3:0] ST_LAB_GO = 4'd10;

    // Fused job sequence
    localparam [1:0] FZ_IDLE = 2'd0;
    localparam [1:0] FZ_OFFER = 2'd1;
    localparam [1:0] FZ_WAIT = 2'd2;
    localparam [1:0] FZ_FINISH = 2'd3;

    input wire clk;
    input wire rst_n;
    input wire frm_commit;
    input wire frm_setup_start;
    // Reserved bits of the configuration words are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] reg_gnd_ctrl;
    input wire [31:0] reg_gnd_window;
    input wire [31:0] reg_gnd_gate1;
    input wire [31:0] reg_gnd_gate2;
    input wire [31:0] reg_gnd_band;
    input wire [31:0] reg_gnd_fit;
    input wire [31:0] reg_gnd_stray;
    input wire [31:0] reg_gnd_frame_gate;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [HEM_AXI_ADDR_W-1:0] reg_gnd_rec_addr;
    input wire [GND_GROUND_Z_W-1:0] reg_ground_z;
    input wire [S*HEM_MOUNT_W-1:0] reg_mount_z;
    input wire [S-1:0] reg_gnd_clear;
    input wire reg_gnd_clear_z;
    input wire [S*CORR_W-1:0] cal_corr;
    input wire cal_corr_apply;
    input wire reg_mode_3d;
    input wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    input wire reg_unfold_en;
    input wire [HEM_THR_W-1:0] reg_inlier_thr;
    input wire [S*HEM_VU_W-1:0] reg_vunamb;
    input wire [S*HEM_WRAP_RECIP_W-1:0] frm_wrap_recip;
    input wire hyp_lab_start;
    input wire [HEM_SENSOR_W-1:0] hyp_lab_sensor;
    input wire [HEM_COUNT_W-1:0] hyp_lab_count;
    input wire [HEM_AXI_ADDR_W-1:0] hyp_lab_label_addr;
    input wire hyp_lab_skip;
    input wire hyp_lab_vel_valid;
    input wire [HEM_VEL3_W-1:0] hyp_lab_vel;
    input wire hyp_lab_3d;
    input wire hyp_lab_relabel;
    input wire fus_vote_valid;
    input wire [S-1:0] fus_vote_out;
    output wire gnd_ready;
    output wire gnd_half_take;
    output wire gnd_scan_valid;
    output wire [HEM_ROW_W-1:0] gnd_scan_row;
    input wire sto_gscan_valid;
    input wire [HEM_LANES*ENT_W-1:0] sto_gscan_data;
    output wire gnd_lab_start;
    output wire [HEM_SENSOR_W-1:0] gnd_lab_sensor;
    output wire [HEM_COUNT_W-1:0] gnd_lab_count;
    output wire [HEM_AXI_ADDR_W-1:0] gnd_lab_label_addr;
    output wire gnd_lab_skip;
    output wire gnd_lab_vel_valid;
    output wire [HEM_VEL3_W-1:0] gnd_lab_vel;
    output wire [GND_PLANE_W-1:0] gnd_lab_plane;
    output wire gnd_lab_ground_valid;
    output wire [GND_TOL_W-1:0] gnd_lab_band;
    output wire [31:0] gnd_lab_window;
    input wire lab_ready;
    input wire lab_done;
    output wire gnd_job_valid;
    output wire [GND_JOB_KIND_W-1:0] gnd_job_kind;
    output wire [HEM_SENSOR_W-1:0] gnd_job_sensor;
    output wire [GND_N_W-1:0] gnd_job_count;
    output wire gnd_job_enough;
    output wire [GND_HELD_W-1:0] gnd_job_held;
    output wire [GND_SUMS_W-1:0] gnd_job_sums;
    output wire [S-1:0] gnd_job_planes;
    output wire [S*GND_HELD_W-1:0] gnd_job_held_all;
    input wire cal_gjob_ready;
    input wire cal_gjob_done;
    input wire cal_gjob_valid;
    input wire [GND_PLANE_W-1:0] cal_gjob_plane;
    input wire [GND_HELD_W-1:0] cal_gjob_held;
    input wire [GND_JOB_WORDS_W-1:0] cal_gjob_words;
    input wire [GND_ROAD_JOB_W-1:0] cal_gjob_road;
    input wire [S-1:0] cal_gjob_suspect;
    input wire [S-1:0] cal_gjob_ref;
    input wire [S*GND_ROWS_W-1:0] cal_gjob_rows;
    output wire gnd_active;
    output wire gnd_rec_en;
    output wire gnd_fused_done;
    output wire [S*GND_ROWS_W-1:0] gnd_cal_rows;
    input wire dma_wr_idle;
    output wire gnd_rec_valid;
    output wire [HEM_AXI_ADDR_W-1:0] gnd_rec_addr;
    output wire [GND_REC_BEATS_W-1:0] gnd_rec_beats;
    output wire [GND_REC_W-1:0] gnd_rec_data;
    input wire dma_gnd_rec_ready;
    input wire dma_gnd_bresp;
    input wire dma_gnd_bresp_err;
    output wire [GND_STATUS_W-1:0] gnd_status;
    output wire [GND_CNT_W-1:0] gnd_cnt_inc;
    output wire [S*GND_READOUT_W-1:0] gnd_readout;
    output wire [GND_ROAD_OUT_W-1:0] gnd_road;

    // Frame settings, taken at frm_setup_start
    reg cfg_frame;
    reg cfg_rec_en;
    reg [GND_MISS_W-1:0] cfg_height_shift;
    reg [GND_MISS_W-1:0] cfg_road_shift;
    reg [GND_MISS_W-1:0] cfg_seed_hold;
    reg [31:0] cfg_window;
    reg [GND_CFG_FLOOR_W-1:0] cfg_floor1;
    reg [GND_CFG_FLOOR_W-1:0] cfg_floor2;
    reg [GND_CFG_FLOOR_W-1:0] cfg_floor_band;
    reg [GND_CFG_FLOOR_W-1:0] cfg_floor_stray;
    reg [GND_FIT_HUBER_W-1:0] cfg_huber;
    reg [GND_FIT_MIN_COUNT_W-1:0] cfg_min_count;
    reg [HEM_AXI_ADDR_W-1:0] cfg_rec_addr;
    reg [GND_GROUND_Z_W-1:0] cfg_ground_z;
    reg [S*HEM_MOUNT_W-1:0] cfg_mount_z;
    reg [HEM_SENSOR_W-1:0] cfg_sensor_count;
    reg [ANGLE_W-1:0] cfg_angle [0:ANGLES-1];
    reg cfg_setup_d1;
    reg [ANGLE_PROD_W-1:0] cfg_angle_prod [0:ANGLES-1];
    reg [SLOPE_W-1:0] cfg_slope [0:ANGLES-1];
    reg [GND_KNEE_RECIP_W-1:0] cfg_kg;
    reg cfg_kg_ready;

    // Sensor fields from the hypothesis controller
    reg [3:0] seq_state;
    reg [1:0] seq_prep;
    reg seq_run;
    reg seq_half_take;
    reg seq_relabel;
    reg [HEM_SENSOR_W-1:0] seq_sensor;
    reg [HEM_COUNT_W-1:0] seq_count;
    reg [HEM_AXI_ADDR_W-1:0] seq_addr;
    reg seq_skip;
    reg seq_vel_valid;
    reg [HEM_VEL3_W-1:0] seq_vel;
    reg [PERIOD_W-1:0] seq_period;
    reg [HEM_WRAP_RECIP_W-1:0] seq_recip;
    reg [T4_W-1:0] seq_t4;

    // Pass references
    reg seq_pass_start;
    reg [GND_PLANE_W-1:0] seq_ref;
    reg [SLOPE_W-1:0] seq_gate_slope;
    reg [SLOPE_W-1:0] seq_gate_floor;
    reg signed [HDIFF_W-1:0] prp_hdiff;
    reg signed [HN_W-1:0] prp_hn;
    reg prp_seed_valid;
    reg [GND_PLANE_W-1:0] prp_seed;
    reg prp_slopes_ok;
    reg signed [DH_W-1:0] prp_dh;
    reg seq_nominal;

    // Pass results
    reg [GND_N_W-1:0] res_n1;
    reg [GND_N_W-1:0] res_n2;
    reg [GND_HELD_W-1:0] res_held1;
    reg res_valid;
    reg [GND_HELD_W-1:0] res_held;
    reg [GND_PLANE_W-1:0] res_plane;
    reg [GND_JOB_WORDS_W-1:0] res_words;

    // Frame results, the final plane of each sensor with a ground fit
    reg [S-1:0] frm_run;
    reg [S-1:0] frm_planes;
    reg [S*GND_HELD_W-1:0] frm_held;
    reg [S*GND_PLANE_W-1:0] frm_plane;
    reg [S*GND_EH_W-1:0] frm_eh;
    reg frm_last_done;
    reg [LABS_W-1:0] frm_lab_total;
    reg fz_issued;
    reg [1:0] fz_state;

    // Vote of fusion and the relabel passes still to run
    reg vot_seen;
    reg [S-1:0] vot_out;
    reg [S-1:0] vot_left;

    // Labeler hand-over of a ground frame
    reg [GND_PLANE_W-1:0] lab_plane;
    reg lab_ground_valid;

    // Pass and state outputs
    wire pas_done;
    wire [GND_N_W-1:0] pas_count;
    wire [GND_SUMS_W-1:0] pas_sums;
    wire [S-1:0] sta_seed_valid;
    wire [S*GND_PLANE_W-1:0] sta_seed_plane;
    wire sta_fin_done;
    wire sta_fin_gated;
    wire [GND_ROAD_OUT_W-1:0] sta_road;
    wire [S*32-1:0] sta_height_err;
    wire [S*FLAGS_FUSED_W-1:0] sta_fused_flags;
    wire sta_upd;
    wire sta_fin_start;

    // Sequence helpers
    wire seq_take;
    wire seq_run_now;
    wire seq_last;
    wire seq_job;
    wire fz_job;
    wire fz_due;
    wire sta_commit;
    wire [GND_PLANE_W-1:0] prp_nominal;
    wire prp_height_ok;
    reg [HEM_MOUNT_W-1:0] prp_mount_pick;
    reg [GND_PLANE_W-1:0] prp_seed_pick;
    reg prp_valid_pick;
    reg [HEM_VU_W-1:0] seq_vu_pick;
    reg [HEM_WRAP_RECIP_W-1:0] seq_recip_pick;
    // The rounded height difference keeps the bits above the rounding point
    /* verilator lint_off UNUSEDSIGNAL */
    wire [HDIFF_W:0] prp_hn_round;
    /* verilator lint_on UNUSEDSIGNAL */
    // Each angle product keeps the bits above the rounding point
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ANGLE_PROD_W-1:0] cfg_angle_round [0:ANGLES-1];
    /* verilator lint_on UNUSEDSIGNAL */
    wire kg_done;
    wire [GND_KNEE_RECIP_W-1:0] kg_quotient;
    wire [GND_FIT_HUBER_W-1:0] kg_divisor;

    integer s;
    integer a;
    genvar ga;

    // Take the frame settings
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cfg_frame        <= 1'b0;
            cfg_rec_en       <= 1'b0;
            cfg_sensor_count <= {HEM_SENSOR_W{1'b0}};
            cfg_setup_d1     <= 1'b0;
            cfg_height_shift <= {GND_MISS_W{1'b0}};
            cfg_road_shift   <= {GND_MISS_W{1'b0}};
            cfg_seed_hold    <= {GND_MISS_W{1'b0}};
            cfg_window       <= 32'd0;
            cfg_floor1       <= {GND_CFG_FLOOR_W{1'b0}};
            cfg_floor2       <= {GND_CFG_FLOOR_W{1'b0}};
            cfg_floor_band   <= {GND_CFG_FLOOR_W{1'b0}};
            cfg_floor_stray  <= {GND_CFG_FLOOR_W{1'b0}};
            cfg_huber        <= {GND_FIT_HUBER_W{1'b0}};
            cfg_min_count    <= {GND_FIT_MIN_COUNT_W{1'b0}};
            cfg_rec_addr     <= {HEM_AXI_ADDR_W{1'b0}};
            cfg_ground_z     <= {GND_GROUND_Z_W{1'b0}};
            cfg_mount_z      <= {(S * HEM_MOUNT_W) {1'b0}};
            for (a = 0; a < ANGLES; a = a + 1) begin
                cfg_angle[a] <= {ANGLE_W{1'b0}};
            end
        end else begin
            cfg_setup_d1 <= frm_setup_start;
            if (frm_setup_start) begin
                cfg_frame            <= reg_gnd_ctrl[GND_CTRL_EN] && reg_mode_3d;
                cfg_rec_en           <= reg_gnd_ctrl[GND_CTRL_REC_EN];
                cfg_sensor_count     <= reg_sensor_count;
                cfg_height_shift     <= reg_gnd_ctrl[GND_CTRL_HEIGHT_SHIFT_LSB+:GND_CTRL_FIELD_W];
                cfg_road_shift       <= reg_gnd_ctrl[GND_CTRL_ROAD_SHIFT_LSB+:GND_CTRL_FIELD_W];
                cfg_seed_hold        <= reg_gnd_ctrl[GND_CTRL_SEED_HOLD_LSB+:GND_CTRL_FIELD_W];
                cfg_window           <= reg_gnd_window;
                cfg_floor1           <= reg_gnd_gate1[GND_CFG_FLOOR_LSB+:GND_CFG_FLOOR_W];
                cfg_floor2           <= reg_gnd_gate2[GND_CFG_FLOOR_LSB+:GND_CFG_FLOOR_W];
                cfg_floor_band       <= reg_gnd_band[GND_CFG_FLOOR_LSB+:GND_CFG_FLOOR_W];
                cfg_floor_stray      <= reg_gnd_stray[GND_CFG_FLOOR_LSB+:GND_CFG_FLOOR_W];
                cfg_huber            <= reg_gnd_fit[GND_FIT_HUBER_LSB+:GND_FIT_HUBER_W];
                cfg_min_count        <= reg_gnd_fit[GND_FIT_MIN_COUNT_LSB+:GND_FIT_MIN_COUNT_W];
                cfg_rec_addr         <= reg_gnd_rec_addr;
                cfg_ground_z         <= reg_ground_z;
                cfg_mount_z          <= reg_mount_z;
                cfg_angle[ANG_GATE1] <= reg_gnd_gate1[GND_CFG_ANGLE_LSB+:ANGLE_W];
                cfg_angle[ANG_GATE2] <= reg_gnd_gate2[GND_CFG_ANGLE_LSB+:ANGLE_W];
                cfg_angle[ANG_BAND]  <= reg_gnd_band[GND_CFG_ANGLE_LSB+:ANGLE_W];
                cfg_angle[ANG_STRAY] <= reg_gnd_stray[GND_CFG_ANGLE_LSB+:ANGLE_W];
                cfg_angle[ANG_FRAME] <= reg_gnd_frame_gate[GND_CFG_ANGLE_LSB+:ANGLE_W];
            end
        end
    end

    // Form the slopes of the angle fields, rnd(A * 51472, 12), product and rounding
    // in stages of their own
    generate
        for (ga = 0; ga < ANGLES; ga = ga + 1) begin : g_angle
            assign cfg_angle_round[ga] = cfg_angle_prod[ga]
                + {{(ANGLE_PROD_W - GND_ANGLE_SHIFT) {1'b0}}, 1'b1, {(GND_ANGLE_SHIFT - 1) {1'b0}}};
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (a = 0; a < ANGLES; a = a + 1) begin
                cfg_angle_prod[a] <= {ANGLE_PROD_W{1'b0}};
                cfg_slope[a]      <= {SLOPE_W{1'b0}};
            end
        end else begin
            for (a = 0; a < ANGLES; a = a + 1) begin
                cfg_angle_prod[a] <= {{(SLOPE_W - ANGLE_W) {1'b0}}, cfg_angle[a]} * ANGLE_SLOPE;
                cfg_slope[a]      <= cfg_angle_round[a][GND_ANGLE_SHIFT+:SLOPE_W];
            end
        end
    end

    // Divide for the knee reciprocal, floor(2^24 / max(1, HK))
    assign kg_divisor = (cfg_huber == {GND_FIT_HUBER_W{1'b0}}) ? {{(GND_FIT_HUBER_W - 1) {1'b0}}, 1'b1}
                                                               : cfg_huber;

    hem_refiner_div #(
        .NUM_W  (GND_KNEE_RECIP_W),
        .DEN_W  (GND_FIT_HUBER_W),
        .COUNT_W(5)
    ) u_knee_div (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_start      (cfg_setup_d1),
        .in_numerator  ({1'b1, {(GND_KNEE_RECIP_W - 1) {1'b0}}}),
        .in_denominator(kg_divisor),
        .out_done      (kg_done),
        .out_quotient  (kg_quotient)
    );

    // The passes wait for the reciprocal, which is ready 28 cycles after
    // frm_setup_start, so a hand-over soon after the START is still exact
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cfg_kg       <= {GND_KNEE_RECIP_W{1'b0}};
            cfg_kg_ready <= 1'b0;
        end else if (frm_setup_start) begin
            cfg_kg_ready <= 1'b0;
        end else if (kg_done) begin
            cfg_kg       <= kg_quotient;
            cfg_kg_ready <= 1'b1;
        end
    end

    // Sensor sequence
    assign seq_take    = cfg_frame && hyp_lab_start && (seq_state == ST_IDLE);
    assign seq_run_now = !hyp_lab_skip && hyp_lab_3d && hyp_lab_vel_valid;
    assign seq_last    = (seq_sensor == cfg_sensor_count - 1'b1);
    assign seq_job     = (seq_state == ST_JOB1) || (seq_state == ST_JOB2);
    assign fz_job      = (fz_state == FZ_OFFER);
    assign sta_upd     = (seq_state == ST_FINAL);

    // Nominal plane, rnd(GROUND_Z - MOUNT_Z, 3), and the stray test of the seed
    assign prp_hn_round  = {prp_hdiff[HDIFF_W-1], prp_hdiff} + {{(HDIFF_W - 2) {1'b0}}, 3'd4};
    assign prp_nominal   = {{(2 * FIELD_W) {1'b0}}, {(FIELD_W - HN_W) {prp_hn[HN_W-1]}}, prp_hn};
    assign prp_height_ok = (prp_dh <= $signed({{(DH_W - GND_CFG_FLOOR_W) {1'b0}}, cfg_floor_stray}))
                        && (prp_dh >= -$signed({{(DH_W - GND_CFG_FLOOR_W) {1'b0}}, cfg_floor_stray}));

    // Pick the sensor's mount height and seed
    always @(*) begin : p_pick
        integer sensor;
        prp_mount_pick = {HEM_MOUNT_W{1'b0}};
        prp_seed_pick  = {GND_PLANE_W{1'b0}};
        prp_valid_pick = 1'b0;
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin
            if (seq_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                prp_mount_pick = cfg_mount_z[sensor*HEM_MOUNT_W+:HEM_MOUNT_W];
                prp_seed_pick  = sta_seed_plane[sensor*GND_PLANE_W+:GND_PLANE_W];
                prp_valid_pick = sta_seed_valid[sensor];
            end
        end
    end

    always @(posedge clk) begin
        prp_hdiff <= $signed({cfg_ground_z[GND_GROUND_Z_W-1], cfg_ground_z})
                   - $signed({prp_mount_pick[HEM_MOUNT_W-1], prp_mount_pick});
        prp_seed_valid <= prp_valid_pick;
        prp_seed <= prp_seed_pick;
        prp_hn <= $signed(prp_hn_round[HDIFF_W:3]);
        prp_slopes_ok <= hem_within(prp_seed[GND_PLANE_A_LSB+:FIELD_W], cfg_slope[ANG_STRAY])
                      && hem_within(prp_seed[GND_PLANE_B_LSB+:FIELD_W], cfg_slope[ANG_STRAY]);
        prp_dh <= $signed({prp_seed[GND_PLANE_H_LSB+FIELD_W-1], prp_seed[GND_PLANE_H_LSB+:FIELD_W]})
                - $signed({{(DH_W - HN_W) {prp_hn[HN_W-1]}}, prp_hn});
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_state        <= ST_IDLE;
            seq_prep         <= 2'd0;
            seq_run          <= 1'b0;
            seq_half_take    <= 1'b0;
            seq_relabel      <= 1'b0;
            seq_sensor       <= {HEM_SENSOR_W{1'b0}};
            seq_pass_start   <= 1'b0;
            seq_nominal      <= 1'b0;
            res_valid        <= 1'b0;
            res_held         <= {GND_HELD_W{1'b0}};
            res_held1        <= {GND_HELD_W{1'b0}};
            res_n1           <= {GND_N_W{1'b0}};
            res_n2           <= {GND_N_W{1'b0}};
            frm_run          <= {S{1'b0}};
            frm_planes       <= {S{1'b0}};
            frm_held         <= {(S * GND_HELD_W) {1'b0}};
            frm_eh           <= {(S * GND_EH_W) {1'b0}};
            frm_last_done    <= 1'b0;
            vot_seen         <= 1'b0;
            vot_out          <= {S{1'b0}};
            vot_left         <= {S{1'b0}};
            lab_ground_valid <= 1'b0;
            lab_plane        <= {GND_PLANE_W{1'b0}};
        end else begin
            seq_half_take  <= seq_take && seq_run_now;
            seq_pass_start <= 1'b0;
            if (frm_setup_start) begin
                frm_run       <= {S{1'b0}};
                frm_planes    <= {S{1'b0}};
                frm_held      <= {(S * GND_HELD_W) {1'b0}};
                frm_eh        <= {(S * GND_EH_W) {1'b0}};
                frm_last_done <= 1'b0;
                vot_seen      <= 1'b0;
                vot_out       <= {S{1'b0}};
                vot_left      <= {S{1'b0}};
            end
            if (fus_vote_valid) begin
                vot_seen <= 1'b1;
                vot_out  <= fus_vote_out;
                vot_left <= fus_vote_out;
            end
            case (seq_state)
                ST_IDLE: begin
                    if (seq_take) begin
                        seq_sensor  <= hyp_lab_sensor;
                        seq_relabel <= hyp_lab_relabel;
                        seq_run     <= seq_run_now;
                        seq_nominal <= 1'b0;
                        res_valid   <= 1'b0;
                        res_held    <= {GND_HELD_W{1'b0}};
                        res_held1   <= {GND_HELD_W{1'b0}};
                        res_n1      <= {GND_N_W{1'b0}};
                        res_n2      <= {GND_N_W{1'b0}};
                        seq_prep    <= 2'd0;
                        if (seq_run_now) begin
                            seq_state <= ST_PREP;
                        end else begin
                            seq_state <= ST_LAB;
                        end
                    end
                end
                ST_PREP: begin
                    if (seq_prep != 2'd3) begin
                        seq_prep <= seq_prep + 1'b1;
                    end else if (cfg_kg_ready) begin
                        seq_pass_start <= 1'b1;
                        seq_nominal    <= !(prp_seed_valid && prp_slopes_ok && prp_height_ok);
                        seq_state      <= ST_SCAN1;
                    end
                end
                ST_SCAN1: begin
                    if (pas_done) begin
                        seq_state <= ST_JOB1;
                    end
                end
                ST_JOB1: begin
                    if (cal_gjob_ready) begin
                        seq_state <= ST_WAIT1;
                    end
                end
                ST_WAIT1: begin
                    if (cal_gjob_done) begin
                        res_n1    <= pas_count;
                        res_held1 <= cal_gjob_held;
                        if (cal_gjob_valid) begin
                            seq_pass_start <= 1'b1;
                            seq_state      <= ST_SCAN2;
                        end else begin
                            seq_state <= ST_FINAL;
                        end
                    end
                end
                ST_SCAN2: begin
                    if (pas_done) begin
                        seq_state <= ST_JOB2;
                    end
                end
                ST_JOB2: begin
                    if (cal_gjob_ready) begin
                        seq_state <= ST_WAIT2;
                    end
                end
                ST_WAIT2: begin
                    if (cal_gjob_done) begin
                        res_n2    <= pas_count;
                        res_valid <= cal_gjob_valid;
                        res_held  <= cal_gjob_valid ? cal_gjob_held : {GND_HELD_W{1'b0}};
                        seq_state <= ST_FINAL;
                    end
                end
                ST_FINAL: begin
                    for (s = 0; s < S; s = s + 1) begin
                        if (seq_sensor == s[HEM_SENSOR_W-1:0]) begin
                            frm_run[s] <= 1'b1;
                            frm_planes[s] <= res_valid;
                            frm_held[s*GND_HELD_W+:GND_HELD_W] <= res_held;
                            frm_eh[s*GND_EH_W+:GND_EH_W] <= res_valid ? res_words[GND_JOB_EH_LSB+:GND_EH_W]
                                                                      : {GND_EH_W{1'b0}};
                        end
                    end
                    seq_state <= ST_LAB;
                end
                ST_LAB: begin
                    // Mark the sensor or relabel pass handled for the fused job
                    if (seq_relabel) begin
                        vot_left <= vot_left & ~hem_onehot(seq_sensor);
                    end else if (seq_last) begin
                        frm_last_done <= 1'b1;
                    end
                    if (lab_ready) begin
                        lab_plane        <= (seq_run && res_valid) ? res_plane : {GND_PLANE_W{1'b0}};
                        lab_ground_valid <= seq_run && res_valid;
                        seq_state        <= ST_LAB_GO;
                    end
                end
                ST_LAB_GO: begin
                    seq_state <= ST_IDLE;
                end
                default: begin
                    seq_state <= ST_IDLE;
                end
            endcase
        end
    end

    // Pick the wrap constants of the sensor
    always @(*) begin : p_wrap
        integer sensor;
        seq_vu_pick    = {HEM_VU_W{1'b0}};
        seq_recip_pick = {HEM_WRAP_RECIP_W{1'b0}};
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin
            if (hyp_lab_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                seq_vu_pick    = reg_vunamb[sensor*HEM_VU_W+:HEM_VU_W];
                seq_recip_pick = frm_wrap_recip[sensor*HEM_WRAP_RECIP_W+:HEM_WRAP_RECIP_W];
            end
        end
    end

    // Fields held for the sensor
    always @(posedge clk) begin
        if (seq_take) begin
            seq_count     <= hyp_lab_count;
            seq_addr      <= hyp_lab_label_addr;
            seq_skip      <= hyp_lab_skip;
            seq_vel_valid <= hyp_lab_vel_valid;
            seq_vel       <= hyp_lab_vel;
            seq_t4        <= {reg_inlier_thr, 2'b00};
            seq_period    <= {2'b00, seq_vu_pick, 3'b000};
            seq_recip     <= seq_recip_pick;
        end
        if ((seq_state == ST_PREP) && (seq_prep == 2'd3) && cfg_kg_ready) begin
            seq_ref        <= (prp_seed_valid && prp_slopes_ok && prp_height_ok) ? prp_seed : prp_nominal;
            seq_gate_slope <= cfg_slope[ANG_GATE1];
            seq_gate_floor <= cfg_floor1;
        end
        if ((seq_state == ST_WAIT1) && cal_gjob_done) begin
            seq_ref        <= cal_gjob_plane;
            seq_gate_slope <= cfg_slope[ANG_GATE2];
            seq_gate_floor <= cfg_floor2;
        end
        if ((seq_state == ST_WAIT2) && cal_gjob_done) begin
            res_plane <= cal_gjob_plane;
            res_words <= cal_gjob_words;
        end
        if (sta_upd) begin
            for (s = 0; s < S; s = s + 1) begin
                if (seq_sensor == s[HEM_SENSOR_W-1:0]) begin
                    frm_plane[s*GND_PLANE_W+:GND_PLANE_W] <= res_plane;
                end
            end
        end
    end

    // Count the label passes that the record waits for, one per sensor and relabel pass
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frm_lab_total <= {LABS_W{1'b0}};
        end else begin
            frm_lab_total <= {{(LABS_W - HEM_SENSOR_W) {1'b0}}, cfg_sensor_count} + hem_count(vot_out);
        end
    end

    // Scan the GROUND half, once per pass
    hem_ground_pass u_pass (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_start       (seq_pass_start),
        .in_count       (seq_count),
        .cfg_vel        (seq_vel),
        .cfg_unfold     (reg_unfold_en),
        .cfg_period     (seq_period),
        .cfg_recip      (seq_recip),
        .cfg_t4         (seq_t4),
        .cfg_ref_plane  (seq_ref),
        .cfg_gate_slope (seq_gate_slope),
        .cfg_gate_floor (seq_gate_floor),
        .cfg_range_lo   (cfg_window[GND_WINDOW_MIN_LSB+:GND_WINDOW_FIELD_W]),
        .cfg_range_hi   (cfg_window[GND_WINDOW_MAX_LSB+:GND_WINDOW_FIELD_W]),
        .cfg_kg         (cfg_kg),
        .gnd_scan_valid (gnd_scan_valid),
        .gnd_scan_row   (gnd_scan_row),
        .sto_gscan_valid(sto_gscan_valid),
        .sto_gscan_data (sto_gscan_data),
        .out_done       (pas_done),
        .out_count      (pas_count),
        .out_sums       (pas_sums)
    );

    // Offer the fused job once the last sensor, the vote and every relabel pass are handled,
    // and finish it
    assign fz_due        = cfg_frame && frm_last_done && vot_seen && (vot_left == {S{1'b0}}) && !fz_issued;
    assign sta_commit    = (fz_state == FZ_IDLE) && fz_due;
    assign sta_fin_start = (fz_state == FZ_WAIT) && cal_gjob_done;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fz_state  <= FZ_IDLE;
            fz_issued <= 1'b0;
        end else begin
            if (frm_setup_start) begin
                fz_issued <= 1'b0;
            end else if (sta_commit) begin
                fz_issued <= 1'b1;
            end
            case (fz_state)
                FZ_IDLE: begin
                    if (fz_due) begin
                        fz_state <= FZ_OFFER;
                    end
                end
                FZ_OFFER: begin
                    if (cal_gjob_ready) begin
                        fz_state <= FZ_WAIT;
                    end
                end
                FZ_WAIT: begin
                    if (cal_gjob_done) begin
                        fz_state <= FZ_FINISH;
                    end
                end
                default: begin
                    if (sta_fin_done) begin
                        fz_state <= FZ_IDLE;
                    end
                end
            endcase
        end
    end

    hem_ground_state u_state (
        .clk             (clk),
        .rst_n           (rst_n),
        .frm_commit      (frm_commit),
        .frm_setup_start (frm_setup_start),
        .reg_gnd_clear   (reg_gnd_clear),
        .reg_gnd_clear_z (reg_gnd_clear_z),
        .cal_corr        (cal_corr),
        .cal_corr_apply  (cal_corr_apply),
        .cfg_seed_hold   (cfg_seed_hold),
        .cfg_height_shift(cfg_height_shift),
        .cfg_road_shift  (cfg_road_shift),
        .cfg_frame_gate  ({cfg_slope[ANG_FRAME], {GND_GATE_SHIFT{1'b0}}}),
        .upd_commit      (sta_commit),
        .upd_run         (frm_run),
        .upd_held        (frm_held),
        .upd_plane       (frm_plane),
        .fin_start       (sta_fin_start),
        .fin_road        (cal_gjob_road),
        .fin_planes      (frm_planes),
        .fin_eh          (frm_eh),
        .fin_suspect     (cal_gjob_suspect),
        .fin_ref         (cal_gjob_ref),
        .fin_rows        (cal_gjob_rows),
        .seed_valid      (sta_seed_valid),
        .seed_plane      (sta_seed_plane),
        .fin_done        (sta_fin_done),
        .fin_gated       (sta_fin_gated),
        .road_words      (sta_road),
        .height_err      (sta_height_err),
        .fused_flags     (sta_fused_flags),
        .cal_rows        (gnd_cal_rows)
    );

    // Read-outs, status and record
    hem_ground_out u_out (
        .clk              (clk),
        .rst_n            (rst_n),
        .frm_commit       (frm_commit),
        .frm_setup_start  (frm_setup_start),
        .cfg_sensor_count (cfg_sensor_count),
        .cfg_rec_en       (cfg_rec_en),
        .cfg_rec_addr     (cfg_rec_addr),
        .cfg_lab_total    (frm_lab_total),
        .pln_write        (sta_upd),
        .pln_sensor       (seq_sensor),
        .pln_valid        (res_valid),
        .pln_held         (res_held),
        .pln_nominal      (seq_nominal),
        .pln_n1           (res_n1),
        .pln_n2           (res_n2),
        .pln_words        (res_words),
        .busy_set         (seq_pass_start),
        .fused_done       (sta_fin_done),
        .fused_gated      (sta_fin_gated),
        .road_words       (sta_road),
        .height_err       (sta_height_err),
        .fused_flags      (sta_fused_flags),
        .lab_done         (lab_done),
        .dma_wr_idle      (dma_wr_idle),
        .gnd_rec_valid    (gnd_rec_valid),
        .gnd_rec_addr     (gnd_rec_addr),
        .gnd_rec_beats    (gnd_rec_beats),
        .gnd_rec_data     (gnd_rec_data),
        .dma_gnd_rec_ready(dma_gnd_rec_ready),
        .dma_gnd_bresp    (dma_gnd_bresp),
        .dma_gnd_bresp_err(dma_gnd_bresp_err),
        .gnd_status       (gnd_status),
        .gnd_cnt_inc      (gnd_cnt_inc),
        .gnd_readout      (gnd_readout),
        .gnd_road         (gnd_road)
    );

    // One bit per sensor
    function [S-1:0] hem_onehot;
        input [HEM_SENSOR_W-1:0] sensor;
        integer bit_index;
        begin
            hem_onehot = {S{1'b0}};
            for (bit_index = 0; bit_index < S; bit_index = bit_index + 1) begin
                hem_onehot[bit_index] = (sensor == bit_index[HEM_SENSOR_W-1:0]);
            end
        end
    endfunction

    // Number of sensors in a mask
    function [LABS_W-1:0] hem_count;
        input [S-1:0] mask;
        integer bit_index;
        begin
            hem_count = {LABS_W{1'b0}};
            for (bit_index = 0; bit_index < S; bit_index = bit_index + 1) begin
                hem_count = hem_count + {{(LABS_W - 1) {1'b0}}, mask[bit_index]};
            end
        end
    endfunction

    // Within a symmetric limit: -limit <= value <= limit
    function hem_within;
        input [FIELD_W-1:0] value;
        input [SLOPE_W-1:0] limit;
        begin
            hem_within = ($signed(value) <= $signed({{(FIELD_W - SLOPE_W) {1'b0}}, limit}))
                      && ($signed(value) >= -$signed({{(FIELD_W - SLOPE_W) {1'b0}}, limit}));
        end
    endfunction

    // Labeler hand-over, passed through outside a ground frame
    assign gnd_ready            = cfg_frame ? (seq_state == ST_IDLE) : lab_ready;
    assign gnd_half_take        = seq_half_take;
    assign gnd_lab_start        = cfg_frame ? (seq_state == ST_LAB_GO) : hyp_lab_start;
    assign gnd_lab_sensor       = cfg_frame ? seq_sensor : hyp_lab_sensor;
    assign gnd_lab_count        = cfg_frame ? seq_count : hyp_lab_count;
    assign gnd_lab_label_addr   = cfg_frame ? seq_addr : hyp_lab_label_addr;
    assign gnd_lab_skip         = cfg_frame ? seq_skip : hyp_lab_skip;
    assign gnd_lab_vel_valid    = cfg_frame ? seq_vel_valid : hyp_lab_vel_valid;
    assign gnd_lab_vel          = cfg_frame ? seq_vel : hyp_lab_vel;
    assign gnd_lab_plane        = lab_plane;
    assign gnd_lab_ground_valid = cfg_frame && lab_ground_valid;
    assign gnd_lab_band         = {cfg_floor_band, cfg_slope[ANG_BAND]};
    assign gnd_lab_window       = cfg_window;

    // Offer the jobs to the engine
    assign gnd_job_valid    = seq_job || fz_job;
    assign gnd_job_kind     = fz_job ? GND_JOB_FUSED : (seq_state == ST_JOB2) ? GND_JOB_PASS2 : GND_JOB_PASS1;
    assign gnd_job_sensor   = fz_job ? {HEM_SENSOR_W{1'b0}} : seq_sensor;
    assign gnd_job_count    = fz_job ? {GND_N_W{1'b0}} : pas_count;
    assign gnd_job_enough   = !fz_job && (pas_count >= cfg_min_count);
    assign gnd_job_held     = (seq_state == ST_JOB2) ? res_held1 : {GND_HELD_W{1'b0}};
    assign gnd_job_sums     = fz_job ? {GND_SUMS_W{1'b0}} : pas_sums;
    assign gnd_job_planes   = fz_job ? frm_planes : {S{1'b0}};
    assign gnd_job_held_all = fz_job ? frm_held : {(S * GND_HELD_W) {1'b0}};

    // Calibration and frame controller
    assign gnd_active     = cfg_frame;
    assign gnd_rec_en     = cfg_frame && cfg_rec_en;
    assign gnd_fused_done = sta_fin_done;

endmodule
