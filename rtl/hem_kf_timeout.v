// Twist filter measurement timeout

module hem_kf_timeout (
    clk,
    rst_n,
    kf_q_pop,
    kf_q_head_time,
    kf_q_head_timeout,
    kf_in_top_valid,
    kf_in_top_time,
    kf_tmo_waits,
    kf_tmo_newest,
    kf_tmo_step,
    kf_tmo_work,
    kf_tmo_fired,
    kf_tmo_sample
);

    `include "hem_kf.vh"

    localparam integer TW = HEM_KF_TIME_W;
    localparam integer BW = HEM_KF_BEAT_W;

    input wire clk;
    input wire rst_n;

    // Measurement at the head and the newest beat taken
    input wire kf_q_pop;
    input wire [TW-1:0] kf_q_head_time;
    input wire [TW-1:0] kf_q_head_timeout;
    input wire kf_in_top_valid;
    input wire [TW-1:0] kf_in_top_time;

    // Sequencer side
    input wire kf_tmo_waits;
    input wire [BW-1:0] kf_tmo_newest;
    input wire kf_tmo_step;
    input wire [BW-1:0] kf_tmo_work;
    output reg kf_tmo_fired;
    output reg [BW-1:0] kf_tmo_sample;

    reg           kf_tmo_armed;
    reg  [TW-1:0] kf_tmo_left;
    wire [TW-1:0] kf_tmo_top_lead;
    wire          kf_tmo_reached;

    // Count the cycles a measurement at the head waits for the IMU with its information in,
    // that is before any beat at or after its frame time has been taken
    assign kf_tmo_top_lead = kf_in_top_time - kf_q_head_time;
    assign kf_tmo_reached  = kf_in_top_valid && !kf_tmo_top_lead[TW-1];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_tmo_armed <= 1'b0;
            kf_tmo_left  <= {TW{1'b0}};
            kf_tmo_fired <= 1'b0;
        end else if (kf_q_pop || !kf_tmo_waits) begin
            kf_tmo_armed <= 1'b0;
            kf_tmo_fired <= 1'b0;
        end else if (!kf_tmo_armed) begin
            kf_tmo_armed <= 1'b1;
            kf_tmo_left  <= kf_q_head_timeout;
        end else if (kf_tmo_left != {TW{1'b0}}) begin
            if (!kf_tmo_reached) begin
                kf_tmo_left <= kf_tmo_left - 1'b1;
            end
        end else if (kf_q_head_timeout != {TW{1'b0}}) begin
            kf_tmo_fired <= 1'b1;
        end
    end

    // Extrapolate from the newest sample when the timeout fires, or from the last one the
    // anchor steps through after it
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_tmo_sample <= {BW{1'b0}};
        end else if (!kf_tmo_fired) begin
            kf_tmo_sample <= kf_tmo_newest;
        end else if (kf_tmo_step) begin
            kf_tmo_sample <= kf_tmo_work;
        end
    end

endmodule
