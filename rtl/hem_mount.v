// Mount rotation matrices

module hem_mount (
    clk,
    rst_n,
    frm_setup_start,
    reg_mount_yaw,
    reg_mount_pitch,
    reg_mount_roll,
    cal_corr,
    cal_corr_apply,
    cor_req_valid,
    cor_req_angle,
    cor_res_valid,
    cor_res_cos,
    cor_res_sin,
    dcu_mount_mat,
    dcu_cal_geom,
    dcu_setup_done
);

    `include "hem_params.vh"

    // CORDIC results with two integer bits, rotation entries in Q2.18
    parameter integer TRIG_W = 28;
    parameter integer ENTRY_W = 20;

    localparam integer ENTRIES = 9;
    localparam integer COMBOS = 12;
    localparam integer ANGLES_W = HEM_SENSORS * HEM_ANGLE_W;
    localparam integer MAT_W = HEM_SENSORS * ENTRIES * ENTRY_W;
    localparam integer CORR_W = 3 * HEM_ANGLE_W;
    localparam integer GEOM_W = 5 * ENTRY_W;
    localparam integer ACC_W = TRIG_W + 3;
    localparam integer ROUND_SHIFT = TRIG_W - ENTRY_W + 2;
    localparam [3:0] LAST_COMBO = COMBOS[3:0] - 4'd1;
    localparam [3:0] YAW_COMBO = LAST_COMBO;
    localparam [HEM_SENSOR_W-1:0] LAST_SENSOR = HEM_SENSORS[HEM_SENSOR_W-1:0] - 1'b1;

    // Term of one entry: used, sine, subtract and left shift (weight 1, 2 or 4)
    localparam integer TERM_W = 5;
    localparam integer TERM_USE = 4;
    localparam integer TERM_SIN = 3;
    localparam integer TERM_SUB = 2;
    localparam [TERM_W-1:0] NONE = 5'b0_0_0_00;
    localparam [TERM_W-1:0] COS_ADD_1 = 5'b1_0_0_00;
    localparam [TERM_W-1:0] COS_SUB_1 = 5'b1_0_1_00;
    localparam [TERM_W-1:0] COS_ADD_2 = 5'b1_0_0_01;
    localparam [TERM_W-1:0] COS_SUB_2 = 5'b1_0_1_01;
    localparam [TERM_W-1:0] SIN_ADD_1 = 5'b1_1_0_00;
    localparam [TERM_W-1:0] SIN_SUB_1 = 5'b1_1_1_00;
    localparam [TERM_W-1:0] SIN_ADD_2 = 5'b1_1_0_01;
    localparam [TERM_W-1:0] SIN_SUB_2 = 5'b1_1_1_01;
    localparam [TERM_W-1:0] SIN_SUB_4 = 5'b1_1_1_10;

    input wire clk;
    input wire rst_n;
    input wire frm_setup_start;
    input wire [ANGLES_W-1:0] reg_mount_yaw;
    input wire [ANGLES_W-1:0] reg_mount_pitch;
    input wire [ANGLES_W-1:0] reg_mount_roll;
    input wire [HEM_SENSORS*CORR_W-1:0] cal_corr;
    input wire cal_corr_apply;
    output reg cor_req_valid;
    output reg [HEM_ANGLE_W-1:0] cor_req_angle;
    input wire cor_res_valid;
    input wire [TRIG_W-1:0] cor_res_cos;
    input wire [TRIG_W-1:0] cor_res_sin;
    output wire [MAT_W-1:0] dcu_mount_mat;
    output wire [HEM_SENSORS*GEOM_W-1:0] dcu_cal_geom;
    output reg dcu_setup_done;

    reg                            dcu_running;
    reg                            dcu_requesting;
    reg         [HEM_SENSOR_W-1:0] dcu_req_sensor;
    reg         [             3:0] dcu_req_combo;
    reg         [HEM_SENSOR_W-1:0] dcu_res_sensor;
    reg         [             3:0] dcu_res_combo;

    reg                            dcu_use_valid;
    reg         [             3:0] dcu_use_combo;
    reg         [ HEM_ANGLE_W-1:0] dcu_use_yaw;
    reg         [ HEM_ANGLE_W-1:0] dcu_use_pitch;
    reg         [ HEM_ANGLE_W-1:0] dcu_use_roll;

    reg                            dcu_part_valid;
    reg         [             3:0] dcu_part_combo;
    reg         [ HEM_ANGLE_W-1:0] dcu_part_angle;
    reg         [ HEM_ANGLE_W-1:0] dcu_part_roll;

    reg signed  [       ACC_W-1:0] dcu_acc          [            0:ENTRIES-1];
    reg                            dcu_round_valid;
    reg         [HEM_SENSOR_W-1:0] dcu_round_sensor;
    reg signed  [     ENTRY_W-1:0] dcu_entry        [0:HEM_SENSORS*ENTRIES-1];
    reg signed  [     ENTRY_W-1:0] dcu_yaw_cos      [        0:HEM_SENSORS-1];
    reg signed  [     ENTRY_W-1:0] dcu_yaw_sin      [        0:HEM_SENSORS-1];

    wire        [ HEM_ANGLE_W-1:0] dcu_yaw;
    wire        [ HEM_ANGLE_W-1:0] dcu_pitch;
    wire        [ HEM_ANGLE_W-1:0] dcu_roll;
    wire        [ HEM_ANGLE_W-1:0] dcu_corr_yaw;
    wire        [ HEM_ANGLE_W-1:0] dcu_corr_pitch;
    wire        [ HEM_ANGLE_W-1:0] dcu_corr_roll;
    wire                           dcu_res_yaw;
    wire                           dcu_res_take;
    wire                           dcu_res_last;
    wire                           dcu_res_first;
    wire signed [      TRIG_W-1:0] dcu_res_cos;
    wire signed [      TRIG_W-1:0] dcu_res_sin;
    reg         [      TERM_W-1:0] dcu_code         [            0:ENTRIES-1];

    integer                        entry;
    integer                        sensor;


    // Pick one sensor's angle
    function automatic [HEM_ANGLE_W-1:0] sensor_angle;
        input [ANGLES_W-1:0] angles;
        input [HEM_SENSOR_W-1:0] index;
        begin
            case (index)
                3'd0:    sensor_angle = angles[0*HEM_ANGLE_W+:HEM_ANGLE_W];
                3'd1:    sensor_angle = angles[1*HEM_ANGLE_W+:HEM_ANGLE_W];
                3'd2:    sensor_angle = angles[2*HEM_ANGLE_W+:HEM_ANGLE_W];
                3'd3:    sensor_angle = angles[3*HEM_ANGLE_W+:HEM_ANGLE_W];
                3'd4:    sensor_angle = angles[4*HEM_ANGLE_W+:HEM_ANGLE_W];
                default: sensor_angle = angles[5*HEM_ANGLE_W+:HEM_ANGLE_W];
            endcase
        end
    endfunction

    // Pick one axis of one sensor's correction
    function automatic [HEM_ANGLE_W-1:0] sensor_corr;
        input [HEM_SENSORS*CORR_W-1:0] corr;
        input [HEM_SENSOR_W-1:0] index;
        input integer axis;
        begin
            case (index)
                3'd0:    sensor_corr = corr[0*CORR_W+axis*HEM_ANGLE_W+:HEM_ANGLE_W];
                3'd1:    sensor_corr = corr[1*CORR_W+axis*HEM_ANGLE_W+:HEM_ANGLE_W];
                3'd2:    sensor_corr = corr[2*CORR_W+axis*HEM_ANGLE_W+:HEM_ANGLE_W];
                3'd3:    sensor_corr = corr[3*CORR_W+axis*HEM_ANGLE_W+:HEM_ANGLE_W];
                3'd4:    sensor_corr = corr[4*CORR_W+axis*HEM_ANGLE_W+:HEM_ANGLE_W];
                default: sensor_corr = corr[5*CORR_W+axis*HEM_ANGLE_W+:HEM_ANGLE_W];
            endcase
        end
    endfunction

    // Yaw and pitch part of a combined angle
    function automatic [HEM_ANGLE_W-1:0] combo_part;
        input [3:0] combo;
        input [HEM_ANGLE_W-1:0] yaw;
        input [HEM_ANGLE_W-1:0] pitch;
        begin
            case (combo)
                4'd0, 4'd3: combo_part = pitch;
                4'd1, 4'd7, 4'd8: combo_part = yaw + pitch;
                4'd2, 4'd9, 4'd10: combo_part = yaw - pitch;
                4'd4: combo_part = -pitch;
                default: combo_part = yaw;
            endcase
        end
    endfunction

    // Add, subtract or skip the roll
    function automatic [HEM_ANGLE_W-1:0] combo_angle;
        input [3:0] combo;
        input [HEM_ANGLE_W-1:0] part;
        input [HEM_ANGLE_W-1:0] roll;
        begin
            case (combo)
                4'd3, 4'd4, 4'd5, 4'd7, 4'd9: combo_angle = part + roll;
                4'd6, 4'd8, 4'd10: combo_angle = part - roll;
                default: combo_angle = part;
            endcase
        end
    endfunction

    // Term that one combined angle adds to one entry, entries in row order
    function automatic [TERM_W-1:0] term_code;
        input [3:0] combo;
        input integer index;
        begin
            term_code = NONE;
            case (combo)
                4'd0: if (index == 6) term_code = SIN_SUB_4;
                4'd1, 4'd2: begin
                    if (index == 0) term_code = COS_ADD_2;
                    if (index == 3) term_code = SIN_ADD_2;
                end
                4'd3, 4'd4: begin
                    if (index == 7) term_code = SIN_ADD_2;
                    if (index == 8) term_code = COS_ADD_2;
                end
                4'd5: begin
                    if (index == 1) term_code = SIN_SUB_2;
                    if (index == 2) term_code = COS_SUB_2;
                    if (index == 4) term_code = COS_ADD_2;
                    if (index == 5) term_code = SIN_SUB_2;
                end
                4'd6: begin
                    if (index == 1) term_code = SIN_SUB_2;
                    if (index == 2) term_code = COS_ADD_2;
                    if (index == 4) term_code = COS_ADD_2;
                    if (index == 5) term_code = SIN_ADD_2;
                end
                4'd7: begin
                    if (index == 1) term_code = COS_SUB_1;
                    if (index == 2) term_code = SIN_ADD_1;
                    if (index == 4) term_code = SIN_SUB_1;
                    if (index == 5) term_code = COS_SUB_1;
                end
                4'd8: begin
                    if (index == 1) term_code = COS_ADD_1;
                    if (index == 2) term_code = SIN_ADD_1;
                    if (index == 4) term_code = SIN_ADD_1;
                    if (index == 5) term_code = COS_SUB_1;
                end
                4'd9: begin
                    if (index == 1) term_code = COS_ADD_1;
                    if (index == 2) term_code = SIN_SUB_1;
                    if (index == 4) term_code = SIN_ADD_1;
                    if (index == 5) term_code = COS_ADD_1;
                end
                4'd10: begin
                    if (index == 1) term_code = COS_SUB_1;
                    if (index == 2) term_code = SIN_SUB_1;
                    if (index == 4) term_code = SIN_SUB_1;
                    if (index == 5) term_code = COS_ADD_1;
                end
                default: term_code = NONE;
            endcase
        end
    endfunction

    // Accumulate one term, starting afresh on the first angle of a sensor
    function automatic signed [ACC_W-1:0] accumulate;
        input signed [ACC_W-1:0] acc;
        input first;
        input [TERM_W-1:0] code;
        input signed [TRIG_W-1:0] cos_value;
        input signed [TRIG_W-1:0] sin_value;
        reg signed [ACC_W-1:0] base;
        reg signed [ACC_W-1:0] term;
        begin
            base = first ? $signed({ACC_W{1'b0}}) : acc;
            if (code[TERM_SIN]) begin
                term = $signed({{(ACC_W - TRIG_W) {sin_value[TRIG_W-1]}}, sin_value});
            end else begin
                term = $signed({{(ACC_W - TRIG_W) {cos_value[TRIG_W-1]}}, cos_value});
            end
            term = term <<< code[1:0];
            if (!code[TERM_USE]) begin
                accumulate = base;
            end else if (code[TERM_SUB]) begin
                accumulate = base - term;
            end else begin
                accumulate = base + term;
            end
        end
    endfunction

    // Round an accumulated entry to Q2.18, given its bits from the half weight up
    function automatic signed [ENTRY_W-1:0] round_entry;
        input [ENTRY_W:0] value;
        begin
            round_entry = $signed(value[ENTRY_W:1] + {{(ENTRY_W - 1) {1'b0}}, value[0]});
        end
    endfunction

    assign dcu_yaw   = sensor_angle(reg_mount_yaw, dcu_req_sensor);
    assign dcu_pitch = sensor_angle(reg_mount_pitch, dcu_req_sensor);
    assign dcu_roll  = sensor_angle(reg_mount_roll, dcu_req_sensor);

    // Add the correction in use, which holds still through the setup
    assign dcu_corr_yaw   = cal_corr_apply ? sensor_corr(cal_corr, dcu_req_sensor, 0) : {HEM_ANGLE_W{1'b0}};
    assign dcu_corr_pitch = cal_corr_apply ? sensor_corr(cal_corr, dcu_req_sensor, 1) : {HEM_ANGLE_W{1'b0}};
    assign dcu_corr_roll  = cal_corr_apply ? sensor_corr(cal_corr, dcu_req_sensor, 2) : {HEM_ANGLE_W{1'b0}};

    // Run the eleven angles and the yaw of every sensor through the CORDIC
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dcu_running    <= 1'b0;
            dcu_requesting <= 1'b0;
            dcu_req_sensor <= {HEM_SENSOR_W{1'b0}};
            dcu_req_combo  <= 4'd0;
        end else if (!dcu_running) begin
            if (frm_setup_start) begin
                dcu_running    <= 1'b1;
                dcu_requesting <= 1'b1;
                dcu_req_sensor <= {HEM_SENSOR_W{1'b0}};
                dcu_req_combo  <= 4'd0;
            end
        end else begin
            if (dcu_requesting) begin
                if (dcu_req_combo == LAST_COMBO) begin
                    dcu_req_combo  <= 4'd0;
                    dcu_req_sensor <= dcu_req_sensor + 1'b1;
                    if (dcu_req_sensor == LAST_SENSOR) begin
                        dcu_requesting <= 1'b0;
                    end
                end else begin
                    dcu_req_combo <= dcu_req_combo + 4'd1;
                end
            end
            if (dcu_round_valid && dcu_round_sensor == LAST_SENSOR) begin
                dcu_running <= 1'b0;
            end
        end
    end

    // Form the angles in use, then the combined angle in two adds
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dcu_use_valid  <= 1'b0;
            dcu_part_valid <= 1'b0;
            cor_req_valid  <= 1'b0;
        end else begin
            dcu_use_valid  <= dcu_running && dcu_requesting;
            dcu_part_valid <= dcu_use_valid;
            cor_req_valid  <= dcu_part_valid;
        end
    end

    always @(posedge clk) begin
        dcu_use_combo  <= dcu_req_combo;
        dcu_use_yaw    <= dcu_yaw + dcu_corr_yaw;
        dcu_use_pitch  <= dcu_pitch + dcu_corr_pitch;
        dcu_use_roll   <= dcu_roll + dcu_corr_roll;
        dcu_part_combo <= dcu_use_combo;
        dcu_part_angle <= combo_part(dcu_use_combo, dcu_use_yaw, dcu_use_pitch);
        dcu_part_roll  <= dcu_use_roll;
        cor_req_angle  <= combo_angle(dcu_part_combo, dcu_part_angle, dcu_part_roll);
    end

    // Count the results, which return in request order
    assign dcu_res_take  = dcu_running && cor_res_valid;
    assign dcu_res_last  = dcu_res_take && (dcu_res_combo == LAST_COMBO);
    assign dcu_res_first = (dcu_res_combo == 4'd0);
    assign dcu_res_yaw   = dcu_res_take && (dcu_res_combo == YAW_COMBO);
    assign dcu_res_cos   = $signed(cor_res_cos);
    assign dcu_res_sin   = $signed(cor_res_sin);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dcu_res_sensor   <= {HEM_SENSOR_W{1'b0}};
            dcu_res_combo    <= 4'd0;
            dcu_round_valid  <= 1'b0;
            dcu_round_sensor <= {HEM_SENSOR_W{1'b0}};
            dcu_setup_done   <= 1'b0;
        end else begin
            dcu_round_valid <= dcu_res_last;
            dcu_setup_done  <= dcu_round_valid && (dcu_round_sensor == LAST_SENSOR);
            if (!dcu_running) begin
                dcu_res_sensor <= {HEM_SENSOR_W{1'b0}};
                dcu_res_combo  <= 4'd0;
            end else if (dcu_res_take) begin
                if (dcu_res_last) begin
                    dcu_res_combo    <= 4'd0;
                    dcu_res_sensor   <= dcu_res_sensor + 1'b1;
                    dcu_round_sensor <= dcu_res_sensor;
                end else begin
                    dcu_res_combo <= dcu_res_combo + 4'd1;
                end
            end
        end
    end

    // Accumulate every entry as its terms arrive
    always @(*) begin
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
            dcu_code[entry] = term_code(dcu_res_combo, entry);
        end
    end

    always @(posedge clk) begin
        if (dcu_res_take) begin
            for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
                dcu_acc[entry] <= accumulate(dcu_acc[entry], dcu_res_first, dcu_code[entry],
                                             dcu_res_cos, dcu_res_sin);
            end
        end
    end

    // Round the finished matrix into its sensor's slot
    always @(posedge clk) begin
        if (dcu_round_valid) begin
            for (sensor = 0; sensor < HEM_SENSORS; sensor = sensor + 1) begin
                for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
                    if (dcu_round_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                        dcu_entry[sensor*ENTRIES+entry] <=
                            round_entry(dcu_acc[entry][ROUND_SHIFT+ENTRY_W-1:ROUND_SHIFT-1]);
                    end
                end
            end
        end
    end

    // Keep trig of the yaw in use for the calibration step
    always @(posedge clk) begin
        if (dcu_res_yaw) begin
            for (sensor = 0; sensor < HEM_SENSORS; sensor = sensor + 1) begin
                if (dcu_res_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                    dcu_yaw_cos[sensor] <= round_entry(cor_res_cos[TRIG_W-1:TRIG_W-ENTRY_W-1]);
                    dcu_yaw_sin[sensor] <= round_entry(cor_res_sin[TRIG_W-1:TRIG_W-ENTRY_W-1]);
                end
            end
        end
    end

    // Flatten the matrices
    genvar flat;
    generate
        for (flat = 0; flat < HEM_SENSORS * ENTRIES; flat = flat + 1) begin : g_flat
            assign dcu_mount_mat[flat*ENTRY_W+:ENTRY_W] = $unsigned(dcu_entry[flat]);
        end

        // Geometry of each sensor for the calibration: sy, cy, r00, r10 and r20
        for (flat = 0; flat < HEM_SENSORS; flat = flat + 1) begin : g_geom
            assign dcu_cal_geom[flat*GEOM_W+:GEOM_W] = {
                $unsigned(dcu_entry[flat*ENTRIES+6]),
                $unsigned(dcu_entry[flat*ENTRIES+3]),
                $unsigned(dcu_entry[flat*ENTRIES+0]),
                $unsigned(dcu_yaw_cos[flat]),
                $unsigned(dcu_yaw_sin[flat])
            };
        end
    endgenerate

endmodule
