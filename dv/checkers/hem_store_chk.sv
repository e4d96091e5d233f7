// Detection store ownership checker

module hem_store_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       frm_commit,
    input logic       dma_load_start,
    input logic       sto_load_ready,
    input logic       dcu_ent_valid,
    input logic       ing_cmp_valid,
    input logic [2:0] ing_meta_sensor,
    input logic       hyp_fit_take,
    input logic       hyp_fit_release,
    input logic       sto_fit_ready,
    input logic [2:0] sto_fit_sensor,
    input logic       gnd_half_take,
    input logic       gnd_lab_start,
    input logic       gnd_scan_valid,
    input logic       lab_done,
    input logic       scr_scan_valid,
    input logic       sto_fscan_ready,
    input logic       smp_rd_valid,
    input logic       smp_cmp_valid,
    input logic       ref_scan_valid,
    input logic       lab_scan_valid,
    input logic [5:0] sto_half_state,
    input logic       fit_half,
    input logic       ref_half,
    input logic       lab_half,
    input logic       gnd_half,
    input logic       fill_half,
    input logic       wr_end,
    input logic       wr_valid,
    input logic [1:0] half_wr,
    input logic [1:0] half_cmp_wr,
    input logic [1:0] half_scan,
    input logic [1:0] half_scan_refine,
    input logic [1:0] half_scan_label,
    input logic [1:0] half_scan_ground,
    input logic [1:0] half_rd,
    input logic [1:0] half_cmp_rd,
    input logic [1:0] half_fit_load,
    input logic [1:0] half_ref_load,
    input logic [1:0] half_lab_load,
    input logic [1:0] half_gnd_load
);

    localparam logic [2:0] EMPTY = 3'd0;
    localparam logic [2:0] LOADING = 3'd1;
    localparam logic [2:0] READY = 3'd2;
    localparam logic [2:0] FITTING = 3'd3;
    localparam logic [2:0] LABELING = 3'd4;
    localparam logic [2:0] GROUND = 3'd5;
    localparam logic [2:0] REFINING = 3'd6;

    logic [1:0][2:0] chk_state;
    logic [3:0] chk_next_fit;
    logic [3:0] chk_next_label;
    logic       chk_refining;
    logic       chk_label;
    logic       chk_label_half;
    logic       chk_next_load;
    logic       chk_relabel_any;
    logic [2:0] chk_relabel_last;
    logic       chk_take;
    logic       chk_first_pass;

    assign chk_state[0] = sto_half_state[2:0];
    assign chk_state[1] = sto_half_state[5:3];

    function automatic logic legal_step(input logic [2:0] prior, input logic [2:0] later);
        case (prior)
            EMPTY:    return later == EMPTY || later == LOADING;
            LOADING:  return later == LOADING || later == READY;
            READY:    return later == READY || later == FITTING;
            FITTING:  return later == FITTING || later == REFINING;
            REFINING: return later == REFINING || later == GROUND || later == LABELING;
            GROUND:   return later == GROUND || later == LABELING;
            LABELING: return later == LABELING || later == EMPTY;
            default:  return 1'b0;
        endcase
    endfunction

    // Count the fit takes of the frame. The first pass takes sensor k at take k, and a take of
    // a sensor already handled starts the relabel passes, which follow in ascending sensor order.
    assign chk_take = hyp_fit_take && sto_fit_ready;
    assign chk_first_pass = !chk_relabel_any && {1'b0, sto_fit_sensor} == chk_next_fit;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_next_fit <= '0;
            chk_relabel_any <= 1'b0;
            chk_relabel_last <= '0;
        end else if (frm_commit) begin
            chk_next_fit <= '0;
            chk_relabel_any <= 1'b0;
            chk_relabel_last <= '0;
        end else if (chk_take) begin
            chk_next_fit <= chk_next_fit + 4'd1;
            if (!chk_first_pass) begin
                chk_relabel_any <= 1'b1;
                chk_relabel_last <= sto_fit_sensor;
            end
        end
    end

    // Count the label starts of the frame. The GROUND half goes first, else the REFINING half.
    assign chk_refining = chk_state[0] == REFINING || chk_state[1] == REFINING;
    assign chk_label = gnd_lab_start && (chk_state[gnd_half] == GROUND || chk_state[ref_half] == REFINING);
    assign chk_label_half = chk_state[gnd_half] == GROUND ? gnd_half : ref_half;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_next_label <= '0;
        end else if (frm_commit) begin
            chk_next_label <= '0;
        end else if (chk_label) begin
            chk_next_label <= chk_next_label + 4'd1;
        end
    end

    // Half of the next list load
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_next_load <= 1'b0;
        end else if (frm_commit) begin
            chk_next_load <= 1'b0;
        end else if (dma_load_start) begin
            chk_next_load <= !chk_next_load;
        end
    end

    // Ready flags follow the half states
    a_load_ready_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        sto_load_ready == (chk_state[chk_next_load] == EMPTY && chk_state[0] != LOADING && chk_state[1] != LOADING))
    else
        $error(
            "hem_store_chk: load ready %0b with half %0d next and states %0d %0d in %m",
            $sampled(sto_load_ready),
            $sampled(chk_next_load),
            $sampled(chk_state[0]),
            $sampled(chk_state[1])
        );

    a_fit_ready_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        sto_fit_ready == (chk_state[chk_next_fit[0]] == READY && chk_state[0] != FITTING && chk_state[1] != FITTING))
    else
        $error(
            "hem_store_chk: fit ready %0b with half %0d next and states %0d %0d in %m",
            $sampled(sto_fit_ready),
            $sampled(chk_next_fit[0]),
            $sampled(chk_state[0]),
            $sampled(chk_state[1])
        );

    // Requests reach only the owner's half
    a_dcu_into_loading :
    assert property (@(posedge clk) disable iff (!rst_n)
        dcu_ent_valid |-> (chk_state[0] == LOADING || chk_state[1] == LOADING))
    else $error("hem_store_chk: entry write with no half LOADING in %m");

    a_cmp_into_loading :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_cmp_valid |-> (chk_state[0] == LOADING || chk_state[1] == LOADING))
    else $error("hem_store_chk: compaction write with no half LOADING in %m");

    a_write_kept :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> half_wr != 2'b00)
    else $error("hem_store_chk: entry write dropped in %m");

    a_fit_requests_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((scr_scan_valid && sto_fscan_ready) || smp_rd_valid || smp_cmp_valid) |-> chk_state[fit_half] == FITTING)
    else $error("hem_store_chk: fit-side request while no half is FITTING in %m");

    a_ref_requests_owned :
    assert property (@(posedge clk) disable iff (!rst_n) ref_scan_valid |-> chk_refining)
    else $error("hem_store_chk: refine scan while no half is REFINING in %m");

    a_ref_scan_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ref_scan_valid && chk_refining) |-> half_scan[ref_half] && half_scan_refine[ref_half])
    else $error("hem_store_chk: refine scan dropped in %m");

    a_lab_requests_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        lab_scan_valid |-> chk_state[lab_half] == LABELING)
    else $error("hem_store_chk: label scan while no half is LABELING in %m");

    a_scan_ready :
    assert property (@(posedge clk) disable iff (!rst_n) sto_fscan_ready == !smp_rd_valid)
    else $error("hem_store_chk: scan ready not low exactly in random-read cycles in %m");

    a_load_start_ready :
    assert property (@(posedge clk) disable iff (!rst_n) dma_load_start |-> sto_load_ready)
    else $error("hem_store_chk: load start while the store is not ready in %m");

    a_take_ready :
    assert property (@(posedge clk) disable iff (!rst_n) hyp_fit_take |-> sto_fit_ready)
    else $error("hem_store_chk: fit take while no half is READY in %m");

    // Load k of the frame fills half k mod 2, and the fit side takes the halves in load order
    a_fill_parity :
    assert property (@(posedge clk) disable iff (!rst_n) wr_end |-> fill_half == !chk_next_load)
    else $error("hem_store_chk: sensor %0d loaded into half %0d out of load order in %m", ing_meta_sensor, fill_half);

    a_fit_half_order :
    assert property (@(posedge clk) disable iff (!rst_n) chk_take |-> fit_half == chk_next_fit[0])
    else $error("hem_store_chk: take %0d of the frame from half %0d in %m", chk_next_fit, fit_half);

    a_fit_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_take |-> chk_first_pass || ({1'b0, sto_fit_sensor} < chk_next_fit
                                        && (!chk_relabel_any || sto_fit_sensor > chk_relabel_last)))
    else
        $error(
            "hem_store_chk: fit takes sensor %0d at take %0d, after relabel %0b of sensor %0d in %m",
            sto_fit_sensor, chk_next_fit, chk_relabel_any, chk_relabel_last
        );

    a_release_fitting :
    assert property (@(posedge clk) disable iff (!rst_n)
        hyp_fit_release |-> chk_state[fit_half] == FITTING && !chk_refining)
    else $error("hem_store_chk: fit release while no half is FITTING or one is REFINING in %m");

    a_release_half_order :
    assert property (@(posedge clk) disable iff (!rst_n) hyp_fit_release |-> fit_half != chk_next_fit[0])
    else $error("hem_store_chk: release of half %0d after take %0d of the frame in %m", fit_half, chk_next_fit);

    a_lab_start_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnd_lab_start |-> (chk_state[ref_half] == REFINING || chk_state[gnd_half] == GROUND))
    else $error("hem_store_chk: label start while no half is REFINING or GROUND in %m");

    a_lab_half_order :
    assert property (@(posedge clk) disable iff (!rst_n) chk_label |-> chk_label_half == chk_next_label[0])
    else $error("hem_store_chk: label start %0d of the frame for half %0d in %m", chk_next_label, chk_label_half);

    a_ground_take_refining :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnd_half_take |-> (chk_state[ref_half] == REFINING && chk_state[!ref_half] != GROUND))
    else $error("hem_store_chk: ground take while no half is REFINING or one is GROUND in %m");

    a_ground_scan_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (gnd_scan_valid && chk_state[gnd_half] == GROUND) |-> half_scan[gnd_half] && half_scan_ground[gnd_half])
    else $error("hem_store_chk: ground scan dropped in %m");

    a_lab_done_labeling :
    assert property (@(posedge clk) disable iff (!rst_n) lab_done |-> chk_state[lab_half] == LABELING)
    else $error("hem_store_chk: label done while no half is LABELING in %m");

    a_one_loading :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(chk_state[0] == LOADING && chk_state[1] == LOADING))
    else $error("hem_store_chk: both halves LOADING in %m");

    a_one_fitting :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(chk_state[0] == FITTING && chk_state[1] == FITTING))
    else $error("hem_store_chk: both halves FITTING in %m");

    a_one_refining :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(chk_state[0] == REFINING && chk_state[1] == REFINING))
    else $error("hem_store_chk: both halves REFINING in %m");

    a_one_labeling :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(chk_state[0] == LABELING && chk_state[1] == LABELING))
    else $error("hem_store_chk: both halves LABELING in %m");

    a_one_ground :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(chk_state[0] == GROUND && chk_state[1] == GROUND))
    else $error("hem_store_chk: both halves GROUND in %m");

    a_empty_at_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        frm_commit |-> (chk_state[0] == EMPTY && chk_state[1] == EMPTY))
    else $error("hem_store_chk: a half is still owned at frame start in %m");

    // One half at a time loads each shared output register
    a_fit_load_one :
    assert property (@(posedge clk) disable iff (!rst_n) half_fit_load != 2'b11)
    else $error("hem_store_chk: both halves answer a fit-side read in %m");

    a_ref_load_one :
    assert property (@(posedge clk) disable iff (!rst_n) half_ref_load != 2'b11)
    else $error("hem_store_chk: both halves answer a refine scan in %m");

    a_lab_load_one :
    assert property (@(posedge clk) disable iff (!rst_n) half_lab_load != 2'b11)
    else $error("hem_store_chk: both halves answer a label scan in %m");

    a_gnd_load_one :
    assert property (@(posedge clk) disable iff (!rst_n) half_gnd_load != 2'b11)
    else $error("hem_store_chk: both halves answer a ground scan in %m");

    // Per-half ownership and one-port use
    for (genvar h = 0; h < 2; h++) begin : g_half
        a_write_owner :
        assert property (@(posedge clk) disable iff (!rst_n)
            (half_wr[h] || half_cmp_wr[h]) |-> chk_state[h] == LOADING)
        else $error("hem_store_chk: half %0d written in state %0d in %m", h, chk_state[h]);

        a_fit_owner :
        assert property (@(posedge clk) disable iff (!rst_n)
            ((half_scan[h] && !half_scan_refine[h] && !half_scan_label[h] && !half_scan_ground[h]) || half_rd[h] ||
             half_cmp_rd[h]) |-> chk_state[h] == FITTING)
        else $error("hem_store_chk: fit read of half %0d in state %0d in %m", h, chk_state[h]);

        a_ref_owner :
        assert property (@(posedge clk) disable iff (!rst_n)
            (half_scan[h] && half_scan_refine[h]) |-> chk_state[h] == REFINING)
        else $error("hem_store_chk: refine read of half %0d in state %0d in %m", h, chk_state[h]);

        a_lab_owner :
        assert property (@(posedge clk) disable iff (!rst_n)
            (half_scan[h] && half_scan_label[h]) |-> chk_state[h] == LABELING)
        else $error("hem_store_chk: label read of half %0d in state %0d in %m", h, chk_state[h]);

        a_gnd_owner :
        assert property (@(posedge clk) disable iff (!rst_n)
            (half_scan[h] && half_scan_ground[h]) |-> chk_state[h] == GROUND)
        else $error("hem_store_chk: ground read of half %0d in state %0d in %m", h, chk_state[h]);

        a_one_kind :
        assert property (@(posedge clk) disable iff (!rst_n)
            $countones({half_scan_refine[h], half_scan_label[h], half_scan_ground[h]}) <= 1)
        else $error("hem_store_chk: half %0d scanned for more than one of the refiner, labeler and ground unit in %m", h);

        a_one_port :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(half_wr[h] && (half_scan[h] || half_rd[h])) && !(half_cmp_wr[h] && half_cmp_rd[h]))
        else $error("hem_store_chk: half %0d read and written in one cycle in %m", h);

        a_legal_step :
        assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> legal_step(
            $past(chk_state[h]), chk_state[h]
        ))
        else
            $error(
                "hem_store_chk: half %0d stepped from %0d to %0d in %m",
                h,
                $past(
                    chk_state[h]
                ),
                chk_state[h]
            );
    end

endmodule

bind hem_store hem_store_chk u_hem_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .frm_commit     (frm_commit),
    .dma_load_start (dma_load_start),
    .sto_load_ready (sto_load_ready),
    .dcu_ent_valid  (dcu_ent_valid),
    .ing_cmp_valid  (ing_cmp_valid),
    .ing_meta_sensor(ing_meta_sensor),
    .hyp_fit_take   (hyp_fit_take),
    .hyp_fit_release(hyp_fit_release),
    .sto_fit_ready  (sto_fit_ready),
    .sto_fit_sensor (sto_fit_sensor),
    .gnd_half_take  (gnd_half_take),
    .gnd_lab_start  (gnd_lab_start),
    .gnd_scan_valid (gnd_scan_valid),
    .lab_done       (lab_done),
    .scr_scan_valid (scr_scan_valid),
    .sto_fscan_ready(sto_fscan_ready),
    .smp_rd_valid   (smp_rd_valid),
    .smp_cmp_valid  (smp_cmp_valid),
    .ref_scan_valid (ref_scan_valid),
    .lab_scan_valid (lab_scan_valid),
    .sto_half_state (sto_half_state),
    .fit_half       (sto_fit_half),
    .ref_half       (sto_ref_half),
    .lab_half       (sto_lab_half),
    .gnd_half       (sto_gnd_half),
    .fill_half      (sto_fill_half),
    .wr_end         (sto_wr_end_s1),
    .wr_valid       (sto_wr_valid_s1),
    .half_wr        (sto_half_wr),
    .half_cmp_wr    (sto_half_cmp_wr),
    .half_scan      (sto_half_scan),
    .half_scan_refine(sto_half_scan_refine),
    .half_scan_label(sto_half_scan_label),
    .half_scan_ground(sto_half_scan_ground),
    .half_rd        (sto_half_rd),
    .half_cmp_rd    (sto_half_cmp_rd),
    .half_fit_load  (sto_half_fit_load),
    .half_ref_load  (sto_half_ref_load),
    .half_lab_load  (sto_half_lab_load),
    .half_gnd_load  (sto_half_gnd_load)
);
