// Direction-cosine unit

module hem_dcu (
    clk,
    rst_n,
    frm_setup_start,
    reg_mount_yaw,
    reg_mount_pitch,
    reg_mount_roll,
    cal_corr,
    cal_corr_apply,
    ing_det_valid,
    ing_det_end,
    ing_det_sensor,
    ing_det_index,
    ing_det_az,
    ing_det_el,
    ing_det_doppler,
    ing_det_weight,
    ing_det_accepted,
    ing_det_range,
    dcu_setup_done,
    dcu_cal_geom,
    dcu_ent_valid,
    dcu_ent_end,
    dcu_ent_index,
    dcu_ent_data
);

    `include "hem_params.vh"

    localparam integer ANGLES_W = HEM_SENSORS * HEM_ANGLE_W;
    localparam integer CORR_W = HEM_SENSORS * 3 * HEM_ANGLE_W;
    localparam integer ROWS = 3;
    localparam integer ENTRIES = ROWS * ROWS;

    // CORDIC results carry 26 fraction bits, directions and rotations 18 (Q2.18)
    localparam integer CORDIC_W = 28;
    localparam integer DIR_W = 20;
    localparam integer DIR_FRAC = DIR_W - 2;
    localparam integer CORDIC_SHIFT = CORDIC_W - DIR_W;
    localparam integer MATRIX_W = ENTRIES * DIR_W;
    localparam integer MAT_BUS_W = HEM_SENSORS * MATRIX_W;
    localparam integer GEOM_W = HEM_SENSORS * 5 * DIR_W;

    // A Q2.18 operand is split into an 18-bit signed high part and two low bits
    localparam integer HIGH_W = HEM_COS_W;
    localparam integer LOW_W = DIR_W - HIGH_W;
    localparam integer FULL_W = 2 * HIGH_W;
    localparam integer CROSS_PART_W = HIGH_W + LOW_W + 1;
    localparam integer CROSS_W = CROSS_PART_W + 1;
    localparam integer PRODUCT_W = 2 * DIR_W;
    localparam integer SUM_W = PRODUCT_W + 2;
    localparam integer DIR_SHIFT = 2 * DIR_FRAC - DIR_FRAC;
    localparam integer OUT_SHIFT = 2 * DIR_FRAC - HEM_COS_FRAC;
    localparam signed [FULL_W-1:0] DIR_HALF = 1 <<< (DIR_SHIFT - 1 - 2 * LOW_W);
    localparam signed [FULL_W-1:0] OUT_HALF = 1 <<< (OUT_SHIFT - 1 - 2 * LOW_W);
    localparam signed [SUM_W-1:0] COS_TOP = (1 <<< HEM_COS_FRAC) - 1;
    localparam signed [SUM_W-1:0] COS_BOTTOM = -(1 <<< HEM_COS_FRAC);

    localparam integer RANGE_W = HEM_ENTRY_GND_W - HEM_ENTRY_W;
    localparam integer TAG_W = HEM_INDEX_W + HEM_DOPPLER_W + HEM_WEIGHT_W + 1 + RANGE_W;

    // Stage numbers, counted from the input cycle
    localparam integer CORDIC_LAT = 23;
    localparam integer ST_DIR = CORDIC_LAT + 4;
    localparam integer LATENCY = CORDIC_LAT + 10;

    localparam signed [HEM_COS_W-1:0] COS_MAX = 18'sh1FFFF;
    localparam signed [HEM_COS_W-1:0] COS_MIN = -18'sh20000;

    input wire clk;
    input wire rst_n;
    input wire frm_setup_start;
    input wire [ANGLES_W-1:0] reg_mount_yaw;
    input wire [ANGLES_W-1:0] reg_mount_pitch;
    input wire [ANGLES_W-1:0] reg_mount_roll;
    input wire [CORR_W-1:0] cal_corr;
    input wire cal_corr_apply;
    input wire ing_det_valid;
    input wire ing_det_end;
    input wire [HEM_SENSOR_W-1:0] ing_det_sensor;
    input wire [HEM_INDEX_W-1:0] ing_det_index;
    input wire [HEM_ANGLE_W-1:0] ing_det_az;
    input wire [HEM_ANGLE_W-1:0] ing_det_el;
    input wire [HEM_DOPPLER_W-1:0] ing_det_doppler;
    input wire [HEM_WEIGHT_W-1:0] ing_det_weight;
    input wire ing_det_accepted;
    input wire [RANGE_W-1:0] ing_det_range;
    output wire dcu_setup_done;
    output wire [GEOM_W-1:0] dcu_cal_geom;
    output wire dcu_ent_valid;
    output wire dcu_ent_end;
    output wire [HEM_INDEX_W-1:0] dcu_ent_index;
    output wire [HEM_ENTRY_GND_W-1:0] dcu_ent_data;

    wire                          dcu_mount_req_valid;
    wire       [ HEM_ANGLE_W-1:0] dcu_mount_req_angle;
    wire       [   MAT_BUS_W-1:0] dcu_mount_mat;
    wire                          dcu_az_in_valid;
    wire       [ HEM_ANGLE_W-1:0] dcu_az_in_angle;
    wire                          dcu_az_valid;
    wire       [    CORDIC_W-1:0] dcu_ca;
    wire       [    CORDIC_W-1:0] dcu_sa;
    wire                          dcu_el_valid;
    // The elevation results are only read rounded to Q2.18, so their lowest bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [    CORDIC_W-1:0] dcu_ce;
    wire       [    CORDIC_W-1:0] dcu_se;
    /* verilator lint_on UNUSEDSIGNAL */

    reg                           dcu_valid_d         [CORDIC_LAT+1:LATENCY];
    reg                           dcu_end_d           [           1:LATENCY];
    reg        [       TAG_W-1:0] dcu_tag_d           [           1:LATENCY];
    reg        [HEM_SENSOR_W-1:0] dcu_sensor_d        [          1:ST_DIR-1];

    // Sensor-frame products, index 0 for ce ca and 1 for ce sa
    // Each column reads its own copy of the elevation cosine, kept apart in synthesis
    (* keep *)
    reg signed [       DIR_W-1:0] dcu_ce_s24          [                 0:1];
    reg signed [       DIR_W-1:0] dcu_azi_s24         [                 0:1];
    reg signed [       DIR_W-1:0] dcu_se_s24;
    reg signed [      FULL_W-1:0] dcu_dir_hh_s25      [                 0:1];
    reg signed [CROSS_PART_W-1:0] dcu_dir_hl_s25      [                 0:1];
    reg signed [CROSS_PART_W-1:0] dcu_dir_lh_s25      [                 0:1];
    reg        [     2*LOW_W-1:0] dcu_dir_ll_s25      [                 0:1];
    reg signed [       DIR_W-1:0] dcu_se_s25;
    reg signed [   PRODUCT_W-1:0] dcu_dir_base_s26    [                 0:1];
    reg signed [     CROSS_W-1:0] dcu_dir_cross_s26   [                 0:1];
    reg signed [       DIR_W-1:0] dcu_se_s26;
    // Each product reads its own copy of the direction, kept apart in synthesis.
    // One register for each column fed six multipliers and set a late path.
    (* keep *)
    reg signed [       DIR_W-1:0] dcu_us_s27          [         0:ENTRIES-1];
    reg        [       DIR_W-1:0] dcu_matrix_s27      [         0:ENTRIES-1];

    // Rotation, products in row order
    reg signed [      FULL_W-1:0] dcu_rot_hh_s28      [         0:ENTRIES-1];
    reg signed [CROSS_PART_W-1:0] dcu_rot_hl_s28      [         0:ENTRIES-1];
    reg signed [CROSS_PART_W-1:0] dcu_rot_lh_s28      [         0:ENTRIES-1];
    reg        [     2*LOW_W-1:0] dcu_rot_ll_s28      [         0:ENTRIES-1];
    reg signed [   PRODUCT_W-1:0] dcu_rot_base_s29    [         0:ENTRIES-1];
    reg signed [     CROSS_W-1:0] dcu_rot_cross_s29   [         0:ENTRIES-1];
    reg signed [   PRODUCT_W-1:0] dcu_prod_s30        [         0:ENTRIES-1];
    reg signed [       SUM_W-1:0] dcu_pair_s31        [            0:ROWS-1];
    reg signed [       SUM_W-1:0] dcu_last_s31        [            0:ROWS-1];
    reg signed [       SUM_W-1:0] dcu_sum_s32         [            0:ROWS-1];
    reg signed [   HEM_COS_W-1:0] dcu_u_s33           [            0:ROWS-1];

    reg        [    MATRIX_W-1:0] dcu_matrix_pick;
    wire       [      FULL_W-1:0] dcu_dir_high        [                 0:1];
    // A rounded sensor-frame component lies within 2^18 + 2 of zero, so it is read
    // from DIR_W bits above the rounding point
    /* verilator lint_off UNUSEDSIGNAL */
    wire       [   PRODUCT_W-1:0] dcu_dir_total       [                 0:1];
    /* verilator lint_on UNUSEDSIGNAL */
    wire       [      FULL_W-1:0] dcu_rot_high        [         0:ENTRIES-1];
    wire       [   PRODUCT_W-1:0] dcu_rot_total       [         0:ENTRIES-1];
    wire       [       SUM_W-1:0] dcu_pair            [            0:ROWS-1];
    wire       [       SUM_W-1:0] dcu_sum             [            0:ROWS-1];

    integer                       row;
    integer                       col;
    integer                       entry;
    integer                       stage;


    // Round a CORDIC result to Q2.18, given its bits from the half weight up
    function automatic signed [DIR_W-1:0] round_trig;
        input [DIR_W:0] value;
        begin
            round_trig = $signed(value[DIR_W:1] + {{(DIR_W - 1) {1'b0}}, value[0]});
        end
    endfunction

    // Product of two high parts
    function automatic signed [FULL_W-1:0] times_high;
        input [HIGH_W-1:0] high_a;
        input [HIGH_W-1:0] high_b;
        begin
            times_high = $signed(high_a) * $signed(high_b);
        end
    endfunction

    // Product of a high part and the two low bits of another operand, two shifted adds
    function automatic signed [CROSS_PART_W-1:0] times_low;
        input [HIGH_W-1:0] high;
        input [LOW_W-1:0] low;
        reg signed [CROSS_PART_W-1:0] high_ext;
        reg signed [CROSS_PART_W-1:0] low_ext;
        begin
            high_ext  = $signed({{(CROSS_PART_W - HIGH_W) {high[HIGH_W-1]}}, high});
            low_ext   = $signed({{(CROSS_PART_W - LOW_W) {1'b0}}, low});
            times_low = high_ext * low_ext;
        end
    endfunction

    // Sum of the two cross parts
    function automatic signed [CROSS_W-1:0] cross_sum;
        input signed [CROSS_PART_W-1:0] high_low;
        input signed [CROSS_PART_W-1:0] low_high;
        begin
            cross_sum = $signed({high_low[CROSS_PART_W-1], high_low}) +
                $signed({low_high[CROSS_PART_W-1], low_high});
        end
    endfunction

    // Cross sum at its weight in a full product
    function automatic [PRODUCT_W-1:0] cross_term;
        input [CROSS_W-1:0] cross_value;
        begin
            cross_term = {
                {(PRODUCT_W - CROSS_W - LOW_W) {cross_value[CROSS_W-1]}}, cross_value, {LOW_W{1'b0}}
            };
        end
    endfunction

    // Sign-extend a product to the row sum width
    function automatic [SUM_W-1:0] widen;
        input signed [PRODUCT_W-1:0] value;
        begin
            widen = {{(SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
        end
    endfunction

    // Drop the fraction of a row sum, its rounding half already added, and clamp to Q1.17
    function automatic signed [HEM_COS_W-1:0] clamp_sum;
        input signed [SUM_W-1:0] value;
        reg signed [SUM_W-1:0] shifted;
        begin
            shifted = value >>> OUT_SHIFT;
            if (shifted > COS_TOP) begin
                clamp_sum = COS_MAX;
            end else if (shifted < COS_BOTTOM) begin
                clamp_sum = COS_MIN;
            end else begin
                clamp_sum = $signed(shifted[HEM_COS_W-1:0]);
            end
        end
    endfunction

    // Mount matrices at setup
    hem_mount #(
        .TRIG_W (CORDIC_W),
        .ENTRY_W(DIR_W)
    ) u_mount (
        .clk            (clk),
        .rst_n          (rst_n),
        .frm_setup_start(frm_setup_start),
        .reg_mount_yaw  (reg_mount_yaw),
        .reg_mount_pitch(reg_mount_pitch),
        .reg_mount_roll (reg_mount_roll),
        .cal_corr       (cal_corr),
        .cal_corr_apply (cal_corr_apply),
        .cor_req_valid  (dcu_mount_req_valid),
        .cor_req_angle  (dcu_mount_req_angle),
        .cor_res_valid  (dcu_az_valid),
        .cor_res_cos    (dcu_ca),
        .cor_res_sin    (dcu_sa),
        .dcu_mount_mat  (dcu_mount_mat),
        .dcu_cal_geom   (dcu_cal_geom),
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
            for (stage = 1; stage <= LATENCY; stage = stage + 1) begin
                dcu_end_d[stage] <= 1'b0;
            end
            for (stage = CORDIC_LAT + 1; stage <= LATENCY; stage = stage + 1) begin
                dcu_valid_d[stage] <= 1'b0;
            end
        end else begin
            dcu_end_d[1] <= ing_det_end;
            for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
                dcu_end_d[stage] <= dcu_end_d[stage-1];
            end
            dcu_valid_d[CORDIC_LAT+1] <= dcu_el_valid;
            for (stage = CORDIC_LAT + 2; stage <= LATENCY; stage = stage + 1) begin
                dcu_valid_d[stage] <= dcu_valid_d[stage-1];
            end
        end
    end

    always @(posedge clk) begin
        dcu_tag_d[1]    <= {ing_det_range, ing_det_accepted, ing_det_weight, ing_det_doppler, ing_det_index};
        dcu_sensor_d[1] <= ing_det_sensor;
        for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
            dcu_tag_d[stage] <= dcu_tag_d[stage-1];
        end
        for (stage = 2; stage < ST_DIR; stage = stage + 1) begin
            dcu_sensor_d[stage] <= dcu_sensor_d[stage-1];
        end
    end

    // Round the CORDIC results
    always @(posedge clk) begin
        dcu_ce_s24[0]  <= round_trig(dcu_ce[CORDIC_W-1:CORDIC_SHIFT-1]);
        dcu_ce_s24[1]  <= round_trig(dcu_ce[CORDIC_W-1:CORDIC_SHIFT-1]);
        dcu_se_s24     <= round_trig(dcu_se[CORDIC_W-1:CORDIC_SHIFT-1]);
        dcu_azi_s24[0] <= round_trig(dcu_ca[CORDIC_W-1:CORDIC_SHIFT-1]);
        dcu_azi_s24[1] <= round_trig(dcu_sa[CORDIC_W-1:CORDIC_SHIFT-1]);
    end

    // Multiply the elevation cosine in, in parts
    always @(posedge clk) begin
        for (col = 0; col < 2; col = col + 1) begin
            dcu_dir_hh_s25[col] <= times_high(
                dcu_ce_s24[col][DIR_W-1:LOW_W], dcu_azi_s24[col][DIR_W-1:LOW_W]
            );
            dcu_dir_hl_s25[col] <= times_low(
                dcu_ce_s24[col][DIR_W-1:LOW_W], dcu_azi_s24[col][LOW_W-1:0]
            );
            dcu_dir_lh_s25[col] <= times_low(
                dcu_azi_s24[col][DIR_W-1:LOW_W], dcu_ce_s24[col][LOW_W-1:0]
            );
            dcu_dir_ll_s25[col] <= dcu_ce_s24[col][LOW_W-1:0] * dcu_azi_s24[col][LOW_W-1:0];
        end
        dcu_se_s25 <= dcu_se_s24;
    end

    // Add the rounding half to the high part and sum the cross parts
    genvar part;
    generate
        for (part = 0; part < 2; part = part + 1) begin : g_dir
            hem_add_cs #(
                .WIDTH(FULL_W),
                .SPLIT(FULL_W / 2)
            ) u_add_half (
                .a  ($unsigned(dcu_dir_hh_s25[part])),
                .b  (DIR_HALF),
                .sum(dcu_dir_high[part])
            );

            hem_add_cs #(
                .WIDTH(PRODUCT_W),
                .SPLIT(PRODUCT_W / 2)
            ) u_add_cross (
                .a  ($unsigned(dcu_dir_base_s26[part])),
                .b  (cross_term($unsigned(dcu_dir_cross_s26[part]))),
                .sum(dcu_dir_total[part])
            );
        end
    endgenerate

    always @(posedge clk) begin
        for (col = 0; col < 2; col = col + 1) begin
            dcu_dir_base_s26[col]  <= $signed({dcu_dir_high[col], dcu_dir_ll_s25[col]});
            dcu_dir_cross_s26[col] <= cross_sum(dcu_dir_hl_s25[col], dcu_dir_lh_s25[col]);
        end
        dcu_se_s26 <= dcu_se_s25;
    end

    // Finish the sensor-frame direction and pick the mount matrix
    always @(*) begin
        case (dcu_sensor_d[ST_DIR-1])
            3'd0:    dcu_matrix_pick = dcu_mount_mat[0*MATRIX_W+:MATRIX_W];
            3'd1:    dcu_matrix_pick = dcu_mount_mat[1*MATRIX_W+:MATRIX_W];
            3'd2:    dcu_matrix_pick = dcu_mount_mat[2*MATRIX_W+:MATRIX_W];
            3'd3:    dcu_matrix_pick = dcu_mount_mat[3*MATRIX_W+:MATRIX_W];
            3'd4:    dcu_matrix_pick = dcu_mount_mat[4*MATRIX_W+:MATRIX_W];
            default: dcu_matrix_pick = dcu_mount_mat[5*MATRIX_W+:MATRIX_W];
        endcase
    end

    always @(posedge clk) begin
        for (row = 0; row < ROWS; row = row + 1) begin
            dcu_us_s27[row*ROWS+0] <= $signed(dcu_dir_total[0][DIR_SHIFT+:DIR_W]);
            dcu_us_s27[row*ROWS+1] <= $signed(dcu_dir_total[1][DIR_SHIFT+:DIR_W]);
            dcu_us_s27[row*ROWS+2] <= dcu_se_s26;
        end
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
            dcu_matrix_s27[entry] <= dcu_matrix_pick[entry*DIR_W+:DIR_W];
        end
    end

    // Rotate: nine products in parts
    always @(posedge clk) begin
        for (row = 0; row < ROWS; row = row + 1) begin
            for (col = 0; col < ROWS; col = col + 1) begin
                entry = row * ROWS + col;
                dcu_rot_hh_s28[entry] <= times_high(
                    dcu_matrix_s27[entry][DIR_W-1:LOW_W], dcu_us_s27[entry][DIR_W-1:LOW_W]
                );
                dcu_rot_hl_s28[entry] <= times_low(
                    dcu_matrix_s27[entry][DIR_W-1:LOW_W], dcu_us_s27[entry][LOW_W-1:0]
                );
                dcu_rot_lh_s28[entry] <= times_low(
                    dcu_us_s27[entry][DIR_W-1:LOW_W], dcu_matrix_s27[entry][LOW_W-1:0]
                );
                dcu_rot_ll_s28[entry] <=
                    dcu_matrix_s27[entry][LOW_W-1:0] * dcu_us_s27[entry][LOW_W-1:0];
            end
        end
    end

    // Join the parts of every product, the last column carrying the rounding half
    genvar product;
    generate
        for (product = 0; product < ENTRIES; product = product + 1) begin : g_rot
            if (product % ROWS == ROWS - 1) begin : g_half
                hem_add_cs #(
                    .WIDTH(FULL_W),
                    .SPLIT(FULL_W / 2)
                ) u_add_half (
                    .a  ($unsigned(dcu_rot_hh_s28[product])),
                    .b  (OUT_HALF),
                    .sum(dcu_rot_high[product])
                );
            end else begin : g_plain
                assign dcu_rot_high[product] = $unsigned(dcu_rot_hh_s28[product]);
            end

            hem_add_cs #(
                .WIDTH(PRODUCT_W),
                .SPLIT(PRODUCT_W / 2)
            ) u_add_cross (
                .a  ($unsigned(dcu_rot_base_s29[product])),
                .b  (cross_term($unsigned(dcu_rot_cross_s29[product]))),
                .sum(dcu_rot_total[product])
            );
        end
    endgenerate

    always @(posedge clk) begin
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
            dcu_rot_base_s29[entry]  <= $signed({dcu_rot_high[entry], dcu_rot_ll_s28[entry]});
            dcu_rot_cross_s29[entry] <= cross_sum(dcu_rot_hl_s28[entry], dcu_rot_lh_s28[entry]);
            dcu_prod_s30[entry]      <= $signed(dcu_rot_total[entry]);
        end
    end

    // Sum each row exactly, then round once
    generate
        for (product = 0; product < ROWS; product = product + 1) begin : g_row
            hem_add_cs #(
                .WIDTH(SUM_W),
                .SPLIT(SUM_W / 2)
            ) u_add_pair (
                .a  (widen(dcu_prod_s30[product*ROWS])),
                .b  (widen(dcu_prod_s30[product*ROWS+1])),
                .sum(dcu_pair[product])
            );

            hem_add_cs #(
                .WIDTH(SUM_W),
                .SPLIT(SUM_W / 2)
            ) u_add_row (
                .a  ($unsigned(dcu_pair_s31[product])),
                .b  ($unsigned(dcu_last_s31[product])),
                .sum(dcu_sum[product])
            );
        end
    endgenerate

    always @(posedge clk) begin
        for (row = 0; row < ROWS; row = row + 1) begin
            dcu_pair_s31[row] <= $signed(dcu_pair[row]);
            dcu_last_s31[row] <= $signed(widen(dcu_prod_s30[row*ROWS+2]));
            dcu_sum_s32[row]  <= $signed(dcu_sum[row]);
            dcu_u_s33[row]    <= clamp_sum(dcu_sum_s32[row]);
        end
    end

    // Pack the entry
    assign dcu_ent_valid = dcu_valid_d[LATENCY];
    assign dcu_ent_end = dcu_end_d[LATENCY];
    assign dcu_ent_index = dcu_tag_d[LATENCY][HEM_INDEX_W-1:0];
    assign dcu_ent_data = {
        dcu_tag_d[LATENCY][TAG_W-1:HEM_INDEX_W], dcu_u_s33[2], dcu_u_s33[1], dcu_u_s33[0]
    };

endmodule
