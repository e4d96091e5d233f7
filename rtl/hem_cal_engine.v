// Calibration arithmetic engine

module hem_cal_engine (
    clk,
    rst_n,
    eng_start,
    eng_clear,
    eng_clear_valid,
    eng_sensor_count,
    eng_fit3d,
    eng_apply,
    eng_forget,
    eng_sigma,
    eng_gate,
    eng_eps,
    eng_var_thr,
    eng_alat,
    eng_min_speed,
    eng_limit,
    eng_prior_valid,
    eng_prior_speed,
    eng_prior_yaw,
    eng_usable,
    eng_vel,
    eng_info,
    eng_pred,
    eng_kind,
    eng_vert,
    eng_geom,
    eng_corr,
    eng_gjob_start,
    eng_gjob_kind,
    eng_gjob_sensor,
    eng_gjob_count,
    eng_gjob_enough,
    eng_gjob_held,
    eng_gjob_sums,
    eng_gjob_planes,
    eng_gjob_held_all,
    eng_gnd_noise,
    eng_gnd_suspect,
    eng_ground_z,
    eng_mount,
    eng_gnd_frame,
    eng_gnd_rows,
    eng_gnd_sigma,
    eng_gnd_gate,
    eng_busy,
    eng_done,
    eng_res_valid,
    eng_res_sensor,
    eng_res_updated,
    eng_res_gated,
    eng_res_prior_ref,
    eng_res_alat_refused,
    eng_res_observed,
    eng_res_beyond,
    eng_res_target,
    eng_res_gnd_updated,
    eng_res_gnd_gated,
    eng_gjob_done,
    eng_gjob_valid,
    eng_gjob_plane,
    eng_gjob_held_out,
    eng_gjob_words,
    eng_gjob_road,
    eng_gjob_suspect,
    eng_gjob_ref,
    eng_gjob_rows
);

    `include "hem_params.vh"
    `include "hem_cal.vh"
    `include "hem_cal_program.vh"
    `include "hem_ground.vh"
    `include "hem_ground_program.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer S = HEM_SENSORS;
    localparam integer AXES = CAL_AXES;
    localparam integer N = HEM_LDL_MAX_N;
    localparam integer TRI = HEM_LDL_TRI;
    localparam integer FIX_W = 48;
    localparam integer ANGLE_W = CAL_ANGLE_W;
    localparam integer FLAGS = 1 << CLE_FLAG_W;
    localparam integer HIGH_W = CLE_ADDR_W - 2;
    localparam integer HIGH_COUNT = 1 << HIGH_W;
    localparam integer HIGH_BASE = (1 << CLE_ADDR_W) - HIGH_COUNT;
    localparam integer INFO_W = 6 * FW;
    localparam integer IN_FLAGS = S * CLE_INPUTS_PER_SENSOR;
    localparam integer TAG_W = 3;
    localparam integer WORDS = 1 << TAG_W;
    localparam integer COUT_W = 40;
    localparam integer SOLVE_N = 3;
    localparam integer PC_W = GRP_PC_W;
    localparam integer SUM_W = 48;
    localparam integer FIELD_W = GND_PLANE_FIELD_W;
    localparam integer GND_IN_FLAGS = GRP_IN_ROW1 + S - GRP_IN_HELD_A;

    input wire clk;
    input wire rst_n;
    input wire eng_start;
    input wire [S-1:0] eng_clear;
    input wire eng_clear_valid;
    input wire [2:0] eng_sensor_count;
    input wire eng_fit3d;
    input wire eng_apply;
    input wire [3:0] eng_forget;
    input wire [23:0] eng_sigma;
    input wire [15:0] eng_gate;
    input wire [23:0] eng_eps;
    input wire [23:0] eng_var_thr;
    input wire [15:0] eng_alat;
    input wire [15:0] eng_min_speed;
    input wire [14:0] eng_limit;
    input wire eng_prior_valid;
    input wire [19:0] eng_prior_speed;
    input wire [19:0] eng_prior_yaw;
    input wire [S-1:0] eng_usable;
    input wire [S*3*HEM_VEL_W-1:0] eng_vel;
    input wire [S*INFO_W-1:0] eng_info;
    input wire [S*CAL_PRED_W-1:0] eng_pred;
    input wire [S*CAL_KIND_W-1:0] eng_kind;
    input wire [S-1:0] eng_vert;
    input wire [S*CAL_GEOM_W-1:0] eng_geom;
    input wire [S*CAL_CORR_W-1:0] eng_corr;
    output wire eng_busy;
    output wire eng_done;
    output reg eng_res_valid;
    output reg [2:0] eng_res_sensor;
    output reg eng_res_updated;
    output reg eng_res_gated;
    output reg eng_res_prior_ref;
    output reg eng_res_alat_refused;
    output reg [AXES-1:0] eng_res_observed;
    output reg [AXES-1:0] eng_res_beyond;
    output reg [AXES*ANGLE_W-1:0] eng_res_target;
    input wire eng_gjob_start;
    input wire [GND_JOB_KIND_W-1:0] eng_gjob_kind;
    input wire [2:0] eng_gjob_sensor;
    input wire [12:0] eng_gjob_count;
    input wire eng_gjob_enough;
    input wire [1:0] eng_gjob_held;
    input wire [10*SUM_W-1:0] eng_gjob_sums;
    input wire [S-1:0] eng_gjob_planes;
    input wire [2*S-1:0] eng_gjob_held_all;
    input wire [15:0] eng_gnd_noise;
    input wire [11:0] eng_gnd_suspect;
    input wire [15:0] eng_ground_z;
    input wire [S*48-1:0] eng_mount;
    input wire eng_gnd_frame;
    input wire [2*S-1:0] eng_gnd_rows;
    input wire [23:0] eng_gnd_sigma;
    input wire [15:0] eng_gnd_gate;
    output reg eng_res_gnd_updated;
    output reg eng_res_gnd_gated;
    output reg eng_gjob_done;
    output reg eng_gjob_valid;
    output reg [GND_PLANE_W-1:0] eng_gjob_plane;
    output reg [1:0] eng_gjob_held_out;
    output reg [GND_JOB_WORDS_W-1:0] eng_gjob_words;
    output reg [GND_ROAD_JOB_W-1:0] eng_gjob_road;
    output reg [S-1:0] eng_gjob_suspect;
    output reg [S-1:0] eng_gjob_ref;
    output reg [2*S-1:0] eng_gjob_rows;

    // Engine at issue and in its stages
    wire    [                   PC_W-1:0] cle_fetch_pc;
    reg     [                   PC_W-1:0] cle_entry;
    wire                                  cle_start;
    wire                                  cle_engine_done;
    wire    [             CLE_INST_W-1:0] cle_fetch_inst;
    wire                                  cle_execute;
    wire    [               CLE_OP_W-1:0] cle_op;
    // Results and angle words are named by the low bits of the destination
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [             CLE_ADDR_W-1:0] cle_dst;
    wire    [              CLE_IMM_W-1:0] cle_imm;
    wire    [              CLE_IMM_W-1:0] cle_ldl_imm;
    wire    [             CLE_ADDR_W-1:0] cle_rd_a;
    /* verilator lint_on UNUSEDSIGNAL */

    // Flags
    wire    [                  FLAGS-1:0] cle_flag;
    wire    [                  FLAGS-1:0] cle_flag_pending;
    wire    [      CLE_PROGRAM_FLAGS-1:0] cle_flag_reg;
    wire    [      CLE_PROGRAM_FLAGS-1:0] cle_flag_busy;
    wire    [               IN_FLAGS-1:0] cle_in_flags;
    wire    [           GND_IN_FLAGS-1:0] cle_gnd_flags;
    reg     [                        S:1] cle_vs_at_least;
    reg     [                        3:0] cle_vs_count;
    wire                                  cle_ldl_run;
    // The solve of n = 3 leaves the entries of states 3 and 4 at zero
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [                      N-1:0] cle_ldl_failed;
    wire    [                   N*FW-1:0] cle_ldl_x;
    wire    [                 TRI*FW-1:0] cle_ldl_p;
    /* verilator lint_on UNUSEDSIGNAL */

    // Holds and operations of the job
    reg                                   cle_job_ready;
    wire                                  cle_issue_cout;
    wire                                  cle_issue_res;

    // Sources
    wire    [          HIGH_COUNT*FW-1:0] cle_high;
    wire    [                  FIX_W-1:0] cle_fix_value;
    wire    [                        7:0] cle_fix_exp;

    // Result words of the conversions out
    wire                                  cle_cout_valid;
    wire    [                 COUT_W-1:0] cle_cout_value;
    wire    [                  TAG_W-1:0] cle_cout_tag;
    reg     [                ANGLE_W-1:0] cle_word         [      0:AXES-1];
    reg     [                  WORDS-1:0] cle_word_pending;
    reg     [                 COUT_W-1:0] cle_gword        [     0:WORDS-1];

    // Ground job in the engine, and a pass job without a plane
    reg                                   cle_gjob_run;
    reg                                   cle_gjob_skip;
    reg                                   cle_step_ground;
    wire                                  cle_engine_busy;
    wire                                  cle_ldl_ground;
    wire    [                      N-1:0] cle_ldl_held;
    // A saturated angle word leaves its high bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [                 COUT_W-1:0] cle_angle_full;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [                ANGLE_W-1:0] cle_angle;
    wire    [                 COUT_W-1:0] cle_sat        [     0:WORDS-1];
    wire    [                 COUT_W-1:0] cle_road           [     0:WORDS-1];
    wire    [                       31:0] cle_road_stat;
    wire    [                      S-1:0] cle_used;
    wire                                  cle_word_busy;
    integer                               axis;

    // Solve of a sensor
    wire    [  2*CLE_REGION_WORDS*FW-1:0] cle_region_words;
    wire    [    CLE_REGION_WORDS*FW-1:0] cle_ldl_inputs;
    wire    [                 TRI*FW-1:0] cle_ldl_matrix;
    wire    [                   N*FW-1:0] cle_ldl_rhs;

    // Flags of the result
    reg     [       CLE_SENSOR_FLAGS-1:0] cle_res_flags;
    reg                                   cle_res_prior;
    reg                                   cle_res_gnd_updated;
    reg                                   cle_res_gnd_gated;
    integer                               sensor;

    genvar gi;

    // Program table

    // Program flags, then the inputs, the solve's failed set and the constants
    assign cle_flag = {
        {(FLAGS - GRP_IN_ROW1 - S) {1'b0}},
        cle_gnd_flags,
        {(GRP_IN_HELD_A - CLE_FLAG_APPLY - 1) {1'b0}},
        eng_apply,
        eng_prior_valid,
        |eng_forget,
        1'b1,
        cle_ldl_failed[AXES-1:0],
        cle_in_flags,
        cle_flag_reg
    };
    assign cle_flag_pending = {
        {(FLAGS - CLE_FLAG_TRUE) {1'b0}}, {AXES{cle_ldl_run}}, {IN_FLAGS{1'b0}}, cle_flag_busy
    };

    // Ground inputs: job mask, job sensor, planes and their held slopes, counts of planes, rows
    always @(*) begin
        cle_vs_count = 4'd0;
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin
            cle_vs_count = cle_vs_count + {3'd0, eng_gjob_planes[sensor]};
        end
        for (sensor = 1; sensor <= S; sensor = sensor + 1) begin
            cle_vs_at_least[sensor] = cle_vs_count >= sensor[3:0];
        end
    end

    generate
        for (gi = 0; gi < S; gi = gi + 1) begin : g_gnd_flags
            assign cle_gnd_flags[GRP_IN_SENSOR-GRP_IN_HELD_A+gi] = eng_gjob_sensor == gi;
            assign cle_gnd_flags[GRP_IN_PLANE-GRP_IN_HELD_A+gi] = eng_gjob_planes[gi];
            assign cle_gnd_flags[GRP_IN_HA-GRP_IN_HELD_A+gi] = eng_gjob_held_all[2*gi];
            assign cle_gnd_flags[GRP_IN_HB-GRP_IN_HELD_A+gi] = eng_gjob_held_all[2*gi+1];
            assign cle_gnd_flags[GRP_IN_VS_GE-GRP_IN_HELD_A+gi] = cle_vs_at_least[gi+1];
            assign cle_gnd_flags[GRP_IN_ROW0-GRP_IN_HELD_A+gi] = eng_gnd_rows[2*gi];
            assign cle_gnd_flags[GRP_IN_ROW1-GRP_IN_HELD_A+gi] = eng_gnd_rows[2*gi+1];
        end
    endgenerate
    assign cle_gnd_flags[1:0] = eng_gjob_held;

    // A conversion out waits for its word, a result for every word and flag
    assign cle_word_busy = cle_word_pending[cle_dst[TAG_W-1:0]];

    always @(*) begin
        case (cle_op)
            CLE_OP_COUT: cle_job_ready = ~cle_word_busy;
            CLE_OP_RES: cle_job_ready = ~|cle_word_pending & ~|cle_flag_busy;
            default: cle_job_ready = 1'b1;
        endcase
    end

    assign cle_issue_cout = cle_execute & (cle_op == CLE_OP_COUT);
    assign cle_issue_res = cle_execute & (cle_op == CLE_OP_RES);

    // Read-only sources at the top of the address space
    generate
        for (gi = 0; gi < HIGH_COUNT; gi = gi + 1) begin : g_high
            localparam integer ADDR = HIGH_BASE + gi;
            if (ADDR >= CLE_SRC_INFO && ADDR < CLE_SRC_PRED) begin : g_info
                assign cle_high[gi*FW+:FW] = eng_info[(ADDR-CLE_SRC_INFO)*FW+:FW];
            end else if (ADDR >= CLE_SRC_PRED && ADDR < CLE_SRC_LDL_X) begin : g_pred
                assign cle_high[gi*FW+:FW] = eng_pred[(ADDR-CLE_SRC_PRED)*FW+:FW];
            end else if (ADDR >= CLE_SRC_LDL_X && ADDR < CLE_SRC_LDL_P) begin : g_x
                assign cle_high[gi*FW+:FW] = cle_ldl_x[(ADDR-CLE_SRC_LDL_X)*FW+:FW];
            end else if (ADDR >= CLE_SRC_LDL_P && ADDR < CLE_SRC_CONST) begin : g_p
                localparam integer PAIR = ADDR - CLE_SRC_LDL_P;
                localparam integer ROW = (PAIR < 3) ? 0 : (PAIR < 5) ? 1 : 2;
                localparam integer COLUMN = (PAIR < 3) ? PAIR : (PAIR < 5) ? PAIR - 2 : 2;
                localparam integer SLOT = ROW * N - ROW * (ROW - 1) / 2 + COLUMN - ROW;
                assign cle_high[gi*FW+:FW] = cle_ldl_p[SLOT*FW+:FW];
            end else if (ADDR >= CLE_SRC_CONST && ADDR < CLE_SRC_CONST + CLE_CONST_COUNT) begin : g_const
                localparam integer INDEX = ADDR - CLE_SRC_CONST;
                assign cle_high[gi*FW+:FW] = hem_cal_const(INDEX[2:0]);
            end else if (ADDR == GRP_SRC_CONST) begin : g_ground_const
                assign cle_high[gi*FW+:FW] = hem_ground_const(3'd0);
            end else begin : g_zero
                assign cle_high[gi*FW+:FW] = HEM_FLT_ZERO;
            end
        end
    endgenerate

    // Fixed-point sources of the conversions and flags of the inputs
    hem_cal_operands u_operands (
        .eng_sensor_count(eng_sensor_count),
        .eng_fit3d       (eng_fit3d),
        .eng_forget      (eng_forget),
        .eng_sigma       (eng_sigma),
        .eng_gate        (eng_gate),
        .eng_eps         (eng_eps),
        .eng_var_thr     (eng_var_thr),
        .eng_alat        (eng_alat),
        .eng_min_speed   (eng_min_speed),
        .eng_limit       (eng_limit),
        .eng_prior_speed (eng_prior_speed),
        .eng_prior_yaw   (eng_prior_yaw),
        .eng_usable      (eng_usable),
        .eng_vel         (eng_vel),
        .eng_kind        (eng_kind),
        .eng_vert        (eng_vert),
        .eng_geom        (eng_geom),
        .eng_corr        (eng_corr),
        .eng_gjob_sensor (eng_gjob_sensor),
        .eng_gjob_count  (eng_gjob_count),
        .eng_gjob_sums   (eng_gjob_sums),
        .eng_gnd_noise   (eng_gnd_noise),
        .eng_gnd_suspect (eng_gnd_suspect),
        .eng_ground_z    (eng_ground_z),
        .eng_mount       (eng_mount),
        .eng_gnd_sigma   (eng_gnd_sigma),
        .eng_gnd_gate    (eng_gnd_gate),
        .clo_select      (cle_rd_a[6:0]),
        .clo_fix_value   (cle_fix_value),
        .clo_fix_exp     (cle_fix_exp),
        .clo_in_flags    (cle_in_flags)
    );

    // Place the 3 x 3 system of the solve's region in the 5 x 5 upper triangle
    assign cle_ldl_inputs = cle_ldl_imm[0] ? cle_region_words[CLE_REGION_WORDS*FW+:CLE_REGION_WORDS*FW] :
        cle_region_words[0+:CLE_REGION_WORDS*FW];
    assign cle_ldl_matrix = {
        {(TRI - 10) * FW{1'b0}},
        cle_ldl_inputs[5*FW+:FW],
        {2 * FW{1'b0}},
        cle_ldl_inputs[3*FW+:2*FW],
        {2 * FW{1'b0}},
        cle_ldl_inputs[0+:3*FW]
    };
    assign cle_ldl_rhs = {{(N - SOLVE_N) * FW{1'b0}}, cle_ldl_inputs[6*FW+:SOLVE_N*FW]};

    // Entry of the step or of a ground job, and the table of the address
    assign cle_start = eng_start | (eng_gjob_start & eng_gjob_enough);

    always @(*) begin
        if (!eng_gjob_start) begin
            cle_entry = eng_gnd_frame ? GRP_STEP_BASE[PC_W-1:0] : {PC_W{1'b0}};
        end else begin
            case (eng_gjob_kind)
                GND_JOB_PASS1: cle_entry = GRP_ENTRY_PASS1[PC_W-1:0];
                GND_JOB_PASS2: cle_entry = GRP_ENTRY_PASS2[PC_W-1:0];
                default: cle_entry = GRP_ENTRY_FUSED[PC_W-1:0];
            endcase
        end
    end

    assign cle_fetch_inst = (cle_fetch_pc < GRP_PC_BASE[PC_W-1:0]) ? hem_cal_fetch(cle_fetch_pc[CLE_PC_W-1:0]) :
        (cle_fetch_pc < GRP_STEP_BASE[PC_W-1:0]) ? hem_ground_fetch(cle_fetch_pc[CLE_PC_W-1:0] - GRP_PC_BASE[CLE_PC_W-1:0]) :
        hem_ground_step_fetch(cle_fetch_pc[CLE_PC_W-1:0] - GRP_STEP_BASE[CLE_PC_W-1:0]);

    // Solve settings from the immediate: the step's, or a ground solve with the relative test
    assign cle_ldl_ground = cle_ldl_imm[GRP_LDL_GROUND];
    assign cle_ldl_held = {
        {(N - 3) {1'b0}}, {2{cle_ldl_ground & cle_ldl_imm[GRP_LDL_INVERSE]}} & eng_gjob_held, 1'b0
    };

    hem_float_engine #(
        .PC_W            (PC_W),
        .OP_W            (CLE_OP_W),
        .ADDR_W          (CLE_ADDR_W),
        .FLAG_W          (CLE_FLAG_W),
        .IMM_W           (CLE_IMM_W),
        .ABS_EN          (1),
        .OP_END          (CLE_OP_END),
        .OP_MUL          (CLE_OP_MUL),
        .OP_ADD          (CLE_OP_ADD),
        .OP_RECIP        (CLE_OP_RECIP),
        .OP_COPY         (CLE_OP_COPY),
        .OP_CIN          (CLE_OP_CIN),
        .OP_COUT         (CLE_OP_COUT),
        .OP_CMP          (CLE_OP_CMP),
        .OP_FLAG         (CLE_OP_FLAG),
        .OP_LDL          (CLE_OP_LDL),
        .OP_JUMP         (CLE_OP_NOP),
        .JUMP_EN         (0),
        .CMP_LT          (CLE_CMP_LT),
        .CMP_LE          (CLE_CMP_LE),
        .FOP_AND         (CLE_FOP_AND),
        .FOP_OR          (CLE_FOP_OR),
        .FLAG_XOR        (0),
        .FLAG_DST_W      (CLE_ADDR_W),
        .EQ_BITWISE      (1),
        .ZERO_SIGN_CLEAR (1),
        .REG_COUNT       (GRP_REG_COUNT),
        .CLEAR_WORDS     (CLE_STATE_COUNT),
        .CLEAR_GROUP     (CLE_STATE_WORDS),
        .CLEARS          (S),
        .PROGRAM_FLAGS   (CLE_PROGRAM_FLAGS),
        .REGION_BASE     (CLE_REGION_BASE),
        .REGION_WORDS    (CLE_REGION_WORDS),
        .REGIONS         (2),
        .LDL_SRC_BASE    (CLE_SRC_LDL_X),
        .LDL_SRC_COUNT   (CLE_SRC_CONST - CLE_SRC_LDL_X),
        .LDL_FAILED_CLEAR(1),
        .FIX_W           (FIX_W),
        .COUT_W          (COUT_W),
        .COUT_TAG_W      (TAG_W)
    ) u_engine (
        .clk             (clk),
        .rst_n           (rst_n),
        .fen_start       (cle_start),
        .fen_entry       (cle_entry),
        .fen_fetch_pc    (cle_fetch_pc),
        .fen_fetch_inst  (cle_fetch_inst),
        .fen_clear_valid (eng_clear_valid),
        .fen_clear       (eng_clear),
        .fen_flag        (cle_flag),
        .fen_flag_pending(cle_flag_pending),
        .fen_job_ready   (cle_job_ready),
        .fen_job_read    (1'b0),
        .fen_job_quiet   (~|cle_word_pending),
        .fen_ex_convert  (1'b0),
        .fen_high        (cle_high),
        .fen_fix_value   (cle_fix_value),
        .fen_fix_exp     (cle_fix_exp),
        .fen_ldl_n       (SOLVE_N[HEM_LDL_N_W-1:0]),
        .fen_ldl_held    (cle_ldl_held),
        .fen_ldl_inverse (~cle_ldl_ground | cle_ldl_imm[GRP_LDL_INVERSE]),
        .fen_ldl_rel_off (~cle_ldl_ground),
        .fen_ldl_matrix  (cle_ldl_matrix),
        .fen_ldl_rhs     (cle_ldl_rhs),
        .fen_ldl_fallback({N * FW{1'b0}}),
        .fen_busy        (cle_engine_busy),
        .fen_done        (cle_engine_done),
        .fen_execute     (cle_execute),
        .fen_op          (cle_op),
        .fen_dst         (cle_dst),
        .fen_imm         (cle_imm),
        .fen_rd_a        (cle_rd_a),
        .fen_cout_valid  (cle_cout_valid),
        .fen_cout_value  (cle_cout_value),
        .fen_cout_tag    (cle_cout_tag),
        .fen_flag_reg    (cle_flag_reg),
        .fen_flag_busy   (cle_flag_busy),
        .fen_ldl_run     (cle_ldl_run),
        .fen_ldl_imm     (cle_ldl_imm),
        .fen_ldl_failed  (cle_ldl_failed),
        .fen_ldl_x       (cle_ldl_x),
        .fen_ldl_p       (cle_ldl_p),
        .fen_region_words(cle_region_words),
        // slang lint_off empty-output-connection
        /* verilator lint_off PINCONNECTEMPTY */
        .fen_src_a       (),
        .fen_src_b       (),
        .fen_wait_a      (),
        .fen_rd_valid    (),
        .fen_ex_valid    (),
        .fen_ex_op       (),
        .fen_ex_dst      ()
        /* verilator lint_on PINCONNECTEMPTY */
        // slang lint_on empty-output-connection
    );

    // G_VAR is the variance word limited to 32 bits
    function [31:0] var_word;
        input [COUT_W-1:0] value;
        begin
            var_word = (value[COUT_W-1] || |value[COUT_W-2:32]) ? 32'hFFFF_FFFF : value[31:0];
        end
    endfunction

    // Saturate a conversion out to a narrower signed word
    function [COUT_W-1:0] sat_word;
        input [COUT_W-1:0] value;
        input integer width;
        reg [COUT_W-1:0] high;
        reg [COUT_W-1:0] low;
        begin
            high = ({{(COUT_W - 1) {1'b0}}, 1'b1} << (width - 1)) - 1'b1;
            low  = ~high;
            if ($signed(value) > $signed(high)) sat_word = high;
            else if ($signed(value) < $signed(low)) sat_word = low;
            else sat_word = value;
        end
    endfunction

    assign cle_angle_full = sat_word(cle_cout_value, ANGLE_W);
    assign cle_angle = cle_angle_full[ANGLE_W-1:0];

    // Words out: binary angles of the estimate, and the words of a ground job
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cle_word_pending <= {WORDS{1'b0}};
        end else begin
            for (axis = 0; axis < WORDS; axis = axis + 1) begin
                if (cle_issue_cout && cle_dst[TAG_W-1:0] == axis[TAG_W-1:0]) begin
                    cle_word_pending[axis] <= 1'b1;
                end else if (cle_cout_valid && cle_cout_tag == axis[TAG_W-1:0]) begin
                    cle_word_pending[axis] <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        for (axis = 0; axis < AXES; axis = axis + 1) begin
            if (cle_cout_valid && cle_cout_tag == axis[TAG_W-1:0]) cle_word[axis] <= cle_angle;
        end
    end

    // Ground words start at zero with every job
    always @(posedge clk) begin
        for (axis = 0; axis < WORDS; axis = axis + 1) begin
            if (eng_gjob_start) begin
                cle_gword[axis] <= {COUT_W{1'b0}};
            end else if (cle_cout_valid && cle_cout_tag == axis[TAG_W-1:0]) begin
                cle_gword[axis] <= cle_cout_value;
            end
        end
    end

    // Flags of the sensor of a result
    always @(*) begin
        cle_res_flags = {CLE_SENSOR_FLAGS{1'b0}};
        cle_res_prior = 1'b0;
        cle_res_gnd_updated = 1'b0;
        cle_res_gnd_gated = 1'b0;
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin
            if (cle_imm[2:0] == sensor[2:0]) begin
                cle_res_flags = cle_flag_reg[sensor*CLE_SENSOR_FLAGS+:CLE_SENSOR_FLAGS];
                cle_res_prior = cle_in_flags[sensor*CLE_INPUTS_PER_SENSOR+CLE_IN_PRIOR];
                cle_res_gnd_updated = cle_flag_reg[GRP_FLAG_GND_UPDATED+sensor];
                cle_res_gnd_gated = cle_flag_reg[GRP_FLAG_GND_GATED+sensor];
            end
        end
    end

    // Result of a sensor
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            eng_res_valid <= 1'b0;
        end else begin
            eng_res_valid <= cle_issue_res;
        end
    end

    always @(posedge clk) begin
        if (cle_issue_res) begin
            eng_res_sensor       <= cle_imm[2:0];
            eng_res_updated      <= cle_res_flags[CLE_FLAG_UPDATED];
            eng_res_gated        <= cle_res_flags[CLE_FLAG_GATED];
            eng_res_prior_ref    <= cle_res_prior & cle_res_flags[CLE_FLAG_CAND];
            eng_res_alat_refused <= cle_res_prior & cle_flag_reg[CLE_FLAG_REFUSED];
            eng_res_observed     <= cle_res_flags[CLE_FLAG_OBS0+:AXES] & {AXES{cle_res_flags[CLE_FLAG_UPDATED]}};
            eng_res_beyond       <= cle_res_flags[CLE_FLAG_BEYOND0+:AXES] & {AXES{cle_res_flags[CLE_FLAG_UPDATED]}};
            eng_res_target       <= {cle_word[2], cle_word[1], cle_word[0]};
            eng_res_gnd_updated  <= cle_step_ground & cle_res_gnd_updated;
            eng_res_gnd_gated    <= cle_step_ground & cle_res_gnd_gated;
        end
    end

    // Kind of work in the engine: a step with or without ground rows, or a ground job
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cle_gjob_run    <= 1'b0;
            cle_gjob_skip   <= 1'b0;
            cle_step_ground <= 1'b0;
        end else begin
            cle_gjob_skip <= eng_gjob_start & ~eng_gjob_enough;
            if (eng_gjob_start) begin
                cle_gjob_run <= eng_gjob_enough;
            end else if (cle_engine_done) begin
                cle_gjob_run <= 1'b0;
            end
            if (eng_start) cle_step_ground <= eng_gnd_frame;
        end
    end

    assign eng_busy = cle_engine_busy | cle_gjob_skip;
    assign eng_done = cle_engine_done & ~cle_gjob_run;

    // Results of a ground job, held to the next job
    generate
        for (gi = 0; gi < WORDS; gi = gi + 1) begin : g_sat
            localparam integer WIDTH = (gi < GRP_WORD_HEIGHT) ? FIELD_W : (gi == GRP_WORD_HEIGHT) ? 24 :
                (gi == GRP_WORD_EH) ? 16 : 32;
            localparam integer ROAD_WIDTH = (gi == 0) ? 24 : 32;
            assign cle_sat[gi] = sat_word(cle_gword[gi], WIDTH);
            assign cle_road[gi] = sat_word(cle_gword[gi], ROAD_WIDTH);
        end
        for (gi = 0; gi < S; gi = gi + 1) begin : g_used
            assign cle_used[gi] = eng_gjob_planes[gi] & ~cle_flag_reg[GRP_FLAG_SUS+gi];
        end
    endgenerate

    assign cle_road_stat = {
        {(8 - S) {1'b0}},
        cle_flag_reg[GRP_FLAG_SUS+:S],
        {(8 - S) {1'b0}},
        cle_used,
        {(8 - S) {1'b0}},
        eng_gjob_planes,
        5'd0,
        cle_flag_reg[GRP_FLAG_VALID] & ~cle_flag_reg[GRP_FLAG_DR_B],
        cle_flag_reg[GRP_FLAG_VALID] & ~cle_flag_reg[GRP_FLAG_DR_A],
        cle_flag_reg[GRP_FLAG_VALID]
    };

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            eng_gjob_done <= 1'b0;
        end else begin
            eng_gjob_done <= (cle_engine_done & cle_gjob_run) | cle_gjob_skip;
        end
    end

    always @(posedge clk) begin
        if (eng_gjob_start) begin
            eng_gjob_valid    <= 1'b0;
            eng_gjob_plane    <= {GND_PLANE_W{1'b0}};
            eng_gjob_held_out <= eng_gjob_held;
            eng_gjob_words    <= {GND_JOB_WORDS_W{1'b0}};
            eng_gjob_road     <= {GND_ROAD_JOB_W{1'b0}};
            eng_gjob_suspect  <= {S{1'b0}};
            eng_gjob_ref      <= {S{1'b0}};
            eng_gjob_rows     <= {2 * S{1'b0}};
        end else if (cle_engine_done && cle_gjob_run) begin
            if (eng_gjob_kind == GND_JOB_FUSED) begin
                eng_gjob_valid <= cle_flag_reg[GRP_FLAG_VALID];
                eng_gjob_road <= {
                    cle_road[6][31:0],
                    cle_road[5][31:0],
                    cle_road[4][31:0],
                    cle_road[3][31:0],
                    cle_road_stat,
                    cle_road[2][31:0],
                    cle_road[1][31:0],
                    cle_road[0][31:0]
                };
                eng_gjob_suspect <= cle_flag_reg[GRP_FLAG_SUS+:S];
                eng_gjob_ref <= cle_flag_reg[GRP_FLAG_REF+:S];
                for (sensor = 0; sensor < S; sensor = sensor + 1) begin
                    eng_gjob_rows[2*sensor]   <= cle_flag_reg[GRP_FLAG_ROW0+sensor];
                    eng_gjob_rows[2*sensor+1] <= cle_flag_reg[GRP_FLAG_ROW1+sensor];
                end
            end else begin
                eng_gjob_valid <= 1'b1;
                eng_gjob_held_out <= {cle_flag_reg[GRP_FLAG_HELD_B], cle_flag_reg[GRP_FLAG_HELD_A]};
                eng_gjob_plane <= {
                    cle_sat[GRP_WORD_BQ][FIELD_W-1:0],
                    cle_sat[GRP_WORD_AQ][FIELD_W-1:0],
                    cle_sat[GRP_WORD_HQ][FIELD_W-1:0]
                };
                if (eng_gjob_kind == GND_JOB_PASS2) begin
                    eng_gjob_words <= {
                        cle_sat[GRP_WORD_EH][15:0],
                        var_word(cle_gword[GRP_WORD_VAR]),
                        cle_sat[GRP_WORD_SLOPE_Y][31:0],
                        cle_sat[GRP_WORD_SLOPE_X][31:0],
                        cle_sat[GRP_WORD_HEIGHT][31:0]
                    };
                end
            end
        end
    end

endmodule
