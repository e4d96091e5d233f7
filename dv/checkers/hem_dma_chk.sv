// DMA protocol checker

module hem_dma_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic         frm_desc_start,
    input logic [  2:0] reg_sensor_count,
    input logic         sto_load_ready,
    input logic         fus_vote_valid,
    input logic [  5:0] fus_vote_out,
    input logic         lab_wr_start,
    input logic         lab_beat_valid,
    input logic [127:0] lab_beat_data,
    input logic         frm_ego_valid,
    input logic         dma_desc_ar_done,
    input logic         dma_desc_done,
    input logic         dma_load_start,
    input logic [  2:0] dma_load_sensor,
    input logic [ 12:0] dma_load_count,
    input logic [  1:0] dma_load_fail,
    input logic [ 39:0] dma_load_label_addr,
    input logic         dma_load_relabel,
    input logic         dma_rec_valid,
    input logic         dma_load_end,
    input logic         dma_lbl_ready,
    input logic         dma_wr_idle,
    input logic         dma_ego_done,
    input logic         dma_bresp_err,
    input logic         dma_err_desc_inc,
    input logic         dma_err_rresp_inc,
    input logic         dma_err_bresp_inc
);

    localparam int MAX_OUTST = 16;
    localparam int MAX_LEN = 15;
    localparam int PAGE_BYTES = 4096;
    localparam int SENSORS = 6;

    // Shadow state
    int          read_outst;
    int          write_outst;
    int          aw_beats_issued;
    int          w_beats_sent;
    int          w_beat_in_burst;
    int          aw_lengths      [$];
    int          records_seen;
    logic        loading;
    logic        streaming;
    logic        desc_phase;
    logic        ar_pending;
    logic        aw_pending;
    logic [12:0] load_count;
    logic        ar_new;
    logic        aw_new;
    int          aw_queued;
    int          aw_head_len;
    logic        w_len_known;
    int          w_len;

    // Loads of the frame, first reads and relabel passes
    logic        frame_open;
    int          frame_sensors;
    int          first_loads;
    logic        vote_seen;
    logic [ 5:0] vote_left;
    logic [ 5:0] configured;
    logic [ 5:0] below_load;
    logic [12:0] first_count [SENSORS];
    logic [ 1:0] first_fail  [SENSORS];
    logic [39:0] first_label [SENSORS];

    assign ar_new = m_axi_arvalid && !ar_pending;
    assign aw_new = m_axi_awvalid && !aw_pending;

    // Length of the burst the current write beat belongs to
    assign w_len_known = aw_queued != 0 || aw_new;
    assign w_len = aw_queued != 0 ? aw_head_len : int'(m_axi_awlen);

    // Track transactions and phases
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            read_outst      <= 0;
            write_outst     <= 0;
            aw_beats_issued <= 0;
            w_beats_sent    <= 0;
            w_beat_in_burst <= 0;
            aw_lengths.delete();
            aw_queued       <= 0;
            aw_head_len     <= 0;
            records_seen <= 0;
            loading      <= 1'b0;
            streaming    <= 1'b0;
            desc_phase   <= 1'b0;
            ar_pending   <= 1'b0;
            aw_pending   <= 1'b0;
            load_count   <= '0;
        end else begin
            ar_pending <= m_axi_arvalid && !m_axi_arready;
            aw_pending <= m_axi_awvalid && !m_axi_awready;
            read_outst  <= read_outst + int'(m_axi_arvalid && m_axi_arready)
                - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
            write_outst <= write_outst + int'(m_axi_awvalid && m_axi_awready)
                - int'(m_axi_bvalid && m_axi_bready);
            if (aw_new) begin
                aw_beats_issued <= aw_beats_issued + int'(m_axi_awlen) + 1;
                aw_lengths.push_back(int'(m_axi_awlen));
            end
            if (m_axi_wvalid && m_axi_wready) begin
                w_beats_sent <= w_beats_sent + 1;
                if (aw_lengths.size() != 0) begin
                    if (w_beat_in_burst == aw_lengths[0]) begin
                        void'(aw_lengths.pop_front());
                        w_beat_in_burst <= 0;
                    end else begin
                        w_beat_in_burst <= w_beat_in_burst + 1;
                    end
                end
            end
            aw_queued   <= aw_lengths.size();
            aw_head_len <= aw_lengths.size() != 0 ? aw_lengths[0] : 0;
            if (frm_desc_start) begin
                desc_phase <= 1'b1;
            end else if (dma_desc_done) begin
                desc_phase <= 1'b0;
            end
            if (dma_load_start) begin
                loading      <= 1'b1;
                streaming    <= (dma_load_count != 0) && (dma_load_fail == 2'd0);
                load_count   <= dma_load_count;
                records_seen <= 0;
            end else begin
                if (dma_load_end) begin
                    loading   <= 1'b0;
                    streaming <= 1'b0;
                end
                if (dma_rec_valid) begin
                    records_seen <= records_seen + 1;
                end
            end
        end
    end

    assign configured = 6'((7'd1 << reg_sensor_count) - 7'd1);
    assign below_load = 6'((7'd1 << dma_load_sensor) - 7'd1);

    // Follow the loads of a frame and the vote set
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            frame_open  <= 1'b0;
            frame_sensors <= 0;
            first_loads <= 0;
            vote_seen   <= 1'b0;
            vote_left   <= '0;
        end else begin
            if (frm_desc_start) begin
                frame_open  <= 1'b1;
                frame_sensors <= int'(reg_sensor_count);
                first_loads <= 0;
                vote_seen   <= 1'b0;
                vote_left   <= '0;
            end else begin
                if (fus_vote_valid) begin
                    vote_seen <= 1'b1;
                    vote_left <= fus_vote_out & configured;
                end
                if (dma_load_start && !dma_load_relabel) first_loads <= first_loads + 1;
                if (dma_load_start && dma_load_relabel && dma_load_sensor < 3'd6)
                    vote_left[dma_load_sensor] <= 1'b0;
            end
            if (dma_load_start && !dma_load_relabel && dma_load_sensor < 3'd6) begin
                first_count[dma_load_sensor] <= dma_load_count;
                first_fail[dma_load_sensor]  <= dma_load_fail;
                first_label[dma_load_sensor] <= dma_load_label_addr;
            end
        end
    end

    // Check from the second clock edge in reset. A flop that starts in a random
    // state while its reset is already low sees no reset edge in simulation and
    // takes its reset value only at the first clock edge.
    logic reset_held;
    initial reset_held = 1'b0;
    always @(posedge clk) reset_held <= !rst_n;

    // Reset state of the bus
    a_reset_quiet :
    assert property (@(posedge clk)
        !rst_n && reset_held |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready)
    else $error("hem_dma_chk: valid or ready high during reset");

    // Fixed identifiers, in reset too
    a_arid_zero :
    assert property (@(posedge clk) m_axi_arid == 4'd0)
    else $error("hem_dma_chk: arid %0d", $sampled(m_axi_arid));

    a_awid_zero :
    assert property (@(posedge clk) m_axi_awid == 4'd0)
    else $error("hem_dma_chk: awid %0d", $sampled(m_axi_awid));

    // Read address channel
    a_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid)
    else $error("hem_dma_chk: arvalid dropped before arready");

    a_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> $stable(
        {m_axi_araddr, m_axi_arlen}
    ))
    else $error("hem_dma_chk: read address changed while waiting");

    a_ar_fixed :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |-> m_axi_arid == 4'd0 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01
            && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_araddr[3:0] == 4'd0)
    else $error("hem_dma_chk: read address attributes wrong, addr %h", m_axi_araddr);

    a_ar_len :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen <= MAX_LEN)
    else $error("hem_dma_chk: arlen %0d too long", m_axi_arlen);

    a_ar_page :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |-> int'(m_axi_araddr[11:0]) + 16 * (int'(m_axi_arlen) + 1) <= PAGE_BYTES)
    else
        $error(
            "hem_dma_chk: read burst at %h length %0d crosses 4 KB", m_axi_araddr, m_axi_arlen + 1
        );

    a_read_outst :
    assert property (@(posedge clk) disable iff (!rst_n) read_outst <= MAX_OUTST && read_outst >= 0)
    else $error("hem_dma_chk: %0d read bursts outstanding", read_outst);

    a_ar_when_asked :
    assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> desc_phase || loading)
    else $error("hem_dma_chk: read issued outside the descriptor read and a list load");

    a_rready_streaming :
    assert property (@(posedge clk) disable iff (!rst_n) streaming |-> m_axi_rready)
    else $error("hem_dma_chk: rready low while a list streams");

    // Write channels
    a_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid)
    else $error("hem_dma_chk: awvalid dropped before awready");

    a_aw_stable :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> $stable(
        {m_axi_awaddr, m_axi_awlen}
    ))
    else $error("hem_dma_chk: write address changed while waiting");

    a_aw_fixed :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |-> m_axi_awid == 4'd0 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01
            && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && m_axi_awaddr[3:0] == 4'd0)
    else $error("hem_dma_chk: write address attributes wrong, addr %h", m_axi_awaddr);

    a_aw_len :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen <= MAX_LEN)
    else $error("hem_dma_chk: awlen %0d too long", m_axi_awlen);

    a_aw_page :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |-> int'(m_axi_awaddr[11:0]) + 16 * (int'(m_axi_awlen) + 1) <= PAGE_BYTES)
    else
        $error(
            "hem_dma_chk: write burst at %h length %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen + 1
        );

    a_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid)
    else $error("hem_dma_chk: wvalid dropped before wready");

    a_w_stable :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> $stable(
        {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
    ))
    else $error("hem_dma_chk: write data changed while waiting");

    // Write data only for a burst whose address is already on the bus. The bus allows
    // data ahead of its address, but this DMA never sends it.
    a_w_after_aw :
    assert property (@(posedge clk) disable iff (!rst_n) w_beats_sent <= aw_beats_issued)
    else
        $error(
            "hem_dma_chk: %0d write beats for %0d addressed, a design rule of this DMA and not a bus rule",
            $sampled(w_beats_sent),
            $sampled(aw_beats_issued)
        );

    a_w_announced :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_len_known)
    else $error("hem_dma_chk: write beat before its burst address, a design rule of this DMA and not a bus rule");

    a_wlast :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid && w_len_known |-> m_axi_wlast == (w_beat_in_burst == w_len))
    else
        $error(
            "hem_dma_chk: wlast %0b on beat %0d of a burst of length %0d",
            $sampled(m_axi_wlast),
            $sampled(w_beat_in_burst),
            $sampled(w_len) + 1
        );

    a_write_outst :
    assert property (@(posedge clk) disable iff (!rst_n) write_outst >= 0)
    else $error("hem_dma_chk: write response without a write");

    // Unit hand-overs
    a_load_after_ready :
    assert property (@(posedge clk) disable iff (!rst_n) dma_load_start |-> $past(sto_load_ready))
    else $error("hem_dma_chk: load started without sto_load_ready");

    a_load_start_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) dma_load_start |=> !dma_load_start)
    else $error("hem_dma_chk: load start longer than a pulse");

    a_load_nested :
    assert property (@(posedge clk) disable iff (!rst_n) dma_load_start |-> !loading)
    else $error("hem_dma_chk: load started before the last one ended");

    a_load_end_in_load :
    assert property (@(posedge clk) disable iff (!rst_n) dma_load_end |-> loading && !dma_rec_valid)
    else $error("hem_dma_chk: load end outside a load or with a record");

    a_rec_in_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_rec_valid |-> streaming && records_seen < int'(load_count))
    else $error("hem_dma_chk: record outside a list or past its count");

    a_desc_pulses :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_desc_done || dma_desc_ar_done |=> !dma_desc_done && !dma_desc_ar_done)
    else $error("hem_dma_chk: descriptor pulse longer than a cycle");

    a_desc_inc_at_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_err_desc_inc |-> dma_load_start && dma_load_fail == 2'd1 && !dma_load_relabel)
    else $error("hem_dma_chk: descriptor error counted without a failed first load");

    // First reads in sensor order, then one relabel load per sensor of the vote set, ascending
    a_first_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_load_start && !dma_load_relabel |->
            frame_open && int'(dma_load_sensor) == first_loads && first_loads < int'(reg_sensor_count))
    else $error("hem_dma_chk: first load of sensor %0d after %0d loads", dma_load_sensor, first_loads);

    a_relabel_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_load_start && dma_load_relabel |->
            first_loads == int'(reg_sensor_count) && vote_seen && !fus_vote_valid && dma_load_sensor < 3'd6
            && vote_left[dma_load_sensor] && (vote_left & below_load) == 6'd0)
    else $error("hem_dma_chk: relabel load of sensor %0d outside the vote set %b or its order", dma_load_sensor,
                vote_left);

    a_relabel_same :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_load_start && dma_load_relabel && dma_load_sensor < 3'd6 |->
            dma_load_count == first_count[dma_load_sensor] && dma_load_fail == first_fail[dma_load_sensor]
            && dma_load_label_addr == first_label[dma_load_sensor])
    else $error("hem_dma_chk: relabel load of sensor %0d differs from its first load", dma_load_sensor);

    a_relabel_held :
    assert property (@(posedge clk) disable iff (!rst_n) !dma_load_start |=> dma_load_start || $stable(
        dma_load_relabel
    ))
    else $error("hem_dma_chk: relabel flag changed away from a load start");

    // Neighbours: one vote per frame, within the configured sensors, and every load done at the next frame
    a_vote_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        fus_vote_valid |-> frame_open && !vote_seen && !frm_desc_start && (fus_vote_out & ~configured) == 6'd0)
    else $error("hem_dma_chk: vote repeated, outside a frame or naming sensor set %b", fus_vote_out);

    a_frame_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        frm_desc_start && frame_open |->
            vote_seen && vote_left == 6'd0 && first_loads == frame_sensors && !loading)
    else $error("hem_dma_chk: next frame before every load of the last one");

    a_bresp_inc :
    assert property (@(posedge clk) disable iff (!rst_n) dma_err_bresp_inc == dma_bresp_err)
    else $error("hem_dma_chk: write error count and report disagree");

    a_label_stable :
    assert property (@(posedge clk) disable iff (!rst_n) lab_beat_valid && !dma_lbl_ready |=> $stable(
        lab_beat_data
    ))
    else $error("hem_dma_chk: label beat changed while waiting");

    a_ego_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n) frm_ego_valid |-> dma_wr_idle)
    else $error("hem_dma_chk: ego record requested while label writes are in flight");

    a_idle_after_start :
    assert property (@(posedge clk) disable iff (!rst_n) lab_wr_start |=> !dma_wr_idle)
    else $error("hem_dma_chk: write side idle right after a label start");

    a_ego_done_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) dma_ego_done |=> !dma_ego_done)
    else $error("hem_dma_chk: ego done longer than a pulse");

    a_rresp_inc_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) dma_err_rresp_inc |-> $past(
        m_axi_rvalid && m_axi_rready && m_axi_rlast
    ))
    else $error("hem_dma_chk: read error counted away from a burst end");

endmodule

bind hem_dma hem_dma_chk u_hem_dma_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arsize     (m_axi_arsize),
    .m_axi_arburst    (m_axi_arburst),
    .m_axi_arcache    (m_axi_arcache),
    .m_axi_arprot     (m_axi_arprot),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awsize     (m_axi_awsize),
    .m_axi_awburst    (m_axi_awburst),
    .m_axi_awcache    (m_axi_awcache),
    .m_axi_awprot     (m_axi_awprot),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .frm_desc_start   (frm_desc_start),
    .reg_sensor_count (reg_sensor_count),
    .sto_load_ready   (sto_load_ready),
    .fus_vote_valid   (fus_vote_valid),
    .fus_vote_out     (fus_vote_out),
    .lab_wr_start     (lab_wr_start),
    .lab_beat_valid   (lab_beat_valid),
    .lab_beat_data    (lab_beat_data),
    .frm_ego_valid    (frm_ego_valid),
    .dma_desc_ar_done (dma_desc_ar_done),
    .dma_desc_done    (dma_desc_done),
    .dma_load_start   (dma_load_start),
    .dma_load_sensor  (dma_load_sensor),
    .dma_load_count   (dma_load_count),
    .dma_load_fail    (dma_load_fail),
    .dma_load_label_addr(dma_load_label_addr),
    .dma_load_relabel (dma_load_relabel),
    .dma_rec_valid    (dma_rec_valid),
    .dma_load_end     (dma_load_end),
    .dma_lbl_ready    (dma_lbl_ready),
    .dma_wr_idle      (dma_wr_idle),
    .dma_ego_done     (dma_ego_done),
    .dma_bresp_err    (dma_bresp_err),
    .dma_err_desc_inc (dma_err_desc_inc),
    .dma_err_rresp_inc(dma_err_rresp_inc),
    .dma_err_bresp_inc(dma_err_bresp_inc)
);

// DMA write side invariants of the proof

module hem_dma_wr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] m_axi_awlen,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic        lab_wr_start,
    input logic [12:0] lab_wr_count,
    input logic [39:0] lab_wr_addr,
    input logic        lab_beat_valid,
    input logic        dma_lbl_ready,
    input logic        frm_ego_valid,
    input logic [39:0] reg_ego_addr,
    input logic        dma_wr_idle,
    input logic        dma_ego_done,
    input logic [ 2:0] burst_level,
    input logic [ 1:0] burst_rd,
    input logic [ 1:0] burst_wr,
    input logic [ 9:0] burst_mem     [ 4],
    input logic [ 4:0] tag_level,
    input logic [ 3:0] tag_rd,
    input logic [ 3:0] tag_wr,
    input logic [ 6:0] tag_mem       [16],
    input logic [ 3:0] wr_beat,
    input logic        split_busy,
    input logic        job_ego,
    input logic [12:0] split_left,
    input logic [ 7:0] split_offset,
    input logic [39:0] m_axi_awaddr,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic        m_axi_bresp_err,
    input logic        dma_bresp_err,
    input logic        dma_err_bresp_inc,
    input logic        kf_rec_valid,
    input logic [39:0] kf_rec_addr,
    input logic [511:0] kf_rec_data,
    input logic        dma_kf_rec_ready,
    input logic        dma_kf_bresp,
    input logic        dma_kf_bresp_err,
    input logic        cal_rec_valid,
    input logic [39:0] cal_rec_addr,
    input logic [ 2:0] cal_rec_beats,
    input logic [767:0] cal_rec_data,
    input logic        dma_cal_rec_ready,
    input logic        dma_cal_bresp,
    input logic        dma_cal_bresp_err,
    input logic        gnd_rec_valid,
    input logic [39:0] gnd_rec_addr,
    input logic [ 3:0] gnd_rec_beats,
    input logic [1023:0] gnd_rec_data,
    input logic        dma_gnd_rec_ready,
    input logic        dma_gnd_bresp,
    input logic        dma_gnd_bresp_err,
    input logic        dma_bresp_ground,
    input logic        aw_push,
    input logic        kf_push,
    input logic        cal_push,
    input logic        gnd_push
);

    int   aw_lead;
    int   aw_unanswered;
    int   wlast_unanswered;
    int   w_beat;
    int   lengths           [$];
    int   lab_remaining;
    logic ego_pending;
    logic wlast_pending;
    logic w_done;
    int   ego_tags;
    int   frame_tags;
    int   gnd_tags;
    logic gnd_open;
    logic queue_match;

    // Records: kinds of the bursts in address, data and response order
    typedef struct {
        logic          kf;
        logic          cal;
        logic          gnd;
        logic [3:0]    beats;
        logic [39:0]   addr;
        logic [1023:0] data;
    } burst_t;
    burst_t     aw_order [$];
    burst_t     w_order  [$];
    logic [2:0] b_order  [$];
    logic       kf_answer;
    logic       kf_answer_err;
    logic       cal_answer;
    logic       cal_answer_err;
    logic       gnd_answer;
    logic       gnd_answer_err;
    logic       frame_answer_err;
    int         rec_w_beat;

    assign w_done = m_axi_wvalid && m_axi_wready && m_axi_wlast;
    assign wlast_pending = m_axi_wvalid && m_axi_wlast;

    // Track bursts addressed and not yet through their last beat, and the responses
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            aw_lead <= 0;
            aw_unanswered <= 0;
            wlast_unanswered <= 0;
            w_beat <= 0;
            lengths.delete();
            queue_match <= 1'b1;
            ego_pending <= 1'b0;
            lab_remaining <= 0;
        end else begin
            queue_match <= lengths_in_queue();
            aw_lead <= aw_lead + int'(m_axi_awvalid && m_axi_awready) - int'(w_done);
            aw_unanswered <= aw_unanswered + int'(m_axi_awvalid && m_axi_awready) - int'(m_axi_bvalid && m_axi_bready);
            wlast_unanswered <= wlast_unanswered + int'(w_done) - int'(m_axi_bvalid && m_axi_bready);
            if (w_done) w_beat <= 0;
            else if (m_axi_wvalid && m_axi_wready) w_beat <= w_beat + 1;
            if (w_done && aw_lead > 0) void'(lengths.pop_front());
            if (m_axi_awvalid && m_axi_awready && aw_lead >= 0 && !(aw_lead == 0 && w_done))
                lengths.push_back(int'(m_axi_awlen));
            if (frm_ego_valid) ego_pending <= 1'b1;
            else if (dma_ego_done) ego_pending <= 1'b0;
            if (lab_wr_start) lab_remaining <= (int'(lab_wr_count) + 3) / 4;
            else if (lab_beat_valid && dma_lbl_ready) lab_remaining <= lab_remaining - 1;
        end
    end

    // Follow each burst from its push through the address, data and response channels
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            aw_order.delete();
            w_order.delete();
            b_order.delete();
            kf_answer        <= 1'b0;
            kf_answer_err    <= 1'b0;
            cal_answer       <= 1'b0;
            cal_answer_err   <= 1'b0;
            gnd_answer       <= 1'b0;
            gnd_answer_err   <= 1'b0;
            frame_answer_err <= 1'b0;
            rec_w_beat        <= 0;
        end else begin
            kf_answer        <= 1'b0;
            kf_answer_err    <= 1'b0;
            cal_answer       <= 1'b0;
            cal_answer_err   <= 1'b0;
            gnd_answer       <= 1'b0;
            gnd_answer_err   <= 1'b0;
            frame_answer_err <= 1'b0;
            if (aw_push) begin
                if (cal_push) begin
                    aw_order.push_back('{1'b0, 1'b1, 1'b0, {1'b0, cal_rec_beats}, cal_rec_addr, {256'd0, cal_rec_data}});
                    w_order.push_back('{1'b0, 1'b1, 1'b0, {1'b0, cal_rec_beats}, cal_rec_addr, {256'd0, cal_rec_data}});
                end else if (gnd_push) begin
                    aw_order.push_back('{1'b0, 1'b0, 1'b1, gnd_rec_beats, gnd_rec_addr, gnd_rec_data});
                    w_order.push_back('{1'b0, 1'b0, 1'b1, gnd_rec_beats, gnd_rec_addr, gnd_rec_data});
                end else begin
                    aw_order.push_back('{kf_push, 1'b0, 1'b0, 4'd4, kf_rec_addr, {512'd0, kf_rec_data}});
                    w_order.push_back('{kf_push, 1'b0, 1'b0, 4'd4, kf_rec_addr, {512'd0, kf_rec_data}});
                end
            end
            if (m_axi_awvalid && m_axi_awready && aw_order.size() != 0) begin
                b_order.push_back({aw_order[0].gnd, aw_order[0].cal, aw_order[0].kf});
                void'(aw_order.pop_front());
            end
            if (m_axi_wvalid && m_axi_wready && w_order.size() != 0) begin
                if (m_axi_wlast) begin
                    void'(w_order.pop_front());
                    rec_w_beat <= 0;
                end else begin
                    rec_w_beat <= rec_w_beat + 1;
                end
            end
            if (m_axi_bvalid && m_axi_bready && b_order.size() != 0) begin
                kf_answer        <= b_order[0][0];
                kf_answer_err    <= b_order[0][0] && m_axi_bresp_err;
                cal_answer       <= b_order[0][1];
                cal_answer_err   <= b_order[0][1] && m_axi_bresp_err;
                gnd_answer       <= b_order[0][2];
                gnd_answer_err   <= b_order[0][2] && m_axi_bresp_err;
                frame_answer_err <= b_order[0][1:0] == 2'b00 && m_axi_bresp_err;
                void'(b_order.pop_front());
            end
        end
    end

    // Compare every burst still to be written with the burst queue, before the edge
    // changes either, and report it one cycle later
    function automatic logic lengths_in_queue();
        logic [1:0] slot;
        lengths_in_queue = (lengths.size() == aw_lead || (aw_lead < 0 && lengths.size() == 0));
        for (int k = 0; k < lengths.size(); k++) begin
            slot = burst_rd + 2'(k) - 2'(wlast_pending);
            if (wlast_pending && k == 0) lengths_in_queue &= (w_beat == lengths[0]);
            else lengths_in_queue &= (int'(burst_mem[slot][3:0]) == lengths[k]);
        end
    endfunction

    always_comb begin
        ego_tags = 0;
        frame_tags = 0;
        gnd_tags = 0;
        for (int slot = 0; slot < 16; slot++) begin
            if ({1'b0, 4'(slot) - tag_rd} < tag_level && tag_mem[slot][3]) ego_tags++;
            if ({1'b0, 4'(slot) - tag_rd} < tag_level && !tag_mem[slot][4]) frame_tags++;
            if ({1'b0, 4'(slot) - tag_rd} < tag_level && tag_mem[slot][6]) gnd_tags++;
        end
        gnd_open = gnd_rec_valid || gnd_tags != 0;
    end

    // Neighbours: memory answers only written bursts, one label job or ego record at a time
    a_bresp_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_bvalid |-> aw_unanswered > 0 && wlast_unanswered > 0)
    else $error("hem_dma_wr_chk: write response before the address and last beat");

    a_ego_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        frm_ego_valid |-> !ego_pending && lab_remaining == 0 && !lab_wr_start && reg_ego_addr[6:0] == 7'd0)
    else $error("hem_dma_wr_chk: ego record requested during a label job or unaligned");

    a_ego_held :
    assert property (@(posedge clk) disable iff (!rst_n) ego_pending |-> $stable(reg_ego_addr))
    else $error("hem_dma_wr_chk: ego address changed while the record is written");

    a_label_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        lab_wr_start |-> !ego_pending && lab_remaining == 0 && lab_wr_count != 13'd0 && lab_wr_count <= 13'd4096
            && lab_wr_addr[3:0] == 4'd0 && !lab_beat_valid)
    else $error("hem_dma_wr_chk: label job started over another or with count %0d", lab_wr_count);

    a_label_beats :
    assert property (@(posedge clk) disable iff (!rst_n) lab_beat_valid |-> lab_remaining > 0)
    else $error("hem_dma_wr_chk: label beat past ceil(count / 4)");

    a_label_held :
    assert property (@(posedge clk) disable iff (!rst_n) lab_beat_valid && !dma_lbl_ready |=> lab_beat_valid)
    else $error("hem_dma_wr_chk: label beat withdrawn before it was taken");

    // Bursts ahead of their data, idle state and outstanding limit
    a_aw_lead :
    assert property (@(posedge clk) disable iff (!rst_n) aw_lead >= -1 && aw_lead <= 5)
    else $error("hem_dma_wr_chk: %0d bursts addressed ahead of their data", $sampled(aw_lead));

    // Only filter record bursts may be in flight while the frame side is idle
    a_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_wr_idle |-> frame_tags == 0 && !split_busy)
    else $error("hem_dma_wr_chk: idle with a frame burst unwritten or unanswered");

    a_idle_bare :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_wr_idle && frame_tags == int'(tag_level) |-> !m_axi_awvalid && !m_axi_wvalid && aw_unanswered == 0 && aw_lead == 0)
    else $error("hem_dma_wr_chk: idle with a burst unwritten or unanswered");

    a_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) aw_unanswered <= 16)
    else $error("hem_dma_wr_chk: %0d write bursts unanswered", $sampled(aw_unanswered));

    a_ego_done :
    assert property (@(posedge clk) disable iff (!rst_n) dma_ego_done |-> ego_pending)
    else $error("hem_dma_wr_chk: ego done without an ego record");

    // Queue and counter invariants
    a_burst_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        burst_level <= 3'd4 && burst_wr == 2'(burst_rd + burst_level[1:0]))
    else $error("hem_dma_wr_chk: burst queue pointers and level disagree");

    a_tag_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_level <= 5'd16 && tag_wr == 4'(tag_rd + tag_level[3:0]))
    else $error("hem_dma_wr_chk: tag queue pointers and level disagree");

    a_lead_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        aw_lead == int'(burst_level) + int'(wlast_pending) - int'(m_axi_awvalid))
    else $error("hem_dma_wr_chk: burst queue level %0d disagrees with %0d bursts ahead", burst_level, $sampled(aw_lead));

    a_tag_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(tag_level) == aw_unanswered + int'(m_axi_awvalid) && wlast_unanswered == aw_unanswered - aw_lead)
    else $error("hem_dma_wr_chk: tag queue level %0d disagrees with the bursts unanswered", tag_level);

    a_beat_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !m_axi_wvalid |-> int'(wr_beat) == w_beat && (burst_level == 3'd0 ? w_beat == 0 : w_beat <= int'(burst_mem[burst_rd][3:0])))
    else $error("hem_dma_wr_chk: beat counter %0d disagrees with beat %0d of the burst", wr_beat, $sampled(w_beat));

    a_beat_mid :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid && !m_axi_wlast |-> burst_level != 3'd0 && w_beat < int'(burst_mem[burst_rd][3:0]) && int'(wr_beat) == w_beat + 1)
    else $error("hem_dma_wr_chk: beat counter %0d disagrees with beat %0d of the burst", wr_beat, $sampled(w_beat));

    a_beat_last :
    assert property (@(posedge clk) disable iff (!rst_n) wlast_pending |-> wr_beat == 4'd0)
    else $error("hem_dma_wr_chk: beat counter %0d after the last beat", wr_beat);

    a_aw_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |-> (burst_level != 3'd0 ? burst_mem[burst_wr - 2'd1][3:0] == m_axi_awlen[3:0]
            : (!m_axi_wvalid && w_beat == 0) || (wlast_pending && w_beat == int'(m_axi_awlen))))
    else $error("hem_dma_wr_chk: burst on the address channel is not the last one queued");

    a_lengths_queued :
    assert property (@(posedge clk) disable iff (!rst_n) queue_match)
    else $error("hem_dma_wr_chk: burst queue disagrees with the lengths addressed");

    a_ego_tags :
    assert property (@(posedge clk) disable iff (!rst_n)
        ego_pending ? frame_tags <= 1 && ego_tags == frame_tags : ego_tags == 0 && !dma_ego_done)
    else $error("hem_dma_wr_chk: ego tag outside the ego record");

    a_ego_split :
    assert property (@(posedge clk) disable iff (!rst_n)
        split_busy |-> (ego_pending ? job_ego && frame_tags == 0 && !dma_ego_done && split_left == 13'd8
                                      && split_offset[2:0] == 3'd0 : !job_ego))
    else $error("hem_dma_wr_chk: ego record not one aligned burst of 8 beats");

    a_ego_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
        ego_pending && !split_busy && frame_tags == 0 |-> dma_ego_done)
    else $error("hem_dma_wr_chk: ego burst answered without ego done");

    a_ego_once :
    assert property (@(posedge clk) disable iff (!rst_n) dma_ego_done |-> frame_tags == 0 && !split_busy)
    else $error("hem_dma_wr_chk: ego done with writes still queued");

    // Filter record hand-over: held until taken, aligned, taken once its beats are loaded
    a_kf_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        kf_rec_valid && !dma_kf_rec_ready |=> kf_rec_valid && $stable(kf_rec_addr) && $stable(kf_rec_data))
    else $error("hem_dma_wr_chk: filter record withdrawn or changed before it was taken");

    a_kf_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) kf_rec_valid |-> kf_rec_addr[5:0] == 6'd0)
    else $error("hem_dma_wr_chk: filter record address %h not 64-byte aligned", kf_rec_addr);

    a_kf_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_kf_rec_ready |-> kf_rec_valid && !$past(dma_kf_rec_ready))
    else $error("hem_dma_wr_chk: filter record ready without a request or longer than a pulse");

    // A filter record is one burst of 4 whole beats at its address, never inside another burst
    a_kf_push :
    assert property (@(posedge clk) disable iff (!rst_n) kf_push |-> aw_push && kf_rec_valid && !split_busy)
    else $error("hem_dma_wr_chk: filter record burst pushed while a frame job is split");

    a_kf_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid && aw_order.size() != 0 && aw_order[0].kf |->
            m_axi_awaddr == aw_order[0].addr && m_axi_awlen == 8'd3)
    else $error("hem_dma_wr_chk: filter record burst at %h length %0d", m_axi_awaddr, m_axi_awlen + 1);

    a_kf_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid && w_order.size() != 0 && w_order[0].kf |->
            m_axi_wstrb == 16'hFFFF && m_axi_wdata == w_order[0].data[128*rec_w_beat+:128])
    else $error("hem_dma_wr_chk: filter record beat %0d wrong", rec_w_beat);

    a_kf_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_kf_rec_ready |-> w_order.size() != 0 && w_order[0].kf && m_axi_wvalid && m_axi_wlast)
    else $error("hem_dma_wr_chk: filter record taken before its last beat was loaded");

    // Responses go to their owner only
    a_kf_bresp :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_kf_bresp == kf_answer && dma_kf_bresp_err == kf_answer_err)
    else $error("hem_dma_wr_chk: filter record response reported as %0b, expected %0b", dma_kf_bresp, kf_answer);

    a_kf_frame_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_bresp_err == frame_answer_err && dma_err_bresp_inc == frame_answer_err
        && !((kf_answer || cal_answer || gnd_answer) && dma_ego_done))
    else $error("hem_dma_wr_chk: record response reached the frame");

    // Calibration record hand-over: held until taken, aligned, 1 to 6 beats
    a_cal_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        cal_rec_valid && !dma_cal_rec_ready |=> cal_rec_valid && $stable(cal_rec_addr)
            && $stable(cal_rec_beats) && $stable(cal_rec_data))
    else $error("hem_dma_wr_chk: calibration record withdrawn or changed before it was taken");

    a_cal_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        cal_rec_valid |-> cal_rec_addr[6:0] == 7'd0 && cal_rec_beats >= 3'd1 && cal_rec_beats <= 3'd6)
    else $error("hem_dma_wr_chk: calibration record at %h with %0d beats", cal_rec_addr, cal_rec_beats);

    a_cal_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_cal_rec_ready |-> cal_rec_valid && !$past(dma_cal_rec_ready))
    else $error("hem_dma_wr_chk: calibration record ready without a request or longer than a pulse");

    // A calibration record is one burst of its beats at its address, never inside another burst
    a_cal_push :
    assert property (@(posedge clk) disable iff (!rst_n) cal_push |-> aw_push && cal_rec_valid && !kf_push)
    else $error("hem_dma_wr_chk: calibration record burst pushed with another");

    a_cal_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid && aw_order.size() != 0 && aw_order[0].cal |->
            m_axi_awaddr == aw_order[0].addr && m_axi_awlen == 8'(aw_order[0].beats) - 8'd1)
    else $error("hem_dma_wr_chk: calibration record burst at %h length %0d", m_axi_awaddr, m_axi_awlen + 1);

    a_cal_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid && w_order.size() != 0 && w_order[0].cal |->
            m_axi_wstrb == 16'hFFFF && m_axi_wdata == w_order[0].data[128*rec_w_beat+:128])
    else $error("hem_dma_wr_chk: calibration record beat %0d wrong", rec_w_beat);

    a_cal_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_cal_rec_ready |-> w_order.size() != 0 && w_order[0].cal && m_axi_wvalid && m_axi_wlast)
    else $error("hem_dma_wr_chk: calibration record taken before its last beat was loaded");

    a_cal_bresp :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_cal_bresp == cal_answer && dma_cal_bresp_err == cal_answer_err)
    else $error("hem_dma_wr_chk: calibration record response reported as %0b, expected %0b", dma_cal_bresp, cal_answer);

    // Ground record hand-over: held until taken, aligned, 3 to 8 beats
    a_gnd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnd_rec_valid && !dma_gnd_rec_ready |=> gnd_rec_valid && $stable(gnd_rec_addr)
            && $stable(gnd_rec_beats) && $stable(gnd_rec_data))
    else $error("hem_dma_wr_chk: ground record withdrawn or changed before it was taken");

    a_gnd_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnd_rec_valid |-> gnd_rec_addr[6:0] == 7'd0 && gnd_rec_beats >= 4'd3 && gnd_rec_beats <= 4'd8)
    else $error("hem_dma_wr_chk: ground record at %h with %0d beats", gnd_rec_addr, gnd_rec_beats);

    a_gnd_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_gnd_rec_ready |-> gnd_rec_valid && !$past(dma_gnd_rec_ready))
    else $error("hem_dma_wr_chk: ground record ready without a request or longer than a pulse");

    // The ground record follows the last label response and is one burst, never inside another
    a_gnd_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        $rose(gnd_rec_valid) |-> dma_wr_idle && !ego_pending && lab_remaining == 0)
    else $error("hem_dma_wr_chk: ground record offered before the label writes were answered");

    a_gnd_push :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnd_push |-> aw_push && gnd_rec_valid && !split_busy && !kf_push && !cal_push)
    else $error("hem_dma_wr_chk: ground record burst pushed with another or inside a frame job");

    a_gnd_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid && aw_order.size() != 0 && aw_order[0].gnd |->
            m_axi_awaddr == aw_order[0].addr && m_axi_awlen == 8'(aw_order[0].beats) - 8'd1)
    else $error("hem_dma_wr_chk: ground record burst at %h length %0d", m_axi_awaddr, m_axi_awlen + 1);

    a_gnd_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid && w_order.size() != 0 && w_order[0].gnd |->
            m_axi_wstrb == 16'hFFFF && m_axi_wdata == w_order[0].data[128*rec_w_beat+:128])
    else $error("hem_dma_wr_chk: ground record beat %0d wrong", rec_w_beat);

    a_gnd_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_gnd_rec_ready |-> w_order.size() != 0 && w_order[0].gnd && m_axi_wvalid && m_axi_wlast)
    else $error("hem_dma_wr_chk: ground record taken before its last beat was loaded");

    // Its response goes to its owner, and an error also to the frame as a ground error
    a_gnd_bresp :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_gnd_bresp == gnd_answer && dma_gnd_bresp_err == gnd_answer_err
        && (!dma_bresp_err || dma_bresp_ground == gnd_answer_err))
    else $error("hem_dma_wr_chk: ground record response reported as %0b, expected %0b", dma_gnd_bresp, gnd_answer);

    // The ego record waits for the ground record's response
    a_ego_after_ground :
    assert property (@(posedge clk) disable iff (!rst_n) frm_ego_valid |-> !gnd_open)
    else $error("hem_dma_wr_chk: ego record requested before the ground record was answered");

endmodule

bind hem_dma_wr hem_dma_wr_chk u_hem_dma_wr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .lab_wr_start  (lab_wr_start),
    .lab_wr_count  (lab_wr_count),
    .lab_wr_addr   (lab_wr_addr),
    .lab_beat_valid(lab_beat_valid),
    .dma_lbl_ready (dma_lbl_ready),
    .frm_ego_valid (frm_ego_valid),
    .reg_ego_addr  (reg_ego_addr),
    .dma_wr_idle   (dma_wr_idle),
    .dma_ego_done  (dma_ego_done),
    .burst_level   (u_burst_fifo.fifo_level),
    .burst_rd      (u_burst_fifo.fifo_rd_ptr),
    .burst_wr      (u_burst_fifo.fifo_wr_ptr),
    .burst_mem     (u_burst_fifo.fifo_mem),
    .tag_level     (u_tag_fifo.fifo_level),
    .tag_rd        (u_tag_fifo.fifo_rd_ptr),
    .tag_wr        (u_tag_fifo.fifo_wr_ptr),
    .tag_mem       (u_tag_fifo.fifo_mem),
    .wr_beat       (wr_beat),
    .split_busy    (wr_split_busy),
    .job_ego       (wr_job_ego),
    .split_left    (u_split.burst_left),
    .split_offset  (u_split.burst_offset),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_bresp_err(m_axi_bresp[1]),
    .dma_bresp_err (dma_bresp_err),
    .dma_err_bresp_inc(dma_err_bresp_inc),
    .kf_rec_valid  (kf_rec_valid),
    .kf_rec_addr   (kf_rec_addr),
    .kf_rec_data   (kf_rec_data),
    .dma_kf_rec_ready(dma_kf_rec_ready),
    .dma_kf_bresp  (dma_kf_bresp),
    .dma_kf_bresp_err(dma_kf_bresp_err),
    .cal_rec_valid (cal_rec_valid),
    .cal_rec_addr  (cal_rec_addr),
    .cal_rec_beats (cal_rec_beats),
    .cal_rec_data  (cal_rec_data),
    .dma_cal_rec_ready(dma_cal_rec_ready),
    .dma_cal_bresp (dma_cal_bresp),
    .dma_cal_bresp_err(dma_cal_bresp_err),
    .gnd_rec_valid (gnd_rec_valid),
    .gnd_rec_addr  (gnd_rec_addr),
    .gnd_rec_beats (gnd_rec_beats),
    .gnd_rec_data  (gnd_rec_data),
    .dma_gnd_rec_ready(dma_gnd_rec_ready),
    .dma_gnd_bresp (dma_gnd_bresp),
    .dma_gnd_bresp_err(dma_gnd_bresp_err),
    .dma_bresp_ground(dma_bresp_ground),
    .aw_push       (wr_aw_push),
    .kf_push       (wr_kf_load),
    .cal_push      (wr_cal_load),
    .gnd_push      (wr_gnd_load)
);
