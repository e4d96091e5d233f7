// Hypothesis controller against its M029 copy

module m029_miter (
    input wire clk,
    input wire rst_n,
    input wire frm_commit,
    input wire reg_mode_3d,
    input wire reg_early_stop_en,
    input wire reg_prior_valid,
    input wire [8:0] reg_budget,
    input wire [7:0] reg_prior_reject,
    input wire [7:0] reg_low_cons,
    input wire [12:0] reg_min_inliers,
    input wire [5:0] reg_az_span_min,
    input wire [5:0] reg_el_span_min,
    input wire sto_fit_ready,
    input wire [2:0] sto_fit_sensor,
    input wire [12:0] sto_fit_count,
    input wire [12:0] sto_fit_accepted,
    input wire [1:0] sto_fit_fail,
    input wire [39:0] sto_fit_label_addr,
    input wire [5:0] sto_fit_az_span,
    input wire [5:0] sto_fit_el_span,
    input wire slv_hyp_valid,
    input wire [59:0] slv_hyp_vel,
    input wire slv_hyp_tag,
    input wire slv_hyp_set_first,
    input wire slv_hyp_eos,
    input wire [59:0] slv_prior_vel,
    input wire scr_batch_ready,
    input wire scr_res_valid,
    input wire [191:0] scr_res_cost,
    input wire [51:0] scr_res_inliers,
    input wire lab_ready
);

  wire [3:0] hyp_batch_mask_gold;
  wire [3:0] hyp_batch_mask_gate;
  wire hyp_batch_valid;

  m029_equiv u_equiv (
      .clk(clk),
      .rst_n(rst_n),
      .frm_commit(frm_commit),
      .reg_mode_3d(reg_mode_3d),
      .reg_early_stop_en(reg_early_stop_en),
      .reg_prior_valid(reg_prior_valid),
      .reg_budget(reg_budget),
      .reg_prior_reject(reg_prior_reject),
      .reg_low_cons(reg_low_cons),
      .reg_min_inliers(reg_min_inliers),
      .reg_az_span_min(reg_az_span_min),
      .reg_el_span_min(reg_el_span_min),
      .sto_fit_ready(sto_fit_ready),
      .sto_fit_sensor(sto_fit_sensor),
      .sto_fit_count(sto_fit_count),
      .sto_fit_accepted(sto_fit_accepted),
      .sto_fit_fail(sto_fit_fail),
      .sto_fit_label_addr(sto_fit_label_addr),
      .sto_fit_az_span(sto_fit_az_span),
      .sto_fit_el_span(sto_fit_el_span),
      .slv_hyp_valid(slv_hyp_valid),
      .slv_hyp_vel(slv_hyp_vel),
      .slv_hyp_tag(slv_hyp_tag),
      .slv_hyp_set_first(slv_hyp_set_first),
      .slv_hyp_eos(slv_hyp_eos),
      .slv_prior_vel(slv_prior_vel),
      .scr_batch_ready(scr_batch_ready),
      .scr_res_valid(scr_res_valid),
      .scr_res_cost(scr_res_cost),
      .scr_res_inliers(scr_res_inliers),
      .lab_ready(lab_ready),
      .hyp_batch_valid(hyp_batch_valid),
      .hyp_batch_mask_gold(hyp_batch_mask_gold),
      .hyp_batch_mask_gate(hyp_batch_mask_gate)
  );

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Compare the remaining outputs while they are valid
  always @(*) begin
    if (rst_n && hyp_batch_valid) assert (hyp_batch_mask_gold == hyp_batch_mask_gate);
  end

endmodule
