// Twist filter sample ring

module hem_kf_ring (
    clk,
    rst_n,
    kf_ring_wr,
    kf_ring_wr_data,
    kf_ring_rd,
    kf_ring_rd_cur,
    kf_ring_anc_adv,
    kf_ring_cur_adv,
    kf_ring_copy,
    kf_ring_flush,
    kf_ring_rd_valid,
    kf_ring_rd_data,
    kf_ring_full,
    kf_ring_entries,
    kf_ring_anc_ready,
    kf_ring_cur_ready,
    kf_ring_empty,
    kf_ring_replay,
    kf_ring_replay_last
);

    `include "hem_params.vh"
    `include "hem_kf.vh"

    parameter integer RING_ADDR_W = HEM_KF_RING_ADDR_W;

    localparam integer BW = HEM_KF_BEAT_W;
    localparam integer AW = RING_ADDR_W;
    localparam integer PW = AW + 1;
    localparam integer RW = AW > HEM_RAM_ADDR_W ? HEM_RAM_ADDR_W : AW;
    localparam integer BANKS = 1 << (AW - RW);
    localparam integer SEL_W = AW > RW ? AW - RW : 1;

    input wire clk;
    input wire rst_n;

    // Write and replay read requests
    input wire kf_ring_wr;
    input wire [BW-1:0] kf_ring_wr_data;
    input wire kf_ring_rd;
    input wire kf_ring_rd_cur;

    // Pointer moves
    input wire kf_ring_anc_adv;
    input wire kf_ring_cur_adv;
    input wire kf_ring_copy;
    input wire kf_ring_flush;

    // Read data and occupancy
    output reg kf_ring_rd_valid;
    output wire [BW-1:0] kf_ring_rd_data;
    output wire kf_ring_full;
    output wire [PW-1:0] kf_ring_entries;
    output wire kf_ring_anc_ready;
    output wire kf_ring_cur_ready;
    output wire kf_ring_empty;
    output reg kf_ring_replay;
    output wire kf_ring_replay_last;

    reg  [   PW-1:0] kf_ring_wr_ptr;
    reg  [   PW-1:0] kf_ring_anc_ptr;
    reg  [   PW-1:0] kf_ring_cur_ptr;
    reg  [   PW-1:0] kf_ring_replay_end;
    reg              kf_ring_rd_wait;
    reg              kf_ring_rd_wait_cur;
    wire             kf_ring_rd_go;
    wire             kf_ring_rd_go_cur;
    wire [   AW-1:0] kf_ring_rd_addr;
    wire [   AW-1:0] kf_ring_addr;
    wire             kf_ring_access;
    wire [SEL_W-1:0] kf_ring_bank;
    wire [SEL_W-1:0] kf_ring_rd_bank_next;
    reg  [SEL_W-1:0] kf_ring_rd_bank;
    wire [   BW-1:0] kf_ring_rdata        [0:BANKS-1];
    wire [   PW-1:0] kf_ring_cur_next;

    // Let a write go first and hold a read that meets it
    assign kf_ring_rd_go = (kf_ring_rd || kf_ring_rd_wait) && !kf_ring_wr;
    assign kf_ring_rd_go_cur = kf_ring_rd_wait ? kf_ring_rd_wait_cur : kf_ring_rd_cur;
    assign kf_ring_rd_addr = kf_ring_rd_go_cur ? kf_ring_cur_ptr[AW-1:0] : kf_ring_anc_ptr[AW-1:0];
    assign kf_ring_addr = kf_ring_wr ? kf_ring_wr_ptr[AW-1:0] : kf_ring_rd_addr;
    assign kf_ring_access = kf_ring_wr || kf_ring_rd_go;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_ring_rd_wait     <= 1'b0;
            kf_ring_rd_wait_cur <= 1'b0;
            kf_ring_rd_valid    <= 1'b0;
            kf_ring_rd_bank     <= {SEL_W{1'b0}};
        end else begin
            if (kf_ring_rd && kf_ring_wr) begin
                kf_ring_rd_wait     <= 1'b1;
                kf_ring_rd_wait_cur <= kf_ring_rd_cur;
            end else if (kf_ring_rd_go) begin
                kf_ring_rd_wait <= 1'b0;
            end
            kf_ring_rd_valid <= kf_ring_rd_go;
            if (kf_ring_rd_go) begin
                kf_ring_rd_bank <= kf_ring_rd_bank_next;
            end
        end
    end

    // Pick the bank with the address bits above one RAM's depth
    generate
        if (BANKS > 1) begin : g_bank_sel
            assign kf_ring_bank         = kf_ring_addr[AW-1:RW];
            assign kf_ring_rd_bank_next = kf_ring_rd_addr[AW-1:RW];
        end else begin : g_one_bank
            assign kf_ring_bank         = {SEL_W{1'b0}};
            assign kf_ring_rd_bank_next = {SEL_W{1'b0}};
        end
    endgenerate

    // Banks of samples, flops for a small ring
    genvar bank;
    generate
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
            localparam [SEL_W-1:0] BANK_SEL = bank;

            hem_ram_sp #(
                .WIDTH (BW),
                .DEPTH (1 << RW),
                .ADDR_W(RW)
            ) u_ram (
                .clk  (clk),
                .ce   (kf_ring_access && kf_ring_bank == BANK_SEL),
                .we   (kf_ring_wr),
                .addr (kf_ring_addr[RW-1:0]),
                .wdata(kf_ring_wr_data),
                .rdata(kf_ring_rdata[bank])
            );
        end
    endgenerate

    assign kf_ring_rd_data  = kf_ring_rdata[kf_ring_rd_bank];

    // Move the pointers
    assign kf_ring_cur_next = kf_ring_cur_ptr + 1'b1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_ring_wr_ptr     <= {PW{1'b0}};
            kf_ring_anc_ptr    <= {PW{1'b0}};
            kf_ring_cur_ptr    <= {PW{1'b0}};
            kf_ring_replay_end <= {PW{1'b0}};
            kf_ring_replay     <= 1'b0;
        end else if (kf_ring_flush) begin
            kf_ring_wr_ptr     <= {PW{1'b0}};
            kf_ring_anc_ptr    <= {PW{1'b0}};
            kf_ring_cur_ptr    <= {PW{1'b0}};
            kf_ring_replay_end <= {PW{1'b0}};
            kf_ring_replay     <= 1'b0;
        end else begin
            if (kf_ring_wr) begin
                kf_ring_wr_ptr <= kf_ring_wr_ptr + 1'b1;
            end
            if (kf_ring_anc_adv) begin
                kf_ring_anc_ptr <= kf_ring_anc_ptr + 1'b1;
            end
            if (kf_ring_copy) begin
                kf_ring_cur_ptr    <= kf_ring_anc_ptr;
                kf_ring_replay_end <= kf_ring_wr_ptr;
                kf_ring_replay     <= kf_ring_anc_ptr != kf_ring_wr_ptr;
            end else if (kf_ring_cur_adv) begin
                kf_ring_cur_ptr <= kf_ring_cur_next;
                if (kf_ring_cur_next == kf_ring_replay_end) begin
                    kf_ring_replay <= 1'b0;
                end
            end
        end
    end

    // Count the samples the anchor has not passed
    assign kf_ring_entries     = kf_ring_wr_ptr - kf_ring_anc_ptr;
    assign kf_ring_full        = kf_ring_entries[PW-1];
    assign kf_ring_anc_ready   = kf_ring_anc_ptr != kf_ring_cur_ptr;
    assign kf_ring_cur_ready   = kf_ring_cur_ptr != kf_ring_wr_ptr;
    assign kf_ring_empty       = kf_ring_anc_ptr == kf_ring_wr_ptr;
    assign kf_ring_replay_last = kf_ring_replay && kf_ring_cur_next == kf_ring_replay_end;

endmodule
