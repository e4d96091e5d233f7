// Twist filter arithmetic engine

module hem_kf_engine (
    clk,
    rst_n,
    eng_start,
    eng_job,
    eng_dt,
    eng_sample,
    eng_cfg,
    eng_meas_info,
    eng_meas_vec,
    eng_meas_held,
    eng_meas_failed,
    eng_meas_twist,
    eng_meas_twist_valid,
    eng_busy,
    eng_done,
    eng_initialized,
    eng_cur_words,
    eng_rec_words,
    eng_flags
);

    `include "hem_params.vh"
    `include "hem_kf.vh"
    `include "hem_kf_program.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer N = HEM_LDL_MAX_N;
    localparam integer TRI = HEM_LDL_TRI;
    localparam integer WORD_W = HEM_TWIST_WORD_W;
    localparam integer CFG_W = 2 * 32 + 11 * 24 + 4;
    localparam integer FIX_W = 48;
    localparam integer ACCS = 6;
    localparam integer ACC_W = 48;
    localparam integer FLAGS = 1 << KFE_FLAG_W;
    localparam integer SOURCES = 1 << KFE_ADDR_W;
    localparam integer HIGH_W = KFE_ADDR_W - 2;
    localparam integer HIGH_COUNT = 1 << HIGH_W;
    localparam integer HIGH_BASE = SOURCES - HIGH_COUNT;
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
    input wire eng_start;
    input wire [2:0] eng_job;
    input wire [HEM_KF_TIME_W-1:0] eng_dt;
    input wire [HEM_KF_BEAT_W-1:0] eng_sample;
    input wire [CFG_W-1:0] eng_cfg;
    input wire [TRI*FW-1:0] eng_meas_info;
    input wire [N*FW-1:0] eng_meas_vec;
    input wire [N-1:0] eng_meas_held;
    input wire [N-1:0] eng_meas_failed;
    input wire [KFE_TWIST_WORDS*WORD_W-1:0] eng_meas_twist;
    input wire eng_meas_twist_valid;
    output wire eng_busy;
    output wire eng_done;
    output wire eng_initialized;
    output wire [HEM_KF_TWIST*WORD_W-1:0] eng_cur_words;
    output wire [HEM_KF_REC_W-1:0] eng_rec_words;
    output wire [15:0] eng_flags;

    // Job operands, taken at the start
    reg     [                          TRI*FW-1:0] kfe_info;
    reg     [                            N*FW-1:0] kfe_vec;
    reg     [                               N-1:0] kfe_held;
    reg     [                               N-1:0] kfe_failed;
    reg                                            kfe_twist_valid;

    // Run control and fetch
    reg                                            kfe_busy;
    reg                                            kfe_done;
    reg     [                        KFE_PC_W-1:0] kfe_fetch_pc;
    reg                                            kfe_inst_valid;
    reg     [                      KFE_INST_W-1:0] kfe_inst;

    // Instruction fields
    wire    [                        KFE_OP_W-1:0] kfe_op;
    wire    [                      KFE_ADDR_W-1:0] kfe_dst;
    wire    [                      KFE_ADDR_W-1:0] kfe_src_a;
    wire    [                      KFE_ADDR_W-1:0] kfe_src_b;
    wire                                           kfe_neg_a;
    wire                                           kfe_neg_b;
    wire                                           kfe_cond_en;
    wire                                           kfe_cond_inv;
    wire    [                      KFE_FLAG_W-1:0] kfe_cond_flag;
    wire    [                       KFE_IMM_W-1:0] kfe_imm;

    // Flags and scoreboard
    wire    [                                31:0] kfe_flag_reg;
    wire    [                                31:0] kfe_flag_busy;
    wire    [                           FLAGS-1:0] kfe_flag;
    wire    [                           FLAGS-1:0] kfe_flag_pending;
    wire    [                               N-1:0] kfe_flag_held;
    wire                                           kfe_ldl_inputs_busy;
    wire    [                                 7:0] kfe_acc_busy;
    wire                                           kfe_writes;
    wire                                           kfe_wait_a;
    wire                                           kfe_wait_b;
    wire                                           kfe_wait_dst;

    // Issue
    wire                                           kfe_start;
    wire                                           kfe_run;
    wire                                           kfe_cond_wait;
    wire                                           kfe_cond_ok;
    reg                                            kfe_ready_op;
    wire                                           kfe_execute;
    wire                                           kfe_advance;
    wire                                           kfe_jump;
    wire                                           kfe_finish;
    wire                                           kfe_quiet;
    wire                                           kfe_issue_ldl;
    wire                                           kfe_issue_flag;
    wire                                           kfe_issue_cmp;
    wire                                           kfe_issue_recip;

    // Read stage
    reg                                            kfe_rd_valid;
    reg     [                        KFE_OP_W-1:0] kfe_rd_op;
    reg     [                      KFE_ADDR_W-1:0] kfe_rd_dst;
    reg     [                      KFE_ADDR_W-1:0] kfe_rd_a;
    reg     [                      KFE_ADDR_W-1:0] kfe_rd_b;
    reg                                            kfe_rd_neg_a;
    reg                                            kfe_rd_neg_b;
    reg     [                           EXP_W-1:0] kfe_rd_exp;
    wire    [                              FW-1:0] kfe_reg_a;
    wire    [                              FW-1:0] kfe_reg_b;
    wire    [                              FW-1:0] kfe_high_a;
    wire    [                              FW-1:0] kfe_high_b;
    wire    [                              FW-1:0] kfe_value_a;
    wire    [                              FW-1:0] kfe_value_b;
    wire    [                              FW-1:0] kfe_high            [0:HIGH_COUNT-1];
    wire    [                           FIX_W-1:0] kfe_fix_value;
    wire    [                                 7:0] kfe_fix_exp;

    // Execute stage
    reg                                            kfe_ex_valid;
    reg     [                        KFE_OP_W-1:0] kfe_ex_op;
    reg     [                      KFE_ADDR_W-1:0] kfe_ex_dst;
    reg     [                              FW-1:0] kfe_ex_a;
    reg     [                              FW-1:0] kfe_ex_b;
    reg     [                           FIX_W-1:0] kfe_ex_fix;
    reg     [                           EXP_W-1:0] kfe_ex_exp;
    reg     [                                 1:0] kfe_ex_mode;
    reg     [                                 2:0] kfe_ex_src;

    // Units and their destinations
    wire                                           kfe_mul_valid;
    wire    [                              FW-1:0] kfe_mul_value;
    wire                                           kfe_add_valid;
    wire    [                              FW-1:0] kfe_add_value;
    wire                                           kfe_cin_valid;
    wire    [                              FW-1:0] kfe_cin_value;
    wire                                           kfe_cout_valid;
    wire    [                           ACC_W-1:0] kfe_cout_value;
    wire                                           kfe_recip_ready;
    wire                                           kfe_recip_valid;
    wire    [                              FW-1:0] kfe_recip_value;
    reg     [                      KFE_ADDR_W-1:0] kfe_mul_tag         [   0:MUL_LAT-1];
    reg     [                      KFE_ADDR_W-1:0] kfe_add_tag         [   0:ADD_LAT-1];
    reg     [                      KFE_ADDR_W-1:0] kfe_cin_tag         [  0:CONV_LAT-1];
    reg     [                      KFE_ADDR_W-1:0] kfe_cout_tag        [  0:CONV_LAT-1];
    reg     [                      KFE_ADDR_W-1:0] kfe_recip_tag;
    wire                                           kfe_recip_busy;
    reg     [                        CONV_LAT-1:0] kfe_cout_acc;
    wire    [                            ACCS-1:0] kfe_acc_pending;
    wire    [                      ACCS*ACC_W-1:0] kfe_acc;
    wire    [                            ACCS-1:0] kfe_acc_written;
    wire                                           kfe_words_busy;
    wire    [             HEM_KF_TWIST*WORD_W-1:0] kfe_cur_words;
    wire    [(HEM_KF_REC_WORDS-KFR_VX)*WORD_W-1:0] kfe_rec_words;
    wire                                           kfe_fix_acc;
    wire    [                                 2:0] kfe_fix_acc_index;
    wire                                           kfe_issue_acc;
    integer                                        stage;

    // Register file ports
    wire    [                           PORTS-1:0] kfe_wb_valid;
    wire    [                PORTS*KFE_ADDR_W-1:0] kfe_wb_addr;
    wire    [                        PORTS*FW-1:0] kfe_wb_data;
    wire    [               KFE_LDL_REGION*FW-1:0] kfe_ldl_words;

    // Innovation solve
    reg                                            kfe_ldl_run;
    reg                                            kfe_ldl_go;
    reg     [                     HEM_LDL_N_W-1:0] kfe_ldl_n;
    reg     [                               N-1:0] kfe_ldl_held;
    reg                                            kfe_ldl_inverse;
    wire                                           kfe_ldl_ready;
    wire                                           kfe_ldl_done;
    wire    [                            N*FW-1:0] kfe_ldl_x;
    wire    [                               N-1:0] kfe_ldl_failed_out;
    wire    [                          TRI*FW-1:0] kfe_ldl_inverse_out;


    genvar gi;

    assign kfe_start = eng_start & ~kfe_busy;

    // Take the job's operands
    always @(posedge clk) begin
        if (kfe_start) begin
            kfe_info   <= eng_meas_info;
            kfe_vec    <= eng_meas_vec;
            kfe_held   <= eng_meas_held;
            kfe_failed <= eng_meas_failed;
            kfe_twist_valid <= eng_meas_twist_valid;
        end
    end

    // Split the instruction
    assign kfe_op = kfe_inst[KFE_INST_W-1-:KFE_OP_W];
    assign kfe_dst = kfe_inst[KFE_INST_W-KFE_OP_W-1-:KFE_ADDR_W];
    assign kfe_src_a = kfe_inst[KFE_INST_W-KFE_OP_W-KFE_ADDR_W-1-:KFE_ADDR_W];
    assign kfe_src_b = kfe_inst[KFE_INST_W-KFE_OP_W-2*KFE_ADDR_W-1-:KFE_ADDR_W];
    assign kfe_neg_a = kfe_inst[KFE_IMM_W+KFE_FLAG_W+3];
    assign kfe_neg_b = kfe_inst[KFE_IMM_W+KFE_FLAG_W+2];
    assign kfe_cond_en = kfe_inst[KFE_IMM_W+KFE_FLAG_W+1];
    assign kfe_cond_inv = kfe_inst[KFE_IMM_W+KFE_FLAG_W];
    assign kfe_cond_flag = kfe_inst[KFE_IMM_W+:KFE_FLAG_W];
    assign kfe_imm = kfe_inst[KFE_IMM_W-1:0];

    // Hold an instruction while an operand or its destination is in flight
    assign kfe_writes = (kfe_op == KFE_OP_MUL) | (kfe_op == KFE_OP_ADD) | (kfe_op == KFE_OP_RECIP) |
        (kfe_op == KFE_OP_COPY) | (kfe_op == KFE_OP_CIN);
    assign kfe_cond_wait = kfe_cond_en & kfe_flag_pending[kfe_cond_flag];
    assign kfe_cond_ok = ~kfe_cond_en | (kfe_flag[kfe_cond_flag] ^ kfe_cond_inv);

    // Conversions from a velocity sum wait for it
    assign kfe_acc_busy = {{(8 - ACCS) {1'b0}}, kfe_acc_pending};
    assign kfe_fix_acc = kfe_src_a[KFE_FLAG_W-1:0] >= KFE_FIX_ACC0[KFE_FLAG_W-1:0];
    assign kfe_fix_acc_index = kfe_src_a[2:0] - KFE_FIX_ACC0[2:0];

    always @(*) begin
        case (kfe_op)
            KFE_OP_MUL, KFE_OP_ADD: kfe_ready_op = ~kfe_wait_a & ~kfe_wait_b & ~kfe_wait_dst;
            KFE_OP_RECIP:
            kfe_ready_op = ~kfe_wait_a & ~kfe_wait_dst & ~kfe_recip_busy & kfe_recip_ready;
            KFE_OP_COPY: kfe_ready_op = ~kfe_wait_a & ~kfe_wait_dst;
            KFE_OP_CIN: begin
                kfe_ready_op = ~kfe_wait_dst & ~(kfe_fix_acc & kfe_acc_busy[kfe_fix_acc_index]);
            end
            KFE_OP_ACC: kfe_ready_op = ~kfe_wait_a & ~kfe_acc_busy[kfe_dst[2:0]];
            KFE_OP_VMOV: kfe_ready_op = ~kfe_acc_busy[kfe_dst[2:0]] & ~kfe_acc_busy[kfe_src_a[2:0]];
            KFE_OP_VOUT: kfe_ready_op = ~kfe_acc_busy[kfe_src_a[2:0]];
            KFE_OP_COUT: kfe_ready_op = ~kfe_wait_a;
            KFE_OP_CMP: begin
                kfe_ready_op = ~kfe_wait_a & ~kfe_wait_b & ~kfe_flag_pending[kfe_dst[KFE_FLAG_W-1:0]];
            end
            KFE_OP_FLAG: begin
                kfe_ready_op = ~kfe_flag_pending[kfe_src_a[KFE_FLAG_W-1:0]] &
                    ~kfe_flag_pending[kfe_src_b[KFE_FLAG_W-1:0]] &
                    ~kfe_flag_pending[kfe_dst[KFE_FLAG_W-1:0]];
            end
            KFE_OP_LDL: begin
                kfe_ready_op = ~kfe_ldl_run & kfe_ldl_ready & ~|kfe_flag_busy &
                    ~kfe_ldl_inputs_busy;
            end
            KFE_OP_END: kfe_ready_op = kfe_quiet;
            default: kfe_ready_op = 1'b1;
        endcase
    end

    // Skip an instruction whose condition fails, else run it when ready
    assign kfe_run = kfe_busy & kfe_inst_valid & ~kfe_cond_wait;
    assign kfe_execute = kfe_run & kfe_cond_ok & kfe_ready_op;
    assign kfe_advance = kfe_run & (~kfe_cond_ok | kfe_ready_op) & (kfe_op != KFE_OP_END);
    assign kfe_jump = kfe_execute & (kfe_op == KFE_OP_JUMP);
    assign kfe_finish = kfe_execute & (kfe_op == KFE_OP_END);
    assign kfe_issue_ldl = kfe_execute & (kfe_op == KFE_OP_LDL);
    assign kfe_issue_flag = kfe_execute & (kfe_op == KFE_OP_FLAG);
    assign kfe_issue_cmp = kfe_execute & (kfe_op == KFE_OP_CMP);
    assign kfe_issue_recip = kfe_execute & (kfe_op == KFE_OP_RECIP);
    assign kfe_issue_acc = kfe_execute & ((kfe_op == KFE_OP_ACC) | (kfe_op == KFE_OP_VMOV));

    // Run control
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kfe_busy       <= 1'b0;
            kfe_done       <= 1'b0;
            kfe_fetch_pc   <= {KFE_PC_W{1'b0}};
            kfe_inst_valid <= 1'b0;
        end else begin
            kfe_done <= kfe_finish;
            if (kfe_start) begin
                kfe_busy       <= 1'b1;
                kfe_fetch_pc   <= hem_kf_entry(eng_job);
                kfe_inst_valid <= 1'b0;
            end else if (kfe_finish) begin
                kfe_busy       <= 1'b0;
                kfe_inst_valid <= 1'b0;
            end else if (kfe_jump) begin
                kfe_fetch_pc   <= kfe_imm[KFE_PC_W-1:0];
                kfe_inst_valid <= 1'b0;
            end else if (kfe_busy && (kfe_advance || !kfe_inst_valid)) begin
                kfe_fetch_pc   <= kfe_fetch_pc + 1'b1;
                kfe_inst_valid <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (kfe_busy && (kfe_advance || !kfe_inst_valid)) kfe_inst <= hem_kf_fetch(kfe_fetch_pc);
    end

    // Read stage
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kfe_rd_valid <= 1'b0;
        end else begin
            kfe_rd_valid <= kfe_execute & (kfe_writes | (kfe_op == KFE_OP_COUT) | (kfe_op == KFE_OP_CMP) |
                (kfe_op == KFE_OP_ACC) | (kfe_op == KFE_OP_VMOV) | (kfe_op == KFE_OP_VOUT));
        end
    end

    always @(posedge clk) begin
        if (kfe_execute) begin
            kfe_rd_op    <= kfe_op;
            kfe_rd_dst   <= kfe_dst;
            kfe_rd_a     <= kfe_src_a;
            kfe_rd_b     <= kfe_src_b;
            kfe_rd_neg_a <= kfe_neg_a;
            kfe_rd_neg_b <= kfe_neg_b;
            kfe_rd_exp   <= kfe_imm[EXP_W-1:0];
        end
    end

    hem_kf_regfile u_regfile (
        .clk           (clk),
        .kfr_wr_valid  (kfe_wb_valid),
        .kfr_wr_addr   (kfe_wb_addr),
        .kfr_wr_data   (kfe_wb_data),
        .kfr_rd_addr_a (kfe_rd_a),
        .kfr_rd_addr_b (kfe_rd_b),
        .kfr_rd_value_a(kfe_reg_a),
        .kfr_rd_value_b(kfe_reg_b),
        .kfr_ldl_words (kfe_ldl_words)
    );

    // Read-only sources at the top of the address space
    generate
        for (gi = 0; gi < HIGH_COUNT; gi = gi + 1) begin : g_high
            localparam integer ADDR = HIGH_BASE + gi;
            if (ADDR >= KFE_SRC_LDL_X && ADDR < KFE_SRC_LDL_X + N) begin : g_x
                assign kfe_high[gi] = kfe_ldl_x[(ADDR-KFE_SRC_LDL_X)*FW+:FW];
            end else if (ADDR >= KFE_SRC_LDL_P && ADDR < KFE_SRC_LDL_P + TRI) begin : g_p
                assign kfe_high[gi] = kfe_ldl_inverse_out[(ADDR-KFE_SRC_LDL_P)*FW+:FW];
            end else if (ADDR >= KFE_SRC_INFO && ADDR < KFE_SRC_INFO + TRI) begin : g_info
                assign kfe_high[gi] = kfe_info[(ADDR-KFE_SRC_INFO)*FW+:FW];
            end else if (ADDR >= KFE_SRC_VEC && ADDR < KFE_SRC_VEC + N) begin : g_vec
                assign kfe_high[gi] = kfe_vec[(ADDR-KFE_SRC_VEC)*FW+:FW];
            end else if (ADDR >= KFE_SRC_CONST && ADDR < KFE_SRC_CONST + KFE_CONST_COUNT) begin : g_const
                localparam integer INDEX = ADDR - KFE_SRC_CONST;
                assign kfe_high[gi] = hem_kf_const(INDEX[KFE_ADDR_W-1:0]);
            end else begin : g_zero
                assign kfe_high[gi] = HEM_FLT_ZERO;
            end
        end
    endgenerate

    assign kfe_high_a  = kfe_high[kfe_rd_a[HIGH_W-1:0]];
    assign kfe_high_b  = kfe_high[kfe_rd_b[HIGH_W-1:0]];
    assign kfe_value_a = (&kfe_rd_a[KFE_ADDR_W-1:HIGH_W]) ? kfe_high_a : kfe_reg_a;
    assign kfe_value_b = (&kfe_rd_b[KFE_ADDR_W-1:HIGH_W]) ? kfe_high_b : kfe_reg_b;

    // Fixed-point sources of the conversions
    hem_kf_operands u_operands (
        .clk           (clk),
        .kfo_take      (kfe_start),
        .eng_dt        (eng_dt),
        .eng_sample    (eng_sample),
        .eng_cfg       (eng_cfg),
        .eng_meas_twist(eng_meas_twist),
        .kfo_acc       (kfe_acc),
        .kfo_select    (kfe_rd_a[5:0]),
        .kfo_fix_value (kfe_fix_value),
        .kfo_fix_exp   (kfe_fix_exp)
    );

    // Negation of an operand leaves zero unchanged
    function [FW-1:0] negate;
        input [FW-1:0] value;
        input flip;
        begin
            negate = {value[FW-1] ^ (flip & |value[MAG_W-1:0]), value[FW-2:0]};
        end
    endfunction

    // Execute stage
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kfe_ex_valid <= 1'b0;
        end else begin
            kfe_ex_valid <= kfe_rd_valid;
        end
    end

    always @(posedge clk) begin
        if (kfe_rd_valid) begin
            kfe_ex_op <= kfe_rd_op;
            kfe_ex_dst <= kfe_rd_dst;
            kfe_ex_a <= negate(kfe_value_a, kfe_rd_neg_a);
            kfe_ex_b <= negate(kfe_value_b, kfe_rd_neg_b);
            kfe_ex_fix <= kfe_fix_value;
            kfe_ex_exp  <= kfe_rd_exp + ((kfe_rd_op == KFE_OP_CIN) ? {{(EXP_W - 8) {kfe_fix_exp[7]}}, kfe_fix_exp} : {EXP_W{1'b0}});
            kfe_ex_mode <= kfe_rd_exp[1:0];
            kfe_ex_src <= kfe_rd_a[2:0];
        end
    end

    // Arithmetic units
    hem_fmul u_fmul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (kfe_ex_valid && kfe_ex_op == KFE_OP_MUL),
        .in_a     (kfe_ex_a),
        .in_b     (kfe_ex_b),
        .out_valid(kfe_mul_valid),
        .out_value(kfe_mul_value)
    );

    hem_fadd u_fadd (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (kfe_ex_valid && kfe_ex_op == KFE_OP_ADD),
        .in_a       (kfe_ex_a),
        .in_b       (kfe_ex_b),
        .in_subtract(1'b0),
        .out_valid  (kfe_add_valid),
        .out_value  (kfe_add_value)
    );

    hem_frecip u_frecip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (kfe_ex_valid && kfe_ex_op == KFE_OP_RECIP),
        .in_ready (kfe_recip_ready),
        .in_a     (kfe_ex_a),
        .out_valid(kfe_recip_valid),
        .out_value(kfe_recip_value)
    );

    hem_fconv_in #(
        .IN_W(FIX_W)
    ) u_fconv_in (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (kfe_ex_valid && kfe_ex_op == KFE_OP_CIN),
        .in_value (kfe_ex_fix),
        .in_exp   (kfe_ex_exp),
        .out_valid(kfe_cin_valid),
        .out_value(kfe_cin_value)
    );

    hem_fconv_out #(
        .OUT_W(ACC_W)
    ) u_fconv_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (kfe_ex_valid && (kfe_ex_op == KFE_OP_COUT || kfe_ex_op == KFE_OP_ACC)),
        .in_value (kfe_ex_a),
        .in_exp   (kfe_ex_exp),
        .out_valid(kfe_cout_valid),
        .out_value(kfe_cout_value)
    );

    // Carry each destination beside its operation
    always @(posedge clk) begin
        kfe_mul_tag[0]  <= kfe_ex_dst;
        kfe_add_tag[0]  <= kfe_ex_dst;
        kfe_cin_tag[0]  <= kfe_ex_dst;
        kfe_cout_tag[0] <= kfe_ex_dst;
        for (stage = 1; stage < MUL_LAT; stage = stage + 1) begin
            kfe_mul_tag[stage] <= kfe_mul_tag[stage-1];
        end
        for (stage = 1; stage < ADD_LAT; stage = stage + 1) begin
            kfe_add_tag[stage] <= kfe_add_tag[stage-1];
        end
        for (stage = 1; stage < CONV_LAT; stage = stage + 1) begin
            kfe_cin_tag[stage]  <= kfe_cin_tag[stage-1];
            kfe_cout_tag[stage] <= kfe_cout_tag[stage-1];
        end
        if (kfe_ex_valid && kfe_ex_op == KFE_OP_RECIP) kfe_recip_tag <= kfe_ex_dst;
    end

    // Velocity sums and result words
    hem_kf_words u_words (
        .clk            (clk),
        .rst_n          (rst_n),
        .kfw_clear_rec  (kfe_start && eng_job == KFE_JOB_UPDATE),
        .kfw_ex_valid   (kfe_ex_valid),
        .kfw_ex_op      (kfe_ex_op),
        .kfw_ex_dst     (kfe_ex_dst[7:0]),
        .kfw_ex_src     (kfe_ex_src),
        .kfw_conv_valid (kfe_cout_valid),
        .kfw_conv_acc   (kfe_cout_acc[CONV_LAT-1]),
        .kfw_conv_tag   (kfe_cout_tag[CONV_LAT-1][7:0]),
        .kfw_conv_value (kfe_cout_value),
        .kfw_acc        (kfe_acc),
        .kfw_acc_written(kfe_acc_written),
        .kfw_busy       (kfe_words_busy),
        .kfw_cur_words  (kfe_cur_words),
        .kfw_rec_words  (kfe_rec_words)
    );

    // Mark the conversions that end in a velocity sum
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kfe_cout_acc <= {CONV_LAT{1'b0}};
        end else begin
            kfe_cout_acc <= {kfe_cout_acc[CONV_LAT-2:0], kfe_ex_op == KFE_OP_ACC};
        end
    end

    // Write the results back
    assign kfe_wb_valid[WB_COPY] = kfe_ex_valid && kfe_ex_op == KFE_OP_COPY;
    assign kfe_wb_valid[WB_MUL] = kfe_mul_valid;
    assign kfe_wb_valid[WB_ADD] = kfe_add_valid;
    assign kfe_wb_valid[WB_CIN] = kfe_cin_valid;
    assign kfe_wb_valid[WB_RECIP] = kfe_recip_valid;
    assign kfe_wb_addr[WB_COPY*KFE_ADDR_W+:KFE_ADDR_W] = kfe_ex_dst;
    assign kfe_wb_addr[WB_MUL*KFE_ADDR_W+:KFE_ADDR_W] = kfe_mul_tag[MUL_LAT-1];
    assign kfe_wb_addr[WB_ADD*KFE_ADDR_W+:KFE_ADDR_W] = kfe_add_tag[ADD_LAT-1];
    assign kfe_wb_addr[WB_CIN*KFE_ADDR_W+:KFE_ADDR_W] = kfe_cin_tag[CONV_LAT-1];
    assign kfe_wb_addr[WB_RECIP*KFE_ADDR_W+:KFE_ADDR_W] = kfe_recip_tag;
    assign kfe_wb_data[WB_COPY*FW+:FW] = kfe_ex_a;
    assign kfe_wb_data[WB_MUL*FW+:FW] = kfe_mul_value;
    assign kfe_wb_data[WB_ADD*FW+:FW] = kfe_add_value;
    assign kfe_wb_data[WB_CIN*FW+:FW] = kfe_cin_value;
    assign kfe_wb_data[WB_RECIP*FW+:FW] = kfe_recip_value;

    hem_kf_scoreboard u_scoreboard (
        .clk                (clk),
        .rst_n              (rst_n),
        .kfs_execute        (kfe_execute),
        .kfs_writes         (kfe_writes),
        .kfs_issue_flag     (kfe_issue_flag),
        .kfs_issue_cmp      (kfe_issue_cmp),
        .kfs_issue_recip    (kfe_issue_recip),
        .kfs_issue_acc      (kfe_issue_acc),
        .kfs_dst            (kfe_dst),
        .kfs_src_a          (kfe_src_a),
        .kfs_src_b          (kfe_src_b),
        .kfs_imm            (kfe_imm),
        .kfs_held           (kfe_held),
        .kfs_failed         (kfe_failed),
        .kfs_twist_valid    (kfe_twist_valid),
        .kfs_rd_valid       (kfe_rd_valid),
        .kfs_ex_valid       (kfe_ex_valid),
        .kfs_ex_op          (kfe_ex_op),
        .kfs_ex_dst         (kfe_ex_dst[KFE_FLAG_W-1:0]),
        .kfs_ex_a           (kfe_ex_a),
        .kfs_ex_b           (kfe_ex_b),
        .kfs_ex_mode        (kfe_ex_mode),
        .kfs_wb_valid       (kfe_wb_valid),
        .kfs_wb_addr        (kfe_wb_addr),
        .kfs_recip_valid    (kfe_recip_valid),
        .kfs_acc_written    (kfe_acc_written),
        .kfs_words_busy     (kfe_words_busy),
        .kfs_ldl_run        (kfe_ldl_run),
        .kfs_ldl_done       (kfe_ldl_done),
        .kfs_ldl_failed_out (kfe_ldl_failed_out),
        .kfs_flag           (kfe_flag),
        .kfs_flag_pending   (kfe_flag_pending),
        .kfs_flag_reg       (kfe_flag_reg),
        .kfs_flag_busy      (kfe_flag_busy),
        .kfs_ldl_held       (kfe_flag_held),
        .kfs_ldl_inputs_busy(kfe_ldl_inputs_busy),
        .kfs_wait_a         (kfe_wait_a),
        .kfs_wait_b         (kfe_wait_b),
        .kfs_wait_dst       (kfe_wait_dst),
        .kfs_recip_busy     (kfe_recip_busy),
        .kfs_acc_pending    (kfe_acc_pending),
        .kfs_quiet          (kfe_quiet)
    );

    // Innovation solve on the register file's solve region
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kfe_ldl_run     <= 1'b0;
            kfe_ldl_go      <= 1'b0;
            kfe_ldl_n       <= {HEM_LDL_N_W{1'b0}};
            kfe_ldl_held    <= {N{1'b0}};
            kfe_ldl_inverse <= 1'b0;
        end else begin
            kfe_ldl_go <= kfe_issue_ldl;
            if (kfe_issue_ldl) begin
                kfe_ldl_run <= 1'b1;
                kfe_ldl_n <= kfe_imm[HEM_LDL_N_W-1:0];
                kfe_ldl_inverse <= kfe_imm[3];
                kfe_ldl_held <= kfe_flag_held;
            end else if (kfe_ldl_done) begin
                kfe_ldl_run <= 1'b0;
            end
        end
    end

    hem_ldl u_ldl (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_start   (kfe_ldl_go),
        .in_n       (kfe_ldl_n),
        .in_held    (kfe_ldl_held),
        .in_inverse (kfe_ldl_inverse),
        .ldl_rel_off(1'b0),
        .in_matrix  (kfe_ldl_words[KFE_LDL_A_BASE*FW+:TRI*FW]),
        .in_rhs     (kfe_ldl_words[KFE_LDL_B_BASE*FW+:N*FW]),
        .in_fallback(kfe_ldl_words[KFE_LDL_F_BASE*FW+:N*FW]),
        .out_ready  (kfe_ldl_ready),
        .out_done   (kfe_ldl_done),
        .out_x      (kfe_ldl_x),
        .out_failed (kfe_ldl_failed_out),
        .out_inverse(kfe_ldl_inverse_out)
    );

    // Results
    assign eng_cur_words = kfe_cur_words;
    assign eng_rec_words[HEM_KF_REC_W-1:KFR_VX*WORD_W] = kfe_rec_words;
    assign eng_flags = {
        3'b000,
        kfe_flag_reg[KFE_FLAG_MEASURED+:N],
        kfe_flag_reg[KFE_FLAG_UNINIT],
        1'b0,
        kfe_flag_reg[KFE_FLAG_PSEUDO_VZ],
        kfe_flag_reg[KFE_FLAG_REINIT],
        1'b0,
        kfe_flag_reg[KFE_FLAG_INIT],
        kfe_flag_reg[KFE_FLAG_REJECTED],
        kfe_flag_reg[KFE_FLAG_APPLIED]
    };
    assign eng_rec_words[KFR_FRAME_TIME*WORD_W+:WORD_W] = {WORD_W{1'b0}};
    assign eng_rec_words[KFR_FLAGS*WORD_W+:WORD_W] = {16'd0, eng_flags};
    assign eng_busy = kfe_busy;
    assign eng_done = kfe_done;
    assign eng_initialized = kfe_flag_reg[KFE_FLAG_INITIALIZED];

endmodule
