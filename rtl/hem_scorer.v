// Consensus scorer

module hem_scorer (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  13:0] reg_inlier_thr,
    input  wire          reg_unfold_en,
    input  wire [  95:0] reg_vunamb,
    input  wire [ 167:0] frm_wrap_recip,
    input  wire          hyp_batch_valid,
    input  wire [ 239:0] hyp_batch_vel,
    input  wire [   3:0] hyp_batch_mask,
    input  wire [  12:0] hyp_batch_count,
    input  wire [   2:0] hyp_batch_sensor,
    output wire          scr_batch_ready,
    output wire          scr_scan_valid,
    output wire [   7:0] scr_scan_row,
    input  wire          sto_fscan_ready,
    input  wire          sto_fscan_valid,
    input  wire [1263:0] sto_fscan_data,
    output wire          scr_res_valid,
    output wire [ 191:0] scr_res_cost,
    output wire [  51:0] scr_res_inliers
);

    `include "hem_params.vh"
    `include "hem_formats.vh"

    localparam integer LANES = HEM_LANES;
    localparam integer HYPS = HEM_BATCH;
    localparam integer PAIRS = LANES * HYPS;
    localparam integer T4_W = HEM_THR_W + 2;
    localparam integer SQ_W = 2 * T4_W - HEM_COST_SHIFT;
    localparam integer TERM_W = SQ_W + HEM_WEIGHT_W;
    localparam integer SUM_W = TERM_W + 4;
    localparam integer ROWS_W = HEM_ROW_W + 1;
    localparam integer CTRL_W = 3 + HYPS;
    localparam integer LANE_TAG_W = HEM_WEIGHT_W + 1 + CTRL_W;
    localparam integer TREE_LAT = 4;
    localparam integer GROUP_LANES = 4;
    localparam integer GROUPS = LANES / GROUP_LANES;

    // Batch scan state
    reg                           scn_active;
    reg  [         HEM_ROW_W-1:0] scn_row;
    reg  [            ROWS_W-1:0] scn_rows;
    reg  [       HEM_COUNT_W-1:0] scn_count;
    reg  [   HYPS*HEM_VEL3_W-1:0] scn_vel;
    reg  [              HYPS-1:0] scn_mask;
    reg  [                  20:0] scr_period;
    reg  [  HEM_WRAP_RECIP_W-1:0] scr_recip;
    reg  [              T4_W-1:0] scr_t4;

    wire                          scn_empty_batch;
    wire                          scn_issue;
    wire                          scn_step;
    wire                          scn_last;
    wire                          scn_take;
    wire [            ROWS_W-1:0] scn_batch_rows;
    // The low bits of the rounded count are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    wire [       HEM_COUNT_W-1:0] scn_count_up;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [             LANES-1:0] scn_lanes;
    reg  [          HEM_VU_W-1:0] scn_vu_pick;
    reg  [  HEM_WRAP_RECIP_W-1:0] scn_recip_pick;

    // Return context, two cycles behind the request, and the lane inputs
    reg                           ctx_valid_d1;
    reg                           ctx_valid_d2;
    reg                           ctx_valid_d3;
    reg  [            CTRL_W-1:0] ctx_ctrl_d1;
    reg  [            CTRL_W-1:0] ctx_ctrl_d2;
    reg  [            CTRL_W-1:0] ctx_ctrl_d3;
    reg  [             LANES-1:0] ctx_lanes_d1;
    reg  [             LANES-1:0] ctx_lanes_d2;
    reg  [   HYPS*HEM_VEL3_W-1:0] ctx_vel_d1;
    reg  [   HYPS*HEM_VEL3_W-1:0] ctx_vel_d2;
    wire [   HYPS*HEM_VEL3_W-1:0] ctx_vel_group   [  0:GROUPS-1];

    // Residual lane outputs
    // Only the first hypothesis column carries the lane tag, and only lane 0
    // carries the row control, so the other tag and valid outputs stay open.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [             PAIRS-1:0] lane_valid;
    wire [  LANES*LANE_TAG_W-1:0] lane_tag;
    wire [             PAIRS-1:0] lane_tag_unused;
    wire [   PAIRS*HEM_RES_W-1:0] lane_residual;
    wire [          PAIRS*12-1:0] lane_unfold;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [             PAIRS-1:0] lane_in_range;

    // Cost pipeline
    reg  [        PAIRS*T4_W-1:0] cst_a_s1;
    reg  [             PAIRS-1:0] cst_inlier_s1;
    reg  [LANES*HEM_WEIGHT_W-1:0] cst_weight_s1;
    reg  [      PAIRS*2*T4_W-1:0] cst_sq_s2;
    reg  [LANES*HEM_WEIGHT_W-1:0] cst_weight_s2;
    reg  [             PAIRS-1:0] cst_inlier_s2;
    reg  [      PAIRS*TERM_W-1:0] cst_term_s3;
    reg  [             PAIRS-1:0] cst_inlier_s3;
    reg  [                   2:0] cst_valid;
    reg  [            CTRL_W-1:0] cst_ctrl_s1;
    reg  [            CTRL_W-1:0] cst_ctrl_s2;
    reg  [            CTRL_W-1:0] cst_ctrl_s3;

    // Reduction trees
    reg  [ HYPS*8*(TERM_W+1)-1:0] tre_sum_t1;
    reg  [ HYPS*4*(TERM_W+2)-1:0] tre_sum_t2;
    reg  [ HYPS*2*(TERM_W+3)-1:0] tre_sum_t3;
    reg  [        HYPS*SUM_W-1:0] tre_sum_t4;
    reg  [          HYPS*8*2-1:0] tre_cnt_t1;
    reg  [          HYPS*4*3-1:0] tre_cnt_t2;
    reg  [          HYPS*2*4-1:0] tre_cnt_t3;
    reg  [            HYPS*5-1:0] tre_cnt_t4;
    reg  [          TREE_LAT-1:0] tre_valid;
    reg  [            CTRL_W-1:0] tre_ctrl        [0:TREE_LAT-1];

    // Accumulators and results
    reg  [   HYPS*HEM_COST_W-1:0] acc_cost;
    reg  [  HYPS*HEM_COUNT_W-1:0] acc_inliers;
    wire [   HYPS*HEM_COST_W-1:0] acc_cost_sum;
    wire [   HYPS*HEM_COST_W-1:0] acc_cost_base;
    reg  [  HYPS*HEM_COUNT_W-1:0] acc_inliers_sum;
    reg                           res_valid;
    reg  [   HYPS*HEM_COST_W-1:0] res_cost;
    reg  [  HYPS*HEM_COUNT_W-1:0] res_inliers;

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
    assign scn_count_up = hyp_batch_count + 13'd15;
    assign scn_batch_rows = scn_count_up[HEM_COUNT_W-1:4];
    assign scn_lanes       = ({1'b0, scn_row} < scn_count[HEM_COUNT_W-1:4]) ? {LANES{1'b1}} :
                             ({1'b0, scn_row} == scn_count[HEM_COUNT_W-1:4]) ?
                             ~({LANES{1'b1}} << scn_count[3:0]) : {LANES{1'b0}};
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
            scn_row    <= {HEM_ROW_W{1'b0}};
            scn_rows   <= {ROWS_W{1'b0}};
            scn_count  <= {HEM_COUNT_W{1'b0}};
            scn_mask   <= {HYPS{1'b0}};
        end else begin
            if (scn_take) begin
                scn_active <= 1'b1;
                scn_row    <= {HEM_ROW_W{1'b0}};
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
            scn_vel    <= hyp_batch_vel;
            scr_period <= {2'b00, scn_vu_pick, 3'b000};
            scr_recip  <= scn_recip_pick;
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
            ctx_ctrl_d1  <= {scn_row == {HEM_ROW_W{1'b0}}, scn_last, scn_empty_batch, scn_mask};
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

    // Batch velocities for the lanes, one copy per group of four lanes
    // Keep these copies apart and never merge them, because a single register
    // would load the velocity multipliers of all 16 lanes.
    generate
        for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group
            (* keep = "true" *) reg [HYPS*HEM_VEL3_W-1:0] ctx_vel_d3;

            always @(posedge clk) begin
                if (ctx_valid_d2) begin
                    ctx_vel_d3 <= ctx_vel_d2;
                end
            end

            assign ctx_vel_group[gg] = ctx_vel_d3;
        end
    endgenerate

    // Residual lanes, one per entry and hypothesis
    generate
        for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
            wire [    HEM_ENTRY_W-1:0] entry;
            wire                       use_entry;
            wire [     LANE_TAG_W-1:0] tag_in;
            wire [HYPS*HEM_VEL3_W-1:0] lane_vel;
            reg  [      HEM_COS_W-1:0] ctx_ux_d3;
            reg  [      HEM_COS_W-1:0] ctx_uy_d3;
            reg  [      HEM_COS_W-1:0] ctx_uz_d3;
            reg  [  HEM_DOPPLER_W-1:0] ctx_doppler_d3;
            reg                        ctx_use_d3;
            reg  [   HEM_WEIGHT_W-1:0] ctx_weight_d3;

            assign entry = sto_fscan_data[gl*HEM_ENTRY_W+:HEM_ENTRY_W];
            assign use_entry = ctx_lanes_d2[gl] && sto_fscan_valid && entry[ENT_ACCEPTED_BIT];

            // Register the entry in front of the multipliers
            always @(posedge clk) begin
                if (sto_fscan_valid) begin
                    ctx_ux_d3      <= entry[ENT_UX_MSB:ENT_UX_LSB];
                    ctx_uy_d3      <= entry[ENT_UY_MSB:ENT_UY_LSB];
                    ctx_uz_d3      <= entry[ENT_UZ_MSB:ENT_UZ_LSB];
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
                        .in_period   (scr_period),
                        .in_recip    (scr_recip),
                        .out_valid   (lane_valid[PAIR]),
                        .out_tag     (lane_tag[gl*LANE_TAG_W+:LANE_TAG_W]),
                        .out_residual(lane_residual[PAIR*HEM_RES_W+:HEM_RES_W]),
                        .out_unfold  (lane_unfold[PAIR*12+:12]),
                        .out_in_range(lane_in_range[PAIR])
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
                        .in_period   (scr_period),
                        .in_recip    (scr_recip),
                        .out_valid   (lane_valid[PAIR]),
                        .out_tag     (lane_tag_unused[PAIR]),
                        .out_residual(lane_residual[PAIR*HEM_RES_W+:HEM_RES_W]),
                        .out_unfold  (lane_unfold[PAIR*12+:12]),
                        .out_in_range(lane_in_range[PAIR])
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
            cst_weight_s2 <= cst_weight_s1;
            cst_inlier_s2 <= cst_inlier_s1;
            for (idx = 0; idx < PAIRS; idx = idx + 1) begin
                cst_sq_s2[idx*2*T4_W+:2*T4_W] <= cst_a_s1[idx*T4_W+:T4_W] * cst_a_s1[idx*T4_W+:T4_W];
            end
        end
    end

    // Stage 3: weight the scaled square
    always @(posedge clk) begin : p_weight
        integer idx;
        integer hyp;
        integer lane;
        if (cst_valid[1]) begin
            cst_ctrl_s3   <= cst_ctrl_s2;
            cst_inlier_s3 <= cst_inlier_s2;
            for (lane = 0; lane < LANES; lane = lane + 1) begin
                for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                    idx = lane * HYPS + hyp;
                    cst_term_s3[idx*TERM_W+:TERM_W] <=
                        cst_sq_s2[idx*2*T4_W+HEM_COST_SHIFT+:SQ_W]
                        * {{(SQ_W - HEM_WEIGHT_W) {1'b0}}, cst_weight_s2[lane*HEM_WEIGHT_W+:HEM_WEIGHT_W]};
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

    // Tree level 1: lane pairs
    always @(posedge clk) begin : p_tree1
        integer hyp;
        integer lane;
        if (cst_valid[2]) begin
            tre_ctrl[0] <= cst_ctrl_s3;
            for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                for (lane = 0; lane < 8; lane = lane + 1) begin
                    tre_sum_t1[(hyp*8+lane)*(TERM_W+1)+:TERM_W+1] <=
                        cst_term_s3[((2*lane)*HYPS+hyp)*TERM_W+:TERM_W]
                        + cst_term_s3[((2*lane+1)*HYPS+hyp)*TERM_W+:TERM_W];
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
            for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                for (lane = 0; lane < 4; lane = lane + 1) begin
                    tre_sum_t2[(hyp*4+lane)*(TERM_W+2)+:TERM_W+2] <=
                        tre_sum_t1[(hyp*8+2*lane)*(TERM_W+1)+:TERM_W+1]
                        + tre_sum_t1[(hyp*8+2*lane+1)*(TERM_W+1)+:TERM_W+1];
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
            for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                for (lane = 0; lane < 2; lane = lane + 1) begin
                    tre_sum_t3[(hyp*2+lane)*(TERM_W+3)+:TERM_W+3] <=
                        tre_sum_t2[(hyp*4+2*lane)*(TERM_W+2)+:TERM_W+2]
                        + tre_sum_t2[(hyp*4+2*lane+1)*(TERM_W+2)+:TERM_W+2];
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
            for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
                tre_sum_t4[hyp*SUM_W+:SUM_W] <=
                    tre_sum_t3[(hyp*2)*(TERM_W+3)+:TERM_W+3]
                    + tre_sum_t3[(hyp*2+1)*(TERM_W+3)+:TERM_W+3];
                tre_cnt_t4[hyp*5+:5] <= tre_cnt_t3[(hyp*2)*4+:4] + tre_cnt_t3[(hyp*2+1)*4+:4];
            end
        end
    end

    // Accumulate rows, restarting at the first row of a batch
    generate
        for (gh = 0; gh < HYPS; gh = gh + 1) begin : g_acc
            assign acc_cost_base[gh*HEM_COST_W+:HEM_COST_W] =
                tre_ctrl[3][CTRL_W-1] ? {HEM_COST_W{1'b0}} : acc_cost[gh*HEM_COST_W+:HEM_COST_W];

            hem_add_cs #(
                .WIDTH(HEM_COST_W),
                .SPLIT(HEM_COST_W / 2)
            ) u_add_cost (
                .a  (acc_cost_base[gh*HEM_COST_W+:HEM_COST_W]),
                .b  ({{(HEM_COST_W - SUM_W) {1'b0}}, tre_sum_t4[gh*SUM_W+:SUM_W]}),
                .sum(acc_cost_sum[gh*HEM_COST_W+:HEM_COST_W])
            );
        end
    endgenerate

    always @(*) begin : p_inliers
        integer hyp;
        for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin
            acc_inliers_sum[hyp*HEM_COUNT_W+:HEM_COUNT_W] =
                (tre_ctrl[3][CTRL_W-1] ? {HEM_COUNT_W{1'b0}} : acc_inliers[hyp*HEM_COUNT_W+:HEM_COUNT_W])
                + {{(HEM_COUNT_W - 5) {1'b0}}, tre_cnt_t4[hyp*5+:5]};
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
            acc_cost    <= acc_cost_sum;
            acc_inliers <= acc_inliers_sum;
            if (tre_ctrl[3][CTRL_W-2]) begin
                res_cost    <= acc_cost_sum;
                res_inliers <= acc_inliers_sum;
            end
        end
    end

    assign scr_res_valid   = res_valid;
    assign scr_res_cost    = res_cost;
    assign scr_res_inliers = res_inliers;

endmodule
