// Calibration engine scoreboard, flags and compare

module hem_cal_scoreboard (
    clk,
    rst_n,
    cls_start,
    cls_execute,
    cls_writes,
    cls_issue_flag,
    cls_issue_cmp,
    cls_issue_recip,
    cls_dst,
    cls_src_a,
    cls_src_b,
    cls_imm,
    cls_in_flags,
    cls_forget_on,
    cls_prior_valid,
    cls_apply,
    cls_ex_valid,
    cls_ex_op,
    cls_ex_dst,
    cls_ex_a,
    cls_ex_b,
    cls_ex_mode,
    cls_wb_valid,
    cls_wb_addr,
    cls_recip_valid,
    cls_ldl_run,
    cls_ldl_region,
    cls_ldl_done,
    cls_ldl_failed_out,
    cls_flag,
    cls_flag_pending,
    cls_flag_reg,
    cls_flag_busy,
    cls_region_busy,
    cls_wait_a,
    cls_wait_b,
    cls_wait_dst,
    cls_recip_busy,
    cls_any_pending
);

    `include "hem_params.vh"
    `include "hem_cal_program.vh"

    localparam integer FW = HEM_FLT_W;
    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer S = HEM_SENSORS;
    localparam integer AXES = 3;
    localparam integer FLAGS = 1 << CLE_FLAG_W;
    localparam integer SOURCES = 1 << CLE_ADDR_W;
    localparam integer PORTS = 5;
    localparam integer IN_FLAGS = S * CLE_INPUTS_PER_SENSOR;

    input wire clk;
    input wire rst_n;
    input wire cls_start;

    // Instruction at issue
    input wire cls_execute;
    input wire cls_writes;
    input wire cls_issue_flag;
    input wire cls_issue_cmp;
    input wire cls_issue_recip;
    input wire [CLE_ADDR_W-1:0] cls_dst;
    input wire [CLE_ADDR_W-1:0] cls_src_a;
    input wire [CLE_ADDR_W-1:0] cls_src_b;
    // Flag operations use the low five bits of the immediate
    /* verilator lint_off UNUSEDSIGNAL */
    // slang lint_off unused-port
    input wire [CLE_IMM_W-1:0] cls_imm;
    // slang lint_on unused-port
    /* verilator lint_on UNUSEDSIGNAL */

    // Flags of the step's inputs
    input wire [IN_FLAGS-1:0] cls_in_flags;
    input wire cls_forget_on;
    input wire cls_prior_valid;
    input wire cls_apply;

    // Execute stage, write-back and solve
    input wire cls_ex_valid;
    input wire [CLE_OP_W-1:0] cls_ex_op;
    input wire [CLE_FLAG_W-1:0] cls_ex_dst;
    input wire [FW-1:0] cls_ex_a;
    input wire [FW-1:0] cls_ex_b;
    input wire [1:0] cls_ex_mode;
    input wire [PORTS-1:0] cls_wb_valid;
    input wire [PORTS*CLE_ADDR_W-1:0] cls_wb_addr;
    input wire cls_recip_valid;
    input wire cls_ldl_run;
    input wire cls_ldl_region;
    input wire cls_ldl_done;
    input wire [AXES-1:0] cls_ldl_failed_out;

    // Flags
    output wire [FLAGS-1:0] cls_flag;
    output wire [FLAGS-1:0] cls_flag_pending;
    output reg [CLE_PROGRAM_FLAGS-1:0] cls_flag_reg;
    output reg [CLE_PROGRAM_FLAGS-1:0] cls_flag_busy;

    // Operands and units in flight
    output wire [1:0] cls_region_busy;
    output wire cls_wait_a;
    output wire cls_wait_b;
    output wire cls_wait_dst;
    output reg cls_recip_busy;
    output wire cls_any_pending;

    reg     [         AXES-1:0] cls_ldl_failed;
    reg     [CLE_REG_COUNT-1:0] cls_pending;
    wire    [      SOURCES-1:0] cls_src_pending;
    wire    [   CLE_ADDR_W-1:0] cls_region_low;
    wire                        cls_dst_in_region;
    wire                        cls_flag_x;
    wire                        cls_flag_y;
    wire                        cls_flag_result;
    reg                         cls_cmp_result;
    integer                     flag;

    genvar gi;
    genvar gp;

    // Program flags, then the inputs, the solve's failed set and the constants
    assign cls_flag = {
        {(FLAGS - CLE_FLAG_APPLY - 1) {1'b0}},
        cls_apply,
        cls_prior_valid,
        cls_forget_on,
        1'b1,
        cls_ldl_failed,
        cls_in_flags,
        cls_flag_reg
    };
    assign cls_flag_pending = {{(FLAGS - CLE_FLAG_TRUE) {1'b0}}, {AXES{cls_ldl_run}}, {IN_FLAGS{1'b0}}, cls_flag_busy};

    // Sources in flight: registers by the scoreboard, solve results while it runs
    generate
        for (gi = 0; gi < SOURCES; gi = gi + 1) begin : g_src_pending
            if (gi < CLE_REG_COUNT) begin : g_reg
                assign cls_src_pending[gi] = cls_pending[gi];
            end else if (gi >= CLE_SRC_LDL_X && gi < CLE_SRC_CONST) begin : g_ldl
                assign cls_src_pending[gi] = cls_ldl_run;
            end else begin : g_none
                assign cls_src_pending[gi] = 1'b0;
            end
        end
    endgenerate

    // Hold an instruction while an operand or its destination is in flight, and
    // a write to the region that the running solve reads
    assign cls_wait_a = cls_src_pending[cls_src_a];
    assign cls_wait_b = cls_src_pending[cls_src_b];
    assign cls_region_low = CLE_REGION_BASE[CLE_ADDR_W-1:0] +
        (cls_ldl_region ? CLE_REGION_WORDS[CLE_ADDR_W-1:0] : {CLE_ADDR_W{1'b0}});
    assign cls_dst_in_region = (cls_dst >= cls_region_low) &&
        (cls_dst < cls_region_low + CLE_REGION_WORDS[CLE_ADDR_W-1:0]);
    assign cls_wait_dst = cls_src_pending[cls_dst] | (cls_ldl_run & cls_dst_in_region);
    assign cls_any_pending = |cls_pending;
    assign cls_region_busy[0] = |cls_pending[CLE_REGION_BASE+:CLE_REGION_WORDS];
    assign cls_region_busy[1] = |cls_pending[CLE_REGION_BASE+CLE_REGION_WORDS+:CLE_REGION_WORDS];

    // Flag operations finish at issue, compares in the execute stage
    assign cls_flag_x = cls_flag[cls_src_a[CLE_FLAG_W-1:0]] ^ cls_imm[2];
    assign cls_flag_y = cls_flag[cls_src_b[CLE_FLAG_W-1:0]] ^ cls_imm[3];
    assign cls_flag_result = cls_imm[4] ^ ((cls_imm[1:0] == CLE_FOP_OR) ? (cls_flag_x | cls_flag_y) :
                                                                           (cls_flag_x & cls_flag_y));

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cls_flag_reg   <= {CLE_PROGRAM_FLAGS{1'b0}};
            cls_flag_busy  <= {CLE_PROGRAM_FLAGS{1'b0}};
            cls_ldl_failed <= {AXES{1'b0}};
        end else begin
            for (flag = 0; flag < CLE_PROGRAM_FLAGS; flag = flag + 1) begin
                if (cls_issue_flag && cls_dst == flag[CLE_ADDR_W-1:0]) begin
                    cls_flag_reg[flag] <= cls_flag_result;
                end else if (cls_ex_valid && cls_ex_op == CLE_OP_CMP && cls_ex_dst == flag[CLE_FLAG_W-1:0]) begin
                    cls_flag_reg[flag] <= cls_cmp_result;
                end
                if (cls_issue_cmp && cls_dst == flag[CLE_ADDR_W-1:0]) begin
                    cls_flag_busy[flag] <= 1'b1;
                end else if (cls_ex_valid && cls_ex_op == CLE_OP_CMP && cls_ex_dst == flag[CLE_FLAG_W-1:0]) begin
                    cls_flag_busy[flag] <= 1'b0;
                end
            end
            if (cls_start) cls_ldl_failed <= {AXES{1'b0}};
            else if (cls_ldl_done) cls_ldl_failed <= cls_ldl_failed_out;
        end
    end

    // Exact compare of two floats
    function less_than;
        input [FW-1:0] a;
        input [FW-1:0] b;
        reg [EXP_W+MAG_W-1:0] size_a;
        reg [EXP_W+MAG_W-1:0] size_b;
        begin
            // Offset exponents above the magnitude order nonzero values by size
            size_a = |a[MAG_W-1:0] ? {~a[FW-2], a[FW-3:0]} : {(EXP_W + MAG_W) {1'b0}};
            size_b = |b[MAG_W-1:0] ? {~b[FW-2], b[FW-3:0]} : {(EXP_W + MAG_W) {1'b0}};
            case ({
                a[FW-1], b[FW-1]
            })
                2'b00:   less_than = size_a < size_b;
                2'b11:   less_than = size_a > size_b;
                2'b10:   less_than = 1'b1;
                default: less_than = 1'b0;
            endcase
        end
    endfunction

    always @(*) begin
        case (cls_ex_mode)
            CLE_CMP_LT: cls_cmp_result = less_than(cls_ex_a, cls_ex_b);
            CLE_CMP_LE: cls_cmp_result = ~less_than(cls_ex_b, cls_ex_a);
            default:    cls_cmp_result = cls_ex_a == cls_ex_b;
        endcase
    end

    // The reciprocal unit takes one operation at a time, from issue to result
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cls_recip_busy <= 1'b0;
        end else if (cls_issue_recip) begin
            cls_recip_busy <= 1'b1;
        end else if (cls_recip_valid) begin
            cls_recip_busy <= 1'b0;
        end
    end

    // A register is in flight from issue to write-back
    generate
        for (gi = 0; gi < CLE_REG_COUNT; gi = gi + 1) begin : g_pending
            wire [PORTS-1:0] hit;
            for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
                assign hit[gp] = cls_wb_valid[gp] && cls_wb_addr[gp*CLE_ADDR_W+:CLE_ADDR_W] == gi;
            end

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    cls_pending[gi] <= 1'b0;
                end else if (cls_execute && cls_writes && cls_dst == gi) begin
                    cls_pending[gi] <= 1'b1;
                end else if (|hit) begin
                    cls_pending[gi] <= 1'b0;
                end
            end
        end
    endgenerate

endmodule
