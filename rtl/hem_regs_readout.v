// Register read-out selection

module hem_regs_readout (
    paddr,
    frm_res_vel,
    frm_res_fit,
    frm_res_sets,
    frm_res_span,
    frm_rf_vel,
    frm_rf_var,
    frm_rf_stat,
    frm_rf_cov,
    fus_yaw_err,
    reg_hit_res,
    reg_hit_rf,
    reg_readout_word
);

    `include "hem_params.vh"
    `include "hem_regmap.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer WORD_W = HEM_APB_DATA_W;
    localparam integer RESULT_FIELDS = 7;
    localparam integer RF_FIELDS = 5 + REG_RF_COV_WORDS;
    localparam integer RES_FIELD_W = 3;
    localparam integer RF_FIELD_W = 4;
    localparam integer RF_SENSOR_W = 4;
    localparam integer RES_SENSOR_LSB = 5;
    localparam integer RF_SENSOR_LSB = 6;
    localparam integer COV_W = HEM_COV_WORD_W;

    // Address bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [HEM_APB_ADDR_W-1:0] paddr;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */

    // Fit results
    input wire [S*HEM_VEL3_W-1:0] frm_res_vel;
    input wire [S*WORD_W-1:0] frm_res_fit;
    input wire [S*WORD_W-1:0] frm_res_sets;
    input wire [S*WORD_W-1:0] frm_res_span;

    // Refiner results
    input wire [S*HEM_VEL3_W-1:0] frm_rf_vel;
    input wire [S*HEM_VAR_W-1:0] frm_rf_var;
    input wire [S*WORD_W-1:0] frm_rf_stat;
    input wire [S*HEM_REF_TRI*COV_W-1:0] frm_rf_cov;

    // Mount-yaw monitor
    input wire [S*HEM_YAW_ERR_W-1:0] fus_yaw_err;

    output wire reg_hit_res;
    output wire reg_hit_rf;
    output reg [WORD_W-1:0] reg_readout_word;

    wire [     HEM_SENSOR_W-1:0] reg_res_sensor;
    wire [      RES_FIELD_W-1:0] reg_res_field;
    wire [      RF_SENSOR_W-1:0] reg_rf_sensor;
    wire [       RF_FIELD_W-1:0] reg_rf_field;
    reg  [       HEM_VEL3_W-1:0] reg_res_vel;
    reg  [           WORD_W-1:0] reg_res_fit;
    reg  [           WORD_W-1:0] reg_res_sets;
    reg  [           WORD_W-1:0] reg_res_span;
    reg  [    HEM_YAW_ERR_W-1:0] reg_res_yaw;
    reg  [       HEM_VEL3_W-1:0] reg_rf_vel;
    reg  [        HEM_VAR_W-1:0] reg_rf_var;
    reg  [           WORD_W-1:0] reg_rf_stat;
    reg  [HEM_REF_TRI*COV_W-1:0] reg_rf_cov;
    reg  [           WORD_W-1:0] reg_res_word;
    reg  [           WORD_W-1:0] reg_rf_word;

    // Sign-extend one velocity component to a word
    function [WORD_W-1:0] vel_word;
        input [HEM_VEL3_W-1:0] bundle;
        input integer component;
        reg [HEM_VEL_W-1:0] value;
        begin
            value = bundle[component*HEM_VEL_W+:HEM_VEL_W];
            vel_word = {{(WORD_W - HEM_VEL_W) {value[HEM_VEL_W-1]}}, value};
        end
    endfunction

    // Decode the two read-out tables
    assign reg_res_sensor = paddr[RES_SENSOR_LSB+:HEM_SENSOR_W];
    assign reg_res_field = paddr[2+:RES_FIELD_W];
    assign reg_rf_sensor = paddr[RF_SENSOR_LSB+:RF_SENSOR_W];
    assign reg_rf_field = paddr[2+:RF_FIELD_W];

    assign reg_hit_res = (paddr[11:8] == REG_RESULT_BASE[11:8]) && (reg_res_sensor < S[HEM_SENSOR_W-1:0])
        && (reg_res_field < RESULT_FIELDS[RES_FIELD_W-1:0]);
    assign reg_hit_rf = (paddr[11:10] == REG_REFINED_BASE[11:10]) && (reg_rf_sensor < S[RF_SENSOR_W-1:0])
        && (reg_rf_field < RF_FIELDS[RF_FIELD_W-1:0]);

    // Select the sensor of each table
    integer slot;

    always @(*) begin
        reg_res_vel  = {HEM_VEL3_W{1'b0}};
        reg_res_fit  = {WORD_W{1'b0}};
        reg_res_sets = {WORD_W{1'b0}};
        reg_res_span = {WORD_W{1'b0}};
        reg_res_yaw  = {HEM_YAW_ERR_W{1'b0}};
        reg_rf_vel   = {HEM_VEL3_W{1'b0}};
        reg_rf_var   = {HEM_VAR_W{1'b0}};
        reg_rf_stat  = {WORD_W{1'b0}};
        reg_rf_cov   = {(HEM_REF_TRI * COV_W) {1'b0}};
        for (slot = 0; slot < S; slot = slot + 1) begin
            if (reg_res_sensor == slot[HEM_SENSOR_W-1:0]) begin
                reg_res_vel  = frm_res_vel[slot*HEM_VEL3_W+:HEM_VEL3_W];
                reg_res_fit  = frm_res_fit[slot*WORD_W+:WORD_W];
                reg_res_sets = frm_res_sets[slot*WORD_W+:WORD_W];
                reg_res_span = frm_res_span[slot*WORD_W+:WORD_W];
                reg_res_yaw  = fus_yaw_err[slot*HEM_YAW_ERR_W+:HEM_YAW_ERR_W];
            end
            if (reg_rf_sensor == slot[RF_SENSOR_W-1:0]) begin
                reg_rf_vel  = frm_rf_vel[slot*HEM_VEL3_W+:HEM_VEL3_W];
                reg_rf_var  = frm_rf_var[slot*HEM_VAR_W+:HEM_VAR_W];
                reg_rf_stat = frm_rf_stat[slot*WORD_W+:WORD_W];
                reg_rf_cov  = frm_rf_cov[slot*HEM_REF_TRI*COV_W+:HEM_REF_TRI*COV_W];
            end
        end
    end

    // Fit result words
    always @(*) begin
        case (reg_res_field)
            REG_R_VX[4:2]:   reg_res_word = vel_word(reg_res_vel, 0);
            REG_R_VY[4:2]:   reg_res_word = vel_word(reg_res_vel, 1);
            REG_R_VZ[4:2]:   reg_res_word = vel_word(reg_res_vel, 2);
            REG_R_FIT[4:2]:  reg_res_word = reg_res_fit;
            REG_R_SETS[4:2]: reg_res_word = reg_res_sets;
            REG_R_SPAN[4:2]: reg_res_word = reg_res_span;
            REG_R_YAW_ERR[4:2]: begin
                reg_res_word = {
                    {(WORD_W - HEM_YAW_ERR_W) {reg_res_yaw[HEM_YAW_ERR_W-1]}}, reg_res_yaw
                };
            end
            default:         reg_res_word = {WORD_W{1'b0}};
        endcase
    end

    // Refined result words
    always @(*) begin : rf_select
        integer cov_index;
        reg_rf_word = {WORD_W{1'b0}};
        case (reg_rf_field)
            REG_RF_VX[5:2]:   reg_rf_word = vel_word(reg_rf_vel, 0);
            REG_RF_VY[5:2]:   reg_rf_word = vel_word(reg_rf_vel, 1);
            REG_RF_VZ[5:2]:   reg_rf_word = vel_word(reg_rf_vel, 2);
            REG_RF_VAR[5:2]:  reg_rf_word = reg_rf_var;
            REG_RF_STAT[5:2]: reg_rf_word = reg_rf_stat;
            default: begin
                for (cov_index = 0; cov_index < REG_RF_COV_WORDS; cov_index = cov_index + 1) begin
                    if (reg_rf_field == REG_RF_COV[5:2] + cov_index[RF_FIELD_W-1:0]) begin
                        reg_rf_word = reg_rf_cov[cov_index*COV_W+:COV_W];
                    end
                end
            end
        endcase
    end

    always @(*) begin
        reg_readout_word = reg_hit_rf ? reg_rf_word : reg_res_word;
    end

endmodule
