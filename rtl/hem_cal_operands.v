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
    eng_gjob_sensor,
    eng_gjob_count,
    eng_gjob_sums,
    eng_gnd_noise,
    eng_gnd_suspect,
    eng_ground_z,
    eng_mount,
    eng_gnd_sigma,
    eng_gnd_gate,
    clo_select,
    clo_fix_value,
    clo_fix_exp,
    clo_in_flags
);

    `include "hem_params.vh"
    `include "hem_cal.vh"
    `include "hem_cal_program.vh"
    `include "hem_ground.vh"
    `include "hem_ground_program.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer STEP_W = 21;
    localparam integer FIX_W = 48;
    localparam integer SUM_W = 48;
    localparam integer SUMS = 10;
    localparam integer MOUNT_W = 16;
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
    input wire [2:0] eng_gjob_sensor;
    input wire [12:0] eng_gjob_count;
    input wire [SUMS*SUM_W-1:0] eng_gjob_sums;
    input wire [15:0] eng_gnd_noise;
    input wire [11:0] eng_gnd_suspect;
    input wire [15:0] eng_ground_z;
    input wire [S*3*MOUNT_W-1:0] eng_mount;
    input wire [23:0] eng_gnd_sigma;
    input wire [15:0] eng_gnd_gate;
    input wire [SELECT_W-1:0] clo_select;
    output wire [FIX_W-1:0] clo_fix_value;
    output wire [7:0] clo_fix_exp;
    output wire [S*CLE_INPUTS_PER_SENSOR-1:0] clo_in_flags;

    wire [STEP_W-1:0] clo_sensor_value[0:(1<<SELECT_W)-1];
    reg  [STEP_W-1:0] clo_step_value;
    reg  [       7:0] clo_step_exp;
    reg  [ FIX_W-1:0] clo_ground_value;
    reg  [       7:0] clo_ground_exp;
    reg  [MOUNT_W-1:0] clo_mount_z;
    wire [        13:0] clo_count_less;
    wire [   MOUNT_W:0] clo_height;
    wire              clo_ground;
    integer           index;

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
                    {(STEP_W - CAL_ANGLE_W) {eng_corr[CORR+CAL_ANGLE_W-1]}}, eng_corr[CORR+:CAL_ANGLE_W]
                };
            end
            for (gf = 0; gf < 5; gf = gf + 1) begin : g_geom
                localparam integer GEOM = (gs * 5 + gf) * GEOM_W;
                assign clo_sensor_value[BASE+CLE_FIX_SY+gf] = {eng_geom[GEOM+GEOM_W-1], eng_geom[GEOM+:GEOM_W]};
            end
        end
        for (gs = S * CLE_FIX_PER_SENSOR; gs < (1 << SELECT_W); gs = gs + 1) begin : g_none
            assign clo_sensor_value[gs] = {STEP_W{1'b0}};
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
        clo_step_value = {STEP_W{1'b0}};
        clo_step_exp   = 8'd0;
        case (clo_select)
            CLE_FIX_SIGMA[SELECT_W-1:0]: begin
                clo_step_value = {{(STEP_W - 16) {1'b0}}, eng_sigma[15:0]};
                clo_step_exp   = eng_sigma[23:16];
            end
            CLE_FIX_GATE[SELECT_W-1:0]: clo_step_value = {{(STEP_W - 16) {1'b0}}, eng_gate};
            CLE_FIX_EPS[SELECT_W-1:0]: begin
                clo_step_value = {{(STEP_W - 16) {1'b0}}, eng_eps[15:0]};
                clo_step_exp   = eng_eps[23:16];
            end
            CLE_FIX_VAR_THR[SELECT_W-1:0]: begin
                clo_step_value = {{(STEP_W - 16) {1'b0}}, eng_var_thr[15:0]};
                clo_step_exp   = eng_var_thr[23:16];
            end
            CLE_FIX_ALAT[SELECT_W-1:0]: clo_step_value = {{(STEP_W - 16) {1'b0}}, eng_alat};
            CLE_FIX_MIN_SPEED[SELECT_W-1:0]: clo_step_value = {{(STEP_W - 16) {1'b0}}, eng_min_speed};
            CLE_FIX_PRIOR_SPEED[SELECT_W-1:0]: clo_step_value = {eng_prior_speed[19], eng_prior_speed};
            CLE_FIX_PRIOR_YAW[SELECT_W-1:0]: clo_step_value = {eng_prior_yaw[19], eng_prior_yaw};
            CLE_FIX_FORGET[SELECT_W-1:0]: begin
                clo_step_value = {{(STEP_W - 1) {1'b0}}, 1'b1};
                clo_step_exp   = -{4'd0, eng_forget};
            end
            CLE_FIX_LIMIT[SELECT_W-1:0]: clo_step_value = {{(STEP_W - 15) {1'b0}}, eng_limit};
            default: begin
                clo_step_value = clo_sensor_value[clo_select];
            end
        endcase
    end

    // Ground job sources, after those of the step
    always @(*) begin
        clo_mount_z = {MOUNT_W{1'b0}};
        for (index = 0; index < S; index = index + 1) begin
            if (eng_gjob_sensor == index[2:0]) clo_mount_z = eng_mount[(3*index+2)*MOUNT_W+:MOUNT_W];
        end
    end

    // Count less the three states, and the mount height over the ground of the job's sensor
    assign clo_count_less = {1'b0, eng_gjob_count} - 14'd3;
    assign clo_height = {clo_mount_z[MOUNT_W-1], clo_mount_z} - {eng_ground_z[15], eng_ground_z};

    always @(*) begin
        clo_ground_value = {FIX_W{1'b0}};
        clo_ground_exp   = 8'd0;
        for (index = 0; index < SUMS; index = index + 1) begin
            if (clo_select == GRP_FIX_S0[SELECT_W-1:0] + index[SELECT_W-1:0]) clo_ground_value = eng_gjob_sums[index*SUM_W+:SUM_W];
        end
        for (index = 0; index < S; index = index + 1) begin
            if (clo_select == GRP_FIX_MX0[SELECT_W-1:0] + index[SELECT_W-1:0]) begin
                clo_ground_value = {{(FIX_W - MOUNT_W) {eng_mount[(3*index+1)*MOUNT_W-1]}},
                                    eng_mount[3*index*MOUNT_W+:MOUNT_W]};
            end
            if (clo_select == GRP_FIX_MY0[SELECT_W-1:0] + index[SELECT_W-1:0]) begin
                clo_ground_value = {{(FIX_W - MOUNT_W) {eng_mount[(3*index+2)*MOUNT_W-1]}},
                                    eng_mount[(3*index+1)*MOUNT_W+:MOUNT_W]};
            end
            if (clo_select == GRP_FIX_MZ0[SELECT_W-1:0] + index[SELECT_W-1:0]) begin
                clo_ground_value = {{(FIX_W - MOUNT_W) {eng_mount[(3*index+3)*MOUNT_W-1]}},
                                    eng_mount[(3*index+2)*MOUNT_W+:MOUNT_W]};
            end
        end
        case (clo_select)
            GRP_FIX_NM3[SELECT_W-1:0]: clo_ground_value = {{(FIX_W - 14) {clo_count_less[13]}}, clo_count_less};
            GRP_FIX_NOISE[SELECT_W-1:0]: begin
                clo_ground_value = {{(FIX_W - 16) {1'b0}}, eng_gnd_noise};
                if (eng_gnd_noise == 16'd0) clo_ground_value = {{(FIX_W - 1) {1'b0}}, 1'b1};
            end
            GRP_FIX_MZG[SELECT_W-1:0]: begin
                clo_ground_value = {{(FIX_W - MOUNT_W - 1) {clo_height[MOUNT_W]}}, clo_height};
            end
            GRP_FIX_SUSPECT[SELECT_W-1:0]: clo_ground_value = {{(FIX_W - 12) {1'b0}}, eng_gnd_suspect};
            GRP_FIX_GSIGMA[SELECT_W-1:0]: begin
                clo_ground_value = {{(FIX_W - 16) {1'b0}}, eng_gnd_sigma[15:0]};
                clo_ground_exp   = eng_gnd_sigma[23:16];
            end
            GRP_FIX_GGATE[SELECT_W-1:0]: clo_ground_value = {{(FIX_W - 16) {1'b0}}, eng_gnd_gate};
            default: ;
        endcase
    end

    // Step sources sign-extended, ground sources above them
    assign clo_ground = clo_select >= GRP_FIX_S0[SELECT_W-1:0];
    assign clo_fix_value = clo_ground ? clo_ground_value :
        {{(FIX_W - STEP_W) {clo_step_value[STEP_W-1]}}, clo_step_value};
    assign clo_fix_exp = clo_ground ? clo_ground_exp : clo_step_exp;

endmodule
