// Labeler checker

module hem_labeler_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         gnd_lab_start,
    input logic [2:0]   gnd_lab_sensor,
    input logic [12:0]  gnd_lab_count,
    input logic [39:0]  gnd_lab_label_addr,
    input logic         gnd_lab_skip,
    input logic         gnd_lab_ground_valid,
    input logic         lab_ready,
    input logic         lab_done,
    input logic         lab_wr_start,
    input logic [2:0]   lab_wr_sensor,
    input logic [39:0]  lab_wr_addr,
    input logic [12:0]  lab_wr_count,
    input logic         lab_beat_valid,
    input logic [127:0] lab_beat_data,
    input logic         dma_lbl_ready,
    input logic         cls_valid,
    input logic [2:0]   buf_level,
    input logic         buf_pop
);

    logic        chk_job_open;
    logic        chk_job_quiet;
    logic        chk_started;
    logic [11:0] chk_beats_left;
    logic        beat_fire;
    logic        job_skip;
    logic [12:0] job_count;
    logic [2:0]  job_sensor;
    logic [39:0] job_addr;
    logic        job_ground;
    logic [10:0] job_beats;
    logic [10:0] job_beats_due;

    assign beat_fire = lab_beat_valid && dma_lbl_ready;
    assign job_beats_due = 11'((job_count + 13'd3) >> 2);

    // Capture the job and count its beats
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            job_skip <= 1'b0;
            job_count <= '0;
            job_sensor <= '0;
            job_addr <= '0;
            job_ground <= 1'b0;
            job_beats <= '0;
        end else if (gnd_lab_start) begin
            job_skip <= gnd_lab_skip;
            job_count <= gnd_lab_count;
            job_sensor <= gnd_lab_sensor;
            job_addr <= gnd_lab_label_addr;
            job_ground <= gnd_lab_ground_valid;
            job_beats <= '0;
        end else if (beat_fire) begin
            job_beats <= job_beats + 1'b1;
        end
    end

    // Track one sensor job from start to done
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chk_job_open <= 1'b0;
            chk_job_quiet <= 1'b0;
            chk_started <= 1'b0;
            chk_beats_left <= '0;
        end else begin
            if (gnd_lab_start) begin
                chk_job_open <= 1'b1;
                chk_job_quiet <= gnd_lab_skip || (gnd_lab_count == 13'd0);
                chk_started <= 1'b0;
            end
            if (lab_wr_start) begin
                chk_started <= 1'b1;
                chk_beats_left <= 12'((lab_wr_count + 13'd3) >> 2);
            end else if (beat_fire) begin
                chk_beats_left <= chk_beats_left - 1'b1;
            end
            if (lab_done) begin
                chk_job_open <= 1'b0;
            end
        end
    end

    // The controller starts a sensor only while the labeler is ready
    a_start_ready: assert property (@(posedge clk) disable iff (!rst_n)
        gnd_lab_start |-> (lab_ready && !chk_job_open))
        else $error("hem_labeler_chk: start while busy");

    // A skipped sensor or an empty list sends no write and no beat
    a_quiet_job: assert property (@(posedge clk) disable iff (!rst_n)
        (chk_job_open && chk_job_quiet) |-> (!lab_wr_start && !lab_beat_valid))
        else $error("hem_labeler_chk: labels sent for a skipped sensor");

    // The write starts once, before the first beat
    a_single_start: assert property (@(posedge clk) disable iff (!rst_n)
        lab_wr_start |-> (chk_job_open && !chk_started))
        else $error("hem_labeler_chk: second write start in one job");

    a_beat_after_start: assert property (@(posedge clk) disable iff (!rst_n)
        lab_beat_valid |-> (chk_started && chk_beats_left != 12'd0))
        else $error("hem_labeler_chk: beat outside the label count");

    // Exactly ceil(N/4) beats before lab_done, and never in its cycle
    a_done_count: assert property (@(posedge clk) disable iff (!rst_n)
        lab_done |-> (chk_job_open && !beat_fire && (!chk_started || chk_beats_left == 12'd0)))
        else $error("hem_labeler_chk: lab_done with beats outstanding");

    // The write carries the job's fields and never comes for a skipped or empty job
    a_wr_start_job: assert property (@(posedge clk) disable iff (!rst_n)
        lab_wr_start |-> (chk_job_open && !job_skip && job_count != 13'd0 && lab_wr_count == job_count
                          && lab_wr_addr == job_addr && lab_wr_sensor == job_sensor))
        else $error("hem_labeler_chk: write start with count %0d address %h sensor %0d, job has %0d %h %0d skip %0b",
                    $sampled(lab_wr_count), $sampled(lab_wr_addr), $sampled(lab_wr_sensor), $sampled(job_count),
                    $sampled(job_addr), $sampled(job_sensor), $sampled(job_skip));

    // At most ceil(N/4) beats for the job's own count
    a_beats_max: assert property (@(posedge clk) disable iff (!rst_n)
        lab_beat_valid |-> (job_beats < job_beats_due))
        else $error("hem_labeler_chk: beat %0d of a job of %0d labels", $sampled(job_beats),
                    $sampled(job_count));

    // Labels past the last record of the job are zero
    for (genvar slot = 0; slot < 4; slot++) begin : g_pad
        a_pad_zero: assert property (@(posedge clk) disable iff (!rst_n)
            (lab_beat_valid && {job_beats, 2'(slot)} >= job_count) |-> (lab_beat_data[32*slot+:32] == 32'd0))
            else $error("hem_labeler_chk: padding label %0d of beat %0d is %h", slot, $sampled(job_beats),
                        $sampled(lab_beat_data[32*slot+:32]));
    end

    // GROUND marks only stationary labels of a job with a valid plane, and bit 3 stays zero
    for (genvar slot = 0; slot < 4; slot++) begin : g_ground
        a_ground_stationary: assert property (@(posedge clk) disable iff (!rst_n)
            (lab_beat_valid && lab_beat_data[32*slot+2]) |-> (job_ground && lab_beat_data[32*slot+:2] == 2'd0))
            else $error("hem_labeler_chk: GROUND on label %h of beat %0d, plane valid %0b",
                        $sampled(lab_beat_data[32*slot+:32]), $sampled(job_beats), $sampled(job_ground));

        a_reserved_zero: assert property (@(posedge clk) disable iff (!rst_n)
            lab_beat_valid |-> !lab_beat_data[32*slot+3])
            else $error("hem_labeler_chk: reserved bit 3 set in label %h", $sampled(lab_beat_data[32*slot+:32]));
    end

    // A stalled beat holds its labels
    a_beat_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (lab_beat_valid && !dma_lbl_ready) |=> (lab_beat_valid && $stable(lab_beat_data)))
        else $error("hem_labeler_chk: beat changed while stalled");

    // The label buffer never overflows
    a_buffer_room: assert property (@(posedge clk) disable iff (!rst_n)
        cls_valid |-> ((buf_level < 3'd4) || buf_pop))
        else $error("hem_labeler_chk: label buffer overflow");

    a_ready_known: assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown({lab_ready, lab_done, lab_wr_start, lab_beat_valid}))
        else $error("hem_labeler_chk: unknown control output");

endmodule

bind hem_labeler hem_labeler_chk u_hem_labeler_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .gnd_lab_start     (gnd_lab_start),
    .gnd_lab_sensor    (gnd_lab_sensor),
    .gnd_lab_count     (gnd_lab_count),
    .gnd_lab_label_addr(gnd_lab_label_addr),
    .gnd_lab_skip      (gnd_lab_skip),
    .gnd_lab_ground_valid(gnd_lab_ground_valid),
    .lab_ready         (lab_ready),
    .lab_done          (lab_done),
    .lab_wr_start      (lab_wr_start),
    .lab_wr_sensor     (lab_wr_sensor),
    .lab_wr_addr       (lab_wr_addr),
    .lab_wr_count      (lab_wr_count),
    .lab_beat_valid    (lab_beat_valid),
    .lab_beat_data     (lab_beat_data),
    .dma_lbl_ready     (dma_lbl_ready),
    .cls_valid         (cls_valid),
    .buf_level         (buf_level),
    .buf_pop           (buf_pop)
);
