// Weighted least-squares refiner

module hem_refiner (
    clk,
    rst_n,
    reg_inlier_thr,
    reg_huber,
    reg_noise_var,
    reg_min_inliers,
    reg_unfold_en,
    reg_prior_valid,
    reg_vunamb,
    frm_wrap_recip,
    hyp_ref_start,
    hyp_ref_sensor,
    hyp_ref_run,
    hyp_ref_3d,
    hyp_ref_count,
    hyp_ref_vel,
    hyp_ref_fallback,
    ref_ready,
    ref_done,
    ref_sensor,
    ref_refined,
    ref_usable,
    ref_flags,
    ref_vel,
    ref_inliers,
    ref_var,
    ref_fixed,
    ref_cov,
    ref_info,
    ref_infovec,
    ref_scan_valid,
    ref_scan_row,
    sto_fscan_ready,
    sto_fscan_valid,
    sto_fscan_data
);

    `include "hem_params.vh"
    `include "hem_formats.vh"

    // Entries per row, a power of two from 2 to HEM_LANES
    parameter integer LANES = HEM_LANES;

    // Fewer lanes take more rows
    localparam integer LANE_BITS = $clog2(LANES);
    localparam integer ROW_W = HEM_ROW_W + $clog2(HEM_LANES) - LANE_BITS;

    input wire clk;
    input wire rst_n;
    input wire [HEM_THR_W-1:0] reg_inlier_thr;
    input wire [HEM_HUBER_W-1:0] reg_huber;
    input wire [HEM_NOISE_VAR_W-1:0] reg_noise_var;
    input wire [HEM_COUNT_W-1:0] reg_min_inliers;
    input wire reg_unfold_en;
    input wire reg_prior_valid;
    input wire [HEM_SENSORS*HEM_VU_W-1:0] reg_vunamb;
    input wire [HEM_SENSORS*HEM_WRAP_RECIP_W-1:0] frm_wrap_recip;
    input wire hyp_ref_start;
    input wire [HEM_SENSOR_W-1:0] hyp_ref_sensor;
    input wire hyp_ref_run;
    input wire hyp_ref_3d;
    input wire [HEM_COUNT_W-1:0] hyp_ref_count;
    input wire [HEM_VEL3_W-1:0] hyp_ref_vel;
    input wire [HEM_VEL3_W-1:0] hyp_ref_fallback;
    output wire ref_ready;
    output wire ref_done;
    output wire [HEM_SENSOR_W-1:0] ref_sensor;
    output wire ref_refined;
    output wire ref_usable;
    output wire [FLG_W-1:0] ref_flags;
    output wire [HEM_VEL3_W-1:0] ref_vel;
    output wire [HEM_COUNT_W-1:0] ref_inliers;
    output wire [HEM_VAR_W-1:0] ref_var;
    output wire [HEM_REF_STATES-1:0] ref_fixed;
    output wire [HEM_REF_TRI*HEM_COV_WORD_W-1:0] ref_cov;
    output wire [HEM_REF_TRI*HEM_FLT_W-1:0] ref_info;
    output wire [HEM_REF_STATES*HEM_FLT_W-1:0] ref_infovec;
    output wire ref_scan_valid;
    output wire [ROW_W-1:0] ref_scan_row;
    input wire sto_fscan_ready;
    input wire sto_fscan_valid;
    input wire [LANES*HEM_ENTRY_W-1:0] sto_fscan_data;

    localparam integer SUM_LANES = HEM_LANES;
    localparam integer STATES = HEM_REF_STATES;
    localparam integer PAIRS = HEM_REF_TRI;
    localparam integer FLT_W = HEM_FLT_W;
    localparam integer ACC_W = HEM_ACC_W;
    localparam integer VEL_W = HEM_VEL_W;
    localparam integer T4_W = HEM_THR_W + 2;
    localparam integer KH_W = HEM_HUBER_KH_W;
    localparam integer TERM_W = HEM_REF_Q_W + HEM_COS_W + 1;
    localparam integer GRAD_W = TERM_W + HEM_REF_GRAD_BITS;
    localparam integer GACC_W = HEM_REF_GRAD_ACC_W;
    localparam integer SQUARE_W = HEM_REF_Q_W + 2 * T4_W - 11;
    localparam integer ROWS_W = ROW_W + 1;
    localparam [HEM_COUNT_W-1:0] ROUND_UP = {{(HEM_COUNT_W - LANE_BITS) {1'b0}}, {LANE_BITS{1'b1}}};
    localparam integer PERIOD_W = HEM_VU_W + 5;
    localparam integer FIX_W = HEM_COV_WORD_W;
    localparam [1:0] LAST_PASS = 2'd3;

    // Control states
    localparam [1:0] CTL_IDLE = 2'd0;
    localparam [1:0] CTL_SCAN = 2'd1;
    localparam [1:0] CTL_SOLVE = 2'd2;
    localparam [1:0] CTL_DONE = 2'd3;

    // Sensor set-up
    reg  [                        1:0] ctl_state;
    reg  [                        1:0] ctl_pass;
    reg  [           HEM_SENSOR_W-1:0] cfg_sensor;
    reg                                cfg_run;
    reg                                cfg_3d;
    reg  [            HEM_COUNT_W-1:0] cfg_count;
    reg  [             HEM_VEL3_W-1:0] cfg_fallback;
    wire [             HEM_VEL3_W-1:0] cfg_fallback_pick;
    reg  [               PERIOD_W-1:0] cfg_period;
    reg  [       HEM_WRAP_RECIP_W-1:0] cfg_recip;
    reg  [                   T4_W-1:0] cfg_t4;
    reg  [               HEM_VU_W-1:0] cfg_vu_pick;
    reg  [       HEM_WRAP_RECIP_W-1:0] cfg_recip_pick;

    // Scan
    reg  [                 ROWS_W-1:0] scn_rows;
    reg  [                 ROWS_W-1:0] scn_requested;
    reg  [                 ROWS_W-1:0] scn_returned;
    reg  [                 ROWS_W-1:0] scn_summed;
    reg                                scn_clear;
    wire                               scn_request;
    wire                               scn_return;
    wire [                  LANES-1:0] scn_lanes;
    // Only the row part of the rounded-up count is needed
    /* verilator lint_off UNUSEDSIGNAL */
    wire [            HEM_COUNT_W-1:0] scn_count_up;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                               scn_finished;

    // Lane results
    // Every lane runs in step, lane 0 stands for all
    /* verilator lint_off UNUSEDSIGNAL */
    wire [                  LANES-1:0] lan_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    // The sums always have HEM_LANES inputs
    wire [              SUM_LANES-1:0] lan_inlier;
    wire [     LANES*PAIRS*TERM_W-1:0] lan_normal;
    wire [    LANES*STATES*GRAD_W-1:0] lan_gradient;
    wire [     SUM_LANES*SQUARE_W-1:0] lan_square;
    reg  [ PAIRS*SUM_LANES*TERM_W-1:0] lan_normal_by_pair;
    reg  [STATES*SUM_LANES*GRAD_W-1:0] lan_gradient_by_state;

    // Accumulators
    wire [            PAIRS*ACC_W-1:0] acc_normal;
    // The bits below 2^-14 m/s only carry into the bits the solve takes
    /* verilator lint_off UNUSEDSIGNAL */
    wire [          STATES*GACC_W-1:0] acc_gradient;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [           STATES*ACC_W-1:0] acc_gradient_solve;
    wire [                  ACC_W-1:0] acc_square;
    wire [            HEM_COUNT_W-1:0] acc_inliers;
    // Every sum reports its rows at the same time, the count sum is watched
    /* verilator lint_off UNUSEDSIGNAL */
    wire [           PAIRS+STATES+1:0] acc_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    // Estimate and solves
    reg                                sol_start;
    wire                               sol_done;
    wire [             HEM_VEL3_W-1:0] est_vel;
    wire [                 STATES-1:0] est_held;
    wire                               est_degenerate;
    wire [              HEM_VAR_W-1:0] est_var;
    wire [            PAIRS*FLT_W-1:0] est_info;
    wire [           STATES*FLT_W-1:0] est_infovec;
    wire [            PAIRS*FIX_W-1:0] est_cov;

    // Huber scale
    reg  [                   KH_W-1:0] hub_kh;
    reg                                hub_ready;
    wire                               hub_done;
    wire [                   KH_W-1:0] hub_quotient;
    wire [            HEM_HUBER_W-1:0] hub_divisor;

    // Outputs
    reg                                out_done;
    reg  [           HEM_SENSOR_W-1:0] out_sensor;
    reg                                out_refined;
    reg                                out_usable;
    reg  [                  FLG_W-1:0] out_flags;
    reg  [             HEM_VEL3_W-1:0] out_vel;
    reg  [            HEM_COUNT_W-1:0] out_inliers;
    reg  [              HEM_VAR_W-1:0] out_var;
    reg  [                 STATES-1:0] out_fixed;
    reg  [            PAIRS*FIX_W-1:0] out_cov;
    reg  [            PAIRS*FLT_W-1:0] out_info;
    reg  [           STATES*FLT_W-1:0] out_infovec;

    genvar gl;
    genvar gp;
    genvar gs;

    // Pick the wrap constants of the sensor
    always @(*) begin : p_sensor
        integer sensor;
        cfg_vu_pick    = {HEM_VU_W{1'b0}};
        cfg_recip_pick = {HEM_WRAP_RECIP_W{1'b0}};
        for (sensor = 0; sensor < HEM_SENSORS; sensor = sensor + 1) begin
            if (hyp_ref_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                cfg_vu_pick    = reg_vunamb[sensor*HEM_VU_W+:HEM_VU_W];
                cfg_recip_pick = frm_wrap_recip[sensor*HEM_WRAP_RECIP_W+:HEM_WRAP_RECIP_W];
            end
        end
    end


    // Hold states at the prior, or without it at the winner's vx and vy and a vz of 0
    assign cfg_fallback_pick = reg_prior_valid ? hyp_ref_fallback
                                               : {{VEL_W{1'b0}}, hyp_ref_vel[2*VEL_W-1:0]};

    // Latch the sensor at the start
    always @(posedge clk) begin
        cfg_t4 <= {reg_inlier_thr, 2'b00};
        if (hyp_ref_start && ref_ready) begin
            cfg_sensor <= hyp_ref_sensor;
            cfg_count <= hyp_ref_count;
            cfg_fallback <= hyp_ref_3d ? cfg_fallback_pick
                                       : {{VEL_W{1'b0}}, cfg_fallback_pick[2*VEL_W-1:0]};
            cfg_period <= {2'b00, cfg_vu_pick, 3'b000};
            cfg_recip <= cfg_recip_pick;
        end
    end

    // Divide for the Huber scale, floor(2^24 / max(1, HUBER))
    assign hub_divisor = (reg_huber == {HEM_HUBER_W{1'b0}}) ? {{(HEM_HUBER_W - 1) {1'b0}}, 1'b1}
                                                           : reg_huber;

    hem_refiner_div #(
        .NUM_W  (KH_W),
        .DEN_W  (HEM_HUBER_W),
        .COUNT_W(5)
    ) u_huber_div (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_start      (hyp_ref_start && ref_ready && hyp_ref_run),
        .in_numerator  ({1'b1, {(KH_W - 1) {1'b0}}}),
        .in_denominator(hub_divisor),
        .out_done      (hub_done),
        .out_quotient  (hub_quotient)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            hub_ready <= 1'b0;
            hub_kh    <= {KH_W{1'b0}};
        end else if (hyp_ref_start && ref_ready) begin
            hub_ready <= 1'b0;
        end else if (hub_done) begin
            hub_ready <= 1'b1;
            hub_kh    <= hub_quotient;
        end
    end

    // Count the rows, and mask the lanes past COUNT in the returning row
    assign scn_count_up = cfg_count + ROUND_UP;
    assign scn_request = (ctl_state == CTL_SCAN) && (scn_requested != scn_rows)
                       && (hub_ready || (ctl_pass == 2'd1));
    assign scn_return = sto_fscan_valid && (scn_returned != scn_requested);
    assign scn_lanes       = (scn_returned < cfg_count[HEM_COUNT_W-1:LANE_BITS]) ? {LANES{1'b1}} :
                             (scn_returned == cfg_count[HEM_COUNT_W-1:LANE_BITS]) ?
                             ~({LANES{1'b1}} << cfg_count[LANE_BITS-1:0]) : {LANES{1'b0}};
    assign scn_finished = (ctl_state == CTL_SCAN) && (scn_summed == scn_rows) && !scn_clear;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            scn_rows      <= {ROWS_W{1'b0}};
            scn_requested <= {ROWS_W{1'b0}};
            scn_returned  <= {ROWS_W{1'b0}};
            scn_summed    <= {ROWS_W{1'b0}};
        end else if (scn_clear) begin
            scn_rows      <= scn_count_up[HEM_COUNT_W-1:LANE_BITS];
            scn_requested <= {ROWS_W{1'b0}};
            scn_returned  <= {ROWS_W{1'b0}};
            scn_summed    <= {ROWS_W{1'b0}};
        end else begin
            if (scn_request && sto_fscan_ready) begin
                scn_requested <= scn_requested + 1'b1;
            end
            if (scn_return) begin
                scn_returned <= scn_returned + 1'b1;
            end
            if (acc_valid[PAIRS+STATES]) begin
                scn_summed <= scn_summed + 1'b1;
            end
        end
    end

    assign ref_scan_valid = scn_request;
    assign ref_scan_row   = scn_requested[ROW_W-1:0];

    // Judge and weight the entries of a row
    generate
        for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
            hem_refiner_lane u_lane (
                .clk         (clk),
                .rst_n       (rst_n),
                .in_valid    (scn_return),
                .in_use      (scn_lanes[gl]),
                .in_entry    (sto_fscan_data[gl*HEM_ENTRY_W+:HEM_ENTRY_W]),
                .cfg_vel     (est_vel),
                .cfg_unfold  (reg_unfold_en),
                .cfg_period  (cfg_period),
                .cfg_recip   (cfg_recip),
                .cfg_t4      (cfg_t4),
                .cfg_kh      (hub_kh),
                .cfg_huber_on(ctl_pass != 2'd1),
                .out_valid   (lan_valid[gl]),
                .out_inlier  (lan_inlier[gl]),
                .out_normal  (lan_normal[gl*PAIRS*TERM_W+:PAIRS*TERM_W]),
                .out_gradient(lan_gradient[gl*STATES*GRAD_W+:STATES*GRAD_W]),
                .out_square  (lan_square[gl*SQUARE_W+:SQUARE_W])
            );
        end

        // Sum inputs past the last lane are zero
        if (LANES < SUM_LANES) begin : g_unused_lanes
            assign lan_inlier[SUM_LANES-1:LANES] = {(SUM_LANES - LANES) {1'b0}};
            assign lan_square[SUM_LANES*SQUARE_W-1:LANES*SQUARE_W] =
                {((SUM_LANES - LANES) * SQUARE_W) {1'b0}};
        end
    endgenerate

    // Regroup the lane terms by pair and state
    always @(*) begin : p_regroup
        integer lane;
        integer index;
        lan_normal_by_pair    = {(PAIRS * SUM_LANES * TERM_W) {1'b0}};
        lan_gradient_by_state = {(STATES * SUM_LANES * GRAD_W) {1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            for (index = 0; index < PAIRS; index = index + 1) begin
                lan_normal_by_pair[(index*SUM_LANES+lane)*TERM_W+:TERM_W] =
                    lan_normal[(lane*PAIRS+index)*TERM_W+:TERM_W];
            end
            for (index = 0; index < STATES; index = index + 1) begin
                lan_gradient_by_state[(index*SUM_LANES+lane)*GRAD_W+:GRAD_W] =
                    lan_gradient[(lane*STATES+index)*GRAD_W+:GRAD_W];
            end
        end
    end

    // Sum the lanes and rows of a pass
    generate
        for (gp = 0; gp < PAIRS; gp = gp + 1) begin : g_normal
            hem_refiner_sum #(
                .IN_W  (TERM_W),
                .SIGNED(1),
                .ACC_W (ACC_W),
                .LANES (SUM_LANES)
            ) u_sum (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_clear (scn_clear),
                .in_valid (lan_valid[0]),
                .in_terms (lan_normal_by_pair[gp*SUM_LANES*TERM_W+:SUM_LANES*TERM_W]),
                .out_valid(acc_valid[gp]),
                .out_total(acc_normal[gp*ACC_W+:ACC_W])
            );
        end

        for (gs = 0; gs < STATES; gs = gs + 1) begin : g_gradient
            hem_refiner_sum #(
                .IN_W  (GRAD_W),
                .SIGNED(1),
                .ACC_W (GACC_W),
                .LANES (SUM_LANES)
            ) u_sum (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_clear (scn_clear),
                .in_valid (lan_valid[0]),
                .in_terms (lan_gradient_by_state[gs*SUM_LANES*GRAD_W+:SUM_LANES*GRAD_W]),
                .out_valid(acc_valid[PAIRS+gs]),
                .out_total(acc_gradient[gs*GACC_W+:GACC_W])
            );

            // Cut the exact sum to 2^-14 m/s for the solve
            assign acc_gradient_solve[gs*ACC_W+:ACC_W] =
                acc_gradient[gs*GACC_W+HEM_REF_GRAD_BITS+:ACC_W];
        end
    endgenerate

    hem_refiner_sum #(
        .IN_W  (SQUARE_W),
        .SIGNED(0),
        .ACC_W (ACC_W),
        .LANES (SUM_LANES)
    ) u_square_sum (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_clear (scn_clear),
        .in_valid (lan_valid[0]),
        .in_terms (lan_square),
        .out_valid(acc_valid[PAIRS+STATES+1]),
        .out_total(acc_square)
    );

    hem_refiner_sum #(
        .IN_W  (1),
        .SIGNED(0),
        .ACC_W (HEM_COUNT_W),
        .LANES (SUM_LANES)
    ) u_inlier_sum (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_clear (scn_clear),
        .in_valid (lan_valid[0]),
        .in_terms (lan_inlier),
        .out_valid(acc_valid[PAIRS+STATES]),
        .out_total(acc_inliers)
    );

    // Sequence the three passes
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctl_state <= CTL_IDLE;
            ctl_pass  <= 2'd1;
            cfg_run   <= 1'b0;
            cfg_3d    <= 1'b0;
            scn_clear <= 1'b0;
            sol_start <= 1'b0;
        end else begin
            scn_clear <= 1'b0;
            sol_start <= 1'b0;
            case (ctl_state)
                CTL_IDLE: begin
                    if (hyp_ref_start) begin
                        cfg_run  <= hyp_ref_run;
                        cfg_3d   <= hyp_ref_3d;
                        ctl_pass <= 2'd1;
                        if (hyp_ref_run) begin
                            ctl_state <= CTL_SCAN;
                            scn_clear <= 1'b1;
                        end else begin
                            ctl_state <= CTL_DONE;
                        end
                    end
                end

                // Scan every row, then wait for the last row total
                CTL_SCAN: begin
                    if (scn_finished) begin
                        ctl_state <= CTL_SOLVE;
                        sol_start <= 1'b1;
                    end
                end

                CTL_SOLVE: begin
                    if (sol_done) begin
                        if (ctl_pass == LAST_PASS) begin
                            ctl_state <= CTL_DONE;
                        end else begin
                            ctl_pass  <= ctl_pass + 1'b1;
                            ctl_state <= CTL_SCAN;
                            scn_clear <= 1'b1;
                        end
                    end
                end

                default: ctl_state <= CTL_IDLE;
            endcase
        end
    end

    // Register the results, zero for a sensor that is not refined
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_done    <= 1'b0;
            out_sensor  <= {HEM_SENSOR_W{1'b0}};
            out_refined <= 1'b0;
            out_usable  <= 1'b0;
            out_flags   <= {FLG_W{1'b0}};
            out_vel     <= {HEM_VEL3_W{1'b0}};
            out_inliers <= {HEM_COUNT_W{1'b0}};
            out_var     <= {HEM_VAR_W{1'b0}};
            out_fixed   <= {STATES{1'b0}};
            out_cov     <= {(PAIRS * FIX_W) {1'b0}};
            out_info    <= {(PAIRS * FLT_W) {1'b0}};
            out_infovec <= {(STATES * FLT_W) {1'b0}};
        end else begin
            out_done <= (ctl_state == CTL_DONE);
            if (ctl_state == CTL_DONE) begin
                out_sensor  <= cfg_sensor;
                out_refined <= cfg_run;
                out_usable  <= cfg_run && (acc_inliers >= reg_min_inliers);
                out_flags   <= {FLG_W{1'b0}};
                if (cfg_run) begin
                    out_flags[FLG_DEGENERATE]    <= est_degenerate;
                    out_flags[FLG_LOW_CONSENSUS] <= (acc_inliers < reg_min_inliers);
                end
                out_vel     <= cfg_run ? est_vel : {HEM_VEL3_W{1'b0}};
                out_inliers <= cfg_run ? acc_inliers : {HEM_COUNT_W{1'b0}};
                out_var     <= cfg_run ? est_var : {HEM_VAR_W{1'b0}};
                out_fixed   <= cfg_run ? est_held : {STATES{1'b0}};
                out_cov     <= cfg_run ? est_cov : {(PAIRS * FIX_W) {1'b0}};
                out_info    <= cfg_run ? est_info : {(PAIRS * FLT_W) {1'b0}};
                out_infovec <= cfg_run ? est_infovec : {(STATES * FLT_W) {1'b0}};
            end
        end
    end

    // Solve each pass and form the final products
    hem_refiner_solve u_solve (
        .clk           (clk),
        .rst_n         (rst_n),
        .reg_noise_var (reg_noise_var),
        .in_load       (hyp_ref_start && ref_ready),
        .in_vel        (hyp_ref_3d ? hyp_ref_vel : {{VEL_W{1'b0}}, hyp_ref_vel[2*VEL_W-1:0]}),
        .in_3d         (cfg_3d),
        .in_fallback   (cfg_fallback),
        .in_start      (sol_start),
        .in_last       (ctl_pass == LAST_PASS),
        .in_normal     (acc_normal),
        .in_gradient   (acc_gradient_solve),
        .in_square     (acc_square),
        .in_inliers    (acc_inliers),
        .out_done      (sol_done),
        .out_vel       (est_vel),
        .out_held      (est_held),
        .out_degenerate(est_degenerate),
        .out_var       (est_var),
        .out_info      (est_info),
        .out_infovec   (est_infovec),
        .out_cov       (est_cov)
    );

    // Outputs
    assign ref_ready   = (ctl_state == CTL_IDLE);
    assign ref_done    = out_done;
    assign ref_sensor  = out_sensor;
    assign ref_refined = out_refined;
    assign ref_usable  = out_usable;
    assign ref_flags   = out_flags;
    assign ref_vel     = out_vel;
    assign ref_inliers = out_inliers;
    assign ref_var     = out_var;
    assign ref_fixed   = out_fixed;
    assign ref_cov     = out_cov;
    assign ref_info    = out_info;
    assign ref_infovec = out_infovec;

endmodule
