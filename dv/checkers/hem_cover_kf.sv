// Twist filter cover points

module hem_cover_kf_in (
    input logic         clk,
    input logic         rst_n,
    input logic         kf_in_forget,
    input logic         kf_in_done,
    input logic         kf_in_accept,
    input logic         kf_in_origin,
    input logic         kf_in_tb_reset,
    input logic         kf_in_drop,
    input logic [127:0] kf_in_sample,
    input logic         kf_in_anc_valid,
    input logic [ 31:0] kf_in_anc_time
);

  logic        prev_valid;
  logic [31:0] prev_time;
  logic [31:0] step;
  logic [31:0] lead;

  // Follow the previous accepted sample from the verdicts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_time  <= '0;
    end else if (kf_in_forget) begin
      prev_valid <= 1'b0;
    end else if (kf_in_done && (kf_in_accept || kf_in_origin)) begin
      prev_valid <= 1'b1;
      prev_time  <= kf_in_sample[31:0];
    end
  end

  assign step = kf_in_sample[31:0] - prev_time;
  assign lead = kf_in_sample[31:0] - kf_in_anc_time;

  // Samples
  c_kf_sample_accepted : cover property (@(posedge clk) disable iff (!rst_n) kf_in_done && kf_in_accept);
  c_kf_sample_backward : cover property (@(posedge clk) disable iff (!rst_n)
      kf_in_done && kf_in_drop && prev_valid && $signed(step) < 0);
  c_kf_sample_repeated : cover property (@(posedge clk) disable iff (!rst_n)
      kf_in_done && kf_in_drop && prev_valid && step == 32'd0);
  c_kf_sample_behind_anchor : cover property (@(posedge clk) disable iff (!rst_n)
      kf_in_done && kf_in_drop && prev_valid && $signed(step) > 0 && kf_in_anc_valid && $signed(lead) <= 0);

  // Time-base resets
  c_kf_tb_reset_forward : cover property (@(posedge clk) disable iff (!rst_n)
      kf_in_done && kf_in_tb_reset && prev_valid && $signed(step) > 0);
  c_kf_tb_reset_backward : cover property (@(posedge clk) disable iff (!rst_n)
      kf_in_done && kf_in_tb_reset && prev_valid && $signed(step) < 0);

endmodule

module hem_cover_kf (
    input logic         clk,
    input logic         rst_n,
    input logic         s_imu_tvalid,
    input logic         s_imu_tready,
    input logic         kf_in_done,
    input logic         kf_in_tb_reset,
    input logic         kf_ring_full,
    input logic         kf_seq_hold,
    input logic         kf_seq_anc_valid,
    input logic [ 31:0] kf_seq_anc_time,
    input logic         kf_q_hold_valid,
    input logic [ 31:0] kf_q_hold_time,
    input logic [  1:0] kf_q_count,
    input logic         kf_rec_valid,
    input logic         dma_kf_rec_ready,
    input logic [ 31:0] kf_rec_flags,
    input logic [ 11:0] kf_cnt_inc
);

  `include "hem_kf.vh"

  logic record;

  assign record = kf_rec_valid && dma_kf_rec_ready;

  // Measurements at START
  c_kf_late_at_start : cover property (@(posedge clk) disable iff (!rst_n) kf_cnt_inc[KFC_LATE]);
  c_kf_meas_dropped : cover property (@(posedge clk) disable iff (!rst_n) kf_cnt_inc[KFC_MEAS_DROP]);
  c_kf_anchor_held : cover property (@(posedge clk) disable iff (!rst_n)
      kf_seq_hold && kf_seq_anc_valid && kf_q_hold_valid && kf_seq_anc_time == kf_q_hold_time);

  // Full ring
  c_kf_ring_advance : cover property (@(posedge clk) disable iff (!rst_n) kf_cnt_inc[KFC_RING_ADV]);
  c_kf_ring_full_held : cover property (@(posedge clk) disable iff (!rst_n)
      s_imu_tvalid && !s_imu_tready && kf_ring_full && kf_seq_hold);

  // Time-base reset with a measurement in the queue
  c_kf_tb_reset_flush : cover property (@(posedge clk) disable iff (!rst_n)
      kf_in_done && kf_in_tb_reset && kf_q_count != 2'd0);

  // Gate and re-initialization
  c_kf_gate_rejected : cover property (@(posedge clk) disable iff (!rst_n) kf_cnt_inc[KFC_REJECT]);
  c_kf_reject_uninit : cover property (@(posedge clk) disable iff (!rst_n)
      record && kf_rec_flags[KFF_REJECTED] && kf_rec_flags[KFF_UNINIT]);
  c_kf_reinit : cover property (@(posedge clk) disable iff (!rst_n)
      record && kf_rec_flags[KFF_INIT] && kf_rec_flags[KFF_REINIT]);

endmodule

bind hem_kf_in hem_cover_kf_in u_hem_cover_kf_in (
    .clk            (clk),
    .rst_n          (rst_n),
    .kf_in_forget   (kf_in_forget),
    .kf_in_done     (kf_in_done),
    .kf_in_accept   (kf_in_accept),
    .kf_in_origin   (kf_in_origin),
    .kf_in_tb_reset (kf_in_tb_reset),
    .kf_in_drop     (kf_in_drop),
    .kf_in_sample   (kf_in_sample),
    .kf_in_anc_valid(kf_in_anc_valid),
    .kf_in_anc_time (kf_in_anc_time)
);

bind hem_kf hem_cover_kf u_hem_cover_kf (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_imu_tvalid    (s_imu_tvalid),
    .s_imu_tready    (s_imu_tready),
    .kf_in_done      (kf_in_done),
    .kf_in_tb_reset  (kf_in_tb_reset),
    .kf_ring_full    (kf_ring_full),
    .kf_seq_hold     (kf_seq_hold),
    .kf_seq_anc_valid(kf_seq_anc_valid),
    .kf_seq_anc_time (kf_seq_anc_time),
    .kf_q_hold_valid (kf_q_hold_valid),
    .kf_q_hold_time  (kf_q_hold_time),
    .kf_q_count      (kf_q_count),
    .kf_rec_valid    (kf_rec_valid),
    .dma_kf_rec_ready(dma_kf_rec_ready),
    .kf_rec_flags    (kf_rec_data[KFR_FLAGS*32+:32]),
    .kf_cnt_inc      (kf_cnt_inc)
);
