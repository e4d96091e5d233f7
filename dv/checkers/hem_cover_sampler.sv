// Sampler cover points

module hem_cover_sampler (
    input logic        clk,
    input logic        rst_n,
    input logic [ 8:0] reg_budget,
    input logic        hyp_fit_start,
    input logic        hyp_fit_stop,
    input logic [12:0] hyp_fit_accepted,
    input logic        hyp_fit_3d,
    input logic        smp_rd_valid,
    input logic        smp_set_valid,
    input logic        smp_set_eos,
    input logic        slv_set_ready
);

  logic        set_fire;
  logic        eos_fire;
  logic [15:0] reads;
  logic [15:0] sets;
  logic        stopped;
  logic [ 1:0] set_size;
  logic [15:0] attempts_read;
  logic [15:0] sets_read;

  assign set_fire = smp_set_valid && slv_set_ready;
  assign eos_fire = set_fire && smp_set_eos;
  assign set_size = hyp_fit_3d ? 2'd3 : 2'd2;

  // Count sample reads and delivered sets over one fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads <= '0;
      sets <= '0;
      stopped <= 1'b0;
    end else if (hyp_fit_start) begin
      reads <= '0;
      sets <= '0;
      stopped <= 1'b0;
    end else begin
      if (smp_rd_valid) reads <= reads + 16'd1;
      if (set_fire && !smp_set_eos) sets <= sets + 16'd1;
      if (hyp_fit_stop) stopped <= 1'b1;
    end
  end

  // Every attempt that passes its slots reads its m samples
  assign attempts_read = 16'(set_size) * 16'(reg_budget) * 16'd4;
  assign sets_read = 16'(set_size) * sets;

  c_set_slot_gave_up : cover property (@(posedge clk) disable iff (!rst_n)
      eos_fire && !stopped && hyp_fit_accepted >= 13'(set_size) && reads < attempts_read);
  c_set_spread_rejected : cover property (@(posedge clk) disable iff (!rst_n)
      eos_fire && !stopped && reads > sets_read);

endmodule

bind hem_sampler hem_cover_sampler u_hem_cover_sampler (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_budget      (reg_budget),
    .hyp_fit_start   (hyp_fit_start),
    .hyp_fit_stop    (hyp_fit_stop),
    .hyp_fit_accepted(hyp_fit_accepted),
    .hyp_fit_3d      (hyp_fit_3d),
    .smp_rd_valid    (smp_rd_valid),
    .smp_set_valid   (smp_set_valid),
    .smp_set_eos     (smp_set_eos),
    .slv_set_ready   (slv_set_ready)
);
