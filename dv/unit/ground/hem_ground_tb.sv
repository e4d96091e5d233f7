// Ground unit test

`timescale 1ns / 1ps

module hem_ground_tb;

    localparam int S = 6;
    localparam int E = 95;
    localparam int LANES = 16;
    localparam int MAX_DET = 4096;
    localparam int MAX_JOBS = 32;
    localparam int CYCLE_LIMIT = 400000;
    localparam int REPORT_LIMIT = 40;

    logic              clk;
    longint            cycles;
    logic              rst_n;
    logic              frm_commit;
    logic              frm_setup_start;
    logic [31:0]       reg_gnd_ctrl;
    logic [31:0]       reg_gnd_window;
    logic [31:0]       reg_gnd_gate1;
    logic [31:0]       reg_gnd_gate2;
    logic [31:0]       reg_gnd_band;
    logic [31:0]       reg_gnd_fit;
    logic [31:0]       reg_gnd_stray;
    logic [31:0]       reg_gnd_frame_gate;
    logic [39:0]       reg_gnd_rec_addr;
    logic [15:0]       reg_ground_z;
    logic [16*S-1:0]   reg_mount_z;
    logic [S-1:0]      reg_gnd_clear;
    logic              reg_gnd_clear_z;
    logic [48*S-1:0]   cal_corr;
    logic              cal_corr_apply;
    logic              reg_mode_3d;
    logic [2:0]        reg_sensor_count;
    logic              reg_unfold_en;
    logic [13:0]       reg_inlier_thr;
    logic [16*S-1:0]   reg_vunamb;
    logic [28*S-1:0]   frm_wrap_recip;
    logic              hyp_lab_start;
    logic [2:0]        hyp_lab_sensor;
    logic [12:0]       hyp_lab_count;
    logic [39:0]       hyp_lab_label_addr;
    logic              hyp_lab_skip;
    logic              hyp_lab_vel_valid;
    logic [59:0]       hyp_lab_vel;
    logic              hyp_lab_3d;
    logic              hyp_lab_relabel;
    logic              fus_vote_valid;
    logic [S-1:0]      fus_vote_out;
    logic              gnd_ready;
    logic              gnd_half_take;
    logic              gnd_scan_valid;
    logic [7:0]        gnd_scan_row;
    logic              sto_gscan_valid;
    logic [LANES*E-1:0] sto_gscan_data;
    logic              gnd_lab_start;
    logic [2:0]        gnd_lab_sensor;
    logic [12:0]       gnd_lab_count;
    logic [39:0]       gnd_lab_label_addr;
    logic              gnd_lab_skip;
    logic              gnd_lab_vel_valid;
    logic [59:0]       gnd_lab_vel;
    logic [53:0]       gnd_lab_plane;
    logic              gnd_lab_ground_valid;
    logic [31:0]       gnd_lab_band;
    logic [31:0]       gnd_lab_window;
    logic              lab_ready;
    logic              lab_done;
    logic              gnd_job_valid;
    logic [1:0]        gnd_job_kind;
    logic [2:0]        gnd_job_sensor;
    logic [12:0]       gnd_job_count;
    logic              gnd_job_enough;
    logic [1:0]        gnd_job_held;
    logic [479:0]      gnd_job_sums;
    logic [S-1:0]      gnd_job_planes;
    logic [2*S-1:0]    gnd_job_held_all;
    logic              cal_gjob_ready;
    logic              cal_gjob_done;
    logic              cal_gjob_valid;
    logic [53:0]       cal_gjob_plane;
    logic [1:0]        cal_gjob_held;
    logic [143:0]      cal_gjob_words;
    logic [255:0]      cal_gjob_road;
    logic [S-1:0]      cal_gjob_suspect;
    logic [S-1:0]      cal_gjob_ref;
    logic [2*S-1:0]    cal_gjob_rows;
    logic              gnd_active;
    logic              gnd_rec_en;
    logic              gnd_fused_done;
    logic [2*S-1:0]    gnd_cal_rows;
    logic              dma_wr_idle;
    logic              gnd_rec_valid;
    logic [39:0]       gnd_rec_addr;
    logic [3:0]        gnd_rec_beats;
    logic [1023:0]     gnd_rec_data;
    logic              dma_gnd_rec_ready;
    logic              dma_gnd_bresp;
    logic              dma_gnd_bresp_err;
    logic [2:0]        gnd_status;
    logic [2:0]        gnd_cnt_inc;
    logic [224*S-1:0]  gnd_readout;
    logic [319:0]      gnd_road;

    // Frame under test
    int                frame_index;
    logic [31:0]       f_ctrl;
    logic [31:0]       f_window;
    logic [31:0]       f_gate1;
    logic [31:0]       f_gate2;
    logic [31:0]       f_band_word;
    logic [31:0]       f_fit;
    logic [31:0]       f_stray;
    logic [31:0]       f_frame_gate;
    logic [39:0]       f_rec_addr;
    logic [15:0]       f_ground_z;
    logic              f_mode_3d;
    int                f_sensor_count;
    logic              f_unfold;
    logic [13:0]       f_thr;
    logic [S-1:0]      f_clear;
    logic              f_clear_z;
    logic              f_apply;
    int                f_reset_at;
    logic              f_bresp_err;
    logic [31:0]       f_band;
    logic [16*S-1:0]   f_mount_z;
    logic [16*S-1:0]   f_vunamb;
    logic [28*S-1:0]   f_recip;
    logic [48*S-1:0]   f_corr;
    logic              f_ground;
    logic              f_record;

    // Sensors of the frame
    logic [E-1:0]      s_entry [0:S-1][0:MAX_DET-1];
    int                s_count [0:S-1];
    logic              s_skip [0:S-1];
    logic              s_vel_valid [0:S-1];
    logic [59:0]       s_vel [0:S-1];
    logic [39:0]       s_addr [0:S-1];
    logic              s_3d [0:S-1];
    logic              s_run [0:S-1];
    logic              s_gvalid [0:S-1];
    logic [53:0]       s_plane [0:S-1];
    logic [191:0]      s_words [0:S-1];
    int                s_last_job [0:S-1];

    // Relabel passes of the frame, in hand-over order
    logic [S-1:0]      o_mask;
    int                o_total;
    int                r_sensor [0:S-1];
    logic              r_skip [0:S-1];
    logic [59:0]       r_vel [0:S-1];
    logic              r_run [0:S-1];
    logic              r_gvalid [0:S-1];
    logic [53:0]       r_plane [0:S-1];
    logic [191:0]      r_words [0:S-1];
    int                r_last_job [0:S-1];

    // Jobs of the frame and the engine's answers
    int                job_total;
    logic [1:0]        j_kind [0:MAX_JOBS-1];
    logic [2:0]        j_sensor [0:MAX_JOBS-1];
    logic [12:0]       j_count [0:MAX_JOBS-1];
    logic              j_enough [0:MAX_JOBS-1];
    logic [1:0]        j_held [0:MAX_JOBS-1];
    logic [479:0]      j_sums [0:MAX_JOBS-1];
    logic [S-1:0]      j_planes [0:MAX_JOBS-1];
    logic [2*S-1:0]    j_held_all [0:MAX_JOBS-1];
    logic              a_valid [0:MAX_JOBS-1];
    logic [53:0]       a_plane [0:MAX_JOBS-1];
    logic [1:0]        a_held [0:MAX_JOBS-1];
    logic [143:0]      a_words [0:MAX_JOBS-1];
    logic [255:0]      a_road [0:MAX_JOBS-1];
    logic [S-1:0]      a_suspect [0:MAX_JOBS-1];
    logic [S-1:0]      a_ref [0:MAX_JOBS-1];
    logic [2*S-1:0]    a_rows [0:MAX_JOBS-1];

    // Expected results of the frame
    logic [2:0]        x_status;
    logic [2*S-1:0]    x_cal_rows;
    logic [224*S-1:0]  x_readout;
    logic [319:0]      x_road;
    int                x_frames;
    int                x_gated;
    int                r_beats;
    logic [1023:0]     r_data;
    logic [224*S-1:0]  prev_readout;
    logic [319:0]      prev_road;

    // Progress of the frame
    int                seed;
    int                passed;
    int                failed;
    int                frames_done;
    logic              abort;
    logic              frame_live;
    logic              active_expect;
    int                jobs_taken;
    int                jobs_answered;
    int                lab_starts;
    int                lab_dones;
    int                scans;
    int                fused_seen;
    longint            fused_cycle;
    int                records_taken;
    int                bresps;
    int                inc_frames;
    int                inc_gated;
    int                inc_wr_err;
    logic              idle_after_last;
    int                lab_done_count;
    logic              frame_setup;
    logic              holding;
    logic              holding_d;
    int                hand_overs;
    int                vote_pulses;
    logic              hand_run;
    logic              start_at_once;
    logic              hyp_start_d1;
    logic              hyp_run_d1;
    int                engine_latency_max;
    int                labeler_latency_max;
    int                ready_pressure;

    // Store half of the held sensor
    logic [E-1:0]      store_mem [0:MAX_DET-1];
    logic              ground_half;
    logic              scan_d1;
    logic              scan_d2;
    logic [7:0]        row_d1;
    logic [7:0]        row_d2;

    // Engine, labeler and DMA models
    logic              engine_busy;
    int                engine_wait;
    int                engine_job;
    int                engine_rest;
    logic              job_held_valid;
    logic [518:0]      job_fields;
    logic [518:0]      job_hold;
    logic              labeler_busy;
    int                labeler_wait;
    int                idle_wait;
    int                ready_wait;
    logic              lab_hold_valid;
    logic [53:0]       lab_hold_plane;
    logic [31:0]       lab_hold_band;
    logic [31:0]       lab_hold_window;
    logic              lab_hold_gvalid;
    logic              rec_seen;
    logic [39:0]       rec_hold_addr;
    logic [3:0]        rec_hold_beats;
    logic [1023:0]     rec_hold_data;
    int                bresp_wait;

    hem_ground u_dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .frm_commit          (frm_commit),
        .frm_setup_start     (frm_setup_start),
        .reg_gnd_ctrl        (reg_gnd_ctrl),
        .reg_gnd_window      (reg_gnd_window),
        .reg_gnd_gate1       (reg_gnd_gate1),
        .reg_gnd_gate2       (reg_gnd_gate2),
        .reg_gnd_band        (reg_gnd_band),
        .reg_gnd_fit         (reg_gnd_fit),
        .reg_gnd_stray       (reg_gnd_stray),
        .reg_gnd_frame_gate  (reg_gnd_frame_gate),
        .reg_gnd_rec_addr    (reg_gnd_rec_addr),
        .reg_ground_z        (reg_ground_z),
        .reg_mount_z         (reg_mount_z),
        .reg_gnd_clear       (reg_gnd_clear),
        .reg_gnd_clear_z     (reg_gnd_clear_z),
        .cal_corr            (cal_corr),
        .cal_corr_apply      (cal_corr_apply),
        .reg_mode_3d         (reg_mode_3d),
        .reg_sensor_count    (reg_sensor_count),
        .reg_unfold_en       (reg_unfold_en),
        .reg_inlier_thr      (reg_inlier_thr),
        .reg_vunamb          (reg_vunamb),
        .frm_wrap_recip      (frm_wrap_recip),
        .hyp_lab_start       (hyp_lab_start),
        .hyp_lab_sensor      (hyp_lab_sensor),
        .hyp_lab_count       (hyp_lab_count),
        .hyp_lab_label_addr  (hyp_lab_label_addr),
        .hyp_lab_skip        (hyp_lab_skip),
        .hyp_lab_vel_valid   (hyp_lab_vel_valid),
        .hyp_lab_vel         (hyp_lab_vel),
        .hyp_lab_3d          (hyp_lab_3d),
        .hyp_lab_relabel     (hyp_lab_relabel),
        .fus_vote_valid      (fus_vote_valid),
        .fus_vote_out        (fus_vote_out),
        .gnd_ready           (gnd_ready),
        .gnd_half_take       (gnd_half_take),
        .gnd_scan_valid      (gnd_scan_valid),
        .gnd_scan_row        (gnd_scan_row),
        .sto_gscan_valid     (sto_gscan_valid),
        .sto_gscan_data      (sto_gscan_data),
        .gnd_lab_start       (gnd_lab_start),
        .gnd_lab_sensor      (gnd_lab_sensor),
        .gnd_lab_count       (gnd_lab_count),
        .gnd_lab_label_addr  (gnd_lab_label_addr),
        .gnd_lab_skip        (gnd_lab_skip),
        .gnd_lab_vel_valid   (gnd_lab_vel_valid),
        .gnd_lab_vel         (gnd_lab_vel),
        .gnd_lab_plane       (gnd_lab_plane),
        .gnd_lab_ground_valid(gnd_lab_ground_valid),
        .gnd_lab_band        (gnd_lab_band),
        .gnd_lab_window      (gnd_lab_window),
        .lab_ready           (lab_ready),
        .lab_done            (lab_done),
        .gnd_job_valid       (gnd_job_valid),
        .gnd_job_kind        (gnd_job_kind),
        .gnd_job_sensor      (gnd_job_sensor),
        .gnd_job_count       (gnd_job_count),
        .gnd_job_enough      (gnd_job_enough),
        .gnd_job_held        (gnd_job_held),
        .gnd_job_sums        (gnd_job_sums),
        .gnd_job_planes      (gnd_job_planes),
        .gnd_job_held_all    (gnd_job_held_all),
        .cal_gjob_ready      (cal_gjob_ready),
        .cal_gjob_done       (cal_gjob_done),
        .cal_gjob_valid      (cal_gjob_valid),
        .cal_gjob_plane      (cal_gjob_plane),
        .cal_gjob_held       (cal_gjob_held),
        .cal_gjob_words      (cal_gjob_words),
        .cal_gjob_road       (cal_gjob_road),
        .cal_gjob_suspect    (cal_gjob_suspect),
        .cal_gjob_ref        (cal_gjob_ref),
        .cal_gjob_rows       (cal_gjob_rows),
        .gnd_active          (gnd_active),
        .gnd_rec_en          (gnd_rec_en),
        .gnd_fused_done      (gnd_fused_done),
        .gnd_cal_rows        (gnd_cal_rows),
        .dma_wr_idle         (dma_wr_idle),
        .gnd_rec_valid       (gnd_rec_valid),
        .gnd_rec_addr        (gnd_rec_addr),
        .gnd_rec_beats       (gnd_rec_beats),
        .gnd_rec_data        (gnd_rec_data),
        .dma_gnd_rec_ready   (dma_gnd_rec_ready),
        .dma_gnd_bresp       (dma_gnd_bresp),
        .dma_gnd_bresp_err   (dma_gnd_bresp_err),
        .gnd_status          (gnd_status),
        .gnd_cnt_inc         (gnd_cnt_inc),
        .gnd_readout         (gnd_readout),
        .gnd_road            (gnd_road)
    );

    // Clock and watchdog
    hem_tb_clock #(
        .CYCLE_LIMIT(CYCLE_LIMIT)
    ) u_clock (
        .clk   (clk),
        .cycles(cycles)
    );

    // Count a mismatch and show the first ones
    task automatic fail(input string text);
        failed = failed + 1;
        if (failed <= REPORT_LIMIT) $display("ERROR: frame %0d cycle %0d: %s", frame_index, cycles, text);
    endtask

    task automatic check_field(input string name, input logic [1343:0] got, input logic [1343:0] expected);
        if (got !== expected) fail($sformatf("%s is %0h, expected %0h", name, got, expected));
        else passed = passed + 1;
    endtask

    // Compare every read-out and road word by name
    task automatic check_readouts(input string when);
        string sensor_names[7] = '{"G_HEIGHT", "G_SLOPE_X", "G_SLOPE_Y", "G_STAT", "G_FLAGS", "G_VAR", "G_HEIGHT_ERR"};
        string road_names[10] = '{"ROAD_HEIGHT", "ROAD_SLOPE_X", "ROAD_SLOPE_Y", "ROAD_STAT", "ROAD_VAR_H", "ROAD_VAR_X",
                                  "ROAD_COV_XY", "ROAD_VAR_Y", "ROAD_MEAN_X", "ROAD_MEAN_Y"};
        for (int s = 0; s < S; s++) begin
            for (int word = 0; word < 7; word++) begin
                check_field($sformatf("%s of sensor %0d %s", sensor_names[word], s, when),
                            gnd_readout[224*s+32*word+:32], x_readout[224*s+32*word+:32]);
            end
        end
        for (int word = 0; word < 10; word++) begin
            check_field($sformatf("%s %s", road_names[word], when), gnd_road[32*word+:32], x_road[32*word+:32]);
        end
    endtask

    // -----------------------------------------------------------------------
    // Store: ground scan port of the GROUND half, two cycles

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            scan_d1 <= 1'b0;
            scan_d2 <= 1'b0;
            row_d1 <= '0;
            row_d2 <= '0;
        end else begin
            scan_d1 <= gnd_scan_valid && ground_half;
            scan_d2 <= scan_d1;
            row_d1 <= gnd_scan_row;
            row_d2 <= row_d1;
        end
    end

    always @(*) begin
        sto_gscan_valid = scan_d2;
        for (int lane = 0; lane < LANES; lane++) begin
            sto_gscan_data[lane*E+:E] = scan_d2 ? store_mem[{row_d2, 4'(lane)}] : 'x;
        end
    end

    // Half ownership and the scan requests
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ground_half <= 1'b0;
            hyp_start_d1 <= 1'b0;
            hyp_run_d1 <= 1'b0;
        end else begin
            hyp_start_d1 <= hyp_lab_start;
            hyp_run_d1 <= hyp_lab_start && f_ground && hand_run;
            if (gnd_half_take !== (hyp_start_d1 && hyp_run_d1))
                fail($sformatf("gnd_half_take is %b, expected %b", gnd_half_take, hyp_start_d1 && hyp_run_d1));
            if (gnd_half_take) ground_half <= 1'b1;
            if (gnd_lab_start && lab_ready) ground_half <= 1'b0;
            if (gnd_scan_valid) begin
                scans = scans + 1;
                if (!ground_half) fail("ground scan request while no half is GROUND");
                if (f_reset_at != 0 && scans == f_reset_at && frame_live) abort = 1'b1;
            end
        end
    end

    // -----------------------------------------------------------------------
    // Engine: takes each job, checks it and answers with the model's results

    assign job_fields = {gnd_job_kind, gnd_job_sensor, gnd_job_count, gnd_job_enough, gnd_job_held, gnd_job_sums,
                         gnd_job_planes, gnd_job_held_all};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cal_gjob_ready <= 1'b1;
            cal_gjob_done <= 1'b0;
            cal_gjob_valid <= $urandom;
            cal_gjob_plane <= {$urandom, $urandom};
            cal_gjob_held <= $urandom;
            cal_gjob_words <= {$urandom, $urandom, $urandom, $urandom, $urandom};
            cal_gjob_road <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
            cal_gjob_suspect <= $urandom;
            cal_gjob_ref <= $urandom;
            cal_gjob_rows <= $urandom;
            engine_busy <= 1'b0;
            engine_rest <= 0;
            job_held_valid <= 1'b0;
        end else begin
            cal_gjob_done <= 1'b0;

            // Fields stable while the job waits
            if (job_held_valid && gnd_job_valid && job_fields !== job_hold)
                fail("job fields changed while gnd_job_valid waited");
            if (job_held_valid && !gnd_job_valid) fail("gnd_job_valid fell before cal_gjob_ready");
            job_held_valid <= gnd_job_valid && !cal_gjob_ready;
            job_hold <= job_fields;
            // BUSY runs from the first ground pass of the frame, so a frame without one may keep it low
            if ((gnd_job_valid || engine_busy) && scans > 0 && !gnd_status[0])
                fail("GND_STATUS.BUSY low while a job runs");
            if (gnd_job_valid && !f_ground) fail("gnd_job_valid in a frame that is not a ground frame");

            // Take a job and check it
            if (gnd_job_valid && cal_gjob_ready) begin
                engine_job = jobs_taken;
                jobs_taken = jobs_taken + 1;
                if (engine_job >= job_total) begin
                    fail($sformatf("job %0d (kind %0d sensor %0d) beyond the %0d jobs of the frame", engine_job,
                                   gnd_job_kind, gnd_job_sensor, job_total));
                    engine_job = job_total - 1;
                end else begin
                    if (gnd_job_kind == 2'd2 && (vote_pulses == 0 || hand_overs < f_sensor_count + o_total))
                        fail($sformatf("fused job after %0d votes and %0d of %0d hand-overs", vote_pulses,
                                       hand_overs, f_sensor_count + o_total));
                    check_field($sformatf("job %0d kind", engine_job), gnd_job_kind, j_kind[engine_job]);
                    check_field($sformatf("job %0d sensor", engine_job), gnd_job_sensor, j_sensor[engine_job]);
                    check_field($sformatf("job %0d count", engine_job), gnd_job_count, j_count[engine_job]);
                    check_field($sformatf("job %0d enough", engine_job), gnd_job_enough, j_enough[engine_job]);
                    check_field($sformatf("job %0d held", engine_job), gnd_job_held, j_held[engine_job]);
                    for (int index = 0; index < 10; index++) begin
                        check_field($sformatf("job %0d sum %0d", engine_job, index), gnd_job_sums[48*index+:48],
                                    j_sums[engine_job][48*index+:48]);
                    end
                    check_field($sformatf("job %0d planes", engine_job), gnd_job_planes, j_planes[engine_job]);
                    for (int s = 0; s < S; s++) begin
                        if (j_planes[engine_job][s])
                            check_field($sformatf("job %0d held slopes of sensor %0d", engine_job, s),
                                        gnd_job_held_all[2*s+:2], j_held_all[engine_job][2*s+:2]);
                    end
                end
                cal_gjob_ready <= 1'b0;
                engine_busy <= 1'b1;
                engine_wait = $urandom_range(3, engine_latency_max);
                cal_gjob_valid <= $urandom;
                cal_gjob_plane <= {$urandom, $urandom};
                cal_gjob_held <= $urandom;
                cal_gjob_words <= {$urandom, $urandom, $urandom, $urandom, $urandom};
                cal_gjob_road <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
                cal_gjob_suspect <= $urandom;
                cal_gjob_ref <= $urandom;
                cal_gjob_rows <= $urandom;
            end else if (engine_busy) begin
                engine_wait = engine_wait - 1;
                if (engine_wait <= 0) begin
                    engine_busy <= 1'b0;
                    cal_gjob_done <= 1'b1;
                    cal_gjob_valid <= a_valid[engine_job];
                    cal_gjob_plane <= a_plane[engine_job];
                    cal_gjob_held <= a_held[engine_job];
                    cal_gjob_words <= a_words[engine_job];
                    cal_gjob_road <= a_road[engine_job];
                    cal_gjob_suspect <= a_suspect[engine_job];
                    cal_gjob_ref <= a_ref[engine_job];
                    cal_gjob_rows <= a_rows[engine_job];
                    jobs_answered = jobs_answered + 1;
                    engine_rest <= $urandom_range(0, 8);
                end
            end else if (!cal_gjob_ready) begin
                if (engine_rest == 0) cal_gjob_ready <= 1'b1;
                else engine_rest <= engine_rest - 1;
            end
        end
    end

    // -----------------------------------------------------------------------
    // Labeler: takes each hand-over with back-pressure and checks its fields

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lab_ready <= 1'b0;
            lab_done <= 1'b0;
            labeler_busy <= 1'b0;
            lab_hold_valid <= 1'b0;
            dma_wr_idle <= 1'b1;
            idle_wait <= 0;
            ready_wait <= $urandom_range(0, 8);
            lab_done_count <= 0;
            idle_after_last <= 1'b0;
        end else begin
            lab_done <= 1'b0;

            // Plane, band and window stable to lab_done
            if (lab_hold_valid && {gnd_lab_ground_valid, gnd_lab_plane, gnd_lab_band, gnd_lab_window}
                                  !== {lab_hold_gvalid, lab_hold_plane, lab_hold_band, lab_hold_window}) begin
                fail("gnd_lab plane, band or window changed before lab_done");
                lab_hold_valid <= 1'b0;
            end
            if (gnd_lab_start && !lab_ready) fail("gnd_lab_start while lab_ready is low");
            if (gnd_lab_start && lab_ready) begin : take
                int           index;
                int           sensor;
                string        pass;
                logic         skip;
                logic         vel_valid;
                logic [59:0]  vel;
                logic         gvalid;
                logic [53:0]  plane;
                logic         run;
                int           last_job;
                logic [191:0] words;

                index = lab_starts;
                lab_starts = lab_starts + 1;
                if (index >= f_sensor_count + o_total) begin
                    fail("gnd_lab_start past the hand-overs of the frame");
                    index = f_sensor_count + o_total - 1;
                end
                if (index < f_sensor_count) begin
                    sensor = index;
                    pass = "sensor";
                    skip = s_skip[sensor];
                    vel_valid = s_vel_valid[sensor];
                    vel = s_vel[sensor];
                    gvalid = s_gvalid[sensor];
                    plane = s_plane[sensor];
                    run = s_run[sensor];
                    last_job = s_last_job[sensor];
                    words = s_words[sensor];
                end else begin
                    sensor = r_sensor[index-f_sensor_count];
                    pass = "relabel pass of sensor";
                    skip = r_skip[index-f_sensor_count];
                    vel_valid = 1'b1;
                    vel = r_vel[index-f_sensor_count];
                    gvalid = r_gvalid[index-f_sensor_count];
                    plane = r_plane[index-f_sensor_count];
                    run = r_run[index-f_sensor_count];
                    last_job = r_last_job[sensor];
                    words = r_words[index-f_sensor_count];
                end
                check_field($sformatf("lab sensor of hand-over %0d", index), gnd_lab_sensor, sensor);
                check_field($sformatf("lab count of %s %0d", pass, sensor), gnd_lab_count, s_count[sensor]);
                check_field($sformatf("lab address of %s %0d", pass, sensor), gnd_lab_label_addr, s_addr[sensor]);
                check_field($sformatf("lab skip of %s %0d", pass, sensor), gnd_lab_skip, skip);
                check_field($sformatf("lab velocity valid of %s %0d", pass, sensor), gnd_lab_vel_valid, vel_valid);
                check_field($sformatf("lab velocity of %s %0d", pass, sensor), gnd_lab_vel, vel);
                check_field($sformatf("lab ground valid of %s %0d", pass, sensor), gnd_lab_ground_valid,
                            f_ground && gvalid);
                if (f_ground && gvalid) begin
                    check_field($sformatf("lab plane of %s %0d", pass, sensor), gnd_lab_plane, plane);
                    check_field($sformatf("lab band of %s %0d", pass, sensor), gnd_lab_band, f_band);
                    check_field($sformatf("lab window of %s %0d", pass, sensor), gnd_lab_window, f_window);
                end
                if (f_ground && run && jobs_answered <= last_job)
                    fail($sformatf("labels of %s %0d start before its last pass job ends", pass, sensor));

                // Plane read-outs written when the passes end
                check_field($sformatf("G_HEIGHT to G_STAT of %s %0d at its hand-over", pass, sensor),
                            gnd_readout[224*sensor+:128], words[127:0]);
                check_field($sformatf("G_FLAGS bits 4:0 of %s %0d at its hand-over", pass, sensor),
                            gnd_readout[224*sensor+128+:5], words[132:128]);
                check_field($sformatf("G_VAR of %s %0d at its hand-over", pass, sensor),
                            gnd_readout[224*sensor+160+:32], words[191:160]);
                lab_ready <= 1'b0;
                labeler_busy <= 1'b1;
                labeler_wait = $urandom_range(1, labeler_latency_max);
                lab_hold_valid <= 1'b1;
                lab_hold_gvalid <= gnd_lab_ground_valid;
                lab_hold_plane <= gnd_lab_plane;
                lab_hold_band <= gnd_lab_band;
                lab_hold_window <= gnd_lab_window;
                dma_wr_idle <= 1'b0;
            end else if (labeler_busy) begin
                labeler_wait = labeler_wait - 1;
                if (labeler_wait <= 0) begin
                    labeler_busy <= 1'b0;
                    lab_done <= 1'b1;
                    lab_dones = lab_dones + 1;
                    lab_hold_valid <= 1'b0;
                    idle_wait <= $urandom_range(0, 24);
                    ready_wait <= ($urandom_range(0, 99) < ready_pressure) ? $urandom_range(1, 40) : 0;
                end
            end else begin
                if (!lab_ready) begin
                    if (ready_wait == 0) lab_ready <= 1'b1;
                    else ready_wait <= ready_wait - 1;
                end
                if (!dma_wr_idle) begin
                    if (idle_wait == 0) dma_wr_idle <= 1'b1;
                    else idle_wait <= idle_wait - 1;
                end
            end
            lab_done_count <= lab_done_count + int'(lab_done);
            if (dma_wr_idle && lab_done_count == f_sensor_count + o_total) idle_after_last <= 1'b1;
            if (frm_commit) begin
                lab_done_count <= 0;
                idle_after_last <= 1'b0;
            end
        end
    end

    // -----------------------------------------------------------------------
    // DMA: ground record with back-pressure and its write response

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dma_gnd_rec_ready <= 1'b0;
            dma_gnd_bresp <= 1'b0;
            dma_gnd_bresp_err <= 1'b0;
            rec_seen <= 1'b0;
            bresp_wait = 0;
        end else begin
            dma_gnd_bresp <= 1'b0;
            dma_gnd_bresp_err <= 1'b0;
            if (gnd_rec_valid) begin
                if (!f_ground || !f_record) fail("gnd_rec_valid without GREC_EN in a ground frame");
                if (fused_seen == 0 || fused_cycle >= cycles) fail("gnd_rec_valid before gnd_fused_done");
                if (!idle_after_last && !(dma_wr_idle && lab_done_count == f_sensor_count + o_total))
                    fail($sformatf("gnd_rec_valid before the label writes of the frame are complete (%0d lab_done, idle %b)", lab_done_count, dma_wr_idle));
                if (rec_seen && {gnd_rec_addr, gnd_rec_beats, gnd_rec_data}
                                !== {rec_hold_addr, rec_hold_beats, rec_hold_data})
                    fail("ground record changed while gnd_rec_valid waited");
                rec_seen <= !dma_gnd_rec_ready;
                rec_hold_addr <= gnd_rec_addr;
                rec_hold_beats <= gnd_rec_beats;
                rec_hold_data <= gnd_rec_data;
                if (dma_gnd_rec_ready) begin
                    records_taken = records_taken + 1;
                    check_field("record address", gnd_rec_addr, f_rec_addr);
                    check_field("record beats", gnd_rec_beats, r_beats);
                    for (int beat = 0; beat < 8; beat++) begin
                        check_field($sformatf("record beat %0d", beat), gnd_rec_data[128*beat+:128],
                                    r_data[128*beat+:128]);
                    end
                    bresp_wait = $urandom_range(1, 30);
                end
            end else if (rec_seen) begin
                fail("gnd_rec_valid fell before dma_gnd_rec_ready");
                rec_seen <= 1'b0;
            end
            if (bresp_wait > 0) begin
                bresp_wait = bresp_wait - 1;
                if (bresp_wait == 0) begin
                    dma_gnd_bresp <= 1'b1;
                    dma_gnd_bresp_err <= f_bresp_err;
                    bresps = bresps + 1;
                end
            end
            dma_gnd_rec_ready <= ($urandom_range(0, 99) >= ready_pressure);
        end
    end

    // -----------------------------------------------------------------------
    // Frame-level outputs in every cycle

    always @(posedge clk) begin
        if (rst_n) begin
            if (gnd_active !== active_expect) fail($sformatf("gnd_active is %b, expected %b", gnd_active,
                                                             active_expect));
            if (active_expect && gnd_rec_en !== f_record) fail("gnd_rec_en differs from GREC_EN");
            if (frm_setup_start) active_expect <= f_ground;
            if (frm_setup_start) frame_setup <= 1'b1;
            if (frm_commit) frame_setup <= 1'b0;

            // One sensor held at a time
            if (f_ground && frame_live && frame_setup) begin
                if (holding && gnd_ready) fail("gnd_ready high while the unit holds a sensor");
                if (!holding && !holding_d && !gnd_ready && hand_overs < f_sensor_count + o_total)
                    fail("gnd_ready low while the unit holds no sensor");
            end
            if (hyp_lab_start) holding <= 1'b1;
            if (gnd_lab_start && lab_ready) holding <= 1'b0;
            if (frm_commit) holding <= 1'b0;
            holding_d <= holding;
            if (gnd_cnt_inc[0]) inc_frames = inc_frames + 1;
            if (gnd_cnt_inc[1]) inc_gated = inc_gated + 1;
            if (gnd_cnt_inc[2]) inc_wr_err = inc_wr_err + 1;
            if (gnd_fused_done) begin
                fused_seen = fused_seen + 1;
                fused_cycle = cycles;
                if (!f_ground) fail("gnd_fused_done in a frame that is not a ground frame");
                if (jobs_answered != job_total)
                    fail($sformatf("gnd_fused_done after %0d of %0d jobs", jobs_answered, job_total));
                check_readouts("at gnd_fused_done");
                check_field("GND_STATUS.GATED at gnd_fused_done", gnd_status[2], x_status[2]);
                check_field("gnd_cal_rows at gnd_fused_done", gnd_cal_rows, x_cal_rows);
            end
            if (!f_ground && frame_live && frame_setup) begin
                if (gnd_status[0]) fail("GND_STATUS.BUSY in a frame that is not a ground frame");
                if (gnd_scan_valid) fail("ground scan in a frame that is not a ground frame");
                if (gnd_lab_ground_valid) fail("gnd_lab_ground_valid in a frame that is not a ground frame");
                if (gnd_ready !== lab_ready) fail($sformatf("gnd_ready %b does not follow lab_ready %b outside a ground frame", gnd_ready, lab_ready));
                if (gnd_lab_start !== hyp_lab_start) fail("gnd_lab_start does not follow hyp_lab_start");
                if (hyp_lab_start && {gnd_lab_sensor, gnd_lab_count, gnd_lab_label_addr, gnd_lab_skip,
                                      gnd_lab_vel_valid, gnd_lab_vel}
                                     !== {hyp_lab_sensor, hyp_lab_count, hyp_lab_label_addr, hyp_lab_skip,
                                          hyp_lab_vel_valid, hyp_lab_vel})
                    fail("gnd_lab fields do not follow hyp_lab fields outside a ground frame");
            end
        end else begin
            active_expect <= 1'b0;
            frame_setup <= 1'b0;
            holding <= 1'b0;
            holding_d <= 1'b0;
        end
    end

    // -----------------------------------------------------------------------
    // Frame sequence

    task automatic random_settings();
        reg_gnd_ctrl = $urandom;
        reg_gnd_window = $urandom;
        reg_gnd_gate1 = $urandom;
        reg_gnd_gate2 = $urandom;
        reg_gnd_band = $urandom;
        reg_gnd_fit = $urandom;
        reg_gnd_stray = $urandom;
        reg_gnd_frame_gate = $urandom;
        reg_gnd_rec_addr = {$urandom, $urandom};
        reg_ground_z = $urandom;
        reg_mount_z = {$urandom, $urandom, $urandom};
        reg_mode_3d = $urandom;
        reg_sensor_count = $urandom;
        reg_unfold_en = $urandom;
        reg_inlier_thr = $urandom;
        reg_vunamb = {$urandom, $urandom, $urandom};
    endtask

    task automatic read_frame(input int fd, output logic done);
        string       token;
        int          sensor;
        int          count;
        logic [94:0] word;
        logic [27:0] value;

        done = 1'b0;
        void'($fscanf(fd, " %s", token));
        if (token != "F") begin
            done = 1'b1;
            return;
        end
        void'($fscanf(fd, " %d %h %h %h %h %h %h %h %h %h %h", frame_index, f_ctrl, f_window, f_gate1, f_gate2,
                      f_band_word, f_fit, f_stray, f_frame_gate, f_rec_addr, f_ground_z));
        void'($fscanf(fd, " %h %h %h %h %h %h %h %d %h %h", f_mode_3d, f_sensor_count, f_unfold, f_thr, f_clear,
                      f_clear_z, f_apply, f_reset_at, f_bresp_err, f_band));
        void'($fscanf(fd, " %s", token));
        for (int s = 0; s < S; s++) begin
            void'($fscanf(fd, " %h", value));
            f_mount_z[16*s+:16] = value[15:0];
        end
        void'($fscanf(fd, " %s", token));
        for (int s = 0; s < S; s++) begin
            void'($fscanf(fd, " %h", value));
            f_vunamb[16*s+:16] = value[15:0];
        end
        void'($fscanf(fd, " %s", token));
        for (int s = 0; s < S; s++) begin
            void'($fscanf(fd, " %h", value));
            f_recip[28*s+:28] = value;
        end
        void'($fscanf(fd, " %s %h", token, f_corr));
        f_ground = f_ctrl[0] && f_mode_3d;
        f_record = f_ctrl[1];
        for (int s = 0; s < S; s++) begin
            s_count[s] = 0;
            s_run[s] = 1'b0;
            s_gvalid[s] = 1'b0;
            s_last_job[s] = -1;
            r_last_job[s] = -1;
        end
        o_mask = '0;
        o_total = 0;
        job_total = 0;
        r_beats = 0;
        r_data = '0;
        forever begin
            void'($fscanf(fd, " %s", token));
            if (token == "S") begin
                void'($fscanf(fd, " %h %h", sensor, count));
                s_count[sensor] = count;
                void'($fscanf(fd, " %h %h %h %h %h %h %h %h %h", s_skip[sensor], s_vel_valid[sensor], s_vel[sensor],
                              s_addr[sensor], s_3d[sensor], s_run[sensor], s_gvalid[sensor], s_plane[sensor],
                              s_words[sensor]));
                for (int index = 0; index < count; index++) begin
                    void'($fscanf(fd, " %h", word));
                    s_entry[sensor][index] = word;
                end
            end else if (token == "O") begin
                void'($fscanf(fd, " %h", o_mask));
            end else if (token == "L") begin
                void'($fscanf(fd, " %h %h %h %h %h %h %h", r_sensor[o_total], r_skip[o_total], r_vel[o_total],
                              r_run[o_total], r_gvalid[o_total], r_plane[o_total], r_words[o_total]));
                o_total = o_total + 1;
            end else if (token == "J" || token == "K") begin
                if (job_total >= MAX_JOBS) $fatal(1, "more than %0d jobs in frame %0d", MAX_JOBS, frame_index);
                void'($fscanf(fd, " %h %h %h %h %h %h %h %h", j_kind[job_total], j_sensor[job_total],
                              j_count[job_total], j_enough[job_total], j_held[job_total], j_sums[job_total],
                              j_planes[job_total], j_held_all[job_total]));
                void'($fscanf(fd, " %h %h %h %h %h %h %h %h", a_valid[job_total], a_plane[job_total],
                              a_held[job_total], a_words[job_total], a_road[job_total], a_suspect[job_total],
                              a_ref[job_total], a_rows[job_total]));
                if (token == "K") r_last_job[j_sensor[job_total]] = job_total;
                else if (j_kind[job_total] != 2) s_last_job[j_sensor[job_total]] = job_total;
                job_total = job_total + 1;
            end else if (token == "X") begin
                void'($fscanf(fd, " %h %h %h %h %d %d", x_status, x_cal_rows, x_readout, x_road, x_frames,
                              x_gated));
            end else if (token == "R") begin
                void'($fscanf(fd, " %h %h", r_beats, r_data));
            end else begin
                break;
            end
        end
    endtask

    // Load the half of a sensor, with stale entries past the count
    task automatic load_half(input int sensor);
        for (int index = 0; index < MAX_DET; index++) begin
            store_mem[index] = (index < s_count[sensor]) ? s_entry[sensor][index]
                                                         : {$urandom, $urandom, $urandom};
        end
    endtask

    // Settings, clears and corrections of an accepted START
    task automatic start_frame();
        if (!start_at_once) @(negedge clk);
        start_at_once = 1'b0;
        frm_commit = 1'b1;
        prev_readout = gnd_readout;
        prev_road = gnd_road;
        @(negedge clk);
        frm_commit = 1'b0;
        frm_setup_start = 1'b1;
        frame_live = 1'b1;
        fus_vote_out = S'($urandom);
        reg_gnd_ctrl = f_ctrl;
        reg_gnd_window = f_window;
        reg_gnd_gate1 = f_gate1;
        reg_gnd_gate2 = f_gate2;
        reg_gnd_band = f_band_word;
        reg_gnd_fit = f_fit;
        reg_gnd_stray = f_stray;
        reg_gnd_frame_gate = f_frame_gate;
        reg_gnd_rec_addr = f_rec_addr;
        reg_ground_z = f_ground_z;
        reg_mount_z = f_mount_z;
        reg_gnd_clear = f_clear;
        reg_gnd_clear_z = f_clear_z;
        reg_mode_3d = f_mode_3d;
        reg_sensor_count = 3'(f_sensor_count);
        reg_unfold_en = f_unfold;
        reg_inlier_thr = f_thr;
        reg_vunamb = f_vunamb;
        frm_wrap_recip = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};

        // Read-outs cleared by the commit, height errors and means kept
        #0.5;
        for (int s = 0; s < S; s++) begin
            check_field($sformatf("sensor %0d read-outs after frm_commit", s), gnd_readout[224*s+:192], '0);
            check_field($sformatf("sensor %0d G_HEIGHT_ERR after frm_commit", s), gnd_readout[224*s+192+:32],
                        prev_readout[224*s+192+:32]);
        end
        check_field("road words after frm_commit", gnd_road[255:0], '0);
        check_field("road means after frm_commit", gnd_road[319:256], prev_road[319:256]);
        check_field("GND_STATUS bits 2:1 after frm_commit", gnd_status[2:1], '0);
        @(negedge clk);
        frm_setup_start = 1'b0;
        cal_corr = f_corr;
        cal_corr_apply = f_apply;

        // Corrections are read only in the cycle after frm_setup_start
        @(negedge clk);
        cal_corr = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        cal_corr_apply = $urandom;
        repeat ($urandom_range(0, 60)) @(negedge clk);
        frm_wrap_recip = f_recip;
    endtask

    // Offer one sensor or relabel pass as the hypothesis controller does
    task automatic offer(input int sensor, input logic relabel, input logic skip, input logic vel_valid,
                         input logic [59:0] vel, input logic run);
        load_half(sensor);
        hyp_lab_start = 1'b1;
        hyp_lab_relabel = relabel;
        hyp_lab_sensor = 3'(sensor);
        hyp_lab_count = 13'(s_count[sensor]);
        hyp_lab_label_addr = s_addr[sensor];
        hyp_lab_skip = skip;
        hyp_lab_vel_valid = vel_valid;
        hyp_lab_vel = vel;
        hyp_lab_3d = s_3d[sensor];
        hand_run = run;
        hand_overs = hand_overs + 1;
        @(negedge clk);
        hyp_lab_start = 1'b0;
        hyp_lab_relabel = $urandom;
        hyp_lab_sensor = 3'($urandom);
        hyp_lab_count = 13'($urandom);
        hyp_lab_label_addr = {$urandom, $urandom};
        hyp_lab_skip = $urandom;
        hyp_lab_vel_valid = $urandom;
        hyp_lab_vel = {$urandom, $urandom};
        hyp_lab_3d = $urandom;
    endtask

    // Hand over every configured sensor, then after the vote every relabel pass
    task automatic hand_over();
        for (int sensor = 0; sensor < f_sensor_count && !abort; sensor++) begin
            repeat ($urandom_range(0, 40)) @(negedge clk);
            while (!gnd_ready && !abort) @(negedge clk);
            if (abort) break;
            offer(sensor, 1'b0, s_skip[sensor], s_vel_valid[sensor], s_vel[sensor], s_run[sensor]);
        end
        // Relabel passes start after the relabel velocities, which follow the twist solve
        while (vote_pulses == 0 && !abort) @(negedge clk);
        if (o_total > 0) begin
            for (int cycle = $urandom_range(0, 1200); cycle > 0 && !abort; cycle--) @(negedge clk);
        end
        for (int pass = 0; pass < o_total && !abort; pass++) begin
            repeat ($urandom_range(0, 40)) @(negedge clk);
            while (!gnd_ready && !abort) @(negedge clk);
            if (abort) break;
            offer(r_sensor[pass], 1'b1, r_skip[pass], 1'b1, r_vel[pass], r_run[pass]);
        end
    endtask

    // Pulse the vote after the last refinement, so it comes before or after the last sensor's
    // hand-over and its ground passes
    task automatic vote();
        int wait_cycles;
        int choice;

        while (!abort && hand_overs < f_sensor_count - 1) @(negedge clk);
        choice = $urandom_range(0, 9);
        wait_cycles = (choice < 5) ? $urandom_range(0, 40) : (choice < 8) ? $urandom_range(40, 600)
                                                                          : $urandom_range(600, 3000);
        for (int cycle = 0; cycle < wait_cycles && !abort; cycle++) @(negedge clk);
        if (abort) return;
        fus_vote_valid = 1'b1;
        fus_vote_out = o_mask;
        vote_pulses = vote_pulses + 1;
        @(negedge clk);
        fus_vote_valid = 1'b0;
    endtask

    // Outputs of a block in reset or just out of it
    task automatic check_reset_values(input string when);
        check_field({"read-outs ", when}, gnd_readout, '0);
        check_field({"road words ", when}, gnd_road, '0);
        check_field({"GND_STATUS ", when}, gnd_status, '0);
        check_field({"outputs ", when}, {gnd_job_valid, gnd_rec_valid, gnd_active, gnd_fused_done, gnd_scan_valid,
                                         gnd_half_take, gnd_cnt_inc, gnd_lab_ground_valid}, '0);
    endtask

    // Reset in the middle of the frame, then START in the first cycle after it
    task automatic reset_frame();
        $display("frame %0d: reset after %0d scan requests, %0d jobs", frame_index, scans, jobs_taken);
        @(negedge clk);
        rst_n = 1'b0;
        frame_live = 1'b0;
        hyp_lab_start = 1'b0;
        fus_vote_valid = 1'b0;
        fus_vote_out = '0;
        #0.5;
        check_reset_values("in reset");
        repeat (3) @(negedge clk);
        check_reset_values("in reset");
        rst_n = 1'b1;
        abort = 1'b0;
        start_at_once = 1'b1;
    endtask

    task automatic run_frame();
        longint start_cycle;
        int     wr_err_expect;

        jobs_taken = 0;
        jobs_answered = 0;
        lab_starts = 0;
        lab_dones = 0;
        scans = 0;
        hand_overs = 0;
        vote_pulses = 0;
        fused_seen = 0;
        records_taken = 0;
        bresps = 0;
        inc_frames = 0;
        inc_gated = 0;
        inc_wr_err = 0;
        abort = 1'b0;
        start_cycle = cycles;
        start_frame();
        fork
            hand_over();
            vote();
        join

        // Wait for the labels, the fused job, the record and its response
        while (!abort && !(lab_dones == f_sensor_count + o_total
                           && (!f_ground || fused_seen > 0)
                           && (!(f_ground && f_record) || bresps > 0)))
            @(negedge clk);
        if (f_reset_at != 0) begin
            reset_frame();
            frames_done = frames_done + 1;
            return;
        end
        repeat (4) @(negedge clk);
        frame_live = 1'b0;

        // Whole frame accounted for
        wr_err_expect = (f_ground && f_record && f_bresp_err) ? 1 : 0;
        check_field("jobs of the frame", jobs_taken, job_total);
        check_field("hand-overs of the frame", lab_starts, f_sensor_count + o_total);
        check_field("votes of the frame", vote_pulses, 1);
        check_field("fused jobs of the frame", fused_seen, f_ground ? 1 : 0);
        check_field("records of the frame", records_taken, (f_ground && f_record) ? 1 : 0);
        check_field("GND_FRAMES increments", inc_frames, x_frames);
        check_field("GND_GATED increments", inc_gated, x_gated);
        check_field("GND_WR_ERR increments", inc_wr_err, wr_err_expect);
        check_readouts("at the end of the frame");
        check_field("GND_STATUS at the end of the frame", gnd_status, x_status);
        if (f_ground) check_field("gnd_cal_rows at the end of the frame", gnd_cal_rows, x_cal_rows);
        if (!f_ground) check_field("scan requests outside a ground frame", scans, 0);
        frames_done = frames_done + 1;
        $display("frame %0d: %s, %0d sensors, %0d relabel passes, %0d jobs, %0d scan rows, %0d cycles, %0d passed, %0d failed so far",
                 frame_index, f_ground ? "ground" : "no ground", f_sensor_count, o_total, jobs_taken, scans,
                 cycles - start_cycle, passed, failed);
    endtask

    initial begin
        int    fd;
        logic  done;
        string scene;

        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        if (!$value$plusargs("scene=%s", scene)) scene = "random";
        void'($urandom(seed));
        passed = 0;
        failed = 0;
        frames_done = 0;
        frame_index = -1;
        engine_latency_max = 60;
        labeler_latency_max = 120;
        ready_pressure = 20;
        if (scene == "backpressure") begin
            engine_latency_max = 600;
            labeler_latency_max = 600;
            ready_pressure = 80;
        end
        f_ground = 1'b0;
        f_record = 1'b0;
        f_sensor_count = 0;
        f_reset_at = 0;
        f_bresp_err = 1'b0;
        frame_live = 1'b0;
        abort = 1'b0;
        start_at_once = 1'b0;
        job_total = 0;
        jobs_answered = 0;
        hand_overs = 0;
        for (int s = 0; s < S; s++) s_run[s] = 1'b0;
        rst_n = 1'b0;
        frm_commit = 1'b0;
        frm_setup_start = 1'b0;
        hyp_lab_start = 1'b0;
        hyp_lab_sensor = '0;
        hyp_lab_count = '0;
        hyp_lab_label_addr = '0;
        hyp_lab_skip = 1'b0;
        hyp_lab_vel_valid = 1'b0;
        hyp_lab_vel = '0;
        hyp_lab_3d = 1'b0;
        hyp_lab_relabel = 1'b0;
        hand_run = 1'b0;
        vote_pulses = 0;
        o_total = 0;
        fus_vote_valid = 1'b0;
        fus_vote_out = '0;
        reg_gnd_clear = '0;
        reg_gnd_clear_z = 1'b0;
        cal_corr = '0;
        cal_corr_apply = 1'b0;
        frm_wrap_recip = '0;
        random_settings();
        fd = $fopen("ground_vectors.txt", "r");
        if (fd == 0) begin
            $display("TEST FAILED: ground_vectors.txt is missing");
            $fatal(1, "no vectors");
        end
        $display("hem_ground_tb: scene %s, seed %0d, engine latency up to %0d, back-pressure %0d %%", scene, seed,
                 engine_latency_max, ready_pressure);
        repeat (4) @(negedge clk);
        check_reset_values("in reset");
        rst_n = 1'b1;
        repeat (3) @(negedge clk);
        check_reset_values("after reset");

        forever begin
            read_frame(fd, done);
            if (done) break;
            run_frame();
            if (!start_at_once) repeat ($urandom_range(0, 30)) @(negedge clk);
        end
        $fclose(fd);

        repeat (20) @(negedge clk);
        $display("%0d frames, %0d passed, %0d failed", frames_done, passed, failed);
        if (failed == 0 && frames_done > 0) $display("TEST PASSED");
        else $display("TEST FAILED");
        $finish;
    end

endmodule
