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
    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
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
    localparam integer PORTS = 5;
    localparam integer MUL_LAT = HEM_FMUL_LAT;
    localparam integer ADD_LAT = HEM_FADD_LAT;
    localparam integer CONV_LAT = HEM_FCONV_LAT;
    localparam integer SOLVE_N = 3;

    // Write ports of the register file
    localparam integer WB_COPY = 0;
    localparam integer WB_MUL = 1;
    localparam integer WB_ADD = 2;
    localparam integer WB_CIN = 3;
    localparam integer WB_RECIP = 4;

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

    // Run control and fetch
    reg                                   cle_busy;
    reg                                   cle_done;
    reg     [               CLE_PC_W-1:0] cle_fetch_pc;
    reg                                   cle_inst_valid;
    reg     [             CLE_INST_W-1:0] cle_inst;

    // Instruction fields
    wire    [               CLE_OP_W-1:0] cle_op;
    wire    [             CLE_ADDR_W-1:0] cle_dst;
    wire    [             CLE_ADDR_W-1:0] cle_src_a;
    wire    [             CLE_ADDR_W-1:0] cle_src_b;
    wire                                  cle_neg_a;
    wire                                  cle_neg_b;
    wire                                  cle_abs_a;
    wire                                  cle_cond_en;
    wire                                  cle_cond_inv;
    wire    [             CLE_FLAG_W-1:0] cle_cond_flag;
    wire    [              CLE_IMM_W-1:0] cle_imm;

    // Flags and scoreboard
    wire    [                  FLAGS-1:0] cle_flag;
    wire    [                  FLAGS-1:0] cle_flag_pending;
    wire    [      CLE_PROGRAM_FLAGS-1:0] cle_flag_reg;
    wire    [      CLE_PROGRAM_FLAGS-1:0] cle_flag_busy;
    wire    [                        1:0] cle_region_busy;
    wire                                  cle_wait_a;
    wire                                  cle_wait_b;
    wire                                  cle_wait_dst;
    wire                                  cle_recip_busy;
    wire                                  cle_any_pending;
    wire    [S*CLE_INPUTS_PER_SENSOR-1:0] cle_in_flags;

    // Issue
    wire                                  cle_start;
    wire                                  cle_writes;
    wire                                  cle_run;
    wire                                  cle_cond_wait;
    wire                                  cle_cond_ok;
    reg                                   cle_ready_op;
    wire                                  cle_execute;
    wire                                  cle_advance;
    wire                                  cle_finish;
    wire                                  cle_quiet;
    wire                                  cle_issue_ldl;
    wire                                  cle_issue_flag;
    wire                                  cle_issue_cmp;
    wire                                  cle_issue_recip;
    wire                                  cle_issue_cout;
    wire                                  cle_issue_res;

    // Read stage
    reg                                   cle_rd_valid;
    reg     [               CLE_OP_W-1:0] cle_rd_op;
    reg     [             CLE_ADDR_W-1:0] cle_rd_dst;
    reg     [             CLE_ADDR_W-1:0] cle_rd_a;
    reg     [             CLE_ADDR_W-1:0] cle_rd_b;
    reg                                   cle_rd_neg_a;
    reg                                   cle_rd_neg_b;
    reg                                   cle_rd_abs_a;
    reg     [              CLE_IMM_W-1:0] cle_rd_imm;
    wire    [                     FW-1:0] cle_reg_a;
    wire    [                     FW-1:0] cle_reg_b;
    wire    [                     FW-1:0] cle_value_a;
    wire    [                     FW-1:0] cle_value_b;
    wire    [                     FW-1:0] cle_high         [0:HIGH_COUNT-1];
    wire    [                  FIX_W-1:0] cle_fix_value;
    wire    [                        7:0] cle_fix_exp;

    // Execute stage
    reg                                   cle_ex_valid;
    reg     [               CLE_OP_W-1:0] cle_ex_op;
    reg     [             CLE_ADDR_W-1:0] cle_ex_dst;
    reg     [                     FW-1:0] cle_ex_a;
    reg     [                     FW-1:0] cle_ex_b;
    reg     [                  FIX_W-1:0] cle_ex_fix;
    reg     [                  EXP_W-1:0] cle_ex_exp;
    reg     [                        1:0] cle_ex_mode;

    // Units and their destinations
    wire                                  cle_mul_valid;
    wire    [                     FW-1:0] cle_mul_value;
    wire                                  cle_add_valid;
    wire    [                     FW-1:0] cle_add_value;
    wire                                  cle_cin_valid;
    wire    [                     FW-1:0] cle_cin_value;
    wire                                  cle_cout_valid;
    wire    [                ANGLE_W-1:0] cle_cout_value;
    wire                                  cle_recip_ready;
    wire                                  cle_recip_valid;
    wire    [                     FW-1:0] cle_recip_value;
    reg     [             CLE_ADDR_W-1:0] cle_mul_tag      [   0:MUL_LAT-1];
    reg     [             CLE_ADDR_W-1:0] cle_add_tag      [   0:ADD_LAT-1];
    reg     [             CLE_ADDR_W-1:0] cle_cin_tag      [  0:CONV_LAT-1];
    reg     [                        1:0] cle_cout_tag     [  0:CONV_LAT-1];
    reg     [             CLE_ADDR_W-1:0] cle_recip_tag;
    integer                               stage;

    // Result words of the conversions out
    reg     [                ANGLE_W-1:0] cle_word         [      0:AXES-1];
    reg     [                   AXES-1:0] cle_word_pending;
    wire                                  cle_word_busy;
    integer                               axis;

    // Register file ports
    wire    [                  PORTS-1:0] cle_wb_valid;
    wire    [       PORTS*CLE_ADDR_W-1:0] cle_wb_addr;
    wire    [               PORTS*FW-1:0] cle_wb_data;
    wire    [  2*CLE_REGION_WORDS*FW-1:0] cle_region_words;

    // Solve of a sensor
    reg                                   cle_ldl_run;
    reg                                   cle_ldl_go;
    reg                                   cle_ldl_region;
    wire    [    CLE_REGION_WORDS*FW-1:0] cle_ldl_inputs;
    wire    [                 TRI*FW-1:0] cle_ldl_matrix;
    wire    [                   N*FW-1:0] cle_ldl_rhs;
    wire                                  cle_ldl_ready;
    wire                                  cle_ldl_done;
    // The solve of n = 3 leaves the entries of states 3 and 4 at zero
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [                   N*FW-1:0] cle_ldl_x;
    wire    [                      N-1:0] cle_ldl_failed;
    wire    [                 TRI*FW-1:0] cle_ldl_inverse;
    /* verilator lint_on UNUSEDSIGNAL */

    // Flags of the result
    reg     [       CLE_SENSOR_FLAGS-1:0] cle_res_flags;
    reg                                   cle_res_prior;
    integer                               sensor;

    genvar gi;

    assign cle_start = eng_start & ~cle_busy;

    // Split the instruction
    assign cle_op = cle_inst[CLE_INST_W-1-:CLE_OP_W];
    assign cle_dst = cle_inst[CLE_INST_W-CLE_OP_W-1-:CLE_ADDR_W];
    assign cle_src_a = cle_inst[CLE_INST_W-CLE_OP_W-CLE_ADDR_W-1-:CLE_ADDR_W];
    assign cle_src_b = cle_inst[CLE_INST_W-CLE_OP_W-2*CLE_ADDR_W-1-:CLE_ADDR_W];
    assign cle_neg_a = cle_inst[CLE_IMM_W+CLE_FLAG_W+4];
    assign cle_neg_b = cle_inst[CLE_IMM_W+CLE_FLAG_W+3];
    assign cle_abs_a = cle_inst[CLE_IMM_W+CLE_FLAG_W+2];
    assign cle_cond_en = cle_inst[CLE_IMM_W+CLE_FLAG_W+1];
    assign cle_cond_inv = cle_inst[CLE_IMM_W+CLE_FLAG_W];
    assign cle_cond_flag = cle_inst[CLE_IMM_W+:CLE_FLAG_W];
    assign cle_imm = cle_inst[CLE_IMM_W-1:0];

    // Hold an instruction while an operand or its destination is in flight
    assign cle_writes = (cle_op == CLE_OP_MUL) | (cle_op == CLE_OP_ADD) | (cle_op == CLE_OP_RECIP) |
        (cle_op == CLE_OP_COPY) | (cle_op == CLE_OP_CIN);
    assign cle_cond_wait = cle_cond_en & cle_flag_pending[cle_cond_flag];
    assign cle_cond_ok = ~cle_cond_en | (cle_flag[cle_cond_flag] ^ cle_cond_inv);
    assign cle_word_busy = (cle_dst[1:0] == 2'd0) ? cle_word_pending[0] :
        (cle_dst[1:0] == 2'd1) ? cle_word_pending[1] : cle_word_pending[2];
    assign cle_quiet = ~cle_rd_valid & ~cle_ex_valid & ~cle_recip_busy & ~cle_ldl_run & ~|cle_flag_busy &
        ~|cle_word_pending & ~cle_any_pending;

    always @(*) begin
        case (cle_op)
            CLE_OP_MUL, CLE_OP_ADD: cle_ready_op = ~cle_wait_a & ~cle_wait_b & ~cle_wait_dst;
            CLE_OP_RECIP: cle_ready_op = ~cle_wait_a & ~cle_wait_dst & ~cle_recip_busy & cle_recip_ready;
            CLE_OP_COPY: cle_ready_op = ~cle_wait_a & ~cle_wait_dst;
            CLE_OP_CIN: cle_ready_op = ~cle_wait_dst;
            CLE_OP_COUT: cle_ready_op = ~cle_wait_a & ~cle_word_busy;
            CLE_OP_CMP: begin
                cle_ready_op = ~cle_wait_a & ~cle_wait_b & ~cle_flag_pending[cle_dst[CLE_FLAG_W-1:0]];
            end
            CLE_OP_FLAG: begin
                cle_ready_op = ~cle_flag_pending[cle_src_a[CLE_FLAG_W-1:0]] &
                    ~cle_flag_pending[cle_src_b[CLE_FLAG_W-1:0]] & ~cle_flag_pending[cle_dst[CLE_FLAG_W-1:0]];
            end
            CLE_OP_LDL: begin
                cle_ready_op = ~cle_ldl_run & cle_ldl_ready & ~cle_region_busy[cle_imm[0]];
            end
            CLE_OP_RES: cle_ready_op = ~|cle_word_pending & ~|cle_flag_busy;
            CLE_OP_END: cle_ready_op = cle_quiet;
            default: cle_ready_op = 1'b1;
        endcase
    end

    // Skip an instruction whose condition fails, else run it when ready
    assign cle_run = cle_busy & cle_inst_valid & ~cle_cond_wait;
    assign cle_execute = cle_run & cle_cond_ok & cle_ready_op;
    assign cle_advance = cle_run & (~cle_cond_ok | cle_ready_op) & (cle_op != CLE_OP_END);
    assign cle_finish = cle_execute & (cle_op == CLE_OP_END);
    assign cle_issue_ldl = cle_execute & (cle_op == CLE_OP_LDL);
    assign cle_issue_flag = cle_execute & (cle_op == CLE_OP_FLAG);
    assign cle_issue_cmp = cle_execute & (cle_op == CLE_OP_CMP);
    assign cle_issue_recip = cle_execute & (cle_op == CLE_OP_RECIP);
    assign cle_issue_cout = cle_execute & (cle_op == CLE_OP_COUT);
    assign cle_issue_res = cle_execute & (cle_op == CLE_OP_RES);

    // Run control
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cle_busy       <= 1'b0;
            cle_done       <= 1'b0;
            cle_fetch_pc   <= {CLE_PC_W{1'b0}};
            cle_inst_valid <= 1'b0;
        end else begin
            cle_done <= cle_finish;
            if (cle_start) begin
                cle_busy       <= 1'b1;
                cle_fetch_pc   <= {CLE_PC_W{1'b0}};
                cle_inst_valid <= 1'b0;
            end else if (cle_finish) begin
                cle_busy       <= 1'b0;
                cle_inst_valid <= 1'b0;
            end else if (cle_busy && (cle_advance || !cle_inst_valid)) begin
                cle_fetch_pc   <= cle_fetch_pc + 1'b1;
                cle_inst_valid <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (cle_busy && (cle_advance || !cle_inst_valid)) cle_inst <= hem_cal_fetch(cle_fetch_pc);
    end

    // Read stage
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cle_rd_valid <= 1'b0;
        end else begin
            cle_rd_valid <= cle_execute & (cle_writes | (cle_op == CLE_OP_COUT) | (cle_op == CLE_OP_CMP));
        end
    end

    always @(posedge clk) begin
        if (cle_execute) begin
            cle_rd_op    <= cle_op;
            cle_rd_dst   <= cle_dst;
            cle_rd_a     <= cle_src_a;
            cle_rd_b     <= cle_src_b;
            cle_rd_neg_a <= cle_neg_a;
            cle_rd_neg_b <= cle_neg_b;
            cle_rd_abs_a <= cle_abs_a;
            cle_rd_imm   <= cle_imm;
        end
    end

    hem_cal_regfile u_regfile (
        .clk             (clk),
        .rst_n           (rst_n),
        .clr_clear_valid (eng_clear_valid),
        .clr_clear       (eng_clear),
        .clr_wr_valid    (cle_wb_valid),
        .clr_wr_addr     (cle_wb_addr),
        .clr_wr_data     (cle_wb_data),
        .clr_rd_addr_a   (cle_rd_a),
        .clr_rd_addr_b   (cle_rd_b),
        .clr_rd_value_a  (cle_reg_a),
        .clr_rd_value_b  (cle_reg_b),
        .clr_region_words(cle_region_words)
    );

    // Read-only sources at the top of the address space
    generate
        for (gi = 0; gi < HIGH_COUNT; gi = gi + 1) begin : g_high
            localparam integer ADDR = HIGH_BASE + gi;
            if (ADDR >= CLE_SRC_INFO && ADDR < CLE_SRC_PRED) begin : g_info
                assign cle_high[gi] = eng_info[(ADDR-CLE_SRC_INFO)*FW+:FW];
            end else if (ADDR >= CLE_SRC_PRED && ADDR < CLE_SRC_LDL_X) begin : g_pred
                assign cle_high[gi] = eng_pred[(ADDR-CLE_SRC_PRED)*FW+:FW];
            end else if (ADDR >= CLE_SRC_LDL_X && ADDR < CLE_SRC_LDL_P) begin : g_x
                assign cle_high[gi] = cle_ldl_x[(ADDR-CLE_SRC_LDL_X)*FW+:FW];
            end else if (ADDR >= CLE_SRC_LDL_P && ADDR < CLE_SRC_CONST) begin : g_p
                localparam integer PAIR = ADDR - CLE_SRC_LDL_P;
                localparam integer ROW = (PAIR < 3) ? 0 : (PAIR < 5) ? 1 : 2;
                localparam integer COLUMN = (PAIR < 3) ? PAIR : (PAIR < 5) ? PAIR - 2 : 2;
                localparam integer SLOT = ROW * N - ROW * (ROW - 1) / 2 + COLUMN - ROW;
                assign cle_high[gi] = cle_ldl_inverse[SLOT*FW+:FW];
            end else if (ADDR >= CLE_SRC_CONST && ADDR < CLE_SRC_CONST + CLE_CONST_COUNT) begin : g_const
                localparam integer INDEX = ADDR - CLE_SRC_CONST;
                assign cle_high[gi] = hem_cal_const(INDEX[2:0]);
            end else begin : g_zero
                assign cle_high[gi] = HEM_FLT_ZERO;
            end
        end
    endgenerate

    assign cle_value_a = (&cle_rd_a[CLE_ADDR_W-1:HIGH_W]) ? cle_high[cle_rd_a[HIGH_W-1:0]] : cle_reg_a;
    assign cle_value_b = (&cle_rd_b[CLE_ADDR_W-1:HIGH_W]) ? cle_high[cle_rd_b[HIGH_W-1:0]] : cle_reg_b;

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

    // Negate or take the magnitude of an operand, leaving zero unchanged
    function [FW-1:0] modify;
        input [FW-1:0] value;
        input negate;
        input magnitude;
        begin
            modify = {((value[FW-1] & ~magnitude) ^ negate) & |value[MAG_W-1:0], value[FW-2:0]};
        end
    endfunction

    // Execute stage
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cle_ex_valid <= 1'b0;
        end else begin
            cle_ex_valid <= cle_rd_valid;
        end
    end

    always @(posedge clk) begin
        if (cle_rd_valid) begin
            cle_ex_op <= cle_rd_op;
            cle_ex_dst <= cle_rd_dst;
            cle_ex_a <= modify(cle_value_a, cle_rd_neg_a, cle_rd_abs_a);
            cle_ex_b <= modify(cle_value_b, cle_rd_neg_b, 1'b0);
            cle_ex_fix <= cle_fix_value;
            cle_ex_exp  <= {{(EXP_W - 8) {cle_rd_imm[7]}}, cle_rd_imm} +
                ((cle_rd_op == CLE_OP_CIN) ? {{(EXP_W - 8) {cle_fix_exp[7]}}, cle_fix_exp} : {EXP_W{1'b0}});
            cle_ex_mode <= cle_rd_imm[1:0];
        end
    end

    // Arithmetic units
    hem_fmul u_fmul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cle_ex_valid && cle_ex_op == CLE_OP_MUL),
        .in_a     (cle_ex_a),
        .in_b     (cle_ex_b),
        .out_valid(cle_mul_valid),
        .out_value(cle_mul_value)
    );

    hem_fadd u_fadd (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (cle_ex_valid && cle_ex_op == CLE_OP_ADD),
        .in_a       (cle_ex_a),
        .in_b       (cle_ex_b),
        .in_subtract(1'b0),
        .out_valid  (cle_add_valid),
        .out_value  (cle_add_value)
    );

    hem_frecip u_frecip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cle_ex_valid && cle_ex_op == CLE_OP_RECIP),
        .in_ready (cle_recip_ready),
        .in_a     (cle_ex_a),
        .out_valid(cle_recip_valid),
        .out_value(cle_recip_value)
    );

    hem_fconv_in #(
        .IN_W(FIX_W)
    ) u_fconv_in (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cle_ex_valid && cle_ex_op == CLE_OP_CIN),
        .in_value (cle_ex_fix),
        .in_exp   (cle_ex_exp),
        .out_valid(cle_cin_valid),
        .out_value(cle_cin_value)
    );

    hem_fconv_out #(
        .OUT_W(ANGLE_W)
    ) u_fconv_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cle_ex_valid && cle_ex_op == CLE_OP_COUT),
        .in_value (cle_ex_a),
        .in_exp   (cle_ex_exp),
        .out_valid(cle_cout_valid),
        .out_value(cle_cout_value)
    );

    // Carry each destination beside its operation
    always @(posedge clk) begin
        cle_mul_tag[0]  <= cle_ex_dst;
        cle_add_tag[0]  <= cle_ex_dst;
        cle_cin_tag[0]  <= cle_ex_dst;
        cle_cout_tag[0] <= cle_ex_dst[1:0];
        for (stage = 1; stage < MUL_LAT; stage = stage + 1) cle_mul_tag[stage] <= cle_mul_tag[stage-1];
        for (stage = 1; stage < ADD_LAT; stage = stage + 1) cle_add_tag[stage] <= cle_add_tag[stage-1];
        for (stage = 1; stage < CONV_LAT; stage = stage + 1) begin
            cle_cin_tag[stage]  <= cle_cin_tag[stage-1];
            cle_cout_tag[stage] <= cle_cout_tag[stage-1];
        end
        if (cle_ex_valid && cle_ex_op == CLE_OP_RECIP) cle_recip_tag <= cle_ex_dst;
    end

    // Write the results back
    assign cle_wb_valid[WB_COPY] = cle_ex_valid && cle_ex_op == CLE_OP_COPY;
    assign cle_wb_valid[WB_MUL] = cle_mul_valid;
    assign cle_wb_valid[WB_ADD] = cle_add_valid;
    assign cle_wb_valid[WB_CIN] = cle_cin_valid;
    assign cle_wb_valid[WB_RECIP] = cle_recip_valid;
    assign cle_wb_addr[WB_COPY*CLE_ADDR_W+:CLE_ADDR_W] = cle_ex_dst;
    assign cle_wb_addr[WB_MUL*CLE_ADDR_W+:CLE_ADDR_W] = cle_mul_tag[MUL_LAT-1];
    assign cle_wb_addr[WB_ADD*CLE_ADDR_W+:CLE_ADDR_W] = cle_add_tag[ADD_LAT-1];
    assign cle_wb_addr[WB_CIN*CLE_ADDR_W+:CLE_ADDR_W] = cle_cin_tag[CONV_LAT-1];
    assign cle_wb_addr[WB_RECIP*CLE_ADDR_W+:CLE_ADDR_W] = cle_recip_tag;
    assign cle_wb_data[WB_COPY*FW+:FW] = cle_ex_a;
    assign cle_wb_data[WB_MUL*FW+:FW] = cle_mul_value;
    assign cle_wb_data[WB_ADD*FW+:FW] = cle_add_value;
    assign cle_wb_data[WB_CIN*FW+:FW] = cle_cin_value;
    assign cle_wb_data[WB_RECIP*FW+:FW] = cle_recip_value;

    // Binary angles of the estimate, one word an axis
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cle_word_pending <= {AXES{1'b0}};
        end else begin
            for (axis = 0; axis < AXES; axis = axis + 1) begin
                if (cle_issue_cout && cle_dst[1:0] == axis[1:0]) begin
                    cle_word_pending[axis] <= 1'b1;
                end else if (cle_cout_valid && cle_cout_tag[CONV_LAT-1] == axis[1:0]) begin
                    cle_word_pending[axis] <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        for (axis = 0; axis < AXES; axis = axis + 1) begin
            if (cle_cout_valid && cle_cout_tag[CONV_LAT-1] == axis[1:0]) cle_word[axis] <= cle_cout_value;
        end
    end

    hem_cal_scoreboard u_scoreboard (
        .clk               (clk),
        .rst_n             (rst_n),
        .cls_start         (cle_start),
        .cls_execute       (cle_execute),
        .cls_writes        (cle_writes),
        .cls_issue_flag    (cle_issue_flag),
        .cls_issue_cmp     (cle_issue_cmp),
        .cls_issue_recip   (cle_issue_recip),
        .cls_dst           (cle_dst),
        .cls_src_a         (cle_src_a),
        .cls_src_b         (cle_src_b),
        .cls_imm           (cle_imm),
        .cls_in_flags      (cle_in_flags),
        .cls_forget_on     (|eng_forget),
        .cls_prior_valid   (eng_prior_valid),
        .cls_apply         (eng_apply),
        .cls_ex_valid      (cle_ex_valid),
        .cls_ex_op         (cle_ex_op),
        .cls_ex_dst        (cle_ex_dst[CLE_FLAG_W-1:0]),
        .cls_ex_a          (cle_ex_a),
        .cls_ex_b          (cle_ex_b),
        .cls_ex_mode       (cle_ex_mode),
        .cls_wb_valid      (cle_wb_valid),
        .cls_wb_addr       (cle_wb_addr),
        .cls_recip_valid   (cle_recip_valid),
        .cls_ldl_run       (cle_ldl_run),
        .cls_ldl_region    (cle_ldl_region),
        .cls_ldl_done      (cle_ldl_done),
        .cls_ldl_failed_out(cle_ldl_failed[AXES-1:0]),
        .cls_flag          (cle_flag),
        .cls_flag_pending  (cle_flag_pending),
        .cls_flag_reg      (cle_flag_reg),
        .cls_flag_busy     (cle_flag_busy),
        .cls_region_busy   (cle_region_busy),
        .cls_wait_a        (cle_wait_a),
        .cls_wait_b        (cle_wait_b),
        .cls_wait_dst      (cle_wait_dst),
        .cls_recip_busy    (cle_recip_busy),
        .cls_any_pending   (cle_any_pending)
    );

    // Solve of one sensor on its region of the register file
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cle_ldl_run    <= 1'b0;
            cle_ldl_go     <= 1'b0;
            cle_ldl_region <= 1'b0;
        end else begin
            cle_ldl_go <= cle_issue_ldl;
            if (cle_issue_ldl) begin
                cle_ldl_run    <= 1'b1;
                cle_ldl_region <= cle_imm[0];
            end else if (cle_ldl_done) begin
                cle_ldl_run <= 1'b0;
            end
        end
    end

    // Place the 3 x 3 system in the solve's 5 x 5 upper triangle
    assign cle_ldl_inputs = cle_ldl_region ? cle_region_words[CLE_REGION_WORDS*FW+:CLE_REGION_WORDS*FW] :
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

    hem_ldl u_ldl (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_start   (cle_ldl_go),
        .in_n       (SOLVE_N[HEM_LDL_N_W-1:0]),
        .in_held    ({N{1'b0}}),
        .in_inverse (1'b1),
        .ldl_rel_off(1'b1),
        .in_matrix  (cle_ldl_matrix),
        .in_rhs     (cle_ldl_rhs),
        .in_fallback({N * FW{1'b0}}),
        .out_ready  (cle_ldl_ready),
        .out_done   (cle_ldl_done),
        .out_x      (cle_ldl_x),
        .out_failed (cle_ldl_failed),
        .out_inverse(cle_ldl_inverse)
    );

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

    assign eng_busy = cle_busy;
    assign eng_done = cle_done;

endmodule
