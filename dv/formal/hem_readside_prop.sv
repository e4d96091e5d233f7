// Read-side order proof wrapper

`include "hem_states.vh"

module hem_readside_prop (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [127:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         frm_commit,
    input logic         frm_desc_start,
    input logic [ 39:0] reg_desc_addr,
    input logic [  2:0] reg_sensor_count,
    input logic [ 15:0] reg_range_min,
    input logic [ 15:0] reg_range_max,
    input logic [ 15:0] reg_snr_min,
    input logic [ 15:0] reg_elev_max,
    input logic         hyp_fit_take,
    input logic         hyp_fit_release,
    input logic         gnd_lab_start,
    input logic         lab_done,
    input logic         fus_vote_valid,
    input logic [  5:0] fus_vote_out,
    input logic [  3:0] watch
);

    localparam int LIST_MAX = 8;
    localparam int REF_W = 4;

    localparam logic [1:0] FRAME_IDLE = 2'd0;
    localparam logic [1:0] FRAME_SETUP = 2'd1;
    localparam logic [1:0] FRAME_RUN = 2'd2;

    logic         sto_load_ready;

    // DMA read side
    logic [  3:0] m_axi_arid;
    logic [ 39:0] m_axi_araddr;
    logic [  7:0] m_axi_arlen;
    logic [  2:0] m_axi_arsize;
    logic [  1:0] m_axi_arburst;
    logic [  3:0] m_axi_arcache;
    logic [  2:0] m_axi_arprot;
    logic         m_axi_arvalid;
    logic         m_axi_rready;
    logic         dma_desc_ar_done;
    logic         dma_desc_done;
    logic         dma_load_start;
    logic [  2:0] dma_load_sensor;
    logic [ 12:0] dma_load_count;
    logic [  1:0] dma_load_fail;
    logic [ 39:0] dma_load_label_addr;
    logic         dma_load_relabel;
    logic         dma_rec_valid;
    logic [127:0] dma_rec_data;
    logic         dma_load_end;
    logic         dma_load_rd_err;
    logic         dma_err_desc_inc;
    logic         dma_err_rresp_inc;

    hem_dma_rd u_dma (
        .clk                (clk),
        .rst_n              (rst_n),
        .m_axi_arid         (m_axi_arid),
        .m_axi_araddr       (m_axi_araddr),
        .m_axi_arlen        (m_axi_arlen),
        .m_axi_arsize       (m_axi_arsize),
        .m_axi_arburst      (m_axi_arburst),
        .m_axi_arcache      (m_axi_arcache),
        .m_axi_arprot       (m_axi_arprot),
        .m_axi_arvalid      (m_axi_arvalid),
        .m_axi_arready      (m_axi_arready),
        .m_axi_rid          (m_axi_rid),
        .m_axi_rdata        (m_axi_rdata),
        .m_axi_rresp        (m_axi_rresp),
        .m_axi_rlast        (m_axi_rlast),
        .m_axi_rvalid       (m_axi_rvalid),
        .m_axi_rready       (m_axi_rready),
        .frm_desc_start     (frm_desc_start),
        .reg_desc_addr      (reg_desc_addr),
        .reg_sensor_count   (reg_sensor_count),
        .sto_load_ready     (sto_load_ready),
        .fus_vote_valid     (fus_vote_valid),
        .fus_vote_out       (fus_vote_out),
        .dma_desc_ar_done   (dma_desc_ar_done),
        .dma_desc_done      (dma_desc_done),
        .dma_load_start     (dma_load_start),
        .dma_load_sensor    (dma_load_sensor),
        .dma_load_count     (dma_load_count),
        .dma_load_fail      (dma_load_fail),
        .dma_load_label_addr(dma_load_label_addr),
        .dma_load_relabel   (dma_load_relabel),
        .dma_rec_valid      (dma_rec_valid),
        .dma_rec_data       (dma_rec_data),
        .dma_load_end       (dma_load_end),
        .dma_load_rd_err    (dma_load_rd_err),
        .dma_err_desc_inc   (dma_err_desc_inc),
        .dma_err_rresp_inc  (dma_err_rresp_inc)
    );

    // Ingest
    logic        ing_det_valid;
    logic        ing_det_end;
    logic [ 2:0] ing_det_sensor;
    logic [11:0] ing_det_index;
    logic [15:0] ing_det_az;
    logic [15:0] ing_det_el;
    logic [15:0] ing_det_doppler;
    logic [ 7:0] ing_det_weight;
    logic        ing_det_accepted;
    logic [15:0] ing_det_range;
    logic        ing_cmp_valid;
    logic [10:0] ing_cmp_addr;
    logic [38:0] ing_cmp_data;
    logic [ 2:0] ing_meta_sensor;
    logic [12:0] ing_meta_count;
    logic [12:0] ing_meta_accepted;
    logic [ 1:0] ing_meta_fail;
    logic [39:0] ing_meta_label_addr;
    logic [ 5:0] ing_meta_az_span;
    logic [ 5:0] ing_meta_el_span;
    logic [15:0] ing_drop_invalid;
    logic [15:0] ing_drop_range;
    logic [15:0] ing_drop_snr;
    logic [15:0] ing_drop_elev;

    hem_ingest u_ingest (
        .clk                (clk),
        .rst_n              (rst_n),
        .frm_commit         (frm_commit),
        .reg_range_min      (reg_range_min),
        .reg_range_max      (reg_range_max),
        .reg_snr_min        (reg_snr_min),
        .reg_elev_max       (reg_elev_max),
        .dma_load_start     (dma_load_start),
        .dma_load_sensor    (dma_load_sensor),
        .dma_load_count     (dma_load_count),
        .dma_load_fail      (dma_load_fail),
        .dma_load_label_addr(dma_load_label_addr),
        .dma_load_relabel   (dma_load_relabel),
        .dma_rec_valid      (dma_rec_valid),
        .dma_rec_data       (dma_rec_data),
        .dma_load_end       (dma_load_end),
        .dma_load_rd_err    (dma_load_rd_err),
        .ing_det_valid      (ing_det_valid),
        .ing_det_end        (ing_det_end),
        .ing_det_sensor     (ing_det_sensor),
        .ing_det_index      (ing_det_index),
        .ing_det_az         (ing_det_az),
        .ing_det_el         (ing_det_el),
        .ing_det_doppler    (ing_det_doppler),
        .ing_det_weight     (ing_det_weight),
        .ing_det_accepted   (ing_det_accepted),
        .ing_det_range      (ing_det_range),
        .ing_cmp_valid      (ing_cmp_valid),
        .ing_cmp_addr       (ing_cmp_addr),
        .ing_cmp_data       (ing_cmp_data),
        .ing_meta_sensor    (ing_meta_sensor),
        .ing_meta_count     (ing_meta_count),
        .ing_meta_accepted  (ing_meta_accepted),
        .ing_meta_fail      (ing_meta_fail),
        .ing_meta_label_addr(ing_meta_label_addr),
        .ing_meta_az_span   (ing_meta_az_span),
        .ing_meta_el_span   (ing_meta_el_span),
        .ing_drop_invalid   (ing_drop_invalid),
        .ing_drop_range     (ing_drop_range),
        .ing_drop_snr       (ing_drop_snr),
        .ing_drop_elev      (ing_drop_elev)
    );

    // Direction-cosine unit, mount setup not run
    logic        dcu_setup_done;
    logic        dcu_ent_valid;
    logic        dcu_ent_end;
    logic [11:0] dcu_ent_index;
    logic [94:0] dcu_ent_data;

    hem_dcu u_dcu (
        .clk             (clk),
        .rst_n           (rst_n),
        .frm_setup_start (1'b0),
        .reg_mount_yaw   (96'd0),
        .reg_mount_pitch (96'd0),
        .reg_mount_roll  (96'd0),
        .cal_corr        (288'd0),
        .cal_corr_apply  (1'b0),
        .ing_det_valid   (ing_det_valid),
        .ing_det_end     (ing_det_end),
        .ing_det_sensor  (ing_det_sensor),
        .ing_det_index   (ing_det_index),
        .ing_det_az      (ing_det_az),
        .ing_det_el      (ing_det_el),
        .ing_det_doppler (ing_det_doppler),
        .ing_det_weight  (ing_det_weight),
        .ing_det_accepted(ing_det_accepted),
        .ing_det_range   (ing_det_range),
        .dcu_setup_done  (dcu_setup_done),
        .dcu_cal_geom    (),
        .dcu_ent_valid   (dcu_ent_valid),
        .dcu_ent_end     (dcu_ent_end),
        .dcu_ent_index   (dcu_ent_index),
        .dcu_ent_data    (dcu_ent_data)
    );

    // Store, read ports idle
    logic          sto_fit_ready;
    logic [   2:0] sto_fit_sensor;
    logic [  12:0] sto_fit_count;
    logic [  12:0] sto_fit_accepted;
    logic [   1:0] sto_fit_fail;
    logic [  39:0] sto_fit_label_addr;
    logic [   5:0] sto_fit_az_span;
    logic [   5:0] sto_fit_el_span;
    logic          sto_fscan_ready;
    logic          sto_fscan_valid;
    logic [1263:0] sto_fscan_data;
    logic          sto_rd_valid;
    logic [  78:0] sto_rd_data;
    logic          sto_cmp_valid;
    logic [  38:0] sto_cmp_data;
    logic          sto_lscan_valid;
    logic [1519:0] sto_lscan_data;
    logic [   5:0] sto_half_state;

    hem_store u_store (
        .clk                (clk),
        .rst_n              (rst_n),
        .frm_commit         (frm_commit),
        .dma_load_start     (dma_load_start),
        .dcu_ent_valid      (dcu_ent_valid),
        .dcu_ent_end        (dcu_ent_end),
        .dcu_ent_index      (dcu_ent_index),
        .dcu_ent_data       (dcu_ent_data),
        .ing_cmp_valid      (ing_cmp_valid),
        .ing_cmp_addr       (ing_cmp_addr),
        .ing_cmp_data       (ing_cmp_data),
        .ing_meta_sensor    (ing_meta_sensor),
        .ing_meta_count     (ing_meta_count),
        .ing_meta_accepted  (ing_meta_accepted),
        .ing_meta_fail      (ing_meta_fail),
        .ing_meta_label_addr(ing_meta_label_addr),
        .ing_meta_az_span   (ing_meta_az_span),
        .ing_meta_el_span   (ing_meta_el_span),
        .hyp_fit_take       (hyp_fit_take),
        .hyp_fit_release    (hyp_fit_release),
        .gnd_half_take      (1'b0),
        .gnd_lab_start      (gnd_lab_start),
        .lab_done           (lab_done),
        .scr_scan_valid     (1'b0),
        .scr_scan_row       (8'd0),
        .smp_rd_valid       (1'b0),
        .smp_rd_index       (12'd0),
        .smp_cmp_valid      (1'b0),
        .smp_cmp_addr       (11'd0),
        .ref_scan_valid     (1'b0),
        .ref_scan_row       (8'd0),
        .lab_scan_valid     (1'b0),
        .lab_scan_row       (8'd0),
        .gnd_scan_valid     (1'b0),
        .gnd_scan_row       (8'd0),
        .sto_load_ready     (sto_load_ready),
        .sto_fit_ready      (sto_fit_ready),
        .sto_fit_sensor     (sto_fit_sensor),
        .sto_fit_count      (sto_fit_count),
        .sto_fit_accepted   (sto_fit_accepted),
        .sto_fit_fail       (sto_fit_fail),
        .sto_fit_label_addr (sto_fit_label_addr),
        .sto_fit_az_span    (sto_fit_az_span),
        .sto_fit_el_span    (sto_fit_el_span),
        .sto_fscan_ready    (sto_fscan_ready),
        .sto_fscan_valid    (sto_fscan_valid),
        .sto_fscan_data     (sto_fscan_data),
        .sto_rd_valid       (sto_rd_valid),
        .sto_rd_data        (sto_rd_data),
        .sto_cmp_valid      (sto_cmp_valid),
        .sto_cmp_data       (sto_cmp_data),
        .sto_rscan_valid    (),
        .sto_rscan_data     (),
        .sto_lscan_valid    (sto_lscan_valid),
        .sto_lscan_data     (sto_lscan_data),
        .sto_gscan_valid    (),
        .sto_gscan_data     (),
        .sto_half_state     (sto_half_state)
    );

    logic             started = 1'b0;
    logic             past_run;
    logic             ar_take;
    logic             r_take;
    logic [      5:0] beats_due;

    logic [      1:0] frame_state;
    logic [      2:0] desc_left;
    logic [      2:0] lists_done;
    logic             list_beat;
    logic             list_open;

    logic [     15:0] beat_range;
    logic [     15:0] beat_snr;
    logic [     15:0] beat_el;
    logic             beat_err;
    logic             beat_accepted;
    logic [     15:0] desc_count;

    logic [REF_W-1:0] ref_beats;
    logic [REF_W-1:0] ref_good;
    logic [REF_W-1:0] ref_accepted;
    logic             ref_err;
    logic [      2:0] lists_started;
    logic             vote_seen;
    logic [      5:0] vote_set;
    logic [      2:0] lists_due;
    logic [      5:0] configured;

    logic             watch_seen;
    logic             watch_accepted;
    logic [     15:0] watch_doppler;
    logic [     15:0] watch_range;
    logic [REF_W-1:0] watch_ordinal;

    logic             wr_any;
    logic             cmp_any;
    logic             list_end;
    logic [     11:0] wr_index;
    logic [     94:0] wr_data;
    logic [     10:0] cmp_addr;
    logic [     38:0] cmp_data;
    logic [     11:0] cmp_watch;
    logic [REF_W-1:0] wr_count;
    logic [REF_W-1:0] cmp_count;
    logic [REF_W-1:0] cmp_words;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    assign ar_take = m_axi_arvalid && m_axi_arready;
    assign r_take  = m_axi_rvalid && m_axi_rready;

    // Memory: read data only for requested beats, RLAST left free
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) beats_due <= '0;
        else beats_due <= beats_due + (ar_take ? 6'(m_axi_arlen[3:0]) + 6'd1 : 6'd0) - 6'(r_take);
    end

    always_comb if (rst_n && m_axi_rvalid) assume (beats_due != 6'd0);

    // Follow the frame: commit, descriptor start, the vote, then every list end at the store,
    // one for each sensor and one for each sensor of the vote set
    assign configured = 6'((7'd1 << reg_sensor_count) - 7'd1);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frame_state <= FRAME_IDLE;
            desc_left <= '0;
            lists_done <= '0;
            lists_started <= '0;
            vote_seen <= 1'b0;
            vote_set <= '0;
            lists_due <= '0;
        end else begin
            if (dma_load_start) lists_started <= lists_started + 1'b1;
            case (frame_state)
                FRAME_IDLE: if (frm_commit) frame_state <= FRAME_SETUP;
                FRAME_SETUP:
                if (frm_desc_start) begin
                    frame_state <= FRAME_RUN;
                    desc_left <= reg_sensor_count;
                    lists_done <= '0;
                    lists_started <= '0;
                    vote_seen <= 1'b0;
                    vote_set <= '0;
                end
                default: begin
                    if (list_end) lists_done <= lists_done + 1'b1;
                    if (fus_vote_valid) begin
                        vote_seen <= 1'b1;
                        vote_set  <= fus_vote_out;
                        lists_due <= reg_sensor_count + 3'($countones(fus_vote_out));
                    end
                    if (vote_seen && lists_done + 3'(list_end) == lists_due) frame_state <= FRAME_IDLE;
                end
            endcase
            if (r_take && desc_left != 3'd0) desc_left <= desc_left - 1'b1;
        end
    end

    // Fusion: one vote per frame, naming configured sensors only, at any time after the descriptor
    // start. The hand-overs place it after the last refinement, later than this allows.
    always_comb begin
        if (fus_vote_valid) assume (frame_state == FRAME_RUN && !vote_seen && (fus_vote_out & ~configured) == 6'd0);
    end

    // Hypothesis controller: a release only while a half is FITTING and none is REFINING. Takes,
    // label starts and label ends are left free, because the store ignores a hand-over that the
    // half states do not allow.
    always_comb begin
        if (hyp_fit_release)
            assume ((sto_half_state[2:0] == HALF_FITTING || sto_half_state[5:3] == HALF_FITTING)
                    && sto_half_state[2:0] != HALF_REFINING && sto_half_state[5:3] != HALF_REFINING);
    end

    // Frame controller: one frame at a time, two sensors at most, settings fixed within a frame
    always_comb begin
        assume (reg_sensor_count >= 3'd1 && reg_sensor_count <= 3'd2);
        assume (reg_desc_addr[6:0] == 7'd0);
        if (frm_commit) assume (frame_state == FRAME_IDLE && sto_half_state == 6'd0);
        if (frm_desc_start) assume (frame_state == FRAME_SETUP && !frm_commit);
    end

    always_ff @(posedge clk) past_run <= rst_n && !frm_commit;

    always_ff @(posedge clk) begin
        if (started && rst_n && past_run && frame_state != FRAME_IDLE) begin
            assume (reg_sensor_count == $past(reg_sensor_count));
            assume (reg_desc_addr == $past(reg_desc_addr));
            assume (reg_range_min == $past(reg_range_min));
            assume (reg_range_max == $past(reg_range_max));
            assume (reg_snr_min == $past(reg_snr_min));
            assume (reg_elev_max == $past(reg_elev_max));
        end
    end

    // Lists of at most eight records, larger counts only where the descriptor is refused
    assign desc_count = m_axi_rdata[63:48];

    always_comb begin
        if (rst_n && m_axi_rvalid && desc_left != 3'd0)
            assume (desc_count <= LIST_MAX || desc_count > 16'd4096);
    end

    // Judge a list beat by the gates of the specification
    assign list_beat     = r_take && desc_left == 3'd0;
    assign beat_range    = m_axi_rdata[15:0];
    assign beat_el       = m_axi_rdata[47:32];
    assign beat_snr      = m_axi_rdata[79:64];
    assign beat_err      = m_axi_rresp[1];
    assign beat_accepted = spec_accept(beat_range, beat_el, beat_snr, m_axi_rdata[80]);

    // Count the records that the list must deliver, and note the watched one
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            list_open      <= 1'b0;
            ref_beats      <= '0;
            ref_good       <= '0;
            ref_accepted   <= '0;
            ref_err        <= 1'b0;
            watch_seen     <= 1'b0;
            watch_accepted <= 1'b0;
            watch_doppler  <= '0;
            watch_range    <= '0;
            watch_ordinal  <= '0;
        end else if (dma_load_start) begin
            list_open    <= 1'b1;
            ref_beats    <= '0;
            ref_good     <= '0;
            ref_accepted <= '0;
            ref_err      <= 1'b0;
            watch_seen   <= 1'b0;
        end else begin
            if (dma_load_end) list_open <= 1'b0;
            if (list_beat) ref_beats <= ref_beats + 1'b1;
            if (list_beat && beat_err) ref_err <= 1'b1;
            if (list_beat && !beat_err && !ref_err) begin
                ref_good <= ref_good + 1'b1;
                if (beat_accepted) ref_accepted <= ref_accepted + 1'b1;
                if (ref_good == watch) begin
                    watch_seen     <= 1'b1;
                    watch_accepted <= beat_accepted;
                    watch_doppler  <= m_axi_rdata[63:48];
                    watch_range    <= m_axi_rdata[15:0];
                    watch_ordinal  <= ref_accepted;
                end
            end
        end
    end

    // Writes into the store halves
    assign wr_any    = u_store.sto_half_wr != 2'b00;
    assign cmp_any   = u_store.sto_half_cmp_wr != 2'b00;
    assign list_end  = u_store.sto_wr_end_s1;
    assign wr_index  = u_store.sto_wr_index_s1;
    assign wr_data   = u_store.sto_wr_data_s1;
    assign cmp_addr  = u_store.sto_cmp_addr_s1;
    assign cmp_data  = u_store.sto_cmp_data_s1;
    assign cmp_watch = watch_ordinal[0] ? cmp_data[23:12] : cmp_data[11:0];
    assign cmp_words = (ref_accepted + 1'b1) >> 1;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_count  <= '0;
            cmp_count <= '0;
        end else if (dma_load_start) begin
            wr_count  <= '0;
            cmp_count <= '0;
        end else begin
            if (wr_any) wr_count <= wr_count + 1'b1;
            if (cmp_any) cmp_count <= cmp_count + 1'b1;
        end
    end

    // One record position watched over the whole run
    always_comb assume (watch < LIST_MAX);
    always_ff @(posedge clk) if (started) assume (watch == $past(watch));

    // List beats only within a list
    a_beat_in_list :
    assert property (@(posedge clk) disable iff (!rst_n) !list_beat || list_open);

    // Entries in list order, each once, never ahead of the records read
    a_wr_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !wr_any || (wr_index == 12'(wr_count) && wr_count < ref_good));

    // The watched record keeps its Doppler, its gate result and its range
    a_wr_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(wr_any && wr_index == 12'(watch))
        || (watch_seen && wr_data[69:54] == watch_doppler && wr_data[78] == watch_accepted
            && wr_data[94:79] == watch_range));

    // Compaction words in order, the watched record under its ordinal
    a_cmp_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cmp_any || (cmp_addr == 11'(cmp_count) && {cmp_count, 1'b0} < {1'b0, ref_accepted}));
    a_cmp_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(cmp_any && watch_seen && watch_accepted && cmp_addr == 11'(watch_ordinal >> 1))
        || cmp_watch == 12'(watch));

    // At the end of a list every record is written and every accepted one indexed
    a_end_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        !list_end || (wr_count == ref_good && cmp_count == cmp_words && ing_meta_accepted == 13'(ref_accepted)
        && (sto_half_state[2:0] == HALF_LOADING || sto_half_state[5:3] == HALF_LOADING)));

    // Reach a watched write, a whole list, a list cut by a read error, the second list of a frame and
    // a relabel list
    c_watch_written :
    cover property (@(posedge clk) disable iff (!rst_n)
        wr_any && wr_index == 12'd2 && watch == 4'd2 && watch_accepted);
    c_list_end :
    cover property (@(posedge clk) disable iff (!rst_n)
        list_end && wr_count >= 4'd3 && cmp_count >= 4'd1);
    c_error_end :
    cover property (@(posedge clk) disable iff (!rst_n) list_end && ref_err && wr_count >= 4'd1);
    c_second_list :
    cover property (@(posedge clk) disable iff (!rst_n)
        wr_any && lists_started == 3'd2 && lists_done == 3'd1);
    c_relabel_list :
    cover property (@(posedge clk) disable iff (!rst_n) list_end && dma_load_relabel && wr_count >= 4'd2);

    // Invariants for the induction, each a fact about reachable states

    // State codes copied from the DMA and ingest, which keep them local, so a change there must follow here
    localparam logic [2:0] RD_IDLE = 3'd0;
    localparam logic [2:0] RD_DESC = 3'd1;
    localparam logic [2:0] RD_WAIT = 3'd2;
    localparam logic [2:0] RD_SKIP = 3'd3;
    localparam logic [2:0] RD_LIST = 3'd4;
    localparam logic [2:0] RD_END = 3'd5;
    localparam logic [2:0] RD_VOTE = 3'd6;
    localparam logic [1:0] ING_IDLE = 2'd0;
    localparam logic [1:0] ING_FLUSH = 2'd1;
    localparam logic [1:0] ING_SCAN = 2'd2;
    localparam logic [1:0] ING_SPAN = 2'd3;
    localparam int DCU_LAT = 33;
    localparam int CORDIC_LAT = 23;

    logic [REF_W-1:0] n_rec;
    logic [REF_W-1:0] n_det;
    logic [REF_W-1:0] n_ent;

    logic [      2:0] dma_state;
    logic             loading;
    logic             listing;
    logic [     12:0] ar_beats;
    logic [     12:0] split_left;
    logic             ing_busy;
    logic [DCU_LAT:1] dcu_v;
    logic [DCU_LAT:1] dcu_e;
    logic [     11:0] dcu_idx      [1:DCU_LAT];
    logic [     15:0] dcu_doppler  [1:DCU_LAT];
    logic             dcu_acc      [1:DCU_LAT];
    logic [     15:0] dcu_range    [1:DCU_LAT];
    logic [      5:0] dcu_ahead    [0:DCU_LAT];
    logic [      5:0] dcu_ends;
    logic [DCU_LAT:1] dcu_e_from;
    logic             pre_flush;
    logic [      6:0] tokens;
    logic [      4:0] cmp_sent;
    logic [     12:0] ordinal;
    logic             acc_rec;
    logic             acc_s1;
    logic             acc_s2;
    logic             watch_at_rec;
    logic             watch_at_s1;
    logic             watch_at_s2;
    logic             watch_past;
    logic [      5:0] vote_taken;
    logic [      2:0] relabels_started;

    // Gate decision of the specification for a record's fields
    function automatic logic spec_accept(input logic [15:0] range, input logic [15:0] el,
                                         input logic [15:0] snr, input logic invalid);
        logic [16:0] size;
        size = el[15] ? 17'h10000 - {1'b0, el} : {1'b0, el};
        return !invalid && range >= reg_range_min && range <= reg_range_max && snr >= reg_snr_min
            && size <= {1'b0, reg_elev_max};
    endfunction

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            n_rec <= '0;
            n_det <= '0;
            n_ent <= '0;
        end else if (dma_load_start) begin
            n_rec <= '0;
            n_det <= '0;
            n_ent <= '0;
        end else begin
            if (dma_rec_valid) n_rec <= n_rec + 1'b1;
            if (ing_det_valid) n_det <= n_det + 1'b1;
            if (dcu_ent_valid) n_ent <= n_ent + 1'b1;
        end
    end

    assign dma_state  = u_dma.rd_state;
    assign loading    = sto_half_state[2:0] == HALF_LOADING || sto_half_state[5:3] == HALF_LOADING;
    assign listing    = dma_state == RD_LIST && !dma_load_start;
    assign ar_beats   = u_dma.rd_ar_valid ? 13'(u_dma.rd_ar_len) + 13'd1 : 13'd0;
    assign split_left = u_dma.u_split.burst_left;
    assign ing_busy   = u_ingest.ing_state != ING_IDLE;

    // Relabel loads picked from the vote set, and those of them already started
    assign vote_taken = vote_set & ~u_dma.rd_vote_left;
    assign relabels_started = 3'($countones(vote_taken)) - 3'(u_dma.rd_relabel
        && (dma_state == RD_WAIT || ((dma_state == RD_LIST || dma_state == RD_SKIP) && dma_load_start)));

    // Direction-cosine pipeline, the valid bit riding in the elevation CORDIC
    for (genvar stage = 1; stage <= DCU_LAT; stage++) begin : g_dcu
        if (stage < CORDIC_LAT) begin : g_cordic
            assign dcu_v[stage] = u_dcu.u_cordic_el.dcu_valid[stage];
        end else if (stage == CORDIC_LAT) begin : g_out
            assign dcu_v[stage] = u_dcu.u_cordic_el.dcu_valid_out;
        end else begin : g_delay
            assign dcu_v[stage] = u_dcu.dcu_valid_d[stage];
        end
        assign dcu_e[stage]       = u_dcu.dcu_end_d[stage];
        assign dcu_idx[stage]     = u_dcu.dcu_tag_d[stage][11:0];
        assign dcu_doppler[stage] = u_dcu.dcu_tag_d[stage][27:12];
        assign dcu_acc[stage]     = u_dcu.dcu_tag_d[stage][36];
        assign dcu_range[stage]   = u_dcu.dcu_tag_d[stage][52:37];
    end

    always_comb begin
        dcu_ahead[DCU_LAT] = '0;
        for (int stage = DCU_LAT; stage >= 1; stage--) begin
            dcu_ahead[stage-1] = dcu_ahead[stage] + 6'(dcu_v[stage]);
        end
        dcu_ends = '0;
        for (int stage = DCU_LAT; stage >= 1; stage--) begin
            dcu_ends = dcu_ends + 6'(dcu_e[stage]);
            dcu_e_from[stage] = dcu_e[stage] || (stage < DCU_LAT && dcu_e_from[stage+1]);
        end
    end

    // End marker of the list, at most one in flight
    assign tokens = 7'(dma_load_end) + 7'(u_ingest.ing_end_s1) + 7'(u_ingest.ing_end_s2) + 7'(ing_busy)
        + 7'(ing_det_end) + 7'(dcu_ends) + 7'(list_end);
    assign pre_flush = listing || dma_load_end || u_ingest.ing_end_s1 || u_ingest.ing_end_s2
        || u_ingest.ing_state == ING_FLUSH;

    // Accepted records and compaction words on the way
    assign ordinal = u_ingest.ing_ordinal;
    assign acc_rec = dma_rec_valid && spec_accept(
        dma_rec_data[15:0], dma_rec_data[47:32], dma_rec_data[79:64], dma_rec_data[80]
    );
    assign acc_s1 = u_ingest.ing_valid_s1 && spec_accept(
        u_ingest.ing_range_s1, u_ingest.ing_el_s1, u_ingest.ing_snr_s1, u_ingest.ing_invalid_s1
    );
    assign acc_s2 = u_ingest.ing_valid_s2 && u_ingest.ing_accept_s2;
    assign cmp_sent = 5'(cmp_count) + 5'(u_store.sto_cmp_valid_s1) + 5'(ing_cmp_valid);

    assign watch_at_rec = dma_rec_valid && n_rec == watch;
    assign watch_at_s1 = u_ingest.ing_valid_s1 && u_ingest.ing_index_s1 == 12'(watch);
    assign watch_at_s2 = u_ingest.ing_valid_s2 && u_ingest.ing_index_s2 == 12'(watch);
    assign watch_past = watch_seen && !watch_at_rec && !watch_at_s1 && !watch_at_s2;

    // Frame and DMA sequence
    always_comb begin
        if (rst_n) begin
            assert (dma_state <= RD_VOTE);
            assert (sto_half_state[2:0] <= HALF_REFINING && sto_half_state[2:0] != HALF_GROUND);
            assert (sto_half_state[5:3] <= HALF_REFINING && sto_half_state[5:3] != HALF_GROUND);
            assert (!(sto_half_state[2:0] == HALF_LOADING && sto_half_state[5:3] == HALF_LOADING));
            assert (frame_state != 2'd3);
            if (frame_state != FRAME_RUN) begin
                assert (dma_state == RD_IDLE && !dma_load_start && !dma_load_end && !loading && !list_open);
                assert (u_dma.rd_vote_left == 6'd0);
                assert (desc_left == 3'd0 && beats_due == 6'd0 && !u_dma.rd_ar_valid && split_left == 13'd0);
                assert (!u_dma.rd_desc_ar_pending);
            end else begin
                assert (vote_seen ? lists_done <= lists_due : lists_done <= reg_sensor_count);
                assert (u_dma.rd_vote_seen == vote_seen && (vote_set & ~configured) == 6'd0);
                assert (vote_seen || vote_set == 6'd0);
                if (vote_seen) assert (lists_due == reg_sensor_count + 3'($countones(vote_set)));
                assert ((u_dma.rd_vote_left & ~vote_set) == 6'd0);
                if (!u_dma.rd_relabel) begin
                    assert (u_dma.rd_vote_left == vote_set);
                    assert (lists_started == u_dma.rd_sensor + 3'((dma_state == RD_LIST || dma_state == RD_SKIP
                                                                    || dma_state == RD_END) && !dma_load_start));
                    if (dma_state == RD_IDLE || dma_state == RD_VOTE) assert (u_dma.rd_sensor == reg_sensor_count);
                    else assert (u_dma.rd_sensor < reg_sensor_count);
                end else begin
                    assert (vote_seen && dma_state != RD_DESC);
                    assert (lists_started == reg_sensor_count + relabels_started);
                    if (dma_state != RD_IDLE && dma_state != RD_VOTE)
                        assert (u_dma.rd_sensor < 3'd6 && vote_taken[u_dma.rd_sensor]);
                end
                if (dma_state == RD_IDLE) assert (vote_seen && u_dma.rd_vote_left == 6'd0);
                assert (lists_done + 3'(loading) == lists_started);
                if (dma_state == RD_WAIT) assert (u_dma.rd_sensor < reg_sensor_count);
                if (dma_state != RD_DESC) begin
                    for (int sensor = 0; sensor < 2; sensor++) begin
                        if (sensor < reg_sensor_count)
                            assert (u_dma.rd_desc_err || u_dma.rd_desc_bad[sensor]
                                || u_dma.rd_list_count[sensor] <= 13'(LIST_MAX));
                    end
                end
            end

            // Descriptor read
            if (dma_state == RD_DESC) begin
                assert (frame_state == FRAME_RUN && lists_started == 3'd0 && u_dma.rd_sensor == 3'd0 && !u_dma.rd_relabel);
                assert (desc_left != 3'd0 && desc_left == reg_sensor_count - u_dma.rd_desc_beat);
                assert (13'(desc_left) == 13'(beats_due) + ar_beats
                    + (u_dma.rd_desc_ar_pending ? 13'(reg_sensor_count) : 13'd0));
                assert (!u_dma.rd_ar_valid || (u_dma.rd_ar_desc && !u_dma.rd_desc_ar_pending
                    && u_dma.rd_ar_len == 4'(reg_sensor_count) - 4'd1));
                assert (split_left == 13'd0 && !loading && !dma_load_start && !dma_load_end);
                for (int sensor = 0; sensor < 2; sensor++) begin
                    if (sensor < u_dma.rd_desc_beat)
                        assert (u_dma.rd_desc_err || u_dma.rd_desc_bad[sensor]
                            || u_dma.rd_list_count[sensor] <= 13'(LIST_MAX));
                end
            end else begin
                assert (desc_left == 3'd0 && !u_dma.rd_desc_ar_pending && !(u_dma.rd_ar_valid && u_dma.rd_ar_desc));
            end

            // List read
            if (dma_state == RD_LIST) begin
                assert (dma_load_count <= 13'(LIST_MAX) && dma_load_count != 13'd0);
                assert (u_dma.rd_list_left <= dma_load_count && split_left <= u_dma.rd_list_left);
                assert (u_dma.rd_list_left == 13'(beats_due) + ar_beats + split_left);
                assert (u_dma.rd_list_last == (u_dma.rd_list_left == 13'd0));
                if (!dma_load_start) begin
                    assert (13'(ref_beats) + u_dma.rd_list_left == dma_load_count);
                    assert (ref_err == u_dma.rd_list_err);
                end
            end else begin
                assert (beats_due == 6'd0 || dma_state == RD_DESC);
                assert (split_left == 13'd0 && (!u_dma.rd_ar_valid || u_dma.rd_ar_desc) && !dma_rec_valid);
            end
            if (dma_load_start)
                assert ((dma_state == RD_LIST || dma_state == RD_SKIP) && sto_load_ready);
            if (dma_load_end) assert (dma_state == RD_END);
            if (dma_state == RD_END) assert (dma_load_end);
            if (dma_state == RD_SKIP) assert (dma_load_start);
            assert (list_open == (listing || dma_state == RD_END));
        end
    end

    // One list in the chain at a time, its end marker behind its records
    always_comb begin
        if (rst_n) begin
            assert (tokens <= 7'd1);
            assert (loading == (listing || tokens != 7'd0));
            if (loading) assert (sto_half_state[3*u_store.sto_fill_half+:3] == HALF_LOADING);
            if (tokens != 7'd0 && !dma_load_end)
                assert (dma_state == RD_WAIT || dma_state == RD_IDLE || dma_state == RD_VOTE);
            if (dma_rec_valid) assert (listing);
            if (u_ingest.ing_valid_s1) assert (listing || dma_load_end);
            if (u_ingest.ing_valid_s2) assert (listing || dma_load_end || u_ingest.ing_end_s1);
            if (ing_det_valid)
                assert (listing || dma_load_end || u_ingest.ing_end_s1 || u_ingest.ing_end_s2);
            for (int stage = 1; stage <= DCU_LAT; stage++) begin
                if (dcu_v[stage]) assert (loading && !list_end && !dcu_e_from[stage]);
                if (dcu_v[stage] && u_ingest.ing_state == ING_SCAN)
                    assert (stage >= 32'(u_ingest.ing_scan_step) + 2);
                if (dcu_v[stage]) assert (u_ingest.ing_state != ING_SPAN);
            end
            if (dcu_e != '0 || ing_det_end || ing_busy)
                assert (!ing_det_valid && !u_ingest.ing_valid_s2);
            if (u_store.sto_wr_valid_s1) assert (loading && !list_end);
            if (ing_cmp_valid || u_store.sto_cmp_valid_s1)
                assert (loading && !ing_det_end && dcu_e == '0 && !list_end);
        end
    end

    // Counts of records and accepted records along the chain
    always_comb begin
        if (rst_n) begin
            assert (ref_good <= ref_beats && (ref_err || ref_good == ref_beats));
            assert (ref_beats <= REF_W'(LIST_MAX));
            assert (wr_count <= n_ent && n_ent <= n_det && n_det <= n_rec && n_rec <= ref_good);
            assert (ref_good == n_rec + REF_W'(dma_rec_valid));
            assert (u_ingest.ing_rec_count == 12'(n_rec));
            assert (n_rec == n_det + REF_W'(u_ingest.ing_valid_s1) + REF_W'(u_ingest.ing_valid_s2)
                + REF_W'(ing_det_valid));
            assert (6'(n_det) == 6'(n_ent) + dcu_ahead[0]);
            assert (n_ent == wr_count + REF_W'(u_store.sto_wr_valid_s1));
            if (u_ingest.ing_valid_s1)
                assert (u_ingest.ing_index_s1 == 12'(n_det + REF_W'(ing_det_valid) + REF_W'(u_ingest.ing_valid_s2)));
            if (u_ingest.ing_valid_s2)
                assert (u_ingest.ing_index_s2 == 12'(n_det + REF_W'(ing_det_valid)));
            if (ing_det_valid) assert (ing_det_index == 12'(n_det));
            for (int stage = 1; stage <= DCU_LAT; stage++) begin
                if (dcu_v[stage]) assert (dcu_idx[stage] == 12'(n_ent) + 12'(dcu_ahead[stage]));
            end
            if (u_store.sto_wr_valid_s1) assert (wr_index == 12'(wr_count));
            assert (ref_accepted <= ref_good && ordinal <= 13'(ref_accepted));
            assert (13'(ref_accepted) == ordinal + 13'(acc_rec) + 13'(acc_s1) + 13'(acc_s2));
            assert (cmp_sent == (pre_flush ? 5'(ordinal >> 1) : 5'((ordinal + 13'd1) >> 1)));
            if (ing_cmp_valid)
                assert (ing_cmp_addr == 11'(cmp_count) + 11'(u_store.sto_cmp_valid_s1));
            if (u_store.sto_cmp_valid_s1) assert (cmp_addr == 11'(cmp_count));
            if (u_ingest.ing_end_s2 || ing_busy || ing_det_end || dcu_e != '0 || list_end)
                assert (ordinal == 13'(ref_accepted));
            if (ing_det_end || dcu_e != '0 || list_end)
                assert (ing_meta_accepted == 13'(ref_accepted));
        end
    end

    // The watched record on its way
    always_comb begin
        if (rst_n) begin
            assert (watch_seen == (ref_good > watch));
            if (watch_seen) assert (watch_ordinal + REF_W'(watch_accepted) <= ref_accepted);
            if (watch_at_rec)
                assert (dma_rec_data[63:48] == watch_doppler && dma_rec_data[15:0] == watch_range
                    && acc_rec == watch_accepted
                    && (!watch_accepted || ordinal + 13'(acc_s1) + 13'(acc_s2) == 13'(watch_ordinal)));
            if (watch_at_s1)
                assert (u_ingest.ing_doppler_s1 == watch_doppler && u_ingest.ing_range_s1 == watch_range
                    && acc_s1 == watch_accepted
                    && (!watch_accepted || ordinal + 13'(acc_s2) == 13'(watch_ordinal)));
            if (watch_at_s2)
                assert (u_ingest.ing_doppler_s2 == watch_doppler && u_ingest.ing_range_s2 == watch_range
                    && acc_s2 == watch_accepted
                    && (!watch_accepted || ordinal == 13'(watch_ordinal)));
            if (watch_past && watch_accepted) assert (ordinal > 13'(watch_ordinal));
            if (watch_past && watch_accepted && ordinal[0] && ordinal == 13'(watch_ordinal) + 13'd1)
                assert (u_ingest.ing_even_index == 12'(watch));
            if (ing_det_valid && ing_det_index == 12'(watch))
                assert (ing_det_doppler == watch_doppler && ing_det_accepted == watch_accepted
                    && ing_det_range == watch_range);
            for (int stage = 1; stage <= DCU_LAT; stage++) begin
                if (dcu_v[stage] && dcu_idx[stage] == 12'(watch))
                    assert (dcu_doppler[stage] == watch_doppler && dcu_acc[stage] == watch_accepted
                        && dcu_range[stage] == watch_range);
            end
            if (u_store.sto_wr_valid_s1 && wr_index == 12'(watch))
                assert (watch_seen && wr_data[69:54] == watch_doppler && wr_data[78] == watch_accepted
                    && wr_data[94:79] == watch_range);
            if (ing_cmp_valid && watch_seen && watch_accepted && ing_cmp_addr == 11'(watch_ordinal >> 1))
                assert ((watch_ordinal[0] ? ing_cmp_data[23:12] : ing_cmp_data[11:0]) == 12'(watch));
            if (u_store.sto_cmp_valid_s1 && watch_seen && watch_accepted && cmp_addr == 11'(watch_ordinal >> 1))
                assert (cmp_watch == 12'(watch));
        end
    end

endmodule
