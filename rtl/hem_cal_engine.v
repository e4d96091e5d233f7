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
    eng_res_target
);

    `include "hem_params.vh"
    `include "hem_cal.vh"
    `include "hem_cal_program.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer S = HEM_SENSORS;
    localparam integer AXES = CAL_AXES;
    localparam integer N = HEM_LDL_MAX_N;
    localparam integer TRI = HEM_LDL_TRI;
    localparam integer FIX_W = 21;
    localparam integer ANGLE_W = CAL_ANGLE_W;
    localparam integer FLAGS = 1 << CLE_FLAG_W;
    localparam integer HIGH_W = CLE_ADDR_W - 2;
    localparam integer HIGH_COUNT = 1 << HIGH_W;
    localparam integer HIGH_BASE = (1 << CLE_ADDR_W) - HIGH_COUNT;
    localparam integer INFO_W = 6 * FW;
    localparam integer IN_FLAGS = S * CLE_INPUTS_PER_SENSOR;
    localparam integer TAG_W = 2;
    localparam integer SOLVE_N = 3;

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

    // Engine at issue and in its stages
    wire    [               CLE_PC_W-1:0] cle_fetch_pc;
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
    wire    [                ANGLE_W-1:0] cle_cout_value;
    wire    [                  TAG_W-1:0] cle_cout_tag;
    reg     [                ANGLE_W-1:0] cle_word         [      0:AXES-1];
    reg     [                   AXES-1:0] cle_word_pending;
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
    integer                               sensor;

    genvar gi;

    // Program table
    assign cle_fetch_inst = hem_cal_fetch(cle_fetch_pc);

    // Program flags, then the inputs, the solve's failed set and the constants
    assign cle_flag = {
        {(FLAGS - CLE_FLAG_APPLY - 1) {1'b0}},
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

    // A conversion out waits for its angle word, a result for every word and flag
    assign cle_word_busy = (cle_dst[1:0] == 2'd0) ? cle_word_pending[0] :
        (cle_dst[1:0] == 2'd1) ? cle_word_pending[1] : cle_word_pending[2];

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

    hem_float_engine #(
        .PC_W            (CLE_PC_W),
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
        .REG_COUNT       (CLE_REG_COUNT),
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
        .COUT_W          (ANGLE_W),
        .COUT_TAG_W      (TAG_W)
    ) u_engine (
        .clk             (clk),
        .rst_n           (rst_n),
        .fen_start       (eng_start),
        .fen_entry       ({CLE_PC_W{1'b0}}),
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
        .fen_ldl_held    ({N{1'b0}}),
        .fen_ldl_inverse (1'b1),
        .fen_ldl_rel_off (1'b1),
        .fen_ldl_matrix  (cle_ldl_matrix),
        .fen_ldl_rhs     (cle_ldl_rhs),
        .fen_ldl_fallback({N * FW{1'b0}}),
        .fen_busy        (eng_busy),
        .fen_done        (eng_done),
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

    // Binary angles of the estimate, one word an axis
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cle_word_pending <= {AXES{1'b0}};
        end else begin
            for (axis = 0; axis < AXES; axis = axis + 1) begin
                if (cle_issue_cout && cle_dst[1:0] == axis[1:0]) begin
                    cle_word_pending[axis] <= 1'b1;
                end else if (cle_cout_valid && cle_cout_tag == axis[1:0]) begin
                    cle_word_pending[axis] <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        for (axis = 0; axis < AXES; axis = axis + 1) begin
            if (cle_cout_valid && cle_cout_tag == axis[1:0]) cle_word[axis] <= cle_cout_value;
        end
    end

    // Flags of the sensor of a result
    always @(*) begin
        cle_res_flags = {CLE_SENSOR_FLAGS{1'b0}};
        cle_res_prior = 1'b0;
        for (sensor = 0; sensor < S; sensor = sensor + 1) begin
            if (cle_imm[2:0] == sensor[2:0]) begin
                cle_res_flags = cle_flag_reg[sensor*CLE_SENSOR_FLAGS+:CLE_SENSOR_FLAGS];
                cle_res_prior = cle_in_flags[sensor*CLE_INPUTS_PER_SENSOR+CLE_IN_PRIOR];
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
        end
    end

endmodule
