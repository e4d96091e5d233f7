// Ingest checker

module hem_ingest_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        frm_commit,
    input logic        dma_load_start,
    input logic [12:0] dma_load_count,
    input logic [ 1:0] dma_load_fail,
    input logic        dma_load_end,
    input logic        dma_load_rd_err,
    input logic        dma_load_relabel,
    input logic        ing_det_valid,
    input logic        ing_det_end,
    input logic [11:0] ing_det_index,
    input logic        ing_det_accepted,
    input logic [ 7:0] ing_det_weight,
    input logic        ing_cmp_valid,
    input logic [63:0] ing_drops
);

    logic        chk_open;
    logic        chk_rd_err;
    logic        chk_fail;
    logic [12:0] chk_count;
    logic [12:0] chk_seen;

    // Follow the list between its start and its end marker
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_open   <= 1'b0;
            chk_rd_err <= 1'b0;
            chk_fail   <= 1'b0;
            chk_count  <= '0;
            chk_seen   <= '0;
        end else begin
            if (dma_load_start) begin
                chk_open   <= 1'b1;
                chk_rd_err <= 1'b0;
                chk_fail   <= (dma_load_fail != 2'd0);
                chk_count  <= dma_load_count;
                chk_seen   <= '0;
            end else begin
                if (ing_det_valid) chk_seen <= chk_seen + 13'd1;
                if (dma_load_end && dma_load_rd_err) chk_rd_err <= 1'b1;
                if (ing_det_end) chk_open <= 1'b0;
            end
        end
    end

    a_det_in_list :
    assert property (@(posedge clk) disable iff (!rst_n) ing_det_valid |-> chk_open)
    else $error("hem_ingest_chk: detection outside a list in %m");

    a_index_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_det_valid |-> {1'b0, ing_det_index} == chk_seen)
    else $error("hem_ingest_chk: index %0d, expected %0d in %m", ing_det_index, chk_seen);

    a_count_at_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ing_det_end && !chk_rd_err && !chk_fail) |-> chk_seen == chk_count)
    else $error("hem_ingest_chk: %0d detections for a count of %0d in %m", chk_seen, chk_count);

    a_none_on_fail :
    assert property (@(posedge clk) disable iff (!rst_n) (ing_det_valid && chk_open) |-> !chk_fail)
    else $error("hem_ingest_chk: detection of a failed descriptor in %m");

    a_short_on_error :
    assert property (@(posedge clk) disable iff (!rst_n) ing_det_end |-> chk_seen <= chk_count)
    else $error("hem_ingest_chk: more detections than the count in %m");

    a_end_alone :
    assert property (@(posedge clk) disable iff (!rst_n) ing_det_end |-> !ing_det_valid)
    else $error("hem_ingest_chk: end marker with a detection in %m");

    a_end_in_list :
    assert property (@(posedge clk) disable iff (!rst_n) ing_det_end |-> chk_open)
    else $error("hem_ingest_chk: end marker without a list in %m");

    a_cmp_in_list :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ing_cmp_valid || ing_det_end) |-> !dma_load_start)
    else $error("hem_ingest_chk: compaction write or end marker at a load start in %m");

    a_weight_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_det_valid |-> (ing_det_accepted ? ing_det_weight != 8'd0 : ing_det_weight == 8'd0))
    else
        $error(
            "hem_ingest_chk: weight %0d with accepted %0b in %m", ing_det_weight, ing_det_accepted
        );

    // A relabel load counts no drop, and its flag holds from its start to the next
    a_relabel_no_drop :
    assert property (@(posedge clk) disable iff (!rst_n) dma_load_relabel && !frm_commit |=> $stable(ing_drops))
    else $error("hem_ingest_chk: drop counted in a relabel load in %m");

    a_relabel_held :
    assert property (@(posedge clk) disable iff (!rst_n) !dma_load_start |=> dma_load_start || $stable(
        dma_load_relabel
    ))
    else $error("hem_ingest_chk: relabel flag changed away from a load start in %m");

endmodule

bind hem_ingest hem_ingest_chk u_hem_ingest_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .frm_commit      (frm_commit),
    .dma_load_start  (dma_load_start),
    .dma_load_count  (dma_load_count),
    .dma_load_fail   (dma_load_fail),
    .dma_load_end    (dma_load_end),
    .dma_load_rd_err (dma_load_rd_err),
    .dma_load_relabel(dma_load_relabel),
    .ing_det_valid   (ing_det_valid),
    .ing_det_end     (ing_det_end),
    .ing_det_index   (ing_det_index),
    .ing_det_accepted(ing_det_accepted),
    .ing_det_weight  (ing_det_weight),
    .ing_cmp_valid   (ing_cmp_valid),
    .ing_drops       ({ing_drop_invalid, ing_drop_range, ing_drop_snr, ing_drop_elev})
);
