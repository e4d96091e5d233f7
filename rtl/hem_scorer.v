// Consensus scorer

module hem_scorer (
    clk,
    rst_n,
    reg_inlier_thr,
    reg_unfold_en,
    reg_vunamb,
    frm_wrap_recip,
    hyp_batch_valid,
    hyp_batch_vel,
    hyp_batch_mask,
    hyp_batch_count,
    hyp_batch_sensor,
    scr_batch_ready,
    scr_scan_valid,
    scr_scan_row,
    sto_fscan_ready,
    sto_fscan_valid,
    sto_fscan_data,
    scr_res_valid,
    scr_res_cost,
    scr_res_inliers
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
    input wire reg_unfold_en;
    input wire [HEM_SENSORS*HEM_VU_W-1:0] reg_vunamb;
    input wire [HEM_SENSORS*HEM_WRAP_RECIP_W-1:0] frm_wrap_recip;
    input wire hyp_batch_valid;
    input wire [HEM_BATCH*HEM_VEL3_W-1:0] hyp_batch_vel;
    input wire [HEM_BATCH-1:0] hyp_batch_mask;
    input wire [HEM_COUNT_W-1:0] hyp_batch_count;
    input wire [HEM_SENSOR_W-1:0] hyp_batch_sensor;
    output wire scr_batch_ready;
    output wire scr_scan_valid;
    output wire [ROW_W-1:0] scr_scan_row;
    input wire sto_fscan_ready;
    input wire sto_fscan_valid;
    input wire [LANES*HEM_ENTRY_W-1:0] sto_fscan_data;
    output wire scr_res_valid;
    output wire [HEM_BATCH*HEM_COST_W-1:0] scr_res_cost;
    output wire [HEM_BATCH*HEM_COUNT_W-1:0] scr_res_inliers;

    localparam integer HYPS = HEM_BATCH;
    localparam integer PAIRS = LANES * HYPS;
    localparam integer TREE_PAIRS = HEM_LANES * HYPS;
    localparam [HEM_COUNT_W-1:0] ROUND_UP = {{(HEM_COUNT_W - LANE_BITS) {1'b0}}, {LANE_BITS{1'b1}}};
    localparam integer T4_W = HEM_THR_W + 2;
    localparam integer SQ_W = 2 * T4_W - HEM_COST_SHIFT;
    localparam integer TERM_W = SQ_W + HEM_WEIGHT_W;
    localparam integer WEIGHT_SPLIT = 18;
    localparam integer LOW_TERM_W = WEIGHT_SPLIT + HEM_WEIGHT_W;
    localparam integer HIGH_TERM_W = TERM_W - WEIGHT_SPLIT;
    localparam integer PERIOD_W = HEM_VU_W + 5;
    localparam integer SUM_W = TERM_W + 4;
    localparam integer ROWS_W = ROW_W + 1;
    localparam integer CTRL_W = 3 + HYPS;
    localparam integer LANE_TAG_W = HEM_WEIGHT_W + 1 + CTRL_W;
    localparam integer TREE_LAT = 4;
    localparam integer GROUP_LANES = 2;
    localparam integer GROUPS = LANES / GROUP_LANES;

    // Batch scan state
    reg                               scn_active;
    reg  [                 ROW_W-1:0] scn_row;
    reg  [                ROWS_W-1:0] scn_rows;
    reg  [           HEM_COUNT_W-1:0] scn_count;
    reg  [       HYPS*HEM_VEL3_W-1:0] scn_vel;
    reg  [                  HYPS-1:0] scn_mask;
    reg  [                  T4_W-1:0] scr_t4;

    wire                              scn_empty_batch;
    wire                              scn_issue;
    wire                              scn_step;
    wire                              scn_last;
    wire                              scn_take;
    wire [                ROWS_W-1:0] scn_batch_rows;
    // The low bits of the rounded count are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    wire [           HEM_COUNT_W-1:0] scn_count_up;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [                 LANES-1:0] scn_lanes;
    reg  [              HEM_VU_W-1:0] scn_vu_pick;
    reg  [      HEM_WRAP_RECIP_W-1:0] scn_recip_pick;

    // Return context, two cycles behind the request, and the lane inputs
    reg                               ctx_valid_d1;
    reg                               ctx_valid_d2;
    reg                               ctx_valid_d3;
    reg  [                CTRL_W-1:0] ctx_ctrl_d1;
    reg  [                CTRL_W-1:0] ctx_ctrl_d2;
    reg  [                CTRL_W-1:0] ctx_ctrl_d3;
    reg  [                 LANES-1:0] ctx_lanes_d1;
    reg  [                 LANES-1:0] ctx_lanes_d2;
    reg  [       HYPS*HEM_VEL3_W-1:0] ctx_vel_d1;
    reg  [       HYPS*HEM_VEL3_W-1:0] ctx_vel_d2;
    wire [       HYPS*HEM_VEL3_W-1:0] ctx_vel_group    [  0:GROUPS-1];
    wire [              PERIOD_W-1:0] ctx_period_group [  0:GROUPS-1];
    wire [      HEM_WRAP_RECIP_W-1:0] ctx_recip_group  [  0:GROUPS-1];

    // Residual lane outputs
    // Only the first hypothesis column carries the lane tag, so the tag outputs
    // of the other columns stay open.
    wire [      LANES*LANE_TAG_W-1:0] lane_tag;
    wire [                 PAIRS-1:0] lane_tag_unused;
    wire [       PAIRS*HEM_RES_W-1:0] lane_residual;
    // Only lane 0 carries the row control, so the other valid outputs stay open
    /* verilator lint_off UNUSEDSIGNAL */
    wire [                 PAIRS-1:0] lane_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    // The cost needs only the in-range flag of the wrap, not its index
    /* verilator lint_off UNUSEDSIGNAL */
    wire [              PAIRS*12-1:0] lane_unfold;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [                 PAIRS-1:0] lane_in_range;

    // Cost pipeline
    reg  [            PAIRS*T4_W-1:0] cst_a_s1;
    reg  [                 PAIRS-1:0] cst_inlier_s1;
    reg  [    LANES*HEM_WEIGHT_W-1:0] cst_weight_s1;
    reg  [          PAIRS*2*T4_W-1:0] cst_sq_s2;
    // One weight copy per pair, kept apart so that each loads two multipliers
    (* keep = "true" *)reg  [    PAIRS*HEM_WEIGHT_W-1:0] cst_weight_s2;
    reg  [                 PAIRS-1:0] cst_inlier_s2;
    // The tree always has HEM_LANES inputs
    reg  [ TREE_PAIRS*LOW_TERM_W-1:0] cst_low_s3;
    reg  [TREE_PAIRS*HIGH_TERM_W-1:0] cst_high_s3;
    reg  [            TREE_PAIRS-1:0] cst_inlier_s3;
    reg  [                       2:0] cst_valid;
    reg  [                CTRL_W-1:0] cst_ctrl_s1;
    reg  [                CTRL_W-1:0] cst_ctrl_s2;
    reg  [                CTRL_W-1:0] cst_ctrl_s3;

    // Reduction trees
    wire [     HYPS*8*(TERM_W+1)-1:0] tre_add_t1;
    wire [     HYPS*4*(TERM_W+2)-1:0] tre_add_t2;
    wire [     HYPS*2*(TERM_W+3)-1:0] tre_add_t3;
    wire [            HYPS*SUM_W-1:0] tre_add_t4;
    reg  [     HYPS*8*(TERM_W+1)-1:0] tre_sum_t1;
    reg  [     HYPS*4*(TERM_W+2)-1:0] tre_sum_t2;
    reg  [     HYPS*2*(TERM_W+3)-1:0] tre_sum_t3;
    reg  [            HYPS*SUM_W-1:0] tre_sum_t4;
    reg  [              HYPS*8*2-1:0] tre_cnt_t1;
    reg  [              HYPS*4*3-1:0] tre_cnt_t2;
    reg  [              HYPS*2*4-1:0] tre_cnt_t3;
    reg  [                HYPS*5-1:0] tre_cnt_t4;
    reg  [              TREE_LAT-1:0] tre_valid;
    reg  [                CTRL_W-1:0] tre_ctrl         [0:TREE_LAT-1];

    // Accumulators and results
    reg  [       HYPS*HEM_COST_W-1:0] acc_cost;
    reg  [      HYPS*HEM_COUNT_W-1:0] acc_inliers;
    wire [       HYPS*HEM_COST_W-1:0] acc_cost_sum;
    wire [       HYPS*HEM_COST_W-1:0] acc_cost_next;
    reg  [      HYPS*HEM_COUNT_W-1:0] acc_inliers_sum;
    reg  [      HYPS*HEM_COUNT_W-1:0] acc_inliers_next;
    reg                               res_valid;
    reg  [       HYPS*HEM_COST_W-1:0] res_cost;
    reg  [      HYPS*HEM_COUNT_W-1:0] res_inliers;

    genvar gl;
    genvar gh;
    genvar gg;

    // Pick the wrap constants of the batch sensor, zero past the last sensor
    always @(*) begin : p_sensor
        integer sensor;
        scn_vu_pick    = {HEM_VU_W{1'b0}};
        scn_recip_pick = {HEM_WRAP_RECIP_W{1'b0}};
        for (sensor = 0; sensor < HEM_SENSORS; sensor = sensor + 1) begin
            if (hyp_batch_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                scn_vu_pick    = reg_vunamb[sensor*HEM_VU_W+:HEM_VU_W];
                scn_recip_pick = frm_wrap_recip[sensor*HEM_WRAP_RECIP_W+:HEM_WRAP_RECIP_W];
            end
        end
    end

    // Rows of a batch and valid lanes of the current row
    assign scn_count_up = hyp_batch_count + ROUND_UP;
    assign scn_batch_rows = scn_count_up[HEM_COUNT_W-1:LANE_BITS];
    assign scn_lanes       = ({1'b0, scn_row} < scn_count[HEM_COUNT_W-1:LANE_BITS]) ? {LANES{1'b1}} :
                             ({1'b0, scn_row} == scn_count[HEM_COUNT_W-1:LANE_BITS]) ?
                             ~({LANES{1'b1}} << scn_count[LANE_BITS-1:0]) : {LANES{1'b0}};
    assign scn_empty_batch = (scn_rows == {ROWS_W{1'b0}});

    // Request a row, or pass a count-0 batch through without a request
    assign scn_issue = scn_active && !scn_empty_batch;
    assign scn_step = scn_active && (scn_empty_batch || sto_fscan_ready);
    assign scn_last = scn_empty_batch || ({1'b0, scn_row} == scn_rows - 1'b1);
    assign scn_take = hyp_batch_valid && scr_batch_ready;
    assign scr_batch_ready = !scn_active || (scn_step && scn_last);
    assign scr_scan_valid = scn_issue;
    assign scr_scan_row = scn_row;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            scn_active <= 1'b0;
            scn_row    <= {ROW_W{1'b0}};
            scn_rows   <= {ROWS_W{1'b0}};
            scn_count  <= {HEM_COUNT_W{1'b0}};
            scn_mask   <= {HYPS{1'b0}};
        end else begin
            if (scn_take) begin
                scn_active <= 1'b1;
                scn_row    <= {ROW_W{1'b0}};
                scn_rows   <= scn_batch_rows;
                scn_count  <= hyp_batch_count;
                scn_mask   <= hyp_batch_mask;
            end else if (scn_step) begin
                if (scn_last) begin
                    scn_active <= 1'b0;
                end
                scn_row <= scn_row + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        scr_t4 <= {reg_inlier_thr, 2'b00};
        if (scn_take) begin
            scn_vel <= hyp_batch_vel;
        end
    end

    // Carry the row context to the return cycle
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ctx_valid_d1 <= 1'b0;
            ctx_valid_d2 <= 1'b0;
            ctx_valid_d3 <= 1'b0;
            ctx_ctrl_d1  <= {CTRL_W{1'b0}};
            ctx_ctrl_d2  <= {CTRL_W{1'b0}};
            ctx_ctrl_d3  <= {CTRL_W{1'b0}};
            ctx_lanes_d1 <= {LANES{1'b0}};
            ctx_lanes_d2 <= {LANES{1'b0}};
        end else begin
            ctx_valid_d1 <= scn_step;
            ctx_valid_d2 <= ctx_valid_d1;
            ctx_valid_d3 <= ctx_valid_d2;
            ctx_ctrl_d1  <= {scn_row == {ROW_W{1'b0}}, scn_last, scn_empty_batch, scn_mask};
            ctx_ctrl_d2  <= ctx_ctrl_d1;
            ctx_ctrl_d3  <= ctx_ctrl_d2;
            ctx_lanes_d1 <= scn_empty_batch ? {LANES{1'b0}} : scn_lanes;
            ctx_lanes_d2 <= ctx_lanes_d1;
        end
    end

    always @(posedge clk) begin
        if (scn_step) begin
            ctx_vel_d1 <= scn_vel;
        end
        if (ctx_valid_d1) begin
            ctx_vel_d2 <= ctx_vel_d1;
        end
    end

    // Batch velocities and wrap constants, one copy per group of two lanes
    // Keep these copies apart and never merge them, because a single register
    // would load the multipliers and wrap adders of all 16 lanes.
    generate
        for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group
            (* keep = "true" *) reg [HYPS*HEM_VEL3_W-1:0] ctx_vel_d3;
            (* keep = "true" *) reg [PERIOD_W-1:0] scr_period;
            (* keep = "true" *) reg [HEM_WRAP_RECIP_W-1:0] scr_recip;

            always @(posedge clk) begin
                if (ctx_valid_d2) begin
                    ctx_vel_d3 <= ctx_vel_d2;
                end
                if (scn_take) begin
                    scr_period <= {2'b00, scn_vu_pick, 3'b000};
                    scr_recip  <= scn_recip_pick;
                end
            end

            assign ctx_vel_group[gg]    = ctx_vel_d3;
            assign ctx_period_group[gg] = scr_period;
            assign ctx_recip_group[gg]  = scr_recip;
        end
    endgenerate

    // Residual lanes, one per entry and hypothesis
    generate
        for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
            wire [    HEM_ENTRY_W-1:0] entry;
            wire                       use_entry;
            wire [     LANE_TAG_W-1:0] tag_in;
            wire [HYPS*HEM_VEL3_W-1:0] lane_vel;
            reg  [  HEM_DOPPLER_W-1:0] ctx_doppler_d3;
            reg                        ctx_use_d3;
            reg  [   HEM_WEIGHT_W-1:0] ctx_weight_d3;

            assign entry = sto_fscan_data[gl*HEM_ENTRY_W+:HEM_ENTRY_W];
            assign use_entry = ctx_lanes_d2[gl] && sto_fscan_valid && entry[ENT_ACCEPTED_BIT];

            // Register the entry in front of the multipliers
            always @(posedge clk) begin
                if (sto_fscan_valid) begin
                    ctx_doppler_d3 <= entry[ENT_DOPPLER_MSB:ENT_DOPPLER_LSB];
                end
                if (ctx_valid_d2) begin
                    ctx_use_d3 <= use_entry;
                    ctx_weight_d3 <= use_entry ? entry[ENT_WEIGHT_MSB:ENT_WEIGHT_LSB] :
                                                 {HEM_WEIGHT_W{1'b0}};
                end
            end

            assign tag_in   = {ctx_ctrl_d3, ctx_use_d3, ctx_weight_d3};
            assign lane_vel = ctx_vel_group[gl/GROUP_LANES];

            for (gh = 0; gh < HYPS; gh = gh + 1) begin : g_hyp
                localparam integer PAIR = gl * HYPS + gh;
                localparam integer VEL_BASE = gh * HEM_VEL3_W;

                // Give each hypothesis its own copy of the cosines and never
                // merge the copies, because one register would load the
                // multipliers of all four hypotheses.
                (* keep = "true" *)reg [HEM_COS_W-1:0] ctx_ux_d3;
                (* keep = "true" *)reg [HEM_COS_W-1:0] ctx_uy_d3;
                (* keep = "true" *)reg [HEM_COS_W-1:0] ctx_uz_d3;

                always @(posedge clk) begin
                    if (sto_fscan_valid) begin
                        ctx_ux_d3 <= entry[ENT_UX_MSB:ENT_UX_LSB];
                        ctx_uy_d3 <= entry[ENT_UY_MSB:ENT_UY_LSB];
                        ctx_uz_d3 <= entry[ENT_UZ_MSB:ENT_UZ_LSB];
                    end
                end

                if (gh == 0) begin : g_tagged
                    hem_residual #(
                        .TAG_W(LANE_TAG_W)
                    ) u_residual (
                        .clk         (clk),
                        .rst_n       (rst_n),
                        .in_valid    (ctx_valid_d3),
                        .in_tag      (tag_in),
                        .in_ux       (ctx_ux_d3),
                        .in_uy       (ctx_uy_d3),
                        .in_uz       (ctx_uz_d3),
                        .in_doppler  (ctx_doppler_d3),
                        .in_vx       (lane_vel[VEL_BASE+:HEM_VEL_W]),
                        .in_vy       (lane_vel[VEL_BASE+HEM_VEL_W+:HEM_VEL_W]),
                        .in_vz       (lane_vel[VEL_BASE+2*HEM_VEL_W+:HEM_VEL_W]),
                        .in_unfold   (reg_unfold_en),
                        .in_period   (ctx_period_group[gl/GROUP_LANES]),
                        .in_recip    (ctx_recip_group[gl/GROUP_LANES]),
                        .out_valid   (lane_valid[PAIR]),
                        .out_tag     (lane_tag[gl*LANE_TAG_W+:LANE_TAG_W]),
                        .out_residual(lane_residual[PAIR*HEM_RES_W+:HEM_RES_W]),
                        .out_unfold  (lane_unfold[PAIR*12+:12]),
                        .out_in_range(lane_in_range[PAIR]),
                        // slang lint_off empty-output-connection
                        /* verilator lint_off PINCONNECTEMPTY */
                        .out_fine    ()
                        /* verilator lint_on PINCONNECTEMPTY */
                        // slang lint_on empty-output-connection
                    );
                    assign lane_tag_unused[PAIR] = 1'b0;
                end else begin : g_plain
                    hem_residual #(
                        .TAG_W(1)
                    ) u_residual (
                        .clk         (clk),
                        .rst_n       (rst_n),
                        .in_valid    (ctx_valid_d3),
                        .in_tag      (1'b0),
                        .in_ux       (ctx_ux_d3),
                        .in_uy       (ctx_uy_d3),
                        .in_uz       (ctx_uz_d3),
                        .in_doppler  (ctx_doppler_d3),
                        .in_vx       (lane_vel[VEL_BASE+:HEM_VEL_W]),
                        .in_vy       (lane_vel[VEL_BASE+HEM_VEL_W+:HEM_VEL_W]),
                        .in_vz       (lane_vel[VEL_BASE+2*HEM_VEL_W+:HEM_VEL_W]),
                        .in_unfold   (reg_unfold_en),
                        .in_period   (ctx_period_group[gl/GROUP_LANES]),
                        .in_recip    (ctx_recip_group[gl/GROUP_LANES]),
                        .out_valid   (lane_valid[PAIR]),
                        .out_tag     (lane_tag_unused[PAIR]),
                        .out_residual(lane_residual[PAIR*HEM_RES_W+:HEM_RES_W]),
                        .out_unfold  (lane_unfold[PAIR*12+:12]),
                        .out_in_range(lane_in_range[PAIR]),
                        // slang lint_off empty-output-connection
                        /* verilator lint_off PINCONNECTEMPTY */
                        .out_fine    ()
                        /* verilator lint_on PINCONNECTEMPTY */
                        // slang lint_on empty-output-connection
                    );
                end
            end
        end
    endgenerate

    // Stage 1: clipped magnitude and inlier test
    always @(posedge clk) begin : p_clip
        integer                 idx;
        integer                 hyp;
        integer                 lane;
        reg     [HEM_RES_W-1:0] residual;
        reg     [     T4_W-1:0] magnitude;
        reg                     in_window;
        reg                     use_entry;
        reg     [   CTRL_W-1:0] ctrl;
        ctrl = lane_tag[CTRL_W+HEM_WEIGHT_W:HEM_WEIGHT_W+1];
        if (lane_valid[0]) begin
            cst_ctrl_s1 <= ctrl;
            for (lane = 0; lane < LANES; lane = lane + 1) begin
                cst_weight_s1[lane*HEM_WEIGHT_W+:HEM_WEIGHT_W] <=
                    lane_tag[lane*LANE_TAG_W+:HEM_WEIGHT_W];
                for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                    idx = lane * HYPS + hyp;
                    residual = lane_residual[idx*HEM_RES_W+:HEM_RES_W];
                    magnitude = residual[HEM_RES_W-1] ? -residual[T4_W-1:0] : residual[T4_W-1:0];
                    in_window = ($signed(residual) <= $signed({{(HEM_RES_W - T4_W) {1'b0}}, scr_t4})
                        ) && ($signed(residual) >= -$signed({{(HEM_RES_W - T4_W) {1'b0}}, scr_t4}));
                    use_entry = lane_tag[lane*LANE_TAG_W+HEM_WEIGHT_W] && ctrl[hyp];
                    cst_inlier_s1[idx] <= use_entry && in_window && lane_in_range[idx];
                    if (!use_entry) begin
                        cst_a_s1[idx*T4_W+:T4_W] <= {T4_W{1'b0}};
                    end else if (in_window && lane_in_range[idx]) begin
                        cst_a_s1[idx*T4_W+:T4_W] <= magnitude;
                    end else begin
                        cst_a_s1[idx*T4_W+:T4_W] <= scr_t4;
                    end
                end
            end
        end
    end

    // Stage 2: square
    always @(posedge clk) begin : p_square
        integer idx;
        if (cst_valid[0]) begin
            cst_ctrl_s2   <= cst_ctrl_s1;
            cst_inlier_s2 <= cst_inlier_s1;
            for (idx = 0; idx < PAIRS; idx = idx + 1) begin
                cst_sq_s2[idx*2*T4_W+:2*T4_W] <= cst_a_s1[idx*T4_W+:T4_W] * cst_a_s1[idx*T4_W+:T4_W];
                cst_weight_s2[idx*HEM_WEIGHT_W+:HEM_WEIGHT_W] <=
                    cst_weight_s1[(idx/HYPS)*HEM_WEIGHT_W+:HEM_WEIGHT_W];
            end
        end
    end

    // Stage 3: weight the scaled square in two parts split at bit 18
    always @(posedge clk) begin : p_weight
        integer                    idx;
        integer                    hyp;
        integer                    lane;
        reg     [        SQ_W-1:0] scaled;
        reg     [HEM_WEIGHT_W-1:0] weight;
        if (cst_valid[1]) begin
            // Tree inputs past the last lane add zero
            if (PAIRS < TREE_PAIRS) begin
                cst_low_s3    <= {(TREE_PAIRS * LOW_TERM_W) {1'b0}};
                cst_high_s3   <= {(TREE_PAIRS * HIGH_TERM_W) {1'b0}};
                cst_inlier_s3 <= {TREE_PAIRS{1'b0}};
            end
            cst_ctrl_s3 <= cst_ctrl_s2;
            cst_inlier_s3[PAIRS-1:0] <= cst_inlier_s2;
            for (lane = 0; lane < LANES; lane = lane + 1) begin
                for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                    idx = lane * HYPS + hyp;
                    weight = cst_weight_s2[idx*HEM_WEIGHT_W+:HEM_WEIGHT_W];
                    scaled = cst_sq_s2[idx*2*T4_W+HEM_COST_SHIFT+:SQ_W];
                    cst_low_s3[idx*LOW_TERM_W+:LOW_TERM_W] <=
                        scaled[WEIGHT_SPLIT-1:0] * {{(WEIGHT_SPLIT - HEM_WEIGHT_W) {1'b0}}, weight};
                    cst_high_s3[idx*HIGH_TERM_W+:HIGH_TERM_W] <=
                        {{(HIGH_TERM_W - SQ_W + WEIGHT_SPLIT) {1'b0}}, scaled[SQ_W-1:WEIGHT_SPLIT]}
                        * {{(HIGH_TERM_W - HEM_WEIGHT_W) {1'b0}}, weight};
                end
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cst_valid <= 3'b000;
            tre_valid <= {TREE_LAT{1'b0}};
        end else begin
            cst_valid <= {cst_valid[1:0], lane_valid[0]};
            tre_valid <= {tre_valid[TREE_LAT-2:0], cst_valid[2]};
        end
    end

    // Reduction tree adders, each split carry-select
    generate
        for (gh = 0; gh < HYPS; gh = gh + 1) begin : g_tree
            // Add the two parts of both weighted terms of a lane pair
            for (gl = 0; gl < 8; gl = gl + 1) begin : g_level1
                localparam integer FIRST = (2 * gl) * HYPS + gh;
                localparam integer SECOND = (2 * gl + 1) * HYPS + gh;
                wire [2*(TERM_W+1)-1:0] first_cs;
                wire [2*(TERM_W+1)-1:0] second_cs;

                hem_csa #(
                    .WIDTH(TERM_W + 1)
                ) u_cs_first (
                    .a({
                        {(TERM_W + 1 - LOW_TERM_W) {1'b0}}, cst_low_s3[FIRST*LOW_TERM_W+:LOW_TERM_W]
                    }),
                    .b({
                        {(TERM_W + 1 - LOW_TERM_W) {1'b0}},
                        cst_low_s3[SECOND*LOW_TERM_W+:LOW_TERM_W]
                    }),
                    .c({1'b0, cst_high_s3[FIRST*HIGH_TERM_W+:HIGH_TERM_W], {WEIGHT_SPLIT{1'b0}}}),
                    .sum(first_cs[TERM_W:0]),
                    .carry(first_cs[2*TERM_W+1:TERM_W+1])
                );

                hem_csa #(
                    .WIDTH(TERM_W + 1)
                ) u_cs_second (
                    .a(first_cs[TERM_W:0]),
                    .b(first_cs[2*TERM_W+1:TERM_W+1]),
                    .c({1'b0, cst_high_s3[SECOND*HIGH_TERM_W+:HIGH_TERM_W], {WEIGHT_SPLIT{1'b0}}}),
                    .sum(second_cs[TERM_W:0]),
                    .carry(second_cs[2*TERM_W+1:TERM_W+1])
                );

                hem_add_cs #(
                    .WIDTH(TERM_W + 1),
                    .SPLIT((TERM_W + 1) / 2)
                ) u_add (
                    .a  (second_cs[TERM_W:0]),
                    .b  (second_cs[2*TERM_W+1:TERM_W+1]),
                    .sum(tre_add_t1[(gh*8+gl)*(TERM_W+1)+:TERM_W+1])
                );
            end

            for (gl = 0; gl < 4; gl = gl + 1) begin : g_level2
                hem_add_cs #(
                    .WIDTH(TERM_W + 2),
                    .SPLIT((TERM_W + 2) / 2)
                ) u_add (
                    .a  ({1'b0, tre_sum_t1[(gh*8+2*gl)*(TERM_W+1)+:TERM_W+1]}),
                    .b  ({1'b0, tre_sum_t1[(gh*8+2*gl+1)*(TERM_W+1)+:TERM_W+1]}),
                    .sum(tre_add_t2[(gh*4+gl)*(TERM_W+2)+:TERM_W+2])
                );
            end

            for (gl = 0; gl < 2; gl = gl + 1) begin : g_level3
                hem_add_cs #(
                    .WIDTH(TERM_W + 3),
                    .SPLIT((TERM_W + 3) / 2)
                ) u_add (
                    .a  ({1'b0, tre_sum_t2[(gh*4+2*gl)*(TERM_W+2)+:TERM_W+2]}),
                    .b  ({1'b0, tre_sum_t2[(gh*4+2*gl+1)*(TERM_W+2)+:TERM_W+2]}),
                    .sum(tre_add_t3[(gh*2+gl)*(TERM_W+3)+:TERM_W+3])
                );
            end

            hem_add_cs #(
                .WIDTH(SUM_W),
                .SPLIT(SUM_W / 2)
            ) u_add_level4 (
                .a  ({1'b0, tre_sum_t3[(gh*2)*(TERM_W+3)+:TERM_W+3]}),
                .b  ({1'b0, tre_sum_t3[(gh*2+1)*(TERM_W+3)+:TERM_W+3]}),
                .sum(tre_add_t4[gh*SUM_W+:SUM_W])
            );
        end
    endgenerate

    // Tree level 1: lane pairs
    always @(posedge clk) begin : p_tree1
        integer hyp;
        integer lane;
        if (cst_valid[2]) begin
            tre_ctrl[0] <= cst_ctrl_s3;
            tre_sum_t1  <= tre_add_t1;
            for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                for (lane = 0; lane < 8; lane = lane + 1) begin
                    tre_cnt_t1[(hyp*8+lane)*2+:2] <=
                        cst_inlier_s3[(2*lane)*HYPS+hyp] + cst_inlier_s3[(2*lane+1)*HYPS+hyp];
                end
            end
        end
    end

    // Tree level 2
    always @(posedge clk) begin : p_tree2
        integer hyp;
        integer lane;
        if (tre_valid[0]) begin
            tre_ctrl[1] <= tre_ctrl[0];
            tre_sum_t2  <= tre_add_t2;
            for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                for (lane = 0; lane < 4; lane = lane + 1) begin
                    tre_cnt_t2[(hyp*4+lane)*3+:3] <=
                        tre_cnt_t1[(hyp*8+2*lane)*2+:2] + tre_cnt_t1[(hyp*8+2*lane+1)*2+:2];
                end
            end
        end
    end

    // Tree level 3
    always @(posedge clk) begin : p_tree3
        integer hyp;
        integer lane;
        if (tre_valid[1]) begin
            tre_ctrl[2] <= tre_ctrl[1];
            tre_sum_t3  <= tre_add_t3;
            for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                for (lane = 0; lane < 2; lane = lane + 1) begin
                    tre_cnt_t3[(hyp*2+lane)*4+:4] <=
                        tre_cnt_t2[(hyp*4+2*lane)*3+:3] + tre_cnt_t2[(hyp*4+2*lane+1)*3+:3];
                end
            end
        end
    end

    // Tree level 4: row totals
    always @(posedge clk) begin : p_tree4
        integer hyp;
        if (tre_valid[2]) begin
            tre_ctrl[3] <= tre_ctrl[2];
            tre_sum_t4  <= tre_add_t4;
            for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                tre_cnt_t4[hyp*5+:5] <= tre_cnt_t3[(hyp*2)*4+:4] + tre_cnt_t3[(hyp*2+1)*4+:4];
            end
        end
    end

    // Accumulate rows, restarting at the first row of a batch
    // The restart picks the row total after the adder, so the first-row flag,
    // which loads every accumulator bit, stays off the carry path.
    generate
        for (gh = 0; gh < HYPS; gh = gh + 1) begin : g_acc
            hem_add_cs #(
                .WIDTH(HEM_COST_W),
                .SPLIT(HEM_COST_W / 2)
            ) u_add_cost (
                .a  (acc_cost[gh*HEM_COST_W+:HEM_COST_W]),
                .b  ({{(HEM_COST_W - SUM_W) {1'b0}}, tre_sum_t4[gh*SUM_W+:SUM_W]}),
                .sum(acc_cost_sum[gh*HEM_COST_W+:HEM_COST_W])
            );

            assign acc_cost_next[gh*HEM_COST_W+:HEM_COST_W] = tre_ctrl[3][CTRL_W-1] ?
                {{(HEM_COST_W - SUM_W) {1'b0}}, tre_sum_t4[gh*SUM_W+:SUM_W]} :
                acc_cost_sum[gh*HEM_COST_W+:HEM_COST_W];
        end
    endgenerate

    always @(*) begin : p_inliers
        integer hyp;
        for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
            acc_inliers_sum[hyp*HEM_COUNT_W+:HEM_COUNT_W] =
                acc_inliers[hyp*HEM_COUNT_W+:HEM_COUNT_W] + {{(HEM_COUNT_W - 5) {1'b0}}, tre_cnt_t4[hyp*5+:5]};
            acc_inliers_next[hyp*HEM_COUNT_W+:HEM_COUNT_W] = tre_ctrl[3][CTRL_W-1] ?
                {{(HEM_COUNT_W - 5) {1'b0}}, tre_cnt_t4[hyp*5+:5]} :
                acc_inliers_sum[hyp*HEM_COUNT_W+:HEM_COUNT_W];
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            res_valid <= 1'b0;
        end else begin
            res_valid <= tre_valid[TREE_LAT-1] && tre_ctrl[3][CTRL_W-2];
        end
    end

    always @(posedge clk) begin
        if (tre_valid[TREE_LAT-1]) begin
            acc_cost    <= acc_cost_next;
            acc_inliers <= acc_inliers_next;
            if (tre_ctrl[3][CTRL_W-2]) begin
                res_cost    <= acc_cost_next;
                res_inliers <= acc_inliers_next;
            end
        end
    end

    assign scr_res_valid   = res_valid;
    assign scr_res_cost    = res_cost;
    assign scr_res_inliers = res_inliers;

endmodule
