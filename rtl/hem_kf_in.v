// Twist filter sample input

module hem_kf_in (
    clk,
    rst_n,
    s_imu_tdata,
    s_imu_tvalid,
    s_imu_tready,
    kf_in_discard,
    kf_in_check,
    kf_in_forget,
    kf_in_gap,
    kf_in_anc_valid,
    kf_in_anc_time,
    kf_in_pending,
    kf_in_busy,
    kf_in_done,
    kf_in_accept,
    kf_in_origin,
    kf_in_tb_reset,
    kf_in_drop,
    kf_in_sample,
    kf_in_top_valid,
    kf_in_top_time
);

    `include "hem_kf.vh"

    localparam integer TW = HEM_KF_TIME_W;
    localparam integer BW = HEM_KF_BEAT_W;

    input wire clk;
    input wire rst_n;

    // Stream slave
    input wire [BW-1:0] s_imu_tdata;
    input wire s_imu_tvalid;
    output wire s_imu_tready;

    // Sequencer requests
    input wire kf_in_discard;
    input wire kf_in_check;
    input wire kf_in_forget;
    input wire [TW-1:0] kf_in_gap;
    input wire kf_in_anc_valid;
    input wire [TW-1:0] kf_in_anc_time;

    // Head sample and its verdict
    output wire kf_in_pending;
    output wire kf_in_busy;
    output reg kf_in_done;
    output reg kf_in_accept;
    output reg kf_in_origin;
    output reg kf_in_tb_reset;
    output reg kf_in_drop;
    output wire [BW-1:0] kf_in_sample;

    // Newest time taken from the stream since the time origin
    output reg kf_in_top_valid;
    output reg [TW-1:0] kf_in_top_time;

    reg           kf_in_run;
    wire          kf_in_take;
    wire          kf_in_keep;
    wire [TW-1:0] kf_in_take_time;
    wire [TW-1:0] kf_in_take_lead;
    reg  [TW-1:0] kf_in_last_time;
    wire          kf_in_head_en;
    wire          kf_in_stale;
    wire          kf_in_head_ready;
    wire          kf_in_full;
    wire          kf_in_empty;
    wire          kf_in_pop;
    // The sequencer reads the FIFO's flags only
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire [   2:0] kf_in_level;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire [TW-1:0] kf_in_head_time;

    // Time check pipeline
    reg           kf_in_check_s1;
    reg           kf_in_check_s2;
    reg           kf_in_prev_valid;
    reg  [TW-1:0] kf_in_prev_time;
    reg  [TW-1:0] kf_in_gap_s0;
    reg  [  TW:0] kf_in_neg_gap_s0;
    reg  [TW-1:0] kf_in_step_s1;
    reg  [TW-1:0] kf_in_lead_s1;
    reg           kf_in_beyond_s2;
    reg           kf_in_not_after_prev_s2;
    reg           kf_in_not_after_anc_s2;
    wire [  TW:0] kf_in_step_wide;
    wire          kf_in_new_origin;

    // Input FIFO, each beat marked with the enable it was taken under
    assign kf_in_take = s_imu_tvalid && s_imu_tready;
    assign kf_in_keep = kf_in_take && !kf_in_discard;

    hem_fifo #(
        .WIDTH(BW + 1),
        .DEPTH(HEM_KF_IN_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (kf_in_take),
        .push_data({!kf_in_discard, s_imu_tdata}),
        .full     (kf_in_full),
        .pop      (kf_in_pop),
        .pop_data ({kf_in_head_en, kf_in_sample}),
        .empty    (kf_in_empty),
        .level    (kf_in_level)
    );

    // Hold tready low until reset ends
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_in_run <= 1'b0;
        end else begin
            kf_in_run <= 1'b1;
        end
    end

    // A beat taken while the filter was disabled, or waiting when it is disabled, is discarded
    assign s_imu_tready     = kf_in_run && !kf_in_full;
    assign kf_in_busy       = kf_in_check_s1 || kf_in_check_s2 || kf_in_done;
    assign kf_in_head_ready = !kf_in_empty && !kf_in_busy;
    assign kf_in_stale      = !kf_in_head_en || kf_in_discard;
    assign kf_in_pending    = kf_in_head_ready && !kf_in_stale;
    assign kf_in_head_time  = kf_in_sample[IMU_TIME_MSB:IMU_TIME_LSB];
    assign kf_in_pop        = kf_in_done || (kf_in_stale && kf_in_head_ready && !kf_in_check);

    // Register the gap limit and its negation
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_in_gap_s0     <= {TW{1'b0}};
            kf_in_neg_gap_s0 <= {(TW + 1) {1'b0}};
        end else begin
            kf_in_gap_s0     <= kf_in_gap;
            kf_in_neg_gap_s0 <= ~{1'b0, kf_in_gap} + 1'b1;
        end
    end

    // Take the differences to the previous sample and the anchor
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_in_check_s1 <= 1'b0;
            kf_in_step_s1  <= {TW{1'b0}};
            kf_in_lead_s1  <= {TW{1'b0}};
        end else begin
            kf_in_check_s1 <= kf_in_check && kf_in_head_ready;
            if (kf_in_check && kf_in_head_ready) begin
                kf_in_step_s1 <= kf_in_head_time - kf_in_prev_time;
                kf_in_lead_s1 <= kf_in_head_time - kf_in_anc_time;
            end
        end
    end

    // Compare the step with the gap limit
    assign kf_in_step_wide = {kf_in_step_s1[TW-1], kf_in_step_s1};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_in_check_s2          <= 1'b0;
            kf_in_beyond_s2         <= 1'b0;
            kf_in_not_after_prev_s2 <= 1'b0;
            kf_in_not_after_anc_s2  <= 1'b0;
        end else begin
            kf_in_check_s2 <= kf_in_check_s1;
            if (kf_in_check_s1) begin
                kf_in_beyond_s2 <= $signed(
                    kf_in_step_wide
                ) > $signed(
                    {1'b0, kf_in_gap_s0}
                ) || $signed(
                    kf_in_step_wide
                ) < $signed(
                    kf_in_neg_gap_s0
                );
                kf_in_not_after_prev_s2 <= kf_in_step_s1[TW-1] || kf_in_step_s1 == {TW{1'b0}};
                kf_in_not_after_anc_s2 <= kf_in_lead_s1[TW-1] || kf_in_lead_s1 == {TW{1'b0}};
            end
        end
    end

    // Give the verdict and pop the head
    assign kf_in_new_origin = !kf_in_prev_valid || kf_in_beyond_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_in_done     <= 1'b0;
            kf_in_accept   <= 1'b0;
            kf_in_origin   <= 1'b0;
            kf_in_tb_reset <= 1'b0;
            kf_in_drop     <= 1'b0;
        end else begin
            kf_in_done     <= kf_in_check_s2;
            kf_in_accept   <= 1'b0;
            kf_in_origin   <= 1'b0;
            kf_in_tb_reset <= 1'b0;
            kf_in_drop     <= 1'b0;
            if (kf_in_check_s2) begin
                kf_in_origin <= kf_in_new_origin;
                kf_in_tb_reset <= kf_in_prev_valid && kf_in_beyond_s2;
                kf_in_drop     <= !kf_in_new_origin
                    && (kf_in_not_after_prev_s2 || (kf_in_anc_valid && kf_in_not_after_anc_s2));
                kf_in_accept   <= !kf_in_new_origin && !kf_in_not_after_prev_s2
                    && !(kf_in_anc_valid && kf_in_not_after_anc_s2);
            end
        end
    end

    // Keep the time of the last sample taken
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_in_prev_valid <= 1'b0;
            kf_in_prev_time  <= {TW{1'b0}};
        end else if (kf_in_forget) begin
            kf_in_prev_valid <= 1'b0;
        end else if (kf_in_done && (kf_in_accept || kf_in_origin)) begin
            kf_in_prev_valid <= 1'b1;
            kf_in_prev_time  <= kf_in_head_time;
        end
    end

    // Track the newest time taken. A time-base reset restarts it from the newest beat,
    // which for a source in time order is the newest time after the reset.
    assign kf_in_take_time = s_imu_tdata[IMU_TIME_MSB:IMU_TIME_LSB];
    assign kf_in_take_lead = kf_in_take_time - kf_in_top_time;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_in_top_valid <= 1'b0;
            kf_in_top_time  <= {TW{1'b0}};
            kf_in_last_time <= {TW{1'b0}};
        end else begin
            if (kf_in_keep) begin
                kf_in_last_time <= kf_in_take_time;
            end
            if (kf_in_forget) begin
                kf_in_top_valid <= 1'b0;
            end else if (kf_in_done && kf_in_tb_reset) begin
                kf_in_top_time <= kf_in_keep ? kf_in_take_time : kf_in_last_time;
            end else if (kf_in_keep
                         && (!kf_in_top_valid
                             || (!kf_in_take_lead[TW-1] && kf_in_take_lead != {TW{1'b0}}))) begin
                kf_in_top_valid <= 1'b1;
                kf_in_top_time  <= kf_in_take_time;
            end
        end
    end

endmodule
