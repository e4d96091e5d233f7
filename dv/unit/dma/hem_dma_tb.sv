// DMA unit test

`timescale 1ns / 1ps

module hem_dma_tb;

    localparam int CYCLE_LIMIT = 400000;
    localparam int SENSORS = 6;
    localparam logic [31:0] SENTINEL = 32'hDEAD_BEEF;
    localparam logic [1:0] FAIL_NONE = 2'd0;
    localparam logic [1:0] FAIL_DESCRIPTOR = 2'd1;
    localparam logic [1:0] FAIL_READ = 2'd2;

    // Ports
    logic            clk;
    logic            rst_n;
    logic   [   3:0] m_axi_arid;
    logic   [  39:0] m_axi_araddr;
    logic   [   7:0] m_axi_arlen;
    logic   [   2:0] m_axi_arsize;
    logic   [   1:0] m_axi_arburst;
    logic   [   3:0] m_axi_arcache;
    logic   [   2:0] m_axi_arprot;
    logic            m_axi_arvalid;
    logic            m_axi_arready;
    logic   [   3:0] m_axi_rid;
    logic   [ 127:0] m_axi_rdata;
    logic   [   1:0] m_axi_rresp;
    logic            m_axi_rlast;
    logic            m_axi_rvalid;
    logic            m_axi_rready;
    logic   [   3:0] m_axi_awid;
    logic   [  39:0] m_axi_awaddr;
    logic   [   7:0] m_axi_awlen;
    logic   [   2:0] m_axi_awsize;
    logic   [   1:0] m_axi_awburst;
    logic   [   3:0] m_axi_awcache;
    logic   [   2:0] m_axi_awprot;
    logic            m_axi_awvalid;
    logic            m_axi_awready;
    logic   [ 127:0] m_axi_wdata;
    logic   [  15:0] m_axi_wstrb;
    logic            m_axi_wlast;
    logic            m_axi_wvalid;
    logic            m_axi_wready;
    logic   [   3:0] m_axi_bid;
    logic   [   1:0] m_axi_bresp;
    logic            m_axi_bvalid;
    logic            m_axi_bready;
    logic            frm_desc_start;
    logic   [  39:0] reg_desc_addr;
    logic   [   2:0] reg_sensor_count;
    logic            sto_load_ready;
    logic            fus_vote_valid;
    logic   [   5:0] fus_vote_out;
    logic            lab_wr_start;
    logic   [   2:0] lab_wr_sensor;
    logic   [  39:0] lab_wr_addr;
    logic   [  12:0] lab_wr_count;
    logic            lab_beat_valid;
    logic   [ 127:0] lab_beat_data;
    logic            frm_ego_valid;
    logic   [1023:0] frm_ego_data;
    logic   [  39:0] reg_ego_addr;
    logic            dma_desc_ar_done;
    logic            dma_desc_done;
    logic            dma_load_start;
    logic   [   2:0] dma_load_sensor;
    logic   [  12:0] dma_load_count;
    logic   [   1:0] dma_load_fail;
    logic   [  39:0] dma_load_label_addr;
    logic            dma_load_relabel;
    logic            dma_rec_valid;
    logic   [ 127:0] dma_rec_data;
    logic            dma_load_end;
    logic            dma_load_rd_err;
    logic            dma_lbl_ready;
    logic            dma_wr_idle;
    logic            dma_ego_done;
    logic            dma_bresp_err;
    logic   [   2:0] dma_bresp_sensor;
    logic            dma_bresp_ego;
    logic            dma_err_desc_inc;
    logic            dma_err_rresp_inc;
    logic            dma_err_bresp_inc;
    logic            kf_rec_valid;
    logic   [  39:0] kf_rec_addr;
    logic   [ 511:0] kf_rec_data;
    logic            dma_kf_rec_ready;
    logic            dma_kf_bresp;
    logic            dma_kf_bresp_err;
    logic            cal_rec_valid;
    logic   [  39:0] cal_rec_addr;
    logic   [   2:0] cal_rec_beats;
    logic   [ 767:0] cal_rec_data;
    logic            dma_cal_rec_ready;
    logic            dma_cal_bresp;
    logic            dma_cal_bresp_err;
    logic            gnd_rec_valid;
    logic   [  39:0] gnd_rec_addr;
    logic   [   3:0] gnd_rec_beats;
    logic   [1023:0] gnd_rec_data;
    logic            dma_gnd_rec_ready;
    logic            dma_gnd_bresp;
    logic            dma_gnd_bresp_err;
    logic            dma_bresp_ground;

    // Bus timing settings
    integer          seed;
    int              lat_min;
    int              lat_max;
    int              bp_ar;
    int              bp_r;
    int              bp_aw;
    int              bp_w;
    int              bp_b;
    int              lab_gap;
    int              random_frames;
    int              kf_gap;
    int              cal_records;
    int              gnd_records;
    bit              measure;

    // Results
    int              passed;
    int              failed;
    longint          cycle;

    hem_dma u_dut (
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
        .m_axi_awid         (m_axi_awid),
        .m_axi_awaddr       (m_axi_awaddr),
        .m_axi_awlen        (m_axi_awlen),
        .m_axi_awsize       (m_axi_awsize),
        .m_axi_awburst      (m_axi_awburst),
        .m_axi_awcache      (m_axi_awcache),
        .m_axi_awprot       (m_axi_awprot),
        .m_axi_awvalid      (m_axi_awvalid),
        .m_axi_awready      (m_axi_awready),
        .m_axi_wdata        (m_axi_wdata),
        .m_axi_wstrb        (m_axi_wstrb),
        .m_axi_wlast        (m_axi_wlast),
        .m_axi_wvalid       (m_axi_wvalid),
        .m_axi_wready       (m_axi_wready),
        .m_axi_bid          (m_axi_bid),
        .m_axi_bresp        (m_axi_bresp),
        .m_axi_bvalid       (m_axi_bvalid),
        .m_axi_bready       (m_axi_bready),
        .frm_desc_start     (frm_desc_start),
        .reg_desc_addr      (reg_desc_addr),
        .reg_sensor_count   (reg_sensor_count),
        .sto_load_ready     (sto_load_ready),
        .fus_vote_valid     (fus_vote_valid),
        .fus_vote_out       (fus_vote_out),
        .lab_wr_start       (lab_wr_start),
        .lab_wr_sensor      (lab_wr_sensor),
        .lab_wr_addr        (lab_wr_addr),
        .lab_wr_count       (lab_wr_count),
        .lab_beat_valid     (lab_beat_valid),
        .lab_beat_data      (lab_beat_data),
        .frm_ego_valid      (frm_ego_valid),
        .frm_ego_data       (frm_ego_data),
        .reg_ego_addr       (reg_ego_addr),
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
        .dma_lbl_ready      (dma_lbl_ready),
        .dma_wr_idle        (dma_wr_idle),
        .dma_ego_done       (dma_ego_done),
        .dma_bresp_err      (dma_bresp_err),
        .dma_bresp_sensor   (dma_bresp_sensor),
        .dma_bresp_ego      (dma_bresp_ego),
        .dma_err_desc_inc   (dma_err_desc_inc),
        .dma_err_rresp_inc  (dma_err_rresp_inc),
        .dma_err_bresp_inc  (dma_err_bresp_inc),
        .kf_rec_valid       (kf_rec_valid),
        .kf_rec_addr        (kf_rec_addr),
        .kf_rec_data        (kf_rec_data),
        .dma_kf_rec_ready   (dma_kf_rec_ready),
        .dma_kf_bresp       (dma_kf_bresp),
        .dma_kf_bresp_err   (dma_kf_bresp_err),
        .cal_rec_valid      (cal_rec_valid),
        .cal_rec_addr       (cal_rec_addr),
        .cal_rec_beats      (cal_rec_beats),
        .cal_rec_data       (cal_rec_data),
        .dma_cal_rec_ready  (dma_cal_rec_ready),
        .dma_cal_bresp      (dma_cal_bresp),
        .dma_cal_bresp_err  (dma_cal_bresp_err),
        .gnd_rec_valid      (gnd_rec_valid),
        .gnd_rec_addr       (gnd_rec_addr),
        .gnd_rec_beats      (gnd_rec_beats),
        .gnd_rec_data       (gnd_rec_data),
        .dma_gnd_rec_ready  (dma_gnd_rec_ready),
        .dma_gnd_bresp      (dma_gnd_bresp),
        .dma_gnd_bresp_err  (dma_gnd_bresp_err),
        .dma_bresp_ground   (dma_bresp_ground)
    );

    // Clock and watchdog
    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycle)
    );

    // Draw a number below n
    function automatic int draw(input int n);
        int value;
        value = $random(seed);
        if (value < 0) value = -value;
        return (n <= 0) ? 0 : value % n;
    endfunction

    function automatic bit chance(input int percent);
        return draw(100) < percent;
    endfunction

    // Filter records draw from a stream of their own, so a seed gives the same frames with or without them
    integer kf_seed;

    function automatic int kf_draw(input int n);
        int value;
        value = $random(kf_seed);
        if (value < 0) value = -value;
        return (n <= 0) ? 0 : value % n;
    endfunction

    // The calibration records draw from a stream of their own as well
    integer cal_seed;

    function automatic int cal_draw(input int n);
        int value;
        value = $random(cal_seed);
        if (value < 0) value = -value;
        return (n <= 0) ? 0 : value % n;
    endfunction

    task automatic check(input bit ok, input string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $display("Error: %s", what);
        end
    endtask

    // The vote draws from a stream of its own too
    integer vote_seed;

    function automatic int vote_draw(input int n);
        int value;
        value = $random(vote_seed);
        if (value < 0) value = -value;
        return (n <= 0) ? 0 : value % n;
    endfunction

    // Memory

    // Frame plan
    int              plan_sensors;
    longint          plan_desc;
    longint          plan_ego;
    longint          plan_list     [SENSORS];
    longint          plan_label    [SENSORS];
    int              plan_count    [SENSORS];
    bit              plan_enable   [SENSORS];
    bit              plan_labeled  [SENSORS];
    logic   [   5:0] plan_vote;
    int              plan_relabels [$];
    bit              relabel_ended [SENSORS];
    logic   [  31:0] plan_labels   [SENSORS] [$];
    logic   [1023:0] plan_ego_data;
    bit              lab_busy;

    logic   [ 127:0] mem           [longint];
    bit              poison_read   [longint];
    bit              poison_relist [longint];
    bit              relist_now;
    bit              poison_write  [longint];

    // Give unwritten memory a content that differs at every beat
    function automatic logic [127:0] fill_pattern(input longint beat);
        logic [63:0] mix;
        mix = beat * 64'h9E37_79B9_7F4A_7C15 + 64'h0123_4567_89AB_CDEF;
        return {mix ^ 64'hA5A5_5A5A_C3C3_3C3C, ~mix + 64'(beat)};
    endfunction

    function automatic logic [127:0] mem_beat(input longint beat);
        if (mem.exists(beat)) return mem[beat];
        return fill_pattern(beat);
    endfunction

    function automatic logic [31:0] mem_word(input longint byte_addr);
        logic [127:0] data;
        data = mem_beat(byte_addr >> 4);
        return data[32*int'(byte_addr[3:2])+:32];
    endfunction

    task automatic set_word(input longint byte_addr, input logic [31:0] value);
        logic [127:0] data;
        data = mem_beat(byte_addr >> 4);
        data[32*int'(byte_addr[3:2])+:32] = value;
        mem[byte_addr>>4] = data;
    endtask

    // AXI memory slave, read side

    typedef struct {
        longint beat;
        int     len;
        longint due;
    } burst_t;

    burst_t rd_queue        [$];
    int     rd_index;
    bit     rd_burst_bad;
    int     rd_err_bursts;
    int     ar_count;
    longint ar_first_cycle;
    longint desc_last_cycle;
    longint desc_beat_base;
    int     desc_beats;

    always @(posedge clk or negedge rst_n) begin
        burst_t head;
        longint beat;
        if (!rst_n) begin
            m_axi_arready <= 1'b0;
            m_axi_rvalid  <= 1'b0;
            m_axi_rlast   <= 1'b0;
            m_axi_rresp   <= 2'b00;
            m_axi_rdata   <= '0;
            m_axi_rid     <= 4'd0;
            rd_queue.delete();
            rd_index     = 0;
            rd_burst_bad = 1'b0;
        end else begin
            // Accept an address
            if (m_axi_arvalid && m_axi_arready) begin
                head.beat = longint'(m_axi_araddr >> 4);
                head.len  = int'(m_axi_arlen) + 1;
                head.due  = cycle + lat_min + draw(lat_max - lat_min + 1);
                rd_queue.push_back(head);
                if (ar_count == 0) ar_first_cycle = cycle;
                ar_count++;
            end
            m_axi_arready <= !chance(bp_ar);

            // Retire the beat just taken
            if (m_axi_rvalid && m_axi_rready) begin
                if (rd_queue[0].beat + rd_index >= desc_beat_base && rd_queue[0].beat + rd_index < desc_beat_base + desc_beats) begin
                    desc_last_cycle = cycle;
                end
                if (m_axi_rresp[1]) rd_burst_bad = 1'b1;
                rd_index++;
                if (rd_index == rd_queue[0].len) begin
                    if (rd_burst_bad) rd_err_bursts++;
                    rd_burst_bad = 1'b0;
                    rd_index     = 0;
                    void'(rd_queue.pop_front());
                end
            end

            // Present the next beat
            if (!m_axi_rvalid || m_axi_rready) begin
                if (rd_queue.size() != 0 && rd_queue[0].due <= cycle && !chance(bp_r)) begin
                    beat = rd_queue[0].beat + rd_index;
                    m_axi_rvalid <= 1'b1;
                    m_axi_rdata  <= mem_beat(beat);
                    m_axi_rlast  <= (rd_index == rd_queue[0].len - 1);
                    m_axi_rid    <= 4'd0;
                    if (poison_read.exists(beat) || (relist_now && poison_relist.exists(beat)))
                        m_axi_rresp <= chance(50) ? 2'b10 : 2'b11;
                    else m_axi_rresp <= chance(10) ? 2'b01 : 2'b00;
                end else begin
                    m_axi_rvalid <= 1'b0;
                    m_axi_rdata  <= {4{$random(seed)}};
                    m_axi_rlast  <= 1'b0;
                end
            end
        end
    end

    // AXI memory slave, write side

    typedef struct {
        logic [127:0] data;
        logic [15:0]  strb;
        logic         last;
    } wbeat_t;

    typedef struct {
        longint due;
        logic [1:0] resp;
        longint beat;
    } bresp_t;

    burst_t aw_queue       [$];
    wbeat_t w_queue        [$];
    bresp_t b_queue        [$];
    int     wr_err_bursts;
    int     wr_bursts_open;
    longint w_first_cycle;
    longint w_last_cycle;
    int     w_beats;
    longint label_w_last;
    int     label_w_beats;
    typedef struct {
        bit ego;
        bit ground;
        int sensor;
    } owner_t;
    owner_t bresp_expect[$];

    // Filter records: waiting for the hand-over, then for their response
    typedef struct {
        logic [39:0]  addr;
        logic [511:0] data;
    } kf_record_t;
    kf_record_t kf_waiting        [$];
    kf_record_t kf_frame          [$];
    bit         kf_beat           [longint];
    bit         kf_resp_expect    [$];
    bit         kf_took;
    int         kf_next;
    int         kf_bursts_open;
    int         frame_bursts_open;
    int         kf_done_pulses;
    int         kf_err_pulses;
    int         kf_err_expected;

    // Calibration records, as the filter records
    typedef struct {
        logic [39:0]  addr;
        int           beats;
        logic [767:0] data;
    } cal_record_t;
    cal_record_t cal_waiting      [$];
    cal_record_t cal_frame        [$];
    int          cal_beat         [longint];
    bit          cal_resp_expect  [$];
    bit          cal_took;
    int          cal_next;
    int          cal_bursts_open;
    int          cal_done_pulses;
    int          cal_err_pulses;
    int          cal_err_expected;
    int          cal_overtaken;
    bit          cal_addressed;

    // Ground record of the frame: its first beat, beat count and response
    int          gnd_beat         [longint];
    int          gnd_bursts_open;
    bit          gnd_resp_expect  [$];
    int          gnd_done_pulses;
    int          gnd_err_pulses;
    int          gnd_took_pulses;
    int          gnd_next;
    bit          gnd_answered;

    function automatic owner_t owner_of(input longint beat);
        owner_t owner;
        owner.ego = 1'b0;
        owner.ground = 1'b0;
        owner.sensor = -1;
        if (gnd_beat.exists(beat)) begin
            owner.ground = 1'b1;
            owner.sensor = 0;
            return owner;
        end
        if (beat >= (longint'(reg_ego_addr) >> 4) && beat < (longint'(reg_ego_addr) >> 4) + 8) begin
            owner.ego = 1'b1;
            owner.sensor = 0;
            return owner;
        end
        for (int s = 0; s < SENSORS; s++) begin
            if (plan_labeled[s] && beat >= (plan_label[s] >> 4)
                && beat < (plan_label[s] >> 4) + (plan_count[s] + 3) / 4) begin
                owner.sensor = s;
            end
        end
        return owner;
    endfunction

    always @(posedge clk or negedge rst_n) begin
        burst_t aw;
        bresp_t resp;
        wbeat_t wb;
        bit     bad;
        if (!rst_n) begin
            m_axi_awready <= 1'b0;
            m_axi_wready  <= 1'b0;
            m_axi_bvalid  <= 1'b0;
            m_axi_bresp   <= 2'b00;
            m_axi_bid     <= 4'd0;
            aw_queue.delete();
            w_queue.delete();
            b_queue.delete();
        end else begin
            // Take addresses and data independently
            if (m_axi_awvalid && m_axi_awready) begin
                aw.beat = longint'(m_axi_awaddr >> 4);
                aw.len  = int'(m_axi_awlen) + 1;
                aw.due  = 0;
                aw_queue.push_back(aw);
                wr_bursts_open++;
                if (cal_beat.exists(aw.beat)) begin
                    cal_bursts_open++;
                    if (aw.len != cal_beat[aw.beat] || m_axi_awaddr[6:0] != 7'd0) begin
                        failed++;
                        $display("Error: calibration record burst at %h of %0d beats", m_axi_awaddr,
                                 aw.len);
                    end
                end else if (gnd_beat.exists(aw.beat)) begin
                    gnd_bursts_open++;
                    if (aw.len != gnd_beat[aw.beat] || m_axi_awaddr[6:0] != 7'd0) begin
                        failed++;
                        $display("Error: ground record burst at %h of %0d beats", m_axi_awaddr,
                                 aw.len);
                    end
                end else if (kf_beat.exists(aw.beat)) begin
                    kf_bursts_open++;
                    if (aw.len != 4 || m_axi_awaddr[5:0] != 6'd0) begin
                        failed++;
                        $display("Error: filter record burst at %h of %0d beats", m_axi_awaddr,
                                 aw.len);
                    end
                end else begin
                    frame_bursts_open++;
                end
            end
            if (m_axi_wvalid && m_axi_wready) begin
                wb.data = m_axi_wdata;
                wb.strb = m_axi_wstrb;
                wb.last = m_axi_wlast;
                w_queue.push_back(wb);
                if (w_beats == 0) w_first_cycle = cycle;
                w_last_cycle = cycle;
                w_beats++;
            end
            m_axi_awready <= !chance(bp_aw);
            m_axi_wready  <= !chance(bp_w);

            // Complete a burst once its address and data are in
            if (aw_queue.size() != 0 && w_queue.size() >= aw_queue[0].len) begin
                aw  = aw_queue.pop_front();
                bad = 1'b0;
                for (int i = 0; i < aw.len; i++) begin
                    logic [127:0] data;
                    wb = w_queue.pop_front();
                    if (wb.last != (i == aw.len - 1)) begin
                        failed++;
                        $display("Error: slave saw wlast %0b on beat %0d of %0d", wb.last, i,
                                 aw.len);
                    end
                    if (poison_write.exists(aw.beat + i)) bad = 1'b1;
                    if ((kf_beat.exists(aw.beat) || cal_beat.exists(aw.beat) || gnd_beat.exists(aw.beat))
                        && wb.strb != 16'hFFFF) begin
                        failed++;
                        $display("Error: filter record beat %0d with strobes %h", i, wb.strb);
                    end
                    data = mem_beat(aw.beat + i);
                    for (int b = 0; b < 16; b++) begin
                        if (wb.strb[b]) data[8*b+:8] = wb.data[8*b+:8];
                    end
                    mem[aw.beat+i] = data;
                end
                resp.due  = cycle + 1 + draw(20);
                resp.resp = bad ? (chance(50) ? 2'b10 : 2'b11) : (chance(10) ? 2'b01 : 2'b00);
                resp.beat = aw.beat;
                b_queue.push_back(resp);
            end

            // Return responses in order
            if (m_axi_bvalid && m_axi_bready) begin
                resp = b_queue.pop_front();
                wr_bursts_open--;
                if (cal_beat.exists(resp.beat)) begin
                    cal_bursts_open--;
                    cal_resp_expect.push_back(resp.resp[1]);
                    cal_beat.delete(resp.beat);
                end else if (gnd_beat.exists(resp.beat)) begin
                    gnd_bursts_open--;
                    gnd_resp_expect.push_back(resp.resp[1]);
                    if (resp.resp[1]) begin
                        wr_err_bursts++;
                        bresp_expect.push_back(owner_of(resp.beat));
                    end
                    gnd_beat.delete(resp.beat);
                end else if (kf_beat.exists(resp.beat)) begin
                    kf_bursts_open--;
                    kf_resp_expect.push_back(resp.resp[1]);
                    for (int i = 0; i < 4; i++) kf_beat.delete(resp.beat + i);
                end else begin
                    frame_bursts_open--;
                    if (resp.resp[1]) begin
                        wr_err_bursts++;
                        bresp_expect.push_back(owner_of(resp.beat));
                    end
                end
            end
            if (!m_axi_bvalid || m_axi_bready) begin
                if (b_queue.size() != 0 && b_queue[0].due <= cycle && !chance(bp_b)) begin
                    m_axi_bvalid <= 1'b1;
                    m_axi_bresp  <= b_queue[0].resp;
                end else begin
                    m_axi_bvalid <= 1'b0;
                end
            end
        end
    end

    // Frame plan, built from the memory formats


    task automatic plan_clear();
        mem.delete();
        poison_read.delete();
        poison_relist.delete();
        plan_vote = 6'd0;
        plan_relabels.delete();
        poison_write.delete();
        for (int s = 0; s < SENSORS; s++) begin
            plan_list[s]    = 0;
            plan_label[s]   = 0;
            plan_count[s]   = 0;
            plan_enable[s]  = 1'b0;
            plan_labeled[s] = 1'b0;
            relabel_ended[s] = 1'b0;
            plan_labels[s].delete();
        end
    endtask

    task automatic plan_sensor(input int s, input longint list, input int count,
                               input longint label, input bit enable);
        plan_list[s]   = list;
        plan_count[s]  = count;
        plan_label[s]  = label;
        plan_enable[s] = enable;
    endtask

    function automatic bit desc_bad(input int s);
        return !plan_enable[s] || plan_count[s] > 4096 || plan_list[s][3:0] != 0 || plan_label[s][3:0] != 0;
    endfunction

    function automatic bit desc_burst_bad();
        for (int s = 0; s < plan_sensors; s++) begin
            if (poison_read.exists((plan_desc >> 4) + s)) return 1'b1;
        end
        return 1'b0;
    endfunction

    // First poisoned record of a list, or its count
    function automatic int first_bad_record(input int s);
        for (int i = 0; i < plan_count[s]; i++) begin
            if (poison_read.exists((plan_list[s] >> 4) + i)) return i;
        end
        return plan_count[s];
    endfunction

    // First record of the second read that meets a poisoned beat, or the count
    function automatic int first_bad_relist(input int s);
        for (int i = 0; i < plan_count[s]; i++) begin
            if (poison_read.exists((plan_list[s] >> 4) + i) || poison_relist.exists((plan_list[s] >> 4) + i))
                return i;
        end
        return plan_count[s];
    endfunction

    // A second pass writes labels when its read delivers the whole list
    function automatic bit relabel_labeled(input int s);
        return plan_labeled[s] && first_bad_relist(s) == plan_count[s];
    endfunction

    // Write descriptors, sentinels and expected labels into memory
    task automatic plan_commit();
        logic [127:0] desc;
        for (int s = 0; s < plan_sensors; s++) begin
            desc = '0;
            desc[39:0] = plan_list[s][39:0];
            desc[47:40] = 8'(draw(256));
            desc[63:48] = 16'(plan_count[s]);
            desc[103:64] = plan_label[s][39:0];
            desc[126:104] = 23'(draw(1 << 23));
            desc[127] = plan_enable[s];
            mem[(plan_desc>>4)+s] = desc;
        end
        for (int s = 0; s < plan_sensors; s++) begin
            plan_labeled[s] = !desc_burst_bad() && !desc_bad(s) && plan_count[s] > 0 &&
                first_bad_record(s) == plan_count[s];
            if (plan_labeled[s]) begin
                for (int i = 0; i < plan_count[s] + 8; i++)
                set_word(plan_label[s] + 4 * i, SENTINEL);
                for (int i = 0; i < plan_count[s]; i++) plan_labels[s].push_back($random(seed));
            end
        end
        for (int w = 0; w < 32; w++) plan_ego_data[32*w+:32] = $random(seed);
        for (int s = 0; s < plan_sensors; s++) begin
            if (plan_vote[s]) plan_relabels.push_back(s);
        end
    endtask

    // Store side: load readiness and record capture

    int             load_seen;
    int             vote_pulses;
    bit             load_relabel_now;
    bit             load_ever;
    int             load_sensor_now;
    logic   [  1:0] load_fail_now;
    int             load_count_now;
    longint         load_label_now;
    logic   [127:0] load_records     [$];
    int             ready_delay;
    int             desc_inc_pulses;
    int             rresp_inc_pulses;
    int             bresp_inc_pulses;
    int             ar_done_pulses;
    int             desc_done_pulses;
    int             ego_done_pulses;
    longint         rec_first_cycle;
    longint         rec_last_cycle;
    longint         desc_done_cycle;
    int             rec_total;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sto_load_ready <= 1'b0;
            ready_delay = 2;
        end else begin
            if (dma_load_start) begin
                sto_load_ready <= 1'b0;
                ready_delay = -1;
            end else if (dma_load_end) begin
                ready_delay = 1 + draw(12);
            end else if (ready_delay > 0) begin
                ready_delay--;
            end else if (ready_delay == 0) begin
                sto_load_ready <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            if (dma_err_desc_inc) desc_inc_pulses++;
            if (dma_err_rresp_inc) rresp_inc_pulses++;
            if (dma_err_bresp_inc) bresp_inc_pulses++;
            if (dma_ego_done) ego_done_pulses++;
            if (dma_desc_done) begin
                desc_done_pulses++;
                desc_done_cycle = cycle;
            end
            if (dma_desc_ar_done) begin
                ar_done_pulses++;
                check(
                    m_axi_arvalid && m_axi_arready && m_axi_araddr == plan_desc[39:0] && m_axi_arlen == plan_sensors - 1,
                    "descriptor address handshake and ar_done pulse disagree");
            end
            if (fus_vote_valid) vote_pulses++;
            if (dma_load_start) begin
                int want;
                bit relabel;
                relabel          = load_seen >= plan_sensors;
                want             = relabel ? (load_seen - plan_sensors < plan_relabels.size()
                    ? plan_relabels[load_seen-plan_sensors] : -1) : load_seen;
                load_sensor_now  = dma_load_sensor;
                load_relabel_now = dma_load_relabel;
                load_fail_now    = dma_load_fail;
                load_count_now   = dma_load_count;
                load_label_now   = dma_load_label_addr;
                relist_now       = dma_load_relabel;
                load_ever        = 1'b1;
                load_records.delete();
                check(dma_load_sensor == want && dma_load_relabel == relabel, $sformatf(
                      "load %0d of sensor %0d relabel %0b, expected sensor %0d relabel %0b",
                      load_seen, dma_load_sensor, dma_load_relabel, want, relabel));
                if (relabel) check(vote_pulses == 1, "relabel load before the vote");
            end
            if (!dma_load_start && load_ever)
                check(dma_load_relabel == load_relabel_now, "relabel flag changed within a load");
            if (dma_rec_valid) begin
                load_records.push_back(dma_rec_data);
                if (rec_total == 0) rec_first_cycle = cycle;
                rec_last_cycle = cycle;
                rec_total++;
            end
            if (dma_load_end) begin
                check_load(load_sensor_now, load_relabel_now, dma_load_rd_err);
                if (load_relabel_now) relabel_ended[load_sensor_now] = 1'b1;
                load_seen++;
            end
            if (dma_bresp_err) begin
                if (bresp_expect.size() == 0) begin
                    check(1'b0, "write error reported with no error response");
                end else begin
                    owner_t owner;
                    owner = bresp_expect.pop_front();
                    check(
                        dma_bresp_ego == owner.ego && dma_bresp_ground == owner.ground
                            && (owner.ego || owner.ground || dma_bresp_sensor == owner.sensor),
                        $sformatf(
                        "write error for ego %0b ground %0b sensor %0d, expected ego %0b ground %0b sensor %0d",
                        dma_bresp_ego,
                        dma_bresp_ground,
                        dma_bresp_sensor,
                        owner.ego,
                        owner.ground,
                        owner.sensor
                        ));
                end
            end
            if (dma_wr_idle && (frame_bursts_open != 0 || (m_axi_awvalid
                    && !kf_beat.exists(longint'(m_axi_awaddr >> 4))
                    && !gnd_beat.exists(longint'(m_axi_awaddr >> 4))
                    && !cal_beat.exists(longint'(m_axi_awaddr >> 4))))) begin
                check(1'b0, "write side idle with a frame burst still open");
            end
            if (dma_kf_bresp) begin
                kf_done_pulses++;
                if (kf_resp_expect.size() == 0) begin
                    check(1'b0, "filter record response with no record answered");
                end else begin
                    bit want;
                    want = kf_resp_expect.pop_front();
                    check(dma_kf_bresp_err == want, $sformatf(
                          "filter record response error %0b, expected %0b", dma_kf_bresp_err, want
                          ));
                    if (want) kf_err_expected++;
                end
            end
            if (dma_kf_bresp_err) kf_err_pulses++;
            check(!dma_kf_bresp_err || dma_kf_bresp, "filter record error without its response");
            if (kf_rec_valid && dma_kf_rec_ready) begin
                check(kf_waiting.size() != 0, "filter record taken with none offered");
                if (kf_waiting.size() != 0) void'(kf_waiting.pop_front());
                kf_took = 1'b1;
            end
            if (dma_cal_bresp) begin
                cal_done_pulses++;
                if (cal_resp_expect.size() == 0) begin
                    check(1'b0, "calibration record response with no record answered");
                end else begin
                    bit want;
                    want = cal_resp_expect.pop_front();
                    check(dma_cal_bresp_err == want, $sformatf(
                          "calibration record response error %0b, expected %0b", dma_cal_bresp_err,
                          want));
                    if (want) cal_err_expected++;
                end
            end
            if (dma_gnd_bresp) begin
                gnd_done_pulses++;
                gnd_answered = 1'b1;
                if (gnd_resp_expect.size() == 0) begin
                    check(1'b0, "ground record response with no record answered");
                end else begin
                    bit want;
                    want = gnd_resp_expect.pop_front();
                    check(dma_gnd_bresp_err == want, $sformatf(
                          "ground record response error %0b, expected %0b", dma_gnd_bresp_err, want));
                    check(dma_bresp_err == want && dma_err_bresp_inc == want,
                          "ground record error not reported to the frame");
                end
            end
            if (dma_gnd_bresp_err) gnd_err_pulses++;
            check(!dma_gnd_bresp_err || dma_gnd_bresp, "ground record error without its response");
            check(!dma_gnd_bresp || !(dma_kf_bresp || dma_cal_bresp || dma_ego_done),
                  "ground record response reported to another owner");
            if (gnd_rec_valid && dma_gnd_rec_ready) gnd_took_pulses++;
            if (dma_cal_bresp_err) cal_err_pulses++;
            check(!dma_cal_bresp_err || dma_cal_bresp, "calibration record error without its response");
            check(!dma_cal_bresp || !(dma_bresp_err || dma_err_bresp_inc || dma_kf_bresp),
                  "calibration record response reported to the frame or the filter");

            // A waiting calibration record goes ahead of every burst not yet addressed, so
            // at most the burst already in the address register passes it
            if (cal_rec_valid && !cal_addressed && m_axi_awvalid && m_axi_awready
                && !cal_beat.exists(longint'(m_axi_awaddr >> 4))) begin
                cal_overtaken++;
                check(cal_overtaken <= 1, $sformatf(
                      "%0d bursts addressed ahead of a waiting calibration record", cal_overtaken));
            end
            if (cal_rec_valid && dma_cal_rec_ready) begin
                check(cal_waiting.size() != 0, "calibration record taken with none offered");
                if (cal_waiting.size() != 0) void'(cal_waiting.pop_front());
                cal_took = 1'b1;
            end
            if (m_axi_awvalid && m_axi_awready && cal_beat.exists(longint'(m_axi_awaddr >> 4)))
                cal_addressed = 1'b1;
        end
    end

    // Compare one finished load with the plan
    task automatic check_load(input int s, input bit relabel, input logic rd_err);
        logic [1:0] fail;
        int         good;
        bit         ok;
        if (desc_burst_bad()) fail = FAIL_READ;
        else if (desc_bad(s)) fail = FAIL_DESCRIPTOR;
        else fail = FAIL_NONE;
        check(load_fail_now == fail, $sformatf(
              "sensor %0d fail code %0d, expected %0d", s, load_fail_now, fail));
        if (fail != FAIL_NONE) begin
            check(load_records.size() == 0 && rd_err == 1'b0, $sformatf(
                  "sensor %0d failed but passed %0d records", s, load_records.size()));
            return;
        end
        check(load_count_now == plan_count[s] && load_label_now == plan_label[s], $sformatf(
              "sensor %0d count %0d label %h, expected %0d %h",
              s,
              load_count_now,
              load_label_now,
              plan_count[s],
              plan_label[s]
              ));
        good = relabel ? first_bad_relist(s) : first_bad_record(s);
        check(rd_err == (good != plan_count[s]), $sformatf(
              "sensor %0d read error flag %0b", s, rd_err));
        ok = (load_records.size() == good);
        for (int i = 0; i < load_records.size() && ok; i++) begin
            if (load_records[i] !== mem_beat((plan_list[s] >> 4) + i)) begin
                ok = 1'b0;
                $display("Error: sensor %0d record %0d is %h, expected %h", s, i, load_records[i],
                         mem_beat((plan_list[s] >> 4) + i));
            end
        end
        check(ok, $sformatf(
              "sensor %0d passed %0d records, expected %0d", s, load_records.size(), good));
    endtask

    // Labeler and frame controller

    task automatic wait_cycles(input int count);
        repeat (count) @(negedge clk);
    endtask

    // Offer the waiting filter records one by one, the next one right after a hand-over
    always @(negedge clk) begin
        if (rst_n) begin
            if (kf_rec_valid && kf_took) begin
                kf_rec_valid = 1'b0;
                kf_rec_addr  = {$random(kf_seed), 8'(kf_draw(256))};
                kf_rec_data  = {16{$random(kf_seed)}};
            end
            kf_took = 1'b0;
            if (!kf_rec_valid && kf_waiting.size() != 0 && kf_draw(100) >= kf_gap) begin
                kf_rec_valid = 1'b1;
                kf_rec_addr  = kf_waiting[0].addr;
                kf_rec_data  = kf_waiting[0].data;
            end
        end
    end

    // Offer the waiting calibration records one by one
    always @(negedge clk) begin
        if (rst_n) begin
            if (cal_rec_valid && cal_took) begin
                cal_rec_valid = 1'b0;
                cal_rec_addr  = {$random(cal_seed), 8'(cal_draw(256))};
                cal_rec_beats = 3'(cal_draw(8));
                cal_rec_data  = {24{$random(cal_seed)}};
            end
            cal_took = 1'b0;
            if (!cal_rec_valid && cal_waiting.size() != 0 && cal_draw(100) >= kf_gap) begin
                cal_rec_valid = 1'b1;
                cal_rec_addr  = cal_waiting[0].addr;
                cal_rec_beats = 3'(cal_waiting[0].beats);
                cal_rec_data  = cal_waiting[0].data;
                cal_overtaken = 0;
                cal_addressed = 1'b0;
            end
        end
    end

    // Queue a calibration record of 1 to 6 beats at a fresh 128-byte aligned address,
    // sometimes with a write error
    task automatic push_cal_record();
        cal_record_t record;
        if (cal_draw(100) >= cal_records) return;
        record.addr  = 40'h00_F800_0000 + 40'(128 * cal_next) + 40'(4096 * cal_draw(16));
        record.beats = 1 + cal_draw(6);
        cal_next++;
        for (int w = 0; w < 24; w++) record.data[32*w+:32] = $random(cal_seed);
        cal_beat[longint'(record.addr)>>4] = record.beats;
        if (cal_draw(100) < 15) poison_write[(longint'(record.addr)>>4)+cal_draw(record.beats)] = 1'b1;
        cal_waiting.push_back(record);
        cal_frame.push_back(record);
    endtask

    // Offer a ground record of 3 to 8 beats at a fresh 128-byte aligned address after the
    // label writes, sometimes with a write error, and wait for its response as the ego record does
    task automatic write_ground();
        int beats;
        bit poisoned;
        gnd_rec_addr  = 40'h00_FC00_0000 + 40'(128 * gnd_next) + 40'(4096 * draw(16));
        gnd_next++;
        beats = 3 + draw(6);
        gnd_rec_beats = 4'(beats);
        for (int w = 0; w < 32; w++) gnd_rec_data[32*w+:32] = $random(seed);
        gnd_beat[longint'(gnd_rec_addr)>>4] = beats;
        poisoned = draw(100) < 20;
        if (poisoned) poison_write[(longint'(gnd_rec_addr)>>4)+draw(beats)] = 1'b1;
        gnd_took_pulses = 0;
        gnd_answered = 1'b0;
        gnd_rec_valid = 1'b1;
        while (gnd_took_pulses == 0) @(negedge clk);
        gnd_rec_valid = 1'b0;
        check(gnd_took_pulses == 1, "ground record taken once");
        while (!gnd_answered) @(negedge clk);
        for (int w = 0; w < 4 * beats; w++) begin
            if (mem_word(gnd_rec_addr + 4 * w) !== gnd_rec_data[32*w+:32]) begin
                check(1'b0, $sformatf("ground record word %0d at %h", w, gnd_rec_addr));
                break;
            end
        end
        $display("ground record at %h: %0d beats, write error %0b", gnd_rec_addr, beats, gnd_err_pulses != 0);
        gnd_rec_addr = {$random(seed), 8'(draw(256))};
        gnd_rec_data = {32{$random(seed)}};
    endtask

    // Queue a filter record at a fresh 64-byte aligned address, sometimes with a write error
    task automatic push_record();
        kf_record_t record;
        record.addr = 40'h00_F000_0000 + 40'(64 * kf_next) + 40'(4096 * kf_draw(16));
        kf_next++;
        for (int w = 0; w < 16; w++) record.data[32*w+:32] = $random(kf_seed);
        for (int b = 0; b < 4; b++) kf_beat[(longint'(record.addr)>>4)+b] = 1'b1;
        if (kf_draw(100) < 15) poison_write[(longint'(record.addr)>>4)+kf_draw(4)] = 1'b1;
        kf_waiting.push_back(record);
        kf_frame.push_back(record);
    endtask

    task automatic send_label_beat(input logic [127:0] data);
        bit ready_now;
        lab_beat_valid = 1'b1;
        lab_beat_data  = data;
        forever begin
            ready_now = dma_lbl_ready;
            @(posedge clk);
            @(negedge clk);
            if (ready_now) break;
        end
        lab_beat_valid = 1'b0;
        lab_beat_data  = {4{$random(seed)}};
    endtask

    task automatic write_labels(input int s);
        logic [127:0] data;
        int beats;
        int kf_at;
        int cal_at;
        lab_wr_start  = 1'b1;
        lab_wr_sensor = 3'(s);
        lab_wr_addr   = plan_label[s][39:0];
        lab_wr_count  = 13'(plan_count[s]);
        @(negedge clk);
        lab_wr_start = 1'b0;
        lab_wr_sensor = 3'(draw(8));
        lab_wr_addr = {$random(seed), 8'(draw(256))};
        lab_wr_count = 13'(draw(8192));
        beats = (plan_count[s] + 3) / 4;
        kf_at = (!measure && kf_draw(100) < 40) ? kf_draw(beats) : -1;
        cal_at = (cal_records > 0) ? cal_draw(beats) : -1;
        for (int j = 0; j < beats; j++) begin
            if (j == kf_at) push_record();
            if (j == cal_at) push_cal_record();
            data = '0;
            for (int q = 0; q < 4; q++) begin
                if (4 * j + q < plan_count[s]) data[32*q+:32] = plan_labels[s][4*j+q];
            end
            if (lab_gap > 0 && chance(lab_gap)) wait_cycles(1 + draw(4));
            send_label_beat(data);
        end
        wait_cycles(1);
    endtask

    task automatic write_ego();
        frm_ego_data  = plan_ego_data;
        frm_ego_valid = 1'b1;
        @(negedge clk);
        frm_ego_valid = 1'b0;
        while (ego_done_pulses == 0) @(negedge clk);
        frm_ego_data = {32{$random(seed)}};
    endtask

    // Frame runner

    task automatic run_frame(input string name);
        int bad_desc;
        int expect_desc_inc;
        int frame_failed;
        string verdict;
        bit ok;
        frame_failed     = failed;
        reg_desc_addr    = plan_desc[39:0];
        reg_ego_addr     = plan_ego[39:0];
        reg_sensor_count = 3'(plan_sensors);
        plan_commit();
        desc_beat_base   = plan_desc >> 4;
        desc_beats       = plan_sensors;
        load_seen        = 0;
        vote_pulses      = 0;
        desc_inc_pulses  = 0;
        rresp_inc_pulses = 0;
        bresp_inc_pulses = 0;
        ar_done_pulses   = 0;
        desc_done_pulses = 0;
        ego_done_pulses  = 0;
        rd_err_bursts    = 0;
        wr_err_bursts    = 0;
        ar_count         = 0;
        rec_total        = 0;
        w_beats          = 0;
        kf_done_pulses   = 0;
        kf_err_pulses    = 0;
        kf_err_expected  = 0;
        kf_frame.delete();
        cal_done_pulses  = 0;
        cal_err_pulses   = 0;
        cal_err_expected = 0;
        cal_frame.delete();
        gnd_done_pulses  = 0;
        gnd_err_pulses   = 0;
        bresp_expect.delete();
        $display("frame %s: %0d sensors, descriptors at %h", name, plan_sensors, plan_desc);

        @(negedge clk);
        fus_vote_out   = 6'd0;
        frm_desc_start = 1'b1;
        @(negedge clk);
        frm_desc_start = 1'b0;

        // Records of an earlier frame may fall between this frame's label bursts, except in
        // the rate measurement, which counts label beats only
        if (!measure) repeat (kf_draw(3)) push_record();
        if (cal_records > 0) push_cal_record();

        // Read lists and write labels side by side, then the second passes after the vote
        fork
            begin
                while (load_seen < plan_sensors) @(negedge clk);
                wait_cycles(vote_draw(4) == 0 ? 0 : vote_draw(300));
                fus_vote_valid = 1'b1;
                fus_vote_out   = plan_vote;
                @(negedge clk);
                fus_vote_valid = 1'b0;
                while (load_seen < plan_sensors + plan_relabels.size()) @(negedge clk);
            end
            begin
                lab_busy = 1'b1;
                for (int s = 0; s < plan_sensors; s++) begin
                    if (plan_labeled[s]) begin
                        wait_cycles(draw(30));
                        write_labels(s);
                    end
                end
                foreach (plan_relabels[i]) begin
                    int s;
                    s = plan_relabels[i];
                    while (!relabel_ended[s]) @(negedge clk);
                    if (relabel_labeled(s)) begin
                        for (int j = 0; j < plan_count[s]; j++) plan_labels[s][j] = $random(vote_seed);
                        wait_cycles(draw(30));
                        write_labels(s);
                    end
                end
                lab_busy = 1'b0;
            end
        join
        $display("frame %s: vote %b, %0d relabel loads", name, plan_vote, plan_relabels.size());

        // Write the ego record once label writes have drained
        while (!dma_wr_idle) @(negedge clk);
        label_w_beats = w_beats;
        label_w_last  = w_last_cycle;
        wait_cycles(draw(5));
        if (!measure && gnd_records > 0 && draw(100) < gnd_records) write_ground();
        write_ego();
        push_record();
        if (cal_records > 0) push_cal_record();
        // Wait for every record's response. A record leaves kf_waiting when its last beat
        // is loaded, which can be before its address is taken under address backpressure.
        while (kf_waiting.size() != 0 || kf_bursts_open != 0 || kf_done_pulses != kf_frame.size()
               || cal_waiting.size() != 0 || cal_bursts_open != 0 || cal_done_pulses != cal_frame.size())
            @(negedge clk);
        wait_cycles(30);

        // Counters and pulses
        expect_desc_inc = 0;
        if (!desc_burst_bad()) begin
            for (int s = 0; s < plan_sensors; s++) expect_desc_inc += desc_bad(s);
        end
        check(ar_done_pulses == 1, $sformatf("%0d ar_done pulses", ar_done_pulses));
        check(desc_done_pulses == 1 && desc_done_cycle > desc_last_cycle, $sformatf(
              "%0d desc_done pulses, last at %0d after the last beat at %0d",
              desc_done_pulses,
              desc_done_cycle,
              desc_last_cycle
              ));
        check(desc_inc_pulses == expect_desc_inc, $sformatf(
              "%0d descriptor errors counted, expected %0d", desc_inc_pulses, expect_desc_inc));
        check(rresp_inc_pulses == rd_err_bursts, $sformatf(
              "%0d read error bursts counted, slave returned %0d", rresp_inc_pulses, rd_err_bursts
              ));
        check(bresp_inc_pulses == wr_err_bursts, $sformatf(
              "%0d write errors counted, slave returned %0d", bresp_inc_pulses, wr_err_bursts));
        check(bresp_expect.size() == 0, $sformatf(
              "%0d write errors not reported", bresp_expect.size()));
        check(ego_done_pulses == 1, $sformatf("%0d ego_done pulses", ego_done_pulses));
        check(load_seen == plan_sensors + plan_relabels.size(), $sformatf(
              "%0d loads, expected %0d", load_seen, plan_sensors + plan_relabels.size()));
        if (desc_burst_bad())
            check(ar_count == 1, $sformatf("%0d reads after a descriptor read error", ar_count));

        // Labels, untouched words past each array, and the ego record
        for (int s = 0; s < plan_sensors; s++) begin
            if (!plan_labeled[s]) continue;
            ok = 1'b1;
            for (int i = 0; i < plan_count[s] + 8 && ok; i++) begin
                logic [31:0] want;
                want = (i < plan_count[s]) ? plan_labels[s][i] : SENTINEL;
                if (mem_word(plan_label[s] + 4 * i) !== want) begin
                    ok = 1'b0;
                    $display("Error: sensor %0d label word %0d is %h, expected %h", s, i, mem_word(
                             plan_label[s] + 4 * i), want);
                end
            end
            check(ok, $sformatf("sensor %0d label array", s));
        end
        ok = 1'b1;
        for (int w = 0; w < 32; w++) begin
            if (mem_word(plan_ego + 4 * w) !== plan_ego_data[32*w+:32]) ok = 1'b0;
        end
        check(ok, "ego record in memory");
        foreach (kf_frame[r]) begin
            ok = 1'b1;
            for (int w = 0; w < 16; w++) begin
                if (mem_word(kf_frame[r].addr + 4 * w) !== kf_frame[r].data[32*w+:32]) ok = 1'b0;
            end
            check(ok, $sformatf("filter record at %h in memory", kf_frame[r].addr));
        end
        check(kf_done_pulses == kf_frame.size() && kf_resp_expect.size() == 0, $sformatf(
              "%0d filter record responses for %0d records", kf_done_pulses, kf_frame.size()));
        $display("frame %s: %0d filter records, %0d with a write error", name, kf_frame.size(),
                 kf_err_expected);
        check(
            kf_err_pulses == kf_err_expected, $sformatf(
            "%0d filter record errors reported, slave returned %0d", kf_err_pulses, kf_err_expected
            ));

        foreach (cal_frame[r]) begin
            ok = 1'b1;
            for (int w = 0; w < 4 * cal_frame[r].beats; w++) begin
                if (mem_word(cal_frame[r].addr + 4 * w) !== cal_frame[r].data[32*w+:32]) ok = 1'b0;
            end
            check(ok, $sformatf("calibration record at %h in memory", cal_frame[r].addr));
        end
        check(cal_done_pulses == cal_frame.size() && cal_resp_expect.size() == 0, $sformatf(
              "%0d calibration record responses for %0d records", cal_done_pulses, cal_frame.size()));
        check(cal_err_pulses == cal_err_expected, $sformatf(
              "%0d calibration record errors reported, slave returned %0d", cal_err_pulses,
              cal_err_expected));
        if (cal_records > 0)
            $display("frame %s: %0d calibration records, %0d with a write error", name,
                     cal_frame.size(), cal_err_expected);

        if (measure) report_rates();
        verdict = (failed == frame_failed) ? "ok" : "FAILED";
        $display("frame %s: %s, %0d passed, %0d failed so far", name, verdict, passed, failed);
    endtask

    task automatic report_rates();
        real read_rate;
        real write_rate;
        read_rate  = real'(rec_total) / real'(rec_last_cycle - rec_first_cycle + 1);
        write_rate = real'(label_w_beats) / real'(label_w_last - w_first_cycle + 1);
        $display(
            "read throughput: %0d records in %0d cycles, %0.3f beats per cycle at latency %0d to %0d",
            rec_total, rec_last_cycle - rec_first_cycle + 1, read_rate, lat_min, lat_max);
        $display("write throughput: %0d label beats in %0d cycles, %0.3f beats per cycle",
                 label_w_beats, label_w_last - w_first_cycle + 1, write_rate);
        check(read_rate >= 0.99, "read side keeps one beat per cycle");
        check(write_rate >= 0.99, "write side keeps one beat per cycle");
    endtask

    // Scenarios

    // Lists of 0, 1, 15, 16, 17 and 4,096 records, some across 4 KB
    task automatic frame_lengths();
        plan_clear();
        plan_sensors = 6;
        plan_desc = 40'h12_0000_0F80;
        plan_ego = 40'h12_3456_7F80;
        plan_sensor(0, 40'h01_0000_0000, 0, 40'h08_0000_0000, 1'b1);
        plan_sensor(1, 40'h01_0000_1FF0, 1, 40'h08_0000_1FF0, 1'b1);
        plan_sensor(2, 40'h01_0000_2FC0, 15, 40'h08_0000_2FE0, 1'b1);
        plan_sensor(3, 40'h01_0000_3000, 16, 40'h08_0000_3400, 1'b1);
        plan_sensor(4, 40'h01_0000_4F10, 17, 40'h08_0000_4FF0, 1'b1);
        plan_sensor(5, 40'hFF_FFF0_07F0, 4096, 40'h08_0001_0FC0, 1'b1);
        run_frame("lengths");
    endtask

    // Every descriptor check, one good sensor among them
    task automatic frame_descriptors();
        plan_clear();
        plan_sensors = 6;
        plan_desc = 40'h00_2000_0000;
        plan_ego = 40'h00_2000_1000;
        plan_sensor(0, 40'h00_3000_0000, 10, 40'h00_4000_0000, 1'b0);
        plan_sensor(1, 40'h00_3000_1000, 4097, 40'h00_4000_1000, 1'b1);
        plan_sensor(2, 40'h00_3000_2008, 10, 40'h00_4000_2000, 1'b1);
        plan_sensor(3, 40'h00_3000_3000, 10, 40'h00_4000_3004, 1'b1);
        plan_sensor(4, 40'h00_3000_4000, 33, 40'h00_4000_4000, 1'b1);
        plan_sensor(5, 40'h00_3000_5000, 65535, 40'h00_4000_5000, 1'b1);
        run_frame("descriptors");
    endtask

    // An error beat in the descriptor burst
    task automatic frame_desc_read_error();
        plan_clear();
        plan_sensors = 4;
        plan_desc = 40'h00_5000_0080;
        plan_ego = 40'h00_5000_1000;
        for (int s = 0; s < 4; s++) begin
            plan_sensor(s, 40'h00_6000_0000 + 40'h1000 * s, 20, 40'h00_7000_0000 + 40'h1000 * s,
                        1'b1);
        end
        poison_read[(plan_desc>>4)+2] = 1'b1;
        run_frame("descriptor read error");
    endtask

    // Error beats inside lists, and write errors on labels and the ego record
    task automatic frame_bus_errors();
        plan_clear();
        plan_sensors = 3;
        plan_desc = 40'h00_8000_0000;
        plan_ego = 40'h00_8000_2000;
        plan_sensor(0, 40'h00_9000_0000, 100, 40'h00_A000_0000, 1'b1);
        plan_sensor(1, 40'h00_9000_2000, 21, 40'h00_A000_2000, 1'b1);
        plan_sensor(2, 40'h00_9000_4000, 5, 40'h00_A000_4000, 1'b1);
        poison_read[(plan_list[0]>>4)+40] = 1'b1;
        poison_read[(plan_list[0]>>4)+41] = 1'b1;
        poison_read[(plan_list[0]>>4)+70] = 1'b1;
        poison_read[(plan_list[2]>>4)+0] = 1'b1;
        poison_write[(plan_label[1]>>4)+1] = 1'b1;
        poison_write[(plan_ego>>4)+7] = 1'b1;
        run_frame("bus errors");
    endtask

    // One long list at a fixed latency for the rate measurement
    task automatic frame_rate();
        plan_clear();
        plan_sensors = 1;
        plan_desc = 40'h00_B000_0000;
        plan_ego = 40'h00_B000_1000;
        plan_sensor(0, 40'h00_C000_0400, 4096, 40'h00_D000_0000, 1'b1);
        run_frame("rate");
    endtask

    // Second reads after the vote: a whole list, a read error in the second read only, a list
    // across 4 KB and a failed descriptor, which the vote never names but the DMA must pass
    task automatic frame_relabel();
        plan_clear();
        plan_sensors = 5;
        plan_desc = 40'h00_3100_0000;
        plan_ego = 40'h00_3100_1000;
        plan_sensor(0, 40'h00_3200_0000, 40, 40'h00_3300_0000, 1'b1);
        plan_sensor(1, 40'h00_3200_1000, 17, 40'h00_3300_1000, 1'b1);
        plan_sensor(2, 40'h00_3200_2000, 100, 40'h00_3300_2000, 1'b1);
        plan_sensor(3, 40'h00_3200_3800, 4096, 40'h00_3301_0000, 1'b1);
        plan_sensor(4, 40'h00_3200_4000, 12, 40'h00_3300_4000, 1'b0);
        poison_relist[(plan_list[2]>>4)+33] = 1'b1;
        poison_relist[(plan_list[2]>>4)+34] = 1'b1;
        plan_vote = 6'b01_1101;
        run_frame("relabel");
    endtask

    // Five of six sensors left out, the largest set the vote can give
    task automatic frame_relabel_five();
        plan_clear();
        plan_sensors = 6;
        plan_desc = 40'h00_3400_0080;
        plan_ego = 40'h00_3400_1000;
        for (int s = 0; s < 6; s++) begin
            plan_sensor(s, 40'h00_3500_0000 + 40'h2000 * s, 30 + 7 * s, 40'h00_3600_0000 + 40'h2000 * s,
                        1'b1);
        end
        poison_relist[(plan_list[5]>>4)+plan_count[5]-1] = 1'b1;
        plan_vote = 6'b11_1110;
        run_frame("relabel five");
    endtask

    // Random sensors, lengths, addresses near page ends and errors
    function automatic longint near_page(input longint base);
        longint page;
        page = base + longint'(draw(64)) * 4096;
        if (chance(50)) return page + 4096 - 16 * (1 + draw(20));
        return page + 16 * draw(256);
    endfunction

    task automatic frame_random(input int number);
        int count;
        plan_clear();
        plan_sensors = 1 + draw(SENSORS);
        plan_desc = 40'h00_E000_0000 + 128 * draw(1024);
        plan_ego = 40'h00_E100_0000 + 128 * draw(1024);
        for (int s = 0; s < plan_sensors; s++) begin
            count = chance(10) ? draw(4097) : draw(80);
            plan_sensor(s, near_page(40'h01_0000_0000 + 40'h100_0000 * s), count, near_page(
                        40'h02_0000_0000 + 40'h100_0000 * s), !chance(8));
            if (chance(5)) plan_count[s] = 4097 + draw(60000);
            if (chance(4)) plan_list[s] += 4 * (1 + draw(3));
            if (chance(4)) plan_label[s] += 4 * (1 + draw(3));
            if (chance(12) && count > 0) poison_read[(plan_list[s]>>4)+draw(count)] = 1'b1;
            if (chance(12) && count > 0) poison_write[(plan_label[s]>>4)+draw((count+3)/4)] = 1'b1;
        end
        if (chance(5)) poison_read[(plan_desc>>4)+draw(plan_sensors)] = 1'b1;
        if (chance(10)) poison_write[(plan_ego>>4)+draw(8)] = 1'b1;
        if (vote_draw(2) == 0) begin
            plan_vote = 6'(vote_draw(64)) & 6'((1 << plan_sensors) - 1);
            for (int s = 0; s < plan_sensors; s++) begin
                if (plan_vote[s] && plan_count[s] > 0 && plan_count[s] <= 4096 && vote_draw(100) < 15)
                    poison_relist[(plan_list[s]>>4)+vote_draw(plan_count[s])] = 1'b1;
            end
        end
        run_frame($sformatf("random %0d", number));
    endtask

    // Main sequence

    initial begin
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        kf_seed = seed + 7919;
        vote_seed = seed + 15485863;
        cal_seed = seed + 104729;
        if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 1;
        if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 80;
        if (!$value$plusargs("bp_ar=%d", bp_ar)) bp_ar = 30;
        if (!$value$plusargs("bp_r=%d", bp_r)) bp_r = 20;
        if (!$value$plusargs("bp_aw=%d", bp_aw)) bp_aw = 30;
        if (!$value$plusargs("bp_w=%d", bp_w)) bp_w = 30;
        if (!$value$plusargs("bp_b=%d", bp_b)) bp_b = 30;
        if (!$value$plusargs("lab_gap=%d", lab_gap)) lab_gap = 20;
        if (!$value$plusargs("random_frames=%d", random_frames)) random_frames = 6;
        if (!$value$plusargs("kf_gap=%d", kf_gap)) kf_gap = 30;
        if (!$value$plusargs("cal_records=%d", cal_records)) cal_records = 0;
        if (!$value$plusargs("gnd_records=%d", gnd_records)) gnd_records = 0;
        measure = $test$plusargs("measure");
        $display(
            "settings: seed %0d latency %0d to %0d backpressure ar %0d r %0d aw %0d w %0d b %0d",
            seed, lat_min, lat_max, bp_ar, bp_r, bp_aw, bp_w, bp_b);

        passed = 0;
        failed = 0;
        rd_err_bursts = 0;
        wr_err_bursts = 0;
        wr_bursts_open = 0;
        w_beats = 0;
        ar_count = 0;
        lab_busy = 1'b0;
        frm_desc_start = 1'b0;
        fus_vote_valid = 1'b0;
        fus_vote_out = 6'd0;
        relist_now = 1'b0;
        load_ever = 1'b0;
        reg_desc_addr = '0;
        reg_ego_addr = '0;
        reg_sensor_count = 3'd1;
        lab_wr_start = 1'b0;
        lab_wr_sensor = '0;
        lab_wr_addr = '0;
        lab_wr_count = '0;
        lab_beat_valid = 1'b0;
        lab_beat_data = '0;
        frm_ego_valid = 1'b0;
        frm_ego_data = '0;
        kf_rec_valid = 1'b0;
        kf_rec_addr = '0;
        kf_rec_data = '0;
        kf_took = 1'b0;
        cal_rec_valid = 1'b0;
        cal_rec_addr = '0;
        cal_rec_beats = '0;
        cal_rec_data = '0;
        cal_took = 1'b0;
        cal_next = 0;
        gnd_rec_valid = 1'b0;
        gnd_rec_addr = '0;
        gnd_rec_beats = '0;
        gnd_rec_data = '0;
        gnd_next = 0;
        gnd_bursts_open = 0;
        gnd_took_pulses = 0;
        gnd_answered = 1'b0;
        cal_bursts_open = 0;
        cal_overtaken = 0;
        cal_addressed = 1'b0;
        kf_next = 0;
        kf_bursts_open = 0;
        frame_bursts_open = 0;

        // Reset with the bus quiet
        rst_n = 1'b0;
        wait_cycles(5);
        check(!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready,
              "valid and ready outputs low in reset");
        check(!dma_load_start && !dma_load_relabel, "load outputs low in reset");
        rst_n = 1'b1;
        wait_cycles(5);

        if (measure) begin
            frame_rate();
        end else begin
            frame_lengths();
            frame_descriptors();
            frame_desc_read_error();
            frame_bus_errors();
            frame_relabel();
            frame_relabel_five();
            for (int i = 0; i < random_frames; i++) frame_random(i);
        end

        if (failed == 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
