// Hypothesis controller

module hem_hypctl (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         frm_commit,
    input  wire         reg_mode_3d,
    input  wire         reg_early_stop_en,
    input  wire         reg_prior_valid,
    input  wire [  8:0] reg_budget,
    input  wire [  7:0] reg_prior_reject,
    input  wire [  7:0] reg_low_cons,
    input  wire [ 12:0] reg_min_inliers,
    input  wire [  5:0] reg_az_span_min,
    input  wire [  5:0] reg_el_span_min,
    input  wire         sto_fit_ready,
    input  wire [  2:0] sto_fit_sensor,
    input  wire [ 12:0] sto_fit_count,
    input  wire [ 12:0] sto_fit_accepted,
    input  wire [  1:0] sto_fit_fail,
    input  wire [ 39:0] sto_fit_label_addr,
    input  wire [  5:0] sto_fit_az_span,
    input  wire [  5:0] sto_fit_el_span,
    output wire         hyp_fit_take,
    output wire         hyp_fit_release,
    output wire         hyp_fit_start,
    output wire         hyp_fit_stop,
    output wire [  2:0] hyp_fit_sensor,
    output wire [ 12:0] hyp_fit_accepted,
    output wire         hyp_fit_3d,
    input  wire         slv_hyp_valid,
    input  wire [ 59:0] slv_hyp_vel,
    input  wire         slv_hyp_tag,
    input  wire         slv_hyp_set_first,
    input  wire         slv_hyp_eos,
    output wire         hyp_hyp_ready,
    input  wire [ 59:0] slv_prior_vel,
    output wire         hyp_batch_valid,
    output wire [239:0] hyp_batch_vel,
    output wire [  3:0] hyp_batch_mask,
    output wire [ 12:0] hyp_batch_count,
    output wire [  2:0] hyp_batch_sensor,
    input  wire         scr_batch_ready,
    input  wire         scr_res_valid,
    input  wire [191:0] scr_res_cost,
    input  wire [ 51:0] scr_res_inliers,
    input  wire         gnd_ready,
    output wire         hyp_lab_start,
    output wire [  2:0] hyp_lab_sensor,
    output wire [ 12:0] hyp_lab_count,
    output wire [ 39:0] hyp_lab_label_addr,
    output wire         hyp_lab_skip,
    output wire         hyp_lab_vel_valid,
    output wire [ 59:0] hyp_lab_vel,
    output wire         hyp_lab_3d,
    output wire         hyp_lab_relabel,
    output wire         hyp_res_valid,
    output wire [  2:0] hyp_res_sensor,
    output wire [  7:0] hyp_res_flags,
    output wire [ 12:0] hyp_res_inliers,
    output wire [ 12:0] hyp_res_accepted,
    output wire [  8:0] hyp_res_hyps,
    output wire [ 10:0] hyp_res_sets,
    output wire [ 59:0] hyp_res_vel,
    output wire [  5:0] hyp_res_az_span,
    output wire [  5:0] hyp_res_el_span,
    input  wire         ref_ready,
    input  wire         ref_done,
    input  wire         ref_refined,
    input  wire [  7:0] ref_flags,
    input  wire [ 59:0] ref_vel,
    input  wire         fus_vote_valid,
    input  wire         fus_relabel_valid,
    input  wire [359:0] fus_relabel_vel,
    output wire         hyp_ref_start,
    output wire [  2:0] hyp_ref_sensor,
    output wire         hyp_ref_run,
    output wire         hyp_ref_3d,
    output wire [ 12:0] hyp_ref_count,
    output wire [ 59:0] hyp_ref_vel,
    output wire [ 59:0] hyp_ref_fallback,
    output wire         hyp_ref_prior_rej,
    output wire         hyp_ref_prior_conf,
    output wire         hyp_ref_best_valid,
    output wire [ 59:0] hyp_ref_best_vel
);

    `include "hem_params.vh"
    `include "hem_formats.vh"
    `include "hem_es_table.vh"

    localparam integer HYPS = HEM_BATCH;
    localparam integer HYP_W = HEM_VEL3_W + 3;
    localparam integer QUEUE_DEPTH = 4;
    localparam integer BATCH_NUM_W = 8;
    localparam integer PRIOR_WAIT = 16;
    localparam integer LAB_GAP = 4;
    localparam [2:0] RATIO_LAST = 3'd6;
    localparam integer PRODUCT_W = HEM_COUNT_W + 8;

    // Fit side states
    localparam [2:0] FIT_IDLE = 3'd0;
    localparam [2:0] FIT_TAKE = 3'd1;
    localparam [2:0] FIT_FIT = 3'd2;
    localparam [2:0] FIT_STOP = 3'd3;
    localparam [2:0] FIT_DECIDE = 3'd4;
    localparam [2:0] FIT_HAND = 3'd5;

    // Back side states
    localparam [2:0] BACK_IDLE = 3'd0;
    localparam [2:0] BACK_REFINE = 3'd1;
    localparam [2:0] BACK_REFINE_WAIT = 3'd2;
    localparam [2:0] BACK_RESULT = 3'd3;
    localparam [2:0] BACK_RELABEL = 3'd4;
    localparam [2:0] BACK_LABEL = 3'd5;
    localparam [2:0] BACK_LEAVE = 3'd6;

    // Batch decision states
    localparam [2:0] DEC_IDLE = 3'd0;
    localparam [2:0] DEC_SLOT = 3'd1;
    localparam [2:0] DEC_LOAD = 3'd2;
    localparam [2:0] DEC_RATIO = 3'd3;
    localparam [2:0] DEC_CHECK = 3'd4;

    // Fit side, with the metadata of the half it has taken
    reg  [                 2:0] fit_state;
    reg                         fit_take;
    reg                         fit_start;
    reg                         fit_stop;
    wire                        fit_release;
    reg  [                 2:0] fit_gap;
    reg                         fit_missing;
    reg                         fit_read_error;
    reg  [    HEM_SENSOR_W-1:0] fit_sensor;
    reg  [     HEM_COUNT_W-1:0] fit_count;
    reg  [     HEM_COUNT_W-1:0] fit_accepted;
    reg  [  HEM_AXI_ADDR_W-1:0] fit_label_addr;
    reg  [      HEM_SPAN_W-1:0] fit_az_span;
    reg  [      HEM_SPAN_W-1:0] fit_el_span;
    reg                         fit_3d;
    reg  [           FLG_W-1:0] fit_geometry;
    reg  [                 4:0] fit_wait;
    reg  [    HEM_BUDGET_W-1:0] fit_budget;
    reg                         fit_relabel;

    // Back side, with its own copy of the released half
    reg  [                 2:0] back_state;
    reg                         back_ref_start;
    reg                         back_res_valid;
    wire                        back_lab_go;
    reg  [                 2:0] back_gap;
    reg                         back_missing;
    reg  [    HEM_SENSOR_W-1:0] back_sensor;
    reg  [     HEM_COUNT_W-1:0] back_count;
    reg  [  HEM_AXI_ADDR_W-1:0] back_label_addr;
    reg                         back_3d;
    reg                         back_relabel;
    reg                         back_run;
    reg                         back_rejected;
    reg                         back_confirmed;
    reg  [     2*HEM_VEL_W-1:0] back_fallback;
    reg                         back_best_valid;
    reg  [      HEM_VEL3_W-1:0] back_best_vel;
    reg                         back_lab_vel_valid;
    reg  [      HEM_VEL3_W-1:0] back_lab_vel;

    // Relabel passes
    reg                         rel_vote_seen;
    reg                         rel_vel_seen;
    reg  [      HEM_VEL3_W-1:0] rel_vel;

    // Hypothesis queue
    reg  [           HYP_W-1:0] que_mem             [0:QUEUE_DEPTH-1];
    reg  [                 1:0] que_wr_ptr;
    reg  [                 1:0] que_rd_ptr;
    reg  [                 2:0] que_level;
    wire                        que_push;
    wire                        que_pop;
    wire                        que_empty;
    wire [           HYP_W-1:0] que_head;
    wire                        que_head_eos;

    // Batch under formation
    reg  [ HYPS*HEM_VEL3_W-1:0] bat_vel;
    reg  [            HYPS-1:0] bat_mask;
    reg  [            HYPS-1:0] bat_tag;
    reg  [            HYPS-1:0] bat_first;
    reg  [                 2:0] bat_fill;
    reg                         bat_closed;
    reg                         bat_eos;
    reg  [    HEM_BUDGET_W-1:0] bat_dispatched_hyps;
    reg  [     BATCH_NUM_W-1:0] bat_dispatched;
    wire [    HEM_BUDGET_W-1:0] bat_room;
    wire [                 2:0] bat_cap;
    wire                        bat_permit;
    wire                        bat_fire;
    wire                        bat_no_more;
    wire [                 7:0] bat_vel_base;

    // Batches in flight, two at most
    reg  [ HYPS*HEM_VEL3_W-1:0] flt_vel             [            0:1];
    reg  [            HYPS-1:0] flt_mask            [            0:1];
    reg  [            HYPS-1:0] flt_tag             [            0:1];
    reg  [            HYPS-1:0] flt_first           [            0:1];
    reg  [ HYPS*HEM_COST_W-1:0] flt_cost            [            0:1];
    reg  [HYPS*HEM_COUNT_W-1:0] flt_inliers         [            0:1];
    reg  [                 1:0] flt_has_result;
    reg                         flt_wr_ptr;
    reg                         flt_res_ptr;
    reg                         flt_rd_ptr;

    // Batch decisions
    reg  [                 2:0] dec_state;
    reg  [                 1:0] dec_slot;
    reg  [     BATCH_NUM_W-1:0] dec_done;
    reg  [    HEM_BUDGET_W-1:0] dec_hyps;
    reg  [   HEM_SET_CAP_W-1:0] dec_sets;
    reg                         dec_stop;
    reg  [     BATCH_NUM_W-1:0] dec_stop_limit;
    reg  [                 2:0] dec_step;
    reg  [     HEM_COUNT_W+6:0] dec_rem;
    reg  [     HEM_RATIO_W-1:0] dec_ratio;
    reg  [      HEM_COST_W-1:0] dec_cost;
    reg  [     HEM_COUNT_W-1:0] dec_inliers;
    reg  [      HEM_VEL3_W-1:0] dec_vel;
    wire                        dec_beats_all;
    wire                        dec_beats_env;
    wire [     HEM_COUNT_W+6:0] dec_divisor;
    wire [     HEM_COUNT_W-1:0] dec_ratio_count;

    // Trackers
    reg                         trk_all_valid;
    reg  [      HEM_COST_W-1:0] trk_all_cost;
    reg  [     HEM_COUNT_W-1:0] trk_all_inliers;
    reg  [      HEM_VEL3_W-1:0] trk_all_vel;
    reg                         trk_all_tag;
    reg                         trk_env_valid;
    reg  [      HEM_COST_W-1:0] trk_env_cost;
    reg  [     HEM_COUNT_W-1:0] trk_env_inliers;
    reg  [      HEM_VEL3_W-1:0] trk_env_vel;

    // End-of-fit decision
    reg  [      HEM_VEL3_W-1:0] end_prior_vel;
    reg                         end_rejected;
    reg                         end_confirmed;
    reg                         end_winner_valid;
    reg  [     HEM_COUNT_W-1:0] end_winner_inliers;
    reg  [      HEM_VEL3_W-1:0] end_winner_vel;
    reg                         end_low;
    wire [       PRODUCT_W-1:0] end_env_scaled;
    wire [       PRODUCT_W-1:0] end_reject_limit;
    wire [       PRODUCT_W-1:0] end_win_scaled;
    wire [       PRODUCT_W-1:0] end_low_limit;
    wire                        end_rejected_now;
    wire                        end_confirmed_now;
    wire                        end_winner_env;
    wire                        end_fit_done;
    wire                        end_low_now;

    // Results of the back side's half
    reg  [           FLG_W-1:0] res_flags;
    reg  [     HEM_COUNT_W-1:0] res_inliers;
    reg  [     HEM_COUNT_W-1:0] res_accepted;
    reg  [    HEM_BUDGET_W-1:0] res_hyps;
    reg  [   HEM_SET_CAP_W-1:0] res_sets;
    reg  [      HEM_VEL3_W-1:0] res_vel;
    reg  [      HEM_SPAN_W-1:0] res_az_span;
    reg  [      HEM_SPAN_W-1:0] res_el_span;

    // Hypothesis queue, flushed at the end of every fit
    assign hyp_hyp_ready = (fit_state == FIT_FIT) && (que_level != QUEUE_DEPTH[2:0]);
    assign que_push = slv_hyp_valid && hyp_hyp_ready;
    assign que_empty = (que_level == 3'd0);
    assign que_head = que_mem[que_rd_ptr];
    assign que_head_eos = que_head[HYP_W-1];
    assign que_pop       = !que_empty && !bat_closed && !bat_eos && (fit_state == FIT_FIT)
                         && (que_head_eos || (bat_fill < bat_cap));

    always @(posedge clk) begin
        if (que_push) begin
            que_mem[que_wr_ptr] <= {slv_hyp_eos, slv_hyp_set_first, slv_hyp_tag, slv_hyp_vel};
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            que_wr_ptr <= 2'd0;
            que_rd_ptr <= 2'd0;
            que_level  <= 3'd0;
        end else if (fit_stop) begin
            que_wr_ptr <= 2'd0;
            que_rd_ptr <= 2'd0;
            que_level  <= 3'd0;
        end else begin
            if (que_push) begin
                que_wr_ptr <= que_wr_ptr + 1'b1;
            end
            if (que_pop) begin
                que_rd_ptr <= que_rd_ptr + 1'b1;
            end
            if (que_push && !que_pop) begin
                que_level <= que_level + 1'b1;
            end else if (que_pop && !que_push) begin
                que_level <= que_level - 1'b1;
            end
        end
    end

    // Batch size from the remaining budget
    assign bat_room = fit_budget - bat_dispatched_hyps;
    assign bat_cap = (bat_room > 9'd4) ? 3'd4 : bat_room[2:0];

    // Dispatch once batch n-2 has been decided, and never past an early stop
    assign bat_permit  = (bat_dispatched - dec_done < 8'd2)
                       && (!dec_stop || (bat_dispatched < dec_stop_limit));
    assign hyp_batch_valid = bat_closed && bat_permit && (fit_state == FIT_FIT);
    assign bat_fire = hyp_batch_valid && scr_batch_ready;
    assign bat_no_more = (bat_dispatched_hyps == fit_budget) || (bat_eos && !bat_closed)
                       || (dec_stop && (bat_dispatched >= dec_stop_limit));

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            bat_mask            <= {HYPS{1'b0}};
            bat_tag             <= {HYPS{1'b0}};
            bat_first           <= {HYPS{1'b0}};
            bat_fill            <= 3'd0;
            bat_closed          <= 1'b0;
            bat_eos             <= 1'b0;
            bat_dispatched_hyps <= {HEM_BUDGET_W{1'b0}};
            bat_dispatched      <= {BATCH_NUM_W{1'b0}};
        end else if (fit_start) begin
            bat_mask            <= {HYPS{1'b0}};
            bat_fill            <= 3'd0;
            bat_closed          <= 1'b0;
            bat_eos             <= 1'b0;
            bat_dispatched_hyps <= {HEM_BUDGET_W{1'b0}};
            bat_dispatched      <= {BATCH_NUM_W{1'b0}};
        end else if (bat_fire) begin
            bat_mask            <= {HYPS{1'b0}};
            bat_fill            <= 3'd0;
            bat_closed          <= 1'b0;
            bat_dispatched_hyps <= bat_dispatched_hyps + {6'd0, bat_fill};
            bat_dispatched      <= bat_dispatched + 1'b1;
        end else if (que_pop) begin
            if (que_head_eos) begin
                bat_eos    <= 1'b1;
                bat_closed <= (bat_fill != 3'd0);
            end else begin
                bat_mask[bat_fill[1:0]]  <= 1'b1;
                bat_tag[bat_fill[1:0]]   <= que_head[HEM_VEL3_W];
                bat_first[bat_fill[1:0]] <= que_head[HEM_VEL3_W+1];
                bat_fill                 <= bat_fill + 1'b1;
                bat_closed               <= (bat_fill + 1'b1 == bat_cap);
            end
        end
    end

    assign bat_vel_base = {6'd0, bat_fill[1:0]} * 8'd60;

    always @(posedge clk) begin
        if (que_pop && !que_head_eos) begin
            bat_vel[bat_vel_base+:HEM_VEL3_W] <= que_head[HEM_VEL3_W-1:0];
        end
    end

    // Record dispatched batches and their results in order
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            flt_has_result <= 2'b00;
            flt_wr_ptr     <= 1'b0;
            flt_res_ptr    <= 1'b0;
            flt_rd_ptr     <= 1'b0;
        end else if (fit_start) begin
            flt_has_result <= 2'b00;
            flt_wr_ptr     <= 1'b0;
            flt_res_ptr    <= 1'b0;
            flt_rd_ptr     <= 1'b0;
        end else begin
            if (bat_fire) begin
                flt_wr_ptr <= !flt_wr_ptr;
            end
            if (scr_res_valid) begin
                flt_has_result[flt_res_ptr] <= 1'b1;
                flt_res_ptr                 <= !flt_res_ptr;
            end
            if (dec_state == DEC_CHECK) begin
                flt_has_result[flt_rd_ptr] <= 1'b0;
                flt_rd_ptr                 <= !flt_rd_ptr;
            end
        end
    end

    always @(posedge clk) begin
        if (bat_fire) begin
            flt_vel[flt_wr_ptr]   <= bat_vel;
            flt_mask[flt_wr_ptr]  <= bat_mask;
            flt_tag[flt_wr_ptr]   <= bat_tag;
            flt_first[flt_wr_ptr] <= bat_first;
        end
        if (scr_res_valid) begin
            flt_cost[flt_res_ptr]    <= scr_res_cost;
            flt_inliers[flt_res_ptr] <= scr_res_inliers;
        end
    end

    // Candidate of the current slot against both trackers
    integer slot;

    always @(*) begin
        dec_cost    = {HEM_COST_W{1'b0}};
        dec_inliers = {HEM_COUNT_W{1'b0}};
        dec_vel     = {HEM_VEL3_W{1'b0}};
        for (slot = 0; slot < HYPS; slot = slot + 1) begin
            if (dec_slot == slot[1:0]) begin
                dec_cost    = flt_cost[flt_rd_ptr][slot*HEM_COST_W+:HEM_COST_W];
                dec_inliers = flt_inliers[flt_rd_ptr][slot*HEM_COUNT_W+:HEM_COUNT_W];
                dec_vel     = flt_vel[flt_rd_ptr][slot*HEM_VEL3_W+:HEM_VEL3_W];
            end
        end
    end
    assign dec_beats_all = !trk_all_valid || (dec_cost < trk_all_cost)
                         || ((dec_cost == trk_all_cost) && (dec_inliers > trk_all_inliers));
    assign dec_beats_env = !trk_env_valid || (dec_cost < trk_env_cost)
                         || ((dec_cost == trk_env_cost) && (dec_inliers > trk_env_inliers));

    // Early-stop ratio by restoring division, one quotient bit per cycle
    assign dec_ratio_count = reg_prior_valid ? (trk_env_valid ? trk_env_inliers : {HEM_COUNT_W{1'b0}})
                                             : (trk_all_valid ? trk_all_inliers : {HEM_COUNT_W{1'b0}});
    assign dec_divisor = {1'b0, fit_accepted, 6'd0} >> dec_step;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dec_state       <= DEC_IDLE;
            dec_slot        <= 2'd0;
            dec_done        <= {BATCH_NUM_W{1'b0}};
            dec_hyps        <= {HEM_BUDGET_W{1'b0}};
            dec_sets        <= {HEM_SET_CAP_W{1'b0}};
            dec_stop        <= 1'b0;
            dec_stop_limit  <= {BATCH_NUM_W{1'b0}};
            dec_step        <= 3'd0;
            dec_rem         <= {(HEM_COUNT_W + 7) {1'b0}};
            dec_ratio       <= {HEM_RATIO_W{1'b0}};
            trk_all_valid   <= 1'b0;
            trk_all_cost    <= {HEM_COST_W{1'b0}};
            trk_all_inliers <= {HEM_COUNT_W{1'b0}};
            trk_all_vel     <= {HEM_VEL3_W{1'b0}};
            trk_all_tag     <= 1'b0;
            trk_env_valid   <= 1'b0;
            trk_env_cost    <= {HEM_COST_W{1'b0}};
            trk_env_inliers <= {HEM_COUNT_W{1'b0}};
            trk_env_vel     <= {HEM_VEL3_W{1'b0}};
        end else if (fit_start) begin
            dec_state      <= DEC_IDLE;
            dec_done       <= {BATCH_NUM_W{1'b0}};
            dec_hyps       <= {HEM_BUDGET_W{1'b0}};
            dec_sets       <= {HEM_SET_CAP_W{1'b0}};
            dec_stop       <= 1'b0;
            dec_stop_limit <= {BATCH_NUM_W{1'b0}};
            trk_all_valid  <= 1'b0;
            trk_env_valid  <= 1'b0;
        end else begin
            case (dec_state)
                DEC_IDLE: begin
                    dec_slot <= 2'd0;
                    if (flt_has_result[flt_rd_ptr]) begin
                        dec_state <= DEC_SLOT;
                    end
                end

                // Update the trackers slot by slot, in index order
                DEC_SLOT: begin
                    if (flt_mask[flt_rd_ptr][dec_slot]) begin
                        dec_hyps <= dec_hyps + 1'b1;
                        dec_sets <= dec_sets + {10'd0, flt_first[flt_rd_ptr][dec_slot]};
                        if (dec_beats_all) begin
                            trk_all_valid   <= 1'b1;
                            trk_all_cost    <= dec_cost;
                            trk_all_inliers <= dec_inliers;
                            trk_all_vel     <= dec_vel;
                            trk_all_tag     <= flt_tag[flt_rd_ptr][dec_slot];
                        end
                        if (!flt_tag[flt_rd_ptr][dec_slot] && dec_beats_env) begin
                            trk_env_valid   <= 1'b1;
                            trk_env_cost    <= dec_cost;
                            trk_env_inliers <= dec_inliers;
                            trk_env_vel     <= dec_vel;
                        end
                    end
                    dec_slot <= dec_slot + 1'b1;
                    if (dec_slot == 2'd3) begin
                        dec_state <= DEC_LOAD;
                    end
                end

                // The ratio uses the trackers after the last slot
                DEC_LOAD: begin
                    dec_state <= DEC_RATIO;
                    dec_step  <= 3'd0;
                    dec_rem   <= {1'b0, dec_ratio_count, 6'd0};
                    dec_ratio <= {HEM_RATIO_W{1'b0}};
                end

                DEC_RATIO: begin
                    if (dec_rem >= dec_divisor) begin
                        dec_rem <= dec_rem - dec_divisor;
                        dec_ratio[3'd6-dec_step] <= 1'b1;
                    end
                    dec_step <= dec_step + 1'b1;
                    if (dec_step == RATIO_LAST) begin
                        dec_state <= DEC_CHECK;
                    end
                end

                // Early stop once enough sets were scored
                DEC_CHECK: begin
                    dec_state <= DEC_IDLE;
                    dec_done  <= dec_done + 1'b1;
                    if (reg_early_stop_en && (fit_accepted != {HEM_COUNT_W{1'b0}}) && !dec_stop
                        && ({5'd0, dec_sets} >= hem_es_nreq(
                            fit_3d, dec_ratio
                        ))) begin
                        dec_stop       <= 1'b1;
                        dec_stop_limit <= dec_done + 8'd2;
                    end
                end

                default: dec_state <= DEC_IDLE;
            endcase
        end
    end

    // End-of-fit products
    assign end_fit_done     = bat_no_more && (dec_done == bat_dispatched) && (dec_state == DEC_IDLE)
                            && (fit_wait == PRIOR_WAIT[4:0]);
    assign end_env_scaled = {trk_env_inliers, 8'd0};
    assign end_reject_limit = {{(PRODUCT_W - 8) {1'b0}}, reg_prior_reject} * {8'd0, fit_accepted};
    assign end_rejected_now = reg_prior_valid && trk_env_valid && (end_env_scaled < end_reject_limit);
    assign end_winner_env = reg_prior_valid && !end_rejected_now;
    assign end_confirmed_now = end_winner_env && trk_all_valid && !trk_all_tag;
    assign end_win_scaled = {end_winner_inliers, 8'd0};
    assign end_low_limit = {{(PRODUCT_W - 8) {1'b0}}, reg_low_cons} * {8'd0, fit_accepted};
    assign end_low_now      = !end_winner_valid || (end_winner_inliers < reg_min_inliers)
                            || (end_win_scaled < end_low_limit);

    // Note the vote and the relabel velocities of the frame
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rel_vote_seen <= 1'b0;
            rel_vel_seen  <= 1'b0;
        end else if (frm_commit) begin
            rel_vote_seen <= 1'b0;
            rel_vel_seen  <= 1'b0;
        end else begin
            if (fus_vote_valid) begin
                rel_vote_seen <= 1'b1;
            end
            if (fus_relabel_valid) begin
                rel_vel_seen <= 1'b1;
            end
        end
    end

    // Relabel velocity of the back side's sensor
    integer sensor;

    always @(*) begin
        rel_vel = {HEM_VEL3_W{1'b0}};
        for (sensor = 0; sensor < HEM_SENSORS; sensor = sensor + 1) begin
            if (back_sensor == sensor[HEM_SENSOR_W-1:0]) begin
                rel_vel = fus_relabel_vel[sensor*HEM_VEL3_W+:HEM_VEL3_W];
            end
        end
    end

    // Release the half only while the back side holds none, so one half at most is REFINING
    assign fit_release = (fit_state == FIT_HAND) && (back_state == BACK_IDLE);

    // Fit side
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fit_state          <= FIT_IDLE;
            fit_take           <= 1'b0;
            fit_start          <= 1'b0;
            fit_stop           <= 1'b0;
            fit_gap            <= 3'd0;
            fit_missing        <= 1'b0;
            fit_read_error     <= 1'b0;
            fit_sensor         <= {HEM_SENSOR_W{1'b0}};
            fit_count          <= {HEM_COUNT_W{1'b0}};
            fit_accepted       <= {HEM_COUNT_W{1'b0}};
            fit_label_addr     <= {HEM_AXI_ADDR_W{1'b0}};
            fit_az_span        <= {HEM_SPAN_W{1'b0}};
            fit_el_span        <= {HEM_SPAN_W{1'b0}};
            fit_3d             <= 1'b0;
            fit_geometry       <= {FLG_W{1'b0}};
            fit_wait           <= 5'd0;
            fit_budget         <= {HEM_BUDGET_W{1'b0}};
            fit_relabel        <= 1'b0;
            end_prior_vel      <= {HEM_VEL3_W{1'b0}};
            end_rejected       <= 1'b0;
            end_confirmed      <= 1'b0;
            end_winner_valid   <= 1'b0;
            end_winner_inliers <= {HEM_COUNT_W{1'b0}};
            end_winner_vel     <= {HEM_VEL3_W{1'b0}};
            end_low            <= 1'b0;
        end else begin
            fit_take  <= 1'b0;
            fit_start <= 1'b0;
            fit_stop  <= 1'b0;
            if (fit_gap != 3'd0) begin
                fit_gap <= fit_gap - 1'b1;
            end

            case (fit_state)
                // Take the next loaded half and keep its metadata
                FIT_IDLE: begin
                    // Every half taken after the vote belongs to a relabel pass
                    if (sto_fit_ready) begin
                        fit_take <= 1'b1;
                        fit_state <= FIT_TAKE;
                        fit_gap <= 3'd0;
                        fit_relabel <= rel_vote_seen;
                        fit_sensor <= sto_fit_sensor;
                        fit_count <= sto_fit_count;
                        fit_accepted <= sto_fit_accepted;
                        fit_label_addr <= sto_fit_label_addr;
                        fit_az_span <= sto_fit_az_span;
                        fit_el_span <= sto_fit_el_span;
                        fit_missing <= (sto_fit_fail != FAIL_NONE);
                        fit_read_error <= (sto_fit_fail == FAIL_READ);
                        fit_budget <= reg_budget;
                        fit_3d <= reg_mode_3d && (sto_fit_el_span >= reg_el_span_min);
                        fit_geometry <= {FLG_W{1'b0}};
                        fit_geometry[FLG_DEGENERATE] <= (sto_fit_az_span < reg_az_span_min)
                            || (reg_mode_3d && (sto_fit_el_span < reg_el_span_min));
                        fit_geometry[FLG_FALLBACK_2D] <= reg_mode_3d
                            && (sto_fit_el_span < reg_el_span_min);
                    end
                end

                // Hand over missing sensors and relabel passes without a fit
                FIT_TAKE: begin
                    fit_wait <= 5'd0;
                    if (fit_missing || fit_relabel) begin
                        fit_state <= FIT_HAND;
                    end else begin
                        fit_start <= 1'b1;
                        fit_state <= FIT_FIT;
                    end
                end

                // Batches run until the fit ends
                FIT_FIT: begin
                    if (fit_wait != PRIOR_WAIT[4:0]) begin
                        fit_wait <= fit_wait + 1'b1;
                    end
                    if (end_fit_done && !fit_start) begin
                        fit_state     <= FIT_STOP;
                        fit_stop      <= 1'b1;
                        fit_gap       <= LAB_GAP[2:0];
                        end_prior_vel <= slv_prior_vel;
                    end
                end

                // Prior rejection and winner
                FIT_STOP: begin
                    fit_state          <= FIT_DECIDE;
                    end_rejected       <= end_rejected_now;
                    end_confirmed      <= end_confirmed_now;
                    end_winner_valid   <= end_winner_env ? trk_env_valid : trk_all_valid;
                    end_winner_inliers <= end_winner_env ? trk_env_inliers : trk_all_inliers;
                    end_winner_vel     <= end_winner_env ? trk_env_vel : trk_all_vel;
                end

                // Consensus
                FIT_DECIDE: begin
                    fit_state <= FIT_HAND;
                    end_low   <= end_low_now;
                end

                // Wait for the back side to take the half
                FIT_HAND: begin
                    if (fit_release) begin
                        fit_state <= FIT_IDLE;
                    end
                end

                default: fit_state <= FIT_IDLE;
            endcase
        end
    end

    // Start the labeler in a cycle where it is ready
    assign back_lab_go = (back_state == BACK_LABEL) && gnd_ready && (back_gap == 3'd0) && !back_res_valid;

    // Back side
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            back_state         <= BACK_IDLE;
            back_ref_start     <= 1'b0;
            back_res_valid     <= 1'b0;
            back_gap           <= 3'd0;
            back_missing       <= 1'b0;
            back_sensor        <= {HEM_SENSOR_W{1'b0}};
            back_count         <= {HEM_COUNT_W{1'b0}};
            back_label_addr    <= {HEM_AXI_ADDR_W{1'b0}};
            back_3d            <= 1'b0;
            back_relabel       <= 1'b0;
            back_run           <= 1'b0;
            back_rejected      <= 1'b0;
            back_confirmed     <= 1'b0;
            back_fallback      <= {(2 * HEM_VEL_W) {1'b0}};
            back_best_valid    <= 1'b0;
            back_best_vel      <= {HEM_VEL3_W{1'b0}};
            back_lab_vel_valid <= 1'b0;
            back_lab_vel       <= {HEM_VEL3_W{1'b0}};
            res_flags          <= {FLG_W{1'b0}};
            res_inliers        <= {HEM_COUNT_W{1'b0}};
            res_accepted       <= {HEM_COUNT_W{1'b0}};
            res_hyps           <= {HEM_BUDGET_W{1'b0}};
            res_sets           <= {HEM_SET_CAP_W{1'b0}};
            res_vel            <= {HEM_VEL3_W{1'b0}};
            res_az_span        <= {HEM_SPAN_W{1'b0}};
            res_el_span        <= {HEM_SPAN_W{1'b0}};
        end else begin
            back_ref_start <= 1'b0;
            back_res_valid <= 1'b0;
            if (back_gap != 3'd0) begin
                back_gap <= back_gap - 1'b1;
            end

            case (back_state)
                // Copy the released half with the decision of its fit
                BACK_IDLE: begin
                    if (frm_commit) begin
                        res_flags    <= {FLG_W{1'b0}};
                        res_inliers  <= {HEM_COUNT_W{1'b0}};
                        res_accepted <= {HEM_COUNT_W{1'b0}};
                        res_hyps     <= {HEM_BUDGET_W{1'b0}};
                        res_sets     <= {HEM_SET_CAP_W{1'b0}};
                        res_vel      <= {HEM_VEL3_W{1'b0}};
                        res_az_span  <= {HEM_SPAN_W{1'b0}};
                        res_el_span  <= {HEM_SPAN_W{1'b0}};
                    end
                    if (fit_release) begin
                        back_gap        <= (fit_gap != 3'd0) ? fit_gap - 1'b1 : 3'd0;
                        back_missing    <= fit_missing;
                        back_sensor     <= fit_sensor;
                        back_count      <= fit_count;
                        back_label_addr <= fit_label_addr;
                        back_3d         <= fit_3d;
                        back_relabel    <= fit_relabel;
                        if (fit_relabel) begin
                            back_state <= BACK_RELABEL;
                        end else if (fit_missing) begin
                            // Missing sensors go through the refiner without a run
                            back_state                    <= BACK_REFINE;
                            back_run                      <= 1'b0;
                            back_rejected                 <= 1'b0;
                            back_confirmed                <= 1'b0;
                            back_fallback                 <= {(2 * HEM_VEL_W) {1'b0}};
                            back_best_valid               <= 1'b0;
                            back_best_vel                 <= {HEM_VEL3_W{1'b0}};
                            back_lab_vel_valid            <= 1'b0;
                            back_lab_vel                  <= {HEM_VEL3_W{1'b0}};
                            res_flags                     <= {FLG_W{1'b0}};
                            res_flags[FLG_SENSOR_MISSING] <= 1'b1;
                            res_flags[FLG_LOW_CONSENSUS]  <= 1'b1;
                            res_flags[FLG_READ_ERROR]     <= fit_read_error;
                            res_inliers                   <= {HEM_COUNT_W{1'b0}};
                            res_accepted                  <= {HEM_COUNT_W{1'b0}};
                            res_hyps                      <= {HEM_BUDGET_W{1'b0}};
                            res_sets                      <= {HEM_SET_CAP_W{1'b0}};
                            res_vel                       <= {HEM_VEL3_W{1'b0}};
                            res_az_span                   <= {HEM_SPAN_W{1'b0}};
                            res_el_span                   <= {HEM_SPAN_W{1'b0}};
                        end else begin
                            // Refine against the prior as fallback, without its vertical part
                            back_state <= BACK_REFINE;
                            back_run <= !end_low;
                            back_rejected <= end_rejected;
                            back_confirmed <= end_confirmed;
                            back_fallback   <= reg_prior_valid ? end_prior_vel[2*HEM_VEL_W-1:0]
                                                               : {(2 * HEM_VEL_W) {1'b0}};
                            back_best_valid <= trk_all_valid;
                            back_best_vel <= trk_all_valid ? trk_all_vel : {HEM_VEL3_W{1'b0}};

                            res_flags <= fit_geometry;
                            res_flags[FLG_PRIOR_REJECTED] <= end_rejected;
                            res_flags[FLG_LOW_CONSENSUS] <= end_low;
                            res_inliers                   <= end_winner_valid ? end_winner_inliers
                                                                              : {HEM_COUNT_W{1'b0}};
                            res_accepted <= fit_accepted;
                            res_hyps <= dec_hyps;
                            res_sets <= dec_sets;
                            res_vel <= end_winner_valid ? end_winner_vel : {HEM_VEL3_W{1'b0}};
                            res_az_span <= fit_az_span;
                            res_el_span <= fit_el_span;

                            // Label against the prior unless the refiner gives a velocity
                            if (reg_prior_valid && !end_rejected) begin
                                back_lab_vel_valid <= 1'b1;
                                back_lab_vel       <= end_prior_vel;
                            end else begin
                                back_lab_vel_valid <= 1'b0;
                                back_lab_vel       <= {HEM_VEL3_W{1'b0}};
                            end
                        end
                    end
                end

                // Refine every sensor, passing through those without a winner
                BACK_REFINE: begin
                    if (ref_ready) begin
                        back_ref_start <= 1'b1;
                        back_state     <= BACK_REFINE_WAIT;
                    end
                end

                // The refined velocity labels the sensor unless it is low-consensus
                BACK_REFINE_WAIT: begin
                    if (ref_done && !back_ref_start) begin
                        back_state <= BACK_RESULT;
                        res_flags  <= res_flags | ref_flags;
                        if (ref_refined && !ref_flags[FLG_LOW_CONSENSUS]) begin
                            back_lab_vel_valid <= 1'b1;
                            back_lab_vel       <= ref_vel;
                        end
                    end
                end

                BACK_RESULT: begin
                    back_res_valid <= 1'b1;
                    back_state     <= BACK_LABEL;
                end

                // Label a relabel half once fusion has its velocity
                BACK_RELABEL: begin
                    if (rel_vel_seen) begin
                        back_state         <= BACK_LABEL;
                        back_lab_vel_valid <= 1'b1;
                        back_lab_vel       <= rel_vel;
                    end
                end

                // Hand the half to the ground unit or the labeler
                BACK_LABEL: begin
                    if (back_lab_go) begin
                        back_state <= BACK_LEAVE;
                    end
                end

                // In a ground frame the half stays REFINING until the ground unit takes it or passes
                // it on, and gnd_ready is low until then, so the back side holds it that long
                BACK_LEAVE: begin
                    if (gnd_ready) begin
                        back_state <= BACK_IDLE;
                    end
                end

                default: back_state <= BACK_IDLE;
            endcase
        end
    end

    // Fit side outputs
    assign hyp_fit_take       = fit_take;
    assign hyp_fit_release    = fit_release;
    assign hyp_fit_start      = fit_start;
    assign hyp_fit_stop       = fit_stop;
    assign hyp_fit_sensor     = fit_sensor;
    assign hyp_fit_accepted   = fit_accepted;
    assign hyp_fit_3d         = fit_3d;

    assign hyp_batch_vel      = bat_vel;
    assign hyp_batch_mask     = bat_mask;
    assign hyp_batch_count    = fit_count;
    assign hyp_batch_sensor   = fit_sensor;

    // Back side outputs
    assign hyp_lab_start      = back_lab_go;
    assign hyp_lab_sensor     = back_sensor;
    assign hyp_lab_count      = back_count;
    assign hyp_lab_label_addr = back_label_addr;
    assign hyp_lab_skip       = back_missing;
    assign hyp_lab_vel_valid  = back_lab_vel_valid;
    assign hyp_lab_vel        = back_lab_vel;
    assign hyp_lab_3d         = back_3d;
    assign hyp_lab_relabel    = back_relabel;

    assign hyp_ref_start      = back_ref_start;
    assign hyp_ref_sensor     = back_sensor;
    assign hyp_ref_run        = back_run;
    assign hyp_ref_3d         = back_3d;
    assign hyp_ref_count      = back_count;
    assign hyp_ref_vel        = res_vel;
    assign hyp_ref_fallback   = {{HEM_VEL_W{1'b0}}, back_fallback};
    assign hyp_ref_prior_rej  = back_rejected;
    assign hyp_ref_prior_conf = back_confirmed;
    assign hyp_ref_best_valid = back_best_valid;
    assign hyp_ref_best_vel   = back_best_vel;

    assign hyp_res_valid      = back_res_valid;
    assign hyp_res_sensor     = back_sensor;
    assign hyp_res_flags      = res_flags;
    assign hyp_res_inliers    = res_inliers;
    assign hyp_res_accepted   = res_accepted;
    assign hyp_res_hyps       = res_hyps;
    assign hyp_res_sets       = res_sets;
    assign hyp_res_vel        = res_vel;
    assign hyp_res_az_span    = res_az_span;
    assign hyp_res_el_span    = res_el_span;

endmodule
