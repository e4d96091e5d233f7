// Calibration unit against a copy with another reset value of a captured setting, the engine cut out

// SETTING_GOLD and SETTING_GATE name the two copies of the blacklisted setting, SETTING_W its width
module cal_setting_miter (
    input wire clk,
    input wire rst_n,
    input wire eng_done,
    input wire eng_res_valid,
    input wire [2:0] eng_res_sensor,
    input wire eng_res_updated,
    input wire eng_res_gated,
    input wire eng_res_prior_ref,
    input wire eng_res_alat_refused,
    input wire [2:0] eng_res_observed,
    input wire [2:0] eng_res_beyond,
    input wire [47:0] eng_res_target,
    input wire frm_setup_start,
    input wire [31:0] reg_cal_ctrl,
    input wire [31:0] reg_cal_step,
    input wire [39:0] reg_cal_rec_addr,
    input wire [23:0] reg_cal_sigma,
    input wire [23:0] reg_cal_eps,
    input wire [23:0] reg_cal_var_thr,
    input wire [15:0] reg_cal_gate,
    input wire [15:0] reg_cal_alat,
    input wire [5:0] reg_cal_clear,
    input wire reg_mode_3d,
    input wire [2:0] reg_sensor_count,
    input wire reg_prior_valid,
    input wire [19:0] reg_prior_speed,
    input wire [19:0] reg_prior_yaw,
    input wire [15:0] reg_min_speed,
    input wire ref_done,
    input wire [2:0] ref_sensor,
    input wire ref_usable,
    input wire [59:0] ref_vel,
    input wire [245:0] ref_info,
    input wire fus_done,
    input wire [737:0] fus_cal_pred,
    input wire [11:0] fus_cal_kind,
    input wire [5:0] fus_cal_vert,
    input wire [599:0] dcu_cal_geom,
    input wire dma_ego_done,
    input wire dma_cal_rec_ready,
    input wire dma_cal_bresp,
    input wire dma_cal_bresp_err
);

  wire [`SETTING_W-1:0] setting_gold;
  wire [`SETTING_W-1:0] setting_gate;
  wire cal_eng_start;
  wire cal_busy;
  wire cal_cfg_en;
  wire [1:0] cal_state;

  localparam [1:0] ST_IDLE = 2'd0;

  cal_setting_equiv u_equiv (
      .clk(clk),
      .rst_n(rst_n),
      .eng_done(eng_done),
      .eng_res_valid(eng_res_valid),
      .eng_res_sensor(eng_res_sensor),
      .eng_res_updated(eng_res_updated),
      .eng_res_gated(eng_res_gated),
      .eng_res_prior_ref(eng_res_prior_ref),
      .eng_res_alat_refused(eng_res_alat_refused),
      .eng_res_observed(eng_res_observed),
      .eng_res_beyond(eng_res_beyond),
      .eng_res_target(eng_res_target),
      .frm_setup_start(frm_setup_start),
      .reg_cal_ctrl(reg_cal_ctrl),
      .reg_cal_step(reg_cal_step),
      .reg_cal_rec_addr(reg_cal_rec_addr),
      .reg_cal_sigma(reg_cal_sigma),
      .reg_cal_eps(reg_cal_eps),
      .reg_cal_var_thr(reg_cal_var_thr),
      .reg_cal_gate(reg_cal_gate),
      .reg_cal_alat(reg_cal_alat),
      .reg_cal_clear(reg_cal_clear),
      .reg_mode_3d(reg_mode_3d),
      .reg_sensor_count(reg_sensor_count),
      .reg_prior_valid(reg_prior_valid),
      .reg_prior_speed(reg_prior_speed),
      .reg_prior_yaw(reg_prior_yaw),
      .reg_min_speed(reg_min_speed),
      .ref_done(ref_done),
      .ref_sensor(ref_sensor),
      .ref_usable(ref_usable),
      .ref_vel(ref_vel),
      .ref_info(ref_info),
      .fus_done(fus_done),
      .fus_cal_pred(fus_cal_pred),
      .fus_cal_kind(fus_cal_kind),
      .fus_cal_vert(fus_cal_vert),
      .dcu_cal_geom(dcu_cal_geom),
      .dma_ego_done(dma_ego_done),
      .dma_cal_rec_ready(dma_cal_rec_ready),
      .dma_cal_bresp(dma_cal_bresp),
      .dma_cal_bresp_err(dma_cal_bresp_err),
      .cal_eng_start(cal_eng_start),
      .cal_busy(cal_busy),
      .cal_cfg_en(cal_cfg_en),
      .cal_state(cal_state),
      .`SETTING_GOLD(setting_gold),
      .`SETTING_GATE(setting_gate)
  );

  // Hold reset in the first cycle, the only assumption on the inputs
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Track the first frm_setup_start after reset
  reg set_up = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) set_up <= 1'b0;
    else if (frm_setup_start) set_up <= 1'b1;
  end

  // The engine reads the setting from its start to its end
  reg running = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else if (cal_eng_start) running <= 1'b1;
    else if (eng_done) running <= 1'b0;
  end

  always @(*) begin
    if (rst_n && (cal_eng_start || running)) assert (setting_gold == setting_gate);
  end

  // Invariants for the induction
  // Until the first setup the captured CAL_EN is 0 and the step is idle, so fus_done can't start a step.
  always @(*) begin
    if (rst_n && set_up) assert (setting_gold == setting_gate);
    if (rst_n && !set_up) assert (!cal_cfg_en && cal_state == ST_IDLE);
    if (rst_n && !set_up) assert (!cal_busy && !cal_eng_start && !running);
  end

endmodule
