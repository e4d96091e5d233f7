// Fusion operand store

module hem_fusion_store (
    clk,
    rst_n,
    fus_capture,
    fus_capture_sensor,
    fus_capture_info,
    fus_capture_infovec,
    fus_clear,
    fus_clear_reject,
    fus_wb_valid,
    fus_wb_tag,
    fus_wb_value,
    fus_read_valid,
    fus_read_a,
    fus_read_b,
    fus_read_sensor,
    fus_read_bank,
    ldl_x,
    ldl_inverse,
    fus_operand_a,
    fus_operand_b,
    fus_bank0,
    fus_bank1,
    fus_bank_reject,
    fus_fb_speed,
    fus_fb_yaw
);

    `include "hem_params.vh"
    `include "hem_fusion_program.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer BANKS = 2;
    localparam integer FW = HEM_FLT_W;
    localparam integer ENTRIES = 20;
    localparam integer TAG_W = FUS_CODE_W + HEM_SENSOR_W + 1;
    localparam integer PORTS = 4;
    localparam integer BANK_W = ENTRIES * FW;

    // Constants and converted register values
    localparam [FUS_INDEX_W-1:0] M_DEG2RAD = 5'd0;
    localparam [FUS_INDEX_W-1:0] M_BAM = 5'd1;
    localparam [FUS_INDEX_W-1:0] M_MIN_SPEED = 5'd2;
    localparam [FUS_INDEX_W-1:0] M_FB_SPEED = 5'd3;
    localparam [FUS_INDEX_W-1:0] M_SHARE = 5'd5;
    localparam [FUS_INDEX_W-1:0] M_TURN = 5'd6;

    // 2^-4, the share of a rate's information that a dependent state may take
    localparam [FW-1:0] FLT_SHARE = {1'b0, 10'h3DF, 30'h2000_0000};

    // 2^-5, the squared sine of the largest turn of a sensor's view
    localparam [FW-1:0] FLT_TURN = {1'b0, 10'h3DE, 30'h2000_0000};

    input wire clk;
    input wire rst_n;

    // Refiner hand-over
    input wire fus_capture;
    input wire [HEM_SENSOR_W-1:0] fus_capture_sensor;
    input wire [HEM_REF_TRI*FW-1:0] fus_capture_info;
    input wire [HEM_REF_STATES*FW-1:0] fus_capture_infovec;

    // Bank clears, bit b clears bank b
    input wire [BANKS-1:0] fus_clear;
    input wire fus_clear_reject;

    // Result write-back, one port per arithmetic unit
    input wire [PORTS-1:0] fus_wb_valid;
    input wire [PORTS*TAG_W-1:0] fus_wb_tag;
    input wire [PORTS*FW-1:0] fus_wb_value;

    // Operand read
    input wire fus_read_valid;
    input wire [FUS_CODE_W-1:0] fus_read_a;
    input wire [FUS_CODE_W-1:0] fus_read_b;
    input wire [HEM_SENSOR_W-1:0] fus_read_sensor;
    input wire fus_read_bank;
    input wire [HEM_LDL_MAX_N*FW-1:0] ldl_x;
    input wire [HEM_LDL_TRI*FW-1:0] ldl_inverse;
    output reg [FW-1:0] fus_operand_a;
    output reg [FW-1:0] fus_operand_b;

    // Solve inputs
    output wire [BANK_W-1:0] fus_bank0;
    output wire [BANK_W-1:0] fus_bank1;
    output wire [BANK_W-1:0] fus_bank_reject;
    output reg [FW-1:0] fus_fb_speed;
    output reg [FW-1:0] fus_fb_yaw;

    reg [    S*BANK_W-1:0] fus_cs;
    reg [BANKS*BANK_W-1:0] fus_acc;
    reg [      BANK_W-1:0] fus_reject;
    reg [          FW-1:0] fus_min_speed;

    // Sensor contributions
    // Entries 0 to 14 hold the upper triangle of the information in twist states,
    // 15 to 19 the information vector. Data is written before it is read, so it has no reset.
    genvar entry;
    generate
        for (entry = 0; entry < S * ENTRIES; entry = entry + 1) begin : g_cs
            localparam integer SENSOR = entry / ENTRIES;
            localparam integer INDEX = entry % ENTRIES;
            localparam integer SLOT = (INDEX == 0) ? 0 : (INDEX == 1) ? 1 : (INDEX == 2) ? 2
                : (INDEX == 5) ? 3 : (INDEX == 6) ? 4 : (INDEX == 9) ? 5 : (INDEX == 15) ? 6
                : (INDEX == 16) ? 7 : (INDEX == 17) ? 8 : -1;
            localparam [HEM_SENSOR_W-1:0] SENSOR_CODE = SENSOR[HEM_SENSOR_W-1:0];
            localparam [FUS_CODE_W-1:0] CODE = {K_CS, INDEX[FUS_INDEX_W-1:0]};
            reg [PORTS-1:0] hit;
            integer port;

            always @(*) begin
                for (port = 0; port < PORTS; port = port + 1) begin
                    hit[port] = fus_wb_valid[port]
                        && fus_wb_tag[port*TAG_W+1+:FUS_CODE_W+HEM_SENSOR_W] == {CODE, SENSOR_CODE};
                end
            end

            wire capture;
            wire [FW-1:0] capture_value;

            // Take the refiner's information at its hand-over
            if (SLOT < 0) begin : g_computed
                assign capture = 1'b0;
                assign capture_value = {FW{1'b0}};
            end else if (SLOT < HEM_REF_TRI) begin : g_info
                assign capture = fus_capture && fus_capture_sensor == SENSOR_CODE;
                assign capture_value = fus_capture_info[SLOT*FW+:FW];
            end else begin : g_infovec
                assign capture = fus_capture && fus_capture_sensor == SENSOR_CODE;
                assign capture_value = fus_capture_infovec[(SLOT-HEM_REF_TRI)*FW+:FW];
            end

            always @(posedge clk) begin
                if (capture) begin
                    fus_cs[entry*FW+:FW] <= capture_value;
                end else begin
                    for (port = 0; port < PORTS; port = port + 1) begin
                        if (hit[port]) begin
                            fus_cs[entry*FW+:FW] <= fus_wb_value[port*FW+:FW];
                        end
                    end
                end
            end
        end

        // Accumulators and temporaries, two banks
        for (entry = 0; entry < BANKS * ENTRIES; entry = entry + 1) begin : g_acc
            localparam integer BANK = entry / ENTRIES;
            localparam integer INDEX = entry % ENTRIES;
            localparam [FUS_CODE_W-1:0] CODE = {K_ACC, INDEX[FUS_INDEX_W-1:0]};
            reg [PORTS-1:0] hit;
            integer port;

            always @(*) begin
                for (port = 0; port < PORTS; port = port + 1) begin
                    hit[port] = fus_wb_valid[port]
                        && fus_wb_tag[port*TAG_W+1+HEM_SENSOR_W+:FUS_CODE_W] == CODE
                        && fus_wb_tag[port*TAG_W] == BANK[0];
                end
            end

            always @(posedge clk) begin
                if (fus_clear[BANK]) begin
                    fus_acc[entry*FW+:FW] <= {FW{1'b0}};
                end else begin
                    for (port = 0; port < PORTS; port = port + 1) begin
                        if (hit[port]) begin
                            fus_acc[entry*FW+:FW] <= fus_wb_value[port*FW+:FW];
                        end
                    end
                end
            end
        end

        // Twist sums of the sensors that rejected the prior
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_reject
            localparam [FUS_CODE_W-1:0] CODE = {K_REJ, entry[FUS_INDEX_W-1:0]};
            reg [PORTS-1:0] hit;
            integer port;

            always @(*) begin
                for (port = 0; port < PORTS; port = port + 1) begin
                    hit[port] = fus_wb_valid[port]
                        && fus_wb_tag[port*TAG_W+1+HEM_SENSOR_W+:FUS_CODE_W] == CODE;
                end
            end

            always @(posedge clk) begin
                if (fus_clear_reject) begin
                    fus_reject[entry*FW+:FW] <= {FW{1'b0}};
                end else begin
                    for (port = 0; port < PORTS; port = port + 1) begin
                        if (hit[port]) begin
                            fus_reject[entry*FW+:FW] <= fus_wb_value[port*FW+:FW];
                        end
                    end
                end
            end
        end
    endgenerate

    // Converted register values
    always @(posedge clk or negedge rst_n) begin : misc_write
        integer port;
        if (!rst_n) begin
            fus_min_speed <= {FW{1'b0}};
            fus_fb_speed  <= {FW{1'b0}};
            fus_fb_yaw    <= {FW{1'b0}};
        end else begin
            for (port = 0; port < PORTS; port = port + 1) begin
                if (fus_wb_valid[port] && fus_wb_tag[port*TAG_W+1+HEM_SENSOR_W+FUS_INDEX_W+:FUS_KIND_W] == K_MISC) begin
                    if (fus_wb_tag[port*TAG_W+1+HEM_SENSOR_W+:FUS_INDEX_W] == M_MIN_SPEED) begin
                        fus_min_speed <= fus_wb_value[port*FW+:FW];
                    end else if (fus_wb_tag[port*TAG_W+1+HEM_SENSOR_W+:FUS_INDEX_W] == M_FB_SPEED) begin
                        fus_fb_speed <= fus_wb_value[port*FW+:FW];
                    end else begin
                        // The remaining index is the fallback yaw rate
                        fus_fb_yaw <= fus_wb_value[port*FW+:FW];
                    end
                end
            end
        end
    end

    assign fus_bank0 = fus_acc[0+:BANK_W];
    assign fus_bank1 = fus_acc[BANK_W+:BANK_W];
    assign fus_bank_reject = fus_reject;

    // Select one entry of a row of values
    function [FW-1:0] pick;
        input [BANK_W-1:0] row;
        input [FUS_INDEX_W-1:0] index;
        input integer count;
        integer position;
        begin
            pick = {FW{1'b0}};
            for (position = 0; position < ENTRIES; position = position + 1) begin
                if (position < count && index == position[FUS_INDEX_W-1:0]) begin
                    pick = row[position*FW+:FW];
                end
            end
        end
    endfunction

    // Select one operand
    function [FW-1:0] operand;
        input [FUS_CODE_W-1:0] code;
        input [HEM_SENSOR_W-1:0] sensor;
        input bank;
        reg [FUS_INDEX_W-1:0] index;
        reg [BANK_W-1:0] row;
        integer slot;
        begin
            index = code[FUS_INDEX_W-1:0];
            row   = {BANK_W{1'b0}};
            case (code[FUS_CODE_W-1:FUS_INDEX_W])
                K_CS: begin
                    for (slot = 0; slot < S; slot = slot + 1) begin
                        if (sensor == slot[HEM_SENSOR_W-1:0]) begin
                            row = fus_cs[slot*BANK_W+:BANK_W];
                        end
                    end
                    operand = pick(row, index, ENTRIES);
                end
                K_ACC: begin
                    row = bank ? fus_acc[BANK_W+:BANK_W] : fus_acc[0+:BANK_W];
                    operand = pick(row, index, ENTRIES);
                end
                K_REJ: begin
                    operand = pick(fus_reject, index, ENTRIES);
                end
                K_X: begin
                    row[0+:HEM_LDL_MAX_N*FW] = ldl_x;
                    operand = pick(row, index, HEM_LDL_MAX_N);
                end
                K_P: begin
                    row[0+:HEM_LDL_TRI*FW] = ldl_inverse;
                    operand = pick(row, index, HEM_LDL_TRI);
                end
                K_MISC: begin
                    case (index)
                        M_DEG2RAD: operand = HEM_FLT_DEG2RAD;
                        M_BAM:     operand = HEM_FLT_BAM;
                        M_SHARE:   operand = FLT_SHARE;
                        M_TURN:    operand = FLT_TURN;
                        default:   operand = fus_min_speed;
                    endcase
                end
                default: operand = {FW{1'b0}};
            endcase
        end
    endfunction

    // Register the operands ahead of the units
    always @(posedge clk) begin
        if (fus_read_valid) begin
            fus_operand_a <= operand(fus_read_a, fus_read_sensor, fus_read_bank);
            fus_operand_b <= operand(fus_read_b, fus_read_sensor, fus_read_bank);
        end
    end

endmodule
