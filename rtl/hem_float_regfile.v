// Float engine register file

module hem_float_regfile #(
    parameter integer ADDR_W = 9,
    parameter integer REG_COUNT = 320,
    parameter integer CLEAR_WORDS = 0,
    parameter integer CLEAR_GROUP = 1,
    parameter integer CLEARS = 1,
    parameter integer REGION_BASE = 0,
    parameter integer REGION_ALL = 25
) (
    clk,
    rst_n,
    frf_clear_valid,
    frf_clear,
    frf_wr_valid,
    frf_wr_addr,
    frf_wr_data,
    frf_rd_addr_a,
    frf_rd_addr_b,
    frf_rd_value_a,
    frf_rd_value_b,
    frf_region_words
);

    `include "hem_params.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer PORTS = 5;
    localparam integer SPAN = 1 << ADDR_W;

    input wire clk;
    // Without cleared words the file uses neither reset nor clear
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire rst_n;
    input wire frf_clear_valid;
    input wire [CLEARS-1:0] frf_clear;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [PORTS-1:0] frf_wr_valid;
    input wire [PORTS*ADDR_W-1:0] frf_wr_addr;
    input wire [PORTS*FW-1:0] frf_wr_data;
    input wire [ADDR_W-1:0] frf_rd_addr_a;
    input wire [ADDR_W-1:0] frf_rd_addr_b;
    output wire [FW-1:0] frf_rd_value_a;
    output wire [FW-1:0] frf_rd_value_b;
    output wire [REGION_ALL*FW-1:0] frf_region_words;

    wire [FW-1:0] frf_word[0:SPAN-1];

    genvar gw;
    genvar gp;

    // One register a word, in flip-flops
    generate
        for (gw = 0; gw < REG_COUNT; gw = gw + 1) begin : g_word
            reg     [   FW-1:0] frf_value;
            wire    [PORTS-1:0] frf_hit;
            reg     [   FW-1:0] frf_data;
            integer             port;

            for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
                assign frf_hit[gp] = frf_wr_valid[gp] && frf_wr_addr[gp*ADDR_W+:ADDR_W] == gw[ADDR_W-1:0];
            end

            // Two ports never name one register in a cycle, because an
            // instruction waits while its destination is in flight
            always @(*) begin
                frf_data = {FW{1'b0}};
                for (port = 0; port < PORTS; port = port + 1) begin
                    if (frf_hit[port]) frf_data = frf_wr_data[port*FW+:FW];
                end
            end

            if (gw < CLEAR_WORDS) begin : g_clear
                localparam integer GROUP = gw / CLEAR_GROUP;

                // Zero after reset and after a clear of the group
                always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                        frf_value <= {FW{1'b0}};
                    end else if (frf_clear_valid && frf_clear[GROUP]) begin
                        frf_value <= {FW{1'b0}};
                    end else if (|frf_hit) begin
                        frf_value <= frf_data;
                    end
                end
            end else begin : g_hold
                always @(posedge clk) begin
                    if (|frf_hit) frf_value <= frf_data;
                end
            end

            assign frf_word[gw] = frf_value;
        end

        for (gw = REG_COUNT; gw < SPAN; gw = gw + 1) begin : g_none
            assign frf_word[gw] = HEM_FLT_ZERO;
        end

        for (gw = 0; gw < REGION_ALL; gw = gw + 1) begin : g_region
            assign frf_region_words[gw*FW+:FW] = frf_word[REGION_BASE+gw];
        end
    endgenerate

    // Read ports, zero above the registers
    assign frf_rd_value_a = frf_word[frf_rd_addr_a];
    assign frf_rd_value_b = frf_word[frf_rd_addr_b];

endmodule
