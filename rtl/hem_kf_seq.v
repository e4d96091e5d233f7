// Twist filter sequencer

module hem_kf_seq (
    clk,
    rst_n,
    reg_kf_en,
    kf_in_pending,
    kf_in_done,
    kf_in_accept,
    kf_in_origin,
    kf_in_tb_reset,
    kf_in_drop,
    kf_in_sample,
    kf_in_check,
    kf_in_forget,
    kf_ring_rd_valid,
    kf_ring_rd_data,
    kf_ring_full,
    kf_ring_anc_ready,
    kf_ring_cur_ready,
    kf_ring_empty,
    kf_ring_replay,
    kf_ring_replay_last,
    kf_ring_wr,
    kf_ring_wr_data,
    kf_ring_rd,
    kf_ring_rd_cur,
    kf_ring_anc_adv,
    kf_ring_cur_adv,
    kf_ring_copy,
    kf_ring_flush,
    kf_q_busy,
    kf_q_disable,
    kf_q_head_valid,
    kf_q_head_filled,
    kf_q_head_late,
    kf_q_head_no_origin,
    kf_q_head_flushed,
    kf_q_head_time,
    kf_q_head_gap,
    kf_q_head_cfg,
    kf_q_head_held,
    kf_q_head_failed,
    kf_q_hold_valid,
    kf_q_hold_time,
    kf_q_pop,
    kf_q_flush,
    kf_q_keep_head,
    kf_q_done,
    kf_seq_anc_valid,
    kf_seq_anc_time,
    kf_seq_hold,
    kf_seq_forget,
    eng_start,
    eng_job,
    eng_dt,
    eng_sample,
    eng_cfg,
    eng_done,
    eng_initialized,
    eng_flags,
    kf_seq_out_done,
    kf_seq_beat,
    kf_seq_cur_time,
    kf_seq_cur_updates,
    kf_seq_inc,
    kf_seq_head_waits,
    kf_seq_newest,
    kf_seq_work,
    kf_seq_tmo_step,
    kf_tmo_fired,
    kf_tmo_sample,
    kf_seq_rec_store,
    kf_seq_rec_blank,
    kf_seq_rec_count,
    kf_seq_flags,
    kf_rec_full
);

    `include "hem_params.vh"
    `include "hem_kf.vh"

    localparam integer TW = HEM_KF_TIME_W;
    localparam integer BW = HEM_KF_BEAT_W;
    localparam integer N = HEM_TWIST_STATES;
    localparam integer CFG_W = 2 * TW + 11 * HEM_RES_W + 4;
    localparam integer FLAG_W = 16;
    localparam integer UPD_W = 32;

    // Engine jobs
    localparam integer JOB_W = 3;
    localparam [JOB_W-1:0] JOB_CUR_STEP = 3'd0;
    localparam [JOB_W-1:0] JOB_ANC_STEP = 3'd1;
    localparam [JOB_W-1:0] JOB_ANC_PART = 3'd2;
    localparam [JOB_W-1:0] JOB_COPY_CUR = 3'd3;
    localparam [JOB_W-1:0] JOB_UPDATE = 3'd4;
    localparam [JOB_W-1:0] JOB_EXTRAP = 3'd5;
    localparam [JOB_W-1:0] JOB_UNINIT = 3'd6;
    localparam [JOB_W-1:0] JOB_OUT = 3'd7;

    // Sequencer states
    localparam integer STATE_W = 5;
    localparam [STATE_W-1:0] ST_IDLE = 5'd0;
    localparam [STATE_W-1:0] ST_SETTLE = 5'd1;
    localparam [STATE_W-1:0] ST_WAIT = 5'd2;
    localparam [STATE_W-1:0] ST_IN_WAIT = 5'd3;
    localparam [STATE_W-1:0] ST_CUR_READ = 5'd4;
    localparam [STATE_W-1:0] ST_CUR_DIFF = 5'd5;
    localparam [STATE_W-1:0] ST_CUR_GO = 5'd6;
    localparam [STATE_W-1:0] ST_CUR_DONE = 5'd7;
    localparam [STATE_W-1:0] ST_ANC_READ = 5'd8;
    localparam [STATE_W-1:0] ST_ANC_DIFF = 5'd9;
    localparam [STATE_W-1:0] ST_ANC_GO = 5'd10;
    localparam [STATE_W-1:0] ST_EXT_DIFF = 5'd11;
    localparam [STATE_W-1:0] ST_EXT_CAP = 5'd12;
    localparam [STATE_W-1:0] ST_EXT_GO = 5'd13;
    localparam [STATE_W-1:0] ST_UPD_DONE = 5'd14;
    localparam [STATE_W-1:0] ST_UPD_REC = 5'd15;
    localparam [STATE_W-1:0] ST_COPY_DONE = 5'd16;
    localparam [STATE_W-1:0] ST_OUT_DONE = 5'd17;

    input wire clk;
    input wire rst_n;
    input wire reg_kf_en;

    // Sample input
    input wire kf_in_pending;
    input wire kf_in_done;
    input wire kf_in_accept;
    input wire kf_in_origin;
    input wire kf_in_tb_reset;
    input wire kf_in_drop;
    input wire [BW-1:0] kf_in_sample;
    output reg kf_in_check;
    output reg kf_in_forget;

    // Sample ring
    input wire kf_ring_rd_valid;
    input wire [BW-1:0] kf_ring_rd_data;
    input wire kf_ring_full;
    input wire kf_ring_anc_ready;
    input wire kf_ring_cur_ready;
    input wire kf_ring_empty;
    input wire kf_ring_replay;
    input wire kf_ring_replay_last;
    output reg kf_ring_wr;
    output reg [BW-1:0] kf_ring_wr_data;
    output reg kf_ring_rd;
    output reg kf_ring_rd_cur;
    output reg kf_ring_anc_adv;
    output reg kf_ring_cur_adv;
    output reg kf_ring_copy;
    output reg kf_ring_flush;

    // Measurement queue
    input wire kf_q_busy;
    input wire kf_q_disable;
    input wire kf_q_head_valid;
    input wire kf_q_head_filled;
    input wire kf_q_head_late;
    input wire kf_q_head_no_origin;
    input wire kf_q_head_flushed;
    input wire [TW-1:0] kf_q_head_time;
    input wire [TW-1:0] kf_q_head_gap;
    input wire [CFG_W-1:0] kf_q_head_cfg;
    input wire [N-1:0] kf_q_head_held;
    input wire [N-1:0] kf_q_head_failed;
    input wire kf_q_hold_valid;
    input wire [TW-1:0] kf_q_hold_time;
    output reg kf_q_pop;
    output reg kf_q_flush;
    output reg kf_q_keep_head;
    output wire kf_q_done;

    // Anchor
    output reg kf_seq_anc_valid;
    output reg [TW-1:0] kf_seq_anc_time;
    output wire kf_seq_hold;
    output wire kf_seq_forget;

    // Engine jobs
    output reg eng_start;
    output reg [JOB_W-1:0] eng_job;
    output reg [TW-1:0] eng_dt;
    output reg [BW-1:0] eng_sample;
    output wire [CFG_W-1:0] eng_cfg;
    input wire eng_done;
    input wire eng_initialized;
    // The sequencer forms the record's flags word itself
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [FLAG_W-1:0] eng_flags;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */

    // Current state after a step
    output wire kf_seq_out_done;
    output wire kf_seq_beat;
    output wire [TW-1:0] kf_seq_cur_time;
    output wire [UPD_W-1:0] kf_seq_cur_updates;

    output reg [HEM_KF_COUNTERS-1:0] kf_seq_inc;

    // Timeout
    output wire kf_seq_head_waits;
    output wire [BW-1:0] kf_seq_newest;
    output wire [BW-1:0] kf_seq_work;
    output wire kf_seq_tmo_step;
    input wire kf_tmo_fired;
    input wire [BW-1:0] kf_tmo_sample;

    // Filter record
    output wire kf_seq_rec_store;
    output wire kf_seq_rec_blank;
    output wire [KFF_UPD_W-1:0] kf_seq_rec_count;
    output wire [FLAG_W-1:0] kf_seq_flags;
    input wire kf_rec_full;

    reg  [STATE_W-1:0] seq_state;
    reg  [STATE_W-1:0] seq_after;
    reg                seq_restart;
    reg                seq_commit_seen;
    reg  [     BW-1:0] seq_work;
    reg                seq_parked;
    reg  [     BW-1:0] seq_newest;
    reg  [     BW-1:0] seq_frame_sample;
    reg  [     TW-1:0] seq_cur_tick;
    reg                seq_beat;
    reg  [     BW-1:0] seq_park;
    reg  [     TW-1:0] seq_cur_time;
    reg  [     TW-1:0] seq_step;
    reg  [     TW-1:0] seq_to_hold;
    reg  [     TW-1:0] seq_part;
    reg                seq_hold_valid;
    reg  [     TW-1:0] seq_hold_time;
    reg  [  CFG_W-1:0] seq_anc_cfg;
    reg  [  UPD_W-1:0] seq_anc_updates;
    reg  [  UPD_W-1:0] seq_cur_updates;
    reg                seq_timeout_used;
    reg                seq_skip_done;
    reg                seq_rec_blank;
    reg  [ FLAG_W-1:0] seq_flags;

    wire               seq_anc_before;
    wire               seq_head_waits;

    // Dispatch
    wire               seq_anc_at_head;
    wire               seq_anc_at_hold;
    wire               seq_head_ready;
    wire               go_update;
    wire               go_skip;
    wire               go_unpark;
    wire               go_input;
    wire               go_cur;
    wire               go_anc;
    wire               go_extrap;
    wire [      N-1:0] seq_measured;
    wire [     TW-1:0] seq_work_time;

    assign seq_work_time = seq_work[IMU_TIME_MSB:IMU_TIME_LSB];
    assign seq_anc_at_head = kf_seq_anc_time == kf_q_head_time;
    assign seq_anc_at_hold = kf_seq_anc_time == kf_q_hold_time;
    assign seq_head_ready = kf_q_head_valid && kf_q_head_filled && !kf_q_head_flushed;
    assign seq_head_waits = seq_head_ready && !kf_q_head_late && !kf_q_head_no_origin;
    assign seq_measured = ~(kf_q_head_held | kf_q_head_failed);

    // Choose the next job, the update first and the anchor's catch-up last. The update waits
    // until the current state has taken every stored sample with its beat, since the copy replaces it.
    assign go_update = seq_head_waits && seq_anc_at_head && !kf_rec_full && !kf_ring_cur_ready;
    assign go_skip = seq_head_ready && (kf_q_head_late || kf_q_head_no_origin) && !kf_rec_full;
    assign go_unpark = seq_parked && !kf_ring_full;
    assign go_input = kf_in_pending && !seq_parked && (!kf_ring_full || !kf_q_hold_valid);
    assign go_cur = kf_ring_cur_ready;
    assign go_anc = kf_seq_anc_valid && kf_ring_anc_ready
        && (kf_q_hold_valid ? !seq_anc_at_hold : kf_ring_full && seq_parked);
    assign go_extrap = seq_head_waits && !seq_anc_at_head && kf_tmo_fired
        && !kf_ring_anc_ready && !kf_ring_cur_ready;

    assign kf_seq_hold = kf_seq_anc_valid && kf_q_hold_valid && seq_anc_at_hold;
    assign kf_q_done = (seq_state == ST_WAIT && seq_after == ST_UPD_DONE && eng_done) || seq_skip_done;
    // The current state keeps the tick period of the last applied measurement
    assign eng_cfg = eng_job == JOB_UPDATE ? kf_q_head_cfg
        : eng_job == JOB_CUR_STEP || eng_job == JOB_OUT ? {seq_cur_tick, seq_anc_cfg[CFG_W-TW-1:0]}
        : seq_anc_cfg;

    // Run the sequence
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_state        <= ST_IDLE;
            seq_after        <= ST_IDLE;
            seq_restart      <= 1'b0;
            seq_commit_seen  <= 1'b0;
            seq_work         <= {BW{1'b0}};
            seq_parked       <= 1'b0;
            seq_park         <= {BW{1'b0}};
            seq_newest       <= {BW{1'b0}};
            seq_frame_sample <= {BW{1'b0}};
            seq_cur_tick     <= {TW{1'b0}};
            seq_beat         <= 1'b0;
            seq_cur_time     <= {TW{1'b0}};
            seq_step         <= {TW{1'b0}};
            seq_to_hold      <= {TW{1'b0}};
            seq_part         <= {TW{1'b0}};
            seq_hold_valid   <= 1'b0;
            seq_hold_time    <= {TW{1'b0}};
            seq_anc_cfg      <= {CFG_W{1'b0}};
            seq_anc_updates  <= {UPD_W{1'b0}};
            seq_cur_updates  <= {UPD_W{1'b0}};
            seq_timeout_used <= 1'b0;
            seq_skip_done    <= 1'b0;
            seq_rec_blank    <= 1'b0;
            seq_flags        <= {FLAG_W{1'b0}};
            kf_seq_anc_valid <= 1'b0;
            kf_seq_anc_time  <= {TW{1'b0}};
            kf_in_check      <= 1'b0;
            kf_in_forget     <= 1'b0;
            kf_ring_wr       <= 1'b0;
            kf_ring_wr_data  <= {BW{1'b0}};
            kf_ring_rd       <= 1'b0;
            kf_ring_rd_cur   <= 1'b0;
            kf_ring_anc_adv  <= 1'b0;
            kf_ring_cur_adv  <= 1'b0;
            kf_ring_copy     <= 1'b0;
            kf_ring_flush    <= 1'b0;
            kf_q_pop         <= 1'b0;
            kf_q_flush       <= 1'b0;
            kf_q_keep_head   <= 1'b0;
            eng_start        <= 1'b0;
            eng_job          <= JOB_CUR_STEP;
            eng_dt           <= {TW{1'b0}};
            eng_sample       <= {BW{1'b0}};
            kf_seq_inc       <= {HEM_KF_COUNTERS{1'b0}};
        end else begin
            kf_in_check     <= 1'b0;
            kf_in_forget    <= 1'b0;
            kf_ring_wr      <= 1'b0;
            kf_ring_rd      <= 1'b0;
            kf_ring_anc_adv <= 1'b0;
            kf_ring_cur_adv <= 1'b0;
            kf_ring_copy    <= 1'b0;
            kf_ring_flush   <= 1'b0;
            kf_q_pop        <= 1'b0;
            kf_q_flush      <= 1'b0;
            seq_skip_done   <= 1'b0;
            eng_start       <= 1'b0;
            kf_seq_inc      <= {HEM_KF_COUNTERS{1'b0}};
            if (kf_q_disable) begin
                seq_restart <= 1'b1;
            end
            if (kf_q_busy) begin
                seq_commit_seen <= 1'b1;
            end
            case (seq_state)
                ST_IDLE: begin
                    seq_commit_seen <= kf_q_busy;
                    if (seq_restart) begin
                        // Forget the time origin and the state after a disabling START
                        seq_restart      <= kf_q_disable;
                        seq_parked       <= 1'b0;
                        seq_timeout_used <= 1'b0;
                        kf_seq_anc_valid <= 1'b0;
                        kf_in_forget     <= 1'b1;
                        kf_ring_flush    <= 1'b1;
                        eng_start        <= 1'b1;
                        eng_job          <= JOB_UNINIT;
                        seq_after        <= ST_SETTLE;
                        seq_state        <= ST_WAIT;
                    end else if (!reg_kf_en || kf_q_busy || seq_commit_seen) begin
                        seq_state <= ST_IDLE;
                    end else if (go_update) begin
                        kf_q_keep_head <= 1'b1;
                        eng_start      <= 1'b1;
                        eng_job        <= JOB_UPDATE;
                        eng_sample     <= seq_frame_sample;
                        seq_after      <= ST_UPD_DONE;
                        seq_state      <= ST_WAIT;
                    end else if (go_skip) begin
                        // Write a late or uninitialized record without moving the anchor
                        kf_q_keep_head <= 1'b1;
                        seq_skip_done <= 1'b1;
                        seq_rec_blank <= 1'b1;
                        seq_flags <= {
                            3'b000,
                            kf_q_head_late ? {N{1'b0}} : seq_measured,
                            !eng_initialized,
                            kf_q_head_late,
                            6'b000000
                        };
                        seq_state <= ST_UPD_REC;
                    end else if (go_unpark) begin
                        seq_parked              <= 1'b0;
                        kf_seq_inc[KFC_SAMPLES] <= 1'b1;
                        kf_ring_wr              <= 1'b1;
                        kf_ring_wr_data         <= seq_park;
                        seq_newest              <= seq_park;
                        seq_state               <= ST_SETTLE;
                    end else if (go_input) begin
                        kf_in_check <= 1'b1;
                        seq_state   <= ST_IN_WAIT;
                    end else if (go_cur) begin
                        kf_ring_rd     <= 1'b1;
                        kf_ring_rd_cur <= 1'b1;
                        seq_state      <= ST_CUR_READ;
                    end else if (go_anc) begin
                        kf_ring_rd     <= 1'b1;
                        kf_ring_rd_cur <= 1'b0;
                        seq_state      <= ST_ANC_READ;
                    end else if (go_extrap) begin
                        seq_state <= ST_EXT_DIFF;
                    end
                end

                ST_SETTLE: begin
                    seq_state <= ST_IDLE;
                end

                ST_WAIT: begin
                    if (eng_done) begin
                        seq_state <= seq_after;
                    end
                end

                ST_IN_WAIT: begin
                    if (kf_in_done) begin
                        seq_state <= ST_SETTLE;
                        if (kf_in_origin) begin
                            // Take the sample's time as the new origin
                            kf_seq_anc_valid <= 1'b1;
                            kf_seq_anc_time  <= kf_in_sample[IMU_TIME_MSB:IMU_TIME_LSB];
                            seq_cur_time     <= kf_in_sample[IMU_TIME_MSB:IMU_TIME_LSB];
                            seq_newest       <= kf_in_sample;
                        end
                        if (kf_in_tb_reset) begin
                            // Drop the timeout mark with the flushed measurements
                            kf_seq_inc[KFC_TB_RESET] <= 1'b1;
                            seq_timeout_used         <= 1'b0;
                            kf_ring_flush            <= 1'b1;
                            kf_q_flush               <= 1'b1;
                            eng_start                <= 1'b1;
                            eng_job                  <= JOB_UNINIT;
                            seq_after                <= ST_SETTLE;
                            seq_state                <= ST_WAIT;
                        end
                        if (kf_in_accept && kf_ring_full) begin
                            // Park the sample until the anchor frees the oldest entry
                            seq_parked <= 1'b1;
                            seq_park   <= kf_in_sample;
                        end else if (kf_in_accept) begin
                            kf_seq_inc[KFC_SAMPLES] <= 1'b1;
                            kf_ring_wr              <= 1'b1;
                            kf_ring_wr_data         <= kf_in_sample;
                            seq_newest              <= kf_in_sample;
                        end
                        if (kf_in_drop) begin
                            kf_seq_inc[KFC_DROP_SAMPLE] <= 1'b1;
                        end
                    end
                end

                // Step the current state to the next ring sample
                ST_CUR_READ: begin
                    if (kf_ring_rd_valid) begin
                        seq_work  <= kf_ring_rd_data;
                        seq_state <= ST_CUR_DIFF;
                    end
                end

                ST_CUR_DIFF: begin
                    seq_step  <= seq_work_time - seq_cur_time;
                    seq_state <= eng_initialized ? ST_CUR_GO : ST_CUR_DONE;
                end

                ST_CUR_GO: begin
                    eng_start  <= 1'b1;
                    eng_job    <= JOB_CUR_STEP;
                    eng_dt     <= seq_step;
                    eng_sample <= seq_work;
                    seq_after  <= ST_CUR_DONE;
                    seq_state  <= ST_WAIT;
                end

                ST_CUR_DONE: begin
                    seq_cur_time    <= seq_work_time;
                    kf_ring_cur_adv <= 1'b1;
                    seq_beat        <= !kf_ring_replay;
                    seq_state       <= ST_SETTLE;
                    if (eng_initialized && (!kf_ring_replay || kf_ring_replay_last)) begin
                        // Form the output words after a new sample and at the end of a replay
                        eng_start  <= 1'b1;
                        eng_job    <= JOB_OUT;
                        eng_sample <= seq_work;
                        seq_after  <= ST_OUT_DONE;
                        seq_state  <= ST_WAIT;
                    end
                end

                ST_OUT_DONE: begin
                    seq_state <= ST_SETTLE;
                end

                // Step the anchor to the next ring sample or to the held frame time
                ST_ANC_READ: begin
                    if (kf_ring_rd_valid) begin
                        seq_work       <= kf_ring_rd_data;
                        seq_hold_valid <= kf_q_hold_valid;
                        seq_hold_time  <= kf_q_hold_time;
                        seq_state      <= ST_ANC_DIFF;
                    end
                end

                ST_ANC_DIFF: begin
                    seq_step    <= seq_work_time - kf_seq_anc_time;
                    seq_to_hold <= seq_hold_time - seq_work_time;
                    seq_part    <= seq_hold_time - kf_seq_anc_time;
                    seq_state   <= ST_ANC_GO;
                end

                ST_ANC_GO: begin
                    if (seq_commit_seen || kf_q_busy) begin
                        seq_state <= ST_IDLE;
                    end else if (kf_tmo_fired && seq_hold_valid && seq_to_hold[TW-1]) begin
                        // After a timeout a sample past the frame time stays for later
                        seq_state <= ST_EXT_DIFF;
                    end else if (kf_tmo_fired && seq_hold_valid && seq_to_hold == {TW{1'b0}}) begin
                        // A sample at the frame time leaves without a step
                        kf_ring_anc_adv <= 1'b1;
                        seq_state       <= ST_SETTLE;
                    end else begin
                        // An uninitialized anchor moves without arithmetic
                        eng_start  <= eng_initialized;
                        eng_sample <= seq_work;
                        seq_after  <= ST_SETTLE;
                        seq_state  <= eng_initialized ? ST_WAIT : ST_SETTLE;
                        if (!seq_hold_valid || seq_anc_before) begin
                            eng_job                  <= JOB_ANC_STEP;
                            eng_dt                   <= seq_step;
                            kf_seq_anc_time          <= seq_work_time;
                            kf_ring_anc_adv          <= 1'b1;
                            kf_seq_inc[KFC_RING_ADV] <= !seq_hold_valid;
                        end else begin
                            // The frame-time sample leaves the ring only when it is at the frame time
                            eng_job          <= JOB_ANC_PART;
                            eng_dt           <= seq_part;
                            seq_frame_sample <= seq_work;
                            kf_seq_anc_time  <= seq_hold_time;
                            kf_ring_anc_adv  <= !seq_to_hold[TW-1];
                        end
                    end
                end

                // Extrapolate the anchor to the frame time after a timeout
                ST_EXT_DIFF: begin
                    seq_part  <= kf_q_head_time - kf_seq_anc_time;
                    seq_state <= ST_EXT_CAP;
                end

                ST_EXT_CAP: begin
                    seq_step  <= seq_part > kf_q_head_gap ? kf_q_head_gap : seq_part;
                    seq_state <= ST_EXT_GO;
                end

                ST_EXT_GO: begin
                    if (seq_commit_seen || kf_q_busy) begin
                        seq_state <= ST_IDLE;
                    end else begin
                        eng_start        <= eng_initialized;
                        eng_job          <= JOB_EXTRAP;
                        eng_dt           <= seq_step;
                        eng_sample       <= kf_tmo_sample;
                        seq_frame_sample <= kf_tmo_sample;
                        kf_seq_anc_time  <= kf_q_head_time;
                        seq_timeout_used <= 1'b1;
                        seq_after        <= ST_SETTLE;
                        seq_state        <= eng_initialized ? ST_WAIT : ST_SETTLE;
                    end
                end

                // Take the update's outcome
                // Wait for a START in progress, which may flush the measurement
                ST_UPD_DONE: begin
                    if (kf_q_busy) begin
                        seq_state <= ST_UPD_DONE;
                    end else if (kf_q_head_flushed) begin
                        kf_q_keep_head   <= 1'b0;
                        seq_timeout_used <= 1'b0;
                        kf_q_pop         <= 1'b1;
                        seq_state        <= ST_SETTLE;
                    end else begin
                        seq_timeout_used <= 1'b0;
                        seq_rec_blank <= 1'b0;
                        seq_flags <= {
                            3'b000,
                            eng_flags[KFF_MEASURED_LSB+N-1:KFF_UNINIT],
                            1'b0,
                            eng_flags[KFF_PSEUDO_VZ:KFF_REINIT],
                            seq_timeout_used,
                            eng_flags[KFF_INIT:KFF_APPLIED]
                        };
                        seq_anc_updates <= seq_anc_updates + {{(UPD_W - 1) {1'b0}}, eng_flags[KFF_APPLIED]};
                        seq_anc_cfg <= kf_q_head_cfg;
                        if (eng_flags[KFF_APPLIED]) begin
                            seq_cur_tick <= kf_q_head_cfg[CFG_W-1-:TW];
                        end
                        kf_seq_inc[KFC_UPDATES] <= eng_flags[KFF_APPLIED];
                        kf_seq_inc[KFC_REJECT] <= eng_flags[KFF_REJECTED];
                        kf_seq_inc[KFC_TIMEOUTS] <= seq_timeout_used;
                        seq_state <= ST_UPD_REC;
                    end
                end

                ST_UPD_REC: begin
                    kf_q_keep_head <= kf_q_busy;
                    kf_q_pop       <= !kf_q_busy;
                    seq_state      <= ST_SETTLE;
                    if (kf_q_busy) begin
                        seq_state <= ST_UPD_REC;
                    end else if (seq_flags[KFF_APPLIED]) begin
                        // Re-propagate the current state from the new anchor
                        eng_start  <= 1'b1;
                        eng_job    <= JOB_COPY_CUR;
                        eng_sample <= seq_newest;
                        seq_after <= ST_COPY_DONE;
                        seq_state <= ST_WAIT;
                    end
                end

                ST_COPY_DONE: begin
                    kf_ring_copy    <= 1'b1;
                    seq_cur_time    <= kf_seq_anc_time;
                    seq_cur_updates <= seq_anc_updates;
                    seq_beat        <= 1'b0;
                    seq_state       <= ST_SETTLE;
                    if (kf_ring_empty) begin
                        eng_start  <= 1'b1;
                        eng_job    <= JOB_OUT;
                        eng_sample <= seq_newest;
                        seq_after  <= ST_OUT_DONE;
                        seq_state  <= ST_WAIT;
                    end
                end

                default: begin
                    seq_state <= ST_IDLE;
                end
            endcase
        end
    end

    // Anchor sample before the held frame time
    assign seq_anc_before = seq_hold_valid && !seq_to_hold[TW-1] && seq_to_hold != {TW{1'b0}};

    // Hand the timeout the samples it extrapolates from
    assign kf_seq_head_waits = seq_head_waits;
    assign kf_seq_forget = seq_restart;
    assign kf_seq_newest = seq_newest;
    assign kf_seq_work = seq_work;
    assign kf_seq_tmo_step = seq_state == ST_ANC_GO && !seq_commit_seen && !kf_q_busy && seq_anc_before;

    // Hand over the current state after each OUT
    assign kf_seq_out_done = seq_state == ST_OUT_DONE;
    assign kf_seq_beat = seq_beat;
    assign kf_seq_cur_time = seq_cur_time;
    assign kf_seq_cur_updates = seq_cur_updates;

    // Store the record of the measurement leaving the queue
    assign kf_seq_rec_store = seq_state == ST_UPD_REC && !kf_q_busy;
    assign kf_seq_rec_blank = seq_rec_blank;
    assign kf_seq_rec_count = seq_anc_updates[KFF_UPD_W-1:0];
    assign kf_seq_flags = seq_flags;

endmodule
