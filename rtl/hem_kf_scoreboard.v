// Twist filter engine scoreboard and flags

module hem_kf_scoreboard (
    clk,
    rst_n,
    kfs_execute,
    kfs_writes,
    kfs_issue_flag,
    kfs_issue_cmp,
    kfs_issue_recip,
    kfs_issue_acc,
    kfs_dst,
    kfs_src_a,
    kfs_src_b,
    kfs_imm,
    kfs_held,
    kfs_failed,
    kfs_twist_valid,
    kfs_rd_valid,
    kfs_ex_valid,
    kfs_ex_op,
    kfs_ex_dst,
    kfs_ex_a,
    kfs_ex_b,
    kfs_ex_mode,
    kfs_wb_valid,
    kfs_wb_addr,
    kfs_recip_valid,
    kfs_acc_written,
    kfs_words_busy,
    kfs_ldl_run,
    kfs_ldl_done,
    kfs_ldl_failed_out,
    kfs_flag,
    kfs_flag_pending,
    kfs_flag_reg,
    kfs_flag_busy,
    kfs_ldl_held,
    kfs_ldl_inputs_busy,
    kfs_wait_a,
    kfs_wait_b,
    kfs_wait_dst,
    kfs_recip_busy,
    kfs_acc_pending,
    kfs_quiet
);

    `include "hem_params.vh"
    `include "hem_kf_program.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer N = HEM_LDL_MAX_N;
    localparam integer TRI = HEM_LDL_TRI;
    localparam integer ACCS = 6;
    localparam integer FLAGS = 1 << KFE_FLAG_W;
    localparam integer SOURCES = 1 << KFE_ADDR_W;
    localparam integer PORTS = 5;
    localparam integer CONV_LAT = HEM_FCONV_LAT;

    input wire clk;
    input wire rst_n;

    // Instruction at issue
    input wire kfs_execute;
    input wire kfs_writes;
    input wire kfs_issue_flag;
    input wire kfs_issue_cmp;
    input wire kfs_issue_recip;
    input wire kfs_issue_acc;
    input wire [KFE_ADDR_W-1:0] kfs_dst;
    input wire [KFE_ADDR_W-1:0] kfs_src_a;
    input wire [KFE_ADDR_W-1:0] kfs_src_b;
    // Flag operations use the low five bits of the immediate
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [KFE_IMM_W-1:0] kfs_imm;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */

    // Measurement masks of the job
    input wire [N-1:0] kfs_held;
    input wire [N-1:0] kfs_failed;
    input wire kfs_twist_valid;

    // Pipeline, units and write-back
    input wire kfs_rd_valid;
    input wire kfs_ex_valid;
    input wire [KFE_OP_W-1:0] kfs_ex_op;
    input wire [KFE_FLAG_W-1:0] kfs_ex_dst;
    input wire [FW-1:0] kfs_ex_a;
    input wire [FW-1:0] kfs_ex_b;
    input wire [1:0] kfs_ex_mode;
    input wire [PORTS-1:0] kfs_wb_valid;
    input wire [PORTS*KFE_ADDR_W-1:0] kfs_wb_addr;
    input wire kfs_recip_valid;
    input wire [ACCS-1:0] kfs_acc_written;
    input wire kfs_words_busy;
    input wire kfs_ldl_run;
    input wire kfs_ldl_done;
    input wire [N-1:0] kfs_ldl_failed_out;

    // Flags
    output wire [FLAGS-1:0] kfs_flag;
    output wire [FLAGS-1:0] kfs_flag_pending;
    output reg [31:0] kfs_flag_reg;
    output reg [31:0] kfs_flag_busy;
    output wire [N-1:0] kfs_ldl_held;

    // Operands and units in flight
    output wire kfs_ldl_inputs_busy;
    output wire kfs_wait_a;
    output wire kfs_wait_b;
    output wire kfs_wait_dst;
    output reg kfs_recip_busy;
    output reg [ACCS-1:0] kfs_acc_pending;
    output wire kfs_quiet;

    reg     [            N-1:0] kfs_ldl_failed;
    reg     [     CONV_LAT-1:0] kfs_conv_busy;
    // Only the low bits of the shifted flags form the solve's held mask
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [        FLAGS-1:0] kfs_flag_window;
    /* verilator lint_on UNUSEDSIGNAL */
    reg     [KFE_REG_COUNT-1:0] kfs_pending;
    wire    [      SOURCES-1:0] kfs_src_pending;
    wire    [      SOURCES-1:0] kfs_ldl_input;
    wire                        kfs_flag_x;
    wire                        kfs_flag_y;
    wire                        kfs_flag_result;
    wire    [  MAG_W+EXP_W-1:0] kfs_key_a;
    wire    [  MAG_W+EXP_W-1:0] kfs_key_b;
    wire                        kfs_mag_lt;
    wire                        kfs_mag_eq;
    wire                        kfs_less;
    wire                        kfs_equal;
    reg                         kfs_cmp_result;
    integer                     slot;

    genvar gi;
    genvar gp;

    // The solve's held mask is five flags from the instruction's base
    assign kfs_flag_window = kfs_flag >> kfs_src_a[KFE_FLAG_W-1:0];
    assign kfs_ldl_held = kfs_flag_window[N-1:0];

    // Flags: the program's own, the measurement's masks, the solve's failed set and the valid bit
    assign kfs_flag = {
        {(FLAGS - KFE_FLAG_TWIST_VALID - 1) {1'b0}},
        kfs_twist_valid,
        1'b1,
        kfs_ldl_failed,
        kfs_failed,
        kfs_held,
        kfs_flag_reg
    };
    assign kfs_flag_pending = {
        {(FLAGS - KFE_FLAG_TRUE) {1'b0}}, {N{kfs_ldl_run}}, {(2 * N) {1'b0}}, kfs_flag_busy
    };

    // Sources in flight: registers by the scoreboard, solve results while it runs
    generate
        for (gi = 0; gi < SOURCES; gi = gi + 1) begin : g_src_pending
            if (gi < KFE_REG_COUNT) begin : g_reg
                assign kfs_src_pending[gi] = kfs_pending[gi];
            end else if (gi >= KFE_SRC_LDL_X && gi < KFE_SRC_LDL_P + TRI) begin : g_ldl
                assign kfs_src_pending[gi] = kfs_ldl_run;
            end else begin : g_none
                assign kfs_src_pending[gi] = 1'b0;
            end
            if (gi >= KFE_LDL_A_BASE && gi < KFE_LDL_A_BASE + KFE_LDL_REGION) begin : g_input
                assign kfs_ldl_input[gi] = 1'b1;
            end else begin : g_other
                assign kfs_ldl_input[gi] = 1'b0;
            end
        end
    endgenerate

    // Hold an instruction while an operand or its destination is in flight
    assign kfs_wait_a = kfs_src_pending[kfs_src_a];
    assign kfs_wait_b = kfs_src_pending[kfs_src_b];
    assign kfs_wait_dst = kfs_src_pending[kfs_dst] | (kfs_ldl_run & kfs_ldl_input[kfs_dst]);
    assign kfs_ldl_inputs_busy = |(kfs_pending[KFE_LDL_A_BASE+:KFE_LDL_REGION]);
    assign kfs_quiet = ~kfs_rd_valid & ~kfs_ex_valid & ~|kfs_pending & ~|kfs_acc_pending &
        ~|kfs_conv_busy & ~kfs_words_busy & ~kfs_recip_busy & ~kfs_ldl_run & ~|kfs_flag_busy;

    // Flag operations finish at issue, compares in the execute stage
    assign kfs_flag_x = kfs_flag[kfs_src_a[KFE_FLAG_W-1:0]] ^ kfs_imm[2];
    assign kfs_flag_y = kfs_flag[kfs_src_b[KFE_FLAG_W-1:0]] ^ kfs_imm[3];
    assign kfs_flag_result = kfs_imm[4] ^ (
        (kfs_imm[1:0] == KFE_FOP_AND) ? (kfs_flag_x & kfs_flag_y) :
        (kfs_imm[1:0] == KFE_FOP_OR) ? (kfs_flag_x | kfs_flag_y) : (kfs_flag_x ^ kfs_flag_y));

    always @(posedge clk or negedge rst_n) begin : flag_write
        integer flag;
        if (!rst_n) begin
            kfs_flag_reg   <= 32'd0;
            kfs_flag_busy  <= 32'd0;
            kfs_ldl_failed <= {N{1'b0}};
        end else begin
            for (flag = 0; flag < 32; flag = flag + 1) begin
                if (kfs_issue_flag && kfs_dst[KFE_FLAG_W-1:0] == flag[KFE_FLAG_W-1:0]) begin
                    kfs_flag_reg[flag] <= kfs_flag_result;
                end else if (kfs_ex_valid && kfs_ex_op == KFE_OP_CMP &&
                             kfs_ex_dst == flag[KFE_FLAG_W-1:0]) begin
                    kfs_flag_reg[flag] <= kfs_cmp_result;
                end
                if (kfs_issue_cmp && kfs_dst[KFE_FLAG_W-1:0] == flag[KFE_FLAG_W-1:0]) begin
                    kfs_flag_busy[flag] <= 1'b1;
                end else if (kfs_ex_valid && kfs_ex_op == KFE_OP_CMP &&
                             kfs_ex_dst == flag[KFE_FLAG_W-1:0]) begin
                    kfs_flag_busy[flag] <= 1'b0;
                end
            end
            if (kfs_ldl_done) kfs_ldl_failed <= kfs_ldl_failed_out;
        end
    end

    // Exact compare: order by exponent and magnitude, then by sign
    assign kfs_key_a = |kfs_ex_a[MAG_W-1:0] ? {~kfs_ex_a[FW-2], kfs_ex_a[FW-3:0]} : {(MAG_W + EXP_W) {1'b0}};
    assign kfs_key_b = |kfs_ex_b[MAG_W-1:0] ? {~kfs_ex_b[FW-2], kfs_ex_b[FW-3:0]} : {(MAG_W + EXP_W) {1'b0}};
    assign kfs_mag_lt = kfs_key_a < kfs_key_b;
    assign kfs_mag_eq = kfs_key_a == kfs_key_b;
    assign kfs_less = (kfs_ex_a[FW-1] & ~kfs_ex_b[FW-1]) |
        (~kfs_ex_a[FW-1] & ~kfs_ex_b[FW-1] & kfs_mag_lt) |
        (kfs_ex_a[FW-1] & kfs_ex_b[FW-1] & ~kfs_mag_lt & ~kfs_mag_eq);
    assign kfs_equal = (kfs_ex_a[FW-1] == kfs_ex_b[FW-1]) & kfs_mag_eq;

    always @(*) begin
        case (kfs_ex_mode)
            KFE_CMP_LT: kfs_cmp_result = kfs_less;
            KFE_CMP_LE: kfs_cmp_result = kfs_less | kfs_equal;
            default:    kfs_cmp_result = kfs_equal;
        endcase
    end

    // The reciprocal unit takes one operation at a time, from issue to result
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            kfs_recip_busy  <= 1'b0;
            kfs_conv_busy   <= {CONV_LAT{1'b0}};
            kfs_acc_pending <= {ACCS{1'b0}};
        end else begin
            if (kfs_issue_recip) kfs_recip_busy <= 1'b1;
            else if (kfs_recip_valid) kfs_recip_busy <= 1'b0;
            kfs_conv_busy <= {
                kfs_conv_busy[CONV_LAT-2:0],
                kfs_ex_valid && (kfs_ex_op == KFE_OP_COUT || kfs_ex_op == KFE_OP_ACC)
            };
            for (slot = 0; slot < ACCS; slot = slot + 1) begin
                if (kfs_issue_acc && kfs_dst[2:0] == slot[2:0]) kfs_acc_pending[slot] <= 1'b1;
                else if (kfs_acc_written[slot]) kfs_acc_pending[slot] <= 1'b0;
            end
        end
    end

    // Scoreboard: a register is in flight from issue to write-back
    generate
        for (gi = 0; gi < KFE_REG_COUNT; gi = gi + 1) begin : g_pending
            wire [PORTS-1:0] hit;
            for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
                assign hit[gp] = kfs_wb_valid[gp] && kfs_wb_addr[gp*KFE_ADDR_W+:KFE_ADDR_W] == gi;
            end

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    kfs_pending[gi] <= 1'b0;
                end else if (kfs_execute && kfs_writes && kfs_dst == gi) begin
                    kfs_pending[gi] <= 1'b1;
                end else if (|hit) begin
                    kfs_pending[gi] <= 1'b0;
                end
            end
        end
    endgenerate

endmodule
