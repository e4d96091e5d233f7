// Twist filter engine velocity sums and result words

module hem_kf_words (
    clk,
    rst_n,
    kfw_clear_rec,
    kfw_ex_valid,
    kfw_ex_op,
    kfw_ex_dst,
    kfw_ex_src,
    kfw_conv_valid,
    kfw_conv_acc,
    kfw_conv_tag,
    kfw_conv_value,
    kfw_acc,
    kfw_acc_written,
    kfw_busy,
    kfw_cur_words,
    kfw_rec_words
);

    `include "hem_params.vh"
    `include "hem_kf.vh"
    `include "hem_kf_program.vh"

    localparam integer TAG_W = 8;
    localparam integer ACC_W = 48;
    localparam integer ACCS = 6;
    localparam integer ACC_IDX_W = 3;
    localparam integer WORD_W = HEM_TWIST_WORD_W;
    localparam integer CONV_LAT = HEM_FCONV_LAT;
    localparam integer OUT_SHIFT = 22;
    localparam integer ROUND_W = ACC_W - OUT_SHIFT + 2;
    localparam integer REC_W = (HEM_KF_REC_WORDS - KFR_VX) * WORD_W;
    localparam [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
    localparam [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

    input wire clk;
    input wire rst_n;
    input wire kfw_clear_rec;
    input wire kfw_ex_valid;
    input wire [KFE_OP_W-1:0] kfw_ex_op;
    input wire [TAG_W-1:0] kfw_ex_dst;
    input wire [ACC_IDX_W-1:0] kfw_ex_src;
    input wire kfw_conv_valid;
    input wire kfw_conv_acc;
    input wire [TAG_W-1:0] kfw_conv_tag;
    input wire [ACC_W-1:0] kfw_conv_value;
    output wire [ACCS*ACC_W-1:0] kfw_acc;
    output wire [ACCS-1:0] kfw_acc_written;
    output wire kfw_busy;
    output wire [HEM_KF_TWIST*WORD_W-1:0] kfw_cur_words;
    output wire [REC_W-1:0] kfw_rec_words;

    reg     [    ACC_W-1:0] kfw_sum        [                 0:ACCS-1];
    wire    [    ACC_W-1:0] kfw_sum_all    [       0:(1<<ACC_IDX_W)-1];
    wire    [    ACC_W-1:0] kfw_src_value;

    // Accumulate: add, then saturate
    reg                     kfw_add_valid;
    reg     [ACC_IDX_W-1:0] kfw_add_index;
    reg     [    ACC_W-1:0] kfw_add_sum;
    reg                     kfw_add_over;
    reg                     kfw_add_sign;
    wire    [    ACC_W-1:0] kfw_add_raw;
    wire    [    ACC_W-1:0] kfw_add_base;
    wire                    kfw_move;
    wire                    kfw_out;

    // Rounded sums wait beside the conversions, so that results keep their order
    reg     [ CONV_LAT-1:0] kfw_out_valid;
    reg     [   WORD_W-1:0] kfw_out_value  [             0:CONV_LAT-1];
    reg     [    TAG_W-1:0] kfw_out_tag    [             0:CONV_LAT-1];
    wire    [  ROUND_W-1:0] kfw_rounded;
    wire                    kfw_word_valid;
    wire    [    TAG_W-1:0] kfw_word_tag;
    wire    [   WORD_W-1:0] kfw_word_full;
    wire    [         15:0] kfw_word_half;

    reg     [   WORD_W-1:0] kfw_rec_word   [KFR_VX:HEM_KF_REC_WORDS-1];
    reg     [   WORD_W-1:0] kfw_cur_word   [         0:HEM_KF_TWIST-1];
    integer                 stage;

    genvar gi;

    assign kfw_move = kfw_ex_valid && kfw_ex_op == KFE_OP_VMOV;
    assign kfw_out = kfw_ex_valid && kfw_ex_op == KFE_OP_VOUT;
    assign kfw_src_value = kfw_sum_all[kfw_ex_src];

    // Add the rounded increment to its sum, or load it
    assign kfw_add_base = kfw_conv_tag[3] ? {ACC_W{1'b0}} : kfw_sum_all[kfw_conv_tag[ACC_IDX_W-1:0]];

    hem_add_cs #(
        .WIDTH(ACC_W),
        .SPLIT(ACC_W / 2)
    ) u_add (
        .a  (kfw_add_base),
        .b  (kfw_conv_value),
        .sum(kfw_add_raw)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kfw_add_valid <= 1'b0;
        end else begin
            kfw_add_valid <= kfw_conv_valid & kfw_conv_acc;
        end
    end

    always @(posedge clk) begin
        if (kfw_conv_valid && kfw_conv_acc) begin
            kfw_add_index <= kfw_conv_tag[ACC_IDX_W-1:0];
            kfw_add_sum <= kfw_add_raw;
            kfw_add_sign <= kfw_add_base[ACC_W-1];
            kfw_add_over  <= (kfw_add_base[ACC_W-1] == kfw_conv_value[ACC_W-1]) &&
                (kfw_add_raw[ACC_W-1] != kfw_add_base[ACC_W-1]);
        end
    end

    // Write the sums: a saturated add, or a move between sums
    always @(posedge clk or negedge rst_n) begin : sum_write
        integer index;
        if (!rst_n) begin
            for (index = 0; index < ACCS; index = index + 1) kfw_sum[index] <= {ACC_W{1'b0}};
        end else begin
            for (index = 0; index < ACCS; index = index + 1) begin
                if (kfw_add_valid && kfw_add_index == index[ACC_IDX_W-1:0]) begin
                    if (kfw_add_over) kfw_sum[index] <= kfw_add_sign ? ACC_MIN : ACC_MAX;
                    else kfw_sum[index] <= kfw_add_sum;
                end else if (kfw_move && kfw_ex_dst[ACC_IDX_W-1:0] == index[ACC_IDX_W-1:0]) begin
                    kfw_sum[index] <= kfw_src_value;
                end
            end
        end
    end

    // Every index of a sum reads a value, zero past the last sum
    generate
        for (gi = 0; gi < (1 << ACC_IDX_W); gi = gi + 1) begin : g_sum_all
            if (gi < ACCS) begin : g_sum
                assign kfw_sum_all[gi] = kfw_sum[gi];
            end else begin : g_zero
                assign kfw_sum_all[gi] = {ACC_W{1'b0}};
            end
        end
        for (gi = 0; gi < ACCS; gi = gi + 1) begin : g_acc
            assign kfw_acc[gi*ACC_W+:ACC_W] = kfw_sum[gi];
            assign kfw_acc_written[gi] = (kfw_add_valid && kfw_add_index == gi) ||
                (kfw_move && kfw_ex_dst[ACC_IDX_W-1:0] == gi);
        end
    endgenerate

    // Round a sum to the output scale, which always fits the word
    assign kfw_rounded = {kfw_src_value[ACC_W-1], kfw_src_value[ACC_W-1:OUT_SHIFT-1]} + 1'b1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kfw_out_valid <= {CONV_LAT{1'b0}};
        end else begin
            kfw_out_valid <= {kfw_out_valid[CONV_LAT-2:0], kfw_out};
        end
    end

    always @(posedge clk) begin
        kfw_out_value[0] <= {
            {(WORD_W - ROUND_W + 1) {kfw_rounded[ROUND_W-1]}}, kfw_rounded[ROUND_W-1:1]
        };
        kfw_out_tag[0] <= kfw_ex_dst;
        for (stage = 1; stage < CONV_LAT; stage = stage + 1) begin
            kfw_out_value[stage] <= kfw_out_value[stage-1];
            kfw_out_tag[stage]   <= kfw_out_tag[stage-1];
        end
    end

    // A conversion and a rounded sum never arrive together, because both take
    // CONV_LAT cycles from the execute stage
    assign kfw_word_valid = (kfw_conv_valid & ~kfw_conv_acc) | kfw_out_valid[CONV_LAT-1];
    assign kfw_word_tag = kfw_out_valid[CONV_LAT-1] ? kfw_out_tag[CONV_LAT-1] : kfw_conv_tag;
    assign kfw_word_full = kfw_out_valid[CONV_LAT-1] ? kfw_out_value[CONV_LAT-1] : sat_word(
        kfw_conv_value
    );
    assign kfw_word_half = kfw_word_tag[7] ? sat_unsigned(
        kfw_conv_value
    ) : sat_signed(
        kfw_conv_value
    );

    // Result words, whole or as a saturated half
    always @(posedge clk or negedge rst_n) begin : word_write
        integer word;
        if (!rst_n) begin
            for (word = KFR_VX; word < HEM_KF_REC_WORDS; word = word + 1) begin
                kfw_rec_word[word] <= {WORD_W{1'b0}};
            end
            for (word = 0; word < HEM_KF_TWIST; word = word + 1) begin
                kfw_cur_word[word] <= {WORD_W{1'b0}};
            end
        end else if (kfw_clear_rec) begin
            for (word = KFR_VX; word < HEM_KF_REC_WORDS; word = word + 1) begin
                kfw_rec_word[word] <= {WORD_W{1'b0}};
            end
        end else if (kfw_word_valid) begin
            for (word = KFR_VX; word < HEM_KF_REC_WORDS; word = word + 1) begin
                if (kfw_word_tag[4:0] == KFE_OUT_REC[4:0] + word[4:0]) begin
                    if (kfw_word_tag[6:5] == KFE_PART_FULL) kfw_rec_word[word] <= kfw_word_full;
                    if (kfw_word_tag[6:5] == KFE_PART_LOW)
                        kfw_rec_word[word][15:0] <= kfw_word_half;
                    if (kfw_word_tag[6:5] == KFE_PART_HIGH)
                        kfw_rec_word[word][31:16] <= kfw_word_half;
                end
            end
            for (word = 0; word < HEM_KF_TWIST; word = word + 1) begin
                if (kfw_word_tag[4:0] == KFE_OUT_CUR[4:0] + word[4:0])
                    kfw_cur_word[word] <= kfw_word_full;
            end
        end
    end

    function [WORD_W-1:0] sat_word;
        input [ACC_W-1:0] value;
        begin
            if (!value[ACC_W-1] && |value[ACC_W-2:WORD_W-1])
                sat_word = {1'b0, {(WORD_W - 1) {1'b1}}};
            else if (value[ACC_W-1] && !(&value[ACC_W-2:WORD_W-1]))
                sat_word = {1'b1, {(WORD_W - 1) {1'b0}}};
            else sat_word = value[WORD_W-1:0];
        end
    endfunction

    function [15:0] sat_signed;
        input [ACC_W-1:0] value;
        begin
            if (!value[ACC_W-1] && |value[ACC_W-2:15]) sat_signed = 16'h7FFF;
            else if (value[ACC_W-1] && !(&value[ACC_W-2:15])) sat_signed = 16'h8000;
            else sat_signed = value[15:0];
        end
    endfunction

    function [15:0] sat_unsigned;
        input [ACC_W-1:0] value;
        begin
            if (value[ACC_W-1]) sat_unsigned = 16'h0000;
            else if (|value[ACC_W-2:16]) sat_unsigned = 16'hFFFF;
            else sat_unsigned = value[15:0];
        end
    endfunction

    generate
        for (gi = 0; gi < HEM_KF_TWIST; gi = gi + 1) begin : g_cur
            assign kfw_cur_words[gi*WORD_W+:WORD_W] = kfw_cur_word[gi];
        end
        for (gi = KFR_VX; gi < HEM_KF_REC_WORDS; gi = gi + 1) begin : g_rec
            assign kfw_rec_words[(gi-KFR_VX)*WORD_W+:WORD_W] = kfw_rec_word[gi];
        end
    endgenerate

    assign kfw_busy = kfw_add_valid | (|kfw_out_valid);

endmodule
