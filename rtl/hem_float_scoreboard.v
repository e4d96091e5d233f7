// Float engine scoreboard, program flags and compare

module hem_float_scoreboard #(
    parameter integer OP_W = 4,
    parameter integer ADDR_W = 9,
    parameter integer FLAG_W = 6,
    parameter integer IMM_W = 12,
    parameter [OP_W-1:0] OP_CMP = 4'd8,
    parameter [1:0] CMP_LT = 2'd0,
    parameter [1:0] CMP_LE = 2'd1,
    parameter [1:0] FOP_AND = 2'd0,
    parameter [1:0] FOP_OR = 2'd1,
    parameter integer FLAG_XOR = 1,
    parameter integer FLAG_DST_W = 6,
    parameter integer EQ_BITWISE = 0,
    parameter integer PROGRAM_FLAGS = 32,
    parameter integer REG_COUNT = 320,
    parameter integer REGION_BASE = 0,
    parameter integer REGION_WORDS = 25,
    parameter integer REGIONS = 1,
    parameter integer LDL_SRC_BASE = 384,
    parameter integer LDL_SRC_COUNT = 20,
    parameter integer LDL_FAILED_CLEAR = 0
) (
    clk,
    rst_n,
    fsb_start,
    fsb_execute,
    fsb_writes,
    fsb_issue_flag,
    fsb_issue_cmp,
    fsb_issue_recip,
    fsb_dst,
    fsb_src_a,
    fsb_src_b,
    fsb_imm,
    fsb_region_issue,
    fsb_flag,
    fsb_ex_valid,
    fsb_ex_op,
    fsb_ex_dst,
    fsb_ex_a,
    fsb_ex_b,
    fsb_ex_mode,
    fsb_wb_valid,
    fsb_wb_addr,
    fsb_recip_valid,
    fsb_ldl_run,
    fsb_ldl_region,
    fsb_ldl_done,
    fsb_ldl_failed_out,
    fsb_flag_reg,
    fsb_flag_busy,
    fsb_ldl_failed,
    fsb_region_wait,
    fsb_wait_a,
    fsb_wait_b,
    fsb_wait_dst,
    fsb_recip_busy,
    fsb_any_pending
);

    `include "hem_params.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer N = HEM_LDL_MAX_N;
    localparam integer FLAGS = 1 << FLAG_W;
    localparam integer SOURCES = 1 << ADDR_W;
    localparam integer PORTS = 5;

    input wire clk;
    input wire rst_n;
    input wire fsb_start;

    // Instruction at issue
    input wire fsb_execute;
    input wire fsb_writes;
    input wire fsb_issue_flag;
    input wire fsb_issue_cmp;
    input wire fsb_issue_recip;
    input wire [ADDR_W-1:0] fsb_dst;
    input wire [ADDR_W-1:0] fsb_src_a;
    input wire [ADDR_W-1:0] fsb_src_b;
    // Flag operations use the low five bits of the immediate
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [IMM_W-1:0] fsb_imm;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */
    input wire fsb_region_issue;
    input wire [FLAGS-1:0] fsb_flag;

    // Execute stage, write-back and solve
    input wire fsb_ex_valid;
    input wire [OP_W-1:0] fsb_ex_op;
    input wire [FLAG_W-1:0] fsb_ex_dst;
    input wire [FW-1:0] fsb_ex_a;
    input wire [FW-1:0] fsb_ex_b;
    input wire [1:0] fsb_ex_mode;
    input wire [PORTS-1:0] fsb_wb_valid;
    input wire [PORTS*ADDR_W-1:0] fsb_wb_addr;
    input wire fsb_recip_valid;
    input wire fsb_ldl_run;
    input wire fsb_ldl_region;
    input wire fsb_ldl_done;
    input wire [N-1:0] fsb_ldl_failed_out;

    // Program flags and the solve's failed set
    output reg [PROGRAM_FLAGS-1:0] fsb_flag_reg;
    output reg [PROGRAM_FLAGS-1:0] fsb_flag_busy;
    output reg [N-1:0] fsb_ldl_failed;

    // Operands and units in flight
    output wire fsb_region_wait;
    output wire fsb_wait_a;
    output wire fsb_wait_b;
    output wire fsb_wait_dst;
    output reg fsb_recip_busy;
    output wire fsb_any_pending;

    reg     [REG_COUNT-1:0] fsb_pending;
    wire    [  SOURCES-1:0] fsb_src_pending;
    wire    [  SOURCES-1:0] fsb_in_region0;
    wire    [  SOURCES-1:0] fsb_in_region1;
    wire                    fsb_region_busy0;
    wire                    fsb_region_busy1;
    wire                    fsb_dst_in_region;
    wire                    fsb_flag_x;
    wire                    fsb_flag_y;
    wire                    fsb_flag_result;
    wire    [MAG_W+EXP_W-1:0] fsb_key_a;
    wire    [MAG_W+EXP_W-1:0] fsb_key_b;
    wire                    fsb_mag_lt;
    wire                    fsb_mag_eq;
    wire                    fsb_less;
    wire                    fsb_equal;
    wire                    fsb_same;
    reg                     fsb_cmp_result;
    integer                 flag;

    genvar gi;
    genvar gp;

    // Sources in flight: registers by the scoreboard, solve results while it runs
    generate
        for (gi = 0; gi < SOURCES; gi = gi + 1) begin : g_src_pending
            if (gi < REG_COUNT) begin : g_reg
                assign fsb_src_pending[gi] = fsb_pending[gi];
            end else if (gi >= LDL_SRC_BASE && gi < LDL_SRC_BASE + LDL_SRC_COUNT) begin : g_ldl
                assign fsb_src_pending[gi] = fsb_ldl_run;
            end else begin : g_none
                assign fsb_src_pending[gi] = 1'b0;
            end
            if (gi >= REGION_BASE && gi < REGION_BASE + REGION_WORDS) begin : g_first
                assign fsb_in_region0[gi] = 1'b1;
                assign fsb_in_region1[gi] = 1'b0;
            end else if (REGIONS > 1 && gi >= REGION_BASE + REGION_WORDS &&
                         gi < REGION_BASE + 2 * REGION_WORDS) begin : g_second
                assign fsb_in_region0[gi] = 1'b0;
                assign fsb_in_region1[gi] = 1'b1;
            end else begin : g_outside
                assign fsb_in_region0[gi] = 1'b0;
                assign fsb_in_region1[gi] = 1'b0;
            end
        end

        if (REGIONS > 1) begin : g_two
            assign fsb_region_busy1 = |fsb_pending[REGION_BASE+REGION_WORDS+:REGION_WORDS];
        end else begin : g_one
            assign fsb_region_busy1 = 1'b0;
        end
    endgenerate

    // Hold an instruction while an operand or its destination is in flight, and
    // a write to the region that the running solve reads
    assign fsb_region_busy0 = |fsb_pending[REGION_BASE+:REGION_WORDS];
    assign fsb_region_wait = fsb_region_issue ? fsb_region_busy1 : fsb_region_busy0;
    assign fsb_dst_in_region = fsb_ldl_region ? fsb_in_region1[fsb_dst] : fsb_in_region0[fsb_dst];
    assign fsb_wait_a = fsb_src_pending[fsb_src_a];
    assign fsb_wait_b = fsb_src_pending[fsb_src_b];
    assign fsb_wait_dst = fsb_src_pending[fsb_dst] | (fsb_ldl_run & fsb_dst_in_region);
    assign fsb_any_pending = |fsb_pending;

    // Flag operations finish at issue, compares in the execute stage
    assign fsb_flag_x = fsb_flag[fsb_src_a[FLAG_W-1:0]] ^ fsb_imm[2];
    assign fsb_flag_y = fsb_flag[fsb_src_b[FLAG_W-1:0]] ^ fsb_imm[3];

    generate
        if (FLAG_XOR != 0) begin : g_xor
            assign fsb_flag_result = fsb_imm[4] ^ (
                (fsb_imm[1:0] == FOP_AND) ? (fsb_flag_x & fsb_flag_y) :
                (fsb_imm[1:0] == FOP_OR) ? (fsb_flag_x | fsb_flag_y) : (fsb_flag_x ^ fsb_flag_y));
        end else begin : g_and_or
            assign fsb_flag_result = fsb_imm[4] ^ ((fsb_imm[1:0] == FOP_OR) ? (fsb_flag_x | fsb_flag_y) :
                                                                              (fsb_flag_x & fsb_flag_y));
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fsb_flag_reg  <= {PROGRAM_FLAGS{1'b0}};
            fsb_flag_busy <= {PROGRAM_FLAGS{1'b0}};
        end else begin
            for (flag = 0; flag < PROGRAM_FLAGS; flag = flag + 1) begin
                if (fsb_issue_flag && fsb_dst[FLAG_DST_W-1:0] == flag[FLAG_DST_W-1:0]) begin
                    fsb_flag_reg[flag] <= fsb_flag_result;
                end else if (fsb_ex_valid && fsb_ex_op == OP_CMP && fsb_ex_dst == flag[FLAG_W-1:0]) begin
                    fsb_flag_reg[flag] <= fsb_cmp_result;
                end
                if (fsb_issue_cmp && fsb_dst[FLAG_DST_W-1:0] == flag[FLAG_DST_W-1:0]) begin
                    fsb_flag_busy[flag] <= 1'b1;
                end else if (fsb_ex_valid && fsb_ex_op == OP_CMP && fsb_ex_dst == flag[FLAG_W-1:0]) begin
                    fsb_flag_busy[flag] <= 1'b0;
                end
            end
        end
    end

    // Failed set of the last solve
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fsb_ldl_failed <= {N{1'b0}};
        end else if (fsb_start && LDL_FAILED_CLEAR != 0) begin
            fsb_ldl_failed <= {N{1'b0}};
        end else if (fsb_ldl_done) begin
            fsb_ldl_failed <= fsb_ldl_failed_out;
        end
    end

    // Exact compare: order by exponent and magnitude, then by sign
    assign fsb_key_a = |fsb_ex_a[MAG_W-1:0] ? {~fsb_ex_a[FW-2], fsb_ex_a[FW-3:0]} : {(MAG_W + EXP_W) {1'b0}};
    assign fsb_key_b = |fsb_ex_b[MAG_W-1:0] ? {~fsb_ex_b[FW-2], fsb_ex_b[FW-3:0]} : {(MAG_W + EXP_W) {1'b0}};
    assign fsb_mag_lt = fsb_key_a < fsb_key_b;
    assign fsb_mag_eq = fsb_key_a == fsb_key_b;
    assign fsb_less = (fsb_ex_a[FW-1] & ~fsb_ex_b[FW-1]) |
        (~fsb_ex_a[FW-1] & ~fsb_ex_b[FW-1] & fsb_mag_lt) |
        (fsb_ex_a[FW-1] & fsb_ex_b[FW-1] & ~fsb_mag_lt & ~fsb_mag_eq);
    assign fsb_equal = (fsb_ex_a[FW-1] == fsb_ex_b[FW-1]) & fsb_mag_eq;

    // An equal compare of all bits tells apart zeros with other exponent bits
    generate
        if (EQ_BITWISE != 0) begin : g_bitwise
            assign fsb_same = fsb_ex_a == fsb_ex_b;
        end else begin : g_ordered
            assign fsb_same = fsb_equal;
        end
    endgenerate

    always @(*) begin
        case (fsb_ex_mode)
            CMP_LT:  fsb_cmp_result = fsb_less;
            CMP_LE:  fsb_cmp_result = fsb_less | fsb_equal;
            default: fsb_cmp_result = fsb_same;
        endcase
    end

    // The reciprocal unit takes one operation at a time, from issue to result
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fsb_recip_busy <= 1'b0;
        end else if (fsb_issue_recip) begin
            fsb_recip_busy <= 1'b1;
        end else if (fsb_recip_valid) begin
            fsb_recip_busy <= 1'b0;
        end
    end

    // A register is in flight from issue to write-back
    generate
        for (gi = 0; gi < REG_COUNT; gi = gi + 1) begin : g_pending
            wire [PORTS-1:0] hit;
            for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
                assign hit[gp] = fsb_wb_valid[gp] && fsb_wb_addr[gp*ADDR_W+:ADDR_W] == gi;
            end

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    fsb_pending[gi] <= 1'b0;
                end else if (fsb_execute && fsb_writes && fsb_dst == gi) begin
                    fsb_pending[gi] <= 1'b1;
                end else if (|hit) begin
                    fsb_pending[gi] <= 1'b0;
                end
            end
        end
    endgenerate

endmodule
