// Mount rotation matrices

module hem_mount (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         frm_setup_start,
    input  wire [ 95:0] reg_mount_yaw,
    input  wire [ 95:0] reg_mount_pitch,
    input  wire [ 95:0] reg_mount_roll,
    output reg          cor_req_valid,
    output reg  [ 15:0] cor_req_angle,
    input  wire         cor_res_valid,
    input  wire [ 17:0] cor_res_cos,
    input  wire [ 17:0] cor_res_sin,
    output wire [971:0] dcu_mount_mat,
    output reg          dcu_setup_done
);

    `include "hem_params.vh"
    `include "hem_fixed.vh"

    localparam integer ENTRIES = 9;
    localparam integer MAT_W = HEM_SENSORS * ENTRIES;
    localparam integer STEPS = 15;
    localparam integer PRODUCT_W = 2 * HEM_COS_W;
    localparam integer SUM_W = HEM_COS_W + 1;
    localparam [HEM_SENSOR_W-1:0] LAST_SENSOR = HEM_SENSORS[HEM_SENSOR_W-1:0] - 1'b1;
    localparam [1:0] DRAIN_LAST = 2'd3;

    // Sequencer states
    localparam [2:0] MNT_IDLE = 3'd0;
    localparam [2:0] MNT_REQUEST = 3'd1;
    localparam [2:0] MNT_WAIT = 3'd2;
    localparam [2:0] MNT_CALC = 3'd3;
    localparam [2:0] MNT_DRAIN = 3'd4;

    // Operand sources
    localparam [3:0] SRC_CY = 4'd0;
    localparam [3:0] SRC_SY = 4'd1;
    localparam [3:0] SRC_CP = 4'd2;
    localparam [3:0] SRC_SP = 4'd3;
    localparam [3:0] SRC_CR = 4'd4;
    localparam [3:0] SRC_SR = 4'd5;
    localparam [3:0] SRC_T1 = 4'd6;
    localparam [3:0] SRC_T2 = 4'd7;
    localparam [3:0] SRC_NEG = 4'd8;

    // Destinations: matrix entries 0 to 8 in row order, then t1 and t2
    localparam [3:0] DST_T1 = 4'd9;
    localparam [3:0] DST_T2 = 4'd10;

    // Accumulate operations
    localparam [1:0] OP_SET = 2'd0;
    localparam [1:0] OP_ADD = 2'd1;
    localparam [1:0] OP_SUB = 2'd2;

    localparam signed [HEM_COS_W-1:0] COS_MAX = 18'sh1FFFF;
    localparam signed [HEM_COS_W-1:0] COS_MIN = -18'sh20000;
    localparam signed [HEM_COS_W-1:0] MINUS_ONE = -18'sh20000;

    reg        [             2:0] dcu_state;
    reg        [HEM_SENSOR_W-1:0] dcu_sensor;
    reg        [             1:0] dcu_request_count;
    reg        [             1:0] dcu_result_count;
    reg        [             3:0] dcu_step;
    reg        [             1:0] dcu_drain_count;

    reg signed [   HEM_COS_W-1:0] dcu_trig          [        0:5];
    reg signed [   HEM_COS_W-1:0] dcu_t1;
    reg signed [   HEM_COS_W-1:0] dcu_t2;
    reg signed [   HEM_COS_W-1:0] dcu_entry         [  0:MAT_W-1];
    reg signed [   HEM_COS_W-1:0] dcu_work          [0:ENTRIES-1];

    reg        [             3:0] dcu_step_a;
    reg        [             3:0] dcu_step_b;
    reg        [             3:0] dcu_step_dest;
    reg        [             1:0] dcu_step_op;
    reg signed [   HEM_COS_W-1:0] dcu_operand_a;
    reg signed [   HEM_COS_W-1:0] dcu_operand_b;

    reg                           dcu_valid_s0;
    reg        [             3:0] dcu_dest_s0;
    reg        [             1:0] dcu_op_s0;
    reg signed [   HEM_COS_W-1:0] dcu_operand_a_s0;
    reg signed [   HEM_COS_W-1:0] dcu_operand_b_s0;
    reg                           dcu_valid_s1;
    reg        [             3:0] dcu_dest_s1;
    reg        [             1:0] dcu_op_s1;
    reg signed [   PRODUCT_W-1:0] dcu_product_s1;
    reg                           dcu_valid_s2;
    reg        [             3:0] dcu_dest_s2;
    reg        [             1:0] dcu_op_s2;
    reg signed [   HEM_COS_W-1:0] dcu_term_s2;

    integer                       entry;
    integer                       sensor;
    reg signed [   HEM_COS_W-1:0] dcu_old_value;
    reg signed [       SUM_W-1:0] dcu_sum;
    reg signed [   HEM_COS_W-1:0] dcu_new_value;


    // Pick one sensor's angle
    function automatic [HEM_ANGLE_W-1:0] sensor_angle;
        input [HEM_SENSORS*HEM_ANGLE_W-1:0] angles;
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

    // Pick one operand
    function automatic signed [HEM_COS_W-1:0] pick;
        input [3:0] source;
        input signed [HEM_COS_W-1:0] cy;
        input signed [HEM_COS_W-1:0] sy;
        input signed [HEM_COS_W-1:0] cp;
        input signed [HEM_COS_W-1:0] sp;
        input signed [HEM_COS_W-1:0] cr;
        input signed [HEM_COS_W-1:0] sr;
        input signed [HEM_COS_W-1:0] t1;
        input signed [HEM_COS_W-1:0] t2;
        begin
            case (source)
                SRC_CY:  pick = cy;
                SRC_SY:  pick = sy;
                SRC_CP:  pick = cp;
                SRC_SP:  pick = sp;
                SRC_CR:  pick = cr;
                SRC_SR:  pick = sr;
                SRC_T1:  pick = t1;
                SRC_T2:  pick = t2;
                default: pick = MINUS_ONE;
            endcase
        end
    endfunction

    // Step program, t1 and t2 first so they land before use
    always @(*) begin
        case (dcu_step)
            4'd0:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_SP, SRC_SR, DST_T1, OP_SET};
            4'd1:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_SP, SRC_CR, DST_T2, OP_SET};
            4'd2:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_CY, SRC_CP, 4'd0, OP_SET};
            4'd3:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_SY, SRC_CP, 4'd3, OP_SET};
            4'd4:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_SP, SRC_NEG, 4'd6, OP_SET};
            4'd5:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_CP, SRC_SR, 4'd7, OP_SET};
            4'd6:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_CP, SRC_CR, 4'd8, OP_SET};
            4'd7:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_CY, SRC_T1, 4'd1, OP_SET};
            4'd8:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_SY, SRC_CR, 4'd1, OP_SUB};
            4'd9:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_CY, SRC_T2, 4'd2, OP_SET};
            4'd10:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_SY, SRC_SR, 4'd2, OP_ADD};
            4'd11:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_SY, SRC_T1, 4'd4, OP_SET};
            4'd12:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_CY, SRC_CR, 4'd4, OP_ADD};
            4'd13:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_SY, SRC_T2, 4'd5, OP_SET};
            default:
            {dcu_step_a, dcu_step_b, dcu_step_dest, dcu_step_op} = {SRC_CY, SRC_SR, 4'd5, OP_SUB};
        endcase
        dcu_operand_a = pick(
            dcu_step_a,
            dcu_trig[0],
            dcu_trig[1],
            dcu_trig[2],
            dcu_trig[3],
            dcu_trig[4],
            dcu_trig[5],
            dcu_t1,
            dcu_t2
        );
        dcu_operand_b = pick(
            dcu_step_b,
            dcu_trig[0],
            dcu_trig[1],
            dcu_trig[2],
            dcu_trig[3],
            dcu_trig[4],
            dcu_trig[5],
            dcu_t1,
            dcu_t2
        );
    end

    // Sequence the sensors
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dcu_state         <= MNT_IDLE;
            dcu_sensor        <= {HEM_SENSOR_W{1'b0}};
            dcu_request_count <= 2'd0;
            dcu_result_count  <= 2'd0;
            dcu_step          <= 4'd0;
            dcu_drain_count   <= 2'd0;
            dcu_setup_done    <= 1'b0;
        end else begin
            dcu_setup_done <= 1'b0;
            case (dcu_state)
                MNT_IDLE: begin
                    if (frm_setup_start) begin
                        dcu_state         <= MNT_REQUEST;
                        dcu_sensor        <= {HEM_SENSOR_W{1'b0}};
                        dcu_request_count <= 2'd0;
                    end
                end
                MNT_REQUEST: begin
                    dcu_request_count <= dcu_request_count + 2'd1;
                    if (dcu_request_count == 2'd2) begin
                        dcu_state        <= MNT_WAIT;
                        dcu_result_count <= 2'd0;
                    end
                end
                MNT_WAIT: begin
                    if (cor_res_valid) begin
                        dcu_result_count <= dcu_result_count + 2'd1;
                        if (dcu_result_count == 2'd2) begin
                            dcu_state <= MNT_CALC;
                            dcu_step  <= 4'd0;
                        end
                    end
                end
                MNT_CALC: begin
                    dcu_step <= dcu_step + 4'd1;
                    if (dcu_step == STEPS[3:0] - 4'd1) begin
                        dcu_state       <= MNT_DRAIN;
                        dcu_drain_count <= 2'd0;
                    end
                end
                default: begin
                    dcu_drain_count <= dcu_drain_count + 2'd1;
                    if (dcu_drain_count == DRAIN_LAST) begin
                        if (dcu_sensor == LAST_SENSOR) begin
                            dcu_state      <= MNT_IDLE;
                            dcu_setup_done <= 1'b1;
                        end else begin
                            dcu_state         <= MNT_REQUEST;
                            dcu_sensor        <= dcu_sensor + 1'b1;
                            dcu_request_count <= 2'd0;
                        end
                    end
                end
            endcase
        end
    end

    // Request yaw, pitch and roll
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cor_req_valid <= 1'b0;
        end else begin
            cor_req_valid <= (dcu_state == MNT_REQUEST);
        end
    end

    always @(posedge clk) begin
        case (dcu_request_count)
            2'd0:    cor_req_angle <= sensor_angle(reg_mount_yaw, dcu_sensor);
            2'd1:    cor_req_angle <= sensor_angle(reg_mount_pitch, dcu_sensor);
            default: cor_req_angle <= sensor_angle(reg_mount_roll, dcu_sensor);
        endcase
    end

    // Collect cosine and sine pairs in request order
    always @(posedge clk) begin
        if (dcu_state == MNT_WAIT && cor_res_valid) begin
            dcu_trig[{dcu_result_count, 1'b0}] <= $signed(cor_res_cos);
            dcu_trig[{dcu_result_count, 1'b1}] <= $signed(cor_res_sin);
        end
    end

    // Register the picked operands, then multiply
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dcu_valid_s0 <= 1'b0;
            dcu_valid_s1 <= 1'b0;
            dcu_valid_s2 <= 1'b0;
        end else begin
            dcu_valid_s0 <= (dcu_state == MNT_CALC);
            dcu_valid_s1 <= dcu_valid_s0;
            dcu_valid_s2 <= dcu_valid_s1;
        end
    end

    always @(posedge clk) begin
        dcu_dest_s0      <= dcu_step_dest;
        dcu_op_s0        <= dcu_step_op;
        dcu_operand_a_s0 <= dcu_operand_a;
        dcu_operand_b_s0 <= dcu_operand_b;
    end

    always @(posedge clk) begin
        dcu_dest_s1    <= dcu_dest_s0;
        dcu_op_s1      <= dcu_op_s0;
        dcu_product_s1 <= dcu_operand_a_s0 * dcu_operand_b_s0;
    end

    // Round the product
    always @(posedge clk) begin
        dcu_dest_s2 <= dcu_dest_s1;
        dcu_op_s2   <= dcu_op_s1;
        dcu_term_s2 <= hem_mul17_round(dcu_product_s1);
    end

    // Accumulate into the working matrix
    always @(*) begin
        dcu_old_value = {HEM_COS_W{1'b0}};
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
            if (dcu_dest_s2 == entry[3:0]) begin
                dcu_old_value = dcu_work[entry];
            end
        end
        case (dcu_op_s2)
            OP_ADD:  dcu_sum = dcu_old_value + dcu_term_s2;
            OP_SUB:  dcu_sum = dcu_old_value - dcu_term_s2;
            default: dcu_sum = $signed({dcu_term_s2[HEM_COS_W-1], dcu_term_s2});
        endcase
        if (dcu_sum > 19'sd131071) begin
            dcu_new_value = COS_MAX;
        end else if (dcu_sum < -19'sd131072) begin
            dcu_new_value = COS_MIN;
        end else begin
            dcu_new_value = $signed(dcu_sum[HEM_COS_W-1:0]);
        end
    end

    always @(posedge clk) begin
        if (dcu_valid_s2) begin
            if (dcu_dest_s2 == DST_T1) begin
                dcu_t1 <= dcu_new_value;
            end else if (dcu_dest_s2 == DST_T2) begin
                dcu_t2 <= dcu_new_value;
            end
            for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
                if (dcu_dest_s2 == entry[3:0]) begin
                    dcu_work[entry] <= dcu_new_value;
                end
            end
        end
    end

    // Store the finished matrix under its sensor
    always @(posedge clk) begin
        if (dcu_state == MNT_DRAIN && dcu_drain_count == DRAIN_LAST) begin
            for (sensor = 0; sensor < HEM_SENSORS; sensor = sensor + 1) begin
                for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
                    if (dcu_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                        dcu_entry[sensor*ENTRIES+entry] <= dcu_work[entry];
                    end
                end
            end
        end
    end

    // Flatten the matrices
    genvar flat;
    generate
        for (flat = 0; flat < MAT_W; flat = flat + 1) begin : g_flat
            assign dcu_mount_mat[flat*HEM_COS_W+:HEM_COS_W] = $unsigned(dcu_entry[flat]);
        end
    endgenerate

endmodule
