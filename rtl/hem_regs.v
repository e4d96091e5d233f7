// Register file

module hem_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    frm_commit,
    frm_busy,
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
    frm_rf_cov,
    fus_yaw_err,
    dma_err_desc_inc,
    dma_err_rresp_inc,
    dma_err_bresp_inc,
    ing_drop_invalid,
    ing_drop_range,
    ing_drop_snr,
    ing_drop_elev,
    kf_cnt_inc,
    kf_status,
    kf_snap,
    kf_snap_live,
    kf_done,
    kf_err,
    cal_status,
    cal_steps_inc,
    cal_wr_err,
    cal_done,
    cal_readout,
    frm_cal_hold,
    gnd_status,
    gnd_cnt_inc,
    gnd_readout,
    gnd_road,
    reg_mode_3d,
    reg_unfold_en,
    reg_early_stop_en,
    reg_prior_valid,
    reg_sensor_count,
    reg_alias_k,
    reg_budget,
    reg_seed,
    reg_desc_addr,
    reg_ego_addr,
    reg_range_min,
    reg_range_max,
    reg_snr_min,
    reg_elev_max,
    reg_inlier_thr,
    reg_move_thr,
    reg_spread_cos,
    reg_cond_thr,
    reg_az_span_min,
    reg_el_span_min,
    reg_prior_speed,
    reg_prior_yaw,
    reg_envelope,
    reg_alias_step,
    reg_prior_reject,
    reg_low_cons,
    reg_min_inliers,
    reg_mount_x,
    reg_mount_y,
    reg_mount_z,
    reg_mount_yaw,
    reg_mount_pitch,
    reg_mount_roll,
    reg_vunamb,
    reg_noise_var,
    reg_huber,
    reg_alpha_shift,
    reg_min_speed,
    reg_monitor_thr,
    reg_start,
    reg_start_busy,
    reg_cfg_legal,
    reg_kf_en,
    reg_kf_out_en,
    reg_kf_reject_max,
    reg_kf_frame_time,
    reg_kf_rec_addr,
    reg_kf_tick,
    reg_kf_gap,
    reg_kf_timeout,
    reg_kf_gate,
    reg_kf_q_acc,
    reg_kf_q_att,
    reg_kf_q_abias,
    reg_kf_q_gbias,
    reg_kf_r_gyro,
    reg_kf_r_vz,
    reg_kf_p0_vel,
    reg_kf_p0_att,
    reg_kf_p0_abias,
    reg_kf_p0_gbias,
    reg_kf_att_init,
    reg_kf_snap_req,
    reg_cal_ctrl,
    reg_cal_clear,
    reg_cal_rec_addr,
    reg_cal_sigma,
    reg_cal_gate,
    reg_cal_eps,
    reg_cal_var_thr,
    reg_cal_step,
    reg_cal_alat,
    reg_gnd_ctrl,
    reg_gnd_window,
    reg_gnd_gate1,
    reg_gnd_gate2,
    reg_gnd_band,
    reg_gnd_fit,
    reg_gnd_noise,
    reg_gnd_stray,
    reg_gnd_suspect,
    reg_gnd_frame_gate,
    reg_gnd_rec_addr,
    reg_ground_z,
    reg_gnd_cal_gate,
    reg_gnd_sigma,
    reg_gnd_clear,
    reg_gnd_clear_z,
    irq
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_regmap.vh"
    `include "hem_kf.vh"
    `include "hem_cal.vh"
    `include "hem_ground.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer STRB_W = HEM_APB_DATA_W / 8;
    localparam integer PROT_W = 3;
    localparam integer DROP_W = 16;
    localparam integer ADDR_W = HEM_AXI_ADDR_W;
    localparam integer GATE_W = 16;
    localparam integer SEED_W = 32;
    localparam integer ALIAS_K_W = 2;
    localparam integer ALIAS_STEP_W = 16;
    localparam integer COND_W = 16;
    localparam integer RATIO_W = 8;
    localparam integer SENSOR_REGS = 7;
    localparam integer CFG_WORDS = 25;
    localparam integer SCFG_WORDS = S * SENSOR_REGS;
    localparam integer COUNTERS = 5;
    localparam integer DROPS = 4;
    localparam integer STRIDE_SHIFT = 5;
    localparam [5:0] SCFG_STRIDE = 6'd7;
    localparam integer KF_SNAP_W = REG_KF_SNAP_WORDS * HEM_APB_DATA_W;
    localparam integer CAL_STATUS_W = 3;

    input wire clk;
    input wire rst_n;

    // APB4 slave
    input wire psel;
    input wire penable;
    input wire pwrite;
    // Address bits 1:0 and the protection are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [HEM_APB_ADDR_W-1:0] paddr;
    input wire [PROT_W-1:0] pprot;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [HEM_APB_DATA_W-1:0] pwdata;
    input wire [STRB_W-1:0] pstrb;
    output wire [HEM_APB_DATA_W-1:0] prdata;
    output wire pready;
    output wire pslverr;

    // Frame controller
    input wire frm_commit;
    input wire frm_busy;
    input wire frm_done;
    input wire frm_err_busy;
    input wire frm_err_config;
    input wire frm_axi_err;
    input wire [HEM_APB_DATA_W-1:0] frm_frame_count;
    input wire [HEM_APB_DATA_W-1:0] frm_frame_cycles;
    input wire [S*HEM_VEL3_W-1:0] frm_res_vel;
    input wire [S*HEM_APB_DATA_W-1:0] frm_res_fit;
    input wire [S*HEM_APB_DATA_W-1:0] frm_res_sets;
    input wire [S*HEM_APB_DATA_W-1:0] frm_res_span;
    input wire [S*HEM_VEL3_W-1:0] frm_rf_vel;
    input wire [S*HEM_VAR_W-1:0] frm_rf_var;
    input wire [S*HEM_APB_DATA_W-1:0] frm_rf_stat;
    input wire [S*HEM_REF_TRI*HEM_COV_WORD_W-1:0] frm_rf_cov;

    // Fusion
    input wire [S*HEM_YAW_ERR_W-1:0] fus_yaw_err;

    // Error and drop counts
    input wire dma_err_desc_inc;
    input wire dma_err_rresp_inc;
    input wire dma_err_bresp_inc;
    input wire [DROP_W-1:0] ing_drop_invalid;
    input wire [DROP_W-1:0] ing_drop_range;
    input wire [DROP_W-1:0] ing_drop_snr;
    input wire [DROP_W-1:0] ing_drop_elev;

    // Twist filter
    input wire [HEM_KF_COUNTERS-1:0] kf_cnt_inc;
    input wire [HEM_APB_DATA_W-1:0] kf_status;
    input wire [KF_SNAP_W-1:0] kf_snap;
    input wire [KF_SNAP_W-1:0] kf_snap_live;
    input wire kf_done;
    input wire kf_err;

    // Calibration
    input wire [CAL_STATUS_W-1:0] cal_status;
    input wire cal_steps_inc;
    input wire cal_wr_err;
    input wire cal_done;
    input wire [S*CAL_READOUT_GND_W-1:0] cal_readout;
    input wire frm_cal_hold;

    // Ground plane
    input wire [GND_STATUS_W-1:0] gnd_status;
    input wire [GND_CNT_W-1:0] gnd_cnt_inc;
    input wire [S*GND_READOUT_W-1:0] gnd_readout;
    input wire [GND_ROAD_OUT_W-1:0] gnd_road;

    // Active configuration
    output wire reg_mode_3d;
    output wire reg_unfold_en;
    output wire reg_early_stop_en;
    output wire reg_prior_valid;
    output wire [HEM_SENSOR_W-1:0] reg_sensor_count;
    output wire [ALIAS_K_W-1:0] reg_alias_k;
    output wire [HEM_BUDGET_W-1:0] reg_budget;
    output wire [SEED_W-1:0] reg_seed;
    output wire [ADDR_W-1:0] reg_desc_addr;
    output wire [ADDR_W-1:0] reg_ego_addr;
    output wire [GATE_W-1:0] reg_range_min;
    output wire [GATE_W-1:0] reg_range_max;
    output wire [GATE_W-1:0] reg_snr_min;
    output wire [GATE_W-1:0] reg_elev_max;
    output wire [HEM_THR_W-1:0] reg_inlier_thr;
    output wire [HEM_THR_W-1:0] reg_move_thr;
    output wire [HEM_COS_W-1:0] reg_spread_cos;
    output wire [COND_W-1:0] reg_cond_thr;
    output wire [HEM_SPAN_W-1:0] reg_az_span_min;
    output wire [HEM_SPAN_W-1:0] reg_el_span_min;
    output wire [HEM_VEL_W-1:0] reg_prior_speed;
    output wire [HEM_VEL_W-1:0] reg_prior_yaw;
    output wire [HEM_VEL_W-1:0] reg_envelope;
    output wire [ALIAS_STEP_W-1:0] reg_alias_step;
    output wire [RATIO_W-1:0] reg_prior_reject;
    output wire [RATIO_W-1:0] reg_low_cons;
    output wire [HEM_COUNT_W-1:0] reg_min_inliers;
    output wire [S*HEM_MOUNT_W-1:0] reg_mount_x;
    output wire [S*HEM_MOUNT_W-1:0] reg_mount_y;
    output wire [S*HEM_MOUNT_W-1:0] reg_mount_z;
    output wire [S*HEM_MOUNT_W-1:0] reg_mount_yaw;
    output wire [S*HEM_MOUNT_W-1:0] reg_mount_pitch;
    output wire [S*HEM_MOUNT_W-1:0] reg_mount_roll;
    output wire [S*HEM_VU_W-1:0] reg_vunamb;
    output wire [HEM_NOISE_VAR_W-1:0] reg_noise_var;
    output wire [HEM_HUBER_W-1:0] reg_huber;
    output wire [HEM_ALPHA_W-1:0] reg_alpha_shift;
    output wire [HEM_MIN_SPEED_W-1:0] reg_min_speed;
    output wire [HEM_MONITOR_THR_W-1:0] reg_monitor_thr;
    output reg reg_start;
    output wire reg_start_busy;
    output reg reg_cfg_legal;
    output wire irq;

    // Active twist filter configuration
    output wire reg_kf_en;
    output wire reg_kf_out_en;
    output wire [KF_CTRL_REJECT_W-1:0] reg_kf_reject_max;
    output wire [HEM_KF_TIME_W-1:0] reg_kf_frame_time;
    output wire [ADDR_W-1:0] reg_kf_rec_addr;
    output wire [HEM_APB_DATA_W-1:0] reg_kf_tick;
    output wire [HEM_APB_DATA_W-1:0] reg_kf_gap;
    output wire [HEM_APB_DATA_W-1:0] reg_kf_timeout;
    output wire [KF_S16_W-1:0] reg_kf_gate;
    output wire [KF_S16_W-1:0] reg_kf_q_acc;
    output wire [KF_S16_W-1:0] reg_kf_q_att;
    output wire [KF_S16_W-1:0] reg_kf_q_abias;
    output wire [KF_S16_W-1:0] reg_kf_q_gbias;
    output wire [KF_S16_W-1:0] reg_kf_r_gyro;
    output wire [KF_S16_W-1:0] reg_kf_r_vz;
    output wire [KF_S16_W-1:0] reg_kf_p0_vel;
    output wire [KF_S16_W-1:0] reg_kf_p0_att;
    output wire [KF_S16_W-1:0] reg_kf_p0_abias;
    output wire [KF_S16_W-1:0] reg_kf_p0_gbias;
    output wire [HEM_APB_DATA_W-1:0] reg_kf_att_init;
    output wire reg_kf_snap_req;

    // Active calibration configuration
    output wire [HEM_APB_DATA_W-1:0] reg_cal_ctrl;
    output wire [S-1:0] reg_cal_clear;
    output wire [ADDR_W-1:0] reg_cal_rec_addr;
    output wire [KF_S16_W-1:0] reg_cal_sigma;
    output wire [GATE_W-1:0] reg_cal_gate;
    output wire [KF_S16_W-1:0] reg_cal_eps;
    output wire [KF_S16_W-1:0] reg_cal_var_thr;
    output wire [HEM_APB_DATA_W-1:0] reg_cal_step;
    output wire [GATE_W-1:0] reg_cal_alat;

    // Active ground configuration
    output wire [HEM_APB_DATA_W-1:0] reg_gnd_ctrl;
    output wire [HEM_APB_DATA_W-1:0] reg_gnd_window;
    output wire [HEM_APB_DATA_W-1:0] reg_gnd_gate1;
    output wire [HEM_APB_DATA_W-1:0] reg_gnd_gate2;
    output wire [HEM_APB_DATA_W-1:0] reg_gnd_band;
    output wire [HEM_APB_DATA_W-1:0] reg_gnd_fit;
    output wire [HEM_APB_DATA_W-1:0] reg_gnd_noise;
    output wire [HEM_APB_DATA_W-1:0] reg_gnd_stray;
    output wire [HEM_APB_DATA_W-1:0] reg_gnd_suspect;
    output wire [HEM_APB_DATA_W-1:0] reg_gnd_frame_gate;
    output wire [ADDR_W-1:0] reg_gnd_rec_addr;
    output wire [GND_GROUND_Z_W-1:0] reg_ground_z;
    output wire [GND_CAL_GATE_W-1:0] reg_gnd_cal_gate;
    output wire [GND_SIGMA_W-1:0] reg_gnd_sigma;
    output wire [S-1:0] reg_gnd_clear;
    output wire reg_gnd_clear_z;

    reg                       reg_apb_ready;
    reg                       reg_apb_err;
    reg  [HEM_APB_DATA_W-1:0] reg_apb_rdata;
    wire                      reg_apb_setup;
    wire                      reg_apb_write;
    wire [               9:0] reg_word;
    wire                      reg_hit_ctl;
    wire                      reg_hit_cfg;
    wire                      reg_hit_scfg;
    wire                      reg_hit_cnt;
    wire                      reg_hit_drop;
    wire                      reg_hit_res;
    wire                      reg_hit;
    wire                      reg_read_only;
    wire [               4:0] reg_cfg_index;
    wire [  HEM_SENSOR_W-1:0] reg_sensor_sel;
    wire [               2:0] reg_field_sel;
    wire [               5:0] reg_scfg_index;
    wire [               2:0] reg_cnt_index;
    wire [               1:0] reg_drop_index;
    wire [  CFG_WORDS*32-1:0] reg_cfg_flat;
    wire [ SCFG_WORDS*16-1:0] reg_scfg_flat;
    wire [   COUNTERS*32-1:0] reg_cnt_flat;
    wire [      DROPS*16-1:0] reg_drop_flat;
    reg  [HEM_APB_DATA_W-1:0] reg_read_mux;
    wire                      reg_hit_rf;
    wire [HEM_APB_DATA_W-1:0] reg_readout_word;
    wire [         32*32-1:0] reg_cfg_pad;
    wire [         64*16-1:0] reg_scfg_pad;
    wire [          8*32-1:0] reg_cnt_pad;
    wire                      reg_cfg_err;
    wire                      reg_busy_err;
    wire                      reg_axi_err;
    wire [         IRQ_W-1:0] reg_irq_status;
    wire                      reg_start_accept;
    wire                      reg_start_refuse;
    reg  [HEM_APB_DATA_W-1:0] reg_status_word;
    reg                       reg_busy_last;
    wire [         IRQ_W-1:0] reg_irq_enable;
    wire [              15:0] reg_alias_shd;
    wire [  HEM_SENSOR_W-1:0] reg_count_shd;
    wire [             S-1:0] reg_vu_low;
    wire [             S-1:0] reg_step_bad;
    wire                      reg_legal_next;
    wire                      reg_hit_kf;
    wire                      reg_kf_read_only;
    wire [HEM_APB_DATA_W-1:0] reg_kf_rdata;
    wire                      reg_kf_legal;
    wire                      reg_hit_cal;
    wire                      reg_cal_read_only;
    wire [HEM_APB_DATA_W-1:0] reg_cal_rdata;
    wire                      reg_cal_legal;
    wire [             S-1:0] reg_mount_change;
    wire [             S-1:0] reg_mount_moved;
    wire [             S-1:0] reg_cal_clear_shd;
    wire [S*CAL_READOUT_W-1:0] reg_cal_words;
    wire [ S*HEM_APB_DATA_W-1:0] reg_gcal_words;
    wire                      reg_hit_gnd;
    wire                      reg_gnd_read_only;
    wire [HEM_APB_DATA_W-1:0] reg_gnd_rdata;
    wire                      reg_gnd_legal;

    // Decode the word address
    assign reg_word = paddr[HEM_APB_ADDR_W-1:2];
    assign reg_cfg_index = paddr[6:2] - REG_MODE[6:2];
    assign reg_sensor_sel = paddr[STRIDE_SHIFT+HEM_SENSOR_W-1:STRIDE_SHIFT];
    assign reg_field_sel = paddr[4:2];
    assign reg_scfg_index = {3'd0, reg_sensor_sel} * SCFG_STRIDE + {3'd0, reg_field_sel};
    assign reg_cnt_index = paddr[4:2];
    assign reg_drop_index = paddr[3:2];

    assign reg_hit_ctl = (paddr[11:5] == 7'd0) && (reg_field_sel <= REG_FRAME_CYCLES[4:2]);
    assign reg_hit_cfg = (reg_word >= REG_MODE[11:2]) && (reg_word <= REG_MONITOR_THR[11:2]);
    assign reg_hit_scfg = (paddr[11:8] == REG_SENSOR_BASE[11:8]) && (reg_sensor_sel < S[2:0])
        && (reg_field_sel < SENSOR_REGS[2:0]);
    assign reg_hit_cnt = (paddr[11:5] == REG_ERR_BUSY[11:5]) && (reg_cnt_index < COUNTERS[2:0]);
    assign reg_hit_drop = (paddr[11:4] == REG_DROP_INVALID[11:4]);
    assign reg_hit = reg_hit_ctl || reg_hit_cfg || reg_hit_scfg || reg_hit_cnt || reg_hit_drop
        || reg_hit_res || reg_hit_rf || reg_hit_kf || reg_hit_cal || reg_hit_gnd;

    // Mark read-only registers
    assign reg_read_only = reg_hit_drop || reg_hit_res || (reg_hit_ctl
        && (reg_word == REG_ID[11:2] || reg_word == REG_STATUS[11:2]
        || reg_word == REG_FRAME_COUNT[11:2] || reg_word == REG_FRAME_CYCLES[11:2])) || reg_hit_rf
        || reg_kf_read_only || reg_cal_read_only || reg_gnd_read_only;

    // Time the APB transfer
    // Ready, error and read data are registered in the setup phase, so every access takes two
    // cycles. An access phase held through reset release still completes one cycle later.
    assign reg_apb_setup = psel && !reg_apb_ready;
    assign reg_apb_write = psel && penable && pwrite && reg_apb_ready;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            reg_apb_ready <= 1'b0;
            reg_apb_err   <= 1'b0;
            reg_apb_rdata <= {HEM_APB_DATA_W{1'b0}};
        end else begin
            reg_apb_ready <= reg_apb_setup;
            reg_apb_err <= reg_apb_setup && (!reg_hit || (pwrite && reg_read_only));
            reg_apb_rdata <= (reg_apb_setup && !pwrite && reg_hit) ? reg_read_mux
                : {HEM_APB_DATA_W{1'b0}};
        end
    end

    assign pready  = reg_apb_ready;
    assign pslverr = reg_apb_err;
    assign prdata  = reg_apb_rdata;

    // Frame configuration registers
    hem_regs_frame u_frame (
        .clk              (clk),
        .rst_n            (rst_n),
        .reg_apb_write    (reg_apb_write),
        .reg_word         (reg_word),
        .pwdata           (pwdata),
        .pstrb            (pstrb),
        .frm_commit       (frm_commit),
        .reg_vu_low       (reg_vu_low),
        .reg_step_bad     (reg_step_bad),
        .reg_kf_legal     (reg_kf_legal),
        .reg_cal_legal    (reg_cal_legal),
        .reg_gnd_legal    (reg_gnd_legal),
        .reg_mode_3d      (reg_mode_3d),
        .reg_unfold_en    (reg_unfold_en),
        .reg_early_stop_en(reg_early_stop_en),
        .reg_prior_valid  (reg_prior_valid),
        .reg_sensor_count (reg_sensor_count),
        .reg_alias_k      (reg_alias_k),
        .reg_budget       (reg_budget),
        .reg_seed         (reg_seed),
        .reg_desc_addr    (reg_desc_addr),
        .reg_ego_addr     (reg_ego_addr),
        .reg_range_min    (reg_range_min),
        .reg_range_max    (reg_range_max),
        .reg_snr_min      (reg_snr_min),
        .reg_elev_max     (reg_elev_max),
        .reg_inlier_thr   (reg_inlier_thr),
        .reg_move_thr     (reg_move_thr),
        .reg_spread_cos   (reg_spread_cos),
        .reg_cond_thr     (reg_cond_thr),
        .reg_az_span_min  (reg_az_span_min),
        .reg_el_span_min  (reg_el_span_min),
        .reg_prior_speed  (reg_prior_speed),
        .reg_prior_yaw    (reg_prior_yaw),
        .reg_envelope     (reg_envelope),
        .reg_alias_step   (reg_alias_step),
        .reg_prior_reject (reg_prior_reject),
        .reg_low_cons     (reg_low_cons),
        .reg_min_inliers  (reg_min_inliers),
        .reg_noise_var    (reg_noise_var),
        .reg_huber        (reg_huber),
        .reg_alpha_shift  (reg_alpha_shift),
        .reg_min_speed    (reg_min_speed),
        .reg_monitor_thr  (reg_monitor_thr),
        .reg_cfg_flat     (reg_cfg_flat),
        .reg_count_shd    (reg_count_shd),
        .reg_alias_shd    (reg_alias_shd),
        .reg_legal_next   (reg_legal_next)
    );

    // Per-sensor registers
    hem_regs_sensor u_sensor (
        .clk             (clk),
        .rst_n           (rst_n),
        .reg_apb_write   (reg_apb_write),
        .reg_word        (reg_word),
        .pwdata          (pwdata[15:0]),
        .pstrb           (pstrb[1:0]),
        .frm_commit      (frm_commit),
        .reg_count_shd   (reg_count_shd),
        .reg_alias_shd   (reg_alias_shd),
        .reg_mount_x     (reg_mount_x),
        .reg_mount_y     (reg_mount_y),
        .reg_mount_z     (reg_mount_z),
        .reg_mount_yaw   (reg_mount_yaw),
        .reg_mount_pitch (reg_mount_pitch),
        .reg_mount_roll  (reg_mount_roll),
        .reg_vunamb      (reg_vunamb),
        .reg_scfg_flat   (reg_scfg_flat),
        .reg_vu_low      (reg_vu_low),
        .reg_step_bad    (reg_step_bad),
        .reg_mount_change(reg_mount_change),
        .reg_mount_moved (reg_mount_moved)
    );

    // Pulse START and register the legality and the busy flag with it
    // All are registered, and the cycle that completes the CTRL write changes no shadow
    // register, so the legality still matches the shadow copy when reg_start is seen.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            reg_start     <= 1'b0;
            reg_cfg_legal <= 1'b0;
            reg_busy_last <= 1'b0;
        end else begin
            reg_start <= reg_apb_write && (reg_word == REG_CTRL[11:2]) && pwdata[CTRL_START] && pstrb[0];
            reg_cfg_legal <= reg_legal_next;
            reg_busy_last <= frm_busy;
        end
    end

    // Counters, status bits and interrupt
    hem_regs_status u_status (
        .clk              (clk),
        .rst_n            (rst_n),
        .reg_apb_write    (reg_apb_write),
        .reg_word         (reg_word),
        .reg_irq_wdata    (pwdata[IRQ_W-1:0]),
        .reg_irq_wstrb    (pstrb[0]),
        .reg_start_accept (reg_start_accept),
        .reg_start_refuse (reg_start_refuse),
        .reg_start_busy   (reg_start_busy),
        .frm_done         (frm_done),
        .frm_err_busy     (frm_err_busy),
        .frm_err_config   (frm_err_config),
        .frm_axi_err      (frm_axi_err),
        .dma_err_desc_inc (dma_err_desc_inc),
        .dma_err_rresp_inc(dma_err_rresp_inc),
        .dma_err_bresp_inc(dma_err_bresp_inc),
        .kf_done          (kf_done),
        .kf_err           (kf_err),
        .cal_done         (cal_done),
        .reg_cnt_flat     (reg_cnt_flat),
        .reg_cfg_err      (reg_cfg_err),
        .reg_busy_err     (reg_busy_err),
        .reg_axi_err      (reg_axi_err),
        .reg_irq_status   (reg_irq_status),
        .reg_irq_enable   (reg_irq_enable),
        .irq              (irq)
    );

    assign reg_drop_flat = {ing_drop_elev, ing_drop_snr, ing_drop_range, ing_drop_invalid};

    // Read-out words
    hem_regs_readout u_readout (
        .paddr           (paddr),
        .frm_res_vel     (frm_res_vel),
        .frm_res_fit     (frm_res_fit),
        .frm_res_sets    (frm_res_sets),
        .frm_res_span    (frm_res_span),
        .frm_rf_vel      (frm_rf_vel),
        .frm_rf_var      (frm_rf_var),
        .frm_rf_stat     (frm_rf_stat),
        .frm_rf_cov      (frm_rf_cov),
        .fus_yaw_err     (fus_yaw_err),
        .reg_hit_res     (reg_hit_res),
        .reg_hit_rf      (reg_hit_rf),
        .reg_readout_word(reg_readout_word)
    );

    // Twist filter registers
    hem_regs_kf u_kf (
        .clk              (clk),
        .rst_n            (rst_n),
        .reg_apb_setup    (reg_apb_setup),
        .reg_apb_write    (reg_apb_write),
        .pwrite           (pwrite),
        .reg_word         (reg_word),
        .pwdata           (pwdata),
        .pstrb            (pstrb),
        .frm_commit       (frm_commit),
        .kf_cnt_inc       (kf_cnt_inc),
        .kf_status        (kf_status),
        .kf_snap          (kf_snap),
        .kf_snap_live     (kf_snap_live),
        .reg_kf_en        (reg_kf_en),
        .reg_kf_out_en    (reg_kf_out_en),
        .reg_kf_reject_max(reg_kf_reject_max),
        .reg_kf_frame_time(reg_kf_frame_time),
        .reg_kf_rec_addr  (reg_kf_rec_addr),
        .reg_kf_tick      (reg_kf_tick),
        .reg_kf_gap       (reg_kf_gap),
        .reg_kf_timeout   (reg_kf_timeout),
        .reg_kf_gate      (reg_kf_gate),
        .reg_kf_q_acc     (reg_kf_q_acc),
        .reg_kf_q_att     (reg_kf_q_att),
        .reg_kf_q_abias   (reg_kf_q_abias),
        .reg_kf_q_gbias   (reg_kf_q_gbias),
        .reg_kf_r_gyro    (reg_kf_r_gyro),
        .reg_kf_r_vz      (reg_kf_r_vz),
        .reg_kf_p0_vel    (reg_kf_p0_vel),
        .reg_kf_p0_att    (reg_kf_p0_att),
        .reg_kf_p0_abias  (reg_kf_p0_abias),
        .reg_kf_p0_gbias  (reg_kf_p0_gbias),
        .reg_kf_att_init  (reg_kf_att_init),
        .reg_kf_snap_req  (reg_kf_snap_req),
        .reg_kf_legal     (reg_kf_legal),
        .reg_kf_hit       (reg_hit_kf),
        .reg_kf_read_only (reg_kf_read_only),
        .reg_kf_rdata     (reg_kf_rdata)
    );

    // Calibration registers
    hem_regs_cal u_cal (
        .clk              (clk),
        .rst_n            (rst_n),
        .reg_apb_write    (reg_apb_write),
        .reg_word         (reg_word),
        .pwdata           (pwdata),
        .pstrb            (pstrb),
        .frm_commit       (frm_commit),
        .frm_cal_hold     (frm_cal_hold),
        .reg_mount_change (reg_mount_change),
        .cal_status       (cal_status),
        .cal_steps_inc    (cal_steps_inc),
        .cal_wr_err       (cal_wr_err),
        .cal_readout      (reg_cal_words),
        .reg_cal_ctrl     (reg_cal_ctrl),
        .reg_cal_clear    (reg_cal_clear),
        .reg_cal_clear_shd(reg_cal_clear_shd),
        .reg_cal_rec_addr (reg_cal_rec_addr),
        .reg_cal_sigma    (reg_cal_sigma),
        .reg_cal_gate     (reg_cal_gate),
        .reg_cal_eps      (reg_cal_eps),
        .reg_cal_var_thr  (reg_cal_var_thr),
        .reg_cal_step     (reg_cal_step),
        .reg_cal_alat     (reg_cal_alat),
        .reg_cal_legal    (reg_cal_legal),
        .reg_cal_hit      (reg_hit_cal),
        .reg_cal_read_only(reg_cal_read_only),
        .reg_cal_rdata    (reg_cal_rdata)
    );

    // Split the calibration read-outs from G_CAL, the eighth word of each sensor
    genvar sensor;
    generate
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin : g_cal_words
            assign reg_cal_words[sensor*CAL_READOUT_W+:CAL_READOUT_W] =
                cal_readout[sensor*CAL_READOUT_GND_W+:CAL_READOUT_W];
            assign reg_gcal_words[sensor*HEM_APB_DATA_W+:HEM_APB_DATA_W] =
                cal_readout[sensor*CAL_READOUT_GND_W+CAL_READOUT_W+:HEM_APB_DATA_W];
        end
    endgenerate

    // Ground plane registers
    hem_regs_gnd u_gnd (
        .clk               (clk),
        .rst_n             (rst_n),
        .reg_apb_write     (reg_apb_write),
        .reg_word          (reg_word),
        .pwdata            (pwdata),
        .pstrb             (pstrb),
        .frm_commit        (frm_commit),
        .reg_mount_change  (reg_mount_change),
        .reg_mount_moved   (reg_mount_moved),
        .reg_cal_clear_shd (reg_cal_clear_shd),
        .gnd_status        (gnd_status),
        .gnd_cnt_inc       (gnd_cnt_inc),
        .gnd_readout       (gnd_readout),
        .gnd_road          (gnd_road),
        .cal_gcal          (reg_gcal_words),
        .reg_gnd_ctrl      (reg_gnd_ctrl),
        .reg_gnd_window    (reg_gnd_window),
        .reg_gnd_gate1     (reg_gnd_gate1),
        .reg_gnd_gate2     (reg_gnd_gate2),
        .reg_gnd_band      (reg_gnd_band),
        .reg_gnd_fit       (reg_gnd_fit),
        .reg_gnd_noise     (reg_gnd_noise),
        .reg_gnd_stray     (reg_gnd_stray),
        .reg_gnd_suspect   (reg_gnd_suspect),
        .reg_gnd_frame_gate(reg_gnd_frame_gate),
        .reg_gnd_rec_addr  (reg_gnd_rec_addr),
        .reg_ground_z      (reg_ground_z),
        .reg_gnd_cal_gate  (reg_gnd_cal_gate),
        .reg_gnd_sigma     (reg_gnd_sigma),
        .reg_gnd_clear     (reg_gnd_clear),
        .reg_gnd_clear_z   (reg_gnd_clear_z),
        .reg_gnd_legal     (reg_gnd_legal),
        .reg_gnd_hit       (reg_hit_gnd),
        .reg_gnd_read_only (reg_gnd_read_only),
        .reg_gnd_rdata     (reg_gnd_rdata)
    );

    // Pad the word tables to a power of two, so that reads past the last word give zero
    assign reg_cfg_pad = {{((32 - CFG_WORDS) * 32) {1'b0}}, reg_cfg_flat};
    assign reg_scfg_pad = {{((64 - SCFG_WORDS) * 16) {1'b0}}, reg_scfg_flat};
    assign reg_cnt_pad = {{((8 - COUNTERS) * 32) {1'b0}}, reg_cnt_flat};

    // Judge the START once for the frame controller and the status bits
    // The START counts as busy when the block was busy in its access cycle, so a START
    // that meets frame done reads as ignored although BUSY has cleared.
    assign reg_start_busy = reg_start && (frm_busy || reg_busy_last);
    assign reg_start_accept = reg_start && reg_cfg_legal && !reg_start_busy;
    assign reg_start_refuse = reg_start && !reg_cfg_legal && !reg_start_busy;

    // Fold the START of this cycle into STATUS
    // The read data of the access right after the CTRL write is taken in the cycle of
    // reg_start, and the status bits take the START at its end, so every later read
    // shows the same outcome.
    always @(*) begin
        reg_status_word = 32'd0;
        reg_status_word[STATUS_BUSY] = frm_busy || reg_start_accept;
        reg_status_word[STATUS_CFG_ERR] = reg_start_refuse || (reg_cfg_err && !reg_start_accept);
        reg_status_word[STATUS_BUSY_ERR] = reg_start_busy || (reg_busy_err && !reg_start_accept);
        reg_status_word[STATUS_AXI_ERR] = reg_axi_err && !reg_start_accept;
    end

    // Select the read data
    always @(*) begin
        reg_read_mux = 32'd0;
        if (reg_hit_ctl) begin
            case (reg_field_sel)
                REG_ID[4:2]:           reg_read_mux = HEM_ID_GROUND;
                REG_STATUS[4:2]:       reg_read_mux = reg_status_word;
                REG_IRQ_STATUS[4:2]:   reg_read_mux = {{(32 - IRQ_W) {1'b0}}, reg_irq_status};
                REG_IRQ_ENABLE[4:2]:   reg_read_mux = {{(32 - IRQ_W) {1'b0}}, reg_irq_enable};
                REG_FRAME_COUNT[4:2]:  reg_read_mux = frm_frame_count;
                REG_FRAME_CYCLES[4:2]: reg_read_mux = frm_frame_cycles;
                default:               reg_read_mux = 32'd0;
            endcase
        end else if (reg_hit_cfg) begin
            reg_read_mux = reg_cfg_pad[{reg_cfg_index, 5'd0}+:32];
        end else if (reg_hit_scfg) begin
            reg_read_mux = {16'd0, reg_scfg_pad[{reg_scfg_index, 4'd0}+:16]};
        end else if (reg_hit_cnt) begin
            reg_read_mux = reg_cnt_pad[{reg_cnt_index, 5'd0}+:32];
        end else if (reg_hit_drop) begin
            reg_read_mux = {16'd0, reg_drop_flat[{reg_drop_index, 4'd0}+:16]};
        end else if (reg_hit_res || reg_hit_rf) begin
            reg_read_mux = reg_readout_word;
        end else if (reg_hit_kf) begin
            reg_read_mux = reg_kf_rdata;
        end else if (reg_hit_cal) begin
            reg_read_mux = reg_cal_rdata;
        end else if (reg_hit_gnd) begin
            reg_read_mux = reg_gnd_rdata;
        end
    end

endmodule
