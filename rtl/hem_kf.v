// Twist filter

module hem_kf (
    clk,
    rst_n,
    s_imu_tdata,
    s_imu_tvalid,
    s_imu_tready,
    m_kf_tdata,
    m_kf_tvalid,
    m_kf_tready,
    frm_commit,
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
    fus_done,
    fus_twist,
    fus_cov,
    fus_status,
    fus_kf_info,
    fus_kf_infovec,
    fus_kf_held,
    fus_kf_failed,
    dma_ego_done,
    kf_rec_valid,
    dma_kf_rec_ready,
    kf_rec_addr,
    kf_rec_data,
    dma_kf_bresp,
    dma_kf_bresp_err,
    kf_done,
    kf_err,
    kf_cnt_inc,
    kf_status,
    kf_snap,
    kf_snap_live
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_kf.vh"

    parameter integer RING_ADDR_W = HEM_KF_RING_ADDR_W;

    localparam integer TW = HEM_KF_TIME_W;
    localparam integer BW = HEM_KF_BEAT_W;
    localparam integer WW = HEM_TWIST_WORD_W;
    localparam integer FW = HEM_FLT_W;
    localparam integer N = HEM_TWIST_STATES;
    localparam integer TRI = HEM_TWIST_TRI;
    localparam integer AW = HEM_AXI_ADDR_W;
    localparam integer SW = HEM_RES_W;
    localparam integer CFG_W = 2 * TW + 11 * SW + 4;
    localparam integer SEQ_W = 3;
    localparam integer JOB_W = 3;
    localparam integer FLAG_W = 16;
    localparam integer SNAP_W = 7 * WW;
    localparam integer QUEUE_W = 2;
    localparam integer UPD_W = 32;
    localparam integer VW = HEM_KF_VEL_WORDS * WW;

    input wire clk;
    input wire rst_n;

    // Streams
    input wire [BW-1:0] s_imu_tdata;
    input wire s_imu_tvalid;
    output wire s_imu_tready;
    output wire [BW-1:0] m_kf_tdata;
    output wire m_kf_tvalid;
    input wire m_kf_tready;

    // Active configuration
    input wire frm_commit;
    input wire reg_kf_en;
    input wire reg_kf_out_en;
    input wire [3:0] reg_kf_reject_max;
    input wire [TW-1:0] reg_kf_frame_time;
    input wire [AW-1:0] reg_kf_rec_addr;
    input wire [TW-1:0] reg_kf_tick;
    input wire [TW-1:0] reg_kf_gap;
    input wire [TW-1:0] reg_kf_timeout;
    input wire [SW-1:0] reg_kf_gate;
    input wire [SW-1:0] reg_kf_q_acc;
    input wire [SW-1:0] reg_kf_q_att;
    input wire [SW-1:0] reg_kf_q_abias;
    input wire [SW-1:0] reg_kf_q_gbias;
    input wire [SW-1:0] reg_kf_r_gyro;
    input wire [SW-1:0] reg_kf_r_vz;
    input wire [SW-1:0] reg_kf_p0_vel;
    input wire [SW-1:0] reg_kf_p0_att;
    input wire [SW-1:0] reg_kf_p0_abias;
    input wire [SW-1:0] reg_kf_p0_gbias;
    input wire [TW-1:0] reg_kf_att_init;
    input wire reg_kf_snap_req;

    // Frame results
    input wire fus_done;
    // Only the velocity words of the twist and the valid bit of the status reach the filter
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [N*WW-1:0] fus_twist;
    input wire [TRI*WW-1:0] fus_cov;
    // slang lint_on unused-port
    input wire [WW-1:0] fus_status;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [TRI*FW-1:0] fus_kf_info;
    input wire [N*FW-1:0] fus_kf_infovec;
    input wire [N-1:0] fus_kf_held;
    input wire [N-1:0] fus_kf_failed;
    input wire dma_ego_done;

    // Filter record
    output wire kf_rec_valid;
    input wire dma_kf_rec_ready;
    output wire [AW-1:0] kf_rec_addr;
    output wire [HEM_KF_REC_W-1:0] kf_rec_data;
    input wire dma_kf_bresp;
    input wire dma_kf_bresp_err;

    // Interrupts, counters, status and snapshot
    output reg kf_done;
    output reg kf_err;
    output reg [HEM_KF_COUNTERS-1:0] kf_cnt_inc;
    output reg [WW-1:0] kf_status;
    output reg [SNAP_W-1:0] kf_snap;
    output reg [SNAP_W-1:0] kf_snap_live;

    // Sample input
    wire                       kf_in_check;
    wire                       kf_in_forget;
    wire                       kf_in_pending;
    // The sequencer waits for the verdict, not for the busy flag
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire                       kf_in_busy;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire                       kf_in_done;
    wire                       kf_in_accept;
    wire                       kf_in_origin;
    wire                       kf_in_tb_reset;
    wire                       kf_in_drop;
    wire [             BW-1:0] kf_in_sample;
    wire                       kf_in_top_valid;
    wire [             TW-1:0] kf_in_top_time;

    // Sample ring
    wire                       kf_ring_wr;
    wire [             BW-1:0] kf_ring_wr_data;
    wire                       kf_ring_rd;
    wire                       kf_ring_rd_cur;
    wire                       kf_ring_anc_adv;
    wire                       kf_ring_cur_adv;
    wire                       kf_ring_copy;
    wire                       kf_ring_flush;
    wire                       kf_ring_rd_valid;
    wire [             BW-1:0] kf_ring_rd_data;
    wire                       kf_ring_full;
    wire [      RING_ADDR_W:0] kf_ring_entries;
    wire                       kf_ring_anc_ready;
    wire                       kf_ring_cur_ready;
    wire                       kf_ring_empty;
    wire                       kf_ring_replay;
    wire                       kf_ring_replay_last;

    // Measurement queue
    wire [          CFG_W-1:0] kf_cfg;
    wire                       kf_q_pop;
    wire                       kf_q_flush;
    wire                       kf_q_keep_head;
    wire                       kf_q_done;
    wire                       kf_q_busy;
    wire                       kf_q_disable;
    wire                       kf_seq_forget;
    wire                       kf_q_late_inc;
    wire                       kf_q_drop_inc;
    wire                       kf_q_flush_inc;
    wire                       kf_q_err;
    wire [        QUEUE_W-1:0] kf_q_count;
    wire                       kf_q_head_valid;
    wire                       kf_q_head_filled;
    wire                       kf_q_head_late;
    wire                       kf_q_head_no_origin;
    wire                       kf_q_head_flushed;
    wire [          SEQ_W-1:0] kf_q_head_seq;
    wire [             TW-1:0] kf_q_head_time;
    wire [             AW-1:0] kf_q_head_addr;
    wire [             TW-1:0] kf_q_head_gap;
    wire [             TW-1:0] kf_q_head_timeout;
    wire [          CFG_W-1:0] kf_q_head_cfg;
    wire [         TRI*FW-1:0] kf_q_head_info;
    wire [           N*FW-1:0] kf_q_head_vec;
    wire [              N-1:0] kf_q_head_held;
    wire [              N-1:0] kf_q_head_failed;
    wire [             VW-1:0] kf_q_head_twist;
    wire                       kf_q_head_twist_valid;
    wire                       kf_q_hold_valid;
    wire [             TW-1:0] kf_q_hold_time;
    wire                       kf_q_ego_pending;
    wire [          SEQ_W-1:0] kf_q_ego_seq;

    // Sequencer
    wire                       kf_seq_anc_valid;
    wire [             TW-1:0] kf_seq_anc_time;
    wire                       kf_seq_hold;
    wire [HEM_KF_COUNTERS-1:0] kf_seq_inc;
    wire                       kf_seq_out_done;
    wire                       kf_seq_beat;
    wire [             TW-1:0] kf_seq_cur_time;
    wire [          UPD_W-1:0] kf_seq_cur_updates;

    // Timeout
    wire                       kf_seq_head_waits;
    wire [             BW-1:0] kf_seq_newest;
    wire [             BW-1:0] kf_seq_work;
    wire                       kf_seq_tmo_step;
    wire                       kf_tmo_fired;
    wire [             BW-1:0] kf_tmo_sample;

    // Record buffer
    wire                       kf_seq_rec_store;
    wire                       kf_seq_rec_blank;
    wire [      KFF_UPD_W-1:0] kf_seq_rec_count;
    wire [         FLAG_W-1:0] kf_seq_flags;
    wire                       kf_rec_full;
    wire                       kf_rec_done;
    wire                       kf_rec_wr_err;

    // Engine
    wire                       eng_start;
    wire [          JOB_W-1:0] eng_job;
    wire [             TW-1:0] eng_dt;
    wire [             BW-1:0] eng_sample;
    wire [          CFG_W-1:0] eng_cfg;
    // The sequencer starts a job and waits for its end
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire                       eng_busy;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire                       eng_done;
    wire                       eng_initialized;
    wire [           N*WW-1:0] eng_cur_words;
    wire [   HEM_KF_REC_W-1:0] eng_rec_words;
    wire [         FLAG_W-1:0] eng_flags;

    // Output stream and live state
    reg                        kf_out_push;
    reg  [             TW-1:0] kf_out_time;
    reg  [           N*WW-1:0] kf_out_words;
    reg  [      KFO_UPD_W-1:0] kf_out_updates;
    wire                       kf_out_drop;
    reg  [           N*WW-1:0] kf_live_words;
    reg  [          UPD_W-1:0] kf_live_updates;

    // Bundle the settings in force for a job
    assign kf_cfg = {
        reg_kf_tick,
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
        reg_kf_reject_max
    };

    hem_kf_in u_in (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_imu_tdata    (s_imu_tdata),
        .s_imu_tvalid   (s_imu_tvalid),
        .s_imu_tready   (s_imu_tready),
        .kf_in_discard  (!reg_kf_en),
        .kf_in_check    (kf_in_check),
        .kf_in_forget   (kf_in_forget),
        .kf_in_gap      (reg_kf_gap),
        .kf_in_anc_valid(kf_seq_anc_valid),
        .kf_in_anc_time (kf_seq_anc_time),
        .kf_in_pending  (kf_in_pending),
        .kf_in_busy     (kf_in_busy),
        .kf_in_done     (kf_in_done),
        .kf_in_accept   (kf_in_accept),
        .kf_in_origin   (kf_in_origin),
        .kf_in_tb_reset (kf_in_tb_reset),
        .kf_in_drop     (kf_in_drop),
        .kf_in_sample   (kf_in_sample),
        .kf_in_top_valid(kf_in_top_valid),
        .kf_in_top_time (kf_in_top_time)
    );

    hem_kf_ring #(
        .RING_ADDR_W(RING_ADDR_W)
    ) u_ring (
        .clk                (clk),
        .rst_n              (rst_n),
        .kf_ring_wr         (kf_ring_wr),
        .kf_ring_wr_data    (kf_ring_wr_data),
        .kf_ring_rd         (kf_ring_rd),
        .kf_ring_rd_cur     (kf_ring_rd_cur),
        .kf_ring_anc_adv    (kf_ring_anc_adv),
        .kf_ring_cur_adv    (kf_ring_cur_adv),
        .kf_ring_copy       (kf_ring_copy),
        .kf_ring_flush      (kf_ring_flush),
        .kf_ring_rd_valid   (kf_ring_rd_valid),
        .kf_ring_rd_data    (kf_ring_rd_data),
        .kf_ring_full       (kf_ring_full),
        .kf_ring_entries    (kf_ring_entries),
        .kf_ring_anc_ready  (kf_ring_anc_ready),
        .kf_ring_cur_ready  (kf_ring_cur_ready),
        .kf_ring_empty      (kf_ring_empty),
        .kf_ring_replay     (kf_ring_replay),
        .kf_ring_replay_last(kf_ring_replay_last)
    );

    hem_kf_queue u_queue (
        .clk                  (clk),
        .rst_n                (rst_n),
        .frm_commit           (frm_commit),
        .reg_kf_en            (reg_kf_en),
        .reg_kf_frame_time    (reg_kf_frame_time),
        .reg_kf_rec_addr      (reg_kf_rec_addr),
        .reg_kf_gap           (reg_kf_gap),
        .reg_kf_timeout       (reg_kf_timeout),
        .kf_q_cfg_in          (kf_cfg),
        .fus_done             (fus_done),
        .fus_twist            (fus_twist[VW-1:0]),
        .fus_twist_valid      (fus_status[TWS_VALID_BIT]),
        .fus_kf_info          (fus_kf_info),
        .fus_kf_infovec       (fus_kf_infovec),
        .fus_kf_held          (fus_kf_held),
        .fus_kf_failed        (fus_kf_failed),
        .dma_ego_done         (dma_ego_done),
        .kf_q_anc_valid       (kf_seq_anc_valid),
        .kf_q_anc_time        (kf_seq_anc_time),
        .kf_q_forget          (kf_seq_forget),
        .kf_q_pop             (kf_q_pop),
        .kf_q_flush           (kf_q_flush),
        .kf_q_keep_head       (kf_q_keep_head),
        .kf_q_done            (kf_q_done),
        .kf_q_busy            (kf_q_busy),
        .kf_q_disable         (kf_q_disable),
        .kf_q_late_inc        (kf_q_late_inc),
        .kf_q_drop_inc        (kf_q_drop_inc),
        .kf_q_flush_inc       (kf_q_flush_inc),
        .kf_q_err             (kf_q_err),
        .kf_q_count           (kf_q_count),
        .kf_q_head_valid      (kf_q_head_valid),
        .kf_q_head_filled     (kf_q_head_filled),
        .kf_q_head_late       (kf_q_head_late),
        .kf_q_head_no_origin  (kf_q_head_no_origin),
        .kf_q_head_flushed    (kf_q_head_flushed),
        .kf_q_head_seq        (kf_q_head_seq),
        .kf_q_head_time       (kf_q_head_time),
        .kf_q_head_addr       (kf_q_head_addr),
        .kf_q_head_gap        (kf_q_head_gap),
        .kf_q_head_timeout    (kf_q_head_timeout),
        .kf_q_head_cfg        (kf_q_head_cfg),
        .kf_q_head_info       (kf_q_head_info),
        .kf_q_head_vec        (kf_q_head_vec),
        .kf_q_head_held       (kf_q_head_held),
        .kf_q_head_failed     (kf_q_head_failed),
        .kf_q_head_twist      (kf_q_head_twist),
        .kf_q_head_twist_valid(kf_q_head_twist_valid),
        .kf_q_hold_valid      (kf_q_hold_valid),
        .kf_q_hold_time       (kf_q_hold_time),
        .kf_q_ego_pending     (kf_q_ego_pending),
        .kf_q_ego_seq         (kf_q_ego_seq)
    );

    hem_kf_seq u_seq (
        .clk                (clk),
        .rst_n              (rst_n),
        .reg_kf_en          (reg_kf_en),
        .kf_in_pending      (kf_in_pending),
        .kf_in_done         (kf_in_done),
        .kf_in_accept       (kf_in_accept),
        .kf_in_origin       (kf_in_origin),
        .kf_in_tb_reset     (kf_in_tb_reset),
        .kf_in_drop         (kf_in_drop),
        .kf_in_sample       (kf_in_sample),
        .kf_in_check        (kf_in_check),
        .kf_in_forget       (kf_in_forget),
        .kf_ring_rd_valid   (kf_ring_rd_valid),
        .kf_ring_rd_data    (kf_ring_rd_data),
        .kf_ring_full       (kf_ring_full),
        .kf_ring_anc_ready  (kf_ring_anc_ready),
        .kf_ring_cur_ready  (kf_ring_cur_ready),
        .kf_ring_empty      (kf_ring_empty),
        .kf_ring_replay     (kf_ring_replay),
        .kf_ring_replay_last(kf_ring_replay_last),
        .kf_ring_wr         (kf_ring_wr),
        .kf_ring_wr_data    (kf_ring_wr_data),
        .kf_ring_rd         (kf_ring_rd),
        .kf_ring_rd_cur     (kf_ring_rd_cur),
        .kf_ring_anc_adv    (kf_ring_anc_adv),
        .kf_ring_cur_adv    (kf_ring_cur_adv),
        .kf_ring_copy       (kf_ring_copy),
        .kf_ring_flush      (kf_ring_flush),
        .kf_q_busy          (kf_q_busy),
        .kf_q_disable       (kf_q_disable),
        .kf_q_head_valid    (kf_q_head_valid),
        .kf_q_head_filled   (kf_q_head_filled),
        .kf_q_head_late     (kf_q_head_late),
        .kf_q_head_no_origin(kf_q_head_no_origin),
        .kf_q_head_flushed  (kf_q_head_flushed),
        .kf_q_head_time     (kf_q_head_time),
        .kf_q_head_gap      (kf_q_head_gap),
        .kf_q_head_cfg      (kf_q_head_cfg),
        .kf_q_head_held     (kf_q_head_held),
        .kf_q_head_failed   (kf_q_head_failed),
        .kf_q_hold_valid    (kf_q_hold_valid),
        .kf_q_hold_time     (kf_q_hold_time),
        .kf_q_pop           (kf_q_pop),
        .kf_q_flush         (kf_q_flush),
        .kf_q_keep_head     (kf_q_keep_head),
        .kf_q_done          (kf_q_done),
        .kf_seq_anc_valid   (kf_seq_anc_valid),
        .kf_seq_anc_time    (kf_seq_anc_time),
        .kf_seq_hold        (kf_seq_hold),
        .kf_seq_forget      (kf_seq_forget),
        .eng_start          (eng_start),
        .eng_job            (eng_job),
        .eng_dt             (eng_dt),
        .eng_sample         (eng_sample),
        .eng_cfg            (eng_cfg),
        .eng_done           (eng_done),
        .eng_initialized    (eng_initialized),
        .eng_flags          (eng_flags),
        .kf_seq_out_done    (kf_seq_out_done),
        .kf_seq_beat        (kf_seq_beat),
        .kf_seq_cur_time    (kf_seq_cur_time),
        .kf_seq_cur_updates (kf_seq_cur_updates),
        .kf_seq_inc         (kf_seq_inc),
        .kf_seq_head_waits  (kf_seq_head_waits),
        .kf_seq_newest      (kf_seq_newest),
        .kf_seq_work        (kf_seq_work),
        .kf_seq_tmo_step    (kf_seq_tmo_step),
        .kf_tmo_fired       (kf_tmo_fired),
        .kf_tmo_sample      (kf_tmo_sample),
        .kf_seq_rec_store   (kf_seq_rec_store),
        .kf_seq_rec_blank   (kf_seq_rec_blank),
        .kf_seq_rec_count   (kf_seq_rec_count),
        .kf_seq_flags       (kf_seq_flags),
        .kf_rec_full        (kf_rec_full)
    );

    hem_kf_timeout u_timeout (
        .clk              (clk),
        .rst_n            (rst_n),
        .kf_q_pop         (kf_q_pop),
        .kf_q_head_time   (kf_q_head_time),
        .kf_q_head_timeout(kf_q_head_timeout),
        .kf_in_top_valid  (kf_in_top_valid),
        .kf_in_top_time   (kf_in_top_time),
        .kf_tmo_waits     (kf_seq_head_waits),
        .kf_tmo_newest    (kf_seq_newest),
        .kf_tmo_step      (kf_seq_tmo_step),
        .kf_tmo_work      (kf_seq_work),
        .kf_tmo_fired     (kf_tmo_fired),
        .kf_tmo_sample    (kf_tmo_sample)
    );

    hem_kf_rec u_rec (
        .clk             (clk),
        .rst_n           (rst_n),
        .kf_rec_store    (kf_seq_rec_store),
        .kf_rec_blank    (kf_seq_rec_blank),
        .kf_rec_count    (kf_seq_rec_count),
        .kf_rec_flags    (kf_seq_flags),
        .kf_rec_words    (eng_rec_words),
        .kf_q_head_seq   (kf_q_head_seq),
        .kf_q_head_addr  (kf_q_head_addr),
        .kf_q_head_time  (kf_q_head_time),
        .kf_q_ego_pending(kf_q_ego_pending),
        .kf_q_ego_seq    (kf_q_ego_seq),
        .kf_rec_full     (kf_rec_full),
        .kf_rec_valid    (kf_rec_valid),
        .kf_rec_addr     (kf_rec_addr),
        .kf_rec_data     (kf_rec_data),
        .dma_kf_rec_ready(dma_kf_rec_ready),
        .dma_kf_bresp    (dma_kf_bresp),
        .dma_kf_bresp_err(dma_kf_bresp_err),
        .kf_rec_done     (kf_rec_done),
        .kf_rec_wr_err   (kf_rec_wr_err)
    );

    hem_kf_engine u_engine (
        .clk                 (clk),
        .rst_n               (rst_n),
        .eng_start           (eng_start),
        .eng_job             (eng_job),
        .eng_dt              (eng_dt),
        .eng_sample          (eng_sample),
        .eng_cfg             (eng_cfg),
        .eng_meas_info       (kf_q_head_info),
        .eng_meas_vec        (kf_q_head_vec),
        .eng_meas_held       (kf_q_head_held),
        .eng_meas_failed     (kf_q_head_failed),
        .eng_meas_twist      (kf_q_head_twist),
        .eng_meas_twist_valid(kf_q_head_twist_valid),
        .eng_busy            (eng_busy),
        .eng_done            (eng_done),
        .eng_initialized     (eng_initialized),
        .eng_cur_words       (eng_cur_words),
        .eng_rec_words       (eng_rec_words),
        .eng_flags           (eng_flags)
    );

    // Form an output beat after each OUT of a new sample
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_out_push    <= 1'b0;
            kf_out_time    <= {TW{1'b0}};
            kf_out_words   <= {(N * WW) {1'b0}};
            kf_out_updates <= {KFO_UPD_W{1'b0}};
        end else begin
            kf_out_push <= kf_seq_out_done && kf_seq_beat && eng_initialized && reg_kf_out_en;
            if (kf_seq_out_done) begin
                kf_out_time    <= kf_seq_cur_time;
                kf_out_words   <= eng_cur_words;
                kf_out_updates <= kf_seq_cur_updates[KFO_UPD_W-1:0];
            end
        end
    end

    hem_kf_out u_out (
        .clk           (clk),
        .rst_n         (rst_n),
        .kf_out_push   (kf_out_push && reg_kf_en),
        .kf_out_time   (kf_out_time),
        .kf_out_words  (kf_out_words),
        .kf_out_updates(kf_out_updates),
        .kf_out_drop   (kf_out_drop),
        .m_kf_tdata    (m_kf_tdata),
        .m_kf_tvalid   (m_kf_tvalid),
        .m_kf_tready   (m_kf_tready)
    );

    // Register the counter pulses, interrupts and status
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_cnt_inc <= {HEM_KF_COUNTERS{1'b0}};
            kf_done    <= 1'b0;
            kf_err     <= 1'b0;
            kf_status  <= {WW{1'b0}};
        end else begin
            kf_cnt_inc <= kf_seq_inc;
            kf_cnt_inc[KFC_LATE] <= kf_q_late_inc;
            kf_cnt_inc[KFC_MEAS_DROP] <= kf_q_drop_inc;
            kf_cnt_inc[KFC_OUT_DROP] <= kf_out_drop;
            kf_cnt_inc[KFC_FLUSH] <= kf_q_flush_inc;
            kf_cnt_inc[KFC_WR_ERR] <= kf_rec_done && kf_rec_wr_err;
            kf_done <= kf_rec_done;
            kf_err <= kf_q_err || kf_q_flush_inc || (kf_rec_done && kf_rec_wr_err);
            kf_status <= {WW{1'b0}};
            kf_status[KFS_INIT] <= eng_initialized;
            kf_status[KFS_HOLD] <= kf_seq_hold;
            kf_status[KFS_QUEUE_LSB+:QUEUE_W] <= kf_q_count - {1'b0, kf_q_head_flushed};
            kf_status[KFS_WR_ERR] <= kf_rec_wr_err;
            kf_status[KFS_RING_LSB+:RING_ADDR_W+1] <= kf_ring_entries;
        end
    end

    // Keep the current state between two of its steps, with the time of the last beat formed
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_live_words   <= {(N * WW) {1'b0}};
            kf_live_updates <= {UPD_W{1'b0}};
        end else if (kf_seq_out_done) begin
            kf_live_words   <= eng_initialized ? eng_cur_words : {(N * WW) {1'b0}};
            kf_live_updates <= kf_seq_cur_updates;
        end else if (!eng_initialized) begin
            kf_live_words <= {(N * WW) {1'b0}};
        end
    end

    // Latch the snapshot on request. The live words clear one cycle after the filter leaves
    // its initialized state, so the snapshot takes zeros from the engine's flag itself to
    // agree with KF_STATUS.INIT in every cycle.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_snap_live <= {SNAP_W{1'b0}};
            kf_snap      <= {SNAP_W{1'b0}};
        end else begin
            kf_snap_live <= {
                kf_live_updates, eng_initialized ? kf_live_words : {(N * WW) {1'b0}}, kf_out_time
            };
            if (reg_kf_snap_req) begin
                kf_snap <= kf_snap_live;
            end
        end
    end

endmodule
