// Ground plane checker

module hem_ground_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         frm_setup_start,
    input logic         hyp_lab_start,
    input logic         hyp_lab_skip,
    input logic         hyp_lab_vel_valid,
    input logic         hyp_lab_3d,
    input logic         hyp_lab_relabel,
    input logic [2:0]   hyp_lab_sensor,
    input logic         fus_vote_valid,
    input logic [5:0]   fus_vote_out,
    input logic [2:0]   sensor_count,
    input logic         gnd_ready,
    input logic         gnd_half_take,
    input logic         gnd_active,
    input logic         gnd_lab_start,
    input logic [2:0]   gnd_lab_sensor,
    input logic         lab_ready,
    input logic         lab_done,
    input logic         gnd_job_valid,
    input logic [1:0]   gnd_job_kind,
    input logic [2:0]   gnd_job_sensor,
    input logic [12:0]  gnd_job_count,
    input logic         gnd_job_enough,
    input logic [1:0]   gnd_job_held,
    input logic [479:0] gnd_job_sums,
    input logic [5:0]   gnd_job_planes,
    input logic [11:0]  gnd_job_held_all,
    input logic         cal_gjob_ready,
    input logic         cal_gjob_done,
    input logic         cal_gjob_valid,
    input logic         gnd_fused_done,
    input logic         gnd_rec_valid,
    input logic [39:0]  gnd_rec_addr,
    input logic [3:0]   gnd_rec_beats,
    input logic [1023:0] gnd_rec_data,
    input logic         dma_gnd_rec_ready,
    input logic         kg_ready,
    input logic         pas_start,
    input logic         pas_busy,
    input logic         pas_done,
    input logic [12:0]  pas_count,
    input logic [479:0] pas_sums,
    input logic [5:0]   seed_valid,
    input logic [323:0] seed_plane
);

    localparam logic [1:0] PASS1 = 2'd0;
    localparam logic [1:0] PASS2 = 2'd1;
    localparam logic [1:0] FUSED = 2'd2;
    localparam logic signed [47:0] SUM_LIMIT = 48'sh4000_0000_0000;

    logic       job_fire;
    logic       job_open;
    logic [1:0] job_kind;
    logic       sensor_open;
    logic       pass1_plane;
    logic       pass2_done;
    logic       pass1_done;
    logic [1:0] passes;
    logic       half_due;
    logic       fused_open;
    logic       vote_seen;
    logic [5:0] vote_mask;
    logic [5:0] relabel_given;
    logic [3:0] sensors_given;
    logic [3:0] starts;
    logic [3:0] dones;
    logic       work_open;
    logic       fused_offer;

    assign job_fire = gnd_job_valid && cal_gjob_ready;

    // Track the job in the engine and the passes of the sensor held
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            job_open    <= 1'b0;
            job_kind    <= '0;
            sensor_open <= 1'b0;
            pass1_plane <= 1'b0;
            pass1_done  <= 1'b0;
            pass2_done  <= 1'b0;
            passes      <= '0;
            half_due    <= 1'b0;
            fused_open  <= 1'b0;
            vote_seen     <= 1'b0;
            vote_mask     <= '0;
            relabel_given <= '0;
            sensors_given <= '0;
            starts        <= '0;
            dones         <= '0;
        end else begin
            if (frm_setup_start) begin
                vote_seen     <= 1'b0;
                vote_mask     <= '0;
                relabel_given <= '0;
                sensors_given <= '0;
                starts        <= '0;
                dones         <= '0;
            end else begin
                if (fus_vote_valid) begin
                    vote_seen <= 1'b1;
                    vote_mask <= fus_vote_out;
                end
                if (hyp_lab_start && hyp_lab_relabel) begin
                    relabel_given[hyp_lab_sensor] <= 1'b1;
                end else if (hyp_lab_start) begin
                    sensors_given <= sensors_given + 1'b1;
                end
                if (gnd_lab_start) begin
                    starts <= starts + 1'b1;
                end
                if (lab_done) begin
                    dones <= dones + 1'b1;
                end
            end
            half_due <= gnd_active && hyp_lab_start && gnd_ready && !hyp_lab_skip && hyp_lab_3d
                        && hyp_lab_vel_valid;
            if (job_fire) begin
                job_open <= 1'b1;
                job_kind <= gnd_job_kind;
                if (gnd_job_kind == FUSED) begin
                    fused_open <= 1'b1;
                end
            end else if (cal_gjob_done) begin
                job_open <= 1'b0;
                if (job_kind == PASS1) begin
                    pass1_done  <= 1'b1;
                    pass1_plane <= cal_gjob_valid;
                end
                if (job_kind == PASS2) begin
                    pass2_done <= 1'b1;
                end
            end
            if (gnd_fused_done) begin
                fused_open <= 1'b0;
            end
            if (gnd_half_take) begin
                sensor_open <= 1'b1;
                pass1_done  <= 1'b0;
                pass1_plane <= 1'b0;
                pass2_done  <= 1'b0;
                passes      <= '0;
            end else if (pas_start) begin
                passes <= passes + 1'b1;
            end
            if (gnd_lab_start) begin
                sensor_open <= 1'b0;
            end
        end
    end

    assign work_open   = sensor_open && !(pass1_done && (!pass1_plane || pass2_done));
    assign fused_offer = gnd_job_valid && gnd_job_kind == FUSED;

    // One pass at a time, never beside a job
    a_one_pass: assert property (@(posedge clk) disable iff (!rst_n)
        pas_start |-> (!pas_busy && !job_open && !gnd_job_valid))
        else $error("hem_ground_chk: pass started while a pass or a job runs");

    a_pass_no_job: assert property (@(posedge clk) disable iff (!rst_n)
        pas_busy |-> !gnd_job_valid)
        else $error("hem_ground_chk: job offered during a pass");

    // A pass starts only with the knee reciprocal of the frame
    a_pass_settings: assert property (@(posedge clk) disable iff (!rst_n)
        pas_start |-> kg_ready)
        else $error("hem_ground_chk: pass started before the knee reciprocal");

    // At most two passes per sensor, the second only after pass 1's job gave a plane
    a_pass_count: assert property (@(posedge clk) disable iff (!rst_n)
        pas_start |-> (sensor_open && passes < 2'd2))
        else $error("hem_ground_chk: pass %0d of a sensor", $sampled(passes) + 1);

    a_pass2_after_job1: assert property (@(posedge clk) disable iff (!rst_n)
        (pas_start && passes == 2'd1) |-> (pass1_done && pass1_plane))
        else $error("hem_ground_chk: pass 2 before a pass-1 plane");

    a_job2_after_job1: assert property (@(posedge clk) disable iff (!rst_n)
        (gnd_job_valid && gnd_job_kind == PASS2) |-> (pass1_done && pass1_plane && passes == 2'd2))
        else $error("hem_ground_chk: pass-2 job before pass 2");

    // One job at a time, and the fused job once the sensors are done
    a_one_job: assert property (@(posedge clk) disable iff (!rst_n)
        gnd_job_valid |-> !job_open)
        else $error("hem_ground_chk: job offered while a job runs");

    a_fused_alone: assert property (@(posedge clk) disable iff (!rst_n)
        (gnd_job_valid && gnd_job_kind == FUSED) |-> (!pas_busy && !fused_open))
        else $error("hem_ground_chk: fused job beside a pass or twice");

    a_job_kind: assert property (@(posedge clk) disable iff (!rst_n)
        gnd_job_valid |-> (gnd_job_kind != 2'd3))
        else $error("hem_ground_chk: unknown job kind");

    // Handshake stability
    a_job_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (gnd_job_valid && !cal_gjob_ready) |=> (gnd_job_valid && $stable({gnd_job_kind, gnd_job_sensor,
            gnd_job_count, gnd_job_enough, gnd_job_held, gnd_job_sums, gnd_job_planes, gnd_job_held_all})))
        else $error("hem_ground_chk: job fields changed while offered");

    a_rec_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (gnd_rec_valid && !dma_gnd_rec_ready) |=> (gnd_rec_valid
            && $stable({gnd_rec_addr, gnd_rec_beats, gnd_rec_data})))
        else $error("hem_ground_chk: record changed while offered");

    a_rec_beats: assert property (@(posedge clk) disable iff (!rst_n)
        gnd_rec_valid |-> (gnd_rec_beats >= 4'd3 && gnd_rec_beats <= 4'd8 && gnd_rec_addr[6:0] == 7'd0))
        else $error("hem_ground_chk: record of %0d beats at %h", $sampled(gnd_rec_beats),
                    $sampled(gnd_rec_addr));

    // A job's count and sums are those of its pass
    a_job_sums: assert property (@(posedge clk) disable iff (!rst_n)
        (gnd_job_valid && gnd_job_kind != FUSED) |-> (gnd_job_count == pas_count && gnd_job_sums == pas_sums
            && gnd_job_planes == 6'd0 && gnd_job_held_all == 12'd0))
        else $error("hem_ground_chk: pass job fields differ from the pass");

    a_fused_zero: assert property (@(posedge clk) disable iff (!rst_n)
        (gnd_job_valid && gnd_job_kind == FUSED) |-> (gnd_job_count == 13'd0 && !gnd_job_enough
            && gnd_job_held == 2'd0 && gnd_job_sums == '0))
        else $error("hem_ground_chk: fused job with pass fields");

    // Accumulators within the bound of the window limits
    a_count_bound: assert property (@(posedge clk) disable iff (!rst_n)
        pas_done |-> (pas_count <= 13'd4096))
        else $error("hem_ground_chk: candidate count %0d", $sampled(pas_count));

    for (genvar sum = 0; sum < 10; sum++) begin : g_sum
        logic signed [47:0] value;
        assign value = $signed(pas_sums[48*sum+:48]);
        a_sum_bound: assert property (@(posedge clk) disable iff (!rst_n)
            pas_done |-> (value < SUM_LIMIT && value > -SUM_LIMIT))
            else $error("hem_ground_chk: sum %0d is %h, beyond 2^46", sum, $sampled(value));
        if (sum == 0 || sum == 4 || sum == 6 || sum == 9) begin : g_square
            a_sum_sign: assert property (@(posedge clk) disable iff (!rst_n)
                pas_done |-> (value >= 0))
                else $error("hem_ground_chk: weight or square sum %0d is negative", sum);
        end
    end

    // Labels start only after the sensor's last job, and while the labeler is ready
    // The fused job may run beside the last sensor's hand-over
    a_lab_after_jobs: assert property (@(posedge clk) disable iff (!rst_n)
        (gnd_active && gnd_lab_start) |-> (!(job_open && job_kind != FUSED)
            && !(gnd_job_valid && gnd_job_kind != FUSED) && !pas_busy && lab_ready
            && (!sensor_open || (pass1_done && (!pass1_plane || pass2_done)))))
        else $error("hem_ground_chk: labels of sensor %0d started before its last job",
                    $sampled(gnd_lab_sensor));

    a_lab_ready: assert property (@(posedge clk) disable iff (!rst_n)
        gnd_lab_start |-> lab_ready)
        else $error("hem_ground_chk: label start while the labeler is busy");

    // The half is taken only in a ground frame for a sensor with a ground fit
    a_half_take: assert property (@(posedge clk) disable iff (!rst_n)
        gnd_half_take |-> (gnd_active && half_due))
        else $error("hem_ground_chk: half taken outside a ground fit");

    a_half_due: assert property (@(posedge clk) disable iff (!rst_n)
        half_due |-> gnd_half_take)
        else $error("hem_ground_chk: half of a ground fit not taken");

    // Relabel passes come after the configured sensors and the vote, once for each sensor of the
    // vote, in ascending order
    a_relabel_order: assert property (@(posedge clk) disable iff (!rst_n)
        (hyp_lab_start && hyp_lab_relabel) |-> (vote_seen && vote_mask[hyp_lab_sensor]
            && (relabel_given >> hyp_lab_sensor) == 6'd0 && sensors_given == {1'b0, sensor_count}))
        else $error("hem_ground_chk: relabel pass of sensor %0d out of order", $sampled(hyp_lab_sensor));

    // The fused job follows the last sensor, the vote and every relabel pass's ground passes
    a_fused_after_relabel: assert property (@(posedge clk) disable iff (!rst_n)
        fused_offer |-> (vote_seen && relabel_given == vote_mask && sensors_given == {1'b0, sensor_count}
            && !work_open))
        else $error("hem_ground_chk: fused job before the vote or a relabel pass");

    // Seeds change only at the START's clears and where the fused job starts
    a_seed_update: assert property (@(posedge clk) disable iff (!rst_n)
        !$stable({seed_valid, seed_plane}) |-> ($rose(fused_offer) || $past(frm_setup_start)
            || $past(frm_setup_start, 2)))
        else $error("hem_ground_chk: seed changed outside the fused job start and the clears");

    // The record waits for the labels of every sensor and relabel pass
    a_rec_after_labels: assert property (@(posedge clk) disable iff (!rst_n)
        $rose(gnd_rec_valid) |-> (starts == dones
            && {1'b0, starts} == {2'b00, sensor_count} + 5'($countones(vote_mask))))
        else $error("hem_ground_chk: record offered after %0d of the frame's label passes", $sampled(dones));

    // The controller starts a sensor only while the unit is ready
    a_start_ready: assert property (@(posedge clk) disable iff (!rst_n)
        hyp_lab_start |-> gnd_ready)
        else $error("hem_ground_chk: sensor offered while the unit holds one");

    // No job survives into the next frame's setup
    a_setup_idle: assert property (@(posedge clk) disable iff (!rst_n)
        frm_setup_start |-> (!job_open && !pas_busy && !fused_open))
        else $error("hem_ground_chk: frame setup during a ground pass or job");

    a_known: assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown({gnd_ready, gnd_half_take, gnd_lab_start, gnd_job_valid, gnd_fused_done, gnd_rec_valid}))
        else $error("hem_ground_chk: unknown control output");

endmodule

// Candidate coordinates within the window bound
module hem_ground_lane_chk (
    input logic              clk,
    input logic              rst_n,
    input logic              lan_cand_s11,
    input logic signed [17:0] lan_dx,
    input logic signed [17:0] lan_dy,
    input logic signed [17:0] lan_dz
);

    a_coord_bound: assert property (@(posedge clk) disable iff (!rst_n)
        lan_cand_s11 |-> (lan_dx >= -18'sd8192 && lan_dx <= 18'sd8192 && lan_dy >= -18'sd8192
            && lan_dy <= 18'sd8192 && lan_dz >= -18'sd8192 && lan_dz <= 18'sd8192))
        else $error("hem_ground_lane_chk: candidate at %0d %0d %0d, beyond 8192", $sampled(lan_dx),
                    $sampled(lan_dy), $sampled(lan_dz));

endmodule

bind hem_ground_lane hem_ground_lane_chk u_hem_ground_lane_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lan_cand_s11(lan_cand_s11),
    .lan_dx      (lan_dx_d[11]),
    .lan_dy      (lan_dy_d[11]),
    .lan_dz      (lan_dz_d[11])
);

bind hem_ground hem_ground_chk u_hem_ground_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .frm_setup_start  (frm_setup_start),
    .hyp_lab_start    (hyp_lab_start),
    .hyp_lab_skip     (hyp_lab_skip),
    .hyp_lab_vel_valid(hyp_lab_vel_valid),
    .hyp_lab_3d       (hyp_lab_3d),
    .hyp_lab_relabel  (hyp_lab_relabel),
    .hyp_lab_sensor   (hyp_lab_sensor),
    .fus_vote_valid   (fus_vote_valid),
    .fus_vote_out     (fus_vote_out),
    .sensor_count     (cfg_sensor_count),
    .gnd_ready        (gnd_ready),
    .gnd_half_take    (gnd_half_take),
    .gnd_active       (gnd_active),
    .gnd_lab_start    (gnd_lab_start),
    .gnd_lab_sensor   (gnd_lab_sensor),
    .lab_ready        (lab_ready),
    .lab_done         (lab_done),
    .gnd_job_valid    (gnd_job_valid),
    .gnd_job_kind     (gnd_job_kind),
    .gnd_job_sensor   (gnd_job_sensor),
    .gnd_job_count    (gnd_job_count),
    .gnd_job_enough   (gnd_job_enough),
    .gnd_job_held     (gnd_job_held),
    .gnd_job_sums     (gnd_job_sums),
    .gnd_job_planes   (gnd_job_planes),
    .gnd_job_held_all (gnd_job_held_all),
    .cal_gjob_ready   (cal_gjob_ready),
    .cal_gjob_done    (cal_gjob_done),
    .cal_gjob_valid   (cal_gjob_valid),
    .gnd_fused_done   (gnd_fused_done),
    .gnd_rec_valid    (gnd_rec_valid),
    .gnd_rec_addr     (gnd_rec_addr),
    .gnd_rec_beats    (gnd_rec_beats),
    .gnd_rec_data     (gnd_rec_data),
    .dma_gnd_rec_ready(dma_gnd_rec_ready),
    .kg_ready         (cfg_kg_ready),
    .pas_start        (seq_pass_start),
    .pas_busy         (u_pass.pas_busy),
    .pas_done         (pas_done),
    .pas_count        (pas_count),
    .pas_sums         (pas_sums),
    .seed_valid       (sta_seed_valid),
    .seed_plane       (sta_seed_plane)
);
