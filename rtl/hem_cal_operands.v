// Calibration engine fixed-point operands and input flags

module hem_cal_operands (
    eng_sensor_count,
    eng_fit3d,
    eng_forget,
    eng_sigma,
    eng_gate,
    eng_eps,
    eng_var_thr,
    eng_alat,
    eng_min_speed,
    eng_limit,
    eng_prior_speed,
    eng_prior_yaw,
    eng_usable,
    eng_vel,
    eng_kind,
    eng_vert,
    eng_geom,
    eng_corr,
    clo_select,
    clo_fix_value,
    clo_fix_exp,
    clo_in_flags
);

    `include "hem_params.vh"
    `include "hem_cal.vh"
    `include "hem_cal_program.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer FIX_W = 21;
    localparam integer VEL_W = HEM_VEL_W;
    localparam integer GEOM_W = CAL_GEOM_FIELD_W;
    localparam integer SELECT_W = 7;

    input wire [2:0] eng_sensor_count;
    input wire eng_fit3d;
    input wire [3:0] eng_forget;
    input wire [23:0] eng_sigma;
    input wire [15:0] eng_gate;
    input wire [23:0] eng_eps;
    input wire [23:0] eng_var_thr;
    input wire [15:0] eng_alat;
    input wire [15:0] eng_min_speed;
    input wire [14:0] eng_limit;
    input wire [19:0] eng_prior_speed;
    input wire [19:0] eng_prior_yaw;
    input wire [S-1:0] eng_usable;
    input wire [S*3*VEL_W-1:0] eng_vel;
    input wire [S*CAL_KIND_W-1:0] eng_kind;
    input wire [S-1:0] eng_vert;
    input wire [S*CAL_GEOM_W-1:0] eng_geom;
    input wire [S*CAL_CORR_W-1:0] eng_corr;
    input wire [SELECT_W-1:0] clo_select;
    output reg [FIX_W-1:0] clo_fix_value;
    output reg [7:0] clo_fix_exp;
    output wire [S*CLE_INPUTS_PER_SENSOR-1:0] clo_in_flags;

    wire [FIX_W-1:0] clo_sensor_value[0:(1<<SELECT_W)-1];

    genvar gs;
    genvar gf;

    // Velocity, geometry and correction of every sensor, sign-extended
    generate
        for (gs = 0; gs < S; gs = gs + 1) begin : g_sensor
            localparam integer BASE = gs * CLE_FIX_PER_SENSOR;
            for (gf = 0; gf < 3; gf = gf + 1) begin : g_axis
                localparam integer VEL = (gs * 3 + gf) * VEL_W;
                localparam integer CORR = (gs * 3 + gf) * CAL_ANGLE_W;
                assign clo_sensor_value[BASE+CLE_FIX_VX+gf] = {eng_vel[VEL+VEL_W-1], eng_vel[VEL+:VEL_W]};
                assign clo_sensor_value[BASE+CLE_FIX_C0+gf] = {
                    {(FIX_W - CAL_ANGLE_W) {eng_corr[CORR+CAL_ANGLE_W-1]}}, eng_corr[CORR+:CAL_ANGLE_W]
                };
            end
            for (gf = 0; gf < 5; gf = gf + 1) begin : g_geom
                localparam integer GEOM = (gs * 5 + gf) * GEOM_W;
                assign clo_sensor_value[BASE+CLE_FIX_SY+gf] = {eng_geom[GEOM+GEOM_W-1], eng_geom[GEOM+:GEOM_W]};
            end
        end
        for (gs = S * CLE_FIX_PER_SENSOR; gs < (1 << SELECT_W); gs = gs + 1) begin : g_none
            assign clo_sensor_value[gs] = {FIX_W{1'b0}};
        end
    endgenerate

    // Sensor flags of the step
    generate
        for (gs = 0; gs < S; gs = gs + 1) begin : g_flags
            localparam integer BASE = gs * CLE_INPUTS_PER_SENSOR;
            wire [CAL_KIND_W-1:0] kind = eng_kind[gs*CAL_KIND_W+:CAL_KIND_W];
            wire configured = gs < eng_sensor_count;

            assign clo_in_flags[BASE+CLE_IN_CONF] = configured;
            assign clo_in_flags[BASE+CLE_IN_OK] = configured & eng_usable[gs] & (kind != CAL_KIND_NONE);
            assign clo_in_flags[BASE+CLE_IN_PRIOR] = kind == CAL_KIND_PRIOR;
            assign clo_in_flags[BASE+CLE_IN_ROWS3] = (kind == CAL_KIND_SENSORS) & eng_fit3d & eng_vert[gs];
        end
    endgenerate

    // Select the source of a conversion
    always @(*) begin
        clo_fix_value = {FIX_W{1'b0}};
        clo_fix_exp   = 8'd0;
        case (clo_select)
            CLE_FIX_SIGMA[SELECT_W-1:0]: begin
                clo_fix_value = {{(FIX_W - 16) {1'b0}}, eng_sigma[15:0]};
                clo_fix_exp   = eng_sigma[23:16];
            end
            CLE_FIX_GATE[SELECT_W-1:0]: clo_fix_value = {{(FIX_W - 16) {1'b0}}, eng_gate};
            CLE_FIX_EPS[SELECT_W-1:0]: begin
                clo_fix_value = {{(FIX_W - 16) {1'b0}}, eng_eps[15:0]};
                clo_fix_exp   = eng_eps[23:16];
            end
            CLE_FIX_VAR_THR[SELECT_W-1:0]: begin
                clo_fix_value = {{(FIX_W - 16) {1'b0}}, eng_var_thr[15:0]};
                clo_fix_exp   = eng_var_thr[23:16];
            end
            CLE_FIX_ALAT[SELECT_W-1:0]: clo_fix_value = {{(FIX_W - 16) {1'b0}}, eng_alat};
            CLE_FIX_MIN_SPEED[SELECT_W-1:0]: clo_fix_value = {{(FIX_W - 16) {1'b0}}, eng_min_speed};
            CLE_FIX_PRIOR_SPEED[SELECT_W-1:0]: clo_fix_value = {eng_prior_speed[19], eng_prior_speed};
            CLE_FIX_PRIOR_YAW[SELECT_W-1:0]: clo_fix_value = {eng_prior_yaw[19], eng_prior_yaw};
            CLE_FIX_FORGET[SELECT_W-1:0]: begin
                clo_fix_value = {{(FIX_W - 1) {1'b0}}, 1'b1};
                clo_fix_exp   = -{4'd0, eng_forget};
            end
            CLE_FIX_LIMIT[SELECT_W-1:0]: clo_fix_value = {{(FIX_W - 15) {1'b0}}, eng_limit};
            default: begin
                clo_fix_value = clo_sensor_value[clo_select];
            end
        endcase
    end

endmodule
