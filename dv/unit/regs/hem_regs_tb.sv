// Register file and frame controller unit test

`timescale 1ns / 1ps

module hem_regs_tb;

  `include "hem_params.vh"
  `include "hem_formats.vh"
  `include "hem_regmap.vh"
  `include "hem_kf.vh"

  localparam int S = HEM_SENSORS;
  localparam int CYCLE_LIMIT = 400000;
  localparam int LEGAL_FIELDS = 8 + S;

  logic                          clk;
  logic                          rst_n;
  logic                          rst_sync_n;
  int                            cyc;
  int                            passed;
  int                            failed;
  int                            seed;

  // APB
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [                  11:0] paddr;
  logic [                  31:0] pwdata;
  logic [                   3:0] pstrb;
  logic [                   2:0] pprot;
  logic [                  31:0] prdata;
  logic                          pready;
  logic                          pslverr;

  // Active configuration
  logic                          reg_mode_3d;
  logic                          reg_unfold_en;
  logic                          reg_early_stop_en;
  logic                          reg_prior_valid;
  logic [      HEM_SENSOR_W-1:0] reg_sensor_count;
  logic [                   1:0] reg_alias_k;
  logic [      HEM_BUDGET_W-1:0] reg_budget;
  logic [                  31:0] reg_seed;
  logic [    HEM_AXI_ADDR_W-1:0] reg_desc_addr;
  logic [    HEM_AXI_ADDR_W-1:0] reg_ego_addr;
  logic [                  15:0] reg_range_min;
  logic [                  15:0] reg_range_max;
  logic [                  15:0] reg_snr_min;
  logic [                  15:0] reg_elev_max;
  logic [         HEM_THR_W-1:0] reg_inlier_thr;
  logic [         HEM_THR_W-1:0] reg_move_thr;
  logic [         HEM_COS_W-1:0] reg_spread_cos;
  logic [                  15:0] reg_cond_thr;
  logic [        HEM_SPAN_W-1:0] reg_az_span_min;
  logic [        HEM_SPAN_W-1:0] reg_el_span_min;
  logic [         HEM_VEL_W-1:0] reg_prior_speed;
  logic [         HEM_VEL_W-1:0] reg_prior_yaw;
  logic [         HEM_VEL_W-1:0] reg_envelope;
  logic [                  15:0] reg_alias_step;
  logic [                   7:0] reg_prior_reject;
  logic [                   7:0] reg_low_cons;
  logic [       HEM_COUNT_W-1:0] reg_min_inliers;
  logic [              S*16-1:0] reg_mount_x;
  logic [              S*16-1:0] reg_mount_y;
  logic [              S*16-1:0] reg_mount_z;
  logic [              S*16-1:0] reg_mount_yaw;
  logic [              S*16-1:0] reg_mount_pitch;
  logic [              S*16-1:0] reg_mount_roll;
  logic [        S*HEM_VU_W-1:0] reg_vunamb;
  logic [   HEM_NOISE_VAR_W-1:0] reg_noise_var;
  logic [       HEM_HUBER_W-1:0] reg_huber;
  logic [       HEM_ALPHA_W-1:0] reg_alpha_shift;
  logic [   HEM_MIN_SPEED_W-1:0] reg_min_speed;
  logic [ HEM_MONITOR_THR_W-1:0] reg_monitor_thr;
  logic                          reg_start;
  logic                          reg_start_busy;
  logic                          reg_cfg_legal;
  logic                          irq;

  // Frame controller
  logic                          frm_commit;
  logic                          frm_busy;
  logic                          frm_setup_start;
  logic [S*HEM_WRAP_RECIP_W-1:0] frm_wrap_recip;
  logic                          frm_desc_start;
  logic                          frm_ego_valid;
  logic [      EGO_WORDS*32-1:0] frm_ego_data;
  logic                          frm_done;
  logic                          frm_err_busy;
  logic                          frm_err_config;
  logic                          frm_axi_err;
  logic [                  31:0] frm_frame_count;
  logic [                  31:0] frm_frame_cycles;
  logic [      S*HEM_VEL3_W-1:0] frm_res_vel;
  logic [              S*32-1:0] frm_res_fit;
  logic [              S*32-1:0] frm_res_sets;
  logic [              S*32-1:0] frm_res_span;
  logic [      S*HEM_VEL3_W-1:0] frm_rf_vel;
  logic [       S*HEM_VAR_W-1:0] frm_rf_var;
  logic [              S*32-1:0] frm_rf_stat;
  logic [S*HEM_REF_TRI*HEM_COV_WORD_W-1:0] frm_rf_cov;

  // Other units, driven by the stubs
  logic                          dcu_setup_done;
  logic                          dma_desc_ar_done;
  logic                          dma_desc_done;
  logic                          dma_wr_idle;
  logic                          dma_ego_done;
  logic                          dma_bresp_err;
  logic [      HEM_SENSOR_W-1:0] dma_bresp_sensor;
  logic                          dma_bresp_ego;
  logic                          dma_err_desc_inc;
  logic                          dma_err_rresp_inc;
  logic                          dma_err_bresp_inc;
  logic                          lab_done;
  logic                          hyp_res_valid;
  logic [      HEM_SENSOR_W-1:0] hyp_res_sensor;
  logic [             FLG_W-1:0] hyp_res_flags;
  logic [       HEM_COUNT_W-1:0] hyp_res_inliers;
  logic [       HEM_COUNT_W-1:0] hyp_res_accepted;
  logic [      HEM_BUDGET_W-1:0] hyp_res_hyps;
  logic [        HEM_VEL3_W-1:0] hyp_res_vel;
  logic [        HEM_SPAN_W-1:0] hyp_res_az_span;
  logic [        HEM_SPAN_W-1:0] hyp_res_el_span;
  logic [     HEM_SET_CAP_W-1:0] hyp_res_sets;
  logic [                  15:0] ing_drop_invalid;
  logic [                  15:0] ing_drop_range;
  logic [                  15:0] ing_drop_snr;
  logic [                  15:0] ing_drop_elev;
  logic                          ref_done;
  logic [      HEM_SENSOR_W-1:0] ref_sensor;
  logic                          ref_refined;
  logic                          ref_usable;
  logic [        HEM_VEL3_W-1:0] ref_vel;
  logic [         HEM_VAR_W-1:0] ref_var;
  logic [       HEM_COUNT_W-1:0] ref_inliers;
  logic [    HEM_REF_STATES-1:0] ref_fixed;
  logic [HEM_REF_TRI*HEM_COV_WORD_W-1:0] ref_cov;
  logic                          fus_done;
  logic                          fus_vote_valid;
  logic [                 S-1:0] fus_vote_out;
  logic                          dma_load_end;
  logic                          dma_load_rd_err;
  logic [      HEM_SENSOR_W-1:0] dma_load_sensor;
  logic                          dma_load_relabel;
  logic [HEM_TWIST_STATES*HEM_TWIST_WORD_W-1:0] fus_twist;
  logic [HEM_TWIST_TRI*HEM_TWIST_WORD_W-1:0] fus_cov;
  logic [  HEM_TWIST_WORD_W-1:0] fus_status;
  logic                          fus_degenerate;
  logic [                 S-1:0] fus_misaligned;
  logic [   S*HEM_YAW_ERR_W-1:0] fus_yaw_err;


  // Twist filter
  logic                                reg_kf_en;
  logic                                reg_kf_out_en;
  logic [3:0]                          reg_kf_reject_max;
  logic [31:0]                         reg_kf_frame_time;
  logic [39:0]                         reg_kf_rec_addr;
  logic [31:0]                         reg_kf_tick;
  logic [31:0]                         reg_kf_gap;
  logic [31:0]                         reg_kf_timeout;
  logic [23:0]                         reg_kf_gate;
  logic [23:0]                         reg_kf_q_acc;
  logic [23:0]                         reg_kf_q_att;
  logic [23:0]                         reg_kf_q_abias;
  logic [23:0]                         reg_kf_q_gbias;
  logic [23:0]                         reg_kf_r_gyro;
  logic [23:0]                         reg_kf_r_vz;
  logic [23:0]                         reg_kf_p0_vel;
  logic [23:0]                         reg_kf_p0_att;
  logic [23:0]                         reg_kf_p0_abias;
  logic [23:0]                         reg_kf_p0_gbias;
  logic [31:0]                         reg_kf_att_init;
  logic                          reg_kf_snap_req;
  logic [   HEM_KF_COUNTERS-1:0] kf_cnt_inc;
  logic [                  31:0] kf_status;
  logic [                7*32-1:0] kf_snap;
  logic [                7*32-1:0] kf_snap_live;
  logic                          kf_done;
  logic                          kf_err;

  // Calibration
  logic [                  31:0] reg_cal_ctrl;
  logic [                 S-1:0] reg_cal_clear;
  logic [                  39:0] reg_cal_rec_addr;
  logic [                  23:0] reg_cal_sigma;
  logic [                  15:0] reg_cal_gate;
  logic [                  23:0] reg_cal_eps;
  logic [                  23:0] reg_cal_var_thr;
  logic [                  31:0] reg_cal_step;
  logic [                  15:0] reg_cal_alat;
  logic [                   2:0] cal_status;
  logic                          cal_steps_inc;
  logic                          cal_wr_err;
  logic                          cal_done;
  logic [       S*8*32-1:0]      cal_readout;
  logic                          cal_busy;
  logic [                 S-1:0] cal_misaligned;
  logic                          frm_cal_hold;

  // Ground plane
  logic [                  31:0] reg_gnd_ctrl;
  logic [                  31:0] reg_gnd_window;
  logic [                  31:0] reg_gnd_gate1;
  logic [                  31:0] reg_gnd_gate2;
  logic [                  31:0] reg_gnd_band;
  logic [                  31:0] reg_gnd_fit;
  logic [                  31:0] reg_gnd_noise;
  logic [                  31:0] reg_gnd_stray;
  logic [                  31:0] reg_gnd_suspect;
  logic [                  31:0] reg_gnd_frame_gate;
  logic [                  39:0] reg_gnd_rec_addr;
  logic [                  15:0] reg_ground_z;
  logic [                  15:0] reg_gnd_cal_gate;
  logic [                  23:0] reg_gnd_sigma;
  logic [                 S-1:0] reg_gnd_clear;
  logic                          reg_gnd_clear_z;
  logic [                   2:0] gnd_status;
  logic [                   2:0] gnd_cnt_inc;
  logic [          S*7*32-1:0]   gnd_readout;
  logic [                 319:0] gnd_road;
  logic                          gnd_active;
  logic                          gnd_rec_en;
  logic                          gnd_fused_done;
  logic                          dma_gnd_bresp;
  logic                          dma_bresp_ground;

  typedef int queue_of_int[$];

  // Shadow and active model of the configuration, keyed by offset
  logic [             31:0] shadow_model    [int];
  logic [             31:0] active_model    [int];
  logic [             31:0] mask_model      [int];
  logic [             31:0] reset_model     [int];

  // Plan of the frame the stubs run
  logic [        FLG_W-1:0] plan_flags      [S];
  logic [  HEM_COUNT_W-1:0] plan_inliers    [S];
  logic [  HEM_COUNT_W-1:0] plan_accepted   [S];
  logic [ HEM_BUDGET_W-1:0] plan_hyps       [S];
  logic [HEM_SET_CAP_W-1:0] plan_sets       [S];
  logic [   HEM_VEL3_W-1:0] plan_vel        [S];
  logic [   HEM_SPAN_W-1:0] plan_az         [S];
  logic [   HEM_SPAN_W-1:0] plan_el         [S];
  bit                       plan_wr_err     [S];
  bit                       plan_refined    [S];
  bit                       plan_usable     [S];
  logic [   HEM_VEL3_W-1:0] plan_rf_vel     [S];
  logic [    HEM_VAR_W-1:0] plan_rf_var     [S];
  logic [  HEM_COUNT_W-1:0] plan_rf_inliers [S];
  logic [HEM_REF_STATES-1:0] plan_rf_fixed  [S];
  logic [HEM_REF_TRI*HEM_COV_WORD_W-1:0] plan_rf_cov [S];
  logic [HEM_TWIST_STATES*HEM_TWIST_WORD_W-1:0] plan_twist;
  logic [HEM_TWIST_TRI*HEM_TWIST_WORD_W-1:0] plan_cov;
  logic [             31:0] plan_status;
  bit                       plan_degenerate;
  logic [            S-1:0] plan_misaligned;
  logic [            S-1:0] plan_cal_misaligned;
  bit                       plan_fus_late;
  logic [            S-1:0] plan_vote;
  logic [            S-1:0] plan_vote_in;
  bit                       plan_relist_err [S];
  bit                       ground_frames;
  bit                       plan_gnd;
  bit                       plan_gnd_rec;
  bit                       plan_gnd_err;
  bit                       plan_rd_err;
  bit                       plan_ego_err;
  bit                       plan_manual_ego;
  int                       plan_count;
  bit                       plan_fit3d;
  int                       frames_done;
  int                       commits;
  int                       ego_requests = 0;
  int                       ar_cycle;
  int                       done_cycle;
  bit                       ego_seen;
  logic [ EGO_WORDS*32-1:0] ego_expected;

  hem_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  hem_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .frm_commit       (frm_commit),
      .frm_busy         (frm_busy),
      .frm_done         (frm_done),
      .frm_err_busy     (frm_err_busy),
      .frm_err_config   (frm_err_config),
      .frm_axi_err      (frm_axi_err),
      .frm_frame_count  (frm_frame_count),
      .frm_frame_cycles (frm_frame_cycles),
      .frm_res_vel      (frm_res_vel),
      .frm_res_fit      (frm_res_fit),
      .frm_res_sets     (frm_res_sets),
      .frm_res_span     (frm_res_span),
      .frm_rf_vel       (frm_rf_vel),
      .frm_rf_var       (frm_rf_var),
      .frm_rf_stat      (frm_rf_stat),
      .frm_rf_cov       (frm_rf_cov),
      .fus_yaw_err      (fus_yaw_err),
      .dma_err_desc_inc (dma_err_desc_inc),
      .dma_err_rresp_inc(dma_err_rresp_inc),
      .dma_err_bresp_inc(dma_err_bresp_inc),
      .ing_drop_invalid (ing_drop_invalid),
      .ing_drop_range   (ing_drop_range),
      .ing_drop_snr     (ing_drop_snr),
      .ing_drop_elev    (ing_drop_elev),
      .kf_cnt_inc       (kf_cnt_inc),
      .kf_status        (kf_status),
      .kf_snap          (kf_snap),
      .kf_snap_live     (kf_snap_live),
      .kf_done          (kf_done),
      .kf_err           (kf_err),
      .cal_status       (cal_status),
      .cal_steps_inc    (cal_steps_inc),
      .cal_wr_err       (cal_wr_err),
      .cal_done         (cal_done),
      .cal_readout      (cal_readout),
      .frm_cal_hold     (frm_cal_hold),
      .gnd_status       (gnd_status),
      .gnd_cnt_inc      (gnd_cnt_inc),
      .gnd_readout      (gnd_readout),
      .gnd_road         (gnd_road),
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
      .reg_mount_x      (reg_mount_x),
      .reg_mount_y      (reg_mount_y),
      .reg_mount_z      (reg_mount_z),
      .reg_mount_yaw    (reg_mount_yaw),
      .reg_mount_pitch  (reg_mount_pitch),
      .reg_mount_roll   (reg_mount_roll),
      .reg_vunamb       (reg_vunamb),
      .reg_noise_var    (reg_noise_var),
      .reg_huber        (reg_huber),
      .reg_alpha_shift  (reg_alpha_shift),
      .reg_min_speed    (reg_min_speed),
      .reg_monitor_thr  (reg_monitor_thr),
      .reg_start        (reg_start),
      .reg_start_busy   (reg_start_busy),
      .reg_cfg_legal    (reg_cfg_legal),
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
      .reg_cal_ctrl     (reg_cal_ctrl),
      .reg_cal_clear    (reg_cal_clear),
      .reg_cal_rec_addr (reg_cal_rec_addr),
      .reg_cal_sigma    (reg_cal_sigma),
      .reg_cal_gate     (reg_cal_gate),
      .reg_cal_eps      (reg_cal_eps),
      .reg_cal_var_thr  (reg_cal_var_thr),
      .reg_cal_step     (reg_cal_step),
      .reg_cal_alat     (reg_cal_alat),
      .reg_gnd_ctrl     (reg_gnd_ctrl),
      .reg_gnd_window   (reg_gnd_window),
      .reg_gnd_gate1    (reg_gnd_gate1),
      .reg_gnd_gate2    (reg_gnd_gate2),
      .reg_gnd_band     (reg_gnd_band),
      .reg_gnd_fit      (reg_gnd_fit),
      .reg_gnd_noise    (reg_gnd_noise),
      .reg_gnd_stray    (reg_gnd_stray),
      .reg_gnd_suspect  (reg_gnd_suspect),
      .reg_gnd_frame_gate(reg_gnd_frame_gate),
      .reg_gnd_rec_addr (reg_gnd_rec_addr),
      .reg_ground_z     (reg_ground_z),
      .reg_gnd_cal_gate (reg_gnd_cal_gate),
      .reg_gnd_sigma    (reg_gnd_sigma),
      .reg_gnd_clear    (reg_gnd_clear),
      .reg_gnd_clear_z  (reg_gnd_clear_z),
      .irq              (irq)
  );

  hem_frame_ctrl u_frame_ctrl (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .reg_start        (reg_start),
      .reg_start_busy   (reg_start_busy),
      .reg_cfg_legal    (reg_cfg_legal),
      .reg_sensor_count (reg_sensor_count),
      .reg_vunamb       (reg_vunamb),
      .dcu_setup_done   (dcu_setup_done),
      .dma_desc_ar_done (dma_desc_ar_done),
      .dma_desc_done    (dma_desc_done),
      .dma_wr_idle      (dma_wr_idle),
      .dma_ego_done     (dma_ego_done),
      .dma_bresp_err    (dma_bresp_err),
      .dma_bresp_sensor (dma_bresp_sensor),
      .dma_bresp_ego    (dma_bresp_ego),
      .dma_err_rresp_inc(dma_err_rresp_inc),
      .dma_load_end     (dma_load_end),
      .dma_load_rd_err  (dma_load_rd_err),
      .dma_load_sensor  (dma_load_sensor),
      .dma_load_relabel (dma_load_relabel),
      .lab_done         (lab_done),
      .hyp_res_valid    (hyp_res_valid),
      .hyp_res_sensor   (hyp_res_sensor),
      .hyp_res_flags    (hyp_res_flags),
      .hyp_res_inliers  (hyp_res_inliers),
      .hyp_res_accepted (hyp_res_accepted),
      .hyp_res_hyps     (hyp_res_hyps),
      .hyp_res_vel      (hyp_res_vel),
      .hyp_res_az_span  (hyp_res_az_span),
      .hyp_res_el_span  (hyp_res_el_span),
      .hyp_res_sets     (hyp_res_sets),
      .ref_done         (ref_done),
      .ref_sensor       (ref_sensor),
      .ref_refined      (ref_refined),
      .ref_usable       (ref_usable),
      .ref_vel          (ref_vel),
      .ref_var          (ref_var),
      .ref_inliers      (ref_inliers),
      .ref_fixed        (ref_fixed),
      .ref_cov          (ref_cov),
      .fus_done         (fus_done),
      .fus_twist        (fus_twist),
      .fus_cov          (fus_cov),
      .fus_status       (fus_status),
      .fus_degenerate   (fus_degenerate),
      .fus_misaligned   (fus_misaligned),
      .fus_vote_valid   (fus_vote_valid),
      .fus_vote_out     (fus_vote_out),
      .cal_busy         (cal_busy),
      .cal_misaligned   (cal_misaligned),
      .gnd_active       (gnd_active),
      .gnd_rec_en       (gnd_rec_en),
      .gnd_fused_done   (gnd_fused_done),
      .dma_gnd_bresp    (dma_gnd_bresp),
      .dma_bresp_ground (dma_bresp_ground),
      .frm_commit       (frm_commit),
      .frm_busy         (frm_busy),
      .frm_setup_start  (frm_setup_start),
      .frm_cal_hold     (frm_cal_hold),
      .frm_wrap_recip   (frm_wrap_recip),
      .frm_desc_start   (frm_desc_start),
      .frm_ego_valid    (frm_ego_valid),
      .frm_ego_data     (frm_ego_data),
      .frm_done         (frm_done),
      .frm_err_busy     (frm_err_busy),
      .frm_err_config   (frm_err_config),
      .frm_axi_err      (frm_axi_err),
      .frm_frame_count  (frm_frame_count),
      .frm_frame_cycles (frm_frame_cycles),
      .frm_res_vel      (frm_res_vel),
      .frm_res_fit      (frm_res_fit),
      .frm_res_sets     (frm_res_sets),
      .frm_res_span     (frm_res_span),
      .frm_rf_vel       (frm_rf_vel),
      .frm_rf_var       (frm_rf_var),
      .frm_rf_stat      (frm_rf_stat),
      .frm_rf_cov       (frm_rf_cov)
  );

  // Clock, cycle count and watchdog
  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > CYCLE_LIMIT) begin
      $display("TEST FAILED: watchdog at %0d cycles", cyc);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Count snapshot requests
  int snap_requests = 0;
  always @(posedge clk) if (rst_sync_n && reg_kf_snap_req) snap_requests <= snap_requests + 1;

  // Count commits
  always @(posedge clk) begin
    if (rst_sync_n && frm_commit) commits <= commits + 1;
  end

  // Count ego record requests, which can come while a stub still waits after a skipped relabel pass
  always @(posedge clk) begin
    if (rst_sync_n && frm_ego_valid) ego_requests <= ego_requests + 1;
  end

  // Record a comparison
  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $display("MISMATCH %s: got %h, expected %h (cycle %0d)", what, got, want, cyc);
    end
  endtask

  // Describe the register map from the interface specification
  task automatic build_map();
    int offsets[$];
    offsets = '{
        REG_MODE,
        REG_BUDGET,
        REG_SEED,
        REG_DESC_ADDR_LO,
        REG_DESC_ADDR_HI,
        REG_EGO_ADDR_LO,
        REG_EGO_ADDR_HI,
        REG_GATE_RANGE,
        REG_GATE_SNR,
        REG_GATE_ELEV,
        REG_INLIER_THR,
        REG_MOVE_THR,
        REG_SPREAD_COS,
        REG_COND_THR,
        REG_SPAN_MIN,
        REG_PRIOR_SPEED,
        REG_PRIOR_YAW,
        REG_ENVELOPE,
        REG_ALIAS_STEP,
        REG_CONSENSUS,
        REG_MIN_INLIERS,
        REG_NOISE_VAR,
        REG_HUBER,
        REG_MONITOR,
        REG_MONITOR_THR
    };
    foreach (offsets[i]) reset_model[offsets[i]] = 32'h0;
    mask_model[REG_MODE]         = 32'h0000_037F;
    reset_model[REG_MODE]        = 32'h0000_0010;
    mask_model[REG_BUDGET]       = 32'h0000_01FF;
    reset_model[REG_BUDGET]      = 32'h0000_0100;
    mask_model[REG_SEED]         = 32'hFFFF_FFFF;
    mask_model[REG_DESC_ADDR_LO] = 32'hFFFF_FFFF;
    mask_model[REG_DESC_ADDR_HI] = 32'h0000_00FF;
    mask_model[REG_EGO_ADDR_LO]  = 32'hFFFF_FFFF;
    mask_model[REG_EGO_ADDR_HI]  = 32'h0000_00FF;
    mask_model[REG_GATE_RANGE]   = 32'hFFFF_FFFF;
    reset_model[REG_GATE_RANGE]  = 32'hFFFF_0000;
    mask_model[REG_GATE_SNR]     = 32'h0000_FFFF;
    mask_model[REG_GATE_ELEV]    = 32'h0000_FFFF;
    reset_model[REG_GATE_ELEV]   = 32'h0000_4000;
    mask_model[REG_INLIER_THR]   = 32'h0000_3FFF;
    reset_model[REG_INLIER_THR]  = 32'h0000_0080;
    mask_model[REG_MOVE_THR]     = 32'h0000_3FFF;
    reset_model[REG_MOVE_THR]    = 32'h0000_0100;
    mask_model[REG_SPREAD_COS]   = 32'h0003_FFFF;
    reset_model[REG_SPREAD_COS]  = 32'h0001_F839;
    mask_model[REG_COND_THR]     = 32'h0000_FFFF;
    reset_model[REG_COND_THR]    = 32'h0000_0800;
    mask_model[REG_SPAN_MIN]     = 32'h0000_3F3F;
    reset_model[REG_SPAN_MIN]    = 32'h0000_0104;
    mask_model[REG_PRIOR_SPEED]  = 32'h000F_FFFF;
    mask_model[REG_PRIOR_YAW]    = 32'h000F_FFFF;
    mask_model[REG_ENVELOPE]     = 32'h000F_FFFF;
    reset_model[REG_ENVELOPE]    = 32'h0000_0800;
    mask_model[REG_ALIAS_STEP]   = 32'h0000_FFFF;
    mask_model[REG_CONSENSUS]    = 32'h0000_FFFF;
    reset_model[REG_CONSENSUS]   = 32'h0000_4D20;
    mask_model[REG_MIN_INLIERS]  = 32'h0000_1FFF;
    reset_model[REG_MIN_INLIERS] = 32'h0000_0008;
    mask_model[REG_NOISE_VAR]    = 32'h0000_FFFF;
    reset_model[REG_NOISE_VAR]   = 32'h0000_0010;
    mask_model[REG_HUBER]        = 32'h0000_3FFF;
    reset_model[REG_HUBER]       = 32'h0000_0040;
    mask_model[REG_MONITOR]      = 32'hFFFF_000F;
    reset_model[REG_MONITOR]     = 32'h0A00_0004;
    mask_model[REG_MONITOR_THR]  = 32'h0000_FFFF;
    reset_model[REG_MONITOR_THR] = 32'h0000_00B6;
    // Twist filter configuration, masks and reset values of the interface specification
    for (int w = 0; w < 19; w++) begin
      mask_model[REG_KF_CTRL+4*w]  = 32'hFFFF_FFFF;
      reset_model[REG_KF_CTRL+4*w] = 32'h0;
    end
    for (int w = 7; w < 18; w++) mask_model[REG_KF_CTRL+4*w] = 32'h00FF_FFFF;
    mask_model[REG_KF_CTRL]          = 32'h0000_0F03;
    reset_model[REG_KF_CTRL]         = 32'h0000_0300;
    mask_model[REG_KF_REC_ADDR_HI]   = 32'h0000_00FF;
    reset_model[REG_KF_TICK]         = 32'hD586_37BD;
    reset_model[REG_KF_GAP]          = 32'h0001_86A0;
    reset_model[REG_KF_GATE]         = 32'h0000_0014;
    reset_model[REG_KF_Q_ACC]        = 32'h00F6_0001;
    reset_model[REG_KF_Q_ATT]        = 32'h00E8_0001;
    reset_model[REG_KF_Q_ABIAS]      = 32'h00EC_0001;
    reset_model[REG_KF_Q_GBIAS]      = 32'h00EC_0001;
    reset_model[REG_KF_R_GYRO]       = 32'h00F9_0001;
    reset_model[REG_KF_R_VZ]         = 32'h00F9_0001;
    reset_model[REG_KF_P0_VEL]       = 32'h0000_0001;
    reset_model[REG_KF_P0_ATT]       = 32'h00F7_0001;
    reset_model[REG_KF_P0_ABIAS]     = 32'h00FB_0001;
    reset_model[REG_KF_P0_GBIAS]     = 32'h00FE_0001;
    // Calibration configuration, masks and reset values of the interface specification
    mask_model[REG_CAL_CTRL]         = 32'h0000_0F07;
    reset_model[REG_CAL_CTRL]        = 32'h0000_0800;
    mask_model[REG_CAL_CLEAR]        = 32'h0000_003F;
    reset_model[REG_CAL_CLEAR]       = 32'h0;
    mask_model[REG_CAL_REC_ADDR_LO]  = 32'hFFFF_FFFF;
    reset_model[REG_CAL_REC_ADDR_LO] = 32'h0;
    mask_model[REG_CAL_REC_ADDR_HI]  = 32'h0000_00FF;
    reset_model[REG_CAL_REC_ADDR_HI] = 32'h0;
    mask_model[REG_CAL_SIGMA]        = 32'h00FF_FFFF;
    reset_model[REG_CAL_SIGMA]       = 32'h00F6_0033;
    mask_model[REG_CAL_GATE]         = 32'h0000_FFFF;
    reset_model[REG_CAL_GATE]        = 32'h0000_038E;
    mask_model[REG_CAL_EPS]          = 32'h00FF_FFFF;
    reset_model[REG_CAL_EPS]         = 32'h000B_0001;
    mask_model[REG_CAL_VAR_THR]      = 32'h00FF_FFFF;
    reset_model[REG_CAL_VAR_THR]     = 32'h00EB_0001;
    mask_model[REG_CAL_STEP]         = 32'h7FFF_FFFF;
    reset_model[REG_CAL_STEP]        = 32'h038E_0004;
    mask_model[REG_CAL_ALAT]         = 32'h0000_FFFF;
    reset_model[REG_CAL_ALAT]        = 32'h0000_0200;
    for (int s = 0; s < S; s++) begin
      for (int f = 0; f < 7; f++) begin
        mask_model[REG_SENSOR_BASE+REG_SENSOR_STRIDE*s+4*f]  = 32'h0000_FFFF;
        reset_model[REG_SENSOR_BASE+REG_SENSOR_STRIDE*s+4*f] = 32'h0;
      end
    end
  endtask

  // Offsets of the shadow registers in a queue, to walk with time-consuming steps
  function automatic queue_of_int map_offsets();
    queue_of_int keys;
    foreach (mask_model[offset]) keys.push_back(offset);
    return keys;
  endfunction

  task automatic reset_models();
    foreach (reset_model[offset]) begin
      shadow_model[offset] = reset_model[offset];
      active_model[offset] = reset_model[offset];
    end
  endtask

  // One APB transfer, driven at falling edges, returning just after its completing edge
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    bit ready;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    ready   = 1'b0;
    while (!ready) begin
      ready = pready;
      rdata = prdata;
      err   = pslverr;
      if (!ready) @(negedge clk);
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  // Write a register and keep the shadow model in step
  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          err;
    logic [31:0] merged;
    apb(1'b1, addr, data, strb, rdata, err);
    if (shadow_model.exists(addr)) begin
      merged = shadow_model[addr];
      for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
      shadow_model[addr] = merged & mask_model[addr];
      check($sformatf("pslverr on write %h", addr), err, 0);
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    check($sformatf("pslverr on read %h", addr), err, 0);
  endtask

  task automatic expect_reg(input string what, input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    read_reg(addr, data);
    check($sformatf("%s (%h)", what, addr), data, want);
  endtask

  // Compare every active output with the active model
  task automatic check_active(input string where);
    logic [31:0] mode;
    mode = active_model[REG_MODE];
    check({where, " FIT3D"}, reg_mode_3d, mode[MODE_FIT3D]);
    check({where, " UNFOLD"}, reg_unfold_en, mode[MODE_UNFOLD]);
    check({where, " EARLY_STOP"}, reg_early_stop_en, mode[MODE_EARLY_STOP]);
    check({where, " PRIOR_VALID"}, reg_prior_valid, mode[MODE_PRIOR_VALID]);
    check({where, " SENSOR_COUNT"}, reg_sensor_count, mode[6:4]);
    check({where, " ALIAS_K"}, reg_alias_k, mode[9:8]);
    check({where, " BUDGET"}, reg_budget, active_model[REG_BUDGET][8:0]);
    check({where, " SEED"}, reg_seed, active_model[REG_SEED]);
    check({where, " DESC_ADDR"}, reg_desc_addr, {
          active_model[REG_DESC_ADDR_HI][7:0], active_model[REG_DESC_ADDR_LO]});
    check({where, " EGO_ADDR"}, reg_ego_addr, {
          active_model[REG_EGO_ADDR_HI][7:0], active_model[REG_EGO_ADDR_LO]});
    check({where, " RANGE_MIN"}, reg_range_min, active_model[REG_GATE_RANGE][15:0]);
    check({where, " RANGE_MAX"}, reg_range_max, active_model[REG_GATE_RANGE][31:16]);
    check({where, " SNR_MIN"}, reg_snr_min, active_model[REG_GATE_SNR][15:0]);
    check({where, " ELEV_MAX"}, reg_elev_max, active_model[REG_GATE_ELEV][15:0]);
    check({where, " T"}, reg_inlier_thr, active_model[REG_INLIER_THR][13:0]);
    check({where, " T_MOVE"}, reg_move_thr, active_model[REG_MOVE_THR][13:0]);
    check({where, " SPREAD_COS"}, reg_spread_cos, active_model[REG_SPREAD_COS][17:0]);
    check({where, " COND_THR"}, reg_cond_thr, active_model[REG_COND_THR][15:0]);
    check({where, " AZ_SPAN_MIN"}, reg_az_span_min, active_model[REG_SPAN_MIN][5:0]);
    check({where, " EL_SPAN_MIN"}, reg_el_span_min, active_model[REG_SPAN_MIN][13:8]);
    check({where, " PRIOR_SPEED"}, reg_prior_speed, active_model[REG_PRIOR_SPEED][19:0]);
    check({where, " PRIOR_YAW"}, reg_prior_yaw, active_model[REG_PRIOR_YAW][19:0]);
    check({where, " ENVELOPE"}, reg_envelope, active_model[REG_ENVELOPE][19:0]);
    check({where, " ALIAS_STEP"}, reg_alias_step, active_model[REG_ALIAS_STEP][15:0]);
    check({where, " PRIOR_REJECT"}, reg_prior_reject, active_model[REG_CONSENSUS][7:0]);
    check({where, " LOW_CONS"}, reg_low_cons, active_model[REG_CONSENSUS][15:8]);
    check({where, " MIN_INLIERS"}, reg_min_inliers, active_model[REG_MIN_INLIERS][12:0]);
    check({where, " NOISE_VAR"}, reg_noise_var, active_model[REG_NOISE_VAR][15:0]);
    check({where, " HUBER"}, reg_huber, active_model[REG_HUBER][13:0]);
    check({where, " ALPHA_SHIFT"}, reg_alpha_shift, active_model[REG_MONITOR][3:0]);
    check({where, " MIN_SPEED"}, reg_min_speed, active_model[REG_MONITOR][31:16]);
    check({where, " MONITOR_THR"}, reg_monitor_thr, active_model[REG_MONITOR_THR][15:0]);
    check({where, " KF_EN"}, reg_kf_en, active_model[REG_KF_CTRL][0]);
    check({where, " OUT_EN"}, reg_kf_out_en, active_model[REG_KF_CTRL][1]);
    check({where, " REJECT_MAX"}, reg_kf_reject_max, active_model[REG_KF_CTRL][11:8]);
    check({where, " KF_FRAME_TIME"}, reg_kf_frame_time, active_model[REG_KF_FRAME_TIME]);
    check({where, " KF_REC_ADDR"}, reg_kf_rec_addr, {
          active_model[REG_KF_REC_ADDR_HI][7:0], active_model[REG_KF_REC_ADDR_LO]});
    check({where, " KF_TICK"}, reg_kf_tick, active_model[REG_KF_TICK]);
    check({where, " KF_GAP"}, reg_kf_gap, active_model[REG_KF_GAP]);
    check({where, " KF_TIMEOUT"}, reg_kf_timeout, active_model[REG_KF_TIMEOUT]);
    check({where, " KF_GATE"}, reg_kf_gate, active_model[REG_KF_GATE][23:0]);
    check({where, " KF_Q_ACC"}, reg_kf_q_acc, active_model[REG_KF_Q_ACC][23:0]);
    check({where, " KF_Q_ATT"}, reg_kf_q_att, active_model[REG_KF_Q_ATT][23:0]);
    check({where, " KF_Q_ABIAS"}, reg_kf_q_abias, active_model[REG_KF_Q_ABIAS][23:0]);
    check({where, " KF_Q_GBIAS"}, reg_kf_q_gbias, active_model[REG_KF_Q_GBIAS][23:0]);
    check({where, " KF_R_GYRO"}, reg_kf_r_gyro, active_model[REG_KF_R_GYRO][23:0]);
    check({where, " KF_R_VZ"}, reg_kf_r_vz, active_model[REG_KF_R_VZ][23:0]);
    check({where, " KF_P0_VEL"}, reg_kf_p0_vel, active_model[REG_KF_P0_VEL][23:0]);
    check({where, " KF_P0_ATT"}, reg_kf_p0_att, active_model[REG_KF_P0_ATT][23:0]);
    check({where, " KF_P0_ABIAS"}, reg_kf_p0_abias, active_model[REG_KF_P0_ABIAS][23:0]);
    check({where, " KF_P0_GBIAS"}, reg_kf_p0_gbias, active_model[REG_KF_P0_GBIAS][23:0]);
    check({where, " KF_ATT_INIT"}, reg_kf_att_init, active_model[REG_KF_ATT_INIT]);
    check({where, " CAL_CTRL"}, reg_cal_ctrl, active_model[REG_CAL_CTRL]);
    check({where, " CAL_REC_ADDR"}, reg_cal_rec_addr, {
          active_model[REG_CAL_REC_ADDR_HI][7:0], active_model[REG_CAL_REC_ADDR_LO]});
    check({where, " CAL_SIGMA"}, reg_cal_sigma, active_model[REG_CAL_SIGMA][23:0]);
    check({where, " CAL_GATE"}, reg_cal_gate, active_model[REG_CAL_GATE][15:0]);
    check({where, " CAL_EPS"}, reg_cal_eps, active_model[REG_CAL_EPS][23:0]);
    check({where, " CAL_VAR_THR"}, reg_cal_var_thr, active_model[REG_CAL_VAR_THR][23:0]);
    check({where, " CAL_STEP"}, reg_cal_step, active_model[REG_CAL_STEP]);
    check({where, " CAL_ALAT"}, reg_cal_alat, active_model[REG_CAL_ALAT][15:0]);
    for (int s = 0; s < S; s++) begin
      int base;
      base = REG_SENSOR_BASE + REG_SENSOR_STRIDE * s;
      check($sformatf("%s MOUNT_X %0d", where, s), reg_mount_x[16*s+:16],
            active_model[base+REG_S_MOUNT_X][15:0]);
      check($sformatf("%s MOUNT_Y %0d", where, s), reg_mount_y[16*s+:16],
            active_model[base+REG_S_MOUNT_Y][15:0]);
      check($sformatf("%s MOUNT_Z %0d", where, s), reg_mount_z[16*s+:16],
            active_model[base+REG_S_MOUNT_Z][15:0]);
      check($sformatf("%s MOUNT_YAW %0d", where, s), reg_mount_yaw[16*s+:16],
            active_model[base+REG_S_MOUNT_YAW][15:0]);
      check($sformatf("%s MOUNT_PITCH %0d", where, s), reg_mount_pitch[16*s+:16],
            active_model[base+REG_S_MOUNT_PITCH][15:0]);
      check($sformatf("%s MOUNT_ROLL %0d", where, s), reg_mount_roll[16*s+:16],
            active_model[base+REG_S_MOUNT_ROLL][15:0]);
      check($sformatf("%s VUNAMB %0d", where, s), reg_vunamb[16*s+:16],
            active_model[base+REG_S_VUNAMB][15:0]);
    end
  endtask

  // Draw the sensor results of the next frame
  task automatic draw_plan(input bit with_errors);
    for (int s = 0; s < S; s++) begin
      plan_flags[s]    = FLG_W'($urandom) & ~(8'h1 << FLG_WRITE_ERROR);
      plan_inliers[s]  = HEM_COUNT_W'($urandom);
      plan_accepted[s] = HEM_COUNT_W'($urandom);
      plan_hyps[s]     = HEM_BUDGET_W'($urandom_range(0, 256));
      plan_sets[s]     = HEM_SET_CAP_W'($urandom);
      plan_vel[s]      = {$urandom, $urandom};
      plan_az[s]       = HEM_SPAN_W'($urandom);
      plan_el[s]       = HEM_SPAN_W'($urandom);
      plan_wr_err[s]   = with_errors && ($urandom_range(0, 3) == 0);
    end
    plan_rd_err  = with_errors && ($urandom_range(0, 1) == 0);
    plan_ego_err = with_errors && ($urandom_range(0, 1) == 0);
    for (int s = 0; s < S; s++) begin
      plan_refined[s]    = 1'($urandom);
      plan_usable[s]     = plan_refined[s] && 1'($urandom);
      plan_rf_vel[s]     = {$urandom, $urandom};
      plan_rf_var[s]     = $urandom;
      plan_rf_inliers[s] = HEM_COUNT_W'($urandom);
      plan_rf_fixed[s]   = HEM_REF_STATES'($urandom);
      plan_rf_cov[s]     = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
    for (int i = 0; i < HEM_TWIST_STATES; i++) plan_twist[32*i+:32] = $urandom;
    for (int i = 0; i < HEM_TWIST_TRI; i++) plan_cov[32*i+:32] = $urandom;
    plan_status     = $urandom & 32'h001F_7703;
    plan_degenerate = 1'($urandom);
    plan_misaligned = S'($urandom);
    plan_fus_late   = 1'($urandom);
    plan_gnd        = 1'b0;
    plan_gnd_rec    = 1'b0;
    plan_gnd_err    = 1'b0;
    if (ground_frames) begin
      plan_gnd     = $urandom_range(0, 3) != 0;
      plan_gnd_rec = plan_gnd && $urandom_range(0, 3) != 0;
      plan_gnd_err = plan_gnd_rec && with_errors && $urandom_range(0, 1) == 0;
    end
    plan_vote_in = ($urandom_range(0, 2) == 0) ? '0 : S'($urandom);
    for (int s = 0; s < S; s++) plan_relist_err[s] = with_errors && ($urandom_range(0, 2) == 0);
  endtask

  // Build the ego record from the interface specification
  task automatic build_ego(input int frame_number);
    logic [31:0] word[EGO_WORDS];
    logic [7:0] flags[S];
    for (int w = 0; w < EGO_WORDS; w++) word[w] = 32'h0;
    for (int s = 0; s < S; s++) begin
      flags[s] = 8'h0;
      if (s < plan_count) begin
        flags[s] = plan_flags[s] | (8'(plan_wr_err[s]) << FLG_WRITE_ERROR)
            | (8'(plan_misaligned[s] | plan_cal_misaligned[s]) << FLG_MOUNT_MISALIGN)
            | (8'(plan_vote[s] && plan_relist_err[s]) << FLG_READ_ERROR);
      end
    end
    word[0] = frame_number;
    for (int s = 0; s < plan_count; s++) word[1] |= {24'h0, flags[s]};
    word[1] |= 32'(plan_degenerate);
    word[1] |= 32'(plan_gnd_err) << FLG_WRITE_ERROR;
    for (int i = 0; i < HEM_TWIST_STATES; i++) word[2+i] = plan_twist[32*i+:32];
    word[7] = plan_status;
    for (int i = 0; i < HEM_TWIST_TRI; i++) word[8+i] = plan_cov[32*i+:32];
    for (int s = 0; s < plan_count; s++) begin
      word[23+s/2] |= 32'(plan_inliers[s]) << (16 * (s % 2));
      word[26+s/4] |= 32'(flags[s]) << (8 * (s % 4));
      word[28+s/2] |= 32'(plan_hyps[s]) << (16 * (s % 2));
    end
    for (int w = 0; w < EGO_WORDS; w++) ego_expected[32*w+:32] = word[w];
  endtask

  // Pulse a stub signal for one cycle, changed at falling edges
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Refiner outputs outside their valid window
  task automatic scramble_refiner();
    ref_sensor  = HEM_SENSOR_W'($urandom);
    ref_refined = 1'($urandom);
    ref_usable  = 1'($urandom);
    ref_vel     = {$urandom, $urandom};
    ref_var     = $urandom;
    ref_inliers = HEM_COUNT_W'($urandom);
    ref_fixed   = HEM_REF_STATES'($urandom);
    ref_cov     = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endtask

  // Fusion outputs before their valid window
  task automatic scramble_fusion();
    for (int i = 0; i < HEM_TWIST_STATES; i++) fus_twist[32*i+:32] = $urandom;
    for (int i = 0; i < HEM_TWIST_TRI; i++) fus_cov[32*i+:32] = $urandom;
    fus_status     = $urandom;
    fus_degenerate = 1'($urandom);
    fus_misaligned = S'($urandom);
  endtask

  // Hand over the vote set after the last refinement
  task automatic pulse_vote();
    fus_vote_valid = 1'b1;
    fus_vote_out   = plan_vote;
    @(negedge clk);
    fus_vote_valid = 1'b0;
  endtask

  // End a list load. The read error flag of a first read is drawn at random without its counter
  // pulse, because the hypothesis controller reports that error and the frame controller must not.
  task automatic end_load(input int s, input bit relabel, input bit rd_err);
    dma_load_end     = 1'b1;
    dma_load_sensor  = HEM_SENSOR_W'(s);
    dma_load_relabel = relabel;
    dma_load_rd_err  = rd_err;
    if (rd_err && relabel) dma_err_rresp_inc = 1'b1;
    @(negedge clk);
    dma_load_end      = 1'b0;
    dma_load_rd_err   = 1'($urandom);
    dma_load_sensor   = HEM_SENSOR_W'($urandom);
    dma_load_relabel  = 1'($urandom);
    dma_err_rresp_inc = 1'b0;
  endtask

  // Hand over the fusion results with fus_done, and move the yaw read-outs
  task automatic pulse_fusion();
    fus_done       = 1'b1;
    fus_twist      = plan_twist;
    fus_cov        = plan_cov;
    fus_status     = plan_status;
    fus_degenerate = plan_degenerate;
    fus_misaligned = plan_misaligned;
    fus_yaw_err    = {$urandom, $urandom, $urandom};
    @(negedge clk);
    fus_done = 1'b0;
  endtask

  // Run the other units of one frame
  task automatic run_frame_stub();
    int ego_before;
    do @(negedge clk); while (!frm_setup_start);
    gnd_active = plan_gnd;
    gnd_rec_en = plan_gnd_rec;
    cal_misaligned = plan_cal_misaligned;
    plan_count = reg_sensor_count;
    plan_fit3d = reg_mode_3d;
    plan_vote  = plan_vote_in & S'((1 << plan_count) - 1);
    ego_before = ego_requests;
    build_ego(frames_done + 1);

    // Mount matrices
    wait_cycles($urandom_range(20, 300));
    dcu_setup_done = 1'b1;
    @(negedge clk);
    dcu_setup_done = 1'b0;

    // Descriptor read
    do @(negedge clk); while (!frm_desc_start);
    wait_cycles($urandom_range(1, 6));
    dma_desc_ar_done = 1'b1;
    ar_cycle = cyc;
    @(negedge clk);
    dma_desc_ar_done = 1'b0;
    wait_cycles($urandom_range(1, 10));
    dma_desc_done = 1'b1;
    if (plan_rd_err) dma_err_rresp_inc = 1'b1;
    @(negedge clk);
    dma_desc_done = 1'b0;
    dma_err_rresp_inc = 1'b0;

    // Fusion results stay unknown until fus_done
    scramble_fusion();

    // Sensors in order
    for (int s = 0; s < plan_count; s++) begin
      wait_cycles($urandom_range(1, 4));
      end_load(s, 1'b0, 1'($urandom));
      wait_cycles($urandom_range(1, 4));
      ref_done    = 1'b1;
      ref_sensor  = HEM_SENSOR_W'(s);
      ref_refined = plan_refined[s];
      ref_usable  = plan_usable[s];
      ref_vel     = plan_rf_vel[s];
      ref_var     = plan_rf_var[s];
      ref_inliers = plan_rf_inliers[s];
      ref_fixed   = plan_rf_fixed[s];
      ref_cov     = plan_rf_cov[s];
      @(negedge clk);
      ref_done = 1'b0;
      scramble_refiner();
      if (s == plan_count - 1) begin
        wait_cycles($urandom_range(0, 3));
        pulse_vote();
      end
      if (s == plan_count - 1 && !plan_fus_late) begin
        wait_cycles($urandom_range(0, 6));
        pulse_fusion();
      end
      wait_cycles($urandom_range(1, 8));
      hyp_res_valid    = 1'b1;
      hyp_res_sensor   = HEM_SENSOR_W'(s);
      hyp_res_flags    = plan_flags[s];
      hyp_res_inliers  = plan_inliers[s];
      hyp_res_accepted = plan_accepted[s];
      hyp_res_hyps     = plan_hyps[s];
      hyp_res_sets     = plan_sets[s];
      hyp_res_vel      = plan_vel[s];
      hyp_res_az_span  = plan_az[s];
      hyp_res_el_span  = plan_el[s];
      @(negedge clk);
      hyp_res_valid = 1'b0;
      hyp_res_flags = '0;
      wait_cycles($urandom_range(1, 4));
      dma_wr_idle = 1'b0;
      wait_cycles($urandom_range(1, 6));
      lab_done = 1'b1;
      @(negedge clk);
      lab_done = 1'b0;
      wait_cycles($urandom_range(0, 6));
      if (plan_wr_err[s]) begin
        dma_bresp_err     = 1'b1;
        dma_bresp_sensor  = HEM_SENSOR_W'(s);
        dma_err_bresp_inc = 1'b1;
        @(negedge clk);
        dma_bresp_err     = 1'b0;
        dma_err_bresp_inc = 1'b0;
      end
      wait_cycles($urandom_range(0, 6));
      dma_wr_idle = 1'b1;
    end

    // Second reads and labels of the sensors left out by the vote
    for (int s = 0; s < plan_count; s++) begin
      if (!plan_vote[s]) continue;
      repeat ($urandom_range(1, 8)) begin
        @(negedge clk);
        check("no ego record before the relabel passes", frm_ego_valid, 0);
      end
      end_load(s, 1'b1, plan_relist_err[s]);
      wait_cycles($urandom_range(1, 4));
      dma_wr_idle = plan_relist_err[s];
      wait_cycles($urandom_range(1, 6));
      check("no ego record before the relabel labels", frm_ego_valid, 0);
      lab_done = 1'b1;
      @(negedge clk);
      lab_done = 1'b0;
      wait_cycles($urandom_range(0, 6));
      dma_wr_idle = 1'b1;
    end

    // The fused job and the ground record hold the ego record back in a ground frame
    if (plan_gnd) begin
      repeat ($urandom_range(2, 30)) begin
        @(negedge clk);
        check("no ego record before the fused job", frm_ego_valid, 0);
      end
      gnd_fused_done = 1'b1;
      @(negedge clk);
      gnd_fused_done = 1'b0;
      if (plan_gnd_rec) begin
        repeat ($urandom_range(2, 30)) begin
          @(negedge clk);
          check("no ego record before the ground record response", frm_ego_valid, 0);
        end
        dma_gnd_bresp = 1'b1;
        if (plan_gnd_err) begin
          dma_bresp_err     = 1'b1;
          dma_bresp_ground  = 1'b1;
          dma_bresp_sensor  = HEM_SENSOR_W'($urandom);
          dma_err_bresp_inc = 1'b1;
        end
        @(negedge clk);
        dma_gnd_bresp     = 1'b0;
        dma_bresp_err     = 1'b0;
        dma_bresp_ground  = 1'b0;
        dma_err_bresp_inc = 1'b0;
      end
    end

    // A late fus_done holds the ego record back
    if (plan_fus_late) begin
      repeat ($urandom_range(2, 30)) begin
        @(negedge clk);
        check("no ego record before fus_done", frm_ego_valid, 0);
      end
      pulse_fusion();
    end

    // Ego record
    while (ego_requests == ego_before) @(negedge clk);
    check("one ego record request", ego_requests, ego_before + 1);
    ego_seen = 1'b1;
    check("ego record", frm_ego_data == ego_expected, 1);
    if (frm_ego_data != ego_expected) begin
      for (int w = 0; w < EGO_WORDS; w++) begin
        if (frm_ego_data[32*w+:32] !== ego_expected[32*w+:32]) begin
          $display("  ego word %0d: got %h, expected %h", w, frm_ego_data[32*w+:32],
                   ego_expected[32*w+:32]);
        end
      end
    end
    if (!plan_manual_ego) begin
      repeat ($urandom_range(
          1, 12
      )) begin
        @(negedge clk);
        check("ego record held", frm_ego_data == ego_expected, 1);
      end
      dma_ego_done = 1'b1;
      if (plan_ego_err) begin
        dma_bresp_err     = 1'b1;
        dma_bresp_ego     = 1'b1;
        dma_err_bresp_inc = 1'b1;
      end
      @(negedge clk);
      dma_ego_done      = 1'b0;
      dma_bresp_err     = 1'b0;
      dma_bresp_ego     = 1'b0;
      dma_err_bresp_inc = 1'b0;
    end
    while (!frm_done) @(negedge clk);
    done_cycle = cyc;
    frames_done++;
  endtask

  // Start a frame and let the stubs run it to the end
  task automatic run_frame(input string name, input bit with_errors);
    logic [31:0] data;
    int          commits_before;
    bit          any_error;
    commits_before = commits;
    draw_plan(with_errors);
    plan_manual_ego = 1'b0;
    fork
      run_frame_stub();
      begin
        write_reg(REG_CTRL, 32'h1);
        repeat (3) @(posedge clk);
        check({name, " commit"}, commits, commits_before + 1);
        active_model = shadow_model;
        expect_reg({name, " RF_STAT cleared by START"},
                   REG_REFINED_BASE + REG_REFINED_STRIDE * $urandom_range(0, S - 1) + REG_RF_STAT, 0);
      end
    join
    @(posedge clk);
    expect_reg({name, " FRAME_COUNT"}, REG_FRAME_COUNT, frames_done);
    expect_reg({name, " FRAME_CYCLES"}, REG_FRAME_CYCLES, done_cycle - ar_cycle);
    read_reg(REG_STATUS, data);
    check({name, " STATUS.BUSY"}, data[STATUS_BUSY], 0);
    any_error = plan_rd_err || plan_ego_err || plan_gnd_err;
    for (int s = 0; s < plan_count; s++) any_error |= plan_wr_err[s] || (plan_vote[s] && plan_relist_err[s]);
    check({name, " STATUS.AXI_ERR"}, data[STATUS_AXI_ERR], any_error);
    check_results(name);
    check_active({name, " active"});
  endtask

  // Compare the read-outs with the plan
  task automatic check_results(input string name);
    for (int s = 0; s < S; s++) begin
      int          base;
      logic [31:0] vx;
      logic [31:0] vy;
      logic [31:0] vz;
      logic [ 7:0] flags;
      bit          on;
      on    = s < plan_count;
      base  = REG_RESULT_BASE + REG_RESULT_STRIDE * s;
      flags = on ? plan_flags[s] | (8'(plan_wr_err[s]) << FLG_WRITE_ERROR)
          | (8'(plan_misaligned[s] | plan_cal_misaligned[s]) << FLG_MOUNT_MISALIGN)
          | (8'(plan_vote[s] && plan_relist_err[s]) << FLG_READ_ERROR) : 8'h0;
      vx    = on ? 32'(signed'(plan_vel[s][19:0])) : 0;
      vy    = on ? 32'(signed'(plan_vel[s][39:20])) : 0;
      vz    = on ? 32'(signed'(plan_vel[s][59:40])) : 0;
      expect_reg($sformatf("%s R_VX %0d", name, s), base + REG_R_VX, vx);
      expect_reg($sformatf("%s R_VY %0d", name, s), base + REG_R_VY, vy);
      expect_reg($sformatf("%s R_VZ %0d", name, s), base + REG_R_VZ, vz);
      expect_reg($sformatf("%s R_FIT %0d", name, s), base + REG_R_FIT,
                 on ? {7'b0, plan_hyps[s], 3'b0, plan_inliers[s]} : 0);
      expect_reg($sformatf("%s R_SETS %0d", name, s), base + REG_R_SETS,
                 on ? {8'b0, flags, 5'b0, plan_sets[s]} : 0);
      expect_reg($sformatf("%s R_SPAN %0d", name, s), base + REG_R_SPAN,
                 on ? {3'b0, plan_accepted[s], 2'b0, plan_el[s], 2'b0, plan_az[s]} : 0);
      expect_reg($sformatf("%s R_YAW_ERR %0d", name, s), base + REG_R_YAW_ERR,
                 32'(signed'(fus_yaw_err[16*s+:16])));
      check_refined(name, s, on);
    end
  endtask

  // Compare the refined read-outs of a sensor with the plan
  task automatic check_refined(input string name, input int s, input bit on);
    int          base;
    logic [31:0] stat;
    base = REG_REFINED_BASE + REG_REFINED_STRIDE * s;
    stat = 32'h0;
    if (on) begin
      stat[12:0]  = plan_rf_inliers[s];
      stat[18:16] = plan_rf_fixed[s];
      stat[24]    = plan_refined[s];
      stat[25]    = plan_usable[s];
    end
    expect_reg($sformatf("%s RF_VX %0d", name, s), base + REG_RF_VX,
               on ? 32'(signed'(plan_rf_vel[s][19:0])) : 0);
    expect_reg($sformatf("%s RF_VY %0d", name, s), base + REG_RF_VY,
               on ? 32'(signed'(plan_rf_vel[s][39:20])) : 0);
    expect_reg($sformatf("%s RF_VZ %0d", name, s), base + REG_RF_VZ,
               on ? 32'(signed'(plan_rf_vel[s][59:40])) : 0);
    expect_reg($sformatf("%s RF_VAR %0d", name, s), base + REG_RF_VAR, on ? plan_rf_var[s] : 0);
    expect_reg($sformatf("%s RF_STAT %0d", name, s), base + REG_RF_STAT, stat);
    for (int i = 0; i < REG_RF_COV_WORDS; i++) begin
      expect_reg($sformatf("%s RF_COV %0d word %0d", name, s, i), base + REG_RF_COV + 4 * i,
                 on ? plan_rf_cov[s][32*i+:32] : 0);
    end
  endtask

  // Reset the block and the models
  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    check("pready low in reset", pready, 0);
    check("irq low in reset", irq, 0);
    reset_models();
    frames_done = 0;
    rst_n <= 1'b1;
  endtask

  // Reset values of every mapped register
  task automatic test_reset_values();
    int offsets[$];
    expect_reg("ID", REG_ID, HEM_ID_GROUND);
    expect_reg("CTRL", REG_CTRL, 0);
    expect_reg("STATUS", REG_STATUS, 0);
    expect_reg("IRQ_STATUS", REG_IRQ_STATUS, 0);
    expect_reg("IRQ_ENABLE", REG_IRQ_ENABLE, 0);
    expect_reg("FRAME_COUNT", REG_FRAME_COUNT, 0);
    expect_reg("FRAME_CYCLES", REG_FRAME_CYCLES, 0);
    offsets = map_offsets();
    for (int i = 0; i < offsets.size(); i++)
      expect_reg("reset value", 12'(offsets[i]), reset_model[offsets[i]]);
    for (int i = 0; i < 5; i++) expect_reg("counter reset", REG_ERR_BUSY + 4 * i, 0);
    for (int i = 0; i < HEM_KF_COUNTERS; i++) expect_reg("filter counter reset", REG_KF_SAMPLES + 4 * i, 0);
    expect_reg("DROP_INVALID", REG_DROP_INVALID, ing_drop_invalid);
    expect_reg("DROP_RANGE", REG_DROP_RANGE, ing_drop_range);
    expect_reg("DROP_SNR", REG_DROP_SNR, ing_drop_snr);
    expect_reg("DROP_ELEV", REG_DROP_ELEV, ing_drop_elev);
    for (int s = 0; s < S; s++) begin
      for (int f = 0; f < 6; f++) begin
        expect_reg("read-out reset", REG_RESULT_BASE + REG_RESULT_STRIDE * s + 4 * f, 0);
      end
      expect_reg("R_YAW_ERR follows fusion", REG_RESULT_BASE + REG_RESULT_STRIDE * s + REG_R_YAW_ERR,
                 32'(signed'(fus_yaw_err[16*s+:16])));
      for (int f = 0; f < 5 + REG_RF_COV_WORDS; f++) begin
        expect_reg("refined read-out reset", REG_REFINED_BASE + REG_REFINED_STRIDE * s + 4 * f, 0);
      end
    end
    check_active("reset");
  endtask

  // Random writes with random strobes, read back
  task automatic test_read_write();
    int          offsets[$];
    logic [31:0] data;
    offsets = map_offsets();
    repeat (600) begin
      int offset;
      offset = offsets[$urandom_range(0, offsets.size()-1)];
      write_reg(12'(offset), $urandom, 4'($urandom));
      offset = offsets[$urandom_range(0, offsets.size()-1)];
      expect_reg("read back", 12'(offset), shadow_model[offset]);
    end
    for (int i = 0; i < offsets.size(); i++)
      expect_reg("read back all", 12'(offsets[i]), shadow_model[offsets[i]]);
    check_active("after shadow writes");
  endtask

  // Error responses
  task automatic test_slave_errors();
    logic [11:0] unmapped  [$];
    logic [11:0] read_only [$];
    logic [31:0] data;
    logic [31:0] old_value;
    bit          err;
    unmapped = '{
        12'h01C,
        12'h020,
        12'h03C,
        12'h0A4,
        12'h0FC,
        12'h11C,
        12'h13C,
        12'h1BC,
        12'h1C0,
        12'h1FC,
        12'h214,
        12'h21C,
        12'h230,
        12'h2FC,
        12'h31C,
        12'h33C,
        12'h3BC,
        12'h3C0,
        12'h42C,
        12'h43C,
        12'h46C,
        12'h580,
        12'h5C0,
        12'h5FC,
        12'h64C,
        12'h6FC,
        12'h734,
        12'h738,
        12'h73C,
        12'h75C,
        12'h760,
        12'h6A8,
        12'h78C,
        12'h7FC,
        12'h81C,
        12'h83C,
        12'h8BC,
        12'h8C0,
        12'h8FC,
        12'h7A0,
        12'h9E8,
        12'h9FC,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], 32'h0, 4'h0, data, err);
      check($sformatf("pslverr read %h", unmapped[i]), err, 1);
      check($sformatf("prdata read %h", unmapped[i]), data, 0);
      apb(1'b1, unmapped[i], $urandom, 4'hF, data, err);
      check($sformatf("pslverr write %h", unmapped[i]), err, 1);
      check($sformatf("prdata write %h", unmapped[i]), data, 0);
    end
    read_only = '{
        REG_ID,
        REG_STATUS,
        REG_FRAME_COUNT,
        REG_FRAME_CYCLES,
        REG_DROP_INVALID,
        REG_DROP_RANGE,
        REG_DROP_SNR,
        REG_DROP_ELEV,
        REG_KF_STATUS,
        REG_CAL_STATUS
    };
    for (int w = 0; w < REG_KF_SNAP_WORDS; w++) read_only.push_back(REG_KF_SNAP_TIME + 4 * w);
    for (int s = 0; s < S; s++) begin
      for (int f = 0; f < REG_C_WORDS; f++) read_only.push_back(REG_CAL_BASE + REG_CAL_STRIDE * s + 4 * f);
    end
    for (int s = 0; s < S; s++) begin
      for (int f = 0; f < 7; f++) read_only.push_back(REG_RESULT_BASE + 32 * s + 4 * f);
      for (int f = 0; f < 5 + REG_RF_COV_WORDS; f++) begin
        read_only.push_back(REG_REFINED_BASE + REG_REFINED_STRIDE * s + 4 * f);
      end
    end
    foreach (read_only[i]) begin
      read_reg(read_only[i], old_value);
      apb(1'b1, read_only[i], ~old_value, 4'hF, data, err);
      check($sformatf("pslverr read-only %h", read_only[i]), err, 1);
      expect_reg("read-only unchanged", read_only[i], old_value);
    end

    // Bits 1:0 of the address are ignored
    write_reg(REG_SEED, 32'hA5A5_1234);
    apb(1'b0, REG_SEED | 12'h3, 32'h0, 4'h0, data, err);
    check("byte address ignored", data, 32'hA5A5_1234);
    check("byte address no error", err, 0);
  endtask

  // Run the vectors of the legality rules
  task automatic test_legality();
    int          file;
    int          count;
    int          vectors;
    logic [31:0] value          [LEGAL_FIELDS];
    int          legal;
    logic [11:0] fields         [LEGAL_FIELDS];
    logic [31:0] data;
    logic [31:0] config_errors;
    int          commits_before;
    fields = '{
        REG_MODE,
        REG_BUDGET,
        REG_DESC_ADDR_LO,
        REG_EGO_ADDR_LO,
        REG_INLIER_THR,
        REG_MOVE_THR,
        REG_MIN_INLIERS,
        REG_ALIAS_STEP,
        12'h118,
        12'h138,
        12'h158,
        12'h178,
        12'h198,
        12'h1B8
    };
    file = $fopen("legal_vectors.txt", "r");
    if (file == 0) begin
      failed++;
      $display("MISMATCH legal_vectors.txt is missing");
      return;
    end
    vectors = 0;
    read_reg(REG_ERR_CONFIG, config_errors);
    while (!$feof(
        file
    )) begin
      count = 0;
      for (int i = 0; i < LEGAL_FIELDS; i++) count += $fscanf(file, "%h", value[i]);
      count += $fscanf(file, "%d", legal);
      if (count != LEGAL_FIELDS + 1) break;
      vectors++;
      for (int i = 0; i < LEGAL_FIELDS; i++) write_reg(fields[i], value[i]);
      if (legal != 0) begin
        run_frame($sformatf("legal vector %0d", vectors), 1'b0);
        read_reg(REG_STATUS, data);
        check("CFG_ERR clear after accepted START", data[STATUS_CFG_ERR], 0);
      end else begin
        commits_before = commits;
        write_reg(REG_CTRL, 32'h1);
        repeat (4) @(posedge clk);
        check($sformatf("illegal vector %0d refused", vectors), commits, commits_before);
        config_errors++;
        expect_reg("ERR_CONFIG", REG_ERR_CONFIG, config_errors);
        read_reg(REG_STATUS, data);
        check("STATUS.CFG_ERR", data[STATUS_CFG_ERR], 1);
        read_reg(REG_IRQ_STATUS, data);
        check("IRQ START_ERR", data[IRQ_START_ERR], 1);
        write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_START_ERR);
        check_active("after refusal");
      end
    end
    $fclose(file);
    check("legality vectors read", vectors > 100, 1);
    $display("legality: %0d vectors", vectors);
  endtask

  // Load a legal configuration with the given sensor count
  task automatic load_legal(input int count);
    write_reg(REG_MODE, (count << MODE_COUNT_LSB) | 32'($urandom_range(0, 1)));
    write_reg(REG_BUDGET, $urandom_range(1, 256));
    write_reg(REG_DESC_ADDR_LO, $urandom & 32'hFFFF_FF80);
    write_reg(REG_EGO_ADDR_LO, $urandom & 32'hFFFF_FF80);
    write_reg(REG_INLIER_THR, 32'h80);
    write_reg(REG_MOVE_THR, 32'h100);
    write_reg(REG_MIN_INLIERS, 32'h8);
  endtask

  // Wrap reciprocals against the Python vectors
  task automatic test_reciprocals();
    int          file;
    int          count;
    int          lines;
    logic [15:0] vunamb[S];
    logic [27:0] recip [S];
    file = $fopen("recip_vectors.txt", "r");
    if (file == 0) begin
      failed++;
      $display("MISMATCH recip_vectors.txt is missing");
      return;
    end
    lines = 0;
    load_legal(S);
    write_reg(REG_MODE, S << MODE_COUNT_LSB);
    while (!$feof(
        file
    )) begin
      count = 0;
      for (int s = 0; s < S; s++) begin
        count += $fscanf(file, "%h", vunamb[s]);
        count += $fscanf(file, "%h", recip[s]);
      end
      if (count != 2 * S) break;
      lines++;
      for (int s = 0; s < S; s++) write_reg(REG_SENSOR_BASE + 32 * s + REG_S_VUNAMB, vunamb[s]);
      fork
        begin
          do @(negedge clk); while (!frm_desc_start);
          for (int s = 0; s < S; s++) begin
            check($sformatf("wrap reciprocal of %0d", vunamb[s]), frm_wrap_recip[28*s+:28],
                  recip[s]);
          end
        end
        run_frame($sformatf("reciprocal line %0d", lines), 1'b0);
      join
    end
    $fclose(file);
    check("reciprocal vectors read", lines > 10, 1);
    $display("reciprocals: %0d lines", lines);
  endtask

  // Shadow writes during a frame reach the units only at the next START
  task automatic test_shadow_active();
    int offsets[$];
    offsets = map_offsets();
    draw_plan(1'b0);
    plan_manual_ego = 1'b0;
    load_legal(3);
    fork
      run_frame_stub();
      begin
        write_reg(REG_CTRL, 32'h1);
        repeat (3) @(posedge clk);
        active_model = shadow_model;
        for (int i = 0; i < offsets.size(); i++) begin
          if (offsets[i] != REG_MODE) write_reg(12'(offsets[i]), $urandom);
        end
        write_reg(REG_MODE, 32'h0000_0352);
        check_active("during frame");
        for (int i = 0; i < offsets.size(); i++) begin
          expect_reg("shadow during frame", 12'(offsets[i]), shadow_model[offsets[i]]);
        end
      end
    join
    repeat (2) @(posedge clk);
    check_active("after frame");

    // Make the new shadow copy legal and commit it
    write_reg(REG_KF_CTRL, 32'h0000_0300);
    write_reg(REG_CAL_CTRL, 32'h0000_0800);
    write_reg(REG_MODE, 32'h0000_0050);
    write_reg(REG_MIN_INLIERS, 32'h8);
    write_reg(REG_MOVE_THR, 32'h3FFF);
    write_reg(REG_DESC_ADDR_LO, 32'h1000);
    write_reg(REG_EGO_ADDR_LO, 32'h2000);
    write_reg(REG_BUDGET, 32'h40);
    run_frame("after shadow writes", 1'b0);
  endtask

  // START while busy, and START in the frame-done cycle
  task automatic test_start_busy();
    logic [31:0] busy_errors;
    logic [31:0] data;
    int          commits_before;
    load_legal(2);
    read_reg(REG_ERR_BUSY, busy_errors);
    draw_plan(1'b0);
    plan_manual_ego = 1'b0;
    commits_before  = commits;
    fork
      run_frame_stub();
      begin
        write_reg(REG_CTRL, 32'h1);
        repeat (3) @(posedge clk);
        active_model = shadow_model;
        write_reg(REG_CTRL, 32'h1);
        write_reg(REG_BUDGET, 32'h0);
        write_reg(REG_CTRL, 32'h1);
        write_reg(REG_CTRL, 32'h0);
        write_reg(REG_CTRL, 32'h1, 4'hE);
        repeat (3) @(posedge clk);
        read_reg(REG_STATUS, data);
        check("BUSY while running", data[STATUS_BUSY], 1);
        check("BUSY_ERR", data[STATUS_BUSY_ERR], 1);
        check("no CFG_ERR while busy", data[STATUS_CFG_ERR], 0);
        expect_reg("ERR_BUSY", REG_ERR_BUSY, busy_errors + 2);
      end
    join
    check("one commit for busy STARTs", commits, commits_before + 1);
    write_reg(REG_BUDGET, 32'h10);

    // START that meets frame done
    draw_plan(1'b0);
    plan_manual_ego = 1'b1;
    commits_before  = commits;
    fork
      run_frame_stub();
      begin
        write_reg(REG_CTRL, 32'h1);
        repeat (3) @(posedge clk);
        active_model = shadow_model;
        do @(posedge clk); while (!frm_ego_valid);
        repeat (2) @(posedge clk);

        // The START pulses two cycles after the setup phase and frame done one cycle
        // after the ego response, so the response goes with the access phase
        psel    <= 1'b1;
        penable <= 1'b0;
        pwrite  <= 1'b1;
        paddr   <= REG_CTRL;
        pwdata  <= 32'h1;
        pstrb   <= 4'hF;
        @(posedge clk);
        penable      <= 1'b1;
        dma_ego_done <= 1'b1;
        @(posedge clk);
        psel         <= 1'b0;
        penable      <= 1'b0;
        dma_ego_done <= 1'b0;
        @(posedge clk);
        check("START meets frame done", reg_start && frm_done, 1);
      end
    join
    repeat (4) @(posedge clk);
    check("START in frame-done cycle ignored", commits, commits_before + 1);
    expect_reg("ERR_BUSY after frame-done START", REG_ERR_BUSY, busy_errors + 3);
    read_reg(REG_STATUS, data);
    check("idle after frame-done START", data[STATUS_BUSY], 0);
    expect_reg("FRAME_COUNT after frame-done START", REG_FRAME_COUNT, frames_done);
    plan_manual_ego = 1'b0;

    // The next accepted START clears the error bits
    run_frame("after busy STARTs", 1'b0);
    read_reg(REG_STATUS, data);
    check("BUSY_ERR cleared by START", data[STATUS_BUSY_ERR], 0);
  endtask

  // START with its access phase in the frame-done cycle (delta 0) or one cycle later (delta 1)
  task automatic start_near_done(input int delta);
    logic [31:0] busy_errors;
    logic [31:0] data;
    int          commits_before;
    string       name;
    name = $sformatf("START %0d cycles from frame done", delta);
    read_reg(REG_ERR_BUSY, busy_errors);
    write_reg(REG_IRQ_STATUS, 32'h7);
    draw_plan(1'b0);
    plan_manual_ego = 1'b1;
    commits_before  = commits;
    fork
      begin
        run_frame_stub();

        // Run the frame that an accepted START begins
        if (delta != 0) begin
          plan_manual_ego = 1'b0;
          draw_plan(1'b0);
          run_frame_stub();
        end
      end
      begin
        write_reg(REG_CTRL, 32'h1);
        repeat (3) @(posedge clk);
        active_model = shadow_model;
        do @(posedge clk); while (!frm_ego_valid);
        @(posedge clk);

        // Frame done follows the ego response by one cycle
        if (delta != 0) begin
          dma_ego_done <= 1'b1;
          @(posedge clk);
          dma_ego_done <= 1'b0;
        end
        psel    <= 1'b1;
        penable <= 1'b0;
        pwrite  <= 1'b1;
        paddr   <= REG_CTRL;
        pwdata  <= 32'h1;
        pstrb   <= 4'hF;
        if (delta == 0) dma_ego_done <= 1'b1;
        @(negedge clk);
        if (delta != 0) check({name, ": frame done in the setup phase"}, frm_done, 1);
        @(posedge clk);
        penable      <= 1'b1;
        dma_ego_done <= 1'b0;
        @(negedge clk);
        check({name, ": access phase placed"}, pready && frm_done == (delta == 0), 1);
        @(posedge clk);
        psel    <= 1'b0;
        penable <= 1'b0;
        pwrite  <= 1'b0;

        // The access right after the CTRL write shows the outcome
        read_reg(REG_STATUS, data);
        check({name, ": STATUS.BUSY"}, data[STATUS_BUSY], delta != 0);
        check({name, ": STATUS.BUSY_ERR"}, data[STATUS_BUSY_ERR], delta == 0);
      end
    join
    plan_manual_ego = 1'b0;
    repeat (4) @(posedge clk);
    check({name, ": commits"}, commits, commits_before + 1 + (delta != 0));
    expect_reg({name, ": ERR_BUSY"}, REG_ERR_BUSY, busy_errors + (delta == 0));
    read_reg(REG_IRQ_STATUS, data);
    check({name, ": IRQ_STATUS.START_ERR"}, data[IRQ_START_ERR], delta == 0);
    read_reg(REG_STATUS, data);
    check({name, ": idle at the end"}, data[STATUS_BUSY], 0);
    check({name, ": STATUS.BUSY_ERR at the end"}, data[STATUS_BUSY_ERR], delta == 0);
    expect_reg({name, ": FRAME_COUNT"}, REG_FRAME_COUNT, frames_done);
    if (delta != 0) check_results(name);
  endtask

  // START against frame done, either side of the frame-done cycle
  task automatic test_start_at_done();
    load_legal(3);
    start_near_done(0);
    start_near_done(1);
  endtask

  // Pulse one filter counter's increment for a cycle
  task automatic pulse_kf_counter(input int index);
    @(negedge clk);
    kf_cnt_inc[index] = 1'b1;
    @(negedge clk);
    kf_cnt_inc[index] = 1'b0;
  endtask

  // Filter counters: one increment each, clear on any write, write wins, saturation
  task automatic test_filter_counters();
    logic [31:0] data;
    for (int i = 0; i < HEM_KF_COUNTERS; i++) begin
      write_reg(REG_KF_SAMPLES + 4 * i, $urandom, 4'($urandom));
      expect_reg("filter counter cleared by any write", REG_KF_SAMPLES + 4 * i, 0);
    end
    for (int i = 0; i < HEM_KF_COUNTERS; i++) repeat (i + 1) pulse_kf_counter(i);
    @(posedge clk);
    for (int i = 0; i < HEM_KF_COUNTERS; i++) begin
      expect_reg($sformatf("filter counter %0d counts its own pulses", i), REG_KF_SAMPLES + 4 * i, i + 1);
    end

    // All counters in one cycle
    @(negedge clk);
    kf_cnt_inc = '1;
    @(negedge clk);
    kf_cnt_inc = '0;
    @(posedge clk);
    for (int i = 0; i < HEM_KF_COUNTERS; i++) begin
      expect_reg("filter counters count together", REG_KF_SAMPLES + 4 * i, i + 2);
    end

    // Increment in the access cycle of a clearing write
    for (int i = 0; i < HEM_KF_COUNTERS; i++) begin
      @(posedge clk);
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b1;
      paddr   <= REG_KF_SAMPLES + 4 * i;
      pwdata  <= $urandom;
      pstrb   <= 4'($urandom);
      @(posedge clk);
      penable    <= 1'b1;
      kf_cnt_inc <= '1;
      @(posedge clk);
      psel       <= 1'b0;
      penable    <= 1'b0;
      kf_cnt_inc <= '0;
      @(posedge clk);
      expect_reg($sformatf("filter counter %0d: write wins over increment", i), REG_KF_SAMPLES + 4 * i, 0);
      if (i + 1 < HEM_KF_COUNTERS) begin
        read_reg(REG_KF_SAMPLES + 4 * (i + 1), data);
        check("neighbour counter still counts", data > 32'd1, 1);
      end
    end

    // Saturation from one below the maximum, through the increments
    for (int i = 0; i < HEM_KF_COUNTERS; i++) begin
      write_reg(REG_KF_SAMPLES + 4 * i, 0);
      @(negedge clk);
      case (i)
        0: u_regs.u_kf.g_cnt[0].u_count.count = 32'hFFFF_FFFE;
        1: u_regs.u_kf.g_cnt[1].u_count.count = 32'hFFFF_FFFE;
        2: u_regs.u_kf.g_cnt[2].u_count.count = 32'hFFFF_FFFE;
        3: u_regs.u_kf.g_cnt[3].u_count.count = 32'hFFFF_FFFE;
        4: u_regs.u_kf.g_cnt[4].u_count.count = 32'hFFFF_FFFE;
        5: u_regs.u_kf.g_cnt[5].u_count.count = 32'hFFFF_FFFE;
        6: u_regs.u_kf.g_cnt[6].u_count.count = 32'hFFFF_FFFE;
        7: u_regs.u_kf.g_cnt[7].u_count.count = 32'hFFFF_FFFE;
        8: u_regs.u_kf.g_cnt[8].u_count.count = 32'hFFFF_FFFE;
        9: u_regs.u_kf.g_cnt[9].u_count.count = 32'hFFFF_FFFE;
        10: u_regs.u_kf.g_cnt[10].u_count.count = 32'hFFFF_FFFE;
        default: u_regs.u_kf.g_cnt[11].u_count.count = 32'hFFFF_FFFE;
      endcase
      repeat (3) pulse_kf_counter(i);
      @(posedge clk);
      expect_reg($sformatf("filter counter %0d saturates", i), REG_KF_SAMPLES + 4 * i, 32'hFFFF_FFFF);
      write_reg(REG_KF_SAMPLES + 4 * i, 0);
      expect_reg("saturated filter counter clears", REG_KF_SAMPLES + 4 * i, 0);
    end

    // An accepted START leaves the filter counters alone
    load_legal(3);
    pulse_kf_counter(KFC_UPDATES);
    run_frame("filter counters over a frame", 1'b0);
    expect_reg("filter counter kept over START", REG_KF_SAMPLES + 4 * KFC_UPDATES, 1);
  endtask

  // Status word fields, snapshot request and snapshot read-out
  task automatic test_filter_status();
    logic [31:0] data;
    int          requests_before;
    logic [31:0] live_time;
    bit          err_unused;
    kf_status = 32'hFFFF_FFFF;
    expect_reg("KF_STATUS keeps its fields only", REG_KF_STATUS, 32'h03FF_001F);
    kf_status = 32'h0155_0015;
    expect_reg("KF_STATUS fields", REG_KF_STATUS, 32'h0155_0015);

    // The snapshot request pulses once per read of KF_SNAP_TIME and at no other access
    requests_before = snap_requests;
    for (int w = 0; w < REG_KF_SNAP_WORDS; w++) kf_snap[32*w+:32] = $urandom;
    for (int w = 0; w < REG_KF_SNAP_WORDS; w++) kf_snap_live[32*w+:32] = $urandom;
    live_time = kf_snap_live[31:0];
    expect_reg("KF_SNAP_TIME returns the live time", REG_KF_SNAP_TIME, live_time);
    for (int w = 1; w < REG_KF_SNAP_WORDS; w++) begin
      expect_reg($sformatf("snapshot word %0d", w), REG_KF_SNAP_TIME + 4 * w, kf_snap[32*w+:32]);
    end
    write_reg(REG_KF_SAMPLES, 0);
    expect_reg("KF_STATUS read", REG_KF_STATUS, kf_status & 32'h03FF_001F);
    apb(1'b1, REG_KF_SNAP_TIME, 32'h0, 4'hF, data, err_unused);
    check("write to KF_SNAP_TIME refused", err_unused, 1);
    expect_reg("second read of KF_SNAP_TIME", REG_KF_SNAP_TIME | 12'h2, live_time);
    repeat (2) @(posedge clk);
    check("snapshot requests", snap_requests - requests_before, 2);
  endtask

  // FILTER_DONE and FILTER_ERR follow their pulses, with set winning over a W1C
  task automatic test_filter_interrupts();
    logic [31:0] data;
    write_reg(REG_IRQ_STATUS, 32'h1F);
    write_reg(REG_IRQ_ENABLE, 32'h0);
    @(negedge clk);
    kf_done = 1'b1;
    @(negedge clk);
    kf_done = 1'b0;
    expect_reg("FILTER_DONE set", REG_IRQ_STATUS, 32'h1 << IRQ_FILTER_DONE);
    check("irq masked", irq, 0);
    write_reg(REG_IRQ_ENABLE, 32'h1 << IRQ_FILTER_DONE);
    repeat (2) @(posedge clk);
    check("irq from FILTER_DONE", irq, 1);
    write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_FILTER_DONE);
    repeat (2) @(posedge clk);
    check("irq after FILTER_DONE cleared", irq, 0);
    @(negedge clk);
    kf_err = 1'b1;
    @(negedge clk);
    kf_err = 1'b0;
    expect_reg("FILTER_ERR set", REG_IRQ_STATUS, 32'h1 << IRQ_FILTER_ERR);
    check("FILTER_ERR masked", irq, 0);
    write_reg(REG_IRQ_ENABLE, 32'h1 << IRQ_FILTER_ERR);
    repeat (2) @(posedge clk);
    check("irq from FILTER_ERR", irq, 1);

    // Set and W1C of both bits in the same cycle
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= REG_IRQ_STATUS;
    pwdata  <= 32'h1F;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    kf_done <= 1'b1;
    kf_err  <= 1'b1;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    kf_done <= 1'b0;
    kf_err  <= 1'b0;
    read_reg(REG_IRQ_STATUS, data);
    check("filter set wins over W1C", data, (32'h1 << IRQ_FILTER_DONE) | (32'h1 << IRQ_FILTER_ERR));
    write_reg(REG_IRQ_STATUS, 32'h1F);
    expect_reg("filter bits cleared", REG_IRQ_STATUS, 0);
    write_reg(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Judge one filter setting: a legal one runs a frame, an illegal one is refused
  task automatic start_filter_case(input string name, input bit legal);
    int          commits_before;
    logic [31:0] config_errors;
    if (legal) begin
      run_frame(name, 1'b0);
    end else begin
      read_reg(REG_ERR_CONFIG, config_errors);
      commits_before = commits;
      write_reg(REG_CTRL, 32'h1);
      repeat (4) @(posedge clk);
      check({name, " refused"}, commits, commits_before);
      expect_reg("ERR_CONFIG counts the refusal", REG_ERR_CONFIG, config_errors + 1);
      write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_START_ERR);
      check_active("after filter refusal");
    end
  endtask

  // START is refused when KF_EN is set with a record address that is not 64-byte aligned,
  // or with KF_GAP 0 or at least 2^31
  task automatic test_filter_legality();
    logic [31:0] low [$];
    logic [31:0] gap [$];
    load_legal(3);
    write_reg(REG_KF_GAP, 32'h0001_86A0);
    low = '{32'h0, 32'h40, 32'h1, 32'h20, 32'h3F, 32'hFFFF_FFC0, 32'h8000_0010};
    foreach (low[i]) begin
      for (int enable = 0; enable < 2; enable++) begin
        write_reg(REG_KF_REC_ADDR_LO, low[i]);
        write_reg(REG_KF_CTRL, 32'h0000_0300 | 32'(enable) | 32'($urandom_range(0, 1) << 1));
        write_reg(REG_KF_REC_ADDR_HI, $urandom);
        start_filter_case($sformatf("filter record address %h, KF_EN %0d", low[i], enable),
                          enable == 0 || low[i][5:0] == 6'd0);
      end
    end
    write_reg(REG_KF_REC_ADDR_LO, 32'h0000_1000);
    gap = '{32'h0, 32'h1, 32'h7FFF_FFFF, 32'h8000_0000, 32'hFFFF_FFFF, 32'h0001_86A0, 32'hC000_0001};
    foreach (gap[i]) begin
      for (int enable = 0; enable < 2; enable++) begin
        write_reg(REG_KF_GAP, gap[i]);
        write_reg(REG_KF_CTRL, 32'h0000_0300 | 32'(enable));
        start_filter_case($sformatf("KF_GAP %h, KF_EN %0d", gap[i], enable),
                          enable == 0 || (gap[i] != 0 && gap[i] < 32'h8000_0000));
      end
    end
    write_reg(REG_KF_CTRL, 32'h0000_0300);
    write_reg(REG_KF_GAP, 32'h0001_86A0);
  endtask

  // Interrupt status, enable and line
  task automatic test_interrupts();
    logic [31:0] data;
    write_reg(REG_IRQ_STATUS, 32'h3F);
    expect_reg("IRQ_STATUS cleared", REG_IRQ_STATUS, 0);
    write_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg("IRQ_ENABLE bits", REG_IRQ_ENABLE, 32'h3F);
    write_reg(REG_IRQ_ENABLE, 32'h1);
    check("irq idle", irq, 0);

    // Frame with AXI errors
    load_legal(4);
    run_frame("irq frame", 1'b1);
    read_reg(REG_IRQ_STATUS, data);
    check("FRAME_DONE set", data[IRQ_FRAME_DONE], 1);
    check("irq from FRAME_DONE", irq, 1);
    write_reg(REG_IRQ_STATUS, 32'h1, 4'hE);
    expect_reg("W1C needs strobe 0", REG_IRQ_STATUS, data);
    write_reg(REG_IRQ_STATUS, 32'h1);
    read_reg(REG_IRQ_STATUS, data);
    check("FRAME_DONE cleared", data[IRQ_FRAME_DONE], 0);
    check("irq low after W1C", irq, 0);
    write_reg(REG_IRQ_ENABLE, 32'h0);

    // Frame with a forced read error to see AXI_ERR
    draw_plan(1'b1);
    plan_rd_err = 1'b1;
    plan_manual_ego = 1'b0;
    fork
      run_frame_stub();
      begin
        write_reg(REG_CTRL, 32'h1);
        repeat (3) @(posedge clk);
        active_model = shadow_model;
      end
    join
    repeat (2) @(posedge clk);
    read_reg(REG_IRQ_STATUS, data);
    check("AXI_ERR in IRQ_STATUS", data[IRQ_AXI_ERR], 1);
    read_reg(REG_STATUS, data);
    check("AXI_ERR in STATUS", data[STATUS_AXI_ERR], 1);
    check("irq masked", irq, 0);
    // The line is registered, so it follows a register write by one more cycle
    write_reg(REG_IRQ_ENABLE, 32'h4);
    repeat (2) @(posedge clk);
    check("irq from AXI_ERR", irq, 1);
    write_reg(REG_IRQ_STATUS, 32'h7);
    repeat (2) @(posedge clk);
    check("irq after clearing all", irq, 0);

    // Set wins over a W1C in the same cycle
    write_reg(REG_IRQ_ENABLE, 32'h1);
    draw_plan(1'b0);
    plan_manual_ego = 1'b1;
    fork
      run_frame_stub();
      begin
        write_reg(REG_CTRL, 32'h1);
        repeat (3) @(posedge clk);
        active_model = shadow_model;
        do @(posedge clk); while (!frm_ego_valid);
        @(posedge clk);
        psel         <= 1'b1;
        penable      <= 1'b0;
        pwrite       <= 1'b1;
        paddr        <= REG_IRQ_STATUS;
        pwdata       <= 32'h7;
        pstrb        <= 4'hF;
        dma_ego_done <= 1'b1;
        @(posedge clk);
        penable      <= 1'b1;
        dma_ego_done <= 1'b0;
        @(negedge clk);
        check("W1C meets FRAME_DONE", pready && frm_done, 1);
        @(posedge clk);
        psel    <= 1'b0;
        penable <= 1'b0;
      end
    join
    plan_manual_ego = 1'b0;
    read_reg(REG_IRQ_STATUS, data);
    check("set wins over W1C", data, 32'h1 << IRQ_FRAME_DONE);
    check("irq after set wins", irq, 1);
    write_reg(REG_IRQ_STATUS, 32'h1);
    write_reg(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Counters: clear on write, write wins, saturation
  task automatic test_counters();
    logic [31:0] data;
    for (int i = 0; i < 5; i++) begin
      write_reg(REG_ERR_BUSY + 4 * i, $urandom, 4'($urandom));
      expect_reg("counter cleared by any write", REG_ERR_BUSY + 4 * i, 0);
    end
    repeat (5) begin
      @(negedge clk);
      dma_err_desc_inc = 1'b1;
      @(negedge clk);
      dma_err_desc_inc = 1'b0;
    end
    @(posedge clk);
    expect_reg("ERR_DESC counts", REG_ERR_DESC, 5);

    // Increment in the access cycle of a clearing write
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= REG_ERR_DESC;
    pwdata  <= 32'h0;
    pstrb   <= 4'h0;
    @(posedge clk);
    penable           <= 1'b1;
    dma_err_desc_inc  <= 1'b1;
    dma_err_rresp_inc <= 1'b1;
    @(posedge clk);
    psel              <= 1'b0;
    penable           <= 1'b0;
    dma_err_desc_inc  <= 1'b0;
    dma_err_rresp_inc <= 1'b0;
    @(posedge clk);
    expect_reg("write wins over increment", REG_ERR_DESC, 0);
    read_reg(REG_ERR_RRESP, data);
    check("other counter still counts", data != 0, 1);

    // Saturation from a counter one below the maximum
    write_reg(REG_ERR_BRESP, 0);
    @(negedge clk);
    u_regs.u_status.g_cnt[4].u_count.count = 32'hFFFF_FFFE;
    repeat (3) begin
      @(negedge clk);
      dma_err_bresp_inc = 1'b1;
      @(negedge clk);
      dma_err_bresp_inc = 1'b0;
    end
    @(posedge clk);
    expect_reg("counter saturates", REG_ERR_BRESP, 32'hFFFF_FFFF);
    write_reg(REG_ERR_BRESP, 0);
    expect_reg("saturated counter clears", REG_ERR_BRESP, 0);

    // Drop counters follow ingest
    ing_drop_invalid = 16'($urandom);
    ing_drop_range   = 16'($urandom);
    ing_drop_snr     = 16'($urandom);
    ing_drop_elev    = 16'($urandom);
    expect_reg("DROP_INVALID", REG_DROP_INVALID, ing_drop_invalid);
    expect_reg("DROP_RANGE", REG_DROP_RANGE, ing_drop_range);
    expect_reg("DROP_SNR", REG_DROP_SNR, ing_drop_snr);
    expect_reg("DROP_ELEV", REG_DROP_ELEV, ing_drop_elev);
  endtask

  // Pulse one calibration event for a cycle
  task automatic pulse_cal(input int which);
    @(negedge clk);
    case (which)
      0: cal_steps_inc = 1'b1;
      1: cal_wr_err = 1'b1;
      default: cal_done = 1'b1;
    endcase
    @(negedge clk);
    cal_steps_inc = 1'b0;
    cal_wr_err    = 1'b0;
    cal_done      = 1'b0;
  endtask

  // CAL_STATUS, counters, read-outs and CAL_DONE
  task automatic test_cal_registers();
    logic [31:0] data;
    logic [11:0] counter [2];
    counter = '{REG_CAL_STEPS, REG_CAL_WR_ERR};

    // Status bits from the unit, HOLD clear while no START waits
    for (int value = 0; value < 8; value++) begin
      cal_status = 3'(value);
      expect_reg($sformatf("CAL_STATUS for unit status %0d", value), REG_CAL_STATUS,
                 32'(value) & 32'h5);
    end
    cal_status = 3'b000;

    // Counters: own pulses, clear on any write, write wins, saturation
    for (int i = 0; i < 2; i++) begin
      write_reg(counter[i], $urandom, 4'($urandom));
      expect_reg("calibration counter cleared by any write", counter[i], 0);
    end
    repeat (3) pulse_cal(0);
    repeat (5) pulse_cal(1);
    @(posedge clk);
    expect_reg("CAL_STEPS counts", REG_CAL_STEPS, 3);
    expect_reg("CAL_WR_ERR counts", REG_CAL_WR_ERR, 5);
    for (int i = 0; i < 2; i++) begin
      @(posedge clk);
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b1;
      paddr   <= counter[i];
      pwdata  <= $urandom;
      pstrb   <= 4'($urandom);
      @(posedge clk);
      penable       <= 1'b1;
      cal_steps_inc <= 1'b1;
      cal_wr_err    <= 1'b1;
      @(posedge clk);
      psel          <= 1'b0;
      penable       <= 1'b0;
      cal_steps_inc <= 1'b0;
      cal_wr_err    <= 1'b0;
      @(posedge clk);
      expect_reg($sformatf("calibration counter %0d: write wins over increment", i), counter[i], 0);
      read_reg(counter[1-i], data);
      check("other calibration counter still counts", data != 0, 1);
    end
    write_reg(REG_CAL_STEPS, 0);
    @(negedge clk);
    u_regs.u_cal.g_cnt[0].u_count.count = 32'hFFFF_FFFE;
    repeat (3) pulse_cal(0);
    @(posedge clk);
    expect_reg("CAL_STEPS saturates", REG_CAL_STEPS, 32'hFFFF_FFFF);
    write_reg(REG_CAL_STEPS, 0);
    write_reg(REG_CAL_WR_ERR, 0);

    // Read-outs of every sensor and word
    repeat (3) begin
      for (int w = 0; w < S * 8; w++) cal_readout[32*w+:32] = $urandom;
      for (int s = 0; s < S; s++) begin
        for (int f = 0; f < REG_C_WORDS; f++) begin
          expect_reg($sformatf("calibration read-out sensor %0d word %0d", s, f),
                     REG_CAL_BASE + REG_CAL_STRIDE * s + 4 * f, cal_readout[256*s+32*f+:32]);
        end
      end
    end

    // CAL_DONE, its enable, and set winning over a W1C
    write_reg(REG_IRQ_STATUS, 32'h3F);
    write_reg(REG_IRQ_ENABLE, 32'h0);
    pulse_cal(2);
    expect_reg("CAL_DONE set", REG_IRQ_STATUS, 32'h1 << IRQ_CAL_DONE);
    check("CAL_DONE masked", irq, 0);
    write_reg(REG_IRQ_ENABLE, 32'h1 << IRQ_CAL_DONE);
    repeat (2) @(posedge clk);
    check("irq from CAL_DONE", irq, 1);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= REG_IRQ_STATUS;
    pwdata  <= 32'h3F;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable  <= 1'b1;
    cal_done <= 1'b1;
    @(posedge clk);
    psel     <= 1'b0;
    penable  <= 1'b0;
    cal_done <= 1'b0;
    expect_reg("CAL_DONE set wins over W1C", REG_IRQ_STATUS, 32'h1 << IRQ_CAL_DONE);
    write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_CAL_DONE);
    repeat (2) @(posedge clk);
    check("irq after CAL_DONE cleared", irq, 0);
    write_reg(REG_IRQ_ENABLE, 32'h0);
  endtask

  // START is refused when CAL_EN is set with REC_EN and a record address that is not
  // 128-byte aligned, or with a zero CAL_EPS mantissa
  task automatic test_cal_legality();
    logic [31:0] low [$];
    logic [31:0] eps [$];
    load_legal(3);
    low = '{32'h0, 32'h80, 32'h1, 32'h40, 32'h7F, 32'hFFFF_FF80, 32'h8000_0020};
    foreach (low[i]) begin
      for (int ctrl = 0; ctrl < 8; ctrl++) begin
        write_reg(REG_CAL_REC_ADDR_LO, low[i]);
        write_reg(REG_CAL_REC_ADDR_HI, $urandom);
        write_reg(REG_CAL_CTRL, 32'(ctrl) | 32'($urandom_range(0, 15) << 8));
        start_filter_case($sformatf("calibration record address %h, CAL_CTRL bits %0d", low[i], ctrl),
                          !(ctrl[0] && ctrl[2] && low[i][6:0] != 7'd0));
      end
    end
    write_reg(REG_CAL_REC_ADDR_LO, 32'h0000_2000);
    eps = '{32'h0, 32'h0001_0000, 32'h00FF_0000, 32'h1, 32'h0007_0001, 32'h0000_8000};
    foreach (eps[i]) begin
      for (int enable = 0; enable < 2; enable++) begin
        write_reg(REG_CAL_EPS, eps[i]);
        write_reg(REG_CAL_CTRL, 32'h0000_0806 | 32'(enable));
        start_filter_case($sformatf("CAL_EPS %h, CAL_EN %0d", eps[i], enable),
                          enable == 0 || eps[i][15:0] != 16'd0);
      end
    end
    write_reg(REG_CAL_CTRL, 32'h0000_0800);
    write_reg(REG_CAL_EPS, 32'h0007_0001);
  endtask

  // The clear mask names the sensors whose mount angles a START changes or whose CAL_CLEAR
  // bit is set, from the cycle after commit to the next commit
  task automatic test_cal_clear();
    logic [S-1:0] want;
    logic [11:0]  field [3];
    field = '{REG_S_MOUNT_YAW, REG_S_MOUNT_PITCH, REG_S_MOUNT_ROLL};
    load_legal(S);
    run_frame("clear baseline", 1'b0);
    for (int round = 0; round < 12; round++) begin
      want = '0;
      for (int s = 0; s < S; s++) begin
        int f;
        f = $urandom_range(0, 3);
        if (f < 3 && $urandom_range(0, 1) == 1) begin
          logic [31:0] old_angle;
          logic [31:0] new_angle;
          old_angle = shadow_model[REG_SENSOR_BASE+REG_SENSOR_STRIDE*s+field[f]];
          new_angle = (round == 0) ? old_angle : $urandom;
          write_reg(REG_SENSOR_BASE + REG_SENSOR_STRIDE * s + field[f], new_angle);
          if (new_angle[15:0] != old_angle[15:0]) want[s] = 1'b1;
        end
      end
      write_reg(REG_CAL_CLEAR, (round % 3 == 0) ? 32'h0 : $urandom);
      want |= shadow_model[REG_CAL_CLEAR][S-1:0];
      fork
        run_frame_stub();
        begin
          write_reg(REG_CTRL, 32'h1);
          active_model = shadow_model;
          check($sformatf("clear mask before commit, round %0d", round), frm_commit, 0);
          @(posedge clk);
          while (!frm_commit) @(posedge clk);
          @(negedge clk);
          check($sformatf("clear mask after commit, round %0d", round), reg_cal_clear, want);
          repeat ($urandom_range(5, 40)) @(negedge clk);
          check($sformatf("clear mask held, round %0d", round), reg_cal_clear, want);
        end
      join
      check($sformatf("clear mask held to the end, round %0d", round), reg_cal_clear, want);
    end
    write_reg(REG_CAL_CLEAR, 32'h0);
    run_frame("after clear rounds", 1'b0);
    check("clear mask of a START without changes", reg_cal_clear, 0);
  endtask

  // Ground configuration words from GND_CTRL, with the writable bits and reset values of the
  // interface specification
  localparam int GND_CFG_WORDS = 15;
  localparam logic [31:0] GND_MASKS[GND_CFG_WORDS] = '{
      32'h000F_FF03, 32'hFFFF_FFFF, 32'h0000_00FF, 32'h0000_FFFF, 32'hFFFF_FFFF,
      32'hFFFF_0FFF, 32'hFFFF_0FFF, 32'hFFFF_0FFF, 32'h1FFF_3FFF, 32'h0000_FFFF,
      32'hFFFF_0FFF, 32'h0000_0FFF, 32'h00FF_FFFF, 32'h0000_0FFF, 32'h0000_FFFF
  };
  localparam logic [31:0] GND_RESETS[GND_CFG_WORDS] = '{
      32'h0004_4600, 32'h0, 32'h0, 32'h0, 32'h1400_0280,
      32'h0026_00B6, 32'h0013_005B, 32'h0013_005B, 32'h0014_000D, 32'h0000_0004,
      32'h0026_0222, 32'h0000_0024, 32'h00F6_0001, 32'h0000_005B, 32'h0000_038E
  };

  // Compare the active ground outputs with the words of the last accepted START
  task automatic check_ground_active(input string where, input logic [31:0] words[GND_CFG_WORDS]);
    check({where, " GND_CTRL"}, reg_gnd_ctrl, words[0]);
    check({where, " GND_REC_ADDR"}, reg_gnd_rec_addr, {words[2][7:0], words[1]});
    check({where, " GROUND_Z"}, reg_ground_z, words[3][15:0]);
    check({where, " GND_WINDOW"}, reg_gnd_window, words[4]);
    check({where, " GND_GATE1"}, reg_gnd_gate1, words[5]);
    check({where, " GND_GATE2"}, reg_gnd_gate2, words[6]);
    check({where, " GND_BAND"}, reg_gnd_band, words[7]);
    check({where, " GND_FIT"}, reg_gnd_fit, words[8]);
    check({where, " GND_NOISE"}, reg_gnd_noise, words[9]);
    check({where, " GND_STRAY"}, reg_gnd_stray, words[10]);
    check({where, " GND_SUSPECT"}, reg_gnd_suspect, words[11]);
    check({where, " GND_SIGMA"}, reg_gnd_sigma, words[12][23:0]);
    check({where, " GND_FRAME_GATE"}, reg_gnd_frame_gate, words[13]);
    check({where, " GND_CAL_GATE"}, reg_gnd_cal_gate, words[14][15:0]);
  endtask

  // Reset values, writable bits, active copies, status, counters and read-outs
  task automatic test_ground_registers();
    logic [31:0] words[GND_CFG_WORDS];
    logic [31:0] data;
    bit          err_flag;
    for (int w = 0; w < GND_CFG_WORDS; w++) begin
      expect_reg($sformatf("ground word %0d reset value", w), REG_GND_CTRL + 4 * w, GND_RESETS[w]);
      words[w] = GND_RESETS[w];
    end
    check_ground_active("ground reset", words);
    for (int w = 0; w < GND_CFG_WORDS; w++) begin
      write_reg(REG_GND_CTRL + 4 * w, 32'hFFFF_FFFF);
      expect_reg($sformatf("ground word %0d writable bits", w), REG_GND_CTRL + 4 * w, GND_MASKS[w]);
      write_reg(REG_GND_CTRL + 4 * w, 32'h0);
      expect_reg($sformatf("ground word %0d cleared", w), REG_GND_CTRL + 4 * w, 32'h0);
    end
    check_ground_active("ground shadow writes", words);

    // Random legal words reach the active copies at START only
    repeat (4) begin
      for (int w = 0; w < GND_CFG_WORDS; w++) words[w] = $urandom & GND_MASKS[w];
      words[1][6:0] = 7'd0;
      words[4][31:16] = 16'($urandom_range(0, 8192));
      words[8][28:16] = 13'($urandom_range(4, 8191));
      for (int w = 0; w < GND_CFG_WORDS; w++) begin
        write_reg(REG_GND_CTRL + 4 * w, words[w], 4'hF);
        expect_reg($sformatf("ground word %0d read back", w), REG_GND_CTRL + 4 * w, words[w]);
      end
      run_frame("ground configuration", 1'b0);
      check_ground_active("ground after START", words);
    end
    for (int w = 0; w < GND_CFG_WORDS; w++) write_reg(REG_GND_CTRL + 4 * w, GND_RESETS[w]);

    // Status from the unit, read-only
    for (int value = 0; value < 8; value++) begin
      gnd_status = 3'(value);
      expect_reg($sformatf("GND_STATUS for unit status %0d", value), REG_GND_STATUS, 32'(value));
    end
    apb(1'b1, REG_GND_STATUS, 32'hFFFF_FFFF, 4'hF, data, err_flag);
    check("GND_STATUS is read-only", err_flag, 1);
    gnd_status = 3'b000;

    // Counters: own pulses, clear on any write, saturation
    for (int i = 0; i < 3; i++) begin
      write_reg(REG_GND_FRAMES + 4 * i, $urandom, 4'($urandom));
      expect_reg("ground counter cleared by any write", REG_GND_FRAMES + 4 * i, 0);
    end
    for (int i = 0; i < 3; i++) begin
      repeat (i + 2) begin
        @(negedge clk);
        gnd_cnt_inc = 3'b1 << i;
        @(negedge clk);
        gnd_cnt_inc = 3'b000;
      end
    end
    expect_reg("GND_FRAMES counts", REG_GND_FRAMES, 2);
    expect_reg("GND_GATED counts", REG_GND_GATED, 3);
    expect_reg("GND_WR_ERR counts", REG_GND_WR_ERR, 4);
    @(negedge clk);
    u_regs.u_gnd.g_cnt[1].u_count.count = 32'hFFFF_FFFE;
    repeat (3) begin
      gnd_cnt_inc = 3'b010;
      @(negedge clk);
      gnd_cnt_inc = 3'b000;
      @(negedge clk);
    end
    expect_reg("GND_GATED saturates", REG_GND_GATED, 32'hFFFF_FFFF);
    for (int i = 0; i < 3; i++) write_reg(REG_GND_FRAMES + 4 * i, 0);

    // Plane and road read-outs, G_CAL from the calibration's eighth word
    repeat (2) begin
      for (int w = 0; w < S * 7; w++) gnd_readout[32*w+:32] = $urandom;
      for (int w = 0; w < 10; w++) gnd_road[32*w+:32] = $urandom;
      for (int w = 0; w < S * 8; w++) cal_readout[32*w+:32] = $urandom;
      for (int s = 0; s < S; s++) begin
        for (int f = 0; f < 7; f++) begin
          expect_reg($sformatf("ground read-out sensor %0d word %0d", s, f),
                     REG_GND_BASE + REG_GND_STRIDE * s + 4 * f, gnd_readout[224*s+32*f+:32]);
        end
        expect_reg($sformatf("G_CAL sensor %0d", s), REG_GND_BASE + REG_GND_STRIDE * s + REG_G_CAL,
                   cal_readout[256*s+224+:32]);
        apb(1'b1, REG_GND_BASE + REG_GND_STRIDE * s + 4 * $urandom_range(0, 7), $urandom, 4'hF, data,
            err_flag);
        check("ground read-out is read-only", err_flag, 1);
      end
      for (int w = 0; w < 10; w++) begin
        expect_reg($sformatf("road word %0d", w), REG_ROAD_HEIGHT + 4 * w, gnd_road[32*w+:32]);
      end
      apb(1'b1, REG_ROAD_HEIGHT + 4 * $urandom_range(0, 9), $urandom, 4'hF, data, err_flag);
      check("road read-out is read-only", err_flag, 1);
    end
  endtask

  // START is refused when GND_EN is set with an unaligned record address and GREC_EN, a
  // window beyond 64 m or fewer than 4 candidates, whatever the mode
  task automatic test_ground_legality();
    logic [31:0] low [$];
    logic [31:0] window [$];
    logic [31:0] fit [$];
    load_legal(3);
    low = '{32'h0, 32'h80, 32'h1, 32'h40, 32'h7F, 32'hFFFF_FF80, 32'h8000_0020};
    foreach (low[i]) begin
      for (int ctrl = 0; ctrl < 4; ctrl++) begin
        write_reg(REG_GND_REC_ADDR_LO, low[i]);
        write_reg(REG_GND_REC_ADDR_HI, $urandom);
        write_reg(REG_GND_CTRL, 32'(ctrl) | 32'h0004_4600);
        start_filter_case($sformatf("ground record address %h, GND_CTRL bits %0d", low[i], ctrl),
                          !(ctrl == 3 && low[i][6:0] != 7'd0));
      end
    end
    write_reg(REG_GND_REC_ADDR_LO, 32'h0000_4000);
    window = '{32'h2000_0000, 32'h2001_0000, 32'hFFFF_0000, 32'h1400_0280, 32'h0000_FFFF,
               32'h1FFF_2000, 32'h8000_0001};
    foreach (window[i]) begin
      for (int enable = 0; enable < 2; enable++) begin
        write_reg(REG_GND_WINDOW, window[i]);
        write_reg(REG_GND_CTRL, 32'h0004_4602 | 32'(enable));
        start_filter_case($sformatf("GND_WINDOW %h, GND_EN %0d", window[i], enable),
                          enable == 0 || window[i][31:16] <= 16'd8192);
      end
    end
    write_reg(REG_GND_WINDOW, 32'h1400_0280);
    fit = '{32'h0000_000D, 32'h0003_000D, 32'h0004_0000, 32'h1FFF_3FFF, 32'h0001_3FFF,
            32'h0014_000D, 32'h0005_0001};
    foreach (fit[i]) begin
      for (int enable = 0; enable < 2; enable++) begin
        write_reg(REG_GND_FIT, fit[i]);
        write_reg(REG_GND_CTRL, 32'h0004_4600 | 32'(enable));
        start_filter_case($sformatf("GND_FIT %h, GND_EN %0d", fit[i], enable),
                          enable == 0 || fit[i][28:16] >= 13'd4);
      end
    end
    write_reg(REG_GND_FIT, 32'h0014_000D);
    write_reg(REG_GND_CTRL, 32'h0004_4600);
    write_reg(REG_GND_REC_ADDR_LO, 32'h0);
    write_reg(REG_GND_REC_ADDR_HI, 32'h0);
  endtask

  // The ground clear mask names the sensors whose mount registers a START changes or whose
  // CAL_CLEAR bit is set, and the height clear follows a change of GROUND_Z
  task automatic test_ground_clear();
    logic [S-1:0] want;
    logic         want_z;
    logic [11:0]  field [6];
    field = '{REG_S_MOUNT_X, REG_S_MOUNT_Y, REG_S_MOUNT_Z, REG_S_MOUNT_YAW, REG_S_MOUNT_PITCH,
              REG_S_MOUNT_ROLL};
    load_legal(S);
    run_frame("ground clear baseline", 1'b0);
    for (int round = 0; round < 16; round++) begin
      logic [31:0] old_z;
      logic [31:0] new_z;
      want = '0;
      for (int s = 0; s < S; s++) begin
        int f;
        f = $urandom_range(0, 7);
        if (f < 6 && $urandom_range(0, 1) == 1) begin
          logic [31:0] old_value;
          logic [31:0] new_value;
          old_value = shadow_model[REG_SENSOR_BASE+REG_SENSOR_STRIDE*s+field[f]];
          new_value = (round == 0) ? old_value : $urandom;
          write_reg(REG_SENSOR_BASE + REG_SENSOR_STRIDE * s + field[f], new_value);
          if (new_value[15:0] != old_value[15:0]) want[s] = 1'b1;
        end
      end
      write_reg(REG_CAL_CLEAR, (round % 3 == 0) ? 32'h0 : $urandom);
      want |= shadow_model[REG_CAL_CLEAR][S-1:0];
      read_reg(REG_GROUND_Z, old_z);
      new_z = (round % 2 == 0) ? old_z : $urandom;
      write_reg(REG_GROUND_Z, new_z);
      want_z = new_z[15:0] != old_z[15:0];
      fork
        run_frame_stub();
        begin
          write_reg(REG_CTRL, 32'h1);
          active_model = shadow_model;
          @(posedge clk);
          while (!frm_commit) @(posedge clk);
          @(negedge clk);
          check($sformatf("ground clear mask after commit, round %0d", round), reg_gnd_clear, want);
          check($sformatf("height clear after commit, round %0d", round), reg_gnd_clear_z, want_z);
          repeat ($urandom_range(5, 40)) @(negedge clk);
          check($sformatf("ground clear mask held, round %0d", round), reg_gnd_clear, want);
        end
      join
      check($sformatf("ground clear mask held to the end, round %0d", round), reg_gnd_clear, want);
      check($sformatf("height clear held to the end, round %0d", round), reg_gnd_clear_z, want_z);
    end
    write_reg(REG_CAL_CLEAR, 32'h0);
    run_frame("after ground clear rounds", 1'b0);
    check("ground clear mask of a START without changes", reg_gnd_clear, 0);
    check("height clear of a START without changes", reg_gnd_clear_z, 0);
  endtask

  // Ground frames: the ego record waits for the fused job and the ground record's response,
  // and a ground record write error sets WRITE_ERROR in FRAME_FLAGS and AXI_ERR
  task automatic test_ground_frames();
    load_legal(S);
    ground_frames = 1'b1;
    for (int i = 0; i < 12; i++) run_frame($sformatf("ground frame %0d", i), i % 2 == 1);
    ground_frames = 1'b0;
    run_frame("frame after the ground frames", 1'b0);
    gnd_active = 1'b0;
    gnd_rec_en = 1'b0;
  endtask

  // Read STATUS with its setup phase gap cycles after the edge that completed the CTRL write,
  // then once more, and expect the outcome of the START in both
  task automatic expect_status_after(input string name, input int gap, input logic [31:0] want);
    logic [31:0] data;
    repeat (gap) @(posedge clk);
    read_reg(REG_STATUS, data);
    check($sformatf("%s: STATUS read %0d cycles after the CTRL write", name, gap), data, want);
    read_reg(REG_STATUS, data);
    check($sformatf("%s: STATUS read after that", name), data, want);
  endtask

  // Start a frame, with a second START while it runs when asked, and read STATUS after the last
  task automatic start_frame_and_read(input string name, input int gap, input bit while_busy,
                                      input logic [31:0] want);
    draw_plan(1'b0);
    plan_manual_ego = 1'b0;
    fork
      run_frame_stub();
      begin
        write_reg(REG_CTRL, 32'h1);
        if (while_busy) write_reg(REG_CTRL, 32'h1);
        expect_status_after(name, gap, want);
      end
    join
    active_model = shadow_model;
  endtask

  // The outcome of a START shows in every STATUS read from the access right after the CTRL
  // write on: refused, ignored while busy, accepted after a refusal, accepted after an AXI error
  task automatic test_status_after_start();
    logic [31:0] mode;
    logic [31:0] data;
    int          tries;
    load_legal(S);
    read_reg(REG_MODE, mode);
    for (int gap = 0; gap < 4; gap++) begin
      run_frame($sformatf("clean frame before gap %0d", gap), 1'b0);

      // Refused for SENSOR_COUNT 0, then accepted
      write_reg(REG_MODE, 32'h0);
      write_reg(REG_CTRL, 32'h1);
      expect_status_after($sformatf("refused START, gap %0d", gap), gap, 32'h2);
      write_reg(REG_MODE, mode);
      start_frame_and_read($sformatf("accepted START after a refused one, gap %0d", gap), gap, 1'b0, 32'h1);

      // Ignored while busy
      start_frame_and_read($sformatf("START while busy, gap %0d", gap), gap, 1'b1, 32'h5);

      // Accepted after a frame with an AXI error
      tries = 0;
      do begin
        run_frame($sformatf("frame with errors before gap %0d", gap), 1'b1);
        read_reg(REG_STATUS, data);
        tries++;
      end while (!data[STATUS_AXI_ERR] && tries < 16);
      check($sformatf("AXI_ERR set before gap %0d", gap), data[STATUS_AXI_ERR], 1);
      start_frame_and_read($sformatf("accepted START after an AXI error, gap %0d", gap), gap, 1'b0, 32'h1);
    end
    check_active("after the STATUS reads");
  endtask

  // A START accepted while the calibration step runs waits for the step before its setup,
  // shows HOLD, and takes the calibration limit into MOUNT_MISALIGNED
  task automatic test_cal_hold();
    logic [31:0] data;
    int          wait_len;
    load_legal(S);
    for (int round = 0; round < 6; round++) begin
      wait_len = (round == 0) ? 1 : $urandom_range(1, 60);
      draw_plan(1'b0);
      plan_cal_misaligned = (round % 2 == 0) ? S'($urandom) : '0;
      plan_manual_ego = 1'b0;
      cal_busy = 1'b1;
      cal_status = 3'b001;
      fork
        run_frame_stub();
        begin
          write_reg(REG_CTRL, 32'h1);
          active_model = shadow_model;
          while (!frm_commit) @(negedge clk);
          @(negedge clk);
          for (int c = 0; c < wait_len; c++) begin
            check($sformatf("setup held, round %0d", round), frm_setup_start, 0);
            check($sformatf("hold shown, round %0d", round), frm_cal_hold, 1);
            @(negedge clk);
          end
          read_reg(REG_CAL_STATUS, data);
          check($sformatf("CAL_STATUS BUSY and HOLD, round %0d", round), data, 32'h3);
          read_reg(REG_STATUS, data);
          check($sformatf("STATUS.BUSY during the hold, round %0d", round), data[STATUS_BUSY], 1);
          @(negedge clk);
          cal_busy = 1'b0;
          cal_status = 3'b000;
          check($sformatf("setup not in the cycle busy falls, round %0d", round), frm_setup_start, 0);
          @(negedge clk);
          check($sformatf("setup in the cycle after busy falls, round %0d", round), frm_setup_start, 1);
          check($sformatf("hold gone with the setup, round %0d", round), frm_cal_hold, 0);
        end
      join
      repeat (2) @(posedge clk);
      check_results($sformatf("held frame %0d", round));
      read_reg(REG_CAL_STATUS, data);
      check($sformatf("CAL_STATUS after the frame, round %0d", round), data, 0);
    end
    plan_cal_misaligned = '0;

    // The second access after the CTRL write shows the hold
    draw_plan(1'b0);
    cal_busy   = 1'b1;
    cal_status = 3'b001;
    fork
      run_frame_stub();
      begin
        write_reg(REG_CTRL, 32'h1);
        active_model = shadow_model;
        read_reg(REG_CAL_STATUS, data);
        check("CAL_STATUS BUSY in the access after the CTRL write", data[CAL_STATUS_BUSY], 1);
        read_reg(REG_CAL_STATUS, data);
        check("CAL_STATUS HOLD in the second access after the CTRL write", data, 32'h3);
        check("hold from the frame controller", frm_cal_hold, 1);
        @(negedge clk);
        cal_busy   = 1'b0;
        cal_status = 3'b000;
      end
    join

    // Without a running step the setup follows the commit at once
    draw_plan(1'b0);
    fork
      run_frame_stub();
      begin
        write_reg(REG_CTRL, 32'h1);
        active_model = shadow_model;
        while (!frm_commit) @(negedge clk);
        @(negedge clk);
        check("setup right after commit", frm_setup_start, 1);
        check("no hold without a step", frm_cal_hold, 0);
      end
    join
  endtask

  initial begin
    logic [31:0] data;
    bit          err;
    passed  = 0;
    failed  = 0;
    cyc     = 0;
    commits = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("hem_regs_tb: seed %0d", seed);
    build_map();
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pprot             = '0;
    dcu_setup_done    = 1'b0;
    dma_desc_ar_done  = 1'b0;
    dma_desc_done     = 1'b0;
    dma_wr_idle       = 1'b1;
    dma_ego_done      = 1'b0;
    dma_bresp_err     = 1'b0;
    dma_bresp_sensor  = '0;
    dma_bresp_ego     = 1'b0;
    dma_bresp_ground  = 1'b0;
    dma_gnd_bresp     = 1'b0;
    gnd_active        = 1'b0;
    gnd_rec_en        = 1'b0;
    gnd_fused_done    = 1'b0;
    gnd_status        = 3'b000;
    gnd_cnt_inc       = 3'b000;
    gnd_readout       = '0;
    gnd_road          = '0;
    ground_frames     = 1'b0;
    dma_err_desc_inc  = 1'b0;
    dma_err_rresp_inc = 1'b0;
    dma_err_bresp_inc = 1'b0;
    lab_done          = 1'b0;
    hyp_res_valid     = 1'b0;
    hyp_res_sensor    = '0;
    hyp_res_flags     = '0;
    hyp_res_inliers   = '0;
    hyp_res_accepted  = '0;
    hyp_res_hyps      = '0;
    hyp_res_vel       = '0;
    hyp_res_az_span   = '0;
    hyp_res_el_span   = '0;
    hyp_res_sets      = '0;
    ing_drop_invalid  = 16'h1234;
    ing_drop_range    = 16'h0001;
    ing_drop_snr      = 16'hFFFF;
    ing_drop_elev     = 16'h8000;
    ref_done          = 1'b0;
    fus_done          = 1'b0;
    fus_vote_valid    = 1'b0;
    fus_vote_out      = '0;
    dma_load_end      = 1'b0;
    dma_load_rd_err   = 1'b0;
    dma_load_sensor   = '0;
    dma_load_relabel  = 1'b0;
    plan_vote         = '0;
    plan_vote_in      = '0;
    for (int s = 0; s < S; s++) plan_relist_err[s] = 1'b0;
    fus_yaw_err       = {$urandom, $urandom, $urandom};
    kf_cnt_inc        = '0;
    kf_status         = 32'hFFFF_FFFF;
    kf_snap           = '0;
    kf_snap_live      = '0;
    kf_done           = 1'b0;
    kf_err            = 1'b0;
    cal_status        = 3'b000;
    cal_steps_inc     = 1'b0;
    cal_wr_err        = 1'b0;
    cal_done          = 1'b0;
    cal_readout       = '0;
    cal_busy          = 1'b0;
    cal_misaligned    = '0;
    plan_cal_misaligned = '0;
    scramble_refiner();
    scramble_fusion();
    rst_n             = 1'b0;

    // Access in the first cycle after reset
    apply_reset();
    wait (rst_sync_n === 1'b1);
    apb(1'b0, REG_ID, 32'h0, 4'h0, data, err);
    check("first access after reset", data, HEM_ID_GROUND);
    check("first access no error", err, 0);
    $display("first access: %0d passed, %0d failed", passed, failed);

    test_reset_values();
    $display("reset values: %0d passed, %0d failed", passed, failed);
    test_read_write();
    $display("read and write: %0d passed, %0d failed", passed, failed);
    test_slave_errors();
    $display("slave errors: %0d passed, %0d failed", passed, failed);

    // Known legal state for the frame tests
    apply_reset();
    repeat (3) @(posedge clk);
    for (int s = 0; s < S; s++) write_reg(REG_SENSOR_BASE + 32 * s + REG_S_VUNAMB, 32'h2000);
    load_legal(S);
    for (int i = 0; i < 3; i++) run_frame($sformatf("plain frame %0d", i), 1'b1);
    $display("plain frames: %0d passed, %0d failed", passed, failed);
    test_counters();
    $display("counters: %0d passed, %0d failed", passed, failed);
    test_interrupts();
    $display("interrupts: %0d passed, %0d failed", passed, failed);
    test_start_busy();
    $display("START while busy: %0d passed, %0d failed", passed, failed);
    test_start_at_done();
    $display("START at frame done: %0d passed, %0d failed", passed, failed);
    test_shadow_active();
    $display("shadow and active: %0d passed, %0d failed", passed, failed);
    test_reciprocals();
    $display("wrap reciprocals: %0d passed, %0d failed", passed, failed);
    test_legality();
    $display("legality: %0d passed, %0d failed", passed, failed);
    test_filter_counters();
    $display("filter counters: %0d passed, %0d failed", passed, failed);
    test_filter_status();
    $display("filter status and snapshot: %0d passed, %0d failed", passed, failed);
    test_filter_interrupts();
    $display("filter interrupts: %0d passed, %0d failed", passed, failed);
    test_filter_legality();
    $display("filter legality: %0d passed, %0d failed", passed, failed);
    test_cal_registers();
    $display("calibration registers: %0d passed, %0d failed", passed, failed);
    test_cal_legality();
    $display("calibration legality: %0d passed, %0d failed", passed, failed);
    test_cal_clear();
    $display("calibration clear mask: %0d passed, %0d failed", passed, failed);
    test_cal_hold();
    $display("calibration hold: %0d passed, %0d failed", passed, failed);
    test_ground_registers();
    $display("ground registers: %0d passed, %0d failed", passed, failed);
    test_ground_legality();
    $display("ground legality: %0d passed, %0d failed", passed, failed);
    test_ground_clear();
    $display("ground clear masks: %0d passed, %0d failed", passed, failed);
    test_ground_frames();
    $display("ground frames: %0d passed, %0d failed", passed, failed);
    test_status_after_start();
    $display("STATUS after START: %0d passed, %0d failed", passed, failed);

    if (failed == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
