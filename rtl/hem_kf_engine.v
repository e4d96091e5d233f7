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
    localparam integer N = HEM_LDL_MAX_N;
    localparam integer TRI = HEM_LDL_TRI;
    localparam integer WORD_W = HEM_TWIST_WORD_W;
    localparam integer CFG_W = 2 * 32 + 11 * 24 + 4;
    localparam integer FIX_W = 48;
    localparam integer ACCS = 6;
    localparam integer ACC_W = 48;
    localparam integer TAG_W = 8;
    localparam integer FLAGS = 1 << KFE_FLAG_W;
    localparam integer PROGRAM_FLAGS = 32;
    localparam integer HIGH_W = KFE_ADDR_W - 2;
    localparam integer HIGH_COUNT = 1 << HIGH_W;
    localparam integer HIGH_BASE = (1 << KFE_ADDR_W) - HIGH_COUNT;
    localparam integer CONV_LAT = HEM_FCONV_LAT;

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

    // Engine at issue and in its stages
    wire                                           kfe_start;
    wire                                           kfe_busy;
    wire    [                        KFE_PC_W-1:0] kfe_fetch_pc;
    wire    [                      KFE_INST_W-1:0] kfe_fetch_inst;
    wire                                           kfe_execute;
    wire    [                        KFE_OP_W-1:0] kfe_op;
    // Flags, sums and words are named by the low bits of an address
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [                      KFE_ADDR_W-1:0] kfe_dst;
    wire    [                      KFE_ADDR_W-1:0] kfe_src_a;
    wire    [                       KFE_IMM_W-1:0] kfe_ldl_imm;
    wire    [                      KFE_ADDR_W-1:0] kfe_rd_a;
    wire    [                      KFE_ADDR_W-1:0] kfe_ex_dst;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                                           kfe_wait_a;
    wire                                           kfe_rd_valid;
    wire                                           kfe_ex_valid;
    wire    [                        KFE_OP_W-1:0] kfe_ex_op;
    reg     [                                 2:0] kfe_ex_src;

    // Flags
    wire    [                       FLAGS-1:0] kfe_flag;
    wire    [                       FLAGS-1:0] kfe_flag_pending;
    wire    [               PROGRAM_FLAGS-1:0] kfe_flag_reg;
    wire    [               PROGRAM_FLAGS-1:0] kfe_flag_busy;
    // Only the low bits of the shifted flags form the solve's held mask
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [                       FLAGS-1:0] kfe_flag_window;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [                           N-1:0] kfe_ldl_failed;
    wire                                       kfe_ldl_run;

    // Holds and operations of the job
    reg                                            kfe_job_ready;
    wire                                           kfe_job_read;
    wire                                           kfe_job_quiet;
    wire    [                                 7:0] kfe_acc_busy;
    reg     [                            ACCS-1:0] kfe_acc_pending;
    wire                                           kfe_fix_acc;
    wire    [                                 2:0] kfe_fix_acc_index;
    wire                                           kfe_issue_acc;
    reg     [                        CONV_LAT-1:0] kfe_conv_busy;
    reg     [                        CONV_LAT-1:0] kfe_cout_acc;
    integer                                        slot;

    // Sources and results
    wire    [                  HIGH_COUNT*FW-1:0] kfe_high;
    wire    [                           FIX_W-1:0] kfe_fix_value;
    wire    [                                 7:0] kfe_fix_exp;
    wire                                           kfe_cout_valid;
    wire    [                           ACC_W-1:0] kfe_cout_value;
    wire    [                           TAG_W-1:0] kfe_cout_tag;
    wire    [                      ACCS*ACC_W-1:0] kfe_acc;
    wire    [                            ACCS-1:0] kfe_acc_written;
    wire                                           kfe_words_busy;
    wire    [             HEM_KF_TWIST*WORD_W-1:0] kfe_cur_words;
    wire    [(HEM_KF_REC_WORDS-KFR_VX)*WORD_W-1:0] kfe_rec_words;

    // Innovation solve
    reg     [                               N-1:0] kfe_ldl_held;
    wire    [               KFE_LDL_REGION*FW-1:0] kfe_ldl_words;
    wire    [                            N*FW-1:0] kfe_ldl_x;
    wire    [                          TRI*FW-1:0] kfe_ldl_p;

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

    // Program table
    assign kfe_fetch_inst = hem_kf_fetch(kfe_fetch_pc);

    // Flags: the program's own, the measurement's masks, the solve's failed set and the valid bit
    assign kfe_flag = {
        {(FLAGS - KFE_FLAG_TWIST_VALID - 1) {1'b0}},
        kfe_twist_valid,
        1'b1,
        kfe_ldl_failed,
        kfe_failed,
        kfe_held,
        kfe_flag_reg
    };
    assign kfe_flag_pending = {
        {(FLAGS - KFE_FLAG_TRUE) {1'b0}}, {N{kfe_ldl_run}}, {(2 * N) {1'b0}}, kfe_flag_busy
    };

    // The solve's held mask is five flags from the instruction's base
    assign kfe_flag_window = kfe_flag >> kfe_src_a[KFE_FLAG_W-1:0];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kfe_ldl_held <= {N{1'b0}};
        end else if (kfe_execute && kfe_op == KFE_OP_LDL) begin
            kfe_ldl_held <= kfe_flag_window[N-1:0];
        end
    end

    // Conversions from a velocity sum wait for it
    assign kfe_acc_busy = {{(8 - ACCS) {1'b0}}, kfe_acc_pending};
    assign kfe_fix_acc = kfe_src_a[KFE_FLAG_W-1:0] >= KFE_FIX_ACC0[KFE_FLAG_W-1:0];
    assign kfe_fix_acc_index = kfe_src_a[2:0] - KFE_FIX_ACC0[2:0];

    always @(*) begin
        case (kfe_op)
            KFE_OP_CIN: kfe_job_ready = ~(kfe_fix_acc & kfe_acc_busy[kfe_fix_acc_index]);
            KFE_OP_ACC: kfe_job_ready = ~kfe_wait_a & ~kfe_acc_busy[kfe_dst[2:0]];
            KFE_OP_VMOV: kfe_job_ready = ~kfe_acc_busy[kfe_dst[2:0]] & ~kfe_acc_busy[kfe_src_a[2:0]];
            KFE_OP_VOUT: kfe_job_ready = ~kfe_acc_busy[kfe_src_a[2:0]];
            KFE_OP_LDL: kfe_job_ready = ~|kfe_flag_busy;
            default: kfe_job_ready = 1'b1;
        endcase
    end

    assign kfe_job_read = (kfe_op == KFE_OP_ACC) | (kfe_op == KFE_OP_VMOV) | (kfe_op == KFE_OP_VOUT);
    assign kfe_issue_acc = kfe_execute & ((kfe_op == KFE_OP_ACC) | (kfe_op == KFE_OP_VMOV));
    assign kfe_job_quiet = ~|kfe_acc_pending & ~|kfe_conv_busy & ~kfe_words_busy;

    // Sums in flight, conversions out, and those that end in a sum
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kfe_acc_pending <= {ACCS{1'b0}};
            kfe_conv_busy   <= {CONV_LAT{1'b0}};
            kfe_cout_acc    <= {CONV_LAT{1'b0}};
        end else begin
            for (slot = 0; slot < ACCS; slot = slot + 1) begin
                if (kfe_issue_acc && kfe_dst[2:0] == slot[2:0]) kfe_acc_pending[slot] <= 1'b1;
                else if (kfe_acc_written[slot]) kfe_acc_pending[slot] <= 1'b0;
            end
            kfe_conv_busy <= {
                kfe_conv_busy[CONV_LAT-2:0],
                kfe_ex_valid && (kfe_ex_op == KFE_OP_COUT || kfe_ex_op == KFE_OP_ACC)
            };
            kfe_cout_acc <= {kfe_cout_acc[CONV_LAT-2:0], kfe_ex_op == KFE_OP_ACC};
        end
    end

    always @(posedge clk) begin
        if (kfe_rd_valid) kfe_ex_src <= kfe_rd_a[2:0];
    end

    // Read-only sources at the top of the address space
    generate
        for (gi = 0; gi < HIGH_COUNT; gi = gi + 1) begin : g_high
            localparam integer ADDR = HIGH_BASE + gi;
            if (ADDR >= KFE_SRC_LDL_X && ADDR < KFE_SRC_LDL_X + N) begin : g_x
                assign kfe_high[gi*FW+:FW] = kfe_ldl_x[(ADDR-KFE_SRC_LDL_X)*FW+:FW];
            end else if (ADDR >= KFE_SRC_LDL_P && ADDR < KFE_SRC_LDL_P + TRI) begin : g_p
                assign kfe_high[gi*FW+:FW] = kfe_ldl_p[(ADDR-KFE_SRC_LDL_P)*FW+:FW];
            end else if (ADDR >= KFE_SRC_INFO && ADDR < KFE_SRC_INFO + TRI) begin : g_info
                assign kfe_high[gi*FW+:FW] = kfe_info[(ADDR-KFE_SRC_INFO)*FW+:FW];
            end else if (ADDR >= KFE_SRC_VEC && ADDR < KFE_SRC_VEC + N) begin : g_vec
                assign kfe_high[gi*FW+:FW] = kfe_vec[(ADDR-KFE_SRC_VEC)*FW+:FW];
            end else if (ADDR >= KFE_SRC_CONST && ADDR < KFE_SRC_CONST + KFE_CONST_COUNT) begin : g_const
                localparam integer INDEX = ADDR - KFE_SRC_CONST;
                assign kfe_high[gi*FW+:FW] = hem_kf_const(INDEX[KFE_ADDR_W-1:0]);
            end else begin : g_zero
                assign kfe_high[gi*FW+:FW] = HEM_FLT_ZERO;
            end
        end
    endgenerate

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

    hem_float_engine #(
        .PC_W            (KFE_PC_W),
        .OP_W            (KFE_OP_W),
        .ADDR_W          (KFE_ADDR_W),
        .FLAG_W          (KFE_FLAG_W),
        .IMM_W           (KFE_IMM_W),
        .ABS_EN          (0),
        .OP_END          (KFE_OP_END),
        .OP_MUL          (KFE_OP_MUL),
        .OP_ADD          (KFE_OP_ADD),
        .OP_RECIP        (KFE_OP_RECIP),
        .OP_COPY         (KFE_OP_COPY),
        .OP_CIN          (KFE_OP_CIN),
        .OP_COUT         (KFE_OP_COUT),
        .OP_CMP          (KFE_OP_CMP),
        .OP_FLAG         (KFE_OP_FLAG),
        .OP_LDL          (KFE_OP_LDL),
        .OP_JUMP         (KFE_OP_JUMP),
        .JUMP_EN         (1),
        .CMP_LT          (KFE_CMP_LT),
        .CMP_LE          (KFE_CMP_LE),
        .FOP_AND         (KFE_FOP_AND),
        .FOP_OR          (KFE_FOP_OR),
        .FLAG_XOR        (1),
        .FLAG_DST_W      (KFE_FLAG_W),
        .EQ_BITWISE      (0),
        .ZERO_SIGN_CLEAR (0),
        .REG_COUNT       (KFE_REG_COUNT),
        .CLEAR_WORDS     (0),
        .CLEAR_GROUP     (1),
        .CLEARS          (1),
        .PROGRAM_FLAGS   (PROGRAM_FLAGS),
        .REGION_BASE     (KFE_LDL_A_BASE),
        .REGION_WORDS    (KFE_LDL_REGION),
        .REGIONS         (1),
        .LDL_SRC_BASE    (KFE_SRC_LDL_X),
        .LDL_SRC_COUNT   (KFE_SRC_LDL_P + TRI - KFE_SRC_LDL_X),
        .LDL_FAILED_CLEAR(0),
        .FIX_W           (FIX_W),
        .COUT_W          (ACC_W),
        .COUT_TAG_W      (TAG_W)
    ) u_engine (
        .clk             (clk),
        .rst_n           (rst_n),
        .fen_start       (eng_start),
        .fen_entry       (hem_kf_entry(eng_job)),
        .fen_fetch_pc    (kfe_fetch_pc),
        .fen_fetch_inst  (kfe_fetch_inst),
        .fen_clear_valid (1'b0),
        .fen_clear       (1'b0),
        .fen_flag        (kfe_flag),
        .fen_flag_pending(kfe_flag_pending),
        .fen_job_ready   (kfe_job_ready),
        .fen_job_read    (kfe_job_read),
        .fen_job_quiet   (kfe_job_quiet),
        .fen_ex_convert  (kfe_ex_op == KFE_OP_ACC),
        .fen_high        (kfe_high),
        .fen_fix_value   (kfe_fix_value),
        .fen_fix_exp     (kfe_fix_exp),
        .fen_ldl_n       (kfe_ldl_imm[HEM_LDL_N_W-1:0]),
        .fen_ldl_held    (kfe_ldl_held),
        .fen_ldl_inverse (kfe_ldl_imm[3]),
        .fen_ldl_rel_off (1'b0),
        .fen_ldl_matrix  (kfe_ldl_words[0+:TRI*FW]),
        .fen_ldl_rhs     (kfe_ldl_words[(KFE_LDL_B_BASE-KFE_LDL_A_BASE)*FW+:N*FW]),
        .fen_ldl_fallback(kfe_ldl_words[(KFE_LDL_F_BASE-KFE_LDL_A_BASE)*FW+:N*FW]),
        .fen_busy        (kfe_busy),
        .fen_done        (eng_done),
        .fen_execute     (kfe_execute),
        .fen_op          (kfe_op),
        .fen_dst         (kfe_dst),
        .fen_src_a       (kfe_src_a),
        .fen_wait_a      (kfe_wait_a),
        .fen_rd_valid    (kfe_rd_valid),
        .fen_rd_a        (kfe_rd_a),
        .fen_ex_valid    (kfe_ex_valid),
        .fen_ex_op       (kfe_ex_op),
        .fen_ex_dst      (kfe_ex_dst),
        .fen_cout_valid  (kfe_cout_valid),
        .fen_cout_value  (kfe_cout_value),
        .fen_cout_tag    (kfe_cout_tag),
        .fen_flag_reg    (kfe_flag_reg),
        .fen_flag_busy   (kfe_flag_busy),
        .fen_ldl_run     (kfe_ldl_run),
        .fen_ldl_imm     (kfe_ldl_imm),
        .fen_ldl_failed  (kfe_ldl_failed),
        .fen_ldl_x       (kfe_ldl_x),
        .fen_ldl_p       (kfe_ldl_p),
        .fen_region_words(kfe_ldl_words),
        // slang lint_off empty-output-connection
        /* verilator lint_off PINCONNECTEMPTY */
        .fen_src_b       (),
        .fen_imm         ()
        /* verilator lint_on PINCONNECTEMPTY */
        // slang lint_on empty-output-connection
    );

    // Velocity sums and result words
    hem_kf_words u_words (
        .clk            (clk),
        .rst_n          (rst_n),
        .kfw_clear_rec  (kfe_start && eng_job == KFE_JOB_UPDATE),
        .kfw_ex_valid   (kfe_ex_valid),
        .kfw_ex_op      (kfe_ex_op),
        .kfw_ex_dst     (kfe_ex_dst[TAG_W-1:0]),
        .kfw_ex_src     (kfe_ex_src),
        .kfw_conv_valid (kfe_cout_valid),
        .kfw_conv_acc   (kfe_cout_acc[CONV_LAT-1]),
        .kfw_conv_tag   (kfe_cout_tag),
        .kfw_conv_value (kfe_cout_value),
        .kfw_acc        (kfe_acc),
        .kfw_acc_written(kfe_acc_written),
        .kfw_busy       (kfe_words_busy),
        .kfw_cur_words  (kfe_cur_words),
        .kfw_rec_words  (kfe_rec_words)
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
    assign eng_initialized = kfe_flag_reg[KFE_FLAG_INITIALIZED];

endmodule
