// Twist filter ring, replay and anchor rules

module hem_kf_inv #(
    parameter int RING_ADDR_W = 9,
    parameter int CHECK_W     = 128
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 kf_in_done,
    input logic                 kf_in_accept,
    input logic [        127:0] kf_in_sample,
    input logic                 kf_ring_wr,
    input logic [        127:0] kf_ring_wr_data,
    input logic                 kf_ring_rd,
    input logic                 kf_ring_rd_cur,
    input logic                 kf_ring_rd_valid,
    input logic [        127:0] kf_ring_rd_data,
    input logic                 kf_ring_anc_adv,
    input logic                 kf_ring_cur_adv,
    input logic                 kf_ring_copy,
    input logic                 kf_ring_flush,
    input logic [RING_ADDR_W:0] kf_ring_entries,
    input logic                 kf_q_busy,
    input logic                 kf_q_flush,
    input logic                 kf_q_hold_valid,
    input logic [         31:0] kf_q_hold_time,
    input logic                 kf_seq_anc_valid,
    input logic [         31:0] kf_seq_anc_time,
    input logic                 eng_start,
    input logic [          2:0] eng_job,
    input logic [         31:0] eng_dt,
    input logic [        127:0] eng_sample
);

    localparam int PW = RING_ADDR_W + 1;
    localparam int RING = 1 << RING_ADDR_W;
    localparam logic [2:0] JOB_CUR_STEP = 3'd0;
    localparam logic [2:0] JOB_ANC_STEP = 3'd1;
    localparam logic [2:0] JOB_ANC_PART = 3'd2;

    logic [         PW-1:0] ref_wr;
    logic [         PW-1:0] ref_anc;
    logic [         PW-1:0] ref_cur;
    logic [         PW-1:0] ref_stored;
    logic [         PW-1:0] ref_untaken;
    logic [RING_ADDR_W-1:0] ref_rd_slot;
    logic [    CHECK_W-1:0] ref_ring          [RING];
    logic [    CHECK_W-1:0] ref_anc_sample;
    logic [    CHECK_W-1:0] ref_cur_sample;

    logic                   owed;
    logic [    CHECK_W-1:0] owed_sample;
    logic                   rd_pending;
    logic                   rd_from_cur;
    logic [    CHECK_W-1:0] rd_expected;
    logic                   wr_last_valid;
    logic [           31:0] wr_last_time;
    logic                   replay_last_valid;
    logic [           31:0] replay_last_time;

    logic                   anc_job;
    logic                   cur_job;
    logic [           31:0] wr_lead;
    logic [           31:0] replay_lead;
    logic [           31:0] hold_lead;

    // Follow the accepted sample until it is written
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            owed        <= 1'b0;
            owed_sample <= '0;
        end else if (kf_ring_flush) begin
            owed <= 1'b0;
        end else if (kf_in_done && kf_in_accept) begin
            owed        <= 1'b1;
            owed_sample <= kf_in_sample[CHECK_W-1:0];
        end else if (kf_ring_wr) begin
            owed <= 1'b0;
        end
    end

    // Model the ring from the sequencer's requests
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ref_wr            <= '0;
            ref_anc           <= '0;
            ref_cur           <= '0;
            wr_last_valid     <= 1'b0;
            wr_last_time      <= '0;
            replay_last_valid <= 1'b0;
            replay_last_time  <= '0;
        end else if (kf_ring_flush) begin
            ref_wr            <= '0;
            ref_anc           <= '0;
            ref_cur           <= '0;
            wr_last_valid     <= 1'b0;
            replay_last_valid <= 1'b0;
        end else begin
            if (kf_ring_wr) begin
                ref_wr        <= ref_wr + 1'b1;
                wr_last_valid <= 1'b1;
                wr_last_time  <= kf_ring_wr_data[31:0];
            end
            if (kf_ring_anc_adv) ref_anc <= ref_anc + 1'b1;
            if (kf_ring_copy) begin
                ref_cur           <= ref_anc;
                replay_last_valid <= 1'b0;
            end else begin
                if (kf_ring_cur_adv) ref_cur <= ref_cur + 1'b1;
                if (kf_ring_rd_valid && rd_from_cur) begin
                    replay_last_valid <= 1'b1;
                    replay_last_time  <= kf_ring_rd_data[31:0];
                end
            end
        end
    end

    always_ff @(posedge clk) begin
        if (kf_ring_wr) ref_ring[ref_wr[RING_ADDR_W-1:0]] <= kf_ring_wr_data[CHECK_W-1:0];
    end

    // Expect each read to return the sample at its pointer when it was asked for
    assign ref_rd_slot = kf_ring_rd_cur ? ref_cur[RING_ADDR_W-1:0] : ref_anc[RING_ADDR_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_pending  <= 1'b0;
            rd_from_cur <= 1'b0;
            rd_expected <= '0;
        end else if (kf_ring_rd) begin
            rd_pending  <= 1'b1;
            rd_from_cur <= kf_ring_rd_cur;
            rd_expected <= ref_ring[ref_rd_slot];
        end else if (kf_ring_rd_valid) begin
            rd_pending <= 1'b0;
        end
    end

    assign ref_stored     = ref_wr - ref_anc;
    assign ref_untaken    = ref_wr - ref_cur;
    assign ref_anc_sample = ref_ring[ref_anc[RING_ADDR_W-1:0]];
    assign ref_cur_sample = ref_ring[ref_cur[RING_ADDR_W-1:0]];
    assign anc_job        = eng_start && (eng_job == JOB_ANC_STEP || eng_job == JOB_ANC_PART);
    assign cur_job        = eng_start && eng_job == JOB_CUR_STEP;
    assign wr_lead        = kf_ring_wr_data[31:0] - wr_last_time;
    assign replay_lead    = kf_ring_rd_data[31:0] - replay_last_time;
    assign hold_lead      = kf_q_hold_time - kf_seq_anc_time;

    // Every accepted sample is written once, unless a flush drops it
    a_accept_taken :
    assert property (@(posedge clk) disable iff (!rst_n) !(kf_in_done && kf_in_accept) || !owed);

    a_write_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
        !kf_ring_wr || (owed && !kf_ring_flush && kf_ring_wr_data[CHECK_W-1:0] == owed_sample));

    // Nothing is written over a sample the anchor has not passed
    a_ring_no_overrun :
    assert property (@(posedge clk) disable iff (!rst_n) !kf_ring_wr || ref_stored < PW'(RING));

    a_ring_entries :
    assert property (@(posedge clk) disable iff (!rst_n) kf_ring_entries == ref_stored);

    // The anchor stays behind the current state and the current state behind the writes
    a_ring_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
        ref_stored <= PW'(RING) && ref_untaken <= ref_stored);

    a_ring_anc_behind_cur :
    assert property (@(posedge clk) disable iff (!rst_n) !kf_ring_anc_adv || ref_anc != ref_cur);

    a_ring_cur_behind_wr :
    assert property (@(posedge clk) disable iff (!rst_n) !kf_ring_cur_adv || ref_cur != ref_wr);

    // Reads return the stored sample at their pointer, one at a time
    a_ring_read_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        !kf_ring_rd || (!rd_pending && (kf_ring_rd_cur ? ref_cur : ref_anc) != ref_wr));

    a_ring_read_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        !kf_ring_rd_valid || (rd_pending && kf_ring_rd_data[CHECK_W-1:0] == rd_expected));

    // The anchor steps with the oldest stored sample and passes it with a whole step
    a_anchor_sample :
    assert property (@(posedge clk) disable iff (!rst_n) !anc_job || eng_sample[CHECK_W-1:0] == ref_anc_sample);

    a_anchor_step_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(eng_start && eng_job == JOB_ANC_STEP) || kf_ring_anc_adv);

    a_current_sample :
    assert property (@(posedge clk) disable iff (!rst_n) !cur_job || eng_sample[CHECK_W-1:0] == ref_cur_sample);

    // Samples are stored and replayed in time order, and every step goes forward
    a_ring_time_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(kf_ring_wr && wr_last_valid) || (!wr_lead[31] && wr_lead != '0));

    a_replay_time_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(kf_ring_rd_valid && rd_from_cur && replay_last_valid)
        || (!replay_lead[31] && replay_lead != '0));

    a_anchor_forward :
    assert property (@(posedge clk) disable iff (!rst_n) !anc_job || (!eng_dt[31] && eng_dt != '0));

    // The anchor never passes the frame time it is held at
    a_anchor_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(kf_seq_anc_valid && kf_q_hold_valid && !kf_q_flush) || !hold_lead[31]);

endmodule
