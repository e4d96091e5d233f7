// Calibration registers

module hem_regs_cal (
    clk,
    rst_n,
    reg_apb_write,
    reg_word,
    pwdata,
    pstrb,
    frm_commit,
    frm_cal_hold,
    reg_mount_change,
    cal_status,
    cal_steps_inc,
    cal_wr_err,
    cal_readout,
    reg_cal_ctrl,
    reg_cal_clear,
    reg_cal_clear_shd,
    reg_cal_rec_addr,
    reg_cal_sigma,
    reg_cal_gate,
    reg_cal_eps,
    reg_cal_var_thr,
    reg_cal_step,
    reg_cal_alat,
    reg_cal_legal,
    reg_cal_hit,
    reg_cal_read_only,
    reg_cal_rdata
);

    `include "hem_params.vh"
    `include "hem_regmap.vh"
    `include "hem_cal.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer WORD_W = HEM_APB_DATA_W;
    localparam integer WORD_ADDR_W = HEM_APB_ADDR_W - 2;
    localparam integer STRB_W = HEM_APB_DATA_W / 8;
    localparam integer ADDR_W = HEM_AXI_ADDR_W;
    localparam integer CFG_WORDS = 10;
    localparam integer COUNTERS = 2;
    localparam integer GATE_W = 16;
    localparam integer ALAT_W = 16;
    localparam integer STATUS_W = 3;

    // Configuration words, counted from CAL_CTRL
    localparam integer CFG_CTRL = 0;
    localparam integer CFG_CLEAR = 1;
    localparam integer CFG_REC_LO = 2;
    localparam integer CFG_REC_HI = 3;
    localparam integer CFG_SIGMA = 4;
    localparam integer CFG_GATE = 5;
    localparam integer CFG_EPS = 6;
    localparam integer CFG_VAR_THR = 7;
    localparam integer CFG_STEP = 8;
    localparam integer CFG_ALAT = 9;

    // Word addresses of the register groups
    localparam [WORD_ADDR_W-1:0] WORD_CFG_FIRST = REG_CAL_CTRL[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_CFG_LAST = REG_CAL_ALAT[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_STATUS = REG_CAL_STATUS[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_STEPS = REG_CAL_STEPS[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_WR_ERR = REG_CAL_WR_ERR[11:2];
    localparam [3:0] READOUT_PAGE = REG_CAL_BASE[11:8];

    input wire clk;
    input wire rst_n;

    // Register access
    input wire reg_apb_write;
    input wire [WORD_ADDR_W-1:0] reg_word;
    input wire [WORD_W-1:0] pwdata;
    input wire [STRB_W-1:0] pstrb;
    input wire frm_commit;
    input wire frm_cal_hold;
    input wire [S-1:0] reg_mount_change;

    // Calibration unit
    input wire [STATUS_W-1:0] cal_status;
    input wire cal_steps_inc;
    input wire cal_wr_err;
    input wire [S*CAL_READOUT_W-1:0] cal_readout;

    // Active configuration
    output wire [WORD_W-1:0] reg_cal_ctrl;
    output reg [S-1:0] reg_cal_clear;
    output wire [S-1:0] reg_cal_clear_shd;
    output wire [ADDR_W-1:0] reg_cal_rec_addr;
    output wire [KF_S16_W-1:0] reg_cal_sigma;
    output wire [GATE_W-1:0] reg_cal_gate;
    output wire [KF_S16_W-1:0] reg_cal_eps;
    output wire [KF_S16_W-1:0] reg_cal_var_thr;
    output wire [WORD_W-1:0] reg_cal_step;
    output wire [ALAT_W-1:0] reg_cal_alat;

    // Legality and read-out
    output wire reg_cal_legal;
    output wire reg_cal_hit;
    output wire reg_cal_read_only;
    output reg [WORD_W-1:0] reg_cal_rdata;

    // Leave out the constant functions, which only elaboration evaluates
    /* verilator coverage_off */

    // Writable bits of a calibration configuration register
    function [31:0] cal_mask;
        input integer word;
        begin
            case (word)
                CFG_CTRL:    cal_mask = 32'h0000_0F07;
                CFG_CLEAR:   cal_mask = 32'h0000_003F;
                CFG_REC_HI:  cal_mask = 32'h0000_00FF;
                CFG_SIGMA:   cal_mask = 32'h00FF_FFFF;
                CFG_GATE:    cal_mask = 32'h0000_FFFF;
                CFG_EPS:     cal_mask = 32'h00FF_FFFF;
                CFG_VAR_THR: cal_mask = 32'h00FF_FFFF;
                CFG_STEP:    cal_mask = 32'h7FFF_FFFF;
                CFG_ALAT:    cal_mask = 32'h0000_FFFF;
                default:     cal_mask = 32'hFFFF_FFFF;
            endcase
        end
    endfunction

    // Reset value of a calibration configuration register
    function [31:0] cal_reset;
        input integer word;
        begin
            case (word)
                CFG_CTRL:    cal_reset = 32'h0000_0800;
                CFG_SIGMA:   cal_reset = 32'h00F6_0033;
                CFG_GATE:    cal_reset = 32'h0000_038E;
                CFG_EPS:     cal_reset = 32'h000B_0001;
                CFG_VAR_THR: cal_reset = 32'h00EB_0001;
                CFG_STEP:    cal_reset = 32'h038E_0004;
                CFG_ALAT:    cal_reset = 32'h0000_0200;
                default:     cal_reset = 32'h0000_0000;
            endcase
        end
    endfunction
    /* verilator coverage_on */

    wire    [   CFG_WORDS*32-1:0] cal_shadow_flat;
    // Bits outside the fields are constant zero and not handed on
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [   CFG_WORDS*32-1:0] cal_active_flat;
    wire    [         WORD_W-1:0] cal_shadow_ctrl;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [          16*32-1:0] cal_shadow_pad;
    wire    [COUNTERS*WORD_W-1:0] cal_cnt_flat;
    wire    [       COUNTERS-1:0] cal_cnt_inc;
    wire                          cal_hit_cfg;
    wire                          cal_hit_status;
    wire                          cal_hit_cnt;
    wire                          cal_hit_readout;
    wire    [                3:0] cal_cfg_offset;
    wire    [   HEM_SENSOR_W-1:0] cal_sensor_sel;
    wire    [                2:0] cal_field_sel;
    reg     [  CAL_READOUT_W-1:0] cal_sensor_words;
    wire    [       8*WORD_W-1:0] cal_sensor_pad;
    wire    [         WORD_W-1:0] cal_status_word;

    integer                       slot;

    // Decode the word address
    assign cal_sensor_sel = reg_word[5:3];
    assign cal_field_sel = reg_word[2:0];
    assign cal_hit_cfg = (reg_word >= WORD_CFG_FIRST) && (reg_word <= WORD_CFG_LAST);
    assign cal_hit_status = (reg_word == WORD_STATUS);
    assign cal_hit_cnt = (reg_word == WORD_STEPS) || (reg_word == WORD_WR_ERR);
    assign cal_hit_readout = (reg_word[WORD_ADDR_W-1:6] == READOUT_PAGE) && (cal_sensor_sel < S[HEM_SENSOR_W-1:0])
        && (cal_field_sel < REG_C_WORDS[2:0]);
    assign cal_cfg_offset = reg_word[3:0] - WORD_CFG_FIRST[3:0];

    assign reg_cal_hit = cal_hit_cfg || cal_hit_status || cal_hit_cnt || cal_hit_readout;
    assign reg_cal_read_only = cal_hit_status || cal_hit_readout;

    // Configuration shadow and active copies
    genvar index;
    generate
        for (index = 0; index < CFG_WORDS; index = index + 1) begin : g_cfg
            localparam [11:0] STEP = 4 * index;
            localparam [WORD_ADDR_W-1:0] WORD = WORD_CFG_FIRST + STEP[11:2];
            localparam [31:0] MASK = cal_mask(index);
            localparam [31:0] RESET = cal_reset(index);

            hem_regs_word #(
                .MASK (MASK),
                .RESET(RESET)
            ) u_word (
                .clk   (clk),
                .rst_n (rst_n),
                .write (reg_apb_write && reg_word == WORD),
                .pwdata(pwdata),
                .pstrb (pstrb),
                .commit(frm_commit),
                .shadow(cal_shadow_flat[index*32+:32]),
                .active(cal_active_flat[index*32+:32])
            );
        end
    endgenerate

    // Counters of steps and record write errors
    assign cal_cnt_inc = {cal_wr_err, cal_steps_inc};

    generate
        for (index = 0; index < COUNTERS; index = index + 1) begin : g_cnt
            localparam [WORD_ADDR_W-1:0] WORD = (index == 0) ? WORD_STEPS : WORD_WR_ERR;

            hem_regs_count u_count (
                .clk  (clk),
                .rst_n(rst_n),
                .clear(reg_apb_write && reg_word == WORD),
                .inc  (cal_cnt_inc[index]),
                .count(cal_cnt_flat[index*32+:32])
            );
        end
    endgenerate

    // Mark the sensors whose state the START clears, from the cycle after commit
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            reg_cal_clear <= {S{1'b0}};
        end else if (frm_commit) begin
            reg_cal_clear <= reg_mount_change | reg_cal_clear_shd;
        end
    end

    assign reg_cal_clear_shd = cal_shadow_flat[CFG_CLEAR*32+:S];

    // Hand the active copies to the calibration unit
    assign reg_cal_ctrl = cal_active_flat[CFG_CTRL*32+:32];
    assign reg_cal_rec_addr = {cal_active_flat[CFG_REC_HI*32+:8], cal_active_flat[CFG_REC_LO*32+:32]};
    assign reg_cal_sigma = cal_active_flat[CFG_SIGMA*32+:KF_S16_W];
    assign reg_cal_gate = cal_active_flat[CFG_GATE*32+:GATE_W];
    assign reg_cal_eps = cal_active_flat[CFG_EPS*32+:KF_S16_W];
    assign reg_cal_var_thr = cal_active_flat[CFG_VAR_THR*32+:KF_S16_W];
    assign reg_cal_step = cal_active_flat[CFG_STEP*32+:32];
    assign reg_cal_alat = cal_active_flat[CFG_ALAT*32+:ALAT_W];

    // Refuse a START that enables calibration with an unaligned record address or a zero ridge
    assign cal_shadow_ctrl = cal_shadow_flat[CFG_CTRL*32+:32];
    assign reg_cal_legal = !(cal_shadow_ctrl[CAL_CTRL_EN]
        && ((cal_shadow_ctrl[CAL_CTRL_REC_EN]
        && (cal_shadow_flat[CFG_REC_LO*32+:CAL_REC_ALIGN_W] != {CAL_REC_ALIGN_W{1'b0}}))
        || (cal_shadow_flat[CFG_EPS*32+:16] == 16'd0)));

    // Pick the read-out words of one sensor
    always @(*) begin
        cal_sensor_words = {CAL_READOUT_W{1'b0}};
        for (slot = 0; slot < S; slot = slot + 1) begin
            if (cal_sensor_sel == slot[HEM_SENSOR_W-1:0]) begin
                cal_sensor_words = cal_readout[slot*CAL_READOUT_W+:CAL_READOUT_W];
            end
        end
    end

    // Status word, the hold from the frame controller
    assign cal_status_word = {
        {(WORD_W - STATUS_W) {1'b0}}, cal_status[CAL_STATUS_WR_ERR], frm_cal_hold, cal_status[CAL_STATUS_BUSY]
    };

    // Pad the word tables to a power of two, so that reads past the last word give zero
    assign cal_shadow_pad = {{((16 - CFG_WORDS) * 32) {1'b0}}, cal_shadow_flat};
    assign cal_sensor_pad = {{(8 * WORD_W - CAL_READOUT_W) {1'b0}}, cal_sensor_words};

    // Select the read data
    always @(*) begin
        reg_cal_rdata = {WORD_W{1'b0}};
        if (cal_hit_cfg) begin
            reg_cal_rdata = cal_shadow_pad[{cal_cfg_offset, 5'd0}+:32];
        end else if (cal_hit_status) begin
            reg_cal_rdata = cal_status_word;
        end else if (cal_hit_cnt) begin
            reg_cal_rdata = (reg_word == WORD_STEPS) ? cal_cnt_flat[0+:32] : cal_cnt_flat[32+:32];
        end else if (cal_hit_readout) begin
            reg_cal_rdata = cal_sensor_pad[{cal_field_sel, 5'd0}+:32];
        end
    end

endmodule
