// LFSR sampler

module hem_sampler (
    clk,
    rst_n,
    reg_seed,
    reg_budget,
    reg_spread_cos,
    hyp_fit_start,
    hyp_fit_stop,
    hyp_fit_sensor,
    hyp_fit_accepted,
    hyp_fit_3d,
    smp_cmp_valid,
    smp_cmp_addr,
    sto_cmp_valid,
    sto_cmp_data,
    smp_rd_valid,
    smp_rd_index,
    sto_rd_valid,
    sto_rd_data,
    smp_set_valid,
    smp_set_eos,
    smp_set_ordinal,
    smp_set_index,
    smp_set_u,
    smp_set_doppler,
    slv_set_ready
);

    `include "hem_params.vh"
    `include "hem_formats.vh"

    localparam integer IDX_W = HEM_INDEX_W;
    localparam integer ATT_W = HEM_SET_CAP_W;
    localparam integer U_W = HEM_U3_W;
    localparam integer D_W = HEM_DOPPLER_W;
    localparam integer SEED_W = 32;
    localparam integer FETCH_LAT = 5;
    localparam integer DOT_W = 2 * HEM_COS_W + 2;
    localparam integer OUT_DEPTH = 8;
    localparam integer OUT_LEVEL_W = 3;
    localparam integer OUT_W = 1 + 1 + HEM_SET_CAP_W + 3 * IDX_W + 3 * U_W + 3 * D_W;

    input wire clk;
    input wire rst_n;

    // Configuration and fit control
    input wire [SEED_W-1:0] reg_seed;
    input wire [HEM_BUDGET_W-1:0] reg_budget;
    input wire [HEM_COS_W-1:0] reg_spread_cos;
    input wire hyp_fit_start;
    input wire hyp_fit_stop;
    input wire [HEM_SENSOR_W-1:0] hyp_fit_sensor;
    input wire [HEM_COUNT_W-1:0] hyp_fit_accepted;
    input wire hyp_fit_3d;

    // Store reads
    output wire smp_cmp_valid;
    output wire [HEM_CMP_ADDR_W-1:0] smp_cmp_addr;
    input wire sto_cmp_valid;
    // Only the two index fields of a compaction word are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_CMP_W-1:0] sto_cmp_data;
    /* verilator lint_on UNUSEDSIGNAL */
    output wire smp_rd_valid;
    output wire [IDX_W-1:0] smp_rd_index;
    input wire sto_rd_valid;
    // Weight and accepted bit are not needed for a set
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [HEM_ENTRY_W-1:0] sto_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */

    // Minimal sets
    output wire smp_set_valid;
    output wire smp_set_eos;
    output wire [ATT_W-1:0] smp_set_ordinal;
    output wire [3*IDX_W-1:0] smp_set_index;
    output wire [3*U_W-1:0] smp_set_u;
    output wire [3*D_W-1:0] smp_set_doppler;
    input wire slv_set_ready;

    // Sensor term of the reseed, (s * 0x9E3779B9) mod 2^32
    function [SEED_W-1:0] sensor_term;
        input [HEM_SENSOR_W-1:0] sensor;
        begin
            case (sensor)
                3'd0: sensor_term = 32'h0000_0000;
                3'd1: sensor_term = 32'h9E37_79B9;
                3'd2: sensor_term = 32'h3C6E_F372;
                3'd3: sensor_term = 32'hDAA6_6D2B;
                3'd4: sensor_term = 32'h78DD_E6E4;
                3'd5: sensor_term = 32'h1715_609D;
                3'd6: sensor_term = 32'hB54C_DA56;
                default: sensor_term = 32'h5384_540F;
            endcase
        end
    endfunction

    // Fit control
    reg                    smp_active;
    reg                    smp_run;
    reg                    smp_gen;
    reg                    smp_3d;
    reg  [HEM_COUNT_W-1:0] smp_accepted;
    reg  [      IDX_W-1:0] smp_mask;
    reg  [      ATT_W-1:0] smp_limit;
    reg                    smp_short;
    reg  [      ATT_W-1:0] smp_att_count;
    reg                    smp_eos_sent;
    wire                   smp_clear;
    wire [      IDX_W-1:0] smp_acc_m1;
    wire [     SEED_W-1:0] smp_seed;

    assign smp_clear  = hyp_fit_start || hyp_fit_stop;
    assign smp_acc_m1 = hyp_fit_accepted[IDX_W-1:0] - 1'b1;
    assign smp_seed   = reg_seed ^ sensor_term(hyp_fit_sensor);

    // Latch the fit and derive mask and attempt cap
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_active   <= 1'b0;
            smp_run      <= 1'b0;
            smp_gen      <= 1'b0;
            smp_3d       <= 1'b0;
            smp_accepted <= {HEM_COUNT_W{1'b0}};
            smp_mask     <= {IDX_W{1'b0}};
            smp_limit    <= {ATT_W{1'b0}};
            smp_short    <= 1'b0;
        end else if (hyp_fit_stop) begin
            smp_active <= 1'b0;
            smp_run    <= 1'b0;
        end else if (hyp_fit_start) begin
            smp_active <= 1'b1;
            smp_run <= 1'b0;
            smp_gen <= ~smp_gen;
            smp_3d <= hyp_fit_3d;
            smp_accepted <= hyp_fit_accepted;
            smp_mask     <= smp_acc_m1 | (smp_acc_m1 >> 1) |
                            (smp_acc_m1 >> 2) | (smp_acc_m1 >> 3) |
                            (smp_acc_m1 >> 4) | (smp_acc_m1 >> 5) |
                            (smp_acc_m1 >> 6) | (smp_acc_m1 >> 7) |
                            (smp_acc_m1 >> 8) | (smp_acc_m1 >> 9) |
                            (smp_acc_m1 >> 10) | (smp_acc_m1 >> 11);
            smp_limit <= {reg_budget, 2'b00};
            smp_short <= hyp_fit_3d ? (hyp_fit_accepted < 13'd3) : (hyp_fit_accepted < 13'd2);
        end else if (smp_active) begin
            smp_run <= 1'b1;
        end
    end

    // Hand-over registers between the slots
    reg              smp_in1_valid;
    reg              smp_in1_eos;
    reg  [IDX_W-1:0] smp_in1_index0;
    reg              smp_in2_valid;
    reg              smp_in2_eos;
    reg  [IDX_W-1:0] smp_in2_index0;
    reg  [IDX_W-1:0] smp_in2_index1;
    wire             smp_in0_valid;
    wire             smp_in0_eos;
    wire             smp_move0;
    wire             smp_move1;
    wire             smp_move2;
    wire             smp_retire0;
    wire             smp_retire1;
    wire             smp_retire2;
    wire [IDX_W-1:0] smp_index0;
    wire [IDX_W-1:0] smp_index1;
    wire [IDX_W-1:0] smp_index2;
    wire             smp_space1;
    wire             smp_space2;
    wire             smp_next1;
    wire             smp_fch_space;

    // Pass attempts along the slots
    assign smp_in0_valid = smp_run && !smp_eos_sent;
    assign smp_in0_eos = smp_short || (smp_att_count == smp_limit);
    assign smp_space1 = !smp_in1_valid || smp_retire1;
    assign smp_space2 = !smp_in2_valid || smp_retire2;

    // In 2-D slot 1 hands its sets straight to the fetch
    assign smp_next1 = smp_3d ? smp_space2 : smp_fch_space;

    // Slot 0 takes attempts until the cap, then sends the marker
    hem_sampler_slot #(
        .POLY   (32'h0040_0007),
        .SALT   (32'h6A09_E667),
        .ZERO   (32'h510E_527F),
        .EARLIER(0)
    ) u_slot0 (
        .clk              (clk),
        .rst_n            (rst_n),
        .smp_clear        (smp_clear),
        .smp_seed         (smp_seed),
        .smp_mask         (smp_mask),
        .smp_accepted     (smp_accepted),
        .smp_in_valid     (smp_in0_valid),
        .smp_in_eos       (smp_in0_eos),
        .smp_earlier_index({(2 * IDX_W) {1'b0}}),
        .smp_next_space   (smp_space1),
        .smp_move         (smp_move0),
        .smp_retire       (smp_retire0),
        .smp_index        (smp_index0)
    );

    // Slot 1 rejects slot 0's index
    hem_sampler_slot #(
        .POLY   (32'h4600_0001),
        .SALT   (32'hBB67_AE85),
        .ZERO   (32'h9B05_688C),
        .EARLIER(1)
    ) u_slot1 (
        .clk              (clk),
        .rst_n            (rst_n),
        .smp_clear        (smp_clear),
        .smp_seed         (smp_seed),
        .smp_mask         (smp_mask),
        .smp_accepted     (smp_accepted),
        .smp_in_valid     (smp_in1_valid),
        .smp_in_eos       (smp_in1_eos),
        .smp_earlier_index({{IDX_W{1'b0}}, smp_in1_index0}),
        .smp_next_space   (smp_next1),
        .smp_move         (smp_move1),
        .smp_retire       (smp_retire1),
        .smp_index        (smp_index1)
    );

    // Slot 2 rejects both earlier indices
    hem_sampler_slot #(
        .POLY   (32'h0000_00AF),
        .SALT   (32'h3C6E_F372),
        .ZERO   (32'h1F83_D9AB),
        .EARLIER(2)
    ) u_slot2 (
        .clk              (clk),
        .rst_n            (rst_n),
        .smp_clear        (smp_clear),
        .smp_seed         (smp_seed),
        .smp_mask         (smp_mask),
        .smp_accepted     (smp_accepted),
        .smp_in_valid     (smp_in2_valid),
        .smp_in_eos       (smp_in2_eos),
        .smp_earlier_index({smp_in2_index1, smp_in2_index0}),
        .smp_next_space   (smp_fch_space),
        .smp_move         (smp_move2),
        .smp_retire       (smp_retire2),
        .smp_index        (smp_index2)
    );

    // Count attempts and the marker of slot 0
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_att_count <= {ATT_W{1'b0}};
            smp_eos_sent  <= 1'b0;
        end else if (smp_clear) begin
            smp_att_count <= {ATT_W{1'b0}};
            smp_eos_sent  <= 1'b0;
        end else begin
            if (smp_retire0 && !smp_in0_eos) begin
                smp_att_count <= smp_att_count + 1'b1;
            end
            if (smp_move0 && smp_in0_eos) begin
                smp_eos_sent <= 1'b1;
            end
        end
    end

    // Load slot 1
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_in1_valid  <= 1'b0;
            smp_in1_eos    <= 1'b0;
            smp_in1_index0 <= {IDX_W{1'b0}};
        end else if (smp_clear) begin
            smp_in1_valid <= 1'b0;
        end else if (smp_move0) begin
            smp_in1_valid  <= 1'b1;
            smp_in1_eos    <= smp_in0_eos;
            smp_in1_index0 <= smp_index0;
        end else if (smp_retire1) begin
            smp_in1_valid <= 1'b0;
        end
    end

    // Load slot 2, used in 3-D only
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_in2_valid  <= 1'b0;
            smp_in2_eos    <= 1'b0;
            smp_in2_index0 <= {IDX_W{1'b0}};
            smp_in2_index1 <= {IDX_W{1'b0}};
        end else if (smp_clear) begin
            smp_in2_valid <= 1'b0;
        end else if (smp_move1 && smp_3d) begin
            smp_in2_valid  <= 1'b1;
            smp_in2_eos    <= smp_in1_eos;
            smp_in2_index0 <= smp_in1_index0;
            smp_in2_index1 <= smp_index1;
        end else if (smp_retire2) begin
            smp_in2_valid <= 1'b0;
        end
    end

    // Fetch issue, one compaction read per cycle
    reg                  smp_fch_valid;
    reg                  smp_fch_eos;
    reg  [  3*IDX_W-1:0] smp_fch_idx;
    reg  [          1:0] smp_fch_pos;
    reg  [OUT_LEVEL_W:0] smp_inflight;
    wire [OUT_LEVEL_W:0] smp_out_level;
    wire                 smp_fch_last;
    wire                 smp_fch_retire;
    wire                 smp_fch_take;
    wire                 smp_credit_ok;
    wire                 smp_last_move;
    wire                 smp_last_eos;
    wire [  3*IDX_W-1:0] smp_last_idx;
    wire [    IDX_W-1:0] smp_fch_cur;
    wire                 smp_token_done;

    assign smp_fch_last = smp_fch_eos || (smp_fch_pos == (smp_3d ? 2'd2 : 2'd1));
    assign smp_fch_retire = smp_fch_valid && smp_fch_last;
    assign smp_credit_ok = ({1'b0, smp_inflight} + {1'b0, smp_out_level}) < OUT_DEPTH[OUT_LEVEL_W+1:0];
    assign smp_fch_space = (!smp_fch_valid || smp_fch_retire) && smp_credit_ok;
    assign smp_last_move = smp_3d ? smp_move2 : smp_move1;
    assign smp_last_eos = smp_3d ? smp_in2_eos : smp_in1_eos;
    assign smp_last_idx = smp_3d ?
        {smp_index2, smp_in2_index1, smp_in2_index0} :
        {{IDX_W{1'b0}}, smp_index1, smp_in1_index0};
    assign smp_fch_take = smp_last_move;
    assign smp_fch_cur = (smp_fch_pos == 2'd0) ? smp_fch_idx[0+:IDX_W] :
                       (smp_fch_pos == 2'd1) ? smp_fch_idx[IDX_W+:IDX_W] : smp_fch_idx[2*IDX_W+:IDX_W];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_fch_valid <= 1'b0;
            smp_fch_eos   <= 1'b0;
            smp_fch_idx   <= {(3 * IDX_W) {1'b0}};
            smp_fch_pos   <= 2'd0;
        end else if (smp_clear) begin
            smp_fch_valid <= 1'b0;
            smp_fch_pos   <= 2'd0;
        end else if (smp_fch_take) begin
            smp_fch_valid <= 1'b1;
            smp_fch_eos   <= smp_last_eos;
            smp_fch_idx   <= smp_last_idx;
            smp_fch_pos   <= 2'd0;
        end else if (smp_fch_retire) begin
            smp_fch_valid <= 1'b0;
        end else if (smp_fch_valid) begin
            smp_fch_pos <= smp_fch_pos + 1'b1;
        end
    end

    // Count sets between the fetch and the output queue
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_inflight <= {(OUT_LEVEL_W + 1) {1'b0}};
        end else if (smp_clear) begin
            smp_inflight <= {(OUT_LEVEL_W + 1) {1'b0}};
        end else begin
            smp_inflight <= smp_inflight + {{OUT_LEVEL_W{1'b0}}, smp_fch_take} -
                            {{OUT_LEVEL_W{1'b0}}, smp_token_done};
        end
    end

    // Fetch pipeline, one stage per cycle of store latency
    reg                          smp_fm_valid   [0:FETCH_LAT];
    reg                          smp_fm_eos     [0:FETCH_LAT];
    reg                          smp_fm_last    [0:FETCH_LAT];
    reg                          smp_fm_odd     [0:FETCH_LAT];
    reg     [               1:0] smp_fm_pos     [0:FETCH_LAT];
    reg     [       3*IDX_W-1:0] smp_fm_idx     [0:FETCH_LAT];
    reg     [HEM_CMP_ADDR_W-1:0] smp_cmp_addr_q;
    reg     [         IDX_W-1:0] smp_rd_index_q;
    integer                      stage;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (stage = 0; stage <= FETCH_LAT; stage = stage + 1) begin
                smp_fm_valid[stage] <= 1'b0;
                smp_fm_eos[stage]   <= 1'b0;
                smp_fm_last[stage]  <= 1'b0;
                smp_fm_odd[stage]   <= 1'b0;
                smp_fm_pos[stage]   <= 2'd0;
                smp_fm_idx[stage]   <= {(3 * IDX_W) {1'b0}};
            end
            smp_cmp_addr_q <= {HEM_CMP_ADDR_W{1'b0}};
            smp_rd_index_q <= {IDX_W{1'b0}};
        end else begin
            // Issue the next compaction read or the marker
            smp_fm_valid[0] <= smp_fch_valid && !smp_clear;
            smp_fm_eos[0]   <= smp_fch_eos;
            smp_fm_last[0]  <= smp_fch_last;
            smp_fm_odd[0]   <= smp_fch_cur[0];
            smp_fm_pos[0]   <= smp_fch_pos;
            smp_fm_idx[0]   <= smp_fch_idx;
            smp_cmp_addr_q  <= smp_fch_cur[IDX_W-1:1];

            // Shift the tokens along the store latency
            for (stage = 1; stage <= FETCH_LAT; stage = stage + 1) begin
                smp_fm_valid[stage] <= smp_fm_valid[stage-1] && !smp_clear;
                smp_fm_eos[stage]   <= smp_fm_eos[stage-1];
                smp_fm_last[stage]  <= smp_fm_last[stage-1];
                smp_fm_odd[stage]   <= smp_fm_odd[stage-1];
                smp_fm_pos[stage]   <= smp_fm_pos[stage-1];
                smp_fm_idx[stage]   <= smp_fm_idx[stage-1];
            end

            // Pick the input index out of the compaction word
            if (sto_cmp_valid) begin
                smp_rd_index_q <= smp_fm_odd[2] ? sto_cmp_data[2*IDX_W-1:IDX_W] : sto_cmp_data[IDX_W-1:0];
            end
        end
    end

    assign smp_cmp_valid = smp_fm_valid[0] && !smp_fm_eos[0];
    assign smp_cmp_addr  = smp_cmp_addr_q;
    assign smp_rd_valid  = smp_fm_valid[3] && !smp_fm_eos[3];
    assign smp_rd_index  = smp_rd_index_q;

    // Collect the entries of a set
    reg  [U_W-1:0] smp_asm_u0;
    reg  [U_W-1:0] smp_asm_u1;
    reg  [D_W-1:0] smp_asm_d0;
    reg  [D_W-1:0] smp_asm_d1;
    wire           smp_ret_valid;
    wire [U_W-1:0] smp_ret_u;
    wire [D_W-1:0] smp_ret_d;

    assign smp_ret_valid = smp_fm_valid[FETCH_LAT] && !smp_fm_eos[FETCH_LAT] && sto_rd_valid;
    assign smp_ret_u = sto_rd_data[ENT_UZ_MSB:ENT_UX_LSB];
    assign smp_ret_d = sto_rd_data[ENT_DOPPLER_MSB:ENT_DOPPLER_LSB];

    always @(posedge clk) begin
        if (smp_ret_valid && !smp_fm_last[FETCH_LAT]) begin
            if (smp_fm_pos[FETCH_LAT] == 2'd0) begin
                smp_asm_u0 <= smp_ret_u;
                smp_asm_d0 <= smp_ret_d;
            end else begin
                smp_asm_u1 <= smp_ret_u;
                smp_asm_d1 <= smp_ret_d;
            end
        end
    end

    // Spread check stage 0: whole set
    reg                 smp_x0_valid;
    reg                 smp_x0_eos;
    reg [  3*IDX_W-1:0] smp_x0_idx;
    reg [    3*U_W-1:0] smp_x0_u;
    // A second copy of the set, kept apart in synthesis, so that every cosine
    // register loads one multiplier
    (* keep *)
    reg [    3*U_W-1:0] smp_x0_u_copy;
    reg [    3*D_W-1:0] smp_x0_d;
    reg [HEM_COS_W-1:0] smp_x0_uz1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_x0_valid <= 1'b0;
            smp_x0_eos   <= 1'b0;
        end else begin
            smp_x0_valid <= smp_fm_valid[FETCH_LAT] && smp_fm_last[FETCH_LAT] && !smp_clear;
            if (smp_fm_valid[FETCH_LAT] && smp_fm_last[FETCH_LAT]) begin
                smp_x0_eos <= smp_fm_eos[FETCH_LAT];
            end
        end
    end

    // Keep the second z cosine apart, zero in 2-D, so that its product reads a plain register
    always @(posedge clk) begin
        if (smp_fm_valid[FETCH_LAT] && smp_fm_last[FETCH_LAT]) begin
            smp_x0_idx <= smp_fm_idx[FETCH_LAT];
            if (smp_3d) begin
                smp_x0_u   <= {smp_ret_u, smp_asm_u1, smp_asm_u0};
                smp_x0_u_copy <= {smp_ret_u, smp_asm_u1, smp_asm_u0};
                smp_x0_d   <= {smp_ret_d, smp_asm_d1, smp_asm_d0};
                smp_x0_uz1 <= smp_asm_u1[ENT_UZ_LSB+:HEM_COS_W];
            end else begin
                smp_x0_u   <= {{U_W{1'b0}}, smp_ret_u, smp_asm_u0};
                smp_x0_u_copy <= {{U_W{1'b0}}, smp_ret_u, smp_asm_u0};
                smp_x0_d   <= {{D_W{1'b0}}, smp_ret_d, smp_asm_d0};
                smp_x0_uz1 <= {HEM_COS_W{1'b0}};
            end
        end
    end

    // Spread check stage 1: pairwise products
    wire signed [  HEM_COS_W-1:0] smp_ux0 = $signed(smp_x0_u[0*U_W+ENT_UX_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uy0 = $signed(smp_x0_u[0*U_W+ENT_UY_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uz0 = $signed(smp_x0_u[0*U_W+ENT_UZ_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_ux1 = $signed(smp_x0_u[1*U_W+ENT_UX_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uy1 = $signed(smp_x0_u[1*U_W+ENT_UY_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_ux2 = $signed(smp_x0_u[2*U_W+ENT_UX_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uy2 = $signed(smp_x0_u[2*U_W+ENT_UY_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uz2 = $signed(smp_x0_u[2*U_W+ENT_UZ_LSB+:HEM_COS_W]);

    // Read the copy for the first factor of p02 and both factors of p12
    wire signed [  HEM_COS_W-1:0] smp_ux0_copy = $signed(smp_x0_u_copy[0*U_W+ENT_UX_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uy0_copy = $signed(smp_x0_u_copy[0*U_W+ENT_UY_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uz0_copy = $signed(smp_x0_u_copy[0*U_W+ENT_UZ_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_ux1_copy = $signed(smp_x0_u_copy[1*U_W+ENT_UX_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uy1_copy = $signed(smp_x0_u_copy[1*U_W+ENT_UY_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uz1_copy = $signed(smp_x0_u_copy[1*U_W+ENT_UZ_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_ux2_copy = $signed(smp_x0_u_copy[2*U_W+ENT_UX_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uy2_copy = $signed(smp_x0_u_copy[2*U_W+ENT_UY_LSB+:HEM_COS_W]);
    wire signed [  HEM_COS_W-1:0] smp_uz2_copy = $signed(smp_x0_u_copy[2*U_W+ENT_UZ_LSB+:HEM_COS_W]);

    wire signed [  HEM_COS_W-1:0] smp_uz1_3d = $signed(smp_x0_uz1);

    reg                           smp_x1_valid;
    reg                           smp_x1_eos;
    reg         [    3*IDX_W-1:0] smp_x1_idx;
    reg         [      3*U_W-1:0] smp_x1_u;
    reg         [      3*D_W-1:0] smp_x1_d;
    reg signed  [2*HEM_COS_W-1:0] smp_p01x;
    reg signed  [2*HEM_COS_W-1:0] smp_p01y;
    reg signed  [2*HEM_COS_W-1:0] smp_p01z;
    reg signed  [2*HEM_COS_W-1:0] smp_p02x;
    reg signed  [2*HEM_COS_W-1:0] smp_p02y;
    reg signed  [2*HEM_COS_W-1:0] smp_p02z;
    reg signed  [2*HEM_COS_W-1:0] smp_p12x;
    reg signed  [2*HEM_COS_W-1:0] smp_p12y;
    reg signed  [2*HEM_COS_W-1:0] smp_p12z;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_x1_valid <= 1'b0;
            smp_x1_eos   <= 1'b0;
        end else begin
            smp_x1_valid <= smp_x0_valid && !smp_clear;
            smp_x1_eos   <= smp_x0_eos;
        end
    end

    always @(posedge clk) begin
        smp_x1_idx <= smp_x0_idx;
        smp_x1_u   <= smp_x0_u;
        smp_x1_d   <= smp_x0_d;
        smp_p01x   <= smp_ux0 * smp_ux1;
        smp_p01y   <= smp_uy0 * smp_uy1;
        smp_p01z   <= smp_uz0 * smp_uz1_3d;
        smp_p02x   <= smp_ux0_copy * smp_ux2;
        smp_p02y   <= smp_uy0_copy * smp_uy2;
        smp_p02z   <= smp_uz0_copy * smp_uz2;
        smp_p12x   <= smp_ux1_copy * smp_ux2_copy;
        smp_p12y   <= smp_uy1_copy * smp_uy2_copy;
        smp_p12z   <= smp_uz1_copy * smp_uz2_copy;
    end

    // Spread check stage 2: exact dot products
    reg                      smp_x2_valid;
    reg                      smp_x2_eos;
    reg        [3*IDX_W-1:0] smp_x2_idx;
    reg        [  3*U_W-1:0] smp_x2_u;
    reg        [  3*D_W-1:0] smp_x2_d;
    reg signed [  DOT_W-1:0] smp_dot01;
    reg signed [  DOT_W-1:0] smp_dot02;
    reg signed [  DOT_W-1:0] smp_dot12;

    // Reduce three products to two, then add carry-select
    function [2*DOT_W-1:0] carry_save;
        input signed [2*HEM_COS_W-1:0] first;
        input signed [2*HEM_COS_W-1:0] second;
        input signed [2*HEM_COS_W-1:0] third;
        reg [DOT_W-1:0] a;
        reg [DOT_W-1:0] b;
        reg [DOT_W-1:0] c;
        reg [DOT_W-2:0] carry;
        begin
            a = {{(DOT_W - 2 * HEM_COS_W) {first[2*HEM_COS_W-1]}}, first};
            b = {{(DOT_W - 2 * HEM_COS_W) {second[2*HEM_COS_W-1]}}, second};
            c = {{(DOT_W - 2 * HEM_COS_W) {third[2*HEM_COS_W-1]}}, third};
            carry = (a[DOT_W-2:0] & b[DOT_W-2:0]) | (a[DOT_W-2:0] & c[DOT_W-2:0]) |
              (b[DOT_W-2:0] & c[DOT_W-2:0]);
            carry_save = {carry, 1'b0, a ^ b ^ c};
        end
    endfunction

    wire [2*DOT_W-1:0] smp_cs01;
    wire [2*DOT_W-1:0] smp_cs02;
    wire [2*DOT_W-1:0] smp_cs12;
    wire [  DOT_W-1:0] smp_dot01_sum;
    wire [  DOT_W-1:0] smp_dot02_sum;
    wire [  DOT_W-1:0] smp_dot12_sum;

    assign smp_cs01 = carry_save(smp_p01x, smp_p01y, smp_p01z);
    assign smp_cs02 = carry_save(smp_p02x, smp_p02y, smp_p02z);
    assign smp_cs12 = carry_save(smp_p12x, smp_p12y, smp_p12z);

    hem_add_cs #(
        .WIDTH(DOT_W),
        .SPLIT(DOT_W / 2)
    ) u_dot01 (
        .a  (smp_cs01[DOT_W-1:0]),
        .b  (smp_cs01[2*DOT_W-1:DOT_W]),
        .sum(smp_dot01_sum)
    );

    hem_add_cs #(
        .WIDTH(DOT_W),
        .SPLIT(DOT_W / 2)
    ) u_dot02 (
        .a  (smp_cs02[DOT_W-1:0]),
        .b  (smp_cs02[2*DOT_W-1:DOT_W]),
        .sum(smp_dot02_sum)
    );

    hem_add_cs #(
        .WIDTH(DOT_W),
        .SPLIT(DOT_W / 2)
    ) u_dot12 (
        .a  (smp_cs12[DOT_W-1:0]),
        .b  (smp_cs12[2*DOT_W-1:DOT_W]),
        .sum(smp_dot12_sum)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_x2_valid <= 1'b0;
            smp_x2_eos   <= 1'b0;
        end else begin
            smp_x2_valid <= smp_x1_valid && !smp_clear;
            smp_x2_eos   <= smp_x1_eos;
        end
    end

    always @(posedge clk) begin
        smp_x2_idx <= smp_x1_idx;
        smp_x2_u   <= smp_x1_u;
        smp_x2_d   <= smp_x1_d;
        smp_dot01  <= $signed(smp_dot01_sum);
        smp_dot02  <= $signed(smp_dot02_sum);
        smp_dot12  <= $signed(smp_dot12_sum);
    end

    // Reject pairs closer than the spread limit
    wire signed [DOT_W-1:0] smp_limit_pos;
    wire signed [DOT_W-1:0] smp_limit_neg;
    wire                    smp_rej01;
    wire                    smp_rej02;
    wire                    smp_rej12;
    wire                    smp_reject;
    wire                    smp_push;
    reg         [ATT_W-1:0] smp_ordinal;

    assign smp_limit_pos = $signed(
        {{(DOT_W - HEM_COS_W - HEM_COS_FRAC) {1'b0}}, reg_spread_cos, {HEM_COS_FRAC{1'b0}}}
    );
    assign smp_limit_neg = -smp_limit_pos;
    assign smp_rej01 = (smp_dot01 > smp_limit_pos) || (smp_dot01 < smp_limit_neg);
    assign smp_rej02 = (smp_dot02 > smp_limit_pos) || (smp_dot02 < smp_limit_neg);
    assign smp_rej12 = (smp_dot12 > smp_limit_pos) || (smp_dot12 < smp_limit_neg);
    assign smp_reject = smp_rej01 || (smp_3d && (smp_rej02 || smp_rej12));
    assign smp_token_done = smp_x2_valid && !smp_clear;
    assign smp_push = smp_token_done && (smp_x2_eos || !smp_reject);

    // Number the delivered sets
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            smp_ordinal <= {ATT_W{1'b0}};
        end else if (smp_clear) begin
            smp_ordinal <= {ATT_W{1'b0}};
        end else if (smp_push && !smp_x2_eos) begin
            smp_ordinal <= smp_ordinal + 1'b1;
        end
    end

    // Output queue, tagged with the fit so that a stop drops stale sets
    wire [OUT_W-1:0] smp_out_push_data;
    wire [OUT_W-1:0] smp_out_pop_data;
    // Credits keep the queue from filling, so its full flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-but-set-net
    wire             smp_out_full;
    // slang lint_on unused-but-set-net
    /* verilator lint_on UNUSEDSIGNAL */
    wire             smp_out_empty;
    wire             smp_out_pop;
    wire             smp_out_current;

    assign smp_out_push_data = {
        smp_gen,
        smp_x2_eos,
        smp_x2_eos ? {ATT_W{1'b0}} : smp_ordinal,
        smp_x2_idx,
        smp_x2_u,
        smp_x2_d
    };
    assign smp_out_current = !smp_out_empty && smp_active && (smp_out_pop_data[OUT_W-1] == smp_gen);
    assign smp_out_pop = !smp_out_empty && (!smp_out_current || slv_set_ready);

    hem_fifo #(
        .WIDTH(OUT_W),
        .DEPTH(OUT_DEPTH)
    ) u_out_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (smp_push),
        .push_data(smp_out_push_data),
        .full     (smp_out_full),
        .pop      (smp_out_pop),
        .pop_data (smp_out_pop_data),
        .empty    (smp_out_empty),
        .level    (smp_out_level)
    );

    // Present the head set
    assign smp_set_valid = smp_out_current;
    assign smp_set_eos = smp_out_pop_data[OUT_W-2];
    assign smp_set_ordinal = smp_out_pop_data[OUT_W-3-:ATT_W];
    assign smp_set_index = smp_out_pop_data[3*U_W+3*D_W+:3*IDX_W];
    assign smp_set_u = smp_out_pop_data[3*D_W+:3*U_W];
    assign smp_set_doppler = smp_out_pop_data[3*D_W-1:0];

endmodule
