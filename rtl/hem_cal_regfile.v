// Calibration engine register file

module hem_cal_regfile (
    clk,
    rst_n,
    clr_clear_valid,
    clr_clear,
    clr_wr_valid,
    clr_wr_addr,
    clr_wr_data,
    clr_rd_addr_a,
    clr_rd_addr_b,
    clr_rd_value_a,
    clr_rd_value_b,
    clr_region_words
);

    `include "hem_params.vh"
    `include "hem_cal_program.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer S = HEM_SENSORS;
    localparam integer PORTS = 5;
    localparam integer REGION_ALL = 2 * CLE_REGION_WORDS;
    localparam integer INDEX_W = CLE_ADDR_W - 1;
    localparam integer SPAN = 1 << INDEX_W;

    input wire clk;
    input wire rst_n;
    input wire clr_clear_valid;
    input wire [S-1:0] clr_clear;
    input wire [PORTS-1:0] clr_wr_valid;
    input wire [PORTS*CLE_ADDR_W-1:0] clr_wr_addr;
    input wire [PORTS*FW-1:0] clr_wr_data;
    input wire [CLE_ADDR_W-1:0] clr_rd_addr_a;
    input wire [CLE_ADDR_W-1:0] clr_rd_addr_b;
    output reg [FW-1:0] clr_rd_value_a;
    output reg [FW-1:0] clr_rd_value_b;
    output wire [REGION_ALL*FW-1:0] clr_region_words;

    wire [FW-1:0] clr_word[0:SPAN-1];

    genvar gw;
    genvar gp;

    generate
        for (gw = 0; gw < CLE_REG_COUNT; gw = gw + 1) begin : g_word
            reg     [   FW-1:0] clr_value;
            wire    [PORTS-1:0] clr_hit;
            reg     [   FW-1:0] clr_data;
            integer             port;

            for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
                assign clr_hit[gp] = clr_wr_valid[gp] && clr_wr_addr[gp*CLE_ADDR_W+:CLE_ADDR_W] == gw[CLE_ADDR_W-1:0];
            end

            // Two ports never name one register in a cycle, because an
            // instruction waits while its destination is in flight
            always @(*) begin
                clr_data = {FW{1'b0}};
                for (port = 0; port < PORTS; port = port + 1) begin
                    if (clr_hit[port]) clr_data = clr_wr_data[port*FW+:FW];
                end
            end

            if (gw < CLE_STATE_COUNT) begin : g_state
                localparam integer SENSOR = gw / CLE_STATE_WORDS;

                // Sensor state: zero after reset and after a clear
                always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                        clr_value <= {FW{1'b0}};
                    end else if (clr_clear_valid && clr_clear[SENSOR]) begin
                        clr_value <= {FW{1'b0}};
                    end else if (|clr_hit) begin
                        clr_value <= clr_data;
                    end
                end
            end else begin : g_temp
                always @(posedge clk) begin
                    if (|clr_hit) clr_value <= clr_data;
                end
            end

            assign clr_word[gw] = clr_value;
        end

        for (gw = CLE_REG_COUNT; gw < SPAN; gw = gw + 1) begin : g_none
            assign clr_word[gw] = {FW{1'b0}};
        end

        for (gw = 0; gw < REGION_ALL; gw = gw + 1) begin : g_region
            assign clr_region_words[gw*FW+:FW] = clr_word[CLE_REGION_BASE+gw];
        end
    endgenerate

    // Read ports, zero above the register file
    always @(*) begin
        clr_rd_value_a = clr_rd_addr_a[CLE_ADDR_W-1] ? {FW{1'b0}} : clr_word[clr_rd_addr_a[INDEX_W-1:0]];
        clr_rd_value_b = clr_rd_addr_b[CLE_ADDR_W-1] ? {FW{1'b0}} : clr_word[clr_rd_addr_b[INDEX_W-1:0]];
    end

endmodule
