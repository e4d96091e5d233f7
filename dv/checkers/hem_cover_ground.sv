// Ground plane cover points

module hem_cover_ground (
    input logic        clk,
    input logic        rst_n,
    input logic        frm_setup_start,
    input logic [5:0]  reg_gnd_clear,
    input logic        reg_gnd_clear_z,
    input logic        cal_corr_apply,
    input logic        apply_kept,
    input logic        setup_d1,
    input logic [5:0]  seed_valid,
    input logic        gnd_active,
    input logic        hyp_lab_start,
    input logic        hyp_lab_relabel,
    input logic        gnd_ready,
    input logic        gnd_half_take,
    input logic        gnd_lab_start,
    input logic        gnd_lab_ground_valid,
    input logic        lab_ready,
    input logic        seq_lab_wait,
    input logic        gnd_job_valid,
    input logic [1:0]  gnd_job_kind,
    input logic        gnd_job_enough,
    input logic        cal_gjob_ready,
    input logic        cal_gjob_done,
    input logic        cal_gjob_valid,
    input logic [1:0]  cal_gjob_held,
    input logic        seq_final,
    input logic        seq_seed_stray,
    input logic        seq_relabel,
    input logic        seq_nominal,
    input logic        seq_was_valid,
    input logic        res_valid,
    input logic        seed_commit,
    input logic        last_done,
    input logic        vote_seen,
    input logic [5:0]  vote_left,
    input logic        rec_wait,
    input logic [3:0]  rec_labs,
    input logic [2:0]  sensor_count,
    input logic [3:0]  lab_total,
    input logic [1343:0] gnd_readout,
    input logic        pas_start,
    input logic [12:0] pas_count_in,
    input logic        gnd_fused_done,
    input logic [31:0] road_stat,
    input logic [17:0] fused_flags,
    input logic        gnd_rec_valid,
    input logic        dma_gnd_rec_ready,
    input logic        dma_gnd_bresp,
    input logic        dma_gnd_bresp_err
);

  localparam logic [1:0] PASS1 = 2'd0;
  localparam logic [1:0] PASS2 = 2'd1;
  localparam logic [1:0] FUSED = 2'd2;

  logic [1:0] job_kind;
  logic [5:0] seed_q;
  logic       setup_q;
  logic [5:0] suspect;
  logic [5:0] reference;
  logic [5:0] rows;
  logic [5:0] run;
  logic [5:0] valid;
  logic [5:0] held;
  logic [5:0] nominal;

  // Keep the kind of the job in the engine and the seeds before a fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_kind <= '0;
      seed_q   <= '0;
      setup_q  <= 1'b0;
    end else begin
      setup_q <= frm_setup_start;
      seed_q  <= seed_valid;
      if (gnd_job_valid && cal_gjob_ready) begin
        job_kind <= gnd_job_kind;
      end
    end
  end

  for (genvar s = 0; s < 6; s++) begin : g_sensor
    assign suspect[s]   = fused_flags[3*s];
    assign reference[s] = fused_flags[3*s+1];
    assign rows[s]      = fused_flags[3*s+2];
    assign run[s]       = gnd_readout[224*s+128];
    assign valid[s]     = gnd_readout[224*s+129];
    assign held[s]      = gnd_readout[224*s+130] || gnd_readout[224*s+131];
    assign nominal[s]   = gnd_readout[224*s+132];
  end

  // Sensors with and without a ground fit
  c_ground_fit : cover property (@(posedge clk) disable iff (!rst_n) gnd_half_take);
  c_no_ground_fit : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_active && hyp_lab_start && gnd_ready && !gnd_half_take ##1 !gnd_half_take);
  c_lab_ground_valid : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_active && gnd_lab_start && gnd_lab_ground_valid);
  c_lab_wait : cover property (@(posedge clk) disable iff (!rst_n) seq_lab_wait && !lab_ready);
  c_empty_list : cover property (@(posedge clk) disable iff (!rst_n) pas_start && pas_count_in == 13'd0);
  c_partial_row : cover property (@(posedge clk) disable iff (!rst_n)
      pas_start && pas_count_in[3:0] != 4'd0);

  // Pass jobs
  c_job_wait : cover property (@(posedge clk) disable iff (!rst_n) gnd_job_valid && !cal_gjob_ready);
  c_pass1_plane : cover property (@(posedge clk) disable iff (!rst_n)
      cal_gjob_done && job_kind == PASS1 && cal_gjob_valid);
  c_pass1_few : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_job_valid && gnd_job_kind == PASS1 && !gnd_job_enough);
  c_pass2_few : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_job_valid && gnd_job_kind == PASS2 && !gnd_job_enough);
  c_pass1_held : cover property (@(posedge clk) disable iff (!rst_n)
      cal_gjob_done && job_kind == PASS1 && cal_gjob_valid && cal_gjob_held != 2'd0);
  c_final_valid : cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && |(run & valid));
  c_final_held : cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && |(valid & held));
  c_final_not_valid : cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && |(run & ~valid));

  // Pass 1 reference, the stray seed and its removal only show inside the unit
  c_seed_used : cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && |(run & ~nominal));
  c_seed_nominal : cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && |(run & nominal));
  c_seed_stray : cover property (@(posedge clk) disable iff (!rst_n) seq_final && seq_seed_stray);
  c_seed_dropped : cover property (@(posedge clk) disable iff (!rst_n)
      seed_commit ##1 |(seed_q & ~seed_valid));

  // Clears of the ground state
  c_clear_sensor : cover property (@(posedge clk) disable iff (!rst_n)
      frm_setup_start && |(reg_gnd_clear & seed_valid));
  c_clear_height : cover property (@(posedge clk) disable iff (!rst_n) frm_setup_start && reg_gnd_clear_z);
  c_clear_apply : cover property (@(posedge clk) disable iff (!rst_n)
      setup_d1 && cal_corr_apply != apply_kept ##1 |(seed_q & ~seed_valid));

  // Fused job and its finish
  c_fused_job : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_job_valid && gnd_job_kind == FUSED && cal_gjob_ready);
  c_gate_pass : cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && road_stat[3]);
  c_gate_fail_valid : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_fused_done && road_stat[0] && !road_stat[3]);
  c_road_not_valid : cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && !road_stat[0]);
  c_road_held : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_fused_done && road_stat[0] && road_stat[2:1] != 2'd0);
  c_suspect : cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && |suspect);
  c_reference : cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && |reference);
  c_rows : cover property (@(posedge clk) disable iff (!rst_n) gnd_fused_done && |rows);

  // Relabel passes and the fused job's wait for them
  c_relabel_fit : cover property (@(posedge clk) disable iff (!rst_n) gnd_half_take && seq_relabel);
  c_relabel_no_fit : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_active && hyp_lab_start && hyp_lab_relabel && gnd_ready ##1 !gnd_half_take);
  c_relabel_seeded : cover property (@(posedge clk) disable iff (!rst_n) seq_final && seq_relabel && !seq_nominal);
  c_relabel_lost : cover property (@(posedge clk) disable iff (!rst_n)
      seq_final && seq_relabel && seq_was_valid && !res_valid);
  c_relabel_gained : cover property (@(posedge clk) disable iff (!rst_n)
      seq_final && seq_relabel && !seq_was_valid && res_valid);
  c_fused_wait_vote : cover property (@(posedge clk) disable iff (!rst_n) gnd_active && last_done && !vote_seen);
  c_fused_wait_relabel : cover property (@(posedge clk) disable iff (!rst_n)
      gnd_active && last_done && vote_seen && vote_left != 6'd0);
  c_record_wait_relabel : cover property (@(posedge clk) disable iff (!rst_n)
      rec_wait && rec_labs >= {1'b0, sensor_count} && rec_labs != lab_total);

  // Ground record
  c_record : cover property (@(posedge clk) disable iff (!rst_n) gnd_rec_valid && dma_gnd_rec_ready);
  c_record_wait : cover property (@(posedge clk) disable iff (!rst_n) gnd_rec_valid && !dma_gnd_rec_ready);
  c_record_error : cover property (@(posedge clk) disable iff (!rst_n) dma_gnd_bresp && dma_gnd_bresp_err);

endmodule

// Candidate rules of a lane
module hem_cover_ground_lane (
    input logic       clk,
    input logic       rst_n,
    input logic       valid_s8,
    input logic       res_valid,
    input logic       use_s8,
    input logic       inwin_s8,
    input logic       eok_s8,
    input logic       stationary,
    input logic       in_range,
    input logic       cand_s9,
    input logic [5:0] index_s9,
    input logic       floor_used
);

  c_candidate : cover property (@(posedge clk) disable iff (!rst_n) cand_s9);
  c_reject_gate : cover property (@(posedge clk) disable iff (!rst_n)
      valid_s8 && res_valid && use_s8 && inwin_s8 && stationary && !eok_s8);
  c_reject_window : cover property (@(posedge clk) disable iff (!rst_n)
      valid_s8 && res_valid && use_s8 && !inwin_s8 && stationary && eok_s8);
  c_reject_moving : cover property (@(posedge clk) disable iff (!rst_n)
      valid_s8 && res_valid && use_s8 && inwin_s8 && eok_s8 && !stationary);
  c_reject_unfold : cover property (@(posedge clk) disable iff (!rst_n)
      valid_s8 && res_valid && use_s8 && !in_range);
  c_huber_down : cover property (@(posedge clk) disable iff (!rst_n) cand_s9 && index_s9 > 6'd16);
  c_huber_clip : cover property (@(posedge clk) disable iff (!rst_n) cand_s9 && index_s9 == 6'd63);
  c_gate_floor : cover property (@(posedge clk) disable iff (!rst_n) floor_used);

endmodule

bind hem_ground_lane hem_cover_ground_lane u_hem_cover_ground_lane (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_s8  (lan_valid[8]),
    .res_valid (res_valid),
    .use_s8    (lan_use_d[8]),
    .inwin_s8  (lan_inwin_d[8]),
    .eok_s8    (lan_eok_s8),
    .stationary(stn_ok),
    .in_range  (res_in_range),
    .cand_s9   (lan_cand_s9),
    .index_s9  (lan_j_s9),
    .floor_used(lan_valid[2] && lan_tr_s2 <= cfg_gate_floor)
);

bind hem_ground hem_cover_ground u_hem_cover_ground (
    .clk                 (clk),
    .rst_n               (rst_n),
    .frm_setup_start     (frm_setup_start),
    .reg_gnd_clear       (reg_gnd_clear),
    .reg_gnd_clear_z     (reg_gnd_clear_z),
    .cal_corr_apply      (cal_corr_apply),
    .apply_kept          (u_state.sta_apply_kept),
    .setup_d1            (u_state.sta_setup_d1),
    .seed_valid          (sta_seed_valid),
    .gnd_active          (gnd_active),
    .hyp_lab_start       (hyp_lab_start),
    .hyp_lab_relabel     (hyp_lab_relabel),
    .gnd_ready           (gnd_ready),
    .gnd_half_take       (gnd_half_take),
    .gnd_lab_start       (gnd_lab_start),
    .gnd_lab_ground_valid(gnd_lab_ground_valid),
    .lab_ready           (lab_ready),
    .seq_lab_wait        (seq_state == 4'd9),
    .gnd_job_valid       (gnd_job_valid),
    .gnd_job_kind        (gnd_job_kind),
    .gnd_job_enough      (gnd_job_enough),
    .cal_gjob_ready      (cal_gjob_ready),
    .cal_gjob_done       (cal_gjob_done),
    .cal_gjob_valid      (cal_gjob_valid),
    .cal_gjob_held       (cal_gjob_held),
    .seq_final           (seq_state == 4'd8),
    .seq_seed_stray      (seq_nominal && prp_seed_valid),
    .seq_relabel         (seq_relabel),
    .seq_nominal         (seq_nominal),
    .seq_was_valid       (|(frm_planes & hem_onehot(seq_sensor))),
    .res_valid           (res_valid),
    .seed_commit         (sta_commit),
    .last_done           (frm_last_done),
    .vote_seen           (vot_seen),
    .vote_left           (vot_left),
    .rec_wait            (u_out.rec_wait),
    .rec_labs            (u_out.rec_labs),
    .sensor_count        (cfg_sensor_count),
    .lab_total           (frm_lab_total),
    .gnd_readout         (gnd_readout),
    .pas_start           (seq_pass_start),
    .pas_count_in        (seq_count),
    .gnd_fused_done      (gnd_fused_done),
    .road_stat           (gnd_road[3*32+:32]),
    .fused_flags         (sta_fused_flags),
    .gnd_rec_valid       (gnd_rec_valid),
    .dma_gnd_rec_ready   (dma_gnd_rec_ready),
    .dma_gnd_bresp       (dma_gnd_bresp),
    .dma_gnd_bresp_err   (dma_gnd_bresp_err)
);
