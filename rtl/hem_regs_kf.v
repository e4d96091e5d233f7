// Twist filter registers

module hem_regs_kf (
    clk,
    rst_n,
    reg_apb_setup,
    reg_apb_write,
    pwrite,
    reg_word,
    pwdata,
    pstrb,
    frm_commit,
    kf_cnt_inc,
    kf_status,
    kf_snap,
    kf_snap_live,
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
    reg_kf_legal,
    reg_kf_hit,
    reg_kf_read_only,
    reg_kf_rdata
);

    `include "hem_params.vh"
    `include "hem_kf.vh"
    `include "hem_regmap.vh"

    localparam integer WORD_W = HEM_APB_DATA_W;
    localparam integer WORD_ADDR_W = HEM_APB_ADDR_W - 2;
    localparam integer STRB_W = HEM_APB_DATA_W / 8;
    localparam integer ADDR_W = HEM_AXI_ADDR_W;
    localparam integer TIME_W = HEM_KF_TIME_W;
    localparam integer CFG_WORDS = 19;
    localparam integer SNAP_W = REG_KF_SNAP_WORDS * WORD_W;

    // Configuration words, counted from KF_CTRL
    localparam integer CFG_CTRL = 0;
    localparam integer CFG_FRAME_TIME = 1;
    localparam integer CFG_REC_LO = 2;
    localparam integer CFG_REC_HI = 3;
    localparam integer CFG_TICK = 4;
    localparam integer CFG_GAP = 5;
    localparam integer CFG_TIMEOUT = 6;
    localparam integer CFG_GATE = 7;
    localparam integer CFG_Q_ACC = 8;
    localparam integer CFG_Q_ATT = 9;
    localparam integer CFG_Q_ABIAS = 10;
    localparam integer CFG_Q_GBIAS = 11;
    localparam integer CFG_R_GYRO = 12;
    localparam integer CFG_R_VZ = 13;
    localparam integer CFG_P0_VEL = 14;
    localparam integer CFG_P0_ATT = 15;
    localparam integer CFG_P0_ABIAS = 16;
    localparam integer CFG_P0_GBIAS = 17;
    localparam integer CFG_ATT_INIT = 18;

    // Word addresses of the register groups
    localparam [WORD_ADDR_W-1:0] WORD_CFG_FIRST = REG_KF_CTRL[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_CFG_LAST = REG_KF_ATT_INIT[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_STATUS = REG_KF_STATUS[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_CNT_FIRST = REG_KF_SAMPLES[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_CNT_LAST = REG_KF_WR_ERR[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_SNAP_FIRST = REG_KF_SNAP_TIME[11:2];
    localparam [WORD_ADDR_W-1:0] WORD_SNAP_LAST = REG_KF_SNAP_UPDATES[11:2];

    input wire clk;
    input wire rst_n;

    // Register access
    input wire reg_apb_setup;
    input wire reg_apb_write;
    input wire pwrite;
    input wire [WORD_ADDR_W-1:0] reg_word;
    input wire [WORD_W-1:0] pwdata;
    input wire [STRB_W-1:0] pstrb;
    input wire frm_commit;

    // Filter
    input wire [HEM_KF_COUNTERS-1:0] kf_cnt_inc;
    input wire [WORD_W-1:0] kf_status;
    input wire [SNAP_W-1:0] kf_snap;
    // Only the live time word is read, with the access that latches the snapshot
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [SNAP_W-1:0] kf_snap_live;
    /* verilator lint_on UNUSEDSIGNAL */

    // Active configuration
    output wire reg_kf_en;
    output wire reg_kf_out_en;
    output wire [KF_CTRL_REJECT_W-1:0] reg_kf_reject_max;
    output wire [TIME_W-1:0] reg_kf_frame_time;
    output wire [ADDR_W-1:0] reg_kf_rec_addr;
    output wire [WORD_W-1:0] reg_kf_tick;
    output wire [WORD_W-1:0] reg_kf_gap;
    output wire [WORD_W-1:0] reg_kf_timeout;
    output wire [KF_S16_W-1:0] reg_kf_gate;
    output wire [KF_S16_W-1:0] reg_kf_q_acc;
    output wire [KF_S16_W-1:0] reg_kf_q_att;
    output wire [KF_S16_W-1:0] reg_kf_q_abias;
    output wire [KF_S16_W-1:0] reg_kf_q_gbias;
    output wire [KF_S16_W-1:0] reg_kf_r_gyro;
    output wire [KF_S16_W-1:0] reg_kf_r_vz;
    output wire [KF_S16_W-1:0] reg_kf_p0_vel;
    output wire [KF_S16_W-1:0] reg_kf_p0_att;
    output wire [KF_S16_W-1:0] reg_kf_p0_abias;
    output wire [KF_S16_W-1:0] reg_kf_p0_gbias;
    output wire [WORD_W-1:0] reg_kf_att_init;

    // Snapshot request, legality and read-out
    output wire reg_kf_snap_req;
    output wire reg_kf_legal;
    output wire reg_kf_hit;
    output wire reg_kf_read_only;
    output reg [WORD_W-1:0] reg_kf_rdata;

    // Leave out the constant functions, which only elaboration evaluates
    /* verilator coverage_off */

    // Writable bits of a filter configuration register
    function [31:0] kf_mask;
        input integer word;
        begin
            case (word)
                CFG_CTRL:     kf_mask = 32'h0000_0F03;
                CFG_REC_HI:   kf_mask = 32'h0000_00FF;
                CFG_GATE:     kf_mask = 32'h00FF_FFFF;
                CFG_Q_ACC:    kf_mask = 32'h00FF_FFFF;
                CFG_Q_ATT:    kf_mask = 32'h00FF_FFFF;
                CFG_Q_ABIAS:  kf_mask = 32'h00FF_FFFF;
                CFG_Q_GBIAS:  kf_mask = 32'h00FF_FFFF;
                CFG_R_GYRO:   kf_mask = 32'h00FF_FFFF;
                CFG_R_VZ:     kf_mask = 32'h00FF_FFFF;
                CFG_P0_VEL:   kf_mask = 32'h00FF_FFFF;
                CFG_P0_ATT:   kf_mask = 32'h00FF_FFFF;
                CFG_P0_ABIAS: kf_mask = 32'h00FF_FFFF;
                CFG_P0_GBIAS: kf_mask = 32'h00FF_FFFF;
                default:      kf_mask = 32'hFFFF_FFFF;
            endcase
        end
    endfunction

    // Reset value of a filter configuration register
    function [31:0] kf_reset;
        input integer word;
        begin
            case (word)
                CFG_CTRL:     kf_reset = 32'h0000_0300;
                CFG_TICK:     kf_reset = 32'hD586_37BD;
                CFG_GAP:      kf_reset = 32'h0001_86A0;
                CFG_GATE:     kf_reset = 32'h0000_0014;
                CFG_Q_ACC:    kf_reset = 32'h00F6_0001;
                CFG_Q_ATT:    kf_reset = 32'h00E8_0001;
                CFG_Q_ABIAS:  kf_reset = 32'h00EC_0001;
                CFG_Q_GBIAS:  kf_reset = 32'h00EC_0001;
                CFG_R_GYRO:   kf_reset = 32'h00F9_0001;
                CFG_R_VZ:     kf_reset = 32'h00F9_0001;
                CFG_P0_VEL:   kf_reset = 32'h0000_0001;
                CFG_P0_ATT:   kf_reset = 32'h00F7_0001;
                CFG_P0_ABIAS: kf_reset = 32'h00FB_0001;
                CFG_P0_GBIAS: kf_reset = 32'h00FE_0001;
                default:      kf_reset = 32'h0000_0000;
            endcase
        end
    endfunction
    /* verilator coverage_on */

    wire [          CFG_WORDS*32-1:0] kf_shadow_flat;
    // Bits outside the fields are constant zero and not handed on
    /* verilator lint_off UNUSEDSIGNAL */
    wire [          CFG_WORDS*32-1:0] kf_active_flat;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [                 32*32-1:0] kf_shadow_pad;
    wire [HEM_KF_COUNTERS*WORD_W-1:0] kf_cnt_flat;
    wire [             16*WORD_W-1:0] kf_cnt_pad;
    wire [              8*WORD_W-1:0] kf_snap_pad;
    wire                              kf_hit_cfg;
    wire                              kf_hit_status;
    wire                              kf_hit_cnt;
    wire                              kf_hit_snap;
    wire [                       4:0] kf_cfg_offset;
    wire [                       3:0] kf_cnt_offset;
    wire [                       2:0] kf_snap_offset;

    // Decode the word address
    assign kf_hit_cfg = (reg_word >= WORD_CFG_FIRST) && (reg_word <= WORD_CFG_LAST);
    assign kf_hit_status = (reg_word == WORD_STATUS);
    assign kf_hit_cnt = (reg_word >= WORD_CNT_FIRST) && (reg_word <= WORD_CNT_LAST);
    assign kf_hit_snap = (reg_word >= WORD_SNAP_FIRST) && (reg_word <= WORD_SNAP_LAST);
    assign kf_cfg_offset = reg_word[4:0] - WORD_CFG_FIRST[4:0];
    assign kf_cnt_offset = reg_word[3:0] - WORD_CNT_FIRST[3:0];
    assign kf_snap_offset = reg_word[2:0] - WORD_SNAP_FIRST[2:0];

    assign reg_kf_hit = kf_hit_cfg || kf_hit_status || kf_hit_cnt || kf_hit_snap;
    assign reg_kf_read_only = kf_hit_status || kf_hit_snap;

    // Latch the snapshot with the setup phase of a read of its time register
    assign reg_kf_snap_req = reg_apb_setup && !pwrite && (reg_word == WORD_SNAP_FIRST);

    // Configuration shadow and active copies
    genvar index;
    generate
        for (index = 0; index < CFG_WORDS; index = index + 1) begin : g_cfg
            localparam [11:0] STEP = 4 * index;
            localparam [WORD_ADDR_W-1:0] WORD = WORD_CFG_FIRST + STEP[11:2];
            localparam [31:0] MASK = kf_mask(index);
            localparam [31:0] RESET = kf_reset(index);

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
                .shadow(kf_shadow_flat[index*32+:32]),
                .active(kf_active_flat[index*32+:32])
            );
        end

        // Counters
        for (index = 0; index < HEM_KF_COUNTERS; index = index + 1) begin : g_cnt
            localparam [11:0] STEP = 4 * index;
            localparam [WORD_ADDR_W-1:0] WORD = WORD_CNT_FIRST + STEP[11:2];

            hem_regs_count u_count (
                .clk  (clk),
                .rst_n(rst_n),
                .clear(reg_apb_write && reg_word == WORD),
                .inc  (kf_cnt_inc[index]),
                .count(kf_cnt_flat[index*32+:32])
            );
        end
    endgenerate

    // Hand the active copies to the filter
    assign reg_kf_en = kf_active_flat[CFG_CTRL*32+KF_CTRL_EN];
    assign reg_kf_out_en = kf_active_flat[CFG_CTRL*32+KF_CTRL_OUT_EN];
    assign reg_kf_reject_max = kf_active_flat[CFG_CTRL*32+KF_CTRL_REJECT_LSB+:KF_CTRL_REJECT_W];
    assign reg_kf_frame_time = kf_active_flat[CFG_FRAME_TIME*32+:TIME_W];
    assign reg_kf_rec_addr = {kf_active_flat[CFG_REC_HI*32+:8], kf_active_flat[CFG_REC_LO*32+:32]};
    assign reg_kf_tick = kf_active_flat[CFG_TICK*32+:32];
    assign reg_kf_gap = kf_active_flat[CFG_GAP*32+:32];
    assign reg_kf_timeout = kf_active_flat[CFG_TIMEOUT*32+:32];
    assign reg_kf_gate = kf_active_flat[CFG_GATE*32+:KF_S16_W];
    assign reg_kf_q_acc = kf_active_flat[CFG_Q_ACC*32+:KF_S16_W];
    assign reg_kf_q_att = kf_active_flat[CFG_Q_ATT*32+:KF_S16_W];
    assign reg_kf_q_abias = kf_active_flat[CFG_Q_ABIAS*32+:KF_S16_W];
    assign reg_kf_q_gbias = kf_active_flat[CFG_Q_GBIAS*32+:KF_S16_W];
    assign reg_kf_r_gyro = kf_active_flat[CFG_R_GYRO*32+:KF_S16_W];
    assign reg_kf_r_vz = kf_active_flat[CFG_R_VZ*32+:KF_S16_W];
    assign reg_kf_p0_vel = kf_active_flat[CFG_P0_VEL*32+:KF_S16_W];
    assign reg_kf_p0_att = kf_active_flat[CFG_P0_ATT*32+:KF_S16_W];
    assign reg_kf_p0_abias = kf_active_flat[CFG_P0_ABIAS*32+:KF_S16_W];
    assign reg_kf_p0_gbias = kf_active_flat[CFG_P0_GBIAS*32+:KF_S16_W];
    assign reg_kf_att_init = kf_active_flat[CFG_ATT_INIT*32+:32];

    // Refuse a START that enables the filter with an unaligned record address, or with a gap
    // limit of 0 or of 2^31 and above
    assign reg_kf_legal = !(kf_shadow_flat[CFG_CTRL*32+KF_CTRL_EN]
        && ((kf_shadow_flat[CFG_REC_LO*32+:KF_REC_ALIGN_W] != {KF_REC_ALIGN_W{1'b0}})
        || (kf_shadow_flat[CFG_GAP*32+:32] == 32'd0) || kf_shadow_flat[CFG_GAP*32+31]));

    // Pad the word tables to a power of two, so that reads past the last word give zero
    assign kf_shadow_pad = {{((32 - CFG_WORDS) * 32) {1'b0}}, kf_shadow_flat};
    assign kf_cnt_pad = {{((16 - HEM_KF_COUNTERS) * WORD_W) {1'b0}}, kf_cnt_flat};
    assign kf_snap_pad = {{((8 - REG_KF_SNAP_WORDS) * WORD_W) {1'b0}}, kf_snap};

    // Select the read data
    // The time word read with the request comes from the live copy, which the filter
    // latches into the snapshot in the same cycle.
    always @(*) begin
        reg_kf_rdata = {WORD_W{1'b0}};
        if (kf_hit_cfg) begin
            reg_kf_rdata = kf_shadow_pad[{kf_cfg_offset, 5'd0}+:32];
        end else if (kf_hit_status) begin
            reg_kf_rdata = kf_status & KF_STATUS_MASK;
        end else if (kf_hit_cnt) begin
            reg_kf_rdata = kf_cnt_pad[{kf_cnt_offset, 5'd0}+:32];
        end else if (kf_hit_snap) begin
            if (kf_snap_offset == 3'd0) begin
                reg_kf_rdata = kf_snap_live[WORD_W-1:0];
            end else begin
                reg_kf_rdata = kf_snap_pad[{kf_snap_offset, 5'd0}+:32];
            end
        end
    end

endmodule
