// Labeler proof wrapper

module hem_labeler_prop #(
    parameter int COUNT_MAX = 12
) (
    input logic          clk,
    input logic          rst_n,
    input logic [  13:0] reg_inlier_thr,
    input logic [  13:0] reg_move_thr,
    input logic          reg_unfold_en,
    input logic [  95:0] reg_vunamb,
    input logic [ 167:0] frm_wrap_recip,
    input logic          gnd_lab_start,
    input logic [   2:0] gnd_lab_sensor,
    input logic [  12:0] gnd_lab_count,
    input logic [  39:0] gnd_lab_label_addr,
    input logic          gnd_lab_skip,
    input logic          gnd_lab_vel_valid,
    input logic [  59:0] gnd_lab_vel,
    input logic [  53:0] gnd_lab_plane,
    input logic          gnd_lab_ground_valid,
    input logic [  31:0] gnd_lab_band,
    input logic [  31:0] gnd_lab_window,
    input logic [1519:0] sto_lscan_data,
    input logic          dma_lbl_ready,
    input logic [  11:0] track_index,
    input logic          track_accepted
);

    logic         lab_ready;
    logic         lab_done;
    logic         lab_scan_valid;
    logic [  7:0] lab_scan_row;
    logic         sto_lscan_valid;
    logic         lab_wr_start;
    logic [  2:0] lab_wr_sensor;
    logic [ 39:0] lab_wr_addr;
    logic [ 12:0] lab_wr_count;
    logic         lab_beat_valid;
    logic [127:0] lab_beat_data;

    hem_labeler u_dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .reg_inlier_thr    (reg_inlier_thr),
        .reg_move_thr      (reg_move_thr),
        .reg_unfold_en     (reg_unfold_en),
        .reg_vunamb        (reg_vunamb),
        .frm_wrap_recip    (frm_wrap_recip),
        .gnd_lab_start     (gnd_lab_start),
        .gnd_lab_sensor    (gnd_lab_sensor),
        .gnd_lab_count     (gnd_lab_count),
        .gnd_lab_label_addr(gnd_lab_label_addr),
        .gnd_lab_skip      (gnd_lab_skip),
        .gnd_lab_vel_valid (gnd_lab_vel_valid),
        .gnd_lab_vel       (gnd_lab_vel),
        .gnd_lab_plane     (gnd_lab_plane),
        .gnd_lab_ground_valid(gnd_lab_ground_valid),
        .gnd_lab_band      (gnd_lab_band),
        .gnd_lab_window    (gnd_lab_window),
        .lab_ready         (lab_ready),
        .lab_done          (lab_done),
        .lab_scan_valid    (lab_scan_valid),
        .lab_scan_row      (lab_scan_row),
        .sto_lscan_valid   (sto_lscan_valid),
        .sto_lscan_data    (sto_lscan_data),
        .lab_wr_start      (lab_wr_start),
        .lab_wr_sensor     (lab_wr_sensor),
        .lab_wr_addr       (lab_wr_addr),
        .lab_wr_count      (lab_wr_count),
        .lab_beat_valid    (lab_beat_valid),
        .lab_beat_data     (lab_beat_data),
        .dma_lbl_ready     (dma_lbl_ready)
    );

    logic        started = 1'b0;
    logic        job_active;
    logic        job_skip;
    logic [12:0] job_count;
    logic [ 2:0] job_sensor;
    logic [39:0] job_addr;
    logic        wr_started;
    logic [10:0] beats;
    logic [10:0] beats_due;
    logic        beat_take;
    logic [ 1:0] scan_pipe;
    logic [ 7:0] scan_row_s1;
    logic [ 7:0] scan_row_s2;
    logic [ 3:0] track_lane;
    logic [ 1:0] track_class;

    // Start in reset
    always_ff @(posedge clk) started <= 1'b1;
    always_comb if (!started) assume (!rst_n);

    assign beat_take   = lab_beat_valid && dma_lbl_ready;
    assign beats_due   = 11'((job_count + 13'd3) >> 2);
    assign track_lane  = track_index[3:0];
    assign track_class = lab_beat_data[32*track_index[1:0]+:2];

    // Store: the label scan port answers two cycles later (Unit hand-overs)
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            scan_pipe   <= '0;
            scan_row_s1 <= '0;
            scan_row_s2 <= '0;
        end else begin
            scan_pipe   <= {scan_pipe[0], lab_scan_valid};
            scan_row_s1 <= lab_scan_row;
            scan_row_s2 <= scan_row_s1;
        end
    end

    assign sto_lscan_valid = scan_pipe[1];

    // Store: the tracked record keeps its accepted bit, lane i mod 16 of row i / 16
    always_comb begin
        if (sto_lscan_valid && scan_row_s2 == {4'd0, track_index[11:4]})
            assume (sto_lscan_data[95*track_lane+78] == track_accepted);
    end

    // Track each labeling job
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            job_active <= 1'b0;
            job_skip   <= 1'b0;
            job_count  <= '0;
            job_sensor <= '0;
            job_addr   <= '0;
            wr_started <= 1'b0;
            beats      <= '0;
        end else if (gnd_lab_start) begin
            job_active <= 1'b1;
            job_skip   <= gnd_lab_skip;
            job_count  <= gnd_lab_count;
            job_sensor <= gnd_lab_sensor;
            job_addr   <= gnd_lab_label_addr;
            wr_started <= 1'b0;
            beats      <= '0;
        end else begin
            if (lab_done) job_active <= 1'b0;
            if (lab_wr_start) wr_started <= 1'b1;
            if (beat_take) beats <= beats + 1'b1;
        end
    end

    // Hypothesis controller: start only while ready, small lists, one tracked record (Unit hand-overs)
    always_comb begin
        if (gnd_lab_start) assume (lab_ready && !job_active);
        if (gnd_lab_start) assume (gnd_lab_count <= 13'(COUNT_MAX) && gnd_lab_label_addr[3:0] == 4'd0);
        if (gnd_lab_start) assume ({1'b0, track_index} < gnd_lab_count || gnd_lab_count == 13'd0);
    end

    always_ff @(posedge clk) begin
        if (started && rst_n && $past(rst_n)) begin
            assume (track_index == $past(track_index) && track_accepted == $past(track_accepted));
            assume (reg_inlier_thr == $past(reg_inlier_thr) && reg_move_thr == $past(reg_move_thr));
            assume (reg_unfold_en == $past(reg_unfold_en) && reg_vunamb == $past(reg_vunamb));
            assume (frm_wrap_recip == $past(frm_wrap_recip));
        end
    end

    // Busy while a job runs
    a_not_ready : assert property (@(posedge clk) disable iff (!rst_n) !(job_active && lab_ready));

    // Write start once, before the first beat, with the job fields
    a_wr_start_job : assert property (@(posedge clk) disable iff (!rst_n)
        !lab_wr_start || (job_active && !job_skip && job_count != 0 && !wr_started));
    a_wr_start_fields : assert property (@(posedge clk) disable iff (!rst_n)
        !lab_wr_start || (lab_wr_count == job_count && lab_wr_addr == job_addr && lab_wr_sensor == job_sensor));
    a_beat_after_start : assert property (@(posedge clk) disable iff (!rst_n)
        !lab_beat_valid || (job_active && wr_started && !job_skip));

    // One beat per four records, in order
    a_beats_max : assert property (@(posedge clk) disable iff (!rst_n) !lab_beat_valid || beats < beats_due);
    a_done_count : assert property (@(posedge clk) disable iff (!rst_n)
        !lab_done || (job_active && !lab_beat_valid && beats == ((job_skip || job_count == 0) ? 11'd0 : beats_due)));
    a_track_class : assert property (@(posedge clk) disable iff (!rst_n)
        !(lab_beat_valid && beats == {1'b0, track_index[11:2]}) || ((track_class == 2'd3) == !track_accepted));

    // Zero padding past the last record
    for (genvar slot = 0; slot < 4; slot++) begin : g_pad
        a_pad : assert property (@(posedge clk) disable iff (!rst_n)
            !(lab_beat_valid && {beats, 2'(slot)} >= job_count) || lab_beat_data[32*slot+:32] == 32'd0);
    end

    // Reach a full job
    c_done : cover property (@(posedge clk) disable iff (!rst_n) lab_done && beats == 11'd3 && job_count == 13'd10);

endmodule
