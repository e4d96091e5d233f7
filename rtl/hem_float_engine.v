// Float program engine

module hem_float_engine #(
    parameter integer PC_W = 12,
    parameter integer OP_W = 4,
    parameter integer ADDR_W = 9,
    parameter integer FLAG_W = 6,
    parameter integer IMM_W = 12,
    parameter integer ABS_EN = 0,
    parameter [OP_W-1:0] OP_END = 4'd1,
    parameter [OP_W-1:0] OP_MUL = 4'd2,
    parameter [OP_W-1:0] OP_ADD = 4'd3,
    parameter [OP_W-1:0] OP_RECIP = 4'd4,
    parameter [OP_W-1:0] OP_COPY = 4'd5,
    parameter [OP_W-1:0] OP_CIN = 4'd6,
    parameter [OP_W-1:0] OP_COUT = 4'd7,
    parameter [OP_W-1:0] OP_CMP = 4'd8,
    parameter [OP_W-1:0] OP_FLAG = 4'd9,
    parameter [OP_W-1:0] OP_LDL = 4'd11,
    parameter [OP_W-1:0] OP_JUMP = 4'd10,
    parameter integer JUMP_EN = 1,
    parameter [1:0] CMP_LT = 2'd0,
    parameter [1:0] CMP_LE = 2'd1,
    parameter [1:0] FOP_AND = 2'd0,
    parameter [1:0] FOP_OR = 2'd1,
    parameter integer FLAG_XOR = 1,
    parameter integer FLAG_DST_W = 6,
    parameter integer EQ_BITWISE = 0,
    parameter integer ZERO_SIGN_CLEAR = 0,
    parameter integer REG_COUNT = 320,
    parameter integer CLEAR_WORDS = 0,
    parameter integer CLEAR_GROUP = 1,
    parameter integer CLEARS = 1,
    parameter integer PROGRAM_FLAGS = 32,
    parameter integer REGION_BASE = 0,
    parameter integer REGION_WORDS = 25,
    parameter integer REGIONS = 1,
    parameter integer LDL_SRC_BASE = 384,
    parameter integer LDL_SRC_COUNT = 20,
    parameter integer LDL_FAILED_CLEAR = 0,
    parameter integer FIX_W = 48,
    parameter integer COUT_W = 48,
    parameter integer COUT_TAG_W = 8
) (
    clk,
    rst_n,
    fen_start,
    fen_entry,
    fen_fetch_pc,
    fen_fetch_inst,
    fen_clear_valid,
    fen_clear,
    fen_flag,
    fen_flag_pending,
    fen_job_ready,
    fen_job_read,
    fen_job_quiet,
    fen_ex_convert,
    fen_high,
    fen_fix_value,
    fen_fix_exp,
    fen_ldl_n,
    fen_ldl_held,
    fen_ldl_inverse,
    fen_ldl_rel_off,
    fen_ldl_matrix,
    fen_ldl_rhs,
    fen_ldl_fallback,
    fen_busy,
    fen_done,
    fen_execute,
    fen_op,
    fen_dst,
    fen_src_a,
    fen_src_b,
    fen_imm,
    fen_wait_a,
    fen_rd_valid,
    fen_rd_a,
    fen_ex_valid,
    fen_ex_op,
    fen_ex_dst,
    fen_cout_valid,
    fen_cout_value,
    fen_cout_tag,
    fen_flag_reg,
    fen_flag_busy,
    fen_ldl_run,
    fen_ldl_imm,
    fen_ldl_failed,
    fen_ldl_x,
    fen_ldl_p,
    fen_region_words
);

    `include "hem_params.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer N = HEM_LDL_MAX_N;
    localparam integer TRI = HEM_LDL_TRI;
    localparam integer FLAGS = 1 << FLAG_W;
    localparam integer MOD_W = 4 + ABS_EN;
    localparam integer INST_W = OP_W + 3 * ADDR_W + MOD_W + FLAG_W + IMM_W;
    localparam integer HIGH_W = ADDR_W - 2;
    localparam integer HIGH_COUNT = 1 << HIGH_W;
    localparam integer REGION_ALL = REGIONS * REGION_WORDS;
    localparam integer PORTS = 5;
    localparam integer MUL_LAT = HEM_FMUL_LAT;
    localparam integer ADD_LAT = HEM_FADD_LAT;
    localparam integer CONV_LAT = HEM_FCONV_LAT;

    // Write ports of the register file
    localparam integer WB_COPY = 0;
    localparam integer WB_MUL = 1;
    localparam integer WB_ADD = 2;
    localparam integer WB_CIN = 3;
    localparam integer WB_RECIP = 4;

    input wire clk;
    input wire rst_n;

    // Job, program and register clear
    input wire fen_start;
    input wire [PC_W-1:0] fen_entry;
    output reg [PC_W-1:0] fen_fetch_pc;
    input wire [INST_W-1:0] fen_fetch_inst;
    input wire fen_clear_valid;
    input wire [CLEARS-1:0] fen_clear;

    // Job's flags, holds and sources
    input wire [FLAGS-1:0] fen_flag;
    input wire [FLAGS-1:0] fen_flag_pending;
    input wire fen_job_ready;
    input wire fen_job_read;
    input wire fen_job_quiet;
    input wire fen_ex_convert;
    input wire [HIGH_COUNT*FW-1:0] fen_high;
    input wire [FIX_W-1:0] fen_fix_value;
    input wire [7:0] fen_fix_exp;

    // Inputs of the solve
    input wire [HEM_LDL_N_W-1:0] fen_ldl_n;
    input wire [N-1:0] fen_ldl_held;
    input wire fen_ldl_inverse;
    input wire fen_ldl_rel_off;
    input wire [TRI*FW-1:0] fen_ldl_matrix;
    input wire [N*FW-1:0] fen_ldl_rhs;
    input wire [N*FW-1:0] fen_ldl_fallback;

    // Run, issue and stages
    output reg fen_busy;
    output reg fen_done;
    output wire fen_execute;
    output wire [OP_W-1:0] fen_op;
    output wire [ADDR_W-1:0] fen_dst;
    output wire [ADDR_W-1:0] fen_src_a;
    output wire [ADDR_W-1:0] fen_src_b;
    output wire [IMM_W-1:0] fen_imm;
    output wire fen_wait_a;
    output reg fen_rd_valid;
    output reg [ADDR_W-1:0] fen_rd_a;
    output reg fen_ex_valid;
    output reg [OP_W-1:0] fen_ex_op;
    output reg [ADDR_W-1:0] fen_ex_dst;

    // Results for the job
    output wire fen_cout_valid;
    output wire [COUT_W-1:0] fen_cout_value;
    output wire [COUT_TAG_W-1:0] fen_cout_tag;
    output wire [PROGRAM_FLAGS-1:0] fen_flag_reg;
    output wire [PROGRAM_FLAGS-1:0] fen_flag_busy;
    output reg fen_ldl_run;
    output reg [IMM_W-1:0] fen_ldl_imm;
    output wire [N-1:0] fen_ldl_failed;
    output wire [N*FW-1:0] fen_ldl_x;
    output wire [TRI*FW-1:0] fen_ldl_p;
    output wire [REGION_ALL*FW-1:0] fen_region_words;

    // Run control and fetch
    reg                       fen_inst_valid;
    reg     [   INST_W-1:0]   fen_inst;

    // Instruction fields
    wire                      fen_neg_a;
    wire                      fen_neg_b;
    wire                      fen_abs_a;
    wire                      fen_cond_en;
    wire                      fen_cond_inv;
    wire    [   FLAG_W-1:0]   fen_cond_flag;

    // Scoreboard
    wire                      fen_writes;
    wire                      fen_wait_b;
    wire                      fen_wait_dst;
    wire                      fen_region_issue;
    wire                      fen_region_wait;
    wire                      fen_ldl_region;
    wire                      fen_recip_busy;
    wire                      fen_any_pending;

    // Issue
    wire                      fen_start_job;
    wire                      fen_run;
    wire                      fen_cond_wait;
    wire                      fen_cond_ok;
    reg                       fen_ready_op;
    wire                      fen_advance;
    wire                      fen_jump;
    wire    [     PC_W-1:0]   fen_jump_pc;
    wire                      fen_finish;
    wire                      fen_quiet;
    wire                      fen_issue_ldl;
    wire                      fen_issue_flag;
    wire                      fen_issue_cmp;
    wire                      fen_issue_recip;

    // Read stage
    reg     [     OP_W-1:0]   fen_rd_op;
    reg     [   ADDR_W-1:0]   fen_rd_dst;
    reg     [   ADDR_W-1:0]   fen_rd_b;
    reg                       fen_rd_neg_a;
    reg                       fen_rd_neg_b;
    reg                       fen_rd_abs_a;
    reg     [    EXP_W-1:0]   fen_rd_exp;
    wire    [    EXP_W-1:0]   fen_imm_exp;
    wire    [       FW-1:0]   fen_reg_a;
    wire    [       FW-1:0]   fen_reg_b;
    wire    [       FW-1:0]   fen_value_a;
    wire    [       FW-1:0]   fen_value_b;
    wire    [       FW-1:0]   fen_high_word  [0:HIGH_COUNT-1];

    // Execute stage
    reg     [       FW-1:0]   fen_ex_a;
    reg     [       FW-1:0]   fen_ex_b;
    reg     [    FIX_W-1:0]   fen_ex_fix;
    reg     [    EXP_W-1:0]   fen_ex_exp;
    reg     [          1:0]   fen_ex_mode;

    // Units and their destinations
    wire                      fen_mul_valid;
    wire    [       FW-1:0]   fen_mul_value;
    wire                      fen_add_valid;
    wire    [       FW-1:0]   fen_add_value;
    wire                      fen_cin_valid;
    wire    [       FW-1:0]   fen_cin_value;
    wire                      fen_recip_ready;
    wire                      fen_recip_valid;
    wire    [       FW-1:0]   fen_recip_value;
    reg     [   ADDR_W-1:0]   fen_mul_tag    [   0:MUL_LAT-1];
    reg     [   ADDR_W-1:0]   fen_add_tag    [   0:ADD_LAT-1];
    reg     [   ADDR_W-1:0]   fen_cin_tag    [  0:CONV_LAT-1];
    reg     [COUT_TAG_W-1:0]  fen_cout_pipe  [  0:CONV_LAT-1];
    reg     [   ADDR_W-1:0]   fen_recip_tag;
    integer                   stage;

    // Register file ports
    wire    [    PORTS-1:0]   fen_wb_valid;
    wire    [PORTS*ADDR_W-1:0] fen_wb_addr;
    wire    [ PORTS*FW-1:0]   fen_wb_data;

    // Solve
    reg                       fen_ldl_go;
    wire                      fen_ldl_ready;
    wire                      fen_ldl_done;
    wire    [        N-1:0]   fen_ldl_failed_out;

    genvar gi;

    assign fen_start_job = fen_start & ~fen_busy;

    // Split the instruction
    assign fen_op = fen_inst[INST_W-1-:OP_W];
    assign fen_dst = fen_inst[INST_W-OP_W-1-:ADDR_W];
    assign fen_src_a = fen_inst[INST_W-OP_W-ADDR_W-1-:ADDR_W];
    assign fen_src_b = fen_inst[INST_W-OP_W-2*ADDR_W-1-:ADDR_W];
    assign fen_neg_a = fen_inst[IMM_W+FLAG_W+MOD_W-1];
    assign fen_neg_b = fen_inst[IMM_W+FLAG_W+MOD_W-2];
    assign fen_cond_en = fen_inst[IMM_W+FLAG_W+1];
    assign fen_cond_inv = fen_inst[IMM_W+FLAG_W];
    assign fen_cond_flag = fen_inst[IMM_W+:FLAG_W];
    assign fen_imm = fen_inst[IMM_W-1:0];

    generate
        if (ABS_EN != 0) begin : g_abs
            assign fen_abs_a = fen_inst[IMM_W+FLAG_W+2];
        end else begin : g_no_abs
            assign fen_abs_a = 1'b0;
        end
    endgenerate

    // Hold an instruction while an operand or its destination is in flight
    assign fen_writes = (fen_op == OP_MUL) | (fen_op == OP_ADD) | (fen_op == OP_RECIP) | (fen_op == OP_COPY) |
        (fen_op == OP_CIN);
    assign fen_cond_wait = fen_cond_en & fen_flag_pending[fen_cond_flag];
    assign fen_cond_ok = ~fen_cond_en | (fen_flag[fen_cond_flag] ^ fen_cond_inv);
    assign fen_quiet = ~fen_rd_valid & ~fen_ex_valid & ~fen_any_pending & ~fen_recip_busy & ~fen_ldl_run &
        ~|fen_flag_busy & fen_job_quiet;

    // The job's own operations are ready whenever the job says so
    always @(*) begin
        case (fen_op)
            OP_MUL, OP_ADD: fen_ready_op = ~fen_wait_a & ~fen_wait_b & ~fen_wait_dst;
            OP_RECIP: fen_ready_op = ~fen_wait_a & ~fen_wait_dst & ~fen_recip_busy & fen_recip_ready;
            OP_COPY: fen_ready_op = ~fen_wait_a & ~fen_wait_dst;
            OP_CIN: fen_ready_op = ~fen_wait_dst;
            OP_COUT: fen_ready_op = ~fen_wait_a;
            OP_CMP: begin
                fen_ready_op = ~fen_wait_a & ~fen_wait_b & ~fen_flag_pending[fen_dst[FLAG_W-1:0]];
            end
            OP_FLAG: begin
                fen_ready_op = ~fen_flag_pending[fen_src_a[FLAG_W-1:0]] &
                    ~fen_flag_pending[fen_src_b[FLAG_W-1:0]] & ~fen_flag_pending[fen_dst[FLAG_W-1:0]];
            end
            OP_LDL: fen_ready_op = ~fen_ldl_run & fen_ldl_ready & ~fen_region_wait;
            OP_END: fen_ready_op = fen_quiet;
            default: fen_ready_op = 1'b1;
        endcase
    end

    // Skip an instruction whose condition fails, else run it when ready
    assign fen_run = fen_busy & fen_inst_valid & ~fen_cond_wait;
    assign fen_execute = fen_run & fen_cond_ok & fen_ready_op & fen_job_ready;
    assign fen_advance = fen_run & (~fen_cond_ok | (fen_ready_op & fen_job_ready)) & (fen_op != OP_END);
    assign fen_jump = fen_execute & (JUMP_EN != 0) & (fen_op == OP_JUMP);
    assign fen_finish = fen_execute & (fen_op == OP_END);
    assign fen_issue_ldl = fen_execute & (fen_op == OP_LDL);
    assign fen_issue_flag = fen_execute & (fen_op == OP_FLAG);
    assign fen_issue_cmp = fen_execute & (fen_op == OP_CMP);
    assign fen_issue_recip = fen_execute & (fen_op == OP_RECIP);

    // A jump takes its address from the immediate
    generate
        if (JUMP_EN != 0) begin : g_jump
            assign fen_jump_pc = fen_imm[PC_W-1:0];
        end else begin : g_no_jump
            assign fen_jump_pc = fen_fetch_pc;
        end
    endgenerate

    // Run control
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fen_busy       <= 1'b0;
            fen_done       <= 1'b0;
            fen_fetch_pc   <= {PC_W{1'b0}};
            fen_inst_valid <= 1'b0;
        end else begin
            fen_done <= fen_finish;
            if (fen_start_job) begin
                fen_busy       <= 1'b1;
                fen_fetch_pc   <= fen_entry;
                fen_inst_valid <= 1'b0;
            end else if (fen_finish) begin
                fen_busy       <= 1'b0;
                fen_inst_valid <= 1'b0;
            end else if (fen_jump) begin
                fen_fetch_pc   <= fen_jump_pc;
                fen_inst_valid <= 1'b0;
            end else if (fen_busy && (fen_advance || !fen_inst_valid)) begin
                fen_fetch_pc   <= fen_fetch_pc + 1'b1;
                fen_inst_valid <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (fen_busy && (fen_advance || !fen_inst_valid)) fen_inst <= fen_fetch_inst;
    end

    // Exponent of the immediate, signed
    generate
        if (IMM_W >= EXP_W) begin : g_exp_low
            assign fen_imm_exp = fen_imm[EXP_W-1:0];
        end else begin : g_exp_extend
            assign fen_imm_exp = {{(EXP_W - IMM_W) {fen_imm[IMM_W-1]}}, fen_imm};
        end
    endgenerate

    // Read stage
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fen_rd_valid <= 1'b0;
        end else begin
            fen_rd_valid <= fen_execute & (fen_writes | (fen_op == OP_COUT) | (fen_op == OP_CMP) | fen_job_read);
        end
    end

    always @(posedge clk) begin
        if (fen_execute) begin
            fen_rd_op    <= fen_op;
            fen_rd_dst   <= fen_dst;
            fen_rd_a     <= fen_src_a;
            fen_rd_b     <= fen_src_b;
            fen_rd_neg_a <= fen_neg_a;
            fen_rd_neg_b <= fen_neg_b;
            fen_rd_abs_a <= fen_abs_a;
            fen_rd_exp   <= fen_imm_exp;
        end
    end

    hem_float_regfile #(
        .ADDR_W     (ADDR_W),
        .REG_COUNT  (REG_COUNT),
        .CLEAR_WORDS(CLEAR_WORDS),
        .CLEAR_GROUP(CLEAR_GROUP),
        .CLEARS     (CLEARS),
        .REGION_BASE(REGION_BASE),
        .REGION_ALL (REGION_ALL)
    ) u_regfile (
        .clk             (clk),
        .rst_n           (rst_n),
        .frf_clear_valid (fen_clear_valid),
        .frf_clear       (fen_clear),
        .frf_wr_valid    (fen_wb_valid),
        .frf_wr_addr     (fen_wb_addr),
        .frf_wr_data     (fen_wb_data),
        .frf_rd_addr_a   (fen_rd_a),
        .frf_rd_addr_b   (fen_rd_b),
        .frf_rd_value_a  (fen_reg_a),
        .frf_rd_value_b  (fen_reg_b),
        .frf_region_words(fen_region_words)
    );

    // Read-only sources at the top of the address space
    generate
        for (gi = 0; gi < HIGH_COUNT; gi = gi + 1) begin : g_high
            assign fen_high_word[gi] = fen_high[gi*FW+:FW];
        end
    endgenerate

    assign fen_value_a = (&fen_rd_a[ADDR_W-1:HIGH_W]) ? fen_high_word[fen_rd_a[HIGH_W-1:0]] : fen_reg_a;
    assign fen_value_b = (&fen_rd_b[ADDR_W-1:HIGH_W]) ? fen_high_word[fen_rd_b[HIGH_W-1:0]] : fen_reg_b;

    // Negate or take the magnitude of an operand. A job that clears the sign
    // of a zero does so for every operand, negated or not.
    function [FW-1:0] modify;
        input [FW-1:0] value;
        input negate;
        input magnitude;
        reg sign;
        begin
            if (ZERO_SIGN_CLEAR != 0) sign = ((value[FW-1] & ~magnitude) ^ negate) & |value[MAG_W-1:0];
            else sign = (value[FW-1] & ~magnitude) ^ (negate & |value[MAG_W-1:0]);
            modify = {sign, value[FW-2:0]};
        end
    endfunction

    // Execute stage
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fen_ex_valid <= 1'b0;
        end else begin
            fen_ex_valid <= fen_rd_valid;
        end
    end

    always @(posedge clk) begin
        if (fen_rd_valid) begin
            fen_ex_op   <= fen_rd_op;
            fen_ex_dst  <= fen_rd_dst;
            fen_ex_a    <= modify(fen_value_a, fen_rd_neg_a, fen_rd_abs_a);
            fen_ex_b    <= modify(fen_value_b, fen_rd_neg_b, 1'b0);
            fen_ex_fix  <= fen_fix_value;
            fen_ex_exp  <= fen_rd_exp +
                ((fen_rd_op == OP_CIN) ? {{(EXP_W - 8) {fen_fix_exp[7]}}, fen_fix_exp} : {EXP_W{1'b0}});
            fen_ex_mode <= fen_rd_exp[1:0];
        end
    end

    // Arithmetic units
    hem_fmul u_fmul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fen_ex_valid && fen_ex_op == OP_MUL),
        .in_a     (fen_ex_a),
        .in_b     (fen_ex_b),
        .out_valid(fen_mul_valid),
        .out_value(fen_mul_value)
    );

    hem_fadd u_fadd (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (fen_ex_valid && fen_ex_op == OP_ADD),
        .in_a       (fen_ex_a),
        .in_b       (fen_ex_b),
        .in_subtract(1'b0),
        .out_valid  (fen_add_valid),
        .out_value  (fen_add_value)
    );

    hem_frecip u_frecip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fen_ex_valid && fen_ex_op == OP_RECIP),
        .in_ready (fen_recip_ready),
        .in_a     (fen_ex_a),
        .out_valid(fen_recip_valid),
        .out_value(fen_recip_value)
    );

    hem_fconv_in #(
        .IN_W(FIX_W)
    ) u_fconv_in (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fen_ex_valid && fen_ex_op == OP_CIN),
        .in_value (fen_ex_fix),
        .in_exp   (fen_ex_exp),
        .out_valid(fen_cin_valid),
        .out_value(fen_cin_value)
    );

    hem_fconv_out #(
        .OUT_W(COUT_W)
    ) u_fconv_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fen_ex_valid && (fen_ex_op == OP_COUT || fen_ex_convert)),
        .in_value (fen_ex_a),
        .in_exp   (fen_ex_exp),
        .out_valid(fen_cout_valid),
        .out_value(fen_cout_value)
    );

    // Carry each destination beside its operation
    always @(posedge clk) begin
        fen_mul_tag[0]   <= fen_ex_dst;
        fen_add_tag[0]   <= fen_ex_dst;
        fen_cin_tag[0]   <= fen_ex_dst;
        fen_cout_pipe[0] <= fen_ex_dst[COUT_TAG_W-1:0];
        for (stage = 1; stage < MUL_LAT; stage = stage + 1) fen_mul_tag[stage] <= fen_mul_tag[stage-1];
        for (stage = 1; stage < ADD_LAT; stage = stage + 1) fen_add_tag[stage] <= fen_add_tag[stage-1];
        for (stage = 1; stage < CONV_LAT; stage = stage + 1) begin
            fen_cin_tag[stage]   <= fen_cin_tag[stage-1];
            fen_cout_pipe[stage] <= fen_cout_pipe[stage-1];
        end
        if (fen_ex_valid && fen_ex_op == OP_RECIP) fen_recip_tag <= fen_ex_dst;
    end

    assign fen_cout_tag = fen_cout_pipe[CONV_LAT-1];

    // Write the results back
    assign fen_wb_valid[WB_COPY] = fen_ex_valid && fen_ex_op == OP_COPY;
    assign fen_wb_valid[WB_MUL] = fen_mul_valid;
    assign fen_wb_valid[WB_ADD] = fen_add_valid;
    assign fen_wb_valid[WB_CIN] = fen_cin_valid;
    assign fen_wb_valid[WB_RECIP] = fen_recip_valid;
    assign fen_wb_addr[WB_COPY*ADDR_W+:ADDR_W] = fen_ex_dst;
    assign fen_wb_addr[WB_MUL*ADDR_W+:ADDR_W] = fen_mul_tag[MUL_LAT-1];
    assign fen_wb_addr[WB_ADD*ADDR_W+:ADDR_W] = fen_add_tag[ADD_LAT-1];
    assign fen_wb_addr[WB_CIN*ADDR_W+:ADDR_W] = fen_cin_tag[CONV_LAT-1];
    assign fen_wb_addr[WB_RECIP*ADDR_W+:ADDR_W] = fen_recip_tag;
    assign fen_wb_data[WB_COPY*FW+:FW] = fen_ex_a;
    assign fen_wb_data[WB_MUL*FW+:FW] = fen_mul_value;
    assign fen_wb_data[WB_ADD*FW+:FW] = fen_add_value;
    assign fen_wb_data[WB_CIN*FW+:FW] = fen_cin_value;
    assign fen_wb_data[WB_RECIP*FW+:FW] = fen_recip_value;

    // Region of a solve: bit 0 of the immediate when there are two
    assign fen_region_issue = (REGIONS > 1) && fen_imm[0];
    assign fen_ldl_region = (REGIONS > 1) && fen_ldl_imm[0];

    hem_float_scoreboard #(
        .OP_W            (OP_W),
        .ADDR_W          (ADDR_W),
        .FLAG_W          (FLAG_W),
        .IMM_W           (IMM_W),
        .OP_CMP          (OP_CMP),
        .CMP_LT          (CMP_LT),
        .CMP_LE          (CMP_LE),
        .FOP_AND         (FOP_AND),
        .FOP_OR          (FOP_OR),
        .FLAG_XOR        (FLAG_XOR),
        .FLAG_DST_W      (FLAG_DST_W),
        .EQ_BITWISE      (EQ_BITWISE),
        .PROGRAM_FLAGS   (PROGRAM_FLAGS),
        .REG_COUNT       (REG_COUNT),
        .REGION_BASE     (REGION_BASE),
        .REGION_WORDS    (REGION_WORDS),
        .REGIONS         (REGIONS),
        .LDL_SRC_BASE    (LDL_SRC_BASE),
        .LDL_SRC_COUNT   (LDL_SRC_COUNT),
        .LDL_FAILED_CLEAR(LDL_FAILED_CLEAR)
    ) u_scoreboard (
        .clk               (clk),
        .rst_n             (rst_n),
        .fsb_start         (fen_start_job),
        .fsb_execute       (fen_execute),
        .fsb_writes        (fen_writes),
        .fsb_issue_flag    (fen_issue_flag),
        .fsb_issue_cmp     (fen_issue_cmp),
        .fsb_issue_recip   (fen_issue_recip),
        .fsb_dst           (fen_dst),
        .fsb_src_a         (fen_src_a),
        .fsb_src_b         (fen_src_b),
        .fsb_imm           (fen_imm),
        .fsb_region_issue  (fen_region_issue),
        .fsb_flag          (fen_flag),
        .fsb_ex_valid      (fen_ex_valid),
        .fsb_ex_op         (fen_ex_op),
        .fsb_ex_dst        (fen_ex_dst[FLAG_W-1:0]),
        .fsb_ex_a          (fen_ex_a),
        .fsb_ex_b          (fen_ex_b),
        .fsb_ex_mode       (fen_ex_mode),
        .fsb_wb_valid      (fen_wb_valid),
        .fsb_wb_addr       (fen_wb_addr),
        .fsb_recip_valid   (fen_recip_valid),
        .fsb_ldl_run       (fen_ldl_run),
        .fsb_ldl_region    (fen_ldl_region),
        .fsb_ldl_done      (fen_ldl_done),
        .fsb_ldl_failed_out(fen_ldl_failed_out),
        .fsb_flag_reg      (fen_flag_reg),
        .fsb_flag_busy     (fen_flag_busy),
        .fsb_ldl_failed    (fen_ldl_failed),
        .fsb_region_wait   (fen_region_wait),
        .fsb_wait_a        (fen_wait_a),
        .fsb_wait_b        (fen_wait_b),
        .fsb_wait_dst      (fen_wait_dst),
        .fsb_recip_busy    (fen_recip_busy),
        .fsb_any_pending   (fen_any_pending)
    );

    // Solve on a region of the register file, its arguments taken at issue
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fen_ldl_run <= 1'b0;
            fen_ldl_go  <= 1'b0;
            fen_ldl_imm <= {IMM_W{1'b0}};
        end else begin
            fen_ldl_go <= fen_issue_ldl;
            if (fen_issue_ldl) begin
                fen_ldl_run <= 1'b1;
                fen_ldl_imm <= fen_imm;
            end else if (fen_ldl_done) begin
                fen_ldl_run <= 1'b0;
            end
        end
    end

    hem_ldl u_ldl (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_start   (fen_ldl_go),
        .in_n       (fen_ldl_n),
        .in_held    (fen_ldl_held),
        .in_inverse (fen_ldl_inverse),
        .ldl_rel_off(fen_ldl_rel_off),
        .ldl_floor  ({FW{1'b0}}),
        .in_matrix  (fen_ldl_matrix),
        .in_rhs     (fen_ldl_rhs),
        .in_fallback(fen_ldl_fallback),
        .out_ready  (fen_ldl_ready),
        .out_done   (fen_ldl_done),
        .out_x      (fen_ldl_x),
        .out_failed (fen_ldl_failed_out),
        .out_inverse(fen_ldl_p)
    );

endmodule
