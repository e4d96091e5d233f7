// DMA burst splitter

module hem_dma_burst (
    clk,
    rst_n,
    load,
    load_addr,
    load_beats,
    take,
    busy,
    burst_addr,
    burst_len,
    burst_final
);

    `include "hem_params.vh"

    // Beat addresses are byte addresses without bits 3:0, so a 4 KB page is 256 beats
    localparam integer PAGE_W = HEM_AXI_ADDR_W - 12;
    localparam integer OFFSET_W = 8;
    localparam integer BEATS_W = 13;
    localparam integer LEN_W = 5;

    // Port widths
    localparam integer BEAT_ADDR_W = HEM_AXI_ADDR_W - 4;
    localparam integer BURST_LEN_W = 4;

    input wire clk;
    input wire rst_n;
    input wire load;
    input wire [BEAT_ADDR_W-1:0] load_addr;
    input wire [BEATS_W-1:0] load_beats;
    input wire take;
    output wire busy;
    output wire [BEAT_ADDR_W-1:0] burst_addr;
    output wire [BURST_LEN_W-1:0] burst_len;
    output wire burst_final;

    reg  [  PAGE_W-1:0] burst_page;
    reg  [  PAGE_W-1:0] burst_page_next;
    reg  [  PAGE_W-1:0] burst_page_after;
    reg  [OFFSET_W-1:0] burst_offset;
    reg  [ BEATS_W-1:0] burst_left;
    wire [   LEN_W-1:0] burst_to_page;
    wire [   LEN_W-1:0] burst_to_end;
    wire [   LEN_W-1:0] burst_beats;
    wire [  OFFSET_W:0] burst_offset_sum;

    // Limit by the page end, the list end and the burst size
    assign burst_to_page = (burst_offset[7:4] == 4'hF) ? (5'd16 - {1'b0, burst_offset[3:0]}) : 5'd16;
    assign burst_to_end = (burst_left[BEATS_W-1:4] != 0) ? 5'd16 : burst_left[4:0];
    assign burst_beats = (burst_to_end < burst_to_page) ? burst_to_end : burst_to_page;
    assign burst_offset_sum = {1'b0, burst_offset} + {4'd0, burst_beats};

    assign busy = (burst_left != 0);
    assign burst_addr = {burst_page, burst_offset};
    assign burst_len = burst_beats[3:0] - 4'd1;
    assign burst_final = ({8'd0, burst_beats} == burst_left);

    // Step to the next burst
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            burst_page      <= {PAGE_W{1'b0}};
            burst_page_next <= {PAGE_W{1'b0}};
            burst_offset    <= {OFFSET_W{1'b0}};
            burst_left      <= {BEATS_W{1'b0}};
        end else if (load) begin
            burst_page      <= load_addr[35:8];
            burst_page_next <= load_addr[35:8] + 1'b1;
            burst_offset    <= load_addr[7:0];
            burst_left      <= load_beats;
        end else if (take && busy) begin
            burst_offset <= burst_offset_sum[OFFSET_W-1:0];
            burst_left   <= burst_left - {8'd0, burst_beats};
            if (burst_offset_sum[OFFSET_W]) begin
                burst_page      <= burst_page_next;
                burst_page_next <= burst_page_after;
            end
        end
    end

    // Increment the page ahead of take, so that take only selects registers.
    // Bursts stop at page ends and carry at most 16 beats, so page crossings
    // are many takes apart and the increment is always ready in time.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            burst_page_after <= {PAGE_W{1'b0}};
        end else if (load) begin
            burst_page_after <= load_addr[35:8] + {{(PAGE_W - 2) {1'b0}}, 2'd2};
        end else begin
            burst_page_after <= burst_page_next + 1'b1;
        end
    end

endmodule
