// Proof properties not carried by the unit checkers

// DMA read and write channels
module hem_proof_dma_chk (
    input logic clk,
    input logic rst_n,
    input logic dma_rec_valid,
    input logic dma_load_start,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast
);

  logic       reset_held;
  logic [4:0] w_beat;

  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  // Count beats within the current write burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_beat <= '0;
    else if (m_axi_wvalid && m_axi_wready) w_beat <= m_axi_wlast ? 5'd0 : w_beat + 5'd1;
  end

  // Nothing handed to ingest in reset
  a_reset_quiet_load :
  assert property (@(posedge clk) !rst_n && reset_held |-> !dma_rec_valid && !dma_load_start)
  else $error("hem_proof_dma_chk: record or load start during reset in %m");

  // At most 16 beats in a write burst
  a_w_beat_max :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_beat <= 5'd15)
  else $error("hem_proof_dma_chk: write beat %0d of a burst in %m", w_beat);

endmodule

bind hem_dma hem_proof_dma_chk u_hem_proof_dma_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .dma_rec_valid (dma_rec_valid),
    .dma_load_start(dma_load_start),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wlast   (m_axi_wlast)
);

// Labeler busy flag and gated classes
module hem_proof_labeler_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          gnd_lab_start,
    input logic [  12:0] gnd_lab_count,
    input logic          lab_ready,
    input logic          lab_done,
    input logic          lab_scan_valid,
    input logic [   7:0] lab_scan_row,
    input logic          sto_lscan_valid,
    input logic [1519:0] sto_lscan_data,
    input logic          lab_wr_start,
    input logic          lab_beat_valid,
    input logic [ 127:0] lab_beat_data,
    input logic          dma_lbl_ready
);

  localparam int LANES = 16;
  localparam int ENTRY_W = 95;
  localparam int ACCEPTED_BIT = 78;
  localparam logic [1:0] GATED = 2'd3;

  logic        job_active;
  logic [12:0] job_count;
  logic [10:0] beats;
  logic [ 7:0] rows_asked[$];
  bit          accepted  [int];

  // Track the job from start to done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_active <= 1'b0;
    else if (gnd_lab_start) job_active <= 1'b1;
    else if (lab_done) job_active <= 1'b0;
  end

  // Keep the accepted bit of every entry scanned for this job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_asked.delete();
      accepted.delete();
      job_count <= '0;
      beats <= '0;
    end else begin
      if (gnd_lab_start) begin
        rows_asked.delete();
        accepted.delete();
        job_count <= gnd_lab_count;
      end
      if (sto_lscan_valid && rows_asked.size() != 0) begin
        logic [7:0] row;
        row = rows_asked.pop_front();
        for (int lane = 0; lane < LANES; lane++)
          accepted[int'(row)*LANES+lane] = sto_lscan_data[ENTRY_W*lane+ACCEPTED_BIT];
      end
      if (lab_scan_valid) rows_asked.push_back(lab_scan_row);
      if (lab_wr_start) beats <= '0;
      else if (lab_beat_valid && dma_lbl_ready) beats <= beats + 11'd1;
    end
  end

  // Busy while a job runs
  a_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_active && lab_ready))
  else $error("hem_proof_labeler_chk: lab_ready high during a job in %m");

  // A label is gated exactly when its record was not accepted
  for (genvar slot = 0; slot < 4; slot++) begin : g_slot
    logic [12:0] index;
    assign index = {beats, 2'(slot)};
    a_gated_class :
    assert property (@(posedge clk) disable iff (!rst_n)
        lab_beat_valid && index < job_count |->
            accepted.exists(int'(index)) && ((lab_beat_data[32*slot+:2] == GATED) == !accepted[int'(index)]))
    else $error("hem_proof_labeler_chk: label %0d class %0d disagrees with its accepted bit in %m",
                index, lab_beat_data[32*slot+:2]);
  end

endmodule

bind hem_labeler hem_proof_labeler_chk u_hem_proof_labeler_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .gnd_lab_start  (gnd_lab_start),
    .gnd_lab_count  (gnd_lab_count),
    .lab_ready      (lab_ready),
    .lab_done       (lab_done),
    .lab_scan_valid (lab_scan_valid),
    .lab_scan_row   (lab_scan_row),
    .sto_lscan_valid(sto_lscan_valid),
    .sto_lscan_data (sto_lscan_data),
    .lab_wr_start   (lab_wr_start),
    .lab_beat_valid (lab_beat_valid),
    .lab_beat_data  (lab_beat_data),
    .dma_lbl_ready  (dma_lbl_ready)
);

// Sampler set count and size
module hem_proof_sampler_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 8:0] reg_budget,
    input logic [12:0] hyp_fit_accepted,
    input logic        hyp_fit_3d,
    input logic        smp_set_valid,
    input logic        smp_set_eos,
    input logic [10:0] smp_set_ordinal
);

  // At most 4 BUDGET sets, and a set only when A holds one
  a_sets_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_set_valid && !smp_set_eos |-> {2'b00, smp_set_ordinal} < {2'b00, reg_budget, 2'b00})
  else $error("hem_proof_sampler_chk: set ordinal %0d with budget %0d in %m", smp_set_ordinal, reg_budget);

  a_enough :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_set_valid && !smp_set_eos |-> hyp_fit_accepted >= (hyp_fit_3d ? 13'd3 : 13'd2))
  else $error("hem_proof_sampler_chk: set drawn from %0d accepted entries in %m", hyp_fit_accepted);

endmodule

bind hem_sampler hem_proof_sampler_chk u_hem_proof_sampler_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_budget      (reg_budget),
    .hyp_fit_accepted(hyp_fit_accepted),
    .hyp_fit_3d      (hyp_fit_3d),
    .smp_set_valid   (smp_set_valid),
    .smp_set_eos     (smp_set_eos),
    .smp_set_ordinal (smp_set_ordinal)
);

// Store half state codes
module hem_proof_store_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] sto_half_state
);

  localparam logic [2:0] REFINING = 3'd6;

  a_state_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      sto_half_state[2:0] <= REFINING && sto_half_state[5:3] <= REFINING)
  else $error("hem_proof_store_chk: half state code %b in %m", sto_half_state);

endmodule

bind hem_store hem_proof_store_chk u_hem_proof_store_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sto_half_state(sto_half_state)
);
