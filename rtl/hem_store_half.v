// Detection store half

module hem_store_half (
    clk,
    rst_n,
    wr_valid,
    wr_index,
    wr_data,
    cmp_wr_valid,
    cmp_wr_addr,
    cmp_wr_data,
    scan_valid,
    scan_refine,
    scan_label,
    scan_ground,
    scan_row,
    rd_valid,
    rd_index,
    cmp_rd_valid,
    cmp_rd_addr,
    fit_load,
    ref_load,
    lab_load,
    gnd_load,
    bank_data,
    fscan_valid,
    rscan_valid,
    lscan_valid,
    gscan_valid,
    rd_out_valid,
    cmp_out_valid,
    cmp_out_data
);

    `include "hem_params.vh"

    localparam integer BANK_W = 4;
    localparam integer PAD_W = HEM_RAM_W - HEM_ENTRY_GND_W;

    // Port widths
    localparam integer SCAN_W = HEM_LANES * HEM_ENTRY_GND_W;

    input wire clk;
    input wire rst_n;

    // Writes
    input wire wr_valid;
    input wire [HEM_INDEX_W-1:0] wr_index;
    input wire [HEM_ENTRY_GND_W-1:0] wr_data;
    input wire cmp_wr_valid;
    input wire [HEM_CMP_ADDR_W-1:0] cmp_wr_addr;
    input wire [HEM_CMP_W-1:0] cmp_wr_data;

    // Reads
    input wire scan_valid;
    input wire scan_refine;
    input wire scan_label;
    input wire scan_ground;
    input wire [HEM_ROW_W-1:0] scan_row;
    input wire rd_valid;
    input wire [HEM_INDEX_W-1:0] rd_index;
    input wire cmp_rd_valid;
    input wire [HEM_CMP_ADDR_W-1:0] cmp_rd_addr;

    // Read data
    output wire fit_load;
    output wire ref_load;
    output wire lab_load;
    output wire gnd_load;
    output wire [SCAN_W-1:0] bank_data;
    output wire fscan_valid;
    output wire rscan_valid;
    output wire lscan_valid;
    output wire gscan_valid;
    output wire rd_out_valid;
    output wire cmp_out_valid;
    output wire [HEM_CMP_W-1:0] cmp_out_data;

    wire [     HEM_LANES-1:0] sto_bank_ce;
    wire [     HEM_LANES-1:0] sto_bank_we;
    wire [HEM_RAM_ADDR_W-1:0] sto_bank_addr;
    wire [     HEM_RAM_W-1:0] sto_bank_wdata;
    // Bits above the entry are written as zero and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    wire [     HEM_RAM_W-1:0] sto_bank_rdata  [0:HEM_LANES-1];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [     HEM_CMP_W-1:0] sto_cmp_rdata;

    reg                       sto_fscan_s1;
    reg                       sto_rscan_s1;
    reg                       sto_lscan_s1;
    reg                       sto_gscan_s1;
    reg                       sto_rd_s1;
    reg                       sto_cmp_s1;
    reg                       sto_fscan_s2;
    reg                       sto_rscan_s2;
    reg                       sto_lscan_s2;
    reg                       sto_gscan_s2;
    reg                       sto_rd_s2;
    reg                       sto_cmp_s2;
    reg  [     HEM_CMP_W-1:0] sto_cmp_data_s2;

    // Drive the banks: one write, one random read or a full row
    assign sto_bank_addr  = wr_valid ? wr_index[HEM_INDEX_W-1:BANK_W] :
                            rd_valid ? rd_index[HEM_INDEX_W-1:BANK_W] : scan_row;
    assign sto_bank_wdata = {{PAD_W{1'b0}}, wr_data};

    genvar bank;
    generate
        for (bank = 0; bank < HEM_LANES; bank = bank + 1) begin : g_bank
            assign sto_bank_we[bank] = wr_valid && (wr_index[BANK_W-1:0] == bank);
            assign sto_bank_ce[bank] = sto_bank_we[bank] ||
                                       (rd_valid ? (rd_index[BANK_W-1:0] == bank) : scan_valid);

            hem_ram_sp #(
                .WIDTH (HEM_RAM_W),
                .DEPTH (HEM_RAM_DEPTH),
                .ADDR_W(HEM_RAM_ADDR_W)
            ) u_bank (
                .clk  (clk),
                .ce   (sto_bank_ce[bank]),
                .we   (sto_bank_we[bank]),
                .addr (sto_bank_addr),
                .wdata(sto_bank_wdata),
                .rdata(sto_bank_rdata[bank])
            );
        end
    endgenerate

    // Compaction index RAM
    hem_ram_sp #(
        .WIDTH (HEM_CMP_W),
        .DEPTH (HEM_CMP_DEPTH),
        .ADDR_W(HEM_CMP_ADDR_W)
    ) u_cmp (
        .clk  (clk),
        .ce   (cmp_wr_valid | cmp_rd_valid),
        .we   (cmp_wr_valid),
        .addr (cmp_wr_valid ? cmp_wr_addr : cmp_rd_addr),
        .wdata(cmp_wr_data),
        .rdata(sto_cmp_rdata)
    );

    // Track reads to the output registers
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sto_fscan_s1 <= 1'b0;
            sto_rscan_s1 <= 1'b0;
            sto_lscan_s1 <= 1'b0;
            sto_gscan_s1 <= 1'b0;
            sto_rd_s1    <= 1'b0;
            sto_cmp_s1   <= 1'b0;
            sto_fscan_s2 <= 1'b0;
            sto_rscan_s2 <= 1'b0;
            sto_lscan_s2 <= 1'b0;
            sto_gscan_s2 <= 1'b0;
            sto_rd_s2    <= 1'b0;
            sto_cmp_s2   <= 1'b0;
        end else begin
            sto_fscan_s1 <= scan_valid && !rd_valid && !scan_refine && !scan_label && !scan_ground;
            sto_rscan_s1 <= scan_valid && !rd_valid && scan_refine;
            sto_lscan_s1 <= scan_valid && !rd_valid && scan_label;
            sto_gscan_s1 <= scan_valid && !rd_valid && scan_ground;
            sto_rd_s1    <= rd_valid;
            sto_cmp_s1   <= cmp_rd_valid && !cmp_wr_valid;
            sto_fscan_s2 <= sto_fscan_s1;
            sto_rscan_s2 <= sto_rscan_s1;
            sto_lscan_s2 <= sto_lscan_s1;
            sto_gscan_s2 <= sto_gscan_s1;
            sto_rd_s2    <= sto_rd_s1;
            sto_cmp_s2   <= sto_cmp_s1;
        end
    end

    // Register the compaction word
    always @(posedge clk) begin
        if (sto_cmp_s1) begin
            sto_cmp_data_s2 <= sto_cmp_rdata;
        end
    end

    // Pass the entry banks to the shared output registers
    // The store registers these read words once for both halves, so that its
    // scan outputs leave flip-flops rather than a wide half select.
    genvar flat;
    generate
        for (flat = 0; flat < HEM_LANES; flat = flat + 1) begin : g_flat
            assign bank_data[flat*HEM_ENTRY_GND_W+:HEM_ENTRY_GND_W] = sto_bank_rdata[flat][HEM_ENTRY_GND_W-1:0];
        end
    endgenerate

    assign fit_load      = sto_fscan_s1 || sto_rd_s1;
    assign ref_load      = sto_rscan_s1;
    assign lab_load      = sto_lscan_s1;
    assign gnd_load      = sto_gscan_s1;
    assign fscan_valid   = sto_fscan_s2;
    assign rscan_valid   = sto_rscan_s2;
    assign lscan_valid   = sto_lscan_s2;
    assign gscan_valid   = sto_gscan_s2;
    assign rd_out_valid  = sto_rd_s2;
    assign cmp_out_valid = sto_cmp_s2;
    assign cmp_out_data  = sto_cmp_data_s2;

endmodule
