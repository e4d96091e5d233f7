// Frame configuration registers

module hem_regs_frame (
    clk,
    rst_n,
    reg_apb_write,
    reg_word,
    pwdata,
    pstrb,
    frm_commit,
    reg_vu_low,
    reg_step_bad,
    reg_kf_legal,
    reg_cal_legal,
    reg_gnd_legal,
    reg_mode_3d,
    reg_unfold_en,
    reg_early_stop_en,
    reg_prior_valid,
    reg_sensor_count,
    reg_alias_k,
    reg_budget,
    reg_seed,
    reg_desc_addr,
    reg_ego_addr,
    reg_range_min,
    reg_range_max,
    reg_snr_min,
    reg_elev_max,
    reg_inlier_thr,
    reg_move_thr,
    reg_spread_cos,
    reg_cond_thr,
    reg_az_span_min,
    reg_el_span_min,
    reg_prior_speed,
    reg_prior_yaw,
    reg_envelope,
    reg_alias_step,
    reg_prior_reject,
    reg_low_cons,
    reg_min_inliers,
    reg_noise_var,
    reg_huber,
    reg_alpha_shift,
    reg_min_speed,
    reg_monitor_thr,
    reg_cfg_flat,
    reg_count_shd,
    reg_alias_shd,
    reg_legal_next
);

    `include "hem_params.vh"
    `include "hem_regmap.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer WORD_ADDR_W = HEM_APB_ADDR_W - 2;
    localparam integer STRB_W = HEM_APB_DATA_W / 8;
    localparam integer ADDR_W = HEM_AXI_ADDR_W;
    localparam integer GATE_W = 16;
    localparam integer SEED_W = 32;
    localparam integer ALIAS_K_W = 2;
    localparam integer ALIAS_STEP_W = 16;
    localparam integer COND_W = 16;
    localparam integer RATIO_W = 8;
    localparam integer CFG_WORDS = 25;

    // Frame configuration words, counted from MODE
    localparam integer CFG_MODE = 0;
    localparam integer CFG_BUDGET = 1;
    localparam integer CFG_SEED = 2;
    localparam integer CFG_DESC_LO = 3;
    localparam integer CFG_DESC_HI = 4;
    localparam integer CFG_EGO_LO = 5;
    localparam integer CFG_EGO_HI = 6;
    localparam integer CFG_GATE_RANGE = 7;
    localparam integer CFG_GATE_SNR = 8;
    localparam integer CFG_GATE_ELEV = 9;
    localparam integer CFG_INLIER_THR = 10;
    localparam integer CFG_MOVE_THR = 11;
    localparam integer CFG_SPREAD_COS = 12;
    localparam integer CFG_COND_THR = 13;
    localparam integer CFG_SPAN_MIN = 14;
    localparam integer CFG_PRIOR_SPEED = 15;
    localparam integer CFG_PRIOR_YAW = 16;
    localparam integer CFG_ENVELOPE = 17;
    localparam integer CFG_ALIAS_STEP = 18;
    localparam integer CFG_CONSENSUS = 19;
    localparam integer CFG_MIN_INLIERS = 20;
    localparam integer CFG_NOISE_VAR = 21;
    localparam integer CFG_HUBER = 22;
    localparam integer CFG_MONITOR = 23;
    localparam integer CFG_MONITOR_THR = 24;

    input wire clk;
    input wire rst_n;

    // Register access
    input wire reg_apb_write;
    input wire [WORD_ADDR_W-1:0] reg_word;
    input wire [HEM_APB_DATA_W-1:0] pwdata;
    input wire [STRB_W-1:0] pstrb;
    input wire frm_commit;

    // Legality of the other groups
    input wire [S-1:0] reg_vu_low;
    input wire [S-1:0] reg_step_bad;
    input wire reg_kf_legal;
    input wire reg_cal_legal;
    input wire reg_gnd_legal;

    // Active configuration
    output reg reg_mode_3d;
    output reg reg_unfold_en;
    output reg reg_early_stop_en;
    output reg reg_prior_valid;
    output reg [HEM_SENSOR_W-1:0] reg_sensor_count;
    output reg [ALIAS_K_W-1:0] reg_alias_k;
    output reg [HEM_BUDGET_W-1:0] reg_budget;
    output reg [SEED_W-1:0] reg_seed;
    output reg [ADDR_W-1:0] reg_desc_addr;
    output reg [ADDR_W-1:0] reg_ego_addr;
    output reg [GATE_W-1:0] reg_range_min;
    output reg [GATE_W-1:0] reg_range_max;
    output reg [GATE_W-1:0] reg_snr_min;
    output reg [GATE_W-1:0] reg_elev_max;
    output reg [HEM_THR_W-1:0] reg_inlier_thr;
    output reg [HEM_THR_W-1:0] reg_move_thr;
    output reg [HEM_COS_W-1:0] reg_spread_cos;
    output reg [COND_W-1:0] reg_cond_thr;
    output reg [HEM_SPAN_W-1:0] reg_az_span_min;
    output reg [HEM_SPAN_W-1:0] reg_el_span_min;
    output reg [HEM_VEL_W-1:0] reg_prior_speed;
    output reg [HEM_VEL_W-1:0] reg_prior_yaw;
    output reg [HEM_VEL_W-1:0] reg_envelope;
    output reg [ALIAS_STEP_W-1:0] reg_alias_step;
    output reg [RATIO_W-1:0] reg_prior_reject;
    output reg [RATIO_W-1:0] reg_low_cons;
    output reg [HEM_COUNT_W-1:0] reg_min_inliers;
    output reg [HEM_NOISE_VAR_W-1:0] reg_noise_var;
    output reg [HEM_HUBER_W-1:0] reg_huber;
    output reg [HEM_ALPHA_W-1:0] reg_alpha_shift;
    output reg [HEM_MIN_SPEED_W-1:0] reg_min_speed;
    output reg [HEM_MONITOR_THR_W-1:0] reg_monitor_thr;

    // Shadow words for the read-out and the per-sensor checks
    output wire [CFG_WORDS*32-1:0] reg_cfg_flat;
    output wire [HEM_SENSOR_W-1:0] reg_count_shd;
    output wire [ALIAS_STEP_W-1:0] reg_alias_shd;
    output wire reg_legal_next;

    // Leave out the constant functions, which only elaboration evaluates
    /* verilator coverage_off */

    // Writable bits of a frame configuration register
    function [31:0] cfg_mask;
        input [11:0] offset;
        begin
            case (offset)
                REG_MODE:         cfg_mask = 32'h0000_037F;
                REG_BUDGET:       cfg_mask = 32'h0000_01FF;
                REG_SEED:         cfg_mask = 32'hFFFF_FFFF;
                REG_DESC_ADDR_LO: cfg_mask = 32'hFFFF_FFFF;
                REG_DESC_ADDR_HI: cfg_mask = 32'h0000_00FF;
                REG_EGO_ADDR_LO:  cfg_mask = 32'hFFFF_FFFF;
                REG_EGO_ADDR_HI:  cfg_mask = 32'h0000_00FF;
                REG_GATE_RANGE:   cfg_mask = 32'hFFFF_FFFF;
                REG_GATE_SNR:     cfg_mask = 32'h0000_FFFF;
                REG_GATE_ELEV:    cfg_mask = 32'h0000_FFFF;
                REG_INLIER_THR:   cfg_mask = 32'h0000_3FFF;
                REG_MOVE_THR:     cfg_mask = 32'h0000_3FFF;
                REG_SPREAD_COS:   cfg_mask = 32'h0003_FFFF;
                REG_COND_THR:     cfg_mask = 32'h0000_FFFF;
                REG_SPAN_MIN:     cfg_mask = 32'h0000_3F3F;
                REG_PRIOR_SPEED:  cfg_mask = 32'h000F_FFFF;
                REG_PRIOR_YAW:    cfg_mask = 32'h000F_FFFF;
                REG_ENVELOPE:     cfg_mask = 32'h000F_FFFF;
                REG_ALIAS_STEP:   cfg_mask = 32'h0000_FFFF;
                REG_CONSENSUS:    cfg_mask = 32'h0000_FFFF;
                REG_MIN_INLIERS:  cfg_mask = 32'h0000_1FFF;
                REG_NOISE_VAR:    cfg_mask = 32'h0000_FFFF;
                REG_HUBER:        cfg_mask = 32'h0000_3FFF;
                REG_MONITOR:      cfg_mask = 32'hFFFF_000F;
                REG_MONITOR_THR:  cfg_mask = 32'h0000_FFFF;
                default:          cfg_mask = 32'h0000_0000;
            endcase
        end
    endfunction

    // Reset value of a frame configuration register
    function [31:0] cfg_reset;
        input [11:0] offset;
        begin
            case (offset)
                REG_MODE:        cfg_reset = 32'h0000_0010;
                REG_BUDGET:      cfg_reset = 32'h0000_0100;
                REG_GATE_RANGE:  cfg_reset = 32'hFFFF_0000;
                REG_GATE_ELEV:   cfg_reset = 32'h0000_4000;
                REG_INLIER_THR:  cfg_reset = 32'h0000_0080;
                REG_MOVE_THR:    cfg_reset = 32'h0000_0100;
                REG_SPREAD_COS:  cfg_reset = 32'h0001_F839;
                REG_COND_THR:    cfg_reset = 32'h0000_0800;
                REG_SPAN_MIN:    cfg_reset = 32'h0000_0104;
                REG_ENVELOPE:    cfg_reset = 32'h0000_0800;
                REG_CONSENSUS:   cfg_reset = 32'h0000_4D20;
                REG_MIN_INLIERS: cfg_reset = 32'h0000_0008;
                REG_NOISE_VAR:   cfg_reset = 32'h0000_0010;
                REG_HUBER:       cfg_reset = 32'h0000_0040;
                REG_MONITOR:     cfg_reset = 32'h0A00_0004;
                REG_MONITOR_THR: cfg_reset = 32'h0000_00B6;
                default:         cfg_reset = 32'h0000_0000;
            endcase
        end
    endfunction
    /* verilator coverage_on */

    // Merge a write into a register under the byte strobes
    function [31:0] strobe_merge;
        input [31:0] old_value;
        input [31:0] new_value;
        input [3:0] strobe;
        input [31:0] mask;
        integer byte_index;
        begin
            strobe_merge = old_value;
            for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
                if (strobe[byte_index]) begin
                    strobe_merge[byte_index*8+:8] = new_value[byte_index*8+:8];
                end
            end
            strobe_merge = strobe_merge & mask;
        end
    endfunction

    wire [              31:0] reg_mode_shd;
    wire [  HEM_BUDGET_W-1:0] reg_budget_shd;
    wire [              31:0] reg_desc_lo_shd;
    wire [              31:0] reg_ego_lo_shd;
    wire [     HEM_THR_W-1:0] reg_inlier_shd;
    wire [     HEM_THR_W-1:0] reg_move_shd;
    wire [   HEM_COUNT_W-1:0] reg_min_inl_shd;

    // Frame configuration shadow registers
    genvar index;
    generate
        for (index = 0; index < CFG_WORDS; index = index + 1) begin : g_cfg
            localparam integer STEP = 4 * index;
            localparam [11:0] OFFSET = REG_MODE + STEP[11:0];
            localparam [31:0] MASK = cfg_mask(OFFSET);
            localparam [31:0] RESET = cfg_reset(OFFSET);
            reg [31:0] shadow;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    shadow <= RESET;
                end else if (reg_apb_write && reg_word == OFFSET[11:2]) begin
                    shadow <= strobe_merge(shadow, pwdata, pstrb, MASK);
                end
            end

            assign reg_cfg_flat[index*32+:32] = shadow;
        end
    endgenerate

    // Name the shadow words the legality check needs
    assign reg_mode_shd    = reg_cfg_flat[CFG_MODE*32+:32];
    assign reg_budget_shd  = reg_cfg_flat[CFG_BUDGET*32+:HEM_BUDGET_W];
    assign reg_desc_lo_shd = reg_cfg_flat[CFG_DESC_LO*32+:32];
    assign reg_ego_lo_shd  = reg_cfg_flat[CFG_EGO_LO*32+:32];
    assign reg_inlier_shd  = reg_cfg_flat[CFG_INLIER_THR*32+:HEM_THR_W];
    assign reg_move_shd    = reg_cfg_flat[CFG_MOVE_THR*32+:HEM_THR_W];
    assign reg_min_inl_shd = reg_cfg_flat[CFG_MIN_INLIERS*32+:HEM_COUNT_W];
    assign reg_alias_shd   = reg_cfg_flat[CFG_ALIAS_STEP*32+:16];
    assign reg_count_shd   = reg_mode_shd[MODE_COUNT_MSB:MODE_COUNT_LSB];

    // Judge the shadow configuration
    assign reg_legal_next = (reg_count_shd != 0) && (reg_count_shd <= S[HEM_SENSOR_W-1:0])
        && (reg_budget_shd != 0)
        && (reg_budget_shd <= HEM_MAX_BUDGET[HEM_BUDGET_W-1:0])
        && (reg_desc_lo_shd[6:0] == 7'd0) && (reg_ego_lo_shd[6:0] == 7'd0)
        && (reg_move_shd >= reg_inlier_shd)
        && (reg_min_inl_shd >= (reg_mode_shd[MODE_FIT3D] ? 13'd4 : 13'd3))
        && !(reg_mode_shd[MODE_UNFOLD] && (reg_vu_low != {S{1'b0}}))
        && !(reg_mode_shd[MODE_UNFOLD] && (reg_mode_shd[MODE_ALIAS_MSB:MODE_ALIAS_LSB] != 2'd0)
        && ((reg_alias_shd == 16'd0) || (reg_step_bad != {S{1'b0}})))
        && reg_kf_legal && reg_cal_legal && reg_gnd_legal;

    // Copy the shadow registers at commit
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            reg_mode_3d       <= 1'b0;
            reg_unfold_en     <= 1'b0;
            reg_early_stop_en <= 1'b0;
            reg_prior_valid   <= 1'b0;
            reg_sensor_count  <= 3'd1;
            reg_alias_k       <= 2'd0;
            reg_budget        <= 9'h100;
            reg_seed          <= 32'd0;
            reg_desc_addr     <= {HEM_AXI_ADDR_W{1'b0}};
            reg_ego_addr      <= {HEM_AXI_ADDR_W{1'b0}};
            reg_range_min     <= 16'h0000;
            reg_range_max     <= 16'hFFFF;
            reg_snr_min       <= 16'h0000;
            reg_elev_max      <= 16'h4000;
            reg_inlier_thr    <= 14'h0080;
            reg_move_thr      <= 14'h0100;
            reg_spread_cos    <= 18'h1F839;
            reg_cond_thr      <= 16'h0800;
            reg_az_span_min   <= 6'h04;
            reg_el_span_min   <= 6'h01;
            reg_prior_speed   <= 20'd0;
            reg_prior_yaw     <= 20'd0;
            reg_envelope      <= 20'h00800;
            reg_alias_step    <= 16'd0;
            reg_prior_reject  <= 8'h20;
            reg_low_cons      <= 8'h4D;
            reg_min_inliers   <= 13'd8;
            reg_noise_var     <= 16'h0010;
            reg_huber         <= 14'h0040;
            reg_alpha_shift   <= 4'd4;
            reg_min_speed     <= 16'h0A00;
            reg_monitor_thr   <= 16'h00B6;
        end else if (frm_commit) begin
            reg_mode_3d       <= reg_mode_shd[MODE_FIT3D];
            reg_unfold_en     <= reg_mode_shd[MODE_UNFOLD];
            reg_early_stop_en <= reg_mode_shd[MODE_EARLY_STOP];
            reg_prior_valid   <= reg_mode_shd[MODE_PRIOR_VALID];
            reg_sensor_count  <= reg_count_shd;
            reg_alias_k       <= reg_mode_shd[MODE_ALIAS_MSB:MODE_ALIAS_LSB];
            reg_budget        <= reg_budget_shd;
            reg_seed          <= reg_cfg_flat[CFG_SEED*32+:32];
            reg_desc_addr     <= {reg_cfg_flat[CFG_DESC_HI*32+:8], reg_desc_lo_shd};
            reg_ego_addr      <= {reg_cfg_flat[CFG_EGO_HI*32+:8], reg_ego_lo_shd};
            reg_range_min     <= reg_cfg_flat[CFG_GATE_RANGE*32+:16];
            reg_range_max     <= reg_cfg_flat[CFG_GATE_RANGE*32+16+:16];
            reg_snr_min       <= reg_cfg_flat[CFG_GATE_SNR*32+:16];
            reg_elev_max      <= reg_cfg_flat[CFG_GATE_ELEV*32+:16];
            reg_inlier_thr    <= reg_inlier_shd;
            reg_move_thr      <= reg_move_shd;
            reg_spread_cos    <= reg_cfg_flat[CFG_SPREAD_COS*32+:HEM_COS_W];
            reg_cond_thr      <= reg_cfg_flat[CFG_COND_THR*32+:16];
            reg_az_span_min   <= reg_cfg_flat[CFG_SPAN_MIN*32+:HEM_SPAN_W];
            reg_el_span_min   <= reg_cfg_flat[CFG_SPAN_MIN*32+8+:HEM_SPAN_W];
            reg_prior_speed   <= reg_cfg_flat[CFG_PRIOR_SPEED*32+:HEM_VEL_W];
            reg_prior_yaw     <= reg_cfg_flat[CFG_PRIOR_YAW*32+:HEM_VEL_W];
            reg_envelope      <= reg_cfg_flat[CFG_ENVELOPE*32+:HEM_VEL_W];
            reg_alias_step    <= reg_alias_shd;
            reg_prior_reject  <= reg_cfg_flat[CFG_CONSENSUS*32+:8];
            reg_low_cons      <= reg_cfg_flat[CFG_CONSENSUS*32+8+:8];
            reg_min_inliers   <= reg_min_inl_shd;
            reg_noise_var     <= reg_cfg_flat[CFG_NOISE_VAR*32+:HEM_NOISE_VAR_W];
            reg_huber         <= reg_cfg_flat[CFG_HUBER*32+:HEM_HUBER_W];
            reg_alpha_shift   <= reg_cfg_flat[CFG_MONITOR*32+MONITOR_ALPHA_LSB+:HEM_ALPHA_W];
            reg_min_speed     <= reg_cfg_flat[CFG_MONITOR*32+MONITOR_SPEED_LSB+:HEM_MIN_SPEED_W];
            reg_monitor_thr   <= reg_cfg_flat[CFG_MONITOR_THR*32+:HEM_MONITOR_THR_W];
        end
    end

endmodule
