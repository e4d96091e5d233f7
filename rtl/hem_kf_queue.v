// Twist filter measurement queue

module hem_kf_queue (
    clk,
    rst_n,
    frm_commit,
    reg_kf_en,
    reg_kf_frame_time,
    reg_kf_rec_addr,
    reg_kf_gap,
    reg_kf_timeout,
    kf_q_cfg_in,
    fus_done,
    fus_twist,
    fus_twist_valid,
    fus_kf_info,
    fus_kf_infovec,
    fus_kf_held,
    fus_kf_failed,
    dma_ego_done,
    kf_q_anc_valid,
    kf_q_anc_time,
    kf_q_forget,
    kf_q_pop,
    kf_q_flush,
    kf_q_keep_head,
    kf_q_done,
    kf_q_busy,
    kf_q_disable,
    kf_q_late_inc,
    kf_q_drop_inc,
    kf_q_flush_inc,
    kf_q_err,
    kf_q_count,
    kf_q_head_valid,
    kf_q_head_filled,
    kf_q_head_late,
    kf_q_head_no_origin,
    kf_q_head_flushed,
    kf_q_head_seq,
    kf_q_head_time,
    kf_q_head_addr,
    kf_q_head_gap,
    kf_q_head_timeout,
    kf_q_head_cfg,
    kf_q_head_info,
    kf_q_head_vec,
    kf_q_head_held,
    kf_q_head_failed,
    kf_q_head_twist,
    kf_q_head_twist_valid,
    kf_q_hold_valid,
    kf_q_hold_time,
    kf_q_ego_pending,
    kf_q_ego_seq
);

    `include "hem_params.vh"
    `include "hem_kf.vh"

    localparam integer TW = HEM_KF_TIME_W;
    localparam integer WW = HEM_TWIST_WORD_W;
    localparam integer FW = HEM_FLT_W;
    localparam integer N = HEM_TWIST_STATES;
    localparam integer TRI = HEM_TWIST_TRI;
    localparam integer CFG_W = 2 * TW + 11 * HEM_RES_W + 4;
    localparam integer SEQ_W = 3;
    localparam integer COUNT_W = 2;
    localparam integer FLUSH_W = 3;
    localparam integer SLOTS = HEM_KF_QUEUE;
    localparam integer VW = HEM_KF_VEL_WORDS * WW;

    input wire clk;
    input wire rst_n;

    // Committed frame settings
    input wire frm_commit;
    input wire reg_kf_en;
    input wire [TW-1:0] reg_kf_frame_time;
    input wire [HEM_AXI_ADDR_W-1:0] reg_kf_rec_addr;
    input wire [TW-1:0] reg_kf_gap;
    input wire [TW-1:0] reg_kf_timeout;
    input wire [CFG_W-1:0] kf_q_cfg_in;

    // Fusion results of the frame
    input wire fus_done;
    input wire [VW-1:0] fus_twist;
    input wire fus_twist_valid;
    input wire [TRI*FW-1:0] fus_kf_info;
    input wire [N*FW-1:0] fus_kf_infovec;
    input wire [N-1:0] fus_kf_held;
    input wire [N-1:0] fus_kf_failed;
    input wire dma_ego_done;

    // Sequencer side
    input wire kf_q_anc_valid;
    input wire [TW-1:0] kf_q_anc_time;
    input wire kf_q_forget;
    input wire kf_q_pop;
    input wire kf_q_flush;
    input wire kf_q_keep_head;
    input wire kf_q_done;
    output wire kf_q_busy;
    output reg kf_q_disable;

    // Counter pulses
    output reg kf_q_late_inc;
    output reg kf_q_drop_inc;
    output wire kf_q_flush_inc;
    output reg kf_q_err;

    // Head entry
    output reg [COUNT_W-1:0] kf_q_count;
    output wire kf_q_head_valid;
    output wire kf_q_head_filled;
    output wire kf_q_head_late;
    output wire kf_q_head_no_origin;
    output wire kf_q_head_flushed;
    output wire [SEQ_W-1:0] kf_q_head_seq;
    output wire [TW-1:0] kf_q_head_time;
    output wire [HEM_AXI_ADDR_W-1:0] kf_q_head_addr;
    output wire [TW-1:0] kf_q_head_gap;
    output wire [TW-1:0] kf_q_head_timeout;
    output wire [CFG_W-1:0] kf_q_head_cfg;
    output wire [TRI*FW-1:0] kf_q_head_info;
    output wire [N*FW-1:0] kf_q_head_vec;
    output wire [N-1:0] kf_q_head_held;
    output wire [N-1:0] kf_q_head_failed;
    output wire [VW-1:0] kf_q_head_twist;
    output wire kf_q_head_twist_valid;

    // Earliest committed frame time the anchor must not pass
    output wire kf_q_hold_valid;
    output wire [TW-1:0] kf_q_hold_time;

    // Frame whose ego record is still being written
    output reg kf_q_ego_pending;
    output reg [SEQ_W-1:0] kf_q_ego_seq;

    // Slots
    reg                       kf_q_head;
    reg  [         SLOTS-1:0] kf_q_filled;
    reg  [         SLOTS-1:0] kf_q_late;
    reg  [         SLOTS-1:0] kf_q_no_origin;
    reg                       kf_q_flushed_head;
    reg                       kf_q_head_done;
    reg                       kf_q_commit_done;
    reg                       kf_q_was_en;
    reg  [         SEQ_W-1:0] kf_q_seq           [0:SLOTS-1];
    reg  [            TW-1:0] kf_q_time          [0:SLOTS-1];
    reg  [HEM_AXI_ADDR_W-1:0] kf_q_addr          [0:SLOTS-1];
    reg  [            TW-1:0] kf_q_gap           [0:SLOTS-1];
    reg  [            TW-1:0] kf_q_timeout       [0:SLOTS-1];
    reg  [         CFG_W-1:0] kf_q_cfg           [0:SLOTS-1];
    reg  [        TRI*FW-1:0] kf_q_info          [0:SLOTS-1];
    reg  [          N*FW-1:0] kf_q_vec           [0:SLOTS-1];
    reg  [             N-1:0] kf_q_held          [0:SLOTS-1];
    reg  [             N-1:0] kf_q_failed        [0:SLOTS-1];
    reg  [            VW-1:0] kf_q_twist         [0:SLOTS-1];
    reg  [         SLOTS-1:0] kf_q_twist_valid;
    wire                      kf_q_second;
    wire                      kf_q_tail;
    wire                      kf_q_alloc_slot;
    wire                      kf_q_head_waits;
    wire                      kf_q_second_waits;

    // Commit pipeline
    reg                       kf_q_commit_s1;
    reg                       kf_q_commit_s2;
    reg                       kf_q_commit_s3;
    reg  [            TW-1:0] kf_q_lead_s1;
    reg  [            TW-1:0] kf_q_after_tail_s1;
    reg                       kf_q_tail_valid_s1;
    reg                       kf_q_origin_s1;
    wire [            TW-1:0] kf_q_tail_time;
    wire                      kf_q_late_now;
    wire                      kf_q_rejudge;
    wire                      kf_q_alloc;
    wire                      kf_q_drop_now;
    wire                      kf_q_flush_now;
    reg  [         SEQ_W-1:0] kf_q_next_seq;
    reg                       kf_q_meas_live;
    reg                       kf_q_meas_slot;
    reg                       kf_q_fus_early;
    wire                      kf_q_fus_take;
    wire [       COUNT_W-1:0] kf_q_kept;
    wire                      kf_q_spared;
    wire [       COUNT_W-1:0] kf_q_flushed;
    wire [       COUNT_W-1:0] kf_q_count_popped;
    reg  [       FLUSH_W-1:0] kf_q_flush_left;

    assign kf_q_second = !kf_q_head;
    assign kf_q_tail = kf_q_head ^ kf_q_count[0];

    // Newest frame time of a measurement that waits for the anchor. One queued without a time
    // origin is left out, because its frame time belongs to another time base and must not
    // make a later measurement late.
    assign kf_q_tail_time = kf_q_second_waits ? kf_q_time[kf_q_second] : kf_q_time[kf_q_head];

    // Compare the new frame time with the anchor and the newest frame time
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_q_commit_s1     <= 1'b0;
            kf_q_commit_s2     <= 1'b0;
            kf_q_commit_s3     <= 1'b0;
            kf_q_lead_s1       <= {TW{1'b0}};
            kf_q_after_tail_s1 <= {TW{1'b0}};
            kf_q_tail_valid_s1 <= 1'b0;
            kf_q_origin_s1     <= 1'b0;
            kf_q_was_en        <= 1'b0;
        end else begin
            if (frm_commit) begin
                kf_q_was_en <= reg_kf_en;
            end
            kf_q_commit_s1 <= frm_commit || kf_q_rejudge;
            kf_q_commit_s2 <= kf_q_commit_s1 && !kf_q_rejudge;
            kf_q_commit_s3 <= kf_q_commit_s2 && !kf_q_rejudge;
            if (kf_q_commit_s1) begin
                kf_q_lead_s1       <= reg_kf_frame_time - kf_q_anc_time;
                kf_q_after_tail_s1 <= reg_kf_frame_time - kf_q_tail_time;
                kf_q_tail_valid_s1 <= kf_q_hold_valid;
                kf_q_origin_s1     <= kf_q_anc_valid && !kf_q_forget && !kf_q_disable;
            end
        end
    end

    assign kf_q_busy = frm_commit || kf_q_commit_s1 || kf_q_commit_s2 || kf_q_commit_s3;

    // Judge the START again after a time-base reset that lands while it is judged, because the
    // anchor and the queue it was compared with are gone. It is then judged as if the reset
    // had come first, against the new time origin and the flushed queue.
    assign kf_q_rejudge = kf_q_flush && reg_kf_en && (kf_q_commit_s1 || kf_q_commit_s2);

    // Take a twist handed over while the START is judged once the entry exists
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_q_fus_early <= 1'b0;
        end else if (fus_done && (kf_q_commit_s1 || kf_q_commit_s2)) begin
            kf_q_fus_early <= 1'b1;
        end else if (kf_q_commit_s3) begin
            kf_q_fus_early <= 1'b0;
        end
    end

    assign kf_q_fus_take = kf_q_meas_live && (fus_done || (kf_q_fus_early && kf_q_commit_s3));

    // Note whether the head's update had ended by the commit cycle
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_q_head_done   <= 1'b0;
            kf_q_commit_done <= 1'b0;
        end else if (kf_q_pop) begin
            kf_q_head_done   <= 1'b0;
            kf_q_commit_done <= 1'b0;
        end else begin
            if (kf_q_done) begin
                kf_q_head_done <= 1'b1;
            end
            if (frm_commit) begin
                kf_q_commit_done <= kf_q_head_done || kf_q_done;
            end
        end
    end

    // Decide the measurement's fate
    assign kf_q_late_now  = kf_q_origin_s1
        && (kf_q_lead_s1[TW-1] || kf_q_lead_s1 == {TW{1'b0}}
            || (kf_q_tail_valid_s1
                && (kf_q_after_tail_s1[TW-1] || kf_q_after_tail_s1 == {TW{1'b0}})));
    assign kf_q_alloc = kf_q_commit_s2 && reg_kf_en && !kf_q_rejudge && kf_q_count != 2'd2;
    assign kf_q_drop_now = kf_q_commit_s2 && reg_kf_en && !kf_q_rejudge && kf_q_count == 2'd2;
    assign kf_q_flush_now = (kf_q_commit_s2 && !reg_kf_en && kf_q_was_en) || kf_q_flush;

    // Flush every entry, a head in service keeps its slot until it is popped. A head whose
    // update had ended by the commit cycle is completed and not flushed.
    assign kf_q_kept = kf_q_keep_head && kf_q_count != 2'd0 ? 2'd1 : 2'd0;
    assign kf_q_spared = kf_q_kept != 2'd0 && (kf_q_flushed_head || kf_q_commit_done);
    assign kf_q_flushed = kf_q_count - {1'b0, kf_q_spared};
    assign kf_q_count_popped = kf_q_pop ? kf_q_count - 1'b1 : kf_q_count;
    assign kf_q_alloc_slot = kf_q_flush_now ? kf_q_head ^ kf_q_kept[0] : kf_q_tail;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_q_head         <= 1'b0;
            kf_q_count        <= {COUNT_W{1'b0}};
            kf_q_filled       <= {SLOTS{1'b0}};
            kf_q_late         <= {SLOTS{1'b0}};
            kf_q_no_origin    <= {SLOTS{1'b0}};
            kf_q_flushed_head <= 1'b0;
            kf_q_next_seq     <= {SEQ_W{1'b0}};
            kf_q_meas_live    <= 1'b0;
            kf_q_meas_slot    <= 1'b0;
            kf_q_disable      <= 1'b0;
            kf_q_late_inc     <= 1'b0;
            kf_q_drop_inc     <= 1'b0;
            kf_q_err          <= 1'b0;
        end else begin
            kf_q_disable  <= kf_q_commit_s2 && !reg_kf_en && kf_q_was_en;
            kf_q_late_inc <= kf_q_alloc && kf_q_late_now;
            kf_q_drop_inc <= kf_q_drop_now;
            kf_q_err      <= (kf_q_alloc && kf_q_late_now) || kf_q_drop_now;
            if (kf_q_flush_now) begin
                // Flush first, so a frame committed in the same cycle survives
                kf_q_count        <= kf_q_kept + {1'b0, kf_q_alloc};
                kf_q_flushed_head <= kf_q_kept != 2'd0 && (kf_q_flushed_head || !kf_q_commit_done);
                if (kf_q_kept == 2'd0) begin
                    kf_q_filled <= {SLOTS{1'b0}};
                end else begin
                    kf_q_filled[kf_q_second] <= 1'b0;
                end
                kf_q_meas_live <= kf_q_alloc;
                kf_q_meas_slot <= kf_q_alloc_slot;
                if (kf_q_alloc) begin
                    kf_q_late[kf_q_alloc_slot]      <= kf_q_late_now;
                    kf_q_no_origin[kf_q_alloc_slot] <= !kf_q_origin_s1;
                end
            end else begin
                kf_q_count <= kf_q_count_popped + {1'b0, kf_q_alloc};
                if (kf_q_pop) begin
                    kf_q_head              <= kf_q_second;
                    kf_q_filled[kf_q_head] <= 1'b0;
                    kf_q_flushed_head      <= 1'b0;
                end
                if (kf_q_alloc) begin
                    kf_q_late[kf_q_tail]      <= kf_q_late_now;
                    kf_q_no_origin[kf_q_tail] <= !kf_q_origin_s1;
                    kf_q_meas_live            <= 1'b1;
                    kf_q_meas_slot            <= kf_q_tail;
                end else if (kf_q_commit_s2 || (kf_q_fus_take)) begin
                    kf_q_meas_live <= 1'b0;
                end
                if (kf_q_fus_take) begin
                    kf_q_filled[kf_q_meas_slot] <= 1'b1;
                end
            end
            if (kf_q_alloc) begin
                kf_q_next_seq <= kf_q_next_seq + 1'b1;
            end
        end
    end

    // Store the committed settings
    always @(posedge clk) begin
        if (kf_q_alloc) begin
            kf_q_seq[kf_q_alloc_slot]     <= kf_q_next_seq;
            kf_q_time[kf_q_alloc_slot]    <= reg_kf_frame_time;
            kf_q_addr[kf_q_alloc_slot]    <= reg_kf_rec_addr;
            kf_q_gap[kf_q_alloc_slot]     <= reg_kf_gap;
            kf_q_timeout[kf_q_alloc_slot] <= reg_kf_timeout;
            kf_q_cfg[kf_q_alloc_slot]     <= kf_q_cfg_in;
        end
    end

    // Store the measurement
    always @(posedge clk) begin
        if (kf_q_fus_take && !kf_q_flush_now) begin
            kf_q_info[kf_q_meas_slot]   <= fus_kf_info;
            kf_q_vec[kf_q_meas_slot]    <= fus_kf_infovec;
            kf_q_held[kf_q_meas_slot]   <= fus_kf_held;
            kf_q_failed[kf_q_meas_slot] <= fus_kf_failed;
            kf_q_twist[kf_q_meas_slot]  <= fus_twist;
            kf_q_twist_valid[kf_q_meas_slot] <= fus_twist_valid;
        end
    end

    // Track the ego record of the newest frame
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_q_ego_pending <= 1'b0;
            kf_q_ego_seq     <= {SEQ_W{1'b0}};
        end else if (kf_q_alloc) begin
            kf_q_ego_pending <= 1'b1;
            kf_q_ego_seq     <= kf_q_next_seq;
        end else if (dma_ego_done) begin
            kf_q_ego_pending <= 1'b0;
        end
    end

    // Pulse once per flushed entry
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kf_q_flush_left <= {FLUSH_W{1'b0}};
        end else begin
            kf_q_flush_left <= kf_q_flush_left - {{(FLUSH_W - 1) {1'b0}}, kf_q_flush_inc}
                + (kf_q_flush_now ? {1'b0, kf_q_flushed} : {FLUSH_W{1'b0}});
        end
    end

    assign kf_q_flush_inc = kf_q_flush_left != {FLUSH_W{1'b0}};

    // Show the head
    assign kf_q_head_valid = kf_q_count != 2'd0;
    assign kf_q_head_filled = kf_q_filled[kf_q_head];
    assign kf_q_head_late = kf_q_late[kf_q_head];
    assign kf_q_head_no_origin = kf_q_no_origin[kf_q_head];
    assign kf_q_head_flushed = kf_q_flushed_head;
    assign kf_q_head_seq = kf_q_seq[kf_q_head];
    assign kf_q_head_time = kf_q_time[kf_q_head];
    assign kf_q_head_addr = kf_q_addr[kf_q_head];
    assign kf_q_head_gap = kf_q_gap[kf_q_head];
    assign kf_q_head_timeout = kf_q_timeout[kf_q_head];
    assign kf_q_head_cfg = kf_q_cfg[kf_q_head];
    assign kf_q_head_info = kf_q_info[kf_q_head];
    assign kf_q_head_vec = kf_q_vec[kf_q_head];
    assign kf_q_head_held = kf_q_held[kf_q_head];
    assign kf_q_head_failed = kf_q_failed[kf_q_head];
    assign kf_q_head_twist = kf_q_twist[kf_q_head];
    assign kf_q_head_twist_valid = kf_q_twist_valid[kf_q_head];

    // Hold at the first frame time of a measurement waiting for the anchor
    assign kf_q_head_waits   = kf_q_count != 2'd0 && !kf_q_late[kf_q_head]
        && !kf_q_no_origin[kf_q_head] && !kf_q_flushed_head;
    assign kf_q_second_waits = kf_q_count == 2'd2 && !kf_q_late[kf_q_second]
        && !kf_q_no_origin[kf_q_second];
    assign kf_q_hold_valid = kf_q_head_waits || kf_q_second_waits;
    assign kf_q_hold_time = kf_q_head_waits ? kf_q_time[kf_q_head] : kf_q_time[kf_q_second];

endmodule
