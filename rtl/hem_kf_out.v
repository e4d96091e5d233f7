// Twist filter output stream

module hem_kf_out (
    clk,
    rst_n,
    kf_out_push,
    kf_out_time,
    kf_out_words,
    kf_out_updates,
    kf_out_drop,
    m_kf_tdata,
    m_kf_tvalid,
    m_kf_tready
);

    `include "hem_params.vh"
    `include "hem_kf.vh"

    localparam integer TW = HEM_KF_TIME_W;
    localparam integer BW = HEM_KF_BEAT_W;
    localparam integer WW = HEM_TWIST_WORD_W;
    localparam integer FW = KFO_FIELD_W;
    localparam integer FIELDS = HEM_TWIST_STATES;
    localparam integer LEVEL_W = $clog2(HEM_KF_OUT_DEPTH) + 1;

    input wire clk;
    input wire rst_n;

    // Current state after a step
    input wire kf_out_push;
    input wire [TW-1:0] kf_out_time;
    input wire [FIELDS*WW-1:0] kf_out_words;
    input wire [KFO_UPD_W-1:0] kf_out_updates;
    output reg kf_out_drop;

    // Stream master
    output wire [BW-1:0] m_kf_tdata;
    output wire m_kf_tvalid;
    input wire m_kf_tready;

    reg                  kf_out_valid_s1;
    reg  [       BW-1:0] kf_out_beat_s1;
    wire [FIELDS*FW-1:0] kf_out_fields;
    wire                 kf_out_full;
    wire                 kf_out_empty;
    // The stream takes the FIFO's flags only
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire [  LEVEL_W-1:0] kf_out_level;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */

    // Saturate each word to the beat's field width
    genvar field;
    generate
        for (field = 0; field < FIELDS; field = field + 1) begin : g_field
            wire [WW-1:0] word;
            wire          in_range;

            assign word = kf_out_words[field*WW+:WW];
            assign in_range = &word[WW-1:FW-1] || ~|word[WW-1:FW-1];
            assign kf_out_fields[field*FW+:FW] = in_range ? word[FW-1:0]
                : {word[WW-1], {(FW - 1) {~word[WW-1]}}};
        end
    endgenerate

    // Pack the beat
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_out_valid_s1 <= 1'b0;
            kf_out_beat_s1  <= {BW{1'b0}};
        end else begin
            kf_out_valid_s1 <= kf_out_push;
            if (kf_out_push) begin
                kf_out_beat_s1 <= {kf_out_updates, kf_out_fields, kf_out_time};
            end
        end
    end

    // Drop a beat that finds the FIFO full
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_out_drop <= 1'b0;
        end else begin
            kf_out_drop <= kf_out_valid_s1 && kf_out_full;
        end
    end

    hem_fifo #(
        .WIDTH(BW),
        .DEPTH(HEM_KF_OUT_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (kf_out_valid_s1 && !kf_out_full),
        .push_data(kf_out_beat_s1),
        .full     (kf_out_full),
        .pop      (m_kf_tvalid && m_kf_tready),
        .pop_data (m_kf_tdata),
        .empty    (kf_out_empty),
        .level    (kf_out_level)
    );

    assign m_kf_tvalid = !kf_out_empty;

endmodule
