// Twist filter record buffer

module hem_kf_rec (
    clk,
    rst_n,
    kf_rec_store,
    kf_rec_blank,
    kf_rec_count,
    kf_rec_flags,
    kf_rec_words,
    kf_q_head_seq,
    kf_q_head_addr,
    kf_q_head_time,
    kf_q_ego_pending,
    kf_q_ego_seq,
    kf_rec_full,
    kf_rec_valid,
    kf_rec_addr,
    kf_rec_data,
    dma_kf_rec_ready,
    dma_kf_bresp,
    dma_kf_bresp_err,
    kf_rec_done,
    kf_rec_wr_err
);

    `include "hem_params.vh"
    `include "hem_kf.vh"

    localparam integer TW = HEM_KF_TIME_W;
    localparam integer WW = HEM_TWIST_WORD_W;
    localparam integer AW = HEM_AXI_ADDR_W;
    localparam integer SEQ_W = 3;
    localparam integer REC_W = HEM_KF_REC_W;
    localparam integer FLAG_W = 16;

    input wire clk;
    input wire rst_n;

    // Record of the measurement at the head
    input wire kf_rec_store;
    input wire kf_rec_blank;
    input wire [KFF_UPD_W-1:0] kf_rec_count;
    input wire [FLAG_W-1:0] kf_rec_flags;
    // Words 0 and 1 of the record come from the queue and the flags
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [REC_W-1:0] kf_rec_words;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [SEQ_W-1:0] kf_q_head_seq;
    input wire [AW-1:0] kf_q_head_addr;
    input wire [TW-1:0] kf_q_head_time;
    input wire kf_q_ego_pending;
    input wire [SEQ_W-1:0] kf_q_ego_seq;
    output reg kf_rec_full;

    // Write to the DMA and its responses
    output wire kf_rec_valid;
    output reg [AW-1:0] kf_rec_addr;
    output reg [REC_W-1:0] kf_rec_data;
    input wire dma_kf_rec_ready;
    input wire dma_kf_bresp;
    input wire dma_kf_bresp_err;
    output reg kf_rec_done;
    output reg kf_rec_wr_err;

    reg  [SEQ_W-1:0] kf_rec_seq;
    wire             kf_rec_ego_done;

    // Hold one record until the frame's ego record is written, then hand it over
    assign kf_rec_ego_done = !(kf_q_ego_pending && kf_q_ego_seq == kf_rec_seq);
    assign kf_rec_valid = kf_rec_full && kf_rec_ego_done;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_rec_full <= 1'b0;
            kf_rec_seq  <= {SEQ_W{1'b0}};
            kf_rec_addr <= {AW{1'b0}};
            kf_rec_data <= {REC_W{1'b0}};
        end else if (kf_rec_store) begin
            kf_rec_full <= 1'b1;
            kf_rec_seq <= kf_q_head_seq;
            kf_rec_addr <= kf_q_head_addr;
            kf_rec_data <= {
                kf_rec_blank ? {(REC_W - 2 * WW) {1'b0}} : kf_rec_words[REC_W-1:2*WW],
                kf_rec_count,
                kf_rec_flags,
                kf_q_head_time
            };
        end else if (kf_rec_valid && dma_kf_rec_ready) begin
            kf_rec_full <= 1'b0;
        end
    end

    // Report each write response
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_rec_done   <= 1'b0;
            kf_rec_wr_err <= 1'b0;
        end else begin
            kf_rec_done <= dma_kf_bresp;
            if (dma_kf_bresp) begin
                kf_rec_wr_err <= dma_kf_bresp_err;
            end
        end
    end

endmodule
