// Hronov-EME top level

module hem_top (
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
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    irq,
    s_imu_tdata,
    s_imu_tvalid,
    s_imu_tready,
    m_kf_tdata,
    m_kf_tvalid,
    m_kf_tready
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_kf.vh"
    `include "hem_regmap.vh"
    `include "hem_cal.vh"
    `include "hem_ground.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer WORD_W = HEM_APB_DATA_W;
    localparam integer APB_STRB_W = HEM_APB_DATA_W / 8;
    localparam integer APB_PROT_W = 3;
    localparam integer AXI_LEN_W = 8;
    localparam integer AXI_SIZE_W = 3;
    localparam integer AXI_BURST_W = 2;
    localparam integer AXI_CACHE_W = 4;
    localparam integer AXI_PROT_W = 3;
    localparam integer AXI_RESP_W = 2;
    localparam integer GATE_W = 16;
    localparam integer SEED_W = 32;
    localparam integer ALIAS_K_W = 2;
    localparam integer ALIAS_STEP_W = 16;
    localparam integer COND_W = 16;
    localparam integer RATIO_W = 8;
    localparam integer DROP_W = 16;
    localparam integer FAIL_W = 2;
    localparam integer HALF_STATE_W = 3;
    localparam integer HALVES = 2;
    localparam integer SET_SIZE = 3;
    localparam integer ENT16_W = HEM_LANES * HEM_ENTRY_W;
    localparam integer ENT16_GND_W = HEM_LANES * HEM_ENTRY_GND_W;
    localparam integer RANGE_W = ENT_RANGE_MSB - ENT_RANGE_LSB + 1;
    localparam integer TWIST_W = HEM_TWIST_STATES * HEM_TWIST_WORD_W;
    localparam integer TWIST_COV_W = HEM_TWIST_TRI * HEM_TWIST_WORD_W;
    localparam integer KF_SNAP_W = REG_KF_SNAP_WORDS * WORD_W;
    localparam integer KF_INFO_W = HEM_TWIST_TRI * HEM_FLT_W;
    localparam integer KF_INFOVEC_W = HEM_TWIST_STATES * HEM_FLT_W;
    localparam integer CAL_BEATS_W = 3;
    localparam integer CAL_STATUS_W = 3;

    input wire clk;
    input wire rst_n;

    // APB4 slave
    input wire psel;
    input wire penable;
    input wire pwrite;
    input wire [HEM_APB_ADDR_W-1:0] paddr;
    input wire [HEM_APB_DATA_W-1:0] pwdata;
    input wire [APB_STRB_W-1:0] pstrb;
    input wire [APB_PROT_W-1:0] pprot;
    output wire [HEM_APB_DATA_W-1:0] prdata;
    output wire pready;
    output wire pslverr;

    // AXI4 master read address
    output wire [HEM_AXI_ID_W-1:0] m_axi_arid;
    output wire [HEM_AXI_ADDR_W-1:0] m_axi_araddr;
    output wire [AXI_LEN_W-1:0] m_axi_arlen;
    output wire [AXI_SIZE_W-1:0] m_axi_arsize;
    output wire [AXI_BURST_W-1:0] m_axi_arburst;
    output wire [AXI_CACHE_W-1:0] m_axi_arcache;
    output wire [AXI_PROT_W-1:0] m_axi_arprot;
    output wire m_axi_arvalid;
    input wire m_axi_arready;

    // AXI4 master read data
    input wire [HEM_AXI_ID_W-1:0] m_axi_rid;
    input wire [HEM_AXI_DATA_W-1:0] m_axi_rdata;
    input wire [AXI_RESP_W-1:0] m_axi_rresp;
    input wire m_axi_rlast;
    input wire m_axi_rvalid;
    output wire m_axi_rready;

    // AXI4 master write address
    output wire [HEM_AXI_ID_W-1:0] m_axi_awid;
    output wire [HEM_AXI_ADDR_W-1:0] m_axi_awaddr;
    output wire [AXI_LEN_W-1:0] m_axi_awlen;
    output wire [AXI_SIZE_W-1:0] m_axi_awsize;
    output wire [AXI_BURST_W-1:0] m_axi_awburst;
    output wire [AXI_CACHE_W-1:0] m_axi_awcache;
    output wire [AXI_PROT_W-1:0] m_axi_awprot;
    output wire m_axi_awvalid;
    input wire m_axi_awready;

    // AXI4 master write data
    output wire [HEM_AXI_DATA_W-1:0] m_axi_wdata;
    output wire [HEM_AXI_STRB_W-1:0] m_axi_wstrb;
    output wire m_axi_wlast;
    output wire m_axi_wvalid;
    input wire m_axi_wready;

    // AXI4 master write response
    input wire [HEM_AXI_ID_W-1:0] m_axi_bid;
    input wire [AXI_RESP_W-1:0] m_axi_bresp;
    input wire m_axi_bvalid;
    output wire m_axi_bready;

    output wire irq;

    // IMU sample stream
    input wire [HEM_KF_BEAT_W-1:0] s_imu_tdata;
    input wire s_imu_tvalid;
    output wire s_imu_tready;

    // Filter output stream
    output wire [HEM_KF_BEAT_W-1:0] m_kf_tdata;
    output wire m_kf_tvalid;
    input wire m_kf_tready;

    // Reset
    wire                                    rst_sync_n;

    // Active configuration
    wire                                    reg_mode_3d;
    wire                                    reg_unfold_en;
    wire                                    reg_early_stop_en;
    wire                                    reg_prior_valid;
    wire [                HEM_SENSOR_W-1:0] reg_sensor_count;
    wire [                   ALIAS_K_W-1:0] reg_alias_k;
    wire [                HEM_BUDGET_W-1:0] reg_budget;
    wire [                      SEED_W-1:0] reg_seed;
    wire [              HEM_AXI_ADDR_W-1:0] reg_desc_addr;
    wire [              HEM_AXI_ADDR_W-1:0] reg_ego_addr;
    wire [                      GATE_W-1:0] reg_range_min;
    wire [                      GATE_W-1:0] reg_range_max;
    wire [                      GATE_W-1:0] reg_snr_min;
    wire [                      GATE_W-1:0] reg_elev_max;
    wire [                   HEM_THR_W-1:0] reg_inlier_thr;
    wire [                   HEM_THR_W-1:0] reg_move_thr;
    wire [                   HEM_COS_W-1:0] reg_spread_cos;
    wire [                      COND_W-1:0] reg_cond_thr;
    wire [                  HEM_SPAN_W-1:0] reg_az_span_min;
    wire [                  HEM_SPAN_W-1:0] reg_el_span_min;
    wire [                   HEM_VEL_W-1:0] reg_prior_speed;
    wire [                   HEM_VEL_W-1:0] reg_prior_yaw;
    wire [                   HEM_VEL_W-1:0] reg_envelope;
    wire [                ALIAS_STEP_W-1:0] reg_alias_step;
    wire [                     RATIO_W-1:0] reg_prior_reject;
    wire [                     RATIO_W-1:0] reg_low_cons;
    wire [                 HEM_COUNT_W-1:0] reg_min_inliers;
    wire [               S*HEM_MOUNT_W-1:0] reg_mount_x;
    wire [               S*HEM_MOUNT_W-1:0] reg_mount_y;
    wire [               S*HEM_MOUNT_W-1:0] reg_mount_z;
    wire [               S*HEM_MOUNT_W-1:0] reg_mount_yaw;
    wire [               S*HEM_MOUNT_W-1:0] reg_mount_pitch;
    wire [               S*HEM_MOUNT_W-1:0] reg_mount_roll;
    wire [                  S*HEM_VU_W-1:0] reg_vunamb;
    wire [             HEM_NOISE_VAR_W-1:0] reg_noise_var;
    wire [                 HEM_HUBER_W-1:0] reg_huber;
    wire [                 HEM_ALPHA_W-1:0] reg_alpha_shift;
    wire [             HEM_MIN_SPEED_W-1:0] reg_min_speed;
    wire [           HEM_MONITOR_THR_W-1:0] reg_monitor_thr;
    wire                                    reg_start;
    wire                                    reg_start_busy;
    wire                                    reg_cfg_legal;

    // Frame controller
    wire                                    frm_commit;
    wire                                    frm_busy;
    wire                                    frm_setup_start;
    wire [          S*HEM_WRAP_RECIP_W-1:0] frm_wrap_recip;
    wire                                    frm_desc_start;
    wire                                    frm_ego_valid;
    wire [            EGO_WORDS*WORD_W-1:0] frm_ego_data;
    wire                                    frm_done;
    wire                                    frm_err_busy;
    wire                                    frm_err_config;
    wire                                    frm_axi_err;
    wire [                      WORD_W-1:0] frm_frame_count;
    wire [                      WORD_W-1:0] frm_frame_cycles;
    wire [                S*HEM_VEL3_W-1:0] frm_res_vel;
    wire [                    S*WORD_W-1:0] frm_res_fit;
    wire [                    S*WORD_W-1:0] frm_res_sets;
    wire [                    S*WORD_W-1:0] frm_res_span;
    wire [                S*HEM_VEL3_W-1:0] frm_rf_vel;
    wire [                 S*HEM_VAR_W-1:0] frm_rf_var;
    wire [                    S*WORD_W-1:0] frm_rf_stat;
    wire [S*HEM_REF_TRI*HEM_COV_WORD_W-1:0] frm_rf_cov;

    // DMA
    wire                                    dma_desc_ar_done;
    wire                                    dma_desc_done;
    wire                                    dma_load_start;
    wire [                HEM_SENSOR_W-1:0] dma_load_sensor;
    wire [                 HEM_COUNT_W-1:0] dma_load_count;
    wire [                      FAIL_W-1:0] dma_load_fail;
    wire [              HEM_AXI_ADDR_W-1:0] dma_load_label_addr;
    wire                                    dma_rec_valid;
    wire [              HEM_AXI_DATA_W-1:0] dma_rec_data;
    wire                                    dma_load_end;
    wire                                    dma_load_rd_err;
    wire                                    dma_load_relabel;
    wire                                    dma_lbl_ready;
    wire                                    dma_wr_idle;
    wire                                    dma_ego_done;
    wire                                    dma_bresp_err;
    wire [                HEM_SENSOR_W-1:0] dma_bresp_sensor;
    wire                                    dma_bresp_ego;
    wire                                    dma_err_desc_inc;
    wire                                    dma_err_rresp_inc;
    wire                                    dma_err_bresp_inc;
    wire                                    dma_bresp_ground;

    // Ingest
    wire                                    ing_det_valid;
    wire                                    ing_det_end;
    wire [                HEM_SENSOR_W-1:0] ing_det_sensor;
    wire [                 HEM_INDEX_W-1:0] ing_det_index;
    wire [                 HEM_ANGLE_W-1:0] ing_det_az;
    wire [                 HEM_ANGLE_W-1:0] ing_det_el;
    wire [               HEM_DOPPLER_W-1:0] ing_det_doppler;
    wire [                HEM_WEIGHT_W-1:0] ing_det_weight;
    wire                                    ing_det_accepted;
    wire [                     RANGE_W-1:0] ing_det_range;
    wire                                    ing_cmp_valid;
    wire [              HEM_CMP_ADDR_W-1:0] ing_cmp_addr;
    wire [                   HEM_CMP_W-1:0] ing_cmp_data;
    wire [                HEM_SENSOR_W-1:0] ing_meta_sensor;
    wire [                 HEM_COUNT_W-1:0] ing_meta_count;
    wire [                 HEM_COUNT_W-1:0] ing_meta_accepted;
    wire [                      FAIL_W-1:0] ing_meta_fail;
    wire [              HEM_AXI_ADDR_W-1:0] ing_meta_label_addr;
    wire [                  HEM_SPAN_W-1:0] ing_meta_az_span;
    wire [                  HEM_SPAN_W-1:0] ing_meta_el_span;
    wire [                      DROP_W-1:0] ing_drop_invalid;
    wire [                      DROP_W-1:0] ing_drop_range;
    wire [                      DROP_W-1:0] ing_drop_snr;
    wire [                      DROP_W-1:0] ing_drop_elev;

    // Direction-cosine unit
    wire                                    dcu_setup_done;
    wire                                    dcu_ent_valid;
    wire                                    dcu_ent_end;
    wire [                 HEM_INDEX_W-1:0] dcu_ent_index;
    wire [             HEM_ENTRY_GND_W-1:0] dcu_ent_data;

    // Store
    wire                                    sto_load_ready;
    wire                                    sto_fit_ready;
    wire [                HEM_SENSOR_W-1:0] sto_fit_sensor;
    wire [                 HEM_COUNT_W-1:0] sto_fit_count;
    wire [                 HEM_COUNT_W-1:0] sto_fit_accepted;
    wire [                      FAIL_W-1:0] sto_fit_fail;
    wire [              HEM_AXI_ADDR_W-1:0] sto_fit_label_addr;
    wire [                  HEM_SPAN_W-1:0] sto_fit_az_span;
    wire [                  HEM_SPAN_W-1:0] sto_fit_el_span;
    wire                                    sto_fscan_ready;
    wire                                    sto_fscan_valid;
    wire [                     ENT16_W-1:0] sto_fscan_data;
    wire                                    sto_rscan_valid;
    wire [                     ENT16_W-1:0] sto_rscan_data;
    wire                                    sto_rd_valid;
    wire [                 HEM_ENTRY_W-1:0] sto_rd_data;
    wire                                    sto_cmp_valid;
    wire [                   HEM_CMP_W-1:0] sto_cmp_data;
    wire                                    sto_lscan_valid;
    wire [                 ENT16_GND_W-1:0] sto_lscan_data;
    wire                                    sto_gscan_valid;
    wire [                 ENT16_GND_W-1:0] sto_gscan_data;
    // Half states are observed by the bound checkers only
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire [         HALVES*HALF_STATE_W-1:0] sto_half_state;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */

    // Fit scan port, shared by the scorer and the refiner

    // Sampler
    wire                                    smp_cmp_valid;
    wire [              HEM_CMP_ADDR_W-1:0] smp_cmp_addr;
    wire                                    smp_rd_valid;
    wire [                 HEM_INDEX_W-1:0] smp_rd_index;
    wire                                    smp_set_valid;
    wire                                    smp_set_eos;
    wire [               HEM_SET_CAP_W-1:0] smp_set_ordinal;
    // Drawn ordinals are observed by the bound checkers only
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire [        SET_SIZE*HEM_INDEX_W-1:0] smp_set_index;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire [           SET_SIZE*HEM_U3_W-1:0] smp_set_u;
    wire [      SET_SIZE*HEM_DOPPLER_W-1:0] smp_set_doppler;

    // Solver
    wire                                    slv_set_ready;
    wire                                    slv_hyp_valid;
    wire [                  HEM_VEL3_W-1:0] slv_hyp_vel;
    wire                                    slv_hyp_tag;
    wire                                    slv_hyp_set_first;
    wire                                    slv_hyp_eos;
    wire [                  HEM_VEL3_W-1:0] slv_prior_vel;

    // Hypothesis controller
    wire                                    hyp_fit_take;
    wire                                    hyp_fit_release;
    wire                                    hyp_fit_start;
    wire                                    hyp_fit_stop;
    wire [                HEM_SENSOR_W-1:0] hyp_fit_sensor;
    wire [                 HEM_COUNT_W-1:0] hyp_fit_accepted;
    wire                                    hyp_fit_3d;
    wire                                    hyp_hyp_ready;
    wire                                    hyp_batch_valid;
    wire [        HEM_BATCH*HEM_VEL3_W-1:0] hyp_batch_vel;
    wire [                   HEM_BATCH-1:0] hyp_batch_mask;
    wire [                 HEM_COUNT_W-1:0] hyp_batch_count;
    wire [                HEM_SENSOR_W-1:0] hyp_batch_sensor;
    wire                                    hyp_lab_start;
    wire [                HEM_SENSOR_W-1:0] hyp_lab_sensor;
    wire [                 HEM_COUNT_W-1:0] hyp_lab_count;
    wire [              HEM_AXI_ADDR_W-1:0] hyp_lab_label_addr;
    wire                                    hyp_lab_skip;
    wire                                    hyp_lab_vel_valid;
    wire [                  HEM_VEL3_W-1:0] hyp_lab_vel;
    wire                                    hyp_lab_3d;
    wire                                    hyp_lab_relabel;
    wire                                    hyp_res_valid;
    wire [                HEM_SENSOR_W-1:0] hyp_res_sensor;
    wire [                       FLG_W-1:0] hyp_res_flags;
    wire [                 HEM_COUNT_W-1:0] hyp_res_inliers;
    wire [                 HEM_COUNT_W-1:0] hyp_res_accepted;
    wire [                HEM_BUDGET_W-1:0] hyp_res_hyps;
    wire [               HEM_SET_CAP_W-1:0] hyp_res_sets;
    wire [                  HEM_VEL3_W-1:0] hyp_res_vel;
    wire [                  HEM_SPAN_W-1:0] hyp_res_az_span;
    wire [                  HEM_SPAN_W-1:0] hyp_res_el_span;
    wire                                    hyp_ref_start;
    wire [                HEM_SENSOR_W-1:0] hyp_ref_sensor;
    wire                                    hyp_ref_run;
    wire                                    hyp_ref_3d;
    wire [                 HEM_COUNT_W-1:0] hyp_ref_count;
    wire [                  HEM_VEL3_W-1:0] hyp_ref_vel;
    wire [                  HEM_VEL3_W-1:0] hyp_ref_fallback;
    wire                                    hyp_ref_prior_rej;
    wire                                    hyp_ref_prior_conf;
    wire                                    hyp_ref_best_valid;
    wire [                  HEM_VEL3_W-1:0] hyp_ref_best_vel;

    // Scorer
    wire                                    scr_batch_ready;
    wire                                    scr_scan_valid;
    wire [                   HEM_ROW_W-1:0] scr_scan_row;
    wire                                    scr_res_valid;
    wire [        HEM_BATCH*HEM_COST_W-1:0] scr_res_cost;
    wire [       HEM_BATCH*HEM_COUNT_W-1:0] scr_res_inliers;

    // Refiner
    wire                                    ref_ready;
    wire                                    ref_done;
    wire [                HEM_SENSOR_W-1:0] ref_sensor;
    wire                                    ref_refined;
    wire                                    ref_usable;
    wire [                       FLG_W-1:0] ref_flags;
    wire [                  HEM_VEL3_W-1:0] ref_vel;
    wire [                 HEM_COUNT_W-1:0] ref_inliers;
    wire [                   HEM_VAR_W-1:0] ref_var;
    wire [              HEM_REF_STATES-1:0] ref_fixed;
    wire [  HEM_REF_TRI*HEM_COV_WORD_W-1:0] ref_cov;
    wire [       HEM_REF_TRI*HEM_FLT_W-1:0] ref_info;
    wire [    HEM_REF_STATES*HEM_FLT_W-1:0] ref_infovec;
    wire                                    ref_scan_valid;
    wire [                   HEM_ROW_W-1:0] ref_scan_row;

    // Fusion
    wire                                    fus_done;
    wire [                     TWIST_W-1:0] fus_twist;
    wire [                 TWIST_COV_W-1:0] fus_cov;
    wire [            HEM_TWIST_WORD_W-1:0] fus_status;
    wire                                    fus_degenerate;
    wire [                           S-1:0] fus_misaligned;
    wire [             S*HEM_YAW_ERR_W-1:0] fus_yaw_err;
    wire                                    fus_vote_valid;
    wire [                           S-1:0] fus_vote_out;
    wire                                    fus_relabel_valid;
    wire [                S*HEM_VEL3_W-1:0] fus_relabel_vel;

    // Labeler
    wire                                    lab_ready;
    wire                                    lab_done;
    wire                                    lab_scan_valid;
    wire [                   HEM_ROW_W-1:0] lab_scan_row;
    wire                                    lab_wr_start;
    wire [                HEM_SENSOR_W-1:0] lab_wr_sensor;
    wire [              HEM_AXI_ADDR_W-1:0] lab_wr_addr;
    wire [                 HEM_COUNT_W-1:0] lab_wr_count;
    wire                                    lab_beat_valid;
    wire [              HEM_AXI_DATA_W-1:0] lab_beat_data;

    // Twist filter configuration
    wire                                    reg_kf_en;
    wire                                    reg_kf_out_en;
    wire [            KF_CTRL_REJECT_W-1:0] reg_kf_reject_max;
    wire [               HEM_KF_TIME_W-1:0] reg_kf_frame_time;
    wire [              HEM_AXI_ADDR_W-1:0] reg_kf_rec_addr;
    wire [                      WORD_W-1:0] reg_kf_tick;
    wire [                      WORD_W-1:0] reg_kf_gap;
    wire [                      WORD_W-1:0] reg_kf_timeout;
    wire [                    KF_S16_W-1:0] reg_kf_gate;
    wire [                    KF_S16_W-1:0] reg_kf_q_acc;
    wire [                    KF_S16_W-1:0] reg_kf_q_att;
    wire [                    KF_S16_W-1:0] reg_kf_q_abias;
    wire [                    KF_S16_W-1:0] reg_kf_q_gbias;
    wire [                    KF_S16_W-1:0] reg_kf_r_gyro;
    wire [                    KF_S16_W-1:0] reg_kf_r_vz;
    wire [                    KF_S16_W-1:0] reg_kf_p0_vel;
    wire [                    KF_S16_W-1:0] reg_kf_p0_att;
    wire [                    KF_S16_W-1:0] reg_kf_p0_abias;
    wire [                    KF_S16_W-1:0] reg_kf_p0_gbias;
    wire [                      WORD_W-1:0] reg_kf_att_init;
    wire                                    reg_kf_snap_req;

    // Twist filter
    wire                                    kf_rec_valid;
    wire [              HEM_AXI_ADDR_W-1:0] kf_rec_addr;
    wire [                HEM_KF_REC_W-1:0] kf_rec_data;
    wire                                    dma_kf_rec_ready;
    wire                                    dma_kf_bresp;
    wire                                    dma_kf_bresp_err;
    wire                                    kf_done;
    wire                                    kf_err;
    wire [             HEM_KF_COUNTERS-1:0] kf_cnt_inc;
    wire [                      WORD_W-1:0] kf_status;
    wire [                   KF_SNAP_W-1:0] kf_snap;
    wire [                   KF_SNAP_W-1:0] kf_snap_live;

    // Fusion hand-over to the filter
    wire [                   KF_INFO_W-1:0] fus_kf_info;
    wire [                KF_INFOVEC_W-1:0] fus_kf_infovec;
    wire [            HEM_TWIST_STATES-1:0] fus_kf_held;
    wire [            HEM_TWIST_STATES-1:0] fus_kf_failed;

    // Calibration configuration
    wire [                      WORD_W-1:0] reg_cal_ctrl;
    wire                                    reg_cal_en;
    wire [                           S-1:0] reg_cal_clear;
    wire [              HEM_AXI_ADDR_W-1:0] reg_cal_rec_addr;
    wire [                    KF_S16_W-1:0] reg_cal_sigma;
    wire [                 CAL_ANGLE_W-1:0] reg_cal_gate;
    wire [                    KF_S16_W-1:0] reg_cal_eps;
    wire [                    KF_S16_W-1:0] reg_cal_var_thr;
    wire [                      WORD_W-1:0] reg_cal_step;
    wire [                 CAL_ANGLE_W-1:0] reg_cal_alat;
    wire                                    frm_cal_hold;

    // Calibration hand-overs
    wire [                S*CAL_GEOM_W-1:0] dcu_cal_geom;
    wire [                S*CAL_PRED_W-1:0] fus_cal_pred;
    wire [                S*CAL_KIND_W-1:0] fus_cal_kind;
    wire [                           S-1:0] fus_cal_vert;
    wire                                    cal_busy;
    wire [                S*CAL_CORR_W-1:0] cal_corr;
    wire                                    cal_corr_apply;
    wire [                           S-1:0] cal_misaligned;
    wire                                    cal_rec_valid;
    wire [              HEM_AXI_ADDR_W-1:0] cal_rec_addr;
    wire [                 CAL_BEATS_W-1:0] cal_rec_beats;
    wire [                   CAL_REC_W-1:0] cal_rec_data;
    wire                                    dma_cal_rec_ready;
    wire                                    dma_cal_bresp;
    wire                                    dma_cal_bresp_err;
    wire                                    cal_done;
    wire                                    cal_wr_err;
    wire                                    cal_steps_inc;
    wire [                CAL_STATUS_W-1:0] cal_status;
    wire [         S*CAL_READOUT_GND_W-1:0] cal_readout;

    // Ground configuration
    wire [                      WORD_W-1:0] reg_gnd_ctrl;
    wire [                      WORD_W-1:0] reg_gnd_window;
    wire [                      WORD_W-1:0] reg_gnd_gate1;
    wire [                      WORD_W-1:0] reg_gnd_gate2;
    wire [                      WORD_W-1:0] reg_gnd_band;
    wire [                      WORD_W-1:0] reg_gnd_fit;
    wire [                      WORD_W-1:0] reg_gnd_noise;
    wire [                      WORD_W-1:0] reg_gnd_stray;
    wire [                      WORD_W-1:0] reg_gnd_suspect;
    wire [                      WORD_W-1:0] reg_gnd_frame_gate;
    wire [              HEM_AXI_ADDR_W-1:0] reg_gnd_rec_addr;
    wire [              GND_GROUND_Z_W-1:0] reg_ground_z;
    wire [              GND_CAL_GATE_W-1:0] reg_gnd_cal_gate;
    wire [                 GND_SIGMA_W-1:0] reg_gnd_sigma;
    wire [                           S-1:0] reg_gnd_clear;
    wire                                    reg_gnd_clear_z;

    // Ground unit
    wire                                    gnd_ready;
    wire                                    gnd_half_take;
    wire                                    gnd_scan_valid;
    wire [                   HEM_ROW_W-1:0] gnd_scan_row;
    wire                                    gnd_lab_start;
    wire [                HEM_SENSOR_W-1:0] gnd_lab_sensor;
    wire [                 HEM_COUNT_W-1:0] gnd_lab_count;
    wire [              HEM_AXI_ADDR_W-1:0] gnd_lab_label_addr;
    wire                                    gnd_lab_skip;
    wire                                    gnd_lab_vel_valid;
    wire [                  HEM_VEL3_W-1:0] gnd_lab_vel;
    wire [                 GND_PLANE_W-1:0] gnd_lab_plane;
    wire                                    gnd_lab_ground_valid;
    wire [                   GND_TOL_W-1:0] gnd_lab_band;
    wire [                      WORD_W-1:0] gnd_lab_window;
    wire                                    gnd_job_valid;
    wire [              GND_JOB_KIND_W-1:0] gnd_job_kind;
    wire [                HEM_SENSOR_W-1:0] gnd_job_sensor;
    wire [                     GND_N_W-1:0] gnd_job_count;
    wire                                    gnd_job_enough;
    wire [                  GND_HELD_W-1:0] gnd_job_held;
    wire [                  GND_SUMS_W-1:0] gnd_job_sums;
    wire [                           S-1:0] gnd_job_planes;
    wire [                S*GND_HELD_W-1:0] gnd_job_held_all;
    wire                                    cal_gjob_ready;
    wire                                    cal_gjob_done;
    wire                                    cal_gjob_valid;
    wire [                 GND_PLANE_W-1:0] cal_gjob_plane;
    wire [                  GND_HELD_W-1:0] cal_gjob_held;
    wire [             GND_JOB_WORDS_W-1:0] cal_gjob_words;
    wire [              GND_ROAD_JOB_W-1:0] cal_gjob_road;
    wire [                           S-1:0] cal_gjob_suspect;
    wire [                           S-1:0] cal_gjob_ref;
    wire [                S*GND_ROWS_W-1:0] cal_gjob_rows;
    wire                                    gnd_active;
    wire                                    gnd_rec_en;
    wire                                    gnd_fused_done;
    wire [                S*GND_ROWS_W-1:0] gnd_cal_rows;
    wire                                    gnd_rec_valid;
    wire [              HEM_AXI_ADDR_W-1:0] gnd_rec_addr;
    wire [             GND_REC_BEATS_W-1:0] gnd_rec_beats;
    wire [                   GND_REC_W-1:0] gnd_rec_data;
    wire                                    dma_gnd_rec_ready;
    wire                                    dma_gnd_bresp;
    wire                                    dma_gnd_bresp_err;
    wire [                GND_STATUS_W-1:0] gnd_status;
    wire [                   GND_CNT_W-1:0] gnd_cnt_inc;
    wire [           S*GND_READOUT_W-1:0] gnd_readout;
    wire [              GND_ROAD_OUT_W-1:0] gnd_road;

    // Tell fusion whether the active copy enables calibration
    assign reg_cal_en      = reg_cal_ctrl[CAL_CTRL_EN];

    // Reset synchronizer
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
        .fus_vote_valid   (fus_vote_valid),
        .fus_vote_out     (fus_vote_out),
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

    hem_dma u_dma (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .m_axi_arid         (m_axi_arid),
        .m_axi_araddr       (m_axi_araddr),
        .m_axi_arlen        (m_axi_arlen),
        .m_axi_arsize       (m_axi_arsize),
        .m_axi_arburst      (m_axi_arburst),
        .m_axi_arcache      (m_axi_arcache),
        .m_axi_arprot       (m_axi_arprot),
        .m_axi_arvalid      (m_axi_arvalid),
        .m_axi_arready      (m_axi_arready),
        .m_axi_rid          (m_axi_rid),
        .m_axi_rdata        (m_axi_rdata),
        .m_axi_rresp        (m_axi_rresp),
        .m_axi_rlast        (m_axi_rlast),
        .m_axi_rvalid       (m_axi_rvalid),
        .m_axi_rready       (m_axi_rready),
        .m_axi_awid         (m_axi_awid),
        .m_axi_awaddr       (m_axi_awaddr),
        .m_axi_awlen        (m_axi_awlen),
        .m_axi_awsize       (m_axi_awsize),
        .m_axi_awburst      (m_axi_awburst),
        .m_axi_awcache      (m_axi_awcache),
        .m_axi_awprot       (m_axi_awprot),
        .m_axi_awvalid      (m_axi_awvalid),
        .m_axi_awready      (m_axi_awready),
        .m_axi_wdata        (m_axi_wdata),
        .m_axi_wstrb        (m_axi_wstrb),
        .m_axi_wlast        (m_axi_wlast),
        .m_axi_wvalid       (m_axi_wvalid),
        .m_axi_wready       (m_axi_wready),
        .m_axi_bid          (m_axi_bid),
        .m_axi_bresp        (m_axi_bresp),
        .m_axi_bvalid       (m_axi_bvalid),
        .m_axi_bready       (m_axi_bready),
        .frm_desc_start     (frm_desc_start),
        .reg_desc_addr      (reg_desc_addr),
        .reg_sensor_count   (reg_sensor_count),
        .sto_load_ready     (sto_load_ready),
        .fus_vote_valid     (fus_vote_valid),
        .fus_vote_out       (fus_vote_out),
        .lab_wr_start       (lab_wr_start),
        .lab_wr_sensor      (lab_wr_sensor),
        .lab_wr_addr        (lab_wr_addr),
        .lab_wr_count       (lab_wr_count),
        .lab_beat_valid     (lab_beat_valid),
        .lab_beat_data      (lab_beat_data),
        .frm_ego_valid      (frm_ego_valid),
        .frm_ego_data       (frm_ego_data),
        .reg_ego_addr       (reg_ego_addr),
        .dma_desc_ar_done   (dma_desc_ar_done),
        .dma_desc_done      (dma_desc_done),
        .dma_load_start     (dma_load_start),
        .dma_load_sensor    (dma_load_sensor),
        .dma_load_count     (dma_load_count),
        .dma_load_fail      (dma_load_fail),
        .dma_load_label_addr(dma_load_label_addr),
        .dma_rec_valid      (dma_rec_valid),
        .dma_rec_data       (dma_rec_data),
        .dma_load_end       (dma_load_end),
        .dma_load_rd_err    (dma_load_rd_err),
        .dma_load_relabel   (dma_load_relabel),
        .dma_lbl_ready      (dma_lbl_ready),
        .dma_wr_idle        (dma_wr_idle),
        .dma_ego_done       (dma_ego_done),
        .dma_bresp_err      (dma_bresp_err),
        .dma_bresp_sensor   (dma_bresp_sensor),
        .dma_bresp_ego      (dma_bresp_ego),
        .dma_err_desc_inc   (dma_err_desc_inc),
        .dma_err_rresp_inc  (dma_err_rresp_inc),
        .dma_err_bresp_inc  (dma_err_bresp_inc),
        .kf_rec_valid       (kf_rec_valid),
        .kf_rec_addr        (kf_rec_addr),
        .kf_rec_data        (kf_rec_data),
        .dma_kf_rec_ready   (dma_kf_rec_ready),
        .dma_kf_bresp       (dma_kf_bresp),
        .dma_kf_bresp_err   (dma_kf_bresp_err),
        .cal_rec_valid      (cal_rec_valid),
        .cal_rec_addr       (cal_rec_addr),
        .cal_rec_beats      (cal_rec_beats),
        .cal_rec_data       (cal_rec_data),
        .dma_cal_rec_ready  (dma_cal_rec_ready),
        .dma_cal_bresp      (dma_cal_bresp),
        .dma_cal_bresp_err  (dma_cal_bresp_err),
        .gnd_rec_valid      (gnd_rec_valid),
        .gnd_rec_addr       (gnd_rec_addr),
        .gnd_rec_beats      (gnd_rec_beats),
        .gnd_rec_data       (gnd_rec_data),
        .dma_gnd_rec_ready  (dma_gnd_rec_ready),
        .dma_gnd_bresp      (dma_gnd_bresp),
        .dma_gnd_bresp_err  (dma_gnd_bresp_err),
        .dma_bresp_ground   (dma_bresp_ground)
    );

    hem_ingest u_ingest (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .frm_commit         (frm_commit),
        .reg_range_min      (reg_range_min),
        .reg_range_max      (reg_range_max),
        .reg_snr_min        (reg_snr_min),
        .reg_elev_max       (reg_elev_max),
        .dma_load_start     (dma_load_start),
        .dma_load_sensor    (dma_load_sensor),
        .dma_load_count     (dma_load_count),
        .dma_load_fail      (dma_load_fail),
        .dma_load_label_addr(dma_load_label_addr),
        .dma_rec_valid      (dma_rec_valid),
        .dma_rec_data       (dma_rec_data),
        .dma_load_end       (dma_load_end),
        .dma_load_rd_err    (dma_load_rd_err),
        .dma_load_relabel   (dma_load_relabel),
        .ing_det_valid      (ing_det_valid),
        .ing_det_end        (ing_det_end),
        .ing_det_sensor     (ing_det_sensor),
        .ing_det_index      (ing_det_index),
        .ing_det_az         (ing_det_az),
        .ing_det_el         (ing_det_el),
        .ing_det_doppler    (ing_det_doppler),
        .ing_det_weight     (ing_det_weight),
        .ing_det_accepted   (ing_det_accepted),
        .ing_det_range      (ing_det_range),
        .ing_cmp_valid      (ing_cmp_valid),
        .ing_cmp_addr       (ing_cmp_addr),
        .ing_cmp_data       (ing_cmp_data),
        .ing_meta_sensor    (ing_meta_sensor),
        .ing_meta_count     (ing_meta_count),
        .ing_meta_accepted  (ing_meta_accepted),
        .ing_meta_fail      (ing_meta_fail),
        .ing_meta_label_addr(ing_meta_label_addr),
        .ing_meta_az_span   (ing_meta_az_span),
        .ing_meta_el_span   (ing_meta_el_span),
        .ing_drop_invalid   (ing_drop_invalid),
        .ing_drop_range     (ing_drop_range),
        .ing_drop_snr       (ing_drop_snr),
        .ing_drop_elev      (ing_drop_elev)
    );

    hem_dcu u_dcu (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .frm_setup_start (frm_setup_start),
        .reg_mount_yaw   (reg_mount_yaw),
        .reg_mount_pitch (reg_mount_pitch),
        .reg_mount_roll  (reg_mount_roll),
        .cal_corr        (cal_corr),
        .cal_corr_apply  (cal_corr_apply),
        .ing_det_valid   (ing_det_valid),
        .ing_det_end     (ing_det_end),
        .ing_det_sensor  (ing_det_sensor),
        .ing_det_index   (ing_det_index),
        .ing_det_az      (ing_det_az),
        .ing_det_el      (ing_det_el),
        .ing_det_doppler (ing_det_doppler),
        .ing_det_weight  (ing_det_weight),
        .ing_det_accepted(ing_det_accepted),
        .ing_det_range   (ing_det_range),
        .dcu_setup_done  (dcu_setup_done),
        .dcu_cal_geom    (dcu_cal_geom),
        .dcu_ent_valid   (dcu_ent_valid),
        .dcu_ent_end     (dcu_ent_end),
        .dcu_ent_index   (dcu_ent_index),
        .dcu_ent_data    (dcu_ent_data)
    );

    hem_store u_store (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .frm_commit         (frm_commit),
        .dma_load_start     (dma_load_start),
        .dcu_ent_valid      (dcu_ent_valid),
        .dcu_ent_end        (dcu_ent_end),
        .dcu_ent_index      (dcu_ent_index),
        .dcu_ent_data       (dcu_ent_data),
        .ing_cmp_valid      (ing_cmp_valid),
        .ing_cmp_addr       (ing_cmp_addr),
        .ing_cmp_data       (ing_cmp_data),
        .ing_meta_sensor    (ing_meta_sensor),
        .ing_meta_count     (ing_meta_count),
        .ing_meta_accepted  (ing_meta_accepted),
        .ing_meta_fail      (ing_meta_fail),
        .ing_meta_label_addr(ing_meta_label_addr),
        .ing_meta_az_span   (ing_meta_az_span),
        .ing_meta_el_span   (ing_meta_el_span),
        .hyp_fit_take       (hyp_fit_take),
        .hyp_fit_release    (hyp_fit_release),
        .gnd_half_take      (gnd_half_take),
        .gnd_lab_start      (gnd_lab_start),
        .lab_done           (lab_done),
        .scr_scan_valid     (scr_scan_valid),
        .scr_scan_row       (scr_scan_row),
        .smp_rd_valid       (smp_rd_valid),
        .smp_rd_index       (smp_rd_index),
        .smp_cmp_valid      (smp_cmp_valid),
        .smp_cmp_addr       (smp_cmp_addr),
        .ref_scan_valid     (ref_scan_valid),
        .ref_scan_row       (ref_scan_row),
        .lab_scan_valid     (lab_scan_valid),
        .lab_scan_row       (lab_scan_row),
        .gnd_scan_valid     (gnd_scan_valid),
        .gnd_scan_row       (gnd_scan_row),
        .sto_load_ready     (sto_load_ready),
        .sto_fit_ready      (sto_fit_ready),
        .sto_fit_sensor     (sto_fit_sensor),
        .sto_fit_count      (sto_fit_count),
        .sto_fit_accepted   (sto_fit_accepted),
        .sto_fit_fail       (sto_fit_fail),
        .sto_fit_label_addr (sto_fit_label_addr),
        .sto_fit_az_span    (sto_fit_az_span),
        .sto_fit_el_span    (sto_fit_el_span),
        .sto_fscan_ready    (sto_fscan_ready),
        .sto_fscan_valid    (sto_fscan_valid),
        .sto_fscan_data     (sto_fscan_data),
        .sto_rd_valid       (sto_rd_valid),
        .sto_rd_data        (sto_rd_data),
        .sto_cmp_valid      (sto_cmp_valid),
        .sto_cmp_data       (sto_cmp_data),
        .sto_rscan_valid    (sto_rscan_valid),
        .sto_rscan_data     (sto_rscan_data),
        .sto_lscan_valid    (sto_lscan_valid),
        .sto_lscan_data     (sto_lscan_data),
        .sto_gscan_valid    (sto_gscan_valid),
        .sto_gscan_data     (sto_gscan_data),
        .sto_half_state     (sto_half_state)
    );

    hem_sampler u_sampler (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .reg_seed        (reg_seed),
        .reg_budget      (reg_budget),
        .reg_spread_cos  (reg_spread_cos),
        .hyp_fit_start   (hyp_fit_start),
        .hyp_fit_stop    (hyp_fit_stop),
        .hyp_fit_sensor  (hyp_fit_sensor),
        .hyp_fit_accepted(hyp_fit_accepted),
        .hyp_fit_3d      (hyp_fit_3d),
        .smp_cmp_valid   (smp_cmp_valid),
        .smp_cmp_addr    (smp_cmp_addr),
        .sto_cmp_valid   (sto_cmp_valid),
        .sto_cmp_data    (sto_cmp_data),
        .smp_rd_valid    (smp_rd_valid),
        .smp_rd_index    (smp_rd_index),
        .sto_rd_valid    (sto_rd_valid),
        .sto_rd_data     (sto_rd_data),
        .smp_set_valid   (smp_set_valid),
        .smp_set_eos     (smp_set_eos),
        .smp_set_ordinal (smp_set_ordinal),
        .smp_set_index   (smp_set_index),
        .smp_set_u       (smp_set_u),
        .smp_set_doppler (smp_set_doppler),
        .slv_set_ready   (slv_set_ready)
    );

    hem_solver u_solver (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .reg_prior_valid  (reg_prior_valid),
        .reg_prior_speed  (reg_prior_speed),
        .reg_prior_yaw    (reg_prior_yaw),
        .reg_mount_x      (reg_mount_x),
        .reg_mount_y      (reg_mount_y),
        .reg_envelope     (reg_envelope),
        .reg_unfold_en    (reg_unfold_en),
        .reg_alias_k      (reg_alias_k),
        .reg_alias_step   (reg_alias_step),
        .reg_vunamb       (reg_vunamb),
        .reg_cond_thr     (reg_cond_thr),
        .frm_wrap_recip   (frm_wrap_recip),
        .hyp_fit_start    (hyp_fit_start),
        .hyp_fit_stop     (hyp_fit_stop),
        .hyp_fit_sensor   (hyp_fit_sensor),
        .hyp_fit_3d       (hyp_fit_3d),
        .smp_set_valid    (smp_set_valid),
        .smp_set_eos      (smp_set_eos),
        .smp_set_ordinal  (smp_set_ordinal),
        .smp_set_u        (smp_set_u),
        .smp_set_doppler  (smp_set_doppler),
        .slv_set_ready    (slv_set_ready),
        .slv_hyp_valid    (slv_hyp_valid),
        .slv_hyp_vel      (slv_hyp_vel),
        .slv_hyp_tag      (slv_hyp_tag),
        .slv_hyp_set_first(slv_hyp_set_first),
        .slv_hyp_eos      (slv_hyp_eos),
        .hyp_hyp_ready    (hyp_hyp_ready),
        .slv_prior_vel    (slv_prior_vel)
    );

    hem_hypctl u_hypctl (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .frm_commit        (frm_commit),
        .reg_mode_3d       (reg_mode_3d),
        .reg_early_stop_en (reg_early_stop_en),
        .reg_prior_valid   (reg_prior_valid),
        .reg_budget        (reg_budget),
        .reg_prior_reject  (reg_prior_reject),
        .reg_low_cons      (reg_low_cons),
        .reg_min_inliers   (reg_min_inliers),
        .reg_az_span_min   (reg_az_span_min),
        .reg_el_span_min   (reg_el_span_min),
        .sto_fit_ready     (sto_fit_ready),
        .sto_fit_sensor    (sto_fit_sensor),
        .sto_fit_count     (sto_fit_count),
        .sto_fit_accepted  (sto_fit_accepted),
        .sto_fit_fail      (sto_fit_fail),
        .sto_fit_label_addr(sto_fit_label_addr),
        .sto_fit_az_span   (sto_fit_az_span),
        .sto_fit_el_span   (sto_fit_el_span),
        .hyp_fit_take      (hyp_fit_take),
        .hyp_fit_release   (hyp_fit_release),
        .hyp_fit_start     (hyp_fit_start),
        .hyp_fit_stop      (hyp_fit_stop),
        .hyp_fit_sensor    (hyp_fit_sensor),
        .hyp_fit_accepted  (hyp_fit_accepted),
        .hyp_fit_3d        (hyp_fit_3d),
        .slv_hyp_valid     (slv_hyp_valid),
        .slv_hyp_vel       (slv_hyp_vel),
        .slv_hyp_tag       (slv_hyp_tag),
        .slv_hyp_set_first (slv_hyp_set_first),
        .slv_hyp_eos       (slv_hyp_eos),
        .hyp_hyp_ready     (hyp_hyp_ready),
        .slv_prior_vel     (slv_prior_vel),
        .hyp_batch_valid   (hyp_batch_valid),
        .hyp_batch_vel     (hyp_batch_vel),
        .hyp_batch_mask    (hyp_batch_mask),
        .hyp_batch_count   (hyp_batch_count),
        .hyp_batch_sensor  (hyp_batch_sensor),
        .scr_batch_ready   (scr_batch_ready),
        .scr_res_valid     (scr_res_valid),
        .scr_res_cost      (scr_res_cost),
        .scr_res_inliers   (scr_res_inliers),
        .gnd_ready         (gnd_ready),
        .hyp_lab_start     (hyp_lab_start),
        .hyp_lab_sensor    (hyp_lab_sensor),
        .hyp_lab_count     (hyp_lab_count),
        .hyp_lab_label_addr(hyp_lab_label_addr),
        .hyp_lab_skip      (hyp_lab_skip),
        .hyp_lab_vel_valid (hyp_lab_vel_valid),
        .hyp_lab_vel       (hyp_lab_vel),
        .hyp_lab_3d        (hyp_lab_3d),
        .hyp_lab_relabel   (hyp_lab_relabel),
        .hyp_res_valid     (hyp_res_valid),
        .hyp_res_sensor    (hyp_res_sensor),
        .hyp_res_flags     (hyp_res_flags),
        .hyp_res_inliers   (hyp_res_inliers),
        .hyp_res_accepted  (hyp_res_accepted),
        .hyp_res_hyps      (hyp_res_hyps),
        .hyp_res_sets      (hyp_res_sets),
        .hyp_res_vel       (hyp_res_vel),
        .hyp_res_az_span   (hyp_res_az_span),
        .hyp_res_el_span   (hyp_res_el_span),
        .ref_ready         (ref_ready),
        .ref_done          (ref_done),
        .ref_refined       (ref_refined),
        .ref_flags         (ref_flags),
        .ref_vel           (ref_vel),
        .hyp_ref_start     (hyp_ref_start),
        .hyp_ref_sensor    (hyp_ref_sensor),
        .hyp_ref_run       (hyp_ref_run),
        .hyp_ref_3d        (hyp_ref_3d),
        .hyp_ref_count     (hyp_ref_count),
        .hyp_ref_vel       (hyp_ref_vel),
        .hyp_ref_fallback  (hyp_ref_fallback),
        .hyp_ref_prior_rej (hyp_ref_prior_rej),
        .hyp_ref_prior_conf(hyp_ref_prior_conf),
        .hyp_ref_best_valid(hyp_ref_best_valid),
        .hyp_ref_best_vel  (hyp_ref_best_vel),
        .fus_vote_valid    (fus_vote_valid),
        .fus_relabel_valid (fus_relabel_valid),
        .fus_relabel_vel   (fus_relabel_vel)
    );

    hem_scorer u_scorer (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .reg_inlier_thr  (reg_inlier_thr),
        .reg_unfold_en   (reg_unfold_en),
        .reg_vunamb      (reg_vunamb),
        .frm_wrap_recip  (frm_wrap_recip),
        .hyp_batch_valid (hyp_batch_valid),
        .hyp_batch_vel   (hyp_batch_vel),
        .hyp_batch_mask  (hyp_batch_mask),
        .hyp_batch_count (hyp_batch_count),
        .hyp_batch_sensor(hyp_batch_sensor),
        .scr_batch_ready (scr_batch_ready),
        .scr_scan_valid  (scr_scan_valid),
        .scr_scan_row    (scr_scan_row),
        .sto_fscan_ready (sto_fscan_ready),
        .sto_fscan_valid (sto_fscan_valid),
        .sto_fscan_data  (sto_fscan_data),
        .scr_res_valid   (scr_res_valid),
        .scr_res_cost    (scr_res_cost),
        .scr_res_inliers (scr_res_inliers)
    );

    hem_refiner u_refiner (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .reg_inlier_thr  (reg_inlier_thr),
        .reg_huber       (reg_huber),
        .reg_noise_var   (reg_noise_var),
        .reg_min_inliers (reg_min_inliers),
        .reg_unfold_en   (reg_unfold_en),
        .reg_prior_valid (reg_prior_valid),
        .reg_vunamb      (reg_vunamb),
        .frm_wrap_recip  (frm_wrap_recip),
        .hyp_ref_start   (hyp_ref_start),
        .hyp_ref_sensor  (hyp_ref_sensor),
        .hyp_ref_run     (hyp_ref_run),
        .hyp_ref_3d      (hyp_ref_3d),
        .hyp_ref_count   (hyp_ref_count),
        .hyp_ref_vel     (hyp_ref_vel),
        .hyp_ref_fallback(hyp_ref_fallback),
        .ref_ready       (ref_ready),
        .ref_done        (ref_done),
        .ref_sensor      (ref_sensor),
        .ref_refined     (ref_refined),
        .ref_usable      (ref_usable),
        .ref_flags       (ref_flags),
        .ref_vel         (ref_vel),
        .ref_inliers     (ref_inliers),
        .ref_var         (ref_var),
        .ref_fixed       (ref_fixed),
        .ref_cov         (ref_cov),
        .ref_info        (ref_info),
        .ref_infovec     (ref_infovec),
        .ref_scan_valid  (ref_scan_valid),
        .ref_scan_row    (ref_scan_row),
        .sto_fscan_ready (1'b1),
        .sto_fscan_valid (sto_rscan_valid),
        .sto_fscan_data  (sto_rscan_data)
    );

    hem_fusion u_fusion (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .frm_commit      (frm_commit),
        .reg_mode_3d     (reg_mode_3d),
        .reg_sensor_count(reg_sensor_count),
        .reg_prior_valid (reg_prior_valid),
        .reg_prior_speed (reg_prior_speed),
        .reg_prior_yaw   (reg_prior_yaw),
        .reg_inlier_thr  (reg_inlier_thr),
        .reg_mount_x     (reg_mount_x),
        .reg_mount_y     (reg_mount_y),
        .reg_mount_z     (reg_mount_z),
        .reg_mount_yaw   (reg_mount_yaw),
        .reg_alpha_shift (reg_alpha_shift),
        .reg_min_speed   (reg_min_speed),
        .reg_monitor_thr (reg_monitor_thr),
        .reg_cal_en      (reg_cal_en),
        .reg_cal_clear   (reg_cal_clear),
        .ref_done        (ref_done),
        .ref_sensor      (ref_sensor),
        .ref_usable      (ref_usable),
        .ref_vel         (ref_vel),
        .ref_info        (ref_info),
        .ref_infovec     (ref_infovec),
        .hyp_ref_prior_rej (hyp_ref_prior_rej),
        .hyp_ref_prior_conf(hyp_ref_prior_conf),
        .hyp_ref_best_valid(hyp_ref_best_valid),
        .hyp_ref_best_vel(hyp_ref_best_vel),
        .fus_done        (fus_done),
        .fus_twist       (fus_twist),
        .fus_cov         (fus_cov),
        .fus_status      (fus_status),
        .fus_degenerate  (fus_degenerate),
        .fus_misaligned  (fus_misaligned),
        .fus_yaw_err     (fus_yaw_err),
        .fus_vote_valid  (fus_vote_valid),
        .fus_vote_out    (fus_vote_out),
        .fus_relabel_valid(fus_relabel_valid),
        .fus_relabel_vel (fus_relabel_vel),
        .fus_kf_info     (fus_kf_info),
        .fus_kf_infovec  (fus_kf_infovec),
        .fus_kf_held     (fus_kf_held),
        .fus_kf_failed   (fus_kf_failed),
        .fus_cal_pred    (fus_cal_pred),
        .fus_cal_kind    (fus_cal_kind),
        .fus_cal_vert    (fus_cal_vert)
    );

    hem_cal u_cal (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .frm_setup_start  (frm_setup_start),
        .reg_cal_ctrl     (reg_cal_ctrl),
        .reg_cal_step     (reg_cal_step),
        .reg_cal_rec_addr (reg_cal_rec_addr),
        .reg_cal_sigma    (reg_cal_sigma),
        .reg_cal_eps      (reg_cal_eps),
        .reg_cal_var_thr  (reg_cal_var_thr),
        .reg_cal_gate     (reg_cal_gate),
        .reg_cal_alat     (reg_cal_alat),
        .reg_cal_clear    (reg_cal_clear),
        .reg_mode_3d      (reg_mode_3d),
        .reg_sensor_count (reg_sensor_count),
        .reg_prior_valid  (reg_prior_valid),
        .reg_prior_speed  (reg_prior_speed),
        .reg_prior_yaw    (reg_prior_yaw),
        .reg_min_speed    (reg_min_speed),
        .ref_done         (ref_done),
        .ref_sensor       (ref_sensor),
        .ref_usable       (ref_usable),
        .ref_vel          (ref_vel),
        .ref_info         (ref_info),
        .fus_done         (fus_done),
        .fus_cal_pred     (fus_cal_pred),
        .fus_cal_kind     (fus_cal_kind),
        .fus_cal_vert     (fus_cal_vert),
        .dcu_cal_geom     (dcu_cal_geom),
        .dma_ego_done     (dma_ego_done),
        .cal_busy         (cal_busy),
        .cal_corr         (cal_corr),
        .cal_corr_apply   (cal_corr_apply),
        .cal_misaligned   (cal_misaligned),
        .cal_rec_valid    (cal_rec_valid),
        .cal_rec_addr     (cal_rec_addr),
        .cal_rec_beats    (cal_rec_beats),
        .cal_rec_data     (cal_rec_data),
        .dma_cal_rec_ready(dma_cal_rec_ready),
        .dma_cal_bresp    (dma_cal_bresp),
        .dma_cal_bresp_err(dma_cal_bresp_err),
        .cal_done         (cal_done),
        .cal_wr_err       (cal_wr_err),
        .cal_steps_inc    (cal_steps_inc),
        .cal_status       (cal_status),
        .cal_readout      (cal_readout),
        .gnd_job_valid    (gnd_job_valid),
        .gnd_job_kind     (gnd_job_kind),
        .gnd_job_sensor   (gnd_job_sensor),
        .gnd_job_count    (gnd_job_count),
        .gnd_job_enough   (gnd_job_enough),
        .gnd_job_held     (gnd_job_held),
        .gnd_job_sums     (gnd_job_sums),
        .gnd_job_planes   (gnd_job_planes),
        .gnd_job_held_all (gnd_job_held_all),
        .cal_gjob_ready   (cal_gjob_ready),
        .cal_gjob_done    (cal_gjob_done),
        .cal_gjob_valid   (cal_gjob_valid),
        .cal_gjob_plane   (cal_gjob_plane),
        .cal_gjob_held    (cal_gjob_held),
        .cal_gjob_words   (cal_gjob_words),
        .cal_gjob_road    (cal_gjob_road),
        .cal_gjob_suspect (cal_gjob_suspect),
        .cal_gjob_ref     (cal_gjob_ref),
        .cal_gjob_rows    (cal_gjob_rows),
        .gnd_active       (gnd_active),
        .gnd_fused_done   (gnd_fused_done),
        .gnd_cal_rows     (gnd_cal_rows),
        .reg_gnd_noise    (reg_gnd_noise),
        .reg_gnd_suspect  (reg_gnd_suspect),
        .reg_gnd_sigma    (reg_gnd_sigma),
        .reg_gnd_cal_gate (reg_gnd_cal_gate),
        .reg_ground_z     (reg_ground_z),
        .reg_mount_x      (reg_mount_x),
        .reg_mount_y      (reg_mount_y),
        .reg_mount_z      (reg_mount_z)
    );

    hem_ground u_ground (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .frm_commit          (frm_commit),
        .frm_setup_start     (frm_setup_start),
        .reg_gnd_ctrl        (reg_gnd_ctrl),
        .reg_gnd_window      (reg_gnd_window),
        .reg_gnd_gate1       (reg_gnd_gate1),
        .reg_gnd_gate2       (reg_gnd_gate2),
        .reg_gnd_band        (reg_gnd_band),
        .reg_gnd_fit         (reg_gnd_fit),
        .reg_gnd_stray       (reg_gnd_stray),
        .reg_gnd_frame_gate  (reg_gnd_frame_gate),
        .reg_gnd_rec_addr    (reg_gnd_rec_addr),
        .reg_ground_z        (reg_ground_z),
        .reg_mount_z         (reg_mount_z),
        .reg_gnd_clear       (reg_gnd_clear),
        .reg_gnd_clear_z     (reg_gnd_clear_z),
        .cal_corr            (cal_corr),
        .cal_corr_apply      (cal_corr_apply),
        .reg_mode_3d         (reg_mode_3d),
        .reg_sensor_count    (reg_sensor_count),
        .reg_unfold_en       (reg_unfold_en),
        .reg_inlier_thr      (reg_inlier_thr),
        .reg_vunamb          (reg_vunamb),
        .frm_wrap_recip      (frm_wrap_recip),
        .hyp_lab_start       (hyp_lab_start),
        .hyp_lab_sensor      (hyp_lab_sensor),
        .hyp_lab_count       (hyp_lab_count),
        .hyp_lab_label_addr  (hyp_lab_label_addr),
        .hyp_lab_skip        (hyp_lab_skip),
        .hyp_lab_vel_valid   (hyp_lab_vel_valid),
        .hyp_lab_vel         (hyp_lab_vel),
        .hyp_lab_3d          (hyp_lab_3d),
        .hyp_lab_relabel     (hyp_lab_relabel),
        .fus_vote_valid      (fus_vote_valid),
        .fus_vote_out        (fus_vote_out),
        .gnd_ready           (gnd_ready),
        .gnd_half_take       (gnd_half_take),
        .gnd_scan_valid      (gnd_scan_valid),
        .gnd_scan_row        (gnd_scan_row),
        .sto_gscan_valid     (sto_gscan_valid),
        .sto_gscan_data      (sto_gscan_data),
        .gnd_lab_start       (gnd_lab_start),
        .gnd_lab_sensor      (gnd_lab_sensor),
        .gnd_lab_count       (gnd_lab_count),
        .gnd_lab_label_addr  (gnd_lab_label_addr),
        .gnd_lab_skip        (gnd_lab_skip),
        .gnd_lab_vel_valid   (gnd_lab_vel_valid),
        .gnd_lab_vel         (gnd_lab_vel),
        .gnd_lab_plane       (gnd_lab_plane),
        .gnd_lab_ground_valid(gnd_lab_ground_valid),
        .gnd_lab_band        (gnd_lab_band),
        .gnd_lab_window      (gnd_lab_window),
        .lab_ready           (lab_ready),
        .lab_done            (lab_done),
        .gnd_job_valid       (gnd_job_valid),
        .gnd_job_kind        (gnd_job_kind),
        .gnd_job_sensor      (gnd_job_sensor),
        .gnd_job_count       (gnd_job_count),
        .gnd_job_enough      (gnd_job_enough),
        .gnd_job_held        (gnd_job_held),
        .gnd_job_sums        (gnd_job_sums),
        .gnd_job_planes      (gnd_job_planes),
        .gnd_job_held_all    (gnd_job_held_all),
        .cal_gjob_ready      (cal_gjob_ready),
        .cal_gjob_done       (cal_gjob_done),
        .cal_gjob_valid      (cal_gjob_valid),
        .cal_gjob_plane      (cal_gjob_plane),
        .cal_gjob_held       (cal_gjob_held),
        .cal_gjob_words      (cal_gjob_words),
        .cal_gjob_road       (cal_gjob_road),
        .cal_gjob_suspect    (cal_gjob_suspect),
        .cal_gjob_ref        (cal_gjob_ref),
        .cal_gjob_rows       (cal_gjob_rows),
        .gnd_active          (gnd_active),
        .gnd_rec_en          (gnd_rec_en),
        .gnd_fused_done      (gnd_fused_done),
        .gnd_cal_rows        (gnd_cal_rows),
        .dma_wr_idle         (dma_wr_idle),
        .gnd_rec_valid       (gnd_rec_valid),
        .gnd_rec_addr        (gnd_rec_addr),
        .gnd_rec_beats       (gnd_rec_beats),
        .gnd_rec_data        (gnd_rec_data),
        .dma_gnd_rec_ready   (dma_gnd_rec_ready),
        .dma_gnd_bresp       (dma_gnd_bresp),
        .dma_gnd_bresp_err   (dma_gnd_bresp_err),
        .gnd_status          (gnd_status),
        .gnd_cnt_inc         (gnd_cnt_inc),
        .gnd_readout         (gnd_readout),
        .gnd_road            (gnd_road)
    );

    hem_labeler u_labeler (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .reg_inlier_thr    (reg_inlier_thr),
        .reg_move_thr      (reg_move_thr),
        .reg_unfold_en     (reg_unfold_en),
        .reg_vunamb        (reg_vunamb),
        .frm_wrap_recip    (frm_wrap_recip),
        .gnd_lab_start     (gnd_lab_start),
        .gnd_lab_sensor    (gnd_lab_sensor),
        .gnd_lab_count     (gnd_lab_count),
        .gnd_lab_label_addr(gnd_lab_label_addr),
        .gnd_lab_skip      (gnd_lab_skip),
        .gnd_lab_vel_valid (gnd_lab_vel_valid),
        .gnd_lab_vel       (gnd_lab_vel),
        .gnd_lab_plane     (gnd_lab_plane),
        .gnd_lab_ground_valid(gnd_lab_ground_valid),
        .gnd_lab_band      (gnd_lab_band),
        .gnd_lab_window    (gnd_lab_window),
        .lab_ready         (lab_ready),
        .lab_done          (lab_done),
        .lab_scan_valid    (lab_scan_valid),
        .lab_scan_row      (lab_scan_row),
        .sto_lscan_valid   (sto_lscan_valid),
        .sto_lscan_data    (sto_lscan_data),
        .lab_wr_start      (lab_wr_start),
        .lab_wr_sensor     (lab_wr_sensor),
        .lab_wr_addr       (lab_wr_addr),
        .lab_wr_count      (lab_wr_count),
        .lab_beat_valid    (lab_beat_valid),
        .lab_beat_data     (lab_beat_data),
        .dma_lbl_ready     (dma_lbl_ready)
    );

    hem_kf u_kf (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .s_imu_tdata      (s_imu_tdata),
        .s_imu_tvalid     (s_imu_tvalid),
        .s_imu_tready     (s_imu_tready),
        .m_kf_tdata       (m_kf_tdata),
        .m_kf_tvalid      (m_kf_tvalid),
        .m_kf_tready      (m_kf_tready),
        .frm_commit       (frm_commit),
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
        .fus_done         (fus_done),
        .fus_twist        (fus_twist),
        .fus_cov          (fus_cov),
        .fus_status       (fus_status),
        .fus_kf_info      (fus_kf_info),
        .fus_kf_infovec   (fus_kf_infovec),
        .fus_kf_held      (fus_kf_held),
        .fus_kf_failed    (fus_kf_failed),
        .dma_ego_done     (dma_ego_done),
        .kf_rec_valid     (kf_rec_valid),
        .dma_kf_rec_ready (dma_kf_rec_ready),
        .kf_rec_addr      (kf_rec_addr),
        .kf_rec_data      (kf_rec_data),
        .dma_kf_bresp     (dma_kf_bresp),
        .dma_kf_bresp_err (dma_kf_bresp_err),
        .kf_done          (kf_done),
        .kf_err           (kf_err),
        .kf_cnt_inc       (kf_cnt_inc),
        .kf_status        (kf_status),
        .kf_snap          (kf_snap),
        .kf_snap_live     (kf_snap_live)
    );

endmodule
