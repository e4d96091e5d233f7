// Ground plane registers

module hem_regs_gnd (
    clk,
    rst_n,
    reg_apb_write,
    reg_word,
    pwdata,
    pstrb,
    frm_commit,
    reg_mount_change,
    reg_mount_moved,
    reg_cal_clear_shd,
    gnd_status,
    gnd_cnt_inc,
    gnd_readout,
    gnd_road,
    cal_gcal,
    reg_gnd_ctrl,
    reg_gnd_window,
    reg_gnd_gate1,
    reg_gnd_gate2,
    reg_gnd_band,
    reg_gnd_fit,
    reg_gnd_noise,
    reg_gnd_stray,
    reg_gnd_suspect,
    reg_gnd_frame_gate,
    reg_gnd_rec_addr,
    reg_ground_z,
    reg_gnd_cal_gate,
    reg_gnd_sigma,
    reg_gnd_clear,
    reg_gnd_clear_z,
    reg_gnd_legal,
    reg_gnd_hit,
    reg_gnd_read_only,
    reg_gnd_rdata
);

    `include "hem_params.vh"
    `include "hem_regmap.vh"
    `include "hem_ground.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer WORD_W = HEM_APB_DATA_W;
    localparam integer WORD_ADDR_W = HEM_APB_ADDR_W - 2;
    localparam integer STRB_W = HEM_APB_DATA_W / 8;
    localparam integer ADDR_W = HEM_AXI_ADDR_W;
    localparam integer CFG_WORDS = 15;
    localparam integer COUNTERS = GND_CNT_W;
    localparam integer SENSOR_W = REG_G_WORDS * WORD_W;

    // Configuration words, counted from GND_CTRL
    localparam integer CFG_CTRL = 0;
    localparam integer CFG_REC_LO = 1;
    localparam integer CFG_REC_HI = 2;
    localparam integer CFG_GROUND_Z = 3;
    localparam integer CFG_WINDOW = 4;
    localparam integer CFG_GATE1 = 5;
    localparam integer CFG_GATE2 = 6;
    localparam integer CFG_BAND = 7;
    localparam integer CFG_FIT = 8;
    localparam integer CFG_NOISE = 9;
    localparam integer CFG_STRAY = 10;
    localparam integer CFG_SUSPECT = 11;
    localparam integer CFG_SIGMA = 12;
    localparam integer CFG_FRAME_GATE = 13;
    localparam integer CFG_CAL_GATE = 14;

    // Word addresses of the register groups
    localparam [WORD_ADDR_W-1:0] WORD_CFG_FIRST = REG_GND_CTRL[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_CFG_LAST = REG_GND_CAL_GATE[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_STATUS = REG_GND_STATUS[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_FRAMES = REG_GND_FRAMES[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_WR_ERR = REG_GND_WR_ERR[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_ROAD_FIRST = REG_ROAD_HEIGHT[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_ROAD_LAST = REG_ROAD_MEAN_Y[11:2];
    localparam [3:0] READOUT_PAGE = REG_GND_BASE[11:8];

    input wire clk;
    input wire rst_n;

    // Register access
    input wire reg_apb_write;
    input wire [WORD_ADDR_W-1:0] reg_word;
    input wire [WORD_W-1:0] pwdata;
    input wire [STRB_W-1:0] pstrb;
    input wire frm_commit;
    input wire [S-1:0] reg_mount_change;
    input wire [S-1:0] reg_mount_moved;
    input wire [S-1:0] reg_cal_clear_shd;

    // Ground unit and calibration
    input wire [GND_STATUS_W-1:0] gnd_status;
    input wire [GND_CNT_W-1:0] gnd_cnt_inc;
    input wire [S*GND_READOUT_W-1:0] gnd_readout;
    input wire [GND_ROAD_OUT_W-1:0] gnd_road;
    input wire [S*WORD_W-1:0] cal_gcal;

    // Active configuration
    output wire [WORD_W-1:0] reg_gnd_ctrl;
    output wire [WORD_W-1:0] reg_gnd_window;
    output wire [WORD_W-1:0] reg_gnd_gate1;
    output wire [WORD_W-1:0] reg_gnd_gate2;
    output wire [WORD_W-1:0] reg_gnd_band;
    output wire [WORD_W-1:0] reg_gnd_fit;
    output wire [WORD_W-1:0] reg_gnd_noise;
    output wire [WORD_W-1:0] reg_gnd_stray;
    output wire [WORD_W-1:0] reg_gnd_suspect;
    output wire [WORD_W-1:0] reg_gnd_frame_gate;
    output wire [ADDR_W-1:0] reg_gnd_rec_addr;
    output wire [GND_GROUND_Z_W-1:0] reg_ground_z;
    output wire [GND_CAL_GATE_W-1:0] reg_gnd_cal_gate;
    output wire [GND_SIGMA_W-1:0] reg_gnd_sigma;
    output reg [S-1:0] reg_gnd_clear;
    output reg reg_gnd_clear_z;

    // Legality and read-out
    output wire reg_gnd_legal;
    output wire reg_gnd_hit;
    output wire reg_gnd_read_only;
    output reg [WORD_W-1:0] reg_gnd_rdata;

    // Leave out the constant functions, which only elaboration evaluates
    /* verilator coverage_off */

    // Writable bits of a ground configuration register
    function [31:0] gnd_mask;
        input integer word;
        begin
            case (word)
                CFG_CTRL:       gnd_mask = 32'h000F_FF03;
                CFG_REC_HI:     gnd_mask = 32'h0000_00FF;
                CFG_GROUND_Z:   gnd_mask = 32'h0000_FFFF;
                CFG_GATE1:      gnd_mask = 32'hFFFF_0FFF;
                CFG_GATE2:      gnd_mask = 32'hFFFF_0FFF;
                CFG_BAND:       gnd_mask = 32'hFFFF_0FFF;
                CFG_FIT:        gnd_mask = 32'h1FFF_3FFF;
                CFG_NOISE:      gnd_mask = 32'h0000_FFFF;
                CFG_STRAY:      gnd_mask = 32'hFFFF_0FFF;
                CFG_SUSPECT:    gnd_mask = 32'h0000_0FFF;
                CFG_SIGMA:      gnd_mask = 32'h00FF_FFFF;
                CFG_FRAME_GATE: gnd_mask = 32'h0000_0FFF;
                CFG_CAL_GATE:   gnd_mask = 32'h0000_FFFF;
                default:        gnd_mask = 32'hFFFF_FFFF;
            endcase
        end
    endfunction

    // Reset value of a ground configuration register
    function [31:0] gnd_reset;
        input integer word;
        begin
            case (word)
                CFG_CTRL:       gnd_reset = REG_GND_CTRL_RESET;
                CFG_WINDOW:     gnd_reset = REG_GND_WINDOW_RESET;
                CFG_GATE1:      gnd_reset = REG_GND_GATE1_RESET;
                CFG_GATE2:      gnd_reset = REG_GND_GATE2_RESET;
                CFG_BAND:       gnd_reset = REG_GND_BAND_RESET;
                CFG_FIT:        gnd_reset = REG_GND_FIT_RESET;
                CFG_NOISE:      gnd_reset = REG_GND_NOISE_RESET;
                CFG_STRAY:      gnd_reset = REG_GND_STRAY_RESET;
                CFG_SUSPECT:    gnd_reset = REG_GND_SUSPECT_RESET;
                CFG_SIGMA:      gnd_reset = REG_GND_SIGMA_RESET;
                CFG_FRAME_GATE: gnd_reset = REG_GND_FRAME_GATE_RESET;
                CFG_CAL_GATE:   gnd_reset = REG_GND_CAL_GATE_RESET;
                default:        gnd_reset = 32'h0000_0000;
            endcase
        end
    endfunction
    /* verilator coverage_on */

    wire    [   CFG_WORDS*32-1:0] gnd_shadow_flat;
    // Bits outside the fields are constant zero and not handed on
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [   CFG_WORDS*32-1:0] gnd_active_flat;
    wire    [         WORD_W-1:0] gnd_shadow_ctrl;
    wire    [         WORD_W-1:0] gnd_shadow_window;
    wire    [         WORD_W-1:0] gnd_shadow_fit;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [          16*32-1:0] gnd_shadow_pad;
    wire    [COUNTERS*WORD_W-1:0] gnd_cnt_flat;
    wire                          gnd_hit_cfg;
    wire                          gnd_hit_status;
    wire                          gnd_hit_cnt;
    wire                          gnd_hit_readout;
    wire                          gnd_hit_road;
    wire    [                3:0] gnd_cfg_offset;
    wire    [                3:0] gnd_road_offset;
    wire    [                1:0] gnd_cnt_offset;
    wire    [   HEM_SENSOR_W-1:0] gnd_sensor_sel;
    wire    [                2:0] gnd_field_sel;
    reg     [       SENSOR_W-1:0] gnd_sensor_words;
    wire    [      16*WORD_W-1:0] gnd_road_pad;
    wire    [       4*WORD_W-1:0] gnd_cnt_pad;

    integer                       slot;
    genvar                        index;

    // Decode the word address
    assign gnd_sensor_sel = reg_word[5:3];
    assign gnd_field_sel = reg_word[2:0];
    assign gnd_hit_cfg = (reg_word >= WORD_CFG_FIRST) && (reg_word <= WORD_CFG_LAST);
    assign gnd_hit_status = (reg_word == WORD_STATUS);
    assign gnd_hit_cnt = (reg_word >= WORD_FRAMES) && (reg_word <= WORD_WR_ERR);
    assign gnd_hit_readout = (reg_word[WORD_ADDR_W-1:6] == READOUT_PAGE)
        && (gnd_sensor_sel < S[HEM_SENSOR_W-1:0]);
    assign gnd_hit_road = (reg_word >= WORD_ROAD_FIRST) && (reg_word <= WORD_ROAD_LAST);
    assign gnd_cfg_offset = reg_word[3:0] - WORD_CFG_FIRST[3:0];
    assign gnd_road_offset = reg_word[3:0] - WORD_ROAD_FIRST[3:0];
    assign gnd_cnt_offset = reg_word[1:0] - WORD_FRAMES[1:0];

    assign reg_gnd_hit = gnd_hit_cfg || gnd_hit_status || gnd_hit_cnt || gnd_hit_readout || gnd_hit_road;
    assign reg_gnd_read_only = gnd_hit_status || gnd_hit_readout || gnd_hit_road;

    // Configuration shadow and active copies
    generate
        for (index = 0; index < CFG_WORDS; index = index + 1) begin : g_cfg
            localparam [11:0] STEP = 4 * index;
            localparam [WORD_ADDR_W-1:0] WORD = WORD_CFG_FIRST + STEP[11:2];
            localparam [31:0] MASK = gnd_mask(index);
            localparam [31:0] RESET = gnd_reset(index);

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
                .shadow(gnd_shadow_flat[index*32+:32]),
                .active(gnd_active_flat[index*32+:32])
            );
        end
    endgenerate

    // Counters of fused jobs, gated frames and record write errors
    generate
        for (index = 0; index < COUNTERS; index = index + 1) begin : g_cnt
            localparam [11:0] STEP = 4 * index;
            localparam [WORD_ADDR_W-1:0] WORD = WORD_FRAMES + STEP[11:2];

            hem_regs_count u_count (
                .clk  (clk),
                .rst_n(rst_n),
                .clear(reg_apb_write && reg_word == WORD),
                .inc  (gnd_cnt_inc[index]),
                .count(gnd_cnt_flat[index*32+:32])
            );
        end
    endgenerate

    // Mark the sensors whose ground state the START clears, from the cycle after commit
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            reg_gnd_clear   <= {S{1'b0}};
            reg_gnd_clear_z <= 1'b0;
        end else if (frm_commit) begin
            reg_gnd_clear   <= reg_mount_change | reg_mount_moved | reg_cal_clear_shd;
            reg_gnd_clear_z <= gnd_shadow_flat[CFG_GROUND_Z*32+:GND_GROUND_Z_W]
                != gnd_active_flat[CFG_GROUND_Z*32+:GND_GROUND_Z_W];
        end
    end

    // Hand the active copies to the ground unit and the calibration
    assign reg_gnd_ctrl = gnd_active_flat[CFG_CTRL*32+:32];
    assign reg_gnd_window = gnd_active_flat[CFG_WINDOW*32+:32];
    assign reg_gnd_gate1 = gnd_active_flat[CFG_GATE1*32+:32];
    assign reg_gnd_gate2 = gnd_active_flat[CFG_GATE2*32+:32];
    assign reg_gnd_band = gnd_active_flat[CFG_BAND*32+:32];
    assign reg_gnd_fit = gnd_active_flat[CFG_FIT*32+:32];
    assign reg_gnd_noise = gnd_active_flat[CFG_NOISE*32+:32];
    assign reg_gnd_stray = gnd_active_flat[CFG_STRAY*32+:32];
    assign reg_gnd_suspect = gnd_active_flat[CFG_SUSPECT*32+:32];
    assign reg_gnd_frame_gate = gnd_active_flat[CFG_FRAME_GATE*32+:32];
    assign reg_gnd_rec_addr = {
        gnd_active_flat[CFG_REC_HI*32+:GND_REC_ADDR_HI_W], gnd_active_flat[CFG_REC_LO*32+:32]
    };
    assign reg_ground_z = gnd_active_flat[CFG_GROUND_Z*32+:GND_GROUND_Z_W];
    assign reg_gnd_cal_gate = gnd_active_flat[CFG_CAL_GATE*32+:GND_CAL_GATE_W];
    assign reg_gnd_sigma = gnd_active_flat[CFG_SIGMA*32+:GND_SIGMA_W];

    // Refuse a START that enables the ground unit with an illegal setting
    assign gnd_shadow_ctrl = gnd_shadow_flat[CFG_CTRL*32+:32];
    assign gnd_shadow_window = gnd_shadow_flat[CFG_WINDOW*32+:32];
    assign gnd_shadow_fit = gnd_shadow_flat[CFG_FIT*32+:32];
    assign reg_gnd_legal = !(gnd_shadow_ctrl[GND_CTRL_EN]
        && ((gnd_shadow_ctrl[GND_CTRL_REC_EN]
        && (gnd_shadow_flat[CFG_REC_LO*32+:GND_REC_ALIGN_W] != {GND_REC_ALIGN_W{1'b0}}))
        || (gnd_shadow_window[GND_WINDOW_MAX_LSB+:GND_WINDOW_FIELD_W] > GND_RANGE_MAX_LIMIT[15:0])
        || (gnd_shadow_fit[GND_FIT_MIN_COUNT_LSB+:GND_FIT_MIN_COUNT_W]
        < GND_MIN_COUNT_LEAST[GND_FIT_MIN_COUNT_W-1:0])));

    // Pick the read-out words of one sensor, G_CAL from the calibration
    always @(*) begin
        gnd_sensor_words = {SENSOR_W{1'b0}};
        for (slot = 0; slot < S; slot = slot + 1) begin
            if (gnd_sensor_sel == slot[HEM_SENSOR_W-1:0]) begin
                gnd_sensor_words = {
                    cal_gcal[slot*WORD_W+:WORD_W], gnd_readout[slot*GND_READOUT_W+:GND_READOUT_W]
                };
            end
        end
    end

    // Pad the word tables to a power of two, so that reads past the last word give zero
    assign gnd_shadow_pad = {{((16 - CFG_WORDS) * 32) {1'b0}}, gnd_shadow_flat};
    assign gnd_road_pad = {{((16 - GND_ROAD_WORDS) * WORD_W) {1'b0}}, gnd_road};
    assign gnd_cnt_pad = {{((4 - COUNTERS) * WORD_W) {1'b0}}, gnd_cnt_flat};

    // Select the read data
    always @(*) begin
        reg_gnd_rdata = {WORD_W{1'b0}};
        if (gnd_hit_cfg) begin
            reg_gnd_rdata = gnd_shadow_pad[{gnd_cfg_offset, 5'd0}+:32];
        end else if (gnd_hit_status) begin
            reg_gnd_rdata = {{(WORD_W - GND_STATUS_W) {1'b0}}, gnd_status};
        end else if (gnd_hit_cnt) begin
            reg_gnd_rdata = gnd_cnt_pad[{gnd_cnt_offset, 5'd0}+:32];
        end else if (gnd_hit_readout) begin
            reg_gnd_rdata = gnd_sensor_words[{gnd_field_sel, 5'd0}+:32];
        end else if (gnd_hit_road) begin
            reg_gnd_rdata = gnd_road_pad[{gnd_road_offset, 5'd0}+:32];
        end
    end

endmodule
