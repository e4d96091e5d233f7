// Register file cover points

module hem_cover_regs (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        reg_start,
    input logic        reg_cfg_legal
);

  localparam int SENSORS = 6;
  localparam logic [11:0] MODE = 12'h040;
  localparam logic [11:0] BUDGET = 12'h044;
  localparam logic [11:0] DESC_ADDR_LO = 12'h04C;
  localparam logic [11:0] EGO_ADDR_LO = 12'h054;
  localparam logic [11:0] INLIER_THR = 12'h068;
  localparam logic [11:0] MOVE_THR = 12'h06C;
  localparam logic [11:0] ALIAS_STEP = 12'h088;
  localparam logic [11:0] MIN_INLIERS = 12'h090;
  localparam logic [11:0] VUNAMB = 12'h118;
  localparam logic [11:0] SENSOR_STRIDE = 12'h020;
  localparam logic [11:0] KF_CTRL = 12'h600;
  localparam logic [11:0] KF_REC_ADDR_LO = 12'h608;
  localparam logic [11:0] KF_GAP = 12'h614;
  localparam logic [11:0] CAL_CTRL = 12'h680;
  localparam logic [11:0] CAL_REC_ADDR_LO = 12'h688;
  localparam logic [11:0] CAL_EPS = 12'h698;
  localparam logic [11:0] GND_CTRL = 12'h6C0;
  localparam logic [11:0] GND_REC_ADDR_LO = 12'h6C4;
  localparam logic [11:0] GND_WINDOW = 12'h6D0;
  localparam logic [11:0] GND_FIT = 12'h6E0;

  // Rules of the legal configuration, one bit each
  localparam int COUNT_ZERO = 0;
  localparam int COUNT_HIGH = 1;
  localparam int BUDGET_ZERO = 2;
  localparam int BUDGET_HIGH = 3;
  localparam int DESC_ALIGN = 4;
  localparam int EGO_ALIGN = 5;
  localparam int MOVE_BELOW_T = 6;
  localparam int INLIERS_2D = 7;
  localparam int INLIERS_3D = 8;
  localparam int VUNAMB_LOW = 9;
  localparam int STEP_ZERO = 10;
  localparam int STEP_WIDE = 11;
  localparam int KF_REC_ALIGN = 12;
  localparam int KF_GAP_ZERO = 13;
  localparam int KF_GAP_HIGH = 14;
  localparam int CAL_REC_ALIGN = 15;
  localparam int CAL_EPS_ZERO = 16;
  localparam int GND_REC_ALIGN = 17;
  localparam int GND_RANGE_HIGH = 18;
  localparam int GND_COUNT_LOW = 19;
  localparam int RULES = 20;

  logic             write_fire;
  logic [     31:0] strobe_mask;
  logic [     31:0] mode;
  logic [     31:0] budget;
  logic [     31:0] desc_lo;
  logic [     31:0] ego_lo;
  logic [     31:0] inlier_thr;
  logic [     31:0] move_thr;
  logic [     31:0] alias_step;
  logic [     31:0] min_inliers;
  logic [     31:0] vunamb      [SENSORS];
  logic [     31:0] kf_ctrl;
  logic [     31:0] kf_rec_lo;
  logic [     31:0] kf_gap;
  logic [     31:0] cal_ctrl;
  logic [     31:0] cal_rec_lo;
  logic [     31:0] cal_eps;
  logic [     31:0] gnd_ctrl;
  logic [     31:0] gnd_rec_lo;
  logic [     31:0] gnd_window;
  logic [     31:0] gnd_fit;
  logic [      2:0] count;
  logic [SENSORS-1:0] vunamb_low;
  logic [SENSORS-1:0] step_wide;
  logic [RULES-1:0] broken;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] mask,
                                        input logic [31:0] new_value);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  assign write_fire = psel && penable && pwrite && pready && !pslverr;
  assign strobe_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Follow the shadow copies from APB writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode <= 32'h0000_0010;
      budget <= 32'h0000_0100;
      desc_lo <= '0;
      ego_lo <= '0;
      inlier_thr <= 32'h0000_0080;
      move_thr <= 32'h0000_0100;
      alias_step <= '0;
      min_inliers <= 32'h0000_0008;
      for (int s = 0; s < SENSORS; s++) vunamb[s] <= '0;
      kf_ctrl <= 32'h0000_0300;
      kf_rec_lo <= '0;
      kf_gap <= 32'h0001_86A0;
      cal_ctrl <= 32'h0000_0800;
      cal_rec_lo <= '0;
      cal_eps <= 32'h000B_0001;
      gnd_ctrl <= 32'h0004_4600;
      gnd_rec_lo <= '0;
      gnd_window <= 32'h1400_0280;
      gnd_fit <= 32'h0014_000D;
    end else if (write_fire) begin
      case (paddr)
        MODE: mode <= merge(mode, strobe_mask, pwdata);
        BUDGET: budget <= merge(budget, strobe_mask, pwdata);
        DESC_ADDR_LO: desc_lo <= merge(desc_lo, strobe_mask, pwdata);
        EGO_ADDR_LO: ego_lo <= merge(ego_lo, strobe_mask, pwdata);
        INLIER_THR: inlier_thr <= merge(inlier_thr, strobe_mask, pwdata);
        MOVE_THR: move_thr <= merge(move_thr, strobe_mask, pwdata);
        ALIAS_STEP: alias_step <= merge(alias_step, strobe_mask, pwdata);
        MIN_INLIERS: min_inliers <= merge(min_inliers, strobe_mask, pwdata);
        KF_CTRL: kf_ctrl <= merge(kf_ctrl, strobe_mask, pwdata);
        KF_REC_ADDR_LO: kf_rec_lo <= merge(kf_rec_lo, strobe_mask, pwdata);
        KF_GAP: kf_gap <= merge(kf_gap, strobe_mask, pwdata);
        CAL_CTRL: cal_ctrl <= merge(cal_ctrl, strobe_mask, pwdata);
        CAL_REC_ADDR_LO: cal_rec_lo <= merge(cal_rec_lo, strobe_mask, pwdata);
        CAL_EPS: cal_eps <= merge(cal_eps, strobe_mask, pwdata);
        GND_CTRL: gnd_ctrl <= merge(gnd_ctrl, strobe_mask, pwdata);
        GND_REC_ADDR_LO: gnd_rec_lo <= merge(gnd_rec_lo, strobe_mask, pwdata);
        GND_WINDOW: gnd_window <= merge(gnd_window, strobe_mask, pwdata);
        GND_FIT: gnd_fit <= merge(gnd_fit, strobe_mask, pwdata);
        default: ;
      endcase
      for (int s = 0; s < SENSORS; s++) begin
        if (paddr == VUNAMB + 12'(s) * SENSOR_STRIDE) vunamb[s] <= merge(vunamb[s], strobe_mask, pwdata);
      end
    end
  end

  // Check each rule on the shadow fields
  assign count = mode[6:4];
  for (genvar s = 0; s < SENSORS; s++) begin : g_sensor
    assign vunamb_low[s] = 3'(s) < count && vunamb[s][15:0] < 16'd512;
    assign step_wide[s] = 3'(s) < count && {1'b0, alias_step[15:0]} >= {vunamb[s][15:0], 1'b0};
  end

  assign broken[COUNT_ZERO] = count == 3'd0;
  assign broken[COUNT_HIGH] = count > 3'd6;
  assign broken[BUDGET_ZERO] = budget[8:0] == 9'd0;
  assign broken[BUDGET_HIGH] = budget[8:0] > 9'd256;
  assign broken[DESC_ALIGN] = desc_lo[6:0] != 7'd0;
  assign broken[EGO_ALIGN] = ego_lo[6:0] != 7'd0;
  assign broken[MOVE_BELOW_T] = move_thr[13:0] < inlier_thr[13:0];
  assign broken[INLIERS_2D] = !mode[0] && min_inliers[12:0] < 13'd3;
  assign broken[INLIERS_3D] = mode[0] && min_inliers[12:0] < 13'd4;
  assign broken[VUNAMB_LOW] = mode[1] && |vunamb_low;
  assign broken[STEP_ZERO] = mode[1] && mode[9:8] != 2'd0 && alias_step[15:0] == 16'd0;
  assign broken[STEP_WIDE] = mode[1] && mode[9:8] != 2'd0 && |step_wide;
  assign broken[KF_REC_ALIGN] = kf_ctrl[0] && kf_rec_lo[5:0] != 6'd0;
  assign broken[KF_GAP_ZERO] = kf_ctrl[0] && kf_gap == 32'd0;
  assign broken[KF_GAP_HIGH] = kf_ctrl[0] && kf_gap[31];
  assign broken[CAL_REC_ALIGN] = cal_ctrl[0] && cal_ctrl[2] && cal_rec_lo[6:0] != 7'd0;
  assign broken[CAL_EPS_ZERO] = cal_ctrl[0] && cal_eps[15:0] == 16'd0;
  assign broken[GND_REC_ALIGN] = gnd_ctrl[0] && gnd_ctrl[1] && gnd_rec_lo[6:0] != 7'd0;
  assign broken[GND_RANGE_HIGH] = gnd_ctrl[0] && gnd_window[31:16] > 16'd8192;
  assign broken[GND_COUNT_LOW] = gnd_ctrl[0] && gnd_fit[28:16] < 13'd4;

  // The shadow model agrees with the design, so the points below mean what they say
  a_legal_model :
  assert property (@(posedge clk) disable iff (!rst_n) reg_start |-> reg_cfg_legal == (broken == '0))
  else $error("hem_cover_regs: reg_cfg_legal %0b, shadow rules %b in %m", reg_cfg_legal, broken);

  // A START refused for exactly one rule
  c_start_legal : cover property (@(posedge clk) disable iff (!rst_n) reg_start && reg_cfg_legal);
  c_illegal_count_zero : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << COUNT_ZERO));
  c_illegal_count_high : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << COUNT_HIGH));
  c_illegal_budget_zero : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << BUDGET_ZERO));
  c_illegal_budget_high : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << BUDGET_HIGH));
  c_illegal_desc_align : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << DESC_ALIGN));
  c_illegal_ego_align : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << EGO_ALIGN));
  c_illegal_move_below_t : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << MOVE_BELOW_T));
  c_illegal_inliers_2d : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << INLIERS_2D));
  c_illegal_inliers_3d : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << INLIERS_3D));
  c_illegal_vunamb_low : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << VUNAMB_LOW));
  c_illegal_step_zero : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << STEP_ZERO));
  c_illegal_step_wide : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << STEP_WIDE));
  c_illegal_kf_rec_align : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << KF_REC_ALIGN));
  c_illegal_kf_gap_zero : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << KF_GAP_ZERO));
  c_illegal_kf_gap_high : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << KF_GAP_HIGH));
  c_illegal_gnd_rec_align : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << GND_REC_ALIGN));
  c_illegal_gnd_range_high : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << GND_RANGE_HIGH));
  c_illegal_gnd_count_low : cover property (@(posedge clk) disable iff (!rst_n)
      reg_start && !reg_cfg_legal && broken == RULES'(1 << GND_COUNT_LOW));

endmodule

bind hem_regs hem_cover_regs u_hem_cover_regs (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pready       (pready),
    .pslverr      (pslverr),
    .reg_start    (reg_start),
    .reg_cfg_legal(reg_cfg_legal)
);
