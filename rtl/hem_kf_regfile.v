// Twist filter engine register file

module hem_kf_regfile (
    clk,
    kfr_wr_valid,
    kfr_wr_addr,
    kfr_wr_data,
    kfr_rd_addr_a,
    kfr_rd_addr_b,
    kfr_rd_value_a,
    kfr_rd_value_b,
    kfr_ldl_words
);

    `include "hem_params.vh"
    `include "hem_kf_program.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer PORTS = 5;
    localparam integer INDEX_W = $clog2(KFE_BANK_WORDS);
    localparam integer BANK_W = KFE_ADDR_W - INDEX_W;

    input wire clk;
    input wire [PORTS-1:0] kfr_wr_valid;
    input wire [PORTS*KFE_ADDR_W-1:0] kfr_wr_addr;
    input wire [PORTS*FW-1:0] kfr_wr_data;
    input wire [KFE_ADDR_W-1:0] kfr_rd_addr_a;
    input wire [KFE_ADDR_W-1:0] kfr_rd_addr_b;
    output reg [FW-1:0] kfr_rd_value_a;
    output reg [FW-1:0] kfr_rd_value_b;
    output wire [KFE_LDL_REGION*FW-1:0] kfr_ldl_words;

    wire [FW-1:0] kfr_bank_a[0:KFE_BANKS-1];
    wire [FW-1:0] kfr_bank_b[0:KFE_BANKS-1];
    integer bank;

    genvar gb;
    genvar gw;

    // One array per bank, each small enough to stay in flip-flops
    generate
        for (gb = 0; gb < KFE_BANKS; gb = gb + 1) begin : g_bank
            reg [FW-1:0] kfr_mem[0:KFE_BANK_WORDS-1];
            integer port;

            // Write every port that names this bank. Two ports never name one
            // register in a cycle because an instruction waits for its destination.
            always @(posedge clk) begin
                for (port = 0; port < PORTS; port = port + 1) begin
                    if (kfr_wr_valid[port] &&
                        kfr_wr_addr[port*KFE_ADDR_W+INDEX_W+:BANK_W] == gb[BANK_W-1:0]) begin
                        kfr_mem[kfr_wr_addr[port*KFE_ADDR_W+:INDEX_W]] <= kfr_wr_data[port*FW+:FW];
                    end
                end
            end

            assign kfr_bank_a[gb] = kfr_mem[kfr_rd_addr_a[INDEX_W-1:0]];
            assign kfr_bank_b[gb] = kfr_mem[kfr_rd_addr_b[INDEX_W-1:0]];

            if (gb == 0) begin : g_ldl
                for (gw = 0; gw < KFE_LDL_REGION; gw = gw + 1) begin : g_word
                    assign kfr_ldl_words[gw*FW+:FW] = kfr_mem[KFE_LDL_A_BASE+gw];
                end
            end
        end
    endgenerate

    // Select the bank
    always @(*) begin
        kfr_rd_value_a = HEM_FLT_ZERO;
        kfr_rd_value_b = HEM_FLT_ZERO;
        for (bank = 0; bank < KFE_BANKS; bank = bank + 1) begin
            if (kfr_rd_addr_a[KFE_ADDR_W-1:INDEX_W] == bank[BANK_W-1:0])
                kfr_rd_value_a = kfr_bank_a[bank];
            if (kfr_rd_addr_b[KFE_ADDR_W-1:INDEX_W] == bank[BANK_W-1:0])
                kfr_rd_value_b = kfr_bank_b[bank];
        end
    end

endmodule
