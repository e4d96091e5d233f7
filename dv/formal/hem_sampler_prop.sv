// Sampler proof wrapper

module hem_sampler_prop #(
    parameter int A_MAX      = 5,
    parameter int BUDGET_MAX = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] reg_seed,
    input logic [ 8:0] reg_budget,
    input logic [17:0] reg_spread_cos,
    input logic        hyp_fit_start,
    input logic        hyp_fit_stop,
    input logic [ 2:0] hyp_fit_sensor,
    input logic [12:0] hyp_fit_accepted,
    input logic        hyp_fit_3d,
    input logic [38:0] sto_cmp_data,
    input logic [78:0] sto_rd_data,
    input logic        slv_set_ready
);

    logic         smp_cmp_valid;
    logic [ 10:0] smp_cmp_addr;
    logic         sto_cmp_valid;
    logic         smp_rd_valid;
    logic [ 11:0] smp_rd_index;
    logic         sto_rd_valid;
    logic         smp_set_valid;
    logic         smp_set_eos;
    logic [ 10:0] smp_set_ordinal;
    logic [ 35:0] smp_set_index;
    logic [161:0] smp_set_u;
    logic [ 47:0] smp_set_doppler;

    hem_sampler u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .reg_seed        (reg_seed),
        .reg_budget      (reg_budget),
        .reg_spread_cos  (reg_spread_cos),
        .hyp_fit_start   (hyp_fit_start),
        .hyp_fit_stop    (hyp_fit_stop),
        .hyp_fit_sensor  (hyp_fit_sensor),
        .hyp_fit_accepted(hyp_fit_accepted),
        .hyp_fit_3d      (hyp_fit_3d),
        .smp_cmp_valid   (smp_cmp_valid),
        .smp_cmp_addr    (smp_cmp_addr),
        .sto_cmp_valid   (sto_cmp_valid),
        .sto_cmp_data    (sto_cmp_data),
        .smp_rd_valid    (smp_rd_valid),
        .smp_rd_index    (smp_rd_index),
        .sto_rd_valid    (sto_rd_valid),
        .sto_rd_data     (sto_rd_data),
        .smp_set_valid   (smp_set_valid),
        .smp_set_eos     (smp_set_eos),
        .smp_set_ordinal (smp_set_ordinal),
        .smp_set_index   (smp_set_index),
        .smp_set_u       (smp_set_u),
        .smp_set_doppler (smp_set_doppler),
        .slv_set_ready   (slv_set_ready)
    );

    logic        started = 1'b0;
    logic        fit_active;
    logic        eos_seen;
    logic [ 1:0] cmp_pipe;
    logic [ 1:0] rd_pipe;
    logic [10:0] sets;
    logic [12:0] reads;
    logic        set_take;
    logic [11:0] index0;
    logic [11:0] index1;
    logic [11:0] index2;
    logic [12:0] count_a;
    logic [ 8:0] budget;
    logic        fit_3d;
    logic [12:0] reads_max;
    logic [ 4:0] fit_cycles;
    logic        fit_3d_held;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    assign set_take = smp_set_valid && slv_set_ready;
    assign index0   = smp_set_index[11:0];
    assign index1   = smp_set_index[23:12];
    assign index2   = smp_set_index[35:24];
    assign count_a  = hyp_fit_accepted;
    assign budget   = reg_budget;
    assign fit_3d   = hyp_fit_3d;

    // Each of the 4 BUDGET attempts reads m entries
    assign reads_max = fit_3d_held ? 13'(12 * budget) : 13'(8 * budget);

    // Store: compaction and random reads return two cycles later (Unit hand-overs)
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cmp_pipe <= '0;
            rd_pipe  <= '0;
        end else begin
            cmp_pipe <= {cmp_pipe[0], smp_cmp_valid};
            rd_pipe  <= {rd_pipe[0], smp_rd_valid};
        end
    end

    assign sto_cmp_valid = cmp_pipe[1];
    assign sto_rd_valid  = rd_pipe[1];

    // Track the fit
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fit_active <= 1'b0;
            eos_seen   <= 1'b0;
            sets       <= '0;
            reads      <= '0;
            fit_3d_held <= 1'b0;
        end else if (hyp_fit_start) begin
            fit_3d_held <= hyp_fit_3d;
            fit_active <= 1'b1;
            eos_seen   <= 1'b0;
            sets       <= '0;
            reads      <= '0;
        end else begin
            if (hyp_fit_stop) fit_active <= 1'b0;
            if (set_take && smp_set_eos) eos_seen <= 1'b1;
            if (set_take && !smp_set_eos) sets <= sets + 1'b1;
            if (smp_rd_valid) reads <= reads + 1'b1;
        end
    end

    // Count the cycles of the fit
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) fit_cycles <= '0;
        else if (hyp_fit_start) fit_cycles <= '0;
        else if (fit_active && fit_cycles != 5'h1F) fit_cycles <= fit_cycles + 1'b1;
    end

    // Hypothesis controller: start and stop pulses, a fit of at least 17 cycles, fit inputs
    // stable in between (Unit hand-overs). The length matters, because a stale set of the
    // fit before last carries the generation bit of the current fit.
    always_comb begin
        if (hyp_fit_start) assume (!fit_active && !hyp_fit_stop);
        if (hyp_fit_stop) assume (fit_active && fit_cycles >= 5'd16);
        assume (count_a <= 13'(A_MAX));
        assume (budget >= 9'd1 && budget <= 9'(BUDGET_MAX));
    end

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n) && (fit_active || $past(fit_active))) begin
            assume (hyp_fit_sensor == $past(hyp_fit_sensor) && hyp_fit_accepted == $past(hyp_fit_accepted) && hyp_fit_3d == $past(hyp_fit_3d));
        end
        if (started && rst_n && $past(rst_n)) begin
            assume (reg_seed == $past(reg_seed) && reg_budget == $past(reg_budget) && reg_spread_cos == $past(reg_spread_cos));
        end
    end

    // Delivered sets hold distinct indices below A
    a_index0 : assert property (@(posedge clk) disable iff (!rst_n)
        !(smp_set_valid && !smp_set_eos) || {1'b0, index0} < count_a);
    a_index1 : assert property (@(posedge clk) disable iff (!rst_n)
        !(smp_set_valid && !smp_set_eos) || ({1'b0, index1} < count_a && index1 != index0));
    a_index2 : assert property (@(posedge clk) disable iff (!rst_n)
        !(smp_set_valid && !smp_set_eos && fit_3d) || ({1'b0, index2} < count_a && index2 != index0 && index2 != index1));
    a_enough : assert property (@(posedge clk) disable iff (!rst_n)
        !(smp_set_valid && !smp_set_eos) || count_a >= (fit_3d ? 13'd3 : 13'd2));

    // Sets numbered from 0, at most 4 BUDGET of them, reads of at most 4 BUDGET attempts
    a_ordinal : assert property (@(posedge clk) disable iff (!rst_n)
        !(smp_set_valid && !smp_set_eos) || smp_set_ordinal == sets);
    a_sets_max : assert property (@(posedge clk) disable iff (!rst_n) sets <= {budget, 2'b00});
    a_reads_max : assert property (@(posedge clk) disable iff (!rst_n)
        reads <= reads_max);

    // One end-of-supply marker per fit, nothing after it
    a_after_eos : assert property (@(posedge clk) disable iff (!rst_n) !(smp_set_valid && eos_seen && !hyp_fit_start));

    // Nothing between fits
    a_idle : assert property (@(posedge clk) disable iff (!rst_n)
        fit_active || hyp_fit_start || !(smp_set_valid || smp_cmp_valid || smp_rd_valid));

    // Reach a delivered set and the marker
    c_set : cover property (@(posedge clk) disable iff (!rst_n) set_take && !smp_set_eos && fit_3d);
    c_eos : cover property (@(posedge clk) disable iff (!rst_n) set_take && smp_set_eos && sets == 11'd2);

endmodule
