// Twist filter engine fixed-point operands

module hem_kf_operands (
    clk,
    kfo_take,
    eng_dt,
    eng_sample,
    eng_cfg,
    eng_meas_twist,
    kfo_acc,
    kfo_select,
    kfo_fix_value,
    kfo_fix_exp
);

    `include "hem_params.vh"
    `include "hem_kf.vh"
    `include "hem_kf_program.vh"

    localparam integer CFG_W = 2 * 32 + 11 * 24 + 4;
    localparam integer FIX_W = 48;
    localparam integer ACCS = 6;
    localparam integer ACC_W = 48;
    localparam integer WORD_W = HEM_TWIST_WORD_W;

    input wire clk;
    input wire kfo_take;
    input wire [HEM_KF_TIME_W-1:0] eng_dt;
    // The step takes the sample's force and rates, never its timestamp
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_KF_BEAT_W-1:0] eng_sample;
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [CFG_W-1:0] eng_cfg;
    input wire [KFE_TWIST_WORDS*WORD_W-1:0] eng_meas_twist;
    input wire [ACCS*ACC_W-1:0] kfo_acc;
    input wire [5:0] kfo_select;
    output reg [FIX_W-1:0] kfo_fix_value;
    output reg [7:0] kfo_fix_exp;

    reg [HEM_KF_TIME_W-1:0] kfo_dt;
    reg [6*IMU_FIELD_W-1:0] kfo_sample;
    reg [CFG_W-1:0] kfo_cfg;
    reg [KFE_TWIST_WORDS*WORD_W-1:0] kfo_twist;

    // Take the job's operands
    always @(posedge clk) begin
        if (kfo_take) begin
            kfo_dt     <= eng_dt;
            kfo_sample <= eng_sample[IMU_FX_LSB+:6*IMU_FIELD_W];
            kfo_cfg    <= eng_cfg;
            kfo_twist  <= eng_meas_twist;
        end
    end

    // Select the source of a conversion
    always @(*) begin : fix_select
        integer word;
        kfo_fix_value = {FIX_W{1'b0}};
        kfo_fix_exp   = 8'd0;
        case (kfo_select)
            KFE_FIX_DT[5:0]: kfo_fix_value = {{(FIX_W - HEM_KF_TIME_W) {1'b0}}, kfo_dt};
            KFE_FIX_FX[5:0]: kfo_fix_value = sext16(kfo_sample[IMU_FX_LSB-IMU_FX_LSB+:IMU_FIELD_W]);
            KFE_FIX_FY[5:0]: kfo_fix_value = sext16(kfo_sample[IMU_FY_LSB-IMU_FX_LSB+:IMU_FIELD_W]);
            KFE_FIX_FZ[5:0]: kfo_fix_value = sext16(kfo_sample[IMU_FZ_LSB-IMU_FX_LSB+:IMU_FIELD_W]);
            KFE_FIX_GX[5:0]: kfo_fix_value = sext16(kfo_sample[IMU_GX_LSB-IMU_FX_LSB+:IMU_FIELD_W]);
            KFE_FIX_GY[5:0]: kfo_fix_value = sext16(kfo_sample[IMU_GY_LSB-IMU_FX_LSB+:IMU_FIELD_W]);
            KFE_FIX_GZ[5:0]: kfo_fix_value = sext16(kfo_sample[IMU_GZ_LSB-IMU_FX_LSB+:IMU_FIELD_W]);
            KFE_FIX_TICK[5:0]: begin
                kfo_fix_value = {{(FIX_W - 24) {1'b0}}, kfo_cfg[CFG_W-9-:24]};
                kfo_fix_exp   = kfo_cfg[CFG_W-1-:8];
            end
            KFE_FIX_ATT_ROLL[5:0]: kfo_fix_value = sext16(kfo_cfg[4+:16]);
            KFE_FIX_ATT_PITCH[5:0]: kfo_fix_value = sext16(kfo_cfg[20+:16]);
            KFE_FIX_REJECT_MAX[5:0]: kfo_fix_value = {{(FIX_W - 4) {1'b0}}, kfo_cfg[3:0]};
            default: begin
                // Settings in S16, gate first, then the velocity words and sums
                for (word = 0; word < 11; word = word + 1) begin
                    if (kfo_select == KFE_FIX_GATE[5:0] + word[5:0]) begin
                        kfo_fix_value = {{(FIX_W - 16) {1'b0}}, kfo_cfg[CFG_W-33-24*word-8-:16]};
                        kfo_fix_exp   = kfo_cfg[CFG_W-33-24*word-:8];
                    end
                end
                for (word = 0; word < KFE_TWIST_WORDS; word = word + 1) begin
                    if (kfo_select == KFE_FIX_TWIST0[5:0] + word[5:0]) begin
                        kfo_fix_value = {
                            {(FIX_W - WORD_W) {kfo_twist[word*WORD_W+WORD_W-1]}},
                            kfo_twist[word*WORD_W+:WORD_W]
                        };
                    end
                end
                for (word = 0; word < ACCS; word = word + 1) begin
                    if (kfo_select == KFE_FIX_ACC0[5:0] + word[5:0]) begin
                        kfo_fix_value = kfo_acc[word*ACC_W+:ACC_W];
                    end
                end
            end
        endcase
    end

    function [FIX_W-1:0] sext16;
        input [15:0] value;
        begin
            sext16 = {{(FIX_W - 16) {value[15]}}, value};
        end
    endfunction

endmodule
