// Twist filter unit under test and its ports

  // Ports
  logic                    clk;
  logic                    rst_n;
  logic [           127:0] s_imu_tdata;
  logic                    s_imu_tvalid;
  logic                    s_imu_tready;
  logic [           127:0] m_kf_tdata;
  logic                    m_kf_tvalid;
  logic                    m_kf_tready;
  logic                    frm_commit;
  logic                    reg_kf_en;
  logic                    reg_kf_out_en;
  logic [             3:0] reg_kf_reject_max;
  logic [            31:0] reg_kf_frame_time;
  logic [            39:0] reg_kf_rec_addr;
  logic [            31:0] reg_kf_tick;
  logic [            31:0] reg_kf_gap;
  logic [            31:0] reg_kf_timeout;
  logic [            23:0] reg_kf_gate;
  logic [            23:0] reg_kf_q_acc;
  logic [            23:0] reg_kf_q_att;
  logic [            23:0] reg_kf_q_abias;
  logic [            23:0] reg_kf_q_gbias;
  logic [            23:0] reg_kf_r_gyro;
  logic [            23:0] reg_kf_r_vz;
  logic [            23:0] reg_kf_p0_vel;
  logic [            23:0] reg_kf_p0_att;
  logic [            23:0] reg_kf_p0_abias;
  logic [            23:0] reg_kf_p0_gbias;
  logic [            31:0] reg_kf_att_init;
  logic                    reg_kf_snap_req;
  logic                    fus_done;
  logic [       5*32-1:0] fus_twist;
  logic [      15*32-1:0] fus_cov;
  logic [            31:0] fus_status;
  logic [      15*FW-1:0] fus_kf_info;
  logic [       5*FW-1:0] fus_kf_infovec;
  logic [             4:0] fus_kf_held;
  logic [             4:0] fus_kf_failed;
  logic                    dma_ego_done;
  logic                    kf_rec_valid;
  logic                    dma_kf_rec_ready;
  logic [            39:0] kf_rec_addr;
  logic [           511:0] kf_rec_data;
  logic                    dma_kf_bresp;
  logic                    dma_kf_bresp_err;
  logic                    kf_done;
  logic                    kf_err;
  logic [HEM_KF_COUNTERS-1:0] kf_cnt_inc;
  logic [            31:0] kf_status;
  logic [         7*32-1:0] kf_snap;
  logic [         7*32-1:0] kf_snap_live;

  hem_kf u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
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

  // Register reset values
  task automatic reset_registers();
    reg_kf_en         = 1'b0;
    reg_kf_out_en     = 1'b1;
    reg_kf_reject_max = 4'd3;
    reg_kf_frame_time = '0;
    reg_kf_rec_addr   = '0;
    reg_kf_tick       = 32'hD58637BD;
    reg_kf_gap        = 32'd100000;
    reg_kf_timeout    = '0;
    reg_kf_gate       = 24'h000014;
    reg_kf_q_acc      = 24'hF60001;
    reg_kf_q_att      = 24'hE80001;
    reg_kf_q_abias    = 24'hEC0001;
    reg_kf_q_gbias    = 24'hEC0001;
    reg_kf_r_gyro     = 24'hF90001;
    reg_kf_r_vz       = 24'hF90001;
    reg_kf_p0_vel     = 24'h000001;
    reg_kf_p0_att     = 24'hF70001;
    reg_kf_p0_abias   = 24'hFB0001;
    reg_kf_p0_gbias   = 24'hFE0001;
    reg_kf_att_init   = '0;
  endtask
