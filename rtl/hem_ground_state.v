// Ground state, running means and fused finish

module hem_ground_state (
    clk,
    rst_n,
    frm_commit,
    frm_setup_start,
    reg_gnd_clear,
    reg_gnd_clear_z,
    cal_corr,
    cal_corr_apply,
    cfg_seed_hold,
    cfg_height_shift,
    cfg_road_shift,
    cfg_frame_gate,
    upd_commit,
    upd_run,
    upd_held,
    upd_plane,
    fin_start,
    fin_road,
    fin_planes,
    fin_eh,
    fin_suspect,
    fin_ref,
    fin_rows,
    seed_valid,
    seed_plane,
    fin_done,
    fin_gated,
    road_words,
    height_err,
    fused_flags,
    cal_rows
);

    `include "hem_params.vh"
    `include "hem_ground.vh"

    localparam integer S = HEM_SENSORS;
    localparam integer AVG_W = GND_AVG_W;
    localparam integer DIFF_W = AVG_W + 1;
    localparam integer GATE_W = GND_ANGLE_SLOPE_W + GND_GATE_SHIFT;
    localparam integer CORR_W = 48;
    localparam integer DIFFS = 2 + S;
    localparam integer FLAGS_FUSED_W = GND_FLAGS_W - GND_FLAGS_PASS_W;

    input wire clk;
    input wire rst_n;
    input wire frm_commit;
    input wire frm_setup_start;
    input wire [S-1:0] reg_gnd_clear;
    input wire reg_gnd_clear_z;
    input wire [S*CORR_W-1:0] cal_corr;
    input wire cal_corr_apply;
    input wire [GND_MISS_W-1:0] cfg_seed_hold;
    input wire [GND_MISS_W-1:0] cfg_height_shift;
    input wire [GND_MISS_W-1:0] cfg_road_shift;
    input wire [GATE_W-1:0] cfg_frame_gate;
    input wire upd_commit;
    input wire [S-1:0] upd_run;
    input wire [S*GND_HELD_W-1:0] upd_held;
    input wire [S*GND_PLANE_W-1:0] upd_plane;
    input wire fin_start;
    input wire [GND_ROAD_JOB_W-1:0] fin_road;
    input wire [S-1:0] fin_planes;
    input wire [S*GND_EH_W-1:0] fin_eh;
    input wire [S-1:0] fin_suspect;
    input wire [S-1:0] fin_ref;
    input wire [S*GND_ROWS_W-1:0] fin_rows;
    output wire [S-1:0] seed_valid;
    output wire [S*GND_PLANE_W-1:0] seed_plane;
    output wire fin_done;
    output wire fin_gated;
    output wire [GND_ROAD_OUT_W-1:0] road_words;
    output wire [S*32-1:0] height_err;
    output wire [S*FLAGS_FUSED_W-1:0] fused_flags;
    output wire [S*GND_ROWS_W-1:0] cal_rows;

    // Seeds and miss counts
    reg [S-1:0] sta_seed_valid;
    reg [GND_PLANE_W-1:0] sta_seed [0:S-1];
    reg [GND_MISS_W-1:0] sta_miss [0:S-1];
    reg sta_setup_d1;
    reg sta_apply_kept;

    // Height averages and running means
    reg [AVG_W-1:0] sta_avg [0:S-1];
    reg [31:0] sta_herr [0:S-1];
    reg [GND_MEAN_W-1:0] sta_mean_x;
    reg [GND_MEAN_W-1:0] sta_mean_y;

    // Fused finish pipeline
    reg [2:0] fin_stage;
    reg fin_done_pulse;
    reg signed [DIFF_W-1:0] fin_dx_s1;
    reg signed [DIFF_W-1:0] fin_dy_s1;
    reg signed [DIFF_W-1:0] fin_de_s1 [0:S-1];
    reg fin_in_x_s2;
    reg fin_in_y_s2;
    // A weighted step moves a mean or an average toward a 32-bit value, so
    // the new value fits 32 bits and the top bit of the step is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [DIFF_W-1:0] fin_sx_s2;
    reg signed [DIFF_W-1:0] fin_sy_s2;
    reg signed [DIFF_W-1:0] fin_se_s2 [0:S-1];
    /* verilator lint_on UNUSEDSIGNAL */
    reg fin_pass_s3;
    reg fin_follow_s3;
    reg [GND_MEAN_W-1:0] fin_mx_s3;
    reg [GND_MEAN_W-1:0] fin_my_s3;
    reg [AVG_W-1:0] fin_avg_s3 [0:S-1];

    // Road words of the job and of the gate
    reg [31:0] rod_word [0:GND_ROAD_JOB_WORDS-1];
    reg [FLAGS_FUSED_W-1:0] rod_flags [0:S-1];
    reg [GND_ROWS_W-1:0] rod_rows [0:S-1];
    reg rod_gated;

    wire [31:0] job_slope_x;
    wire [31:0] job_slope_y;
    wire [31:0] job_stat;
    wire job_follow;
    wire [DIFF_W-1:0] dif_minuend [0:DIFFS-1];
    wire [DIFF_W-1:0] dif_subtrahend [0:DIFFS-1];
    wire [DIFF_W-1:0] dif_result [0:DIFFS-1];
    reg [GATE_W:0] fin_neg_gate;
    wire [GND_MISS_W-1:0] sta_hold;

    integer s;
    integer w;
    genvar gs;

    assign sta_hold = (cfg_seed_hold == {GND_MISS_W{1'b0}}) ? {{(GND_MISS_W - 1) {1'b0}}, 1'b1} : cfg_seed_hold;

    // Seeds: clears at the START, after a change of the correction use, and
    // the update from every final plane of the frame at the start of the fused job
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sta_seed_valid <= {S{1'b0}};
            sta_setup_d1   <= 1'b0;
            sta_apply_kept <= 1'b0;
            for (s = 0; s < S; s = s + 1) begin
                sta_seed[s] <= {GND_PLANE_W{1'b0}};
                sta_miss[s] <= {GND_MISS_W{1'b0}};
            end
        end else begin
            sta_setup_d1 <= frm_setup_start;
            if (frm_setup_start) begin
                for (s = 0; s < S; s = s + 1) begin
                    if (reg_gnd_clear[s]) begin
                        sta_seed_valid[s] <= 1'b0;
                        sta_miss[s]       <= {GND_MISS_W{1'b0}};
                    end
                end
            end
            if (sta_setup_d1) begin
                sta_apply_kept <= cal_corr_apply;
                for (s = 0; s < S; s = s + 1) begin
                    if ((cal_corr_apply != sta_apply_kept) && (cal_corr[s*CORR_W+:CORR_W] != {CORR_W{1'b0}})) begin
                        sta_seed_valid[s] <= 1'b0;
                        sta_miss[s]       <= {GND_MISS_W{1'b0}};
                    end
                end
            end
            if (upd_commit) begin
                for (s = 0; s < S; s = s + 1) begin
                    if (upd_run[s]) begin
                        if (fin_planes[s]) begin
                            sta_miss[s] <= {GND_MISS_W{1'b0}};
                            if (upd_held[s*GND_HELD_W+:GND_HELD_W] == {GND_HELD_W{1'b0}}) begin
                                sta_seed_valid[s] <= 1'b1;
                                sta_seed[s]       <= upd_plane[s*GND_PLANE_W+:GND_PLANE_W];
                            end
                        end else if (sta_miss[s] + 1'b1 >= sta_hold) begin
                            sta_seed_valid[s] <= 1'b0;
                            sta_miss[s]       <= {GND_MISS_W{1'b0}};
                        end else begin
                            sta_miss[s] <= sta_miss[s] + 1'b1;
                        end
                    end
                end
            end
        end
    end

    // Road words of the fused job
    assign job_slope_x = fin_road[GND_ROAD_SLOPE_X*32+:32];
    assign job_slope_y = fin_road[GND_ROAD_SLOPE_Y*32+:32];
    assign job_stat    = fin_road[GND_ROAD_STAT*32+:32];
    assign job_follow  = job_stat[GND_ROAD_VALID] && !job_stat[GND_ROAD_HELD_X] && !job_stat[GND_ROAD_HELD_Y];

    // Fused finish, stage 1: differences to the means and averages, each
    // formed as a + ~b + 1 through a carry-save layer and a split adder
    assign dif_minuend[0]    = {job_slope_x[31], job_slope_x};
    assign dif_subtrahend[0] = {sta_mean_x[GND_MEAN_W-1], sta_mean_x};
    assign dif_minuend[1]    = {job_slope_y[31], job_slope_y};
    assign dif_subtrahend[1] = {sta_mean_y[GND_MEAN_W-1], sta_mean_y};

    generate
        for (gs = 0; gs < S; gs = gs + 1) begin : g_avg_diff
            assign dif_minuend[2+gs]    = {fin_eh[gs*GND_EH_W+GND_EH_W-1], fin_eh[gs*GND_EH_W+:GND_EH_W], 16'd0};
            assign dif_subtrahend[2+gs] = {sta_avg[gs][AVG_W-1], sta_avg[gs]};
        end
        for (gs = 0; gs < DIFFS; gs = gs + 1) begin : g_diff
            wire [2*DIFF_W-1:0] partial;

            hem_csa #(
                .WIDTH(DIFF_W)
            ) u_cs (
                .a    (dif_minuend[gs]),
                .b    (~dif_subtrahend[gs]),
                .c    ({{(DIFF_W - 1) {1'b0}}, 1'b1}),
                .sum  (partial[DIFF_W-1:0]),
                .carry(partial[2*DIFF_W-1:DIFF_W])
            );

            hem_add_cs #(
                .WIDTH(DIFF_W),
                .SPLIT(DIFF_W / 2)
            ) u_add (
                .a  (partial[DIFF_W-1:0]),
                .b  (partial[2*DIFF_W-1:DIFF_W]),
                .sum(dif_result[gs])
            );
        end
    endgenerate

    always @(posedge clk) begin
        fin_dx_s1 <= $signed(dif_result[0]);
        fin_dy_s1 <= $signed(dif_result[1]);
        for (s = 0; s < S; s = s + 1) begin
            fin_de_s1[s] <= $signed(dif_result[2+s]);
        end
        fin_neg_gate <= {1'b1, {GATE_W{1'b0}}} - {1'b0, cfg_frame_gate};
    end

    // Stage 2: gate test and the weighted steps. The gate is below 2^23, so
    // each bound is tested on the low bits and a sign run of the high bits.
    always @(posedge clk) begin
        fin_in_x_s2 <= hem_in_gate($unsigned(fin_dx_s1), cfg_frame_gate, fin_neg_gate);
        fin_in_y_s2 <= hem_in_gate($unsigned(fin_dy_s1), cfg_frame_gate, fin_neg_gate);
        fin_sx_s2   <= fin_dx_s1 >>> cfg_road_shift;
        fin_sy_s2   <= fin_dy_s1 >>> cfg_road_shift;
        for (s = 0; s < S; s = s + 1) begin
            fin_se_s2[s] <= fin_de_s1[s] >>> cfg_height_shift;
        end
    end

    // -G <= d <= G for a 33-bit d and 0 <= G < 2^23, with 2^23 - G given
    function hem_in_gate;
        input [DIFF_W-1:0] difference;
        input [GATE_W-1:0] gate;
        input [GATE_W:0] neg_gate;
        reg below;
        reg above;
        begin
            below = difference[DIFF_W-1]
                 || ((difference[DIFF_W-1:GATE_W] == {(DIFF_W - GATE_W) {1'b0}}) && (difference[GATE_W-1:0] <= gate));
            above = !difference[DIFF_W-1]
                 || ((difference[DIFF_W-1:GATE_W] == {(DIFF_W - GATE_W) {1'b1}})
                     && ({1'b0, difference[GATE_W-1:0]} >= neg_gate));
            hem_in_gate = below && above;
        end
    endfunction

    // Stage 3: new means and averages, the frame gate
    always @(posedge clk) begin
        fin_pass_s3   <= job_follow && fin_in_x_s2 && fin_in_y_s2;
        fin_follow_s3 <= job_follow;
        fin_mx_s3     <= sta_mean_x + fin_sx_s2[GND_MEAN_W-1:0];
        fin_my_s3     <= sta_mean_y + fin_sy_s2[GND_MEAN_W-1:0];
        for (s = 0; s < S; s = s + 1) begin
            fin_avg_s3[s] <= sta_avg[s] + fin_se_s2[s][AVG_W-1:0];
        end
    end

    // Finish sequence, the cycle after stage 3 writes every result at once
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fin_stage      <= 3'd0;
            fin_done_pulse <= 1'b0;
        end else begin
            fin_stage      <= {fin_stage[1:0], fin_start};
            fin_done_pulse <= fin_stage[2];
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sta_mean_x <= {GND_MEAN_W{1'b0}};
            sta_mean_y <= {GND_MEAN_W{1'b0}};
            rod_gated  <= 1'b0;
            for (w = 0; w < GND_ROAD_JOB_WORDS; w = w + 1) begin
                rod_word[w] <= 32'd0;
            end
            for (s = 0; s < S; s = s + 1) begin
                sta_avg[s]   <= {AVG_W{1'b0}};
                sta_herr[s]  <= 32'd0;
                rod_flags[s] <= {FLAGS_FUSED_W{1'b0}};
                rod_rows[s]  <= {GND_ROWS_W{1'b0}};
            end
        end else begin
            if (frm_commit) begin
                rod_gated <= 1'b0;
                for (w = 0; w < GND_ROAD_JOB_WORDS; w = w + 1) begin
                    rod_word[w] <= 32'd0;
                end
                for (s = 0; s < S; s = s + 1) begin
                    rod_flags[s] <= {FLAGS_FUSED_W{1'b0}};
                end
            end
            if (frm_setup_start) begin
                for (s = 0; s < S; s = s + 1) begin
                    rod_rows[s] <= {GND_ROWS_W{1'b0}};
                    if (reg_gnd_clear[s] || reg_gnd_clear_z) begin
                        sta_avg[s]  <= {AVG_W{1'b0}};
                        sta_herr[s] <= 32'd0;
                    end
                end
            end
            if (fin_stage[2]) begin
                rod_gated <= !fin_pass_s3;
                if (fin_follow_s3) begin
                    sta_mean_x <= fin_mx_s3;
                    sta_mean_y <= fin_my_s3;
                end
                for (w = 0; w < GND_ROAD_JOB_WORDS; w = w + 1) begin
                    rod_word[w] <= fin_road[w*32+:32];
                end
                rod_word[GND_ROAD_STAT][GND_ROAD_GATE_PASS] <= fin_pass_s3;
                for (s = 0; s < S; s = s + 1) begin
                    if (fin_planes[s]) begin
                        sta_avg[s]  <= fin_avg_s3[s];
                        sta_herr[s] <= hem_height_err(fin_avg_s3[s]);
                    end
                    rod_flags[s] <= {
                        fin_planes[s] && fin_pass_s3 && (fin_rows[s*GND_ROWS_W+:GND_ROWS_W] != {GND_ROWS_W{1'b0}}),
                        fin_planes[s] && fin_ref[s],
                        fin_planes[s] && fin_suspect[s]
                    };
                    rod_rows[s] <= (fin_planes[s] && fin_pass_s3) ? fin_rows[s*GND_ROWS_W+:GND_ROWS_W]
                                                                 : {GND_ROWS_W{1'b0}};
                end
            end
        end
    end

    // G_HEIGHT_ERR of an average, rnd(E, 16) sign-extended. E always lies
    // between two values of eh 2^16, so the rounding stays within 16 bits
    // and the saturation of the read-out never acts.
    function [31:0] hem_height_err;
        input [AVG_W-1:0] average;
        // The rounded value's top bit only repeats its sign
        /* verilator lint_off UNUSEDSIGNAL */
        reg [AVG_W-16:0] rounded;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            rounded = {average[AVG_W-1], average[AVG_W-1:16]} + {{(AVG_W - 16) {1'b0}}, average[15]};
            hem_height_err = {{16{rounded[15]}}, rounded[15:0]};
        end
    endfunction

    // Outputs
    assign seed_valid = sta_seed_valid;
    assign fin_done   = fin_done_pulse;
    assign fin_gated  = rod_gated;

    generate
        for (gs = 0; gs < S; gs = gs + 1) begin : g_sensor
            assign seed_plane[gs*GND_PLANE_W+:GND_PLANE_W] = sta_seed[gs];
            assign height_err[gs*32+:32] = sta_herr[gs];
            assign fused_flags[gs*FLAGS_FUSED_W+:FLAGS_FUSED_W] = rod_flags[gs];
            assign cal_rows[gs*GND_ROWS_W+:GND_ROWS_W] = rod_rows[gs];
        end
        for (gs = 0; gs < GND_ROAD_JOB_WORDS; gs = gs + 1) begin : g_road
            assign road_words[gs*32+:32] = rod_word[gs];
        end
    endgenerate

    assign road_words[GND_ROAD_MEAN_X*32+:32] = sta_mean_x;
    assign road_words[GND_ROAD_MEAN_Y*32+:32] = sta_mean_y;

endmodule
