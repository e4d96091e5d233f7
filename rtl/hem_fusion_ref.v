// Calibration references of the monitor

module hem_fusion_ref (
    clk,
    rst_n,
    fus_ref_clear,
    fus_mon_update,
    fus_mon_write,
    fus_mon_sensor,
    fus_mon_left,
    fus_ref_pred,
    fus_ref_kind,
    fus_ref_vert,
    fus_cal_pred,
    fus_cal_kind,
    fus_cal_vert
);

    `include "hem_params.vh"
    `include "hem_cal.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer PRED_W = CAL_PRED_W;
    localparam integer ENTRY_W = PRED_W + CAL_KIND_W + 1;
    localparam integer KIND_LSB = PRED_W;
    localparam integer VERT_BIT = PRED_W + CAL_KIND_W;

    input wire clk;
    input wire rst_n;

    // Start of the monitor of a new frame
    input wire fus_ref_clear;

    // Candidates and average writes, as the monitor takes them
    input wire fus_mon_update;
    input wire fus_mon_write;
    input wire [HEM_SENSOR_W-1:0] fus_mon_sensor;
    input wire [HEM_SENSOR_W-1:0] fus_mon_left;

    // Reference of the candidate being presented
    input wire [PRED_W-1:0] fus_ref_pred;
    input wire [CAL_KIND_W-1:0] fus_ref_kind;
    input wire fus_ref_vert;

    // Hand-over to the calibration
    output reg [S*PRED_W-1:0] fus_cal_pred;
    output reg [S*CAL_KIND_W-1:0] fus_cal_kind;
    output reg [S-1:0] fus_cal_vert;

    wire               fus_ref_keep;
    wire               fus_ref_write;
    wire [ENTRY_W-1:0] fus_ref_entry;

    // A reference without a kind carries no prediction
    assign fus_ref_keep = fus_mon_update && !fus_mon_write;
    assign fus_ref_write = fus_mon_update && fus_mon_write;
    assign fus_ref_entry = fus_ref_kind == CAL_KIND_NONE ? {ENTRY_W{1'b0}} : {fus_ref_vert, fus_ref_kind, fus_ref_pred};

    genvar sensor;
    genvar left;
    generate
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin : g_sensor
            localparam integer INDEX = sensor;
            localparam [HEM_SENSOR_W-1:0] SENSOR_CODE = INDEX[HEM_SENSOR_W-1:0];
            reg [(S-1)*ENTRY_W-1:0] kept;
            reg [ENTRY_W-1:0] chosen;
            integer slot;

            // Keep the reference of every candidate with another sensor left out
            // A frame writes every entry that it reads, so the table has no reset.
            for (left = 0; left < S; left = left + 1) begin : g_left
                localparam integer LEFT = left;
                localparam [HEM_SENSOR_W-1:0] LEFT_CODE = LEFT[HEM_SENSOR_W-1:0];
                localparam integer SLOT = left < sensor ? left : left - 1;
                if (left != sensor) begin : g_other
                    always @(posedge clk) begin
                        if (fus_ref_keep && fus_mon_sensor == SENSOR_CODE && fus_mon_left == LEFT_CODE) begin
                            kept[SLOT*ENTRY_W+:ENTRY_W] <= fus_ref_entry;
                        end
                    end
                end
            end

            // Select the candidate without the suspect, skipping the sensor's own number
            always @(*) begin
                chosen = {ENTRY_W{1'b0}};
                for (slot = 0; slot < S - 1; slot = slot + 1) begin
                    if (fus_mon_left == slot[HEM_SENSOR_W-1:0] + {{(HEM_SENSOR_W - 1) {1'b0}}, slot >= sensor}) begin
                        chosen = kept[slot*ENTRY_W+:ENTRY_W];
                    end
                end
            end

            // Take the suspect's own candidate at once and the others at the average writes
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    fus_cal_pred[sensor*PRED_W+:PRED_W] <= {PRED_W{1'b0}};
                    fus_cal_kind[sensor*CAL_KIND_W+:CAL_KIND_W] <= CAL_KIND_NONE;
                    fus_cal_vert[sensor] <= 1'b0;
                end else if (fus_ref_clear) begin
                    fus_cal_pred[sensor*PRED_W+:PRED_W] <= {PRED_W{1'b0}};
                    fus_cal_kind[sensor*CAL_KIND_W+:CAL_KIND_W] <= CAL_KIND_NONE;
                    fus_cal_vert[sensor] <= 1'b0;
                end else if (fus_ref_keep && fus_mon_sensor == SENSOR_CODE && fus_mon_left == SENSOR_CODE) begin
                    fus_cal_pred[sensor*PRED_W+:PRED_W] <= fus_ref_entry[0+:PRED_W];
                    fus_cal_kind[sensor*CAL_KIND_W+:CAL_KIND_W] <= fus_ref_entry[KIND_LSB+:CAL_KIND_W];
                    fus_cal_vert[sensor] <= fus_ref_entry[VERT_BIT];
                end else if (fus_ref_write && fus_mon_sensor == SENSOR_CODE && fus_mon_left != SENSOR_CODE) begin
                    fus_cal_pred[sensor*PRED_W+:PRED_W] <= chosen[0+:PRED_W];
                    fus_cal_kind[sensor*CAL_KIND_W+:CAL_KIND_W] <= chosen[KIND_LSB+:CAL_KIND_W];
                    fus_cal_vert[sensor] <= chosen[VERT_BIT];
                end
            end
        end
    endgenerate

endmodule
