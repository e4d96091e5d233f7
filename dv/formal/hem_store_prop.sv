// Store ownership proof wrapper

`include "hem_states.vh"

module hem_store_prop (
    input logic         clk,
    input logic         rst_n,
    input logic         frm_commit,
    input logic         dma_load_start,
    input logic         dcu_ent_valid,
    input logic         dcu_ent_end,
    input logic [ 11:0] dcu_ent_index,
    input logic [ 94:0] dcu_ent_data,
    input logic         ing_cmp_valid,
    input logic [ 10:0] ing_cmp_addr,
    input logic [ 38:0] ing_cmp_data,
    input logic [  2:0] ing_meta_sensor,
    input logic [ 12:0] ing_meta_count,
    input logic [ 12:0] ing_meta_accepted,
    input logic [  1:0] ing_meta_fail,
    input logic [ 39:0] ing_meta_label_addr,
    input logic [  5:0] ing_meta_az_span,
    input logic [  5:0] ing_meta_el_span,
    input logic         hyp_fit_take,
    input logic         hyp_fit_release,
    input logic         gnd_half_take,
    input logic         gnd_lab_start,
    input logic         lab_done,
    input logic         scr_scan_valid,
    input logic [  7:0] scr_scan_row,
    input logic         smp_rd_valid,
    input logic [ 11:0] smp_rd_index,
    input logic         smp_cmp_valid,
    input logic [ 10:0] smp_cmp_addr,
    input logic         ref_scan_valid,
    input logic [  7:0] ref_scan_row,
    input logic         lab_scan_valid,
    input logic [  7:0] lab_scan_row,
    input logic         gnd_scan_valid,
    input logic [  7:0] gnd_scan_row
);

    logic          sto_load_ready;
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
    logic          sto_rscan_valid;
    logic [1263:0] sto_rscan_data;
    logic          sto_lscan_valid;
    logic [1519:0] sto_lscan_data;
    logic          sto_gscan_valid;
    logic [1519:0] sto_gscan_data;
    logic [   5:0] sto_half_state;

    hem_store u_dut (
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
        .gnd_half_take      (gnd_half_take),
        .gnd_lab_start      (gnd_lab_start),
        .lab_done           (lab_done),
        .scr_scan_valid     (scr_scan_valid),
        .scr_scan_row       (scr_scan_row),
        .smp_rd_valid       (smp_rd_valid),
        .smp_rd_index       (smp_rd_index),
        .smp_cmp_valid      (smp_cmp_valid),
        .smp_cmp_addr       (smp_cmp_addr),
        .ref_scan_valid     (ref_scan_valid),
        .ref_scan_row       (ref_scan_row),
        .lab_scan_valid     (lab_scan_valid),
        .lab_scan_row       (lab_scan_row),
        .gnd_scan_valid     (gnd_scan_valid),
        .gnd_scan_row       (gnd_scan_row),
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
        .sto_rscan_valid    (sto_rscan_valid),
        .sto_rscan_data     (sto_rscan_data),
        .sto_lscan_valid    (sto_lscan_valid),
        .sto_lscan_data     (sto_lscan_data),
        .sto_gscan_valid    (sto_gscan_valid),
        .sto_gscan_data     (sto_gscan_data),
        .sto_half_state     (sto_half_state)
    );

    logic       started = 1'b0;
    logic [2:0] state0;
    logic [2:0] state1;
    logic [2:0] state_at[2];
    logic [2:0] loads;
    logic [2:0] fits;
    logic [2:0] labels;
    logic [2:0] lab_starts;
    logic       load_active;
    logic       fit_busy;
    logic       ref_busy;
    logic       lab_busy;
    logic       gnd_busy;
    logic       load_half;
    logic       fit_half;
    logic       ref_half;
    logic       gnd_half;
    logic       fscan_s1;
    logic       fscan_s2;
    logic       rscan_s1;
    logic       rscan_s2;
    logic [1:0] half_ent_wr;
    logic [1:0] half_cmp_wr;
    logic [1:0] half_wr;
    logic [1:0] half_fit_rd;
    logic [1:0] half_ref_rd;
    logic [1:0] half_lab_rd;
    logic [1:0] half_gnd_rd;
    logic [1:0] half_rd;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    // Decode the half states, half h in bits 3 h + 2 to 3 h
    assign state0      = sto_half_state[2:0];
    assign state1      = sto_half_state[5:3];
    assign state_at[0] = state0;
    assign state_at[1] = state1;

    // Track sensors through load, fit, refinement, ground fit and labeling
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            loads       <= '0;
            fits        <= '0;
            labels      <= '0;
            lab_starts  <= '0;
            load_active <= 1'b0;
            fit_busy    <= 1'b0;
            ref_busy    <= 1'b0;
            lab_busy    <= 1'b0;
            gnd_busy    <= 1'b0;
        end else if (frm_commit) begin
            loads      <= '0;
            fits       <= '0;
            labels     <= '0;
            lab_starts <= '0;
        end else begin
            if (dma_load_start) loads <= loads + 1'b1;
            if (hyp_fit_take) fits <= fits + 1'b1;
            if (lab_done) labels <= labels + 1'b1;
            if (gnd_lab_start) lab_starts <= lab_starts + 1'b1;
            if (dma_load_start) load_active <= 1'b1;
            else if (dcu_ent_end) load_active <= 1'b0;
            if (hyp_fit_take) fit_busy <= 1'b1;
            else if (hyp_fit_release) fit_busy <= 1'b0;
            if (hyp_fit_release) ref_busy <= 1'b1;
            else if (gnd_half_take || (gnd_lab_start && !gnd_busy)) ref_busy <= 1'b0;
            if (gnd_half_take) gnd_busy <= 1'b1;
            else if (gnd_lab_start) gnd_busy <= 1'b0;
            if (gnd_lab_start) lab_busy <= 1'b1;
            else if (lab_done) lab_busy <= 1'b0;
        end
    end

    // The halves are refined and labeled in take order
    assign load_half = loads[0] ^ load_active;
    assign fit_half  = fits[0] ^ fit_busy;
    assign ref_half  = fits[0] ^ fit_busy ^ 1'b1;
    assign gnd_half  = lab_starts[0];

    // Scan requests that the store accepts, two cycles back
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fscan_s1 <= 1'b0;
            fscan_s2 <= 1'b0;
            rscan_s1 <= 1'b0;
            rscan_s2 <= 1'b0;
        end else begin
            fscan_s1 <= scr_scan_valid && !smp_rd_valid;
            fscan_s2 <= fscan_s1;
            rscan_s1 <= ref_scan_valid;
            rscan_s2 <= rscan_s1;
        end
    end

    // Frame controller: a frame starts with every sensor of the last one labeled (Unit hand-overs)
    always_comb begin
        if (frm_commit)
            assume (!load_active && !fit_busy && !ref_busy && !gnd_busy && !lab_busy && loads == fits && fits == labels);
        if (frm_commit) assume (!dma_load_start && !dcu_ent_valid && !ing_cmp_valid && !dcu_ent_end);
        if (frm_commit) assume (!hyp_fit_take && !hyp_fit_release && !gnd_half_take && !gnd_lab_start && !lab_done);
    end

    // DMA, ingest and DCU: one list at a time, entries and end between the start and the end
    always_comb begin
        if (dma_load_start) assume (sto_load_ready && !load_active);
        if (dcu_ent_valid || ing_cmp_valid || dcu_ent_end) assume (load_active);
        if (dcu_ent_end) assume (!dcu_ent_valid && !ing_cmp_valid);
        if (dcu_ent_end) assume (fits != loads + 3'd1 || labels != fits);
    end

    // Hypothesis controller, refiner, ground unit and labeler: take a READY half, release it
    // while no half is REFINING, one fit, one refinement, one ground sensor and one labeling
    // at a time, the ground sensor labeled before the next hand-over
    // Ground scan requests are left free, so they may come while no half is GROUND.
    always_comb begin
        if (hyp_fit_take) assume (sto_fit_ready && !fit_busy && fits != loads);
        if (hyp_fit_release) assume (fit_busy && !ref_busy && !hyp_fit_take);
        if (gnd_half_take) assume (ref_busy && !gnd_busy && !gnd_lab_start);
        if (gnd_lab_start) assume ((ref_busy || gnd_busy) && !lab_busy);
        if (lab_done) assume (lab_busy && !gnd_lab_start);
        if (scr_scan_valid || smp_rd_valid || smp_cmp_valid) assume (fit_busy && !hyp_fit_take && !hyp_fit_release);
        if (ref_scan_valid) assume (ref_busy && !hyp_fit_release && !gnd_half_take && !(gnd_lab_start && !gnd_busy));
        if (lab_scan_valid) assume (lab_busy && !gnd_lab_start && !lab_done);
    end

    // Ports of each half
    for (genvar half = 0; half < 2; half++) begin : g_port
        assign half_ent_wr[half] = u_dut.g_half[half].u_half.wr_valid;
        assign half_cmp_wr[half] = u_dut.g_half[half].u_half.cmp_wr_valid;
        assign half_wr[half]     = half_ent_wr[half] || half_cmp_wr[half];
        assign half_fit_rd[half] = u_dut.g_half[half].u_half.rd_valid || u_dut.g_half[half].u_half.cmp_rd_valid ||
                                   (u_dut.g_half[half].u_half.scan_valid && !u_dut.g_half[half].u_half.scan_refine &&
                                    !u_dut.g_half[half].u_half.scan_label && !u_dut.g_half[half].u_half.scan_ground);
        assign half_ref_rd[half] = u_dut.g_half[half].u_half.scan_valid && u_dut.g_half[half].u_half.scan_refine;
        assign half_lab_rd[half] = u_dut.g_half[half].u_half.scan_valid && u_dut.g_half[half].u_half.scan_label;
        assign half_gnd_rd[half] = u_dut.g_half[half].u_half.scan_valid && u_dut.g_half[half].u_half.scan_ground;
        assign half_rd[half]     = half_fit_rd[half] || half_ref_rd[half] || half_lab_rd[half] || half_gnd_rd[half];
    end

    // Exclusive ownership
    a_one_loading : assert property (@(posedge clk) disable iff (!rst_n)
        !(state0 == HALF_LOADING && state1 == HALF_LOADING));
    a_one_fitting : assert property (@(posedge clk) disable iff (!rst_n)
        !(state0 == HALF_FITTING && state1 == HALF_FITTING));
    a_one_refining : assert property (@(posedge clk) disable iff (!rst_n)
        !(state0 == HALF_REFINING && state1 == HALF_REFINING));
    a_one_labeling : assert property (@(posedge clk) disable iff (!rst_n)
        !(state0 == HALF_LABELING && state1 == HALF_LABELING));
    a_one_ground : assert property (@(posedge clk) disable iff (!rst_n)
        !(state0 == HALF_GROUND && state1 == HALF_GROUND));
    a_state_code : assert property (@(posedge clk) disable iff (!rst_n)
        state0 <= HALF_REFINING && state1 <= HALF_REFINING);

    // Writes only into a LOADING half, reads only by the owner
    a_wr_loading0 : assert property (@(posedge clk) disable iff (!rst_n) !half_wr[0] || state0 == HALF_LOADING);
    a_wr_loading1 : assert property (@(posedge clk) disable iff (!rst_n) !half_wr[1] || state1 == HALF_LOADING);
    a_fit_rd0 : assert property (@(posedge clk) disable iff (!rst_n) !half_fit_rd[0] || state0 == HALF_FITTING);
    a_fit_rd1 : assert property (@(posedge clk) disable iff (!rst_n) !half_fit_rd[1] || state1 == HALF_FITTING);
    a_ref_rd0 : assert property (@(posedge clk) disable iff (!rst_n) !half_ref_rd[0] || state0 == HALF_REFINING);
    a_ref_rd1 : assert property (@(posedge clk) disable iff (!rst_n) !half_ref_rd[1] || state1 == HALF_REFINING);
    a_lab_rd0 : assert property (@(posedge clk) disable iff (!rst_n) !half_lab_rd[0] || state0 == HALF_LABELING);
    a_lab_rd1 : assert property (@(posedge clk) disable iff (!rst_n) !half_lab_rd[1] || state1 == HALF_LABELING);
    a_gnd_rd0 : assert property (@(posedge clk) disable iff (!rst_n) !half_gnd_rd[0] || state0 == HALF_GROUND);
    a_gnd_rd1 : assert property (@(posedge clk) disable iff (!rst_n) !half_gnd_rd[1] || state1 == HALF_GROUND);
    a_gnd_kept : assert property (@(posedge clk) disable iff (!rst_n)
        !(gnd_scan_valid && gnd_busy) || (state_at[gnd_half] == HALF_GROUND && half_gnd_rd[gnd_half]));
    a_ref_kept : assert property (@(posedge clk) disable iff (!rst_n)
        !ref_scan_valid || (state_at[ref_half] == HALF_REFINING && half_ref_rd[ref_half]));
    a_rd_wr0 : assert property (@(posedge clk) disable iff (!rst_n) !(half_wr[0] && half_rd[0]));
    a_rd_wr1 : assert property (@(posedge clk) disable iff (!rst_n) !(half_wr[1] && half_rd[1]));

    // Load k of the frame fills half k mod 2 and no write is lost
    a_load_half : assert property (@(posedge clk) disable iff (!rst_n)
        !load_active || state_at[load_half] == HALF_LOADING || state_at[load_half] == HALF_READY);
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && $past(dcu_ent_valid))
            assert ($past(load_half) ? half_ent_wr[1] : half_ent_wr[0]);
        if (started && rst_n && $past(rst_n) && $past(ing_cmp_valid))
            assert ($past(load_half) ? half_cmp_wr[1] : half_cmp_wr[0]);
    end

    // Every accepted scan request is answered on its own port two cycles later
    a_fscan_answer : assert property (@(posedge clk) disable iff (!rst_n) sto_fscan_valid == fscan_s2);
    a_rscan_answer : assert property (@(posedge clk) disable iff (!rst_n) sto_rscan_valid == rscan_s2);

    // A release refines the half of the last take, and a label start labels the halves in take order
    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && !$past(frm_commit)) begin
            if ($past(hyp_fit_release)) assert (state_at[$past(fit_half)] == HALF_REFINING);
            if ($past(gnd_lab_start)) assert (state_at[$past(lab_starts[0])] == HALF_LABELING);
        end
    end

    // Ready flags follow the half states
    a_load_ready : assert property (@(posedge clk) disable iff (!rst_n)
        sto_load_ready == (state_at[loads[0]] == HALF_EMPTY && state0 != HALF_LOADING && state1 != HALF_LOADING));
    a_fit_ready : assert property (@(posedge clk) disable iff (!rst_n)
        sto_fit_ready == (state_at[fits[0]] == HALF_READY && state0 != HALF_FITTING && state1 != HALF_FITTING));

    // Reach overlapped ownership
    c_load_while_fit : cover property (@(posedge clk) disable iff (!rst_n)
        half_wr[1] && state0 == HALF_FITTING && half_fit_rd[0]);
    c_fit_while_label : cover property (@(posedge clk) disable iff (!rst_n)
        half_fit_rd[1] && half_lab_rd[0] && loads == 3'd4);
    c_fit_while_ground : cover property (@(posedge clk) disable iff (!rst_n)
        half_fit_rd[1] && half_gnd_rd[0] && loads == 3'd2);
    c_ground_while_label : cover property (@(posedge clk) disable iff (!rst_n)
        half_gnd_rd[1] && half_lab_rd[0]);
    c_fit_while_refine : cover property (@(posedge clk) disable iff (!rst_n)
        half_fit_rd[1] && half_ref_rd[0] && smp_rd_valid);

    // Legal transitions only
    for (genvar half = 0; half < 2; half++) begin : g_step
        always_ff @(posedge clk) begin
            if (started && rst_n && $past(rst_n) && state_at[half] != $past(state_at[half])) begin
                case ($past(state_at[half]))
                    HALF_EMPTY:    assert (state_at[half] == HALF_LOADING);
                    HALF_LOADING:  assert (state_at[half] == HALF_READY);
                    HALF_READY:    assert (state_at[half] == HALF_FITTING);
                    HALF_FITTING:  assert (state_at[half] == HALF_REFINING);
                    HALF_REFINING: assert (state_at[half] == HALF_GROUND || state_at[half] == HALF_LABELING);
                    HALF_GROUND:   assert (state_at[half] == HALF_LABELING);
                    HALF_LABELING: assert (state_at[half] == HALF_EMPTY);
                    default:       assert (1'b0);
                endcase
            end
        end
    end

endmodule
