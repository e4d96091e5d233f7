// Read-side order checker

module hem_readside_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         frm_commit,
    input logic         frm_desc_start,
    input logic [ 39:0] reg_desc_addr,
    input logic [  2:0] reg_sensor_count,
    input logic [ 15:0] reg_range_min,
    input logic [ 15:0] reg_range_max,
    input logic [ 15:0] reg_snr_min,
    input logic [ 15:0] reg_elev_max,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [127:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         fus_vote_valid,
    input logic [  5:0] fus_vote_out,
    input logic         dma_load_start,
    input logic         dma_load_end,
    input logic [  1:0] half_wr,
    input logic [ 11:0] wr_index,
    input logic [ 94:0] wr_data,
    input logic [  1:0] half_cmp_wr,
    input logic [ 10:0] cmp_addr,
    input logic [ 38:0] cmp_data,
    input logic         wr_end,
    input logic [  5:0] sto_half_state,
    input logic [ 12:0] ing_meta_accepted
);

    localparam logic [2:0] LOADING = 3'd1;
    localparam logic [1:0] FRAME_IDLE = 2'd0;
    localparam logic [1:0] FRAME_SETUP = 2'd1;
    localparam logic [1:0] FRAME_RUN = 2'd2;

    logic [ 1:0] frame_state;
    logic [ 3:0] lists_done;
    logic [ 3:0] lists_due;
    logic        vote_seen;
    logic [12:0] beats_due;
    logic [ 2:0] desc_left;
    logic        list_beat;
    logic        list_open;
    logic [15:0] beat_range;
    logic [15:0] beat_snr;
    logic [15:0] beat_el;
    logic [16:0] beat_el_size;
    logic        beat_err;
    logic        beat_accepted;

    logic [12:0] ref_good;
    logic [12:0] ref_accepted;
    logic        ref_err;
    logic [32:0] ref_record    [0:4095];
    logic [11:0] ref_index     [0:4095];

    logic        wr_any;
    logic        cmp_any;
    logic [12:0] wr_count;
    logic [12:0] cmp_count;
    logic [12:0] cmp_words;
    logic [32:0] wr_expect;
    logic [12:0] cmp_even;
    logic [12:0] cmp_odd;
    logic        cmp_low_ok;
    logic        cmp_high_ok;
    logic        half_loading;

    // Follow the frame: commit, descriptor start, the vote, then every list end at the store, one
    // for each sensor and one for each sensor of the vote set
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frame_state <= FRAME_IDLE;
            lists_done  <= '0;
            lists_due   <= '0;
            vote_seen   <= 1'b0;
        end else begin
            case (frame_state)
                FRAME_IDLE: if (frm_commit) frame_state <= FRAME_SETUP;
                FRAME_SETUP:
                if (frm_desc_start) begin
                    frame_state <= FRAME_RUN;
                    lists_done  <= '0;
                    vote_seen   <= 1'b0;
                end
                default: begin
                    if (wr_end) lists_done <= lists_done + 4'd1;
                    if (fus_vote_valid) begin
                        vote_seen <= 1'b1;
                        lists_due <= 4'(reg_sensor_count) + 4'($countones(fus_vote_out));
                    end
                    if (vote_seen && lists_done + 4'(wr_end) == lists_due) frame_state <= FRAME_IDLE;
                end
            endcase
        end
    end

    // Count the beats requested and not yet returned
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) beats_due <= '0;
        else
            beats_due <= beats_due + (m_axi_arvalid && m_axi_arready ? 13'(m_axi_arlen) + 13'd1 : 13'd0)
                - 13'(m_axi_rvalid && m_axi_rready);
    end

    // Skip the descriptor beats of a frame
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) desc_left <= '0;
        else if (frm_desc_start) desc_left <= reg_sensor_count;
        else if (m_axi_rvalid && m_axi_rready && desc_left != 3'd0) desc_left <= desc_left - 3'd1;
    end

    // Judge a list beat by the gates of the specification
    assign list_beat = m_axi_rvalid && m_axi_rready && desc_left == 3'd0;
    assign beat_range = m_axi_rdata[15:0];
    assign beat_el = m_axi_rdata[47:32];
    assign beat_snr = m_axi_rdata[79:64];
    assign beat_err = m_axi_rresp[1];
    assign beat_el_size = beat_el[15] ? 17'h10000 - {1'b0, beat_el} : {1'b0, beat_el};
    assign beat_accepted = !m_axi_rdata[80] && beat_range >= reg_range_min && beat_range <= reg_range_max
        && beat_snr >= reg_snr_min && beat_el_size <= {1'b0, reg_elev_max};

    // Note every record up to the first error beat, and the input index of every ordinal
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            list_open    <= 1'b0;
            ref_good     <= '0;
            ref_accepted <= '0;
            ref_err      <= 1'b0;
        end else if (dma_load_start) begin
            list_open    <= 1'b1;
            ref_good     <= '0;
            ref_accepted <= '0;
            ref_err      <= 1'b0;
        end else begin
            if (dma_load_end) list_open <= 1'b0;
            if (list_beat && beat_err) ref_err <= 1'b1;
            if (list_beat && !beat_err && !ref_err) begin
                ref_good <= ref_good + 13'd1;
                if (beat_accepted) ref_accepted <= ref_accepted + 13'd1;
            end
        end
    end

    always_ff @(posedge clk) begin
        if (list_beat && !beat_err && !ref_err && !ref_good[12]) begin
            ref_record[ref_good[11:0]] <= {beat_range, beat_accepted, m_axi_rdata[63:48]};
            if (beat_accepted && !ref_accepted[12]) ref_index[ref_accepted[11:0]] <= ref_good[11:0];
        end
    end

    // Count the writes into the store halves
    assign wr_any       = half_wr != 2'b00;
    assign cmp_any      = half_cmp_wr != 2'b00;
    assign cmp_words    = (ref_accepted + 13'd1) >> 1;
    assign half_loading = sto_half_state[2:0] == LOADING || sto_half_state[5:3] == LOADING;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_count  <= '0;
            cmp_count <= '0;
        end else if (dma_load_start) begin
            wr_count  <= '0;
            cmp_count <= '0;
        end else begin
            if (wr_any) wr_count <= wr_count + 13'd1;
            if (cmp_any) cmp_count <= cmp_count + 13'd1;
        end
    end

    // Look up what the write must carry
    assign wr_expect   = ref_record[wr_index];
    assign cmp_even    = {1'b0, cmp_addr, 1'b0};
    assign cmp_odd     = {1'b0, cmp_addr, 1'b1};
    assign cmp_low_ok  = cmp_data[11:0] == ref_index[cmp_even[11:0]];
    assign cmp_high_ok = cmp_odd >= ref_accepted || cmp_data[23:12] == ref_index[cmp_odd[11:0]];

    // Rules of the neighbours that the read-side proof assumes
    a_commit_after_lists :
    assert property (@(posedge clk) disable iff (!rst_n)
        frm_commit |-> frame_state == FRAME_IDLE && sto_half_state == 6'd0)
    else $error("hem_readside_chk: frame committed with a list or a half still in use in %m");

    a_desc_after_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        frm_desc_start |-> frame_state == FRAME_SETUP && !frm_commit)
    else $error("hem_readside_chk: descriptor read started outside a committed frame in %m");

    a_settings_held :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        frm_commit
    ) |-> $stable(
        {reg_sensor_count, reg_desc_addr, reg_range_min, reg_range_max, reg_snr_min, reg_elev_max}
    ))
    else $error("hem_readside_chk: list settings changed away from a frame commit in %m");

    a_beat_requested :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> beats_due != 13'd0)
    else $error("hem_readside_chk: read data without a request in %m");

    // Records from the read data to the store writes
    a_beat_in_list :
    assert property (@(posedge clk) disable iff (!rst_n) list_beat |-> list_open)
    else $error("hem_readside_chk: list beat outside a list in %m");

    a_wr_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_any |-> {1'b0, wr_index} == wr_count && wr_count < ref_good)
    else
        $error(
            "hem_readside_chk: entry %0d written as write %0d with %0d records read in %m",
            $sampled(
                wr_index
            ),
            $sampled(
                wr_count
            ),
            $sampled(
                ref_good
            )
        );

    a_wr_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_any && {1'b0, wr_index} < ref_good |-> {wr_data[94:79], wr_data[78], wr_data[69:54]} == wr_expect)
    else
        $error(
            "hem_readside_chk: entry %0d carries range %0h accepted %0b Doppler %0h, the record has %0h %0b %0h in %m",
            $sampled(
                wr_index
            ),
            $sampled(
                wr_data[94:79]
            ),
            $sampled(
                wr_data[78]
            ),
            $sampled(
                wr_data[69:54]
            ),
            $sampled(
                wr_expect[32:17]
            ),
            $sampled(
                wr_expect[16]
            ),
            $sampled(
                wr_expect[15:0]
            )
        );

    a_cmp_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmp_any |-> {2'b00, cmp_addr} == cmp_count && cmp_even < ref_accepted)
    else
        $error(
            "hem_readside_chk: compaction word %0d written as word %0d with %0d accepted in %m",
            $sampled(
                cmp_addr
            ),
            $sampled(
                cmp_count
            ),
            $sampled(
                ref_accepted
            )
        );

    a_cmp_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmp_any && cmp_even < ref_accepted |-> cmp_low_ok && cmp_high_ok)
    else
        $error(
            "hem_readside_chk: compaction word %0d holds %0h in %m",
            $sampled(
                cmp_addr
            ),
            $sampled(
                cmp_data[23:0]
            )
        );

    a_end_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_end |-> wr_count == ref_good && cmp_count == cmp_words && ing_meta_accepted == ref_accepted
        && half_loading)
    else
        $error(
            "hem_readside_chk: list end after %0d entries and %0d compaction words, %0d records and %0d accepted read in %m",
            $sampled(
                wr_count
            ),
            $sampled(
                cmp_count
            ),
            $sampled(
                ref_good
            ),
            $sampled(
                ref_accepted
            )
        );

endmodule

bind hem_top hem_readside_chk u_hem_readside_chk (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .frm_commit       (frm_commit),
    .frm_desc_start   (frm_desc_start),
    .reg_desc_addr    (reg_desc_addr),
    .reg_sensor_count (reg_sensor_count),
    .reg_range_min    (reg_range_min),
    .reg_range_max    (reg_range_max),
    .reg_snr_min      (reg_snr_min),
    .reg_elev_max     (reg_elev_max),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rdata      (m_axi_rdata),
    .m_axi_rresp      (m_axi_rresp),
    .fus_vote_valid   (fus_vote_valid),
    .fus_vote_out     (fus_vote_out),
    .dma_load_start   (dma_load_start),
    .dma_load_end     (dma_load_end),
    .half_wr          (u_store.sto_half_wr),
    .wr_index         (u_store.sto_wr_index_s1),
    .wr_data          (u_store.sto_wr_data_s1),
    .half_cmp_wr      (u_store.sto_half_cmp_wr),
    .cmp_addr         (u_store.sto_cmp_addr_s1),
    .cmp_data         (u_store.sto_cmp_data_s1),
    .wr_end           (u_store.sto_wr_end_s1),
    .sto_half_state   (u_store.sto_half_state),
    .ing_meta_accepted(ing_meta_accepted)
);
