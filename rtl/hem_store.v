// Detection store

module hem_store (
    clk,
    rst_n,
    frm_commit,
    dma_load_start,
    dcu_ent_valid,
    dcu_ent_end,
    dcu_ent_index,
    dcu_ent_data,
    ing_cmp_valid,
    ing_cmp_addr,
    ing_cmp_data,
    ing_meta_sensor,
    ing_meta_count,
    ing_meta_accepted,
    ing_meta_fail,
    ing_meta_label_addr,
    ing_meta_az_span,
    ing_meta_el_span,
    hyp_fit_take,
    hyp_fit_release,
    gnd_half_take,
    gnd_lab_start,
    lab_done,
    scr_scan_valid,
    scr_scan_row,
    smp_rd_valid,
    smp_rd_index,
    smp_cmp_valid,
    smp_cmp_addr,
    ref_scan_valid,
    ref_scan_row,
    lab_scan_valid,
    lab_scan_row,
    gnd_scan_valid,
    gnd_scan_row,
    sto_load_ready,
    sto_fit_ready,
    sto_fit_sensor,
    sto_fit_count,
    sto_fit_accepted,
    sto_fit_fail,
    sto_fit_label_addr,
    sto_fit_az_span,
    sto_fit_el_span,
    sto_fscan_ready,
    sto_fscan_valid,
    sto_fscan_data,
    sto_rd_valid,
    sto_rd_data,
    sto_cmp_valid,
    sto_cmp_data,
    sto_rscan_valid,
    sto_rscan_data,
    sto_lscan_valid,
    sto_lscan_data,
    sto_gscan_valid,
    sto_gscan_data,
    sto_half_state
);

    `include "hem_params.vh"
    `include "hem_states.vh"

    localparam integer HALVES = 2;
    localparam integer BANK_W = 4;
    localparam integer SCAN_W = HEM_LANES * HEM_ENTRY_W;
    localparam integer GND_SCAN_W = HEM_LANES * HEM_ENTRY_GND_W;
    localparam integer META_W = HEM_SENSOR_W + 2 * HEM_COUNT_W + 2 + HEM_AXI_ADDR_W + 2 * HEM_SPAN_W;

    // Port widths
    localparam integer STATE_W = 3;
    localparam integer FAIL_W = 2;

    input wire clk;
    input wire rst_n;
    input wire frm_commit;
    input wire dma_load_start;

    // Loads
    input wire dcu_ent_valid;
    input wire dcu_ent_end;
    input wire [HEM_INDEX_W-1:0] dcu_ent_index;
    input wire [HEM_ENTRY_GND_W-1:0] dcu_ent_data;
    input wire ing_cmp_valid;
    input wire [HEM_CMP_ADDR_W-1:0] ing_cmp_addr;
    input wire [HEM_CMP_W-1:0] ing_cmp_data;
    input wire [HEM_SENSOR_W-1:0] ing_meta_sensor;
    input wire [HEM_COUNT_W-1:0] ing_meta_count;
    input wire [HEM_COUNT_W-1:0] ing_meta_accepted;
    input wire [FAIL_W-1:0] ing_meta_fail;
    input wire [HEM_AXI_ADDR_W-1:0] ing_meta_label_addr;
    input wire [HEM_SPAN_W-1:0] ing_meta_az_span;
    input wire [HEM_SPAN_W-1:0] ing_meta_el_span;

    // Ownership hand-overs
    input wire hyp_fit_take;
    input wire hyp_fit_release;
    input wire gnd_half_take;
    input wire gnd_lab_start;
    input wire lab_done;

    // Read requests
    input wire scr_scan_valid;
    input wire [HEM_ROW_W-1:0] scr_scan_row;
    input wire smp_rd_valid;
    input wire [HEM_INDEX_W-1:0] smp_rd_index;
    input wire smp_cmp_valid;
    input wire [HEM_CMP_ADDR_W-1:0] smp_cmp_addr;
    input wire ref_scan_valid;
    input wire [HEM_ROW_W-1:0] ref_scan_row;
    input wire lab_scan_valid;
    input wire [HEM_ROW_W-1:0] lab_scan_row;
    input wire gnd_scan_valid;
    input wire [HEM_ROW_W-1:0] gnd_scan_row;

    // Half status
    output wire sto_load_ready;
    output wire sto_fit_ready;
    output wire [HEM_SENSOR_W-1:0] sto_fit_sensor;
    output wire [HEM_COUNT_W-1:0] sto_fit_count;
    output wire [HEM_COUNT_W-1:0] sto_fit_accepted;
    output wire [FAIL_W-1:0] sto_fit_fail;
    output wire [HEM_AXI_ADDR_W-1:0] sto_fit_label_addr;
    output wire [HEM_SPAN_W-1:0] sto_fit_az_span;
    output wire [HEM_SPAN_W-1:0] sto_fit_el_span;

    // Read answers
    output wire sto_fscan_ready;
    output wire sto_fscan_valid;
    output wire [SCAN_W-1:0] sto_fscan_data;
    output wire sto_rd_valid;
    output wire [HEM_ENTRY_W-1:0] sto_rd_data;
    output wire sto_cmp_valid;
    output wire [HEM_CMP_W-1:0] sto_cmp_data;
    output wire sto_rscan_valid;
    output wire [SCAN_W-1:0] sto_rscan_data;
    output wire sto_lscan_valid;
    output wire [GND_SCAN_W-1:0] sto_lscan_data;
    output wire sto_gscan_valid;
    output wire [GND_SCAN_W-1:0] sto_gscan_data;
    output wire [HALVES*STATE_W-1:0] sto_half_state;

    reg     [               2:0] sto_state            [   0:HALVES-1];
    reg     [        META_W-1:0] sto_meta             [   0:HALVES-1];
    reg                          sto_load_half;
    reg                          sto_fill_half;
    reg                          sto_fit_half;
    reg                          sto_ref_half;
    reg                          sto_lab_half;
    reg                          sto_gnd_half;

    reg                          sto_wr_valid_s1;
    reg                          sto_wr_end_s1;
    reg     [   HEM_INDEX_W-1:0] sto_wr_index_s1;
    reg     [HEM_ENTRY_GND_W-1:0] sto_wr_data_s1;
    reg                          sto_cmp_valid_s1;
    reg     [HEM_CMP_ADDR_W-1:0] sto_cmp_addr_s1;
    reg     [     HEM_CMP_W-1:0] sto_cmp_data_s1;

    wire                         sto_any_loading;
    wire                         sto_fit_owned;
    wire                         sto_ref_owned;
    wire                         sto_lab_owned;
    wire                         sto_gnd_owned;
    wire                         sto_fit_meta_shown;
    wire    [        META_W-1:0] sto_fit_meta;

    wire    [        HALVES-1:0] sto_half_wr;
    wire    [        HALVES-1:0] sto_half_cmp_wr;
    wire    [        HALVES-1:0] sto_half_scan;
    wire    [        HALVES-1:0] sto_half_scan_refine;
    wire    [        HALVES-1:0] sto_half_scan_label;
    wire    [        HALVES-1:0] sto_half_scan_ground;
    wire    [     HEM_ROW_W-1:0] sto_half_row         [   0:HALVES-1];
    wire    [        HALVES-1:0] sto_half_rd;
    wire    [        HALVES-1:0] sto_half_cmp_rd;
    wire    [        HALVES-1:0] sto_half_fit_load;
    wire    [        HALVES-1:0] sto_half_ref_load;
    wire    [        HALVES-1:0] sto_half_lab_load;
    wire    [        HALVES-1:0] sto_half_gnd_load;
    wire    [    GND_SCAN_W-1:0] sto_half_bank_data   [   0:HALVES-1];
    // The fit side and the refiner read no range bits
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [    GND_SCAN_W-1:0] sto_fit_bank;
    wire    [    GND_SCAN_W-1:0] sto_ref_bank;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [        SCAN_W-1:0] sto_fit_lanes;
    wire    [        SCAN_W-1:0] sto_ref_lanes;
    wire    [        HALVES-1:0] sto_half_fscan_valid;
    wire    [        HALVES-1:0] sto_half_rscan_valid;
    wire    [        HALVES-1:0] sto_half_lscan_valid;
    wire    [        HALVES-1:0] sto_half_gscan_valid;
    wire    [        HALVES-1:0] sto_half_rd_valid;
    wire    [        HALVES-1:0] sto_half_cmp_valid;
    wire    [     HEM_CMP_W-1:0] sto_half_cmp_data    [   0:HALVES-1];

    reg     [        BANK_W-1:0] sto_rd_bank_s1;
    reg     [        BANK_W-1:0] sto_rd_bank_s2;
    reg     [        SCAN_W-1:0] sto_fit_data_s2;
    reg     [        SCAN_W-1:0] sto_ref_data_s2;
    reg     [    GND_SCAN_W-1:0] sto_lab_data_s2;
    reg     [    GND_SCAN_W-1:0] sto_gnd_data_s2;
    wire    [   HEM_ENTRY_W-1:0] sto_fit_word         [0:HEM_LANES-1];

    integer                      half;

    // Register the loading traffic
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sto_wr_valid_s1  <= 1'b0;
            sto_wr_end_s1    <= 1'b0;
            sto_cmp_valid_s1 <= 1'b0;
        end else begin
            sto_wr_valid_s1  <= dcu_ent_valid;
            sto_wr_end_s1    <= dcu_ent_end;
            sto_cmp_valid_s1 <= ing_cmp_valid;
        end
    end

    always @(posedge clk) begin
        sto_wr_index_s1 <= dcu_ent_index;
        sto_wr_data_s1  <= dcu_ent_data;
        sto_cmp_addr_s1 <= ing_cmp_addr;
        sto_cmp_data_s1 <= ing_cmp_data;
    end

    // Move the halves through their states
    assign sto_any_loading = (sto_state[0] == HALF_LOADING) || (sto_state[1] == HALF_LOADING);
    assign sto_load_ready  = (sto_state[sto_load_half] == HALF_EMPTY) && !sto_any_loading;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (half = 0; half < HALVES; half = half + 1) begin
                sto_state[half] <= HALF_EMPTY;
            end
            sto_load_half <= 1'b0;
            sto_fill_half <= 1'b0;
            sto_fit_half  <= 1'b0;
            sto_ref_half  <= 1'b0;
            sto_lab_half  <= 1'b0;
            sto_gnd_half  <= 1'b0;
        end else begin
            if (frm_commit) begin
                sto_load_half <= 1'b0;
                sto_fit_half  <= 1'b0;
            end else begin
                if (dma_load_start && sto_load_ready) begin
                    sto_state[sto_load_half] <= HALF_LOADING;
                    sto_fill_half            <= sto_load_half;
                    sto_load_half            <= ~sto_load_half;
                end
                if (hyp_fit_take && sto_state[sto_fit_half] == HALF_READY) begin
                    sto_state[sto_fit_half] <= HALF_FITTING;
                end

                // Release the fit half to the refiner while no half is REFINING
                if (hyp_fit_release && sto_fit_owned && !sto_ref_owned) begin
                    sto_state[sto_fit_half] <= HALF_REFINING;
                    sto_ref_half            <= sto_fit_half;
                    sto_fit_half            <= ~sto_fit_half;
                end
                if (gnd_half_take && sto_ref_owned) begin
                    sto_state[sto_ref_half] <= HALF_GROUND;
                    sto_gnd_half            <= sto_ref_half;
                end

                // Label the GROUND half when there is one, else the REFINING half
                if (gnd_lab_start && sto_gnd_owned) begin
                    sto_state[sto_gnd_half] <= HALF_LABELING;
                    sto_lab_half            <= sto_gnd_half;
                end else if (gnd_lab_start && sto_ref_owned) begin
                    sto_state[sto_ref_half] <= HALF_LABELING;
                    sto_lab_half            <= sto_ref_half;
                end
            end
            if (sto_wr_end_s1 && sto_state[sto_fill_half] == HALF_LOADING) begin
                sto_state[sto_fill_half] <= HALF_READY;
            end
            if (lab_done && sto_state[sto_lab_half] == HALF_LABELING) begin
                sto_state[sto_lab_half] <= HALF_EMPTY;
            end
        end
    end

    // Latch the list metadata with the end marker
    always @(posedge clk) begin
        if (sto_wr_end_s1) begin
            sto_meta[sto_fill_half] <= {
                ing_meta_sensor,
                ing_meta_count,
                ing_meta_accepted,
                ing_meta_fail,
                ing_meta_label_addr,
                ing_meta_az_span,
                ing_meta_el_span
            };
        end
    end

    // Show the fit half
    assign sto_fit_ready = (sto_state[sto_fit_half] == HALF_READY);
    assign sto_fit_meta_shown = sto_fit_ready || (sto_state[sto_fit_half] == HALF_FITTING);
    assign sto_fit_meta = sto_fit_meta_shown ? sto_meta[sto_fit_half] : {META_W{1'b0}};
    assign {sto_fit_sensor, sto_fit_count, sto_fit_accepted, sto_fit_fail, sto_fit_label_addr, sto_fit_az_span,
            sto_fit_el_span} = sto_fit_meta;

    // Connect each half to its owner only
    assign sto_fit_owned = (sto_state[sto_fit_half] == HALF_FITTING);
    assign sto_ref_owned = (sto_state[sto_ref_half] == HALF_REFINING);
    assign sto_lab_owned = (sto_state[sto_lab_half] == HALF_LABELING);
    assign sto_gnd_owned = (sto_state[sto_gnd_half] == HALF_GROUND);
    assign sto_fscan_ready = !smp_rd_valid;

    genvar part;
    generate
        for (part = 0; part < HALVES; part = part + 1) begin : g_half
            wire sto_is_fit = sto_fit_owned && (sto_fit_half == part);
            wire sto_is_ref = sto_ref_owned && (sto_ref_half == part);
            wire sto_is_lab = sto_lab_owned && (sto_lab_half == part);
            wire sto_is_gnd = sto_gnd_owned && (sto_gnd_half == part);

            assign sto_half_wr[part] = sto_wr_valid_s1 && (sto_state[part] == HALF_LOADING);
            assign sto_half_cmp_wr[part] = sto_cmp_valid_s1 && (sto_state[part] == HALF_LOADING);
            assign sto_half_rd[part] = sto_is_fit && smp_rd_valid;
            assign sto_half_cmp_rd[part] = sto_is_fit && smp_cmp_valid;
            assign sto_half_scan[part] = (sto_is_fit && scr_scan_valid) || (sto_is_ref && ref_scan_valid) ||
                                         (sto_is_lab && lab_scan_valid) || (sto_is_gnd && gnd_scan_valid);
            assign sto_half_scan_refine[part] = sto_is_ref;
            assign sto_half_scan_label[part] = sto_is_lab;
            assign sto_half_scan_ground[part] = sto_is_gnd;
            assign sto_half_row[part] = sto_is_ref ? ref_scan_row :
                                        sto_is_lab ? lab_scan_row : sto_is_gnd ? gnd_scan_row : scr_scan_row;

            hem_store_half u_half (
                .clk          (clk),
                .rst_n        (rst_n),
                .wr_valid     (sto_half_wr[part]),
                .wr_index     (sto_wr_index_s1),
                .wr_data      (sto_wr_data_s1),
                .cmp_wr_valid (sto_half_cmp_wr[part]),
                .cmp_wr_addr  (sto_cmp_addr_s1),
                .cmp_wr_data  (sto_cmp_data_s1),
                .scan_valid   (sto_half_scan[part]),
                .scan_refine  (sto_half_scan_refine[part]),
                .scan_label   (sto_half_scan_label[part]),
                .scan_ground  (sto_half_scan_ground[part]),
                .scan_row     (sto_half_row[part]),
                .rd_valid     (sto_half_rd[part]),
                .rd_index     (smp_rd_index),
                .cmp_rd_valid (sto_half_cmp_rd[part]),
                .cmp_rd_addr  (smp_cmp_addr),
                .fit_load     (sto_half_fit_load[part]),
                .ref_load     (sto_half_ref_load[part]),
                .lab_load     (sto_half_lab_load[part]),
                .gnd_load     (sto_half_gnd_load[part]),
                .bank_data    (sto_half_bank_data[part]),
                .fscan_valid  (sto_half_fscan_valid[part]),
                .rscan_valid  (sto_half_rscan_valid[part]),
                .lscan_valid  (sto_half_lscan_valid[part]),
                .gscan_valid  (sto_half_gscan_valid[part]),
                .rd_out_valid (sto_half_rd_valid[part]),
                .cmp_out_valid(sto_half_cmp_valid[part]),
                .cmp_out_data (sto_half_cmp_data[part])
            );
        end
    endgenerate

    // Register the read words of the half that answers
    // The half is chosen ahead of these registers because every scan output
    // bit feeds multipliers in the scorer, refiner and labeler without a register.
    always @(posedge clk) begin
        sto_rd_bank_s1 <= smp_rd_index[BANK_W-1:0];
        sto_rd_bank_s2 <= sto_rd_bank_s1;
        if (|sto_half_fit_load) begin
            sto_fit_data_s2 <= sto_fit_lanes;
        end
        if (|sto_half_ref_load) begin
            sto_ref_data_s2 <= sto_ref_lanes;
        end
        if (|sto_half_lab_load) begin
            sto_lab_data_s2 <= sto_half_lab_load[1] ? sto_half_bank_data[1] : sto_half_bank_data[0];
        end
        if (|sto_half_gnd_load) begin
            sto_gnd_data_s2 <= sto_half_gnd_load[1] ? sto_half_bank_data[1] : sto_half_bank_data[0];
        end
    end

    // Drop the range from the fit side and the refiner
    assign sto_fit_bank = sto_half_fit_load[1] ? sto_half_bank_data[1] : sto_half_bank_data[0];
    assign sto_ref_bank = sto_half_ref_load[1] ? sto_half_bank_data[1] : sto_half_bank_data[0];

    genvar flat;
    generate
        for (flat = 0; flat < HEM_LANES; flat = flat + 1) begin : g_word
            assign sto_fit_lanes[flat*HEM_ENTRY_W+:HEM_ENTRY_W] = sto_fit_bank[flat*HEM_ENTRY_GND_W+:HEM_ENTRY_W];
            assign sto_ref_lanes[flat*HEM_ENTRY_W+:HEM_ENTRY_W] = sto_ref_bank[flat*HEM_ENTRY_GND_W+:HEM_ENTRY_W];
            assign sto_fit_word[flat] = sto_fit_data_s2[flat*HEM_ENTRY_W+:HEM_ENTRY_W];
        end
    endgenerate

    // Route results by the half that answered
    assign sto_fscan_valid = |sto_half_fscan_valid;
    assign sto_fscan_data = sto_fit_data_s2;
    assign sto_rscan_valid = |sto_half_rscan_valid;
    assign sto_rscan_data = sto_ref_data_s2;
    assign sto_lscan_valid = |sto_half_lscan_valid;
    assign sto_lscan_data = sto_lab_data_s2;
    assign sto_gscan_valid = |sto_half_gscan_valid;
    assign sto_gscan_data = sto_gnd_data_s2;
    assign sto_rd_valid = |sto_half_rd_valid;
    assign sto_rd_data = sto_fit_word[sto_rd_bank_s2];
    assign sto_cmp_valid = |sto_half_cmp_valid;
    assign sto_cmp_data = sto_half_cmp_valid[1] ? sto_half_cmp_data[1] : sto_half_cmp_data[0];
    assign sto_half_state = {sto_state[1], sto_state[0]};

endmodule
