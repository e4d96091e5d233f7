// Direction-cosine unit

module hem_dcu (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        frm_setup_start,
    input  wire [95:0] reg_mount_yaw,
    input  wire [95:0] reg_mount_pitch,
    input  wire [95:0] reg_mount_roll,
    input  wire        ing_det_valid,
    input  wire        ing_det_end,
    input  wire [ 2:0] ing_det_sensor,
    input  wire [11:0] ing_det_index,
    input  wire [15:0] ing_det_az,
    input  wire [15:0] ing_det_el,
    input  wire [15:0] ing_det_doppler,
    input  wire [ 7:0] ing_det_weight,
    input  wire        ing_det_accepted,
    output wire        dcu_setup_done,
    output wire        dcu_ent_valid,
    output wire        dcu_ent_end,
    output wire [11:0] dcu_ent_index,
    output wire [78:0] dcu_ent_data
);

    `include "hem_params.vh"
    `include "hem_fixed.vh"
    `include "hem_formats.vh"

    localparam integer ROWS = 3;
    localparam integer ENTRIES = 9;
    localparam integer MATRIX_W = ENTRIES * HEM_COS_W;
    localparam integer PRODUCT_W = 2 * HEM_COS_W;
    localparam integer SUM_W = PRODUCT_W + 2;
    localparam integer TAG_W = HEM_INDEX_W + HEM_DOPPLER_W + HEM_WEIGHT_W + 1;

    // Stage numbers, counted from the input cycle
    localparam integer CORDIC_LAT = 20;
    localparam integer ST_SENSOR = CORDIC_LAT + 1;
    localparam integer LATENCY = CORDIC_LAT + 6;

    localparam signed [HEM_COS_W-1:0] COS_MAX = 18'sh1FFFF;
    localparam signed [HEM_COS_W-1:0] COS_MIN = -18'sh20000;

    wire                          dcu_mount_req_valid;
    wire       [ HEM_ANGLE_W-1:0] dcu_mount_req_angle;
    wire       [           971:0] dcu_mount_mat;
    wire                          dcu_az_in_valid;
    wire       [ HEM_ANGLE_W-1:0] dcu_az_in_angle;
    wire                          dcu_az_valid;
    wire       [   HEM_COS_W-1:0] dcu_ca;
    wire       [   HEM_COS_W-1:0] dcu_sa;
    wire                          dcu_el_valid;
    wire       [   HEM_COS_W-1:0] dcu_ce;
    wire       [   HEM_COS_W-1:0] dcu_se;

    reg                           dcu_valid_d         [CORDIC_LAT+1:LATENCY];
    reg                           dcu_end_d           [           1:LATENCY];
    reg        [       TAG_W-1:0] dcu_tag_d           [           1:LATENCY];
    reg        [HEM_SENSOR_W-1:0] dcu_sensor_d        [         1:ST_SENSOR];

    reg signed [   PRODUCT_W-1:0] dcu_cc_s21;
    reg signed [   PRODUCT_W-1:0] dcu_cs_s21;
    reg signed [   HEM_COS_W-1:0] dcu_se_s21;
    reg signed [   HEM_COS_W-1:0] dcu_us_s22          [            0:ROWS-1];
    reg        [    MATRIX_W-1:0] dcu_matrix_s22;
    reg signed [   PRODUCT_W-1:0] dcu_prod_s23        [         0:ENTRIES-1];
    reg signed [       SUM_W-1:0] dcu_pair_s24        [            0:ROWS-1];
    reg signed [       SUM_W-1:0] dcu_last_s24        [            0:ROWS-1];
    reg signed [       SUM_W-1:0] dcu_sum_s25         [            0:ROWS-1];
    reg signed [   HEM_COS_W-1:0] dcu_u_s26           [            0:ROWS-1];

    integer                       row;
    integer                       col;


    // Clamp a rounded row sum, the rounding constant already added
    function automatic signed [HEM_COS_W-1:0] clamp_sum;
        input signed [SUM_W-1:0] value;
        reg signed [SUM_W-1:0] shifted;
        begin
            shifted = value >>> 17;
            if (shifted > 38'sd131071) begin
                clamp_sum = COS_MAX;
            end else if (shifted < -38'sd131072) begin
                clamp_sum = COS_MIN;
            end else begin
                clamp_sum = $signed(shifted[HEM_COS_W-1:0]);
            end
        end
    endfunction

    // Sign-extend a product to the row sum width
    function automatic signed [SUM_W-1:0] widen;
        input signed [PRODUCT_W-1:0] value;
        begin
            widen = $signed({{(SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value});
        end
    endfunction

    // Mount matrices at setup
    hem_mount u_mount (
        .clk            (clk),
        .rst_n          (rst_n),
        .frm_setup_start(frm_setup_start),
        .reg_mount_yaw  (reg_mount_yaw),
        .reg_mount_pitch(reg_mount_pitch),
        .reg_mount_roll (reg_mount_roll),
        .cor_req_valid  (dcu_mount_req_valid),
        .cor_req_angle  (dcu_mount_req_angle),
        .cor_res_valid  (dcu_az_valid),
        .cor_res_cos    (dcu_ca),
        .cor_res_sin    (dcu_sa),
        .dcu_mount_mat  (dcu_mount_mat),
        .dcu_setup_done (dcu_setup_done)
    );

    // Share the azimuth CORDIC with the setup, which runs before any detection
    assign dcu_az_in_valid = ing_det_valid | dcu_mount_req_valid;
    assign dcu_az_in_angle = dcu_mount_req_valid ? dcu_mount_req_angle : ing_det_az;

    hem_cordic u_cordic_az (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (dcu_az_in_valid),
        .in_angle (dcu_az_in_angle),
        .out_valid(dcu_az_valid),
        .out_cos  (dcu_ca),
        .out_sin  (dcu_sa)
    );

    hem_cordic u_cordic_el (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ing_det_valid),
        .in_angle (ing_det_el),
        .out_valid(dcu_el_valid),
        .out_cos  (dcu_ce),
        .out_sin  (dcu_se)
    );

    // Delay the record fields to the output, the valid bit riding in the elevation CORDIC
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (row = 1; row <= LATENCY; row = row + 1) begin
                dcu_end_d[row] <= 1'b0;
            end
            for (row = CORDIC_LAT + 1; row <= LATENCY; row = row + 1) begin
                dcu_valid_d[row] <= 1'b0;
            end
        end else begin
            dcu_end_d[1] <= ing_det_end;
            for (row = 2; row <= LATENCY; row = row + 1) begin
                dcu_end_d[row] <= dcu_end_d[row-1];
            end
            dcu_valid_d[CORDIC_LAT+1] <= dcu_el_valid;
            for (row = CORDIC_LAT + 2; row <= LATENCY; row = row + 1) begin
                dcu_valid_d[row] <= dcu_valid_d[row-1];
            end
        end
    end

    always @(posedge clk) begin
        dcu_tag_d[1]    <= {ing_det_accepted, ing_det_weight, ing_det_doppler, ing_det_index};
        dcu_sensor_d[1] <= ing_det_sensor;
        for (row = 2; row <= LATENCY; row = row + 1) begin
            dcu_tag_d[row] <= dcu_tag_d[row-1];
        end
        for (row = 2; row <= ST_SENSOR; row = row + 1) begin
            dcu_sensor_d[row] <= dcu_sensor_d[row-1];
        end
    end

    // Multiply the elevation cosine in
    always @(posedge clk) begin
        dcu_cc_s21 <= $signed(dcu_ce) * $signed(dcu_ca);
        dcu_cs_s21 <= $signed(dcu_ce) * $signed(dcu_sa);
        dcu_se_s21 <= $signed(dcu_se);
    end

    // Round the sensor-frame direction and pick the mount matrix
    always @(posedge clk) begin
        dcu_us_s22[0] <= hem_mul17_round(dcu_cc_s21);
        dcu_us_s22[1] <= hem_mul17_round(dcu_cs_s21);
        dcu_us_s22[2] <= dcu_se_s21;
        case (dcu_sensor_d[ST_SENSOR])
            3'd0:    dcu_matrix_s22 <= dcu_mount_mat[0*MATRIX_W+:MATRIX_W];
            3'd1:    dcu_matrix_s22 <= dcu_mount_mat[1*MATRIX_W+:MATRIX_W];
            3'd2:    dcu_matrix_s22 <= dcu_mount_mat[2*MATRIX_W+:MATRIX_W];
            3'd3:    dcu_matrix_s22 <= dcu_mount_mat[3*MATRIX_W+:MATRIX_W];
            3'd4:    dcu_matrix_s22 <= dcu_mount_mat[4*MATRIX_W+:MATRIX_W];
            default: dcu_matrix_s22 <= dcu_mount_mat[5*MATRIX_W+:MATRIX_W];
        endcase
    end

    // Rotate: nine products
    always @(posedge clk) begin
        for (row = 0; row < ROWS; row = row + 1) begin
            for (col = 0; col < ROWS; col = col + 1) begin
                dcu_prod_s23[row*ROWS+col] <=
                    $signed(dcu_matrix_s22[(row*ROWS+col)*HEM_COS_W+:HEM_COS_W]) * dcu_us_s22[col];
            end
        end
    end

    // Sum each row exactly, then round once
    always @(posedge clk) begin
        for (row = 0; row < ROWS; row = row + 1) begin
            dcu_pair_s24[row] <= widen(dcu_prod_s23[row*ROWS]) + widen(dcu_prod_s23[row*ROWS+1]);
            dcu_last_s24[row] <= widen(dcu_prod_s23[row*ROWS+2]) + 38'sd65536;
            dcu_sum_s25[row]  <= dcu_pair_s24[row] + dcu_last_s24[row];
            dcu_u_s26[row]    <= clamp_sum(dcu_sum_s25[row]);
        end
    end

    // Pack the entry
    assign dcu_ent_valid = dcu_valid_d[LATENCY];
    assign dcu_ent_end = dcu_end_d[LATENCY];
    assign dcu_ent_index = dcu_tag_d[LATENCY][HEM_INDEX_W-1:0];
    assign dcu_ent_data = {
        dcu_tag_d[LATENCY][TAG_W-1:HEM_INDEX_W], dcu_u_s26[2], dcu_u_s26[1], dcu_u_s26[0]
    };

endmodule
