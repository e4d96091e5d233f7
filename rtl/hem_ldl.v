// LDL solve engine

module hem_ldl (
    clk,
    rst_n,
    in_start,
    in_n,
    in_held,
    in_inverse,
    ldl_rel_off,
    ldl_floor,
    in_matrix,
    in_rhs,
    in_fallback,
    out_ready,
    out_done,
    out_x,
    out_failed,
    out_inverse
);

    `include "hem_params.vh"
    `include "hem_ldl_program.vh"

    localparam integer N = HEM_LDL_MAX_N;
    localparam integer TRI = HEM_LDL_TRI;
    localparam integer FLT_W = HEM_FLT_W;
    localparam integer MAG_W = HEM_FLT_MAG_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer XEXP_W = EXP_W + 2;
    localparam integer SOURCE_COUNT = 1 << LDL_ADDR_W;
    localparam integer STATE_COUNT = 1 << LDL_STATE_W;
    localparam integer CLEAR_COUNT = N * (N + 1);
    localparam integer PIVOT_SHIFT = 10;
    localparam signed [XEXP_W-1:0] EXP_PIVOT = $signed(PIVOT_SHIFT[XEXP_W-1:0]);

    input wire clk;
    input wire rst_n;
    input wire in_start;
    input wire [HEM_LDL_N_W-1:0] in_n;
    input wire [N-1:0] in_held;
    input wire in_inverse;
    input wire ldl_rel_off;
    input wire [FLT_W-1:0] ldl_floor;
    input wire [TRI*FLT_W-1:0] in_matrix;
    input wire [N*FLT_W-1:0] in_rhs;
    input wire [N*FLT_W-1:0] in_fallback;
    output wire out_ready;
    output wire out_done;
    output wire [N*FLT_W-1:0] out_x;
    output wire [N-1:0] out_failed;
    output wire [TRI*FLT_W-1:0] out_inverse;

    // Whether a state meets an instruction condition
    function state_ok;
        input [LDL_COND_W-1:0] kind;
        input [LDL_STATE_W-1:0] state;
        input [N-1:0] active;
        input [N-1:0] present;
        reg [STATE_COUNT-1:0] active_all;
        reg [STATE_COUNT-1:0] present_all;
        reg is_active;
        reg is_present;
        begin
            active_all  = {{(STATE_COUNT - N) {1'b0}}, active};
            present_all = {{(STATE_COUNT - N) {1'b0}}, present};
            is_active   = active_all[state];
            is_present  = present_all[state];
            case (kind)
                LDL_COND_ACTIVE: state_ok = is_active;
                LDL_COND_HELD:   state_ok = is_present & ~is_active;
                default:         state_ok = 1'b1;
            endcase
        end
    endfunction

    // Run state and masks
    reg                             ldl_busy;
    reg                             ldl_done;
    reg                             ldl_inverse;
    reg                             ldl_relative;
    reg         [        FLT_W-1:0] ldl_floor_value;
    reg         [            N-1:0] ldl_present;
    reg         [            N-1:0] ldl_active;
    reg         [            N-1:0] ldl_failed;

    // Fetch
    reg         [     LDL_PC_W-1:0] ldl_fetch_pc;
    reg                             ldl_inst_valid;
    reg         [   LDL_INST_W-1:0] ldl_inst;

    // Registers and scoreboard
    reg         [        FLT_W-1:0] ldl_reg            [0:LDL_REG_COUNT-1];
    reg         [LDL_REG_COUNT-1:0] ldl_pending;
    wire        [ SOURCE_COUNT-1:0] ldl_pending_all;
    wire        [        FLT_W-1:0] ldl_source         [ 0:SOURCE_COUNT-1];

    // Operands of the multiplier and the adder
    reg                             ldl_mul_issue;
    reg                             ldl_sub_issue;
    reg         [        FLT_W-1:0] ldl_operand_a;
    reg         [        FLT_W-1:0] ldl_operand_b;
    reg         [   LDL_ADDR_W-1:0] ldl_operand_dst;
    reg         [   LDL_ADDR_W-1:0] ldl_mul_tag        [ 0:HEM_FMUL_LAT-1];
    reg         [   LDL_ADDR_W-1:0] ldl_add_tag        [ 0:HEM_FADD_LAT-1];
    reg         [   LDL_ADDR_W-1:0] ldl_rcp_tag;
    integer                         stage;

    // Pivot test
    reg         [              1:0] ldl_pivot_stage;
    reg         [  LDL_STATE_W-1:0] ldl_pivot_state;
    reg         [        FLT_W-1:0] ldl_pivot_d;
    reg         [        FLT_W-1:0] ldl_pivot_diag;
    reg                             ldl_pivot_not_pos;
    reg                             ldl_pivot_diag_pos;
    reg                             ldl_pivot_exp_lt;
    reg                             ldl_pivot_exp_eq;
    reg                             ldl_pivot_mag_lt;
    reg                             ldl_floor_pos;
    reg                             ldl_floor_exp_lt;
    reg                             ldl_floor_exp_eq;
    reg                             ldl_floor_mag_lt;

    // Arithmetic units
    wire                            ldl_mul_valid;
    wire        [        FLT_W-1:0] ldl_mul_value;
    wire                            ldl_add_valid;
    wire        [        FLT_W-1:0] ldl_add_value;
    wire                            ldl_rcp_start;
    wire                            ldl_rcp_ready;
    wire                            ldl_rcp_valid;
    wire        [        FLT_W-1:0] ldl_rcp_value;

    // Instruction fields
    wire        [     LDL_OP_W-1:0] ldl_op;
    wire        [   LDL_ADDR_W-1:0] ldl_dst;
    wire        [   LDL_ADDR_W-1:0] ldl_src1;
    wire        [   LDL_ADDR_W-1:0] ldl_src2;
    wire        [   LDL_COND_W-1:0] ldl_kind           [              0:2];
    wire        [  LDL_STATE_W-1:0] ldl_state          [              0:2];
    wire        [     LDL_PC_W-1:0] ldl_target;
    wire        [        FLT_W-1:0] ldl_value1;
    wire        [        FLT_W-1:0] ldl_value2;

    // Issue control
    wire                            ldl_start;
    wire                            ldl_run;
    wire                            ldl_cond_ok;
    wire                            ldl_wait_src1;
    wire                            ldl_wait_src2;
    wire                            ldl_wait_dst;
    reg                             ldl_ready_op;
    wire                            ldl_execute;
    wire                            ldl_advance;
    wire                            ldl_branch;
    wire                            ldl_finish;
    wire                            ldl_copy;
    wire                            ldl_issue_mul;
    wire                            ldl_issue_sub;
    wire                            ldl_issue_pivot;

    // Pivot compare inputs
    wire        [       XEXP_W-1:0] ldl_exp_d;
    wire        [       XEXP_W-1:0] ldl_exp_diag;
    wire        [       XEXP_W-1:0] ldl_exp_floor;
    wire signed [       XEXP_W-1:0] ldl_exp_limit;
    wire                            ldl_pivot_fail;

    wire        [            N-1:0] ldl_present_in;

    genvar gi;

    assign ldl_start = in_start & ~ldl_busy;

    // States below n take part
    generate
        for (gi = 0; gi < N; gi = gi + 1) begin : g_present
            localparam [HEM_LDL_N_W-1:0] STATE_INDEX = gi;
            assign ldl_present_in[gi] = in_n > STATE_INDEX;
        end
    endgenerate

    // Split the instruction
    assign ldl_op = ldl_inst[LDL_INST_W-1-:LDL_OP_W];
    assign ldl_dst = ldl_inst[LDL_INST_W-LDL_OP_W-1-:LDL_ADDR_W];
    assign ldl_src1 = ldl_inst[LDL_INST_W-LDL_OP_W-LDL_ADDR_W-1-:LDL_ADDR_W];
    assign ldl_src2 = ldl_inst[LDL_INST_W-LDL_OP_W-2*LDL_ADDR_W-1-:LDL_ADDR_W];
    assign ldl_target = ldl_inst[LDL_PC_W-1:0];

    generate
        for (gi = 0; gi < 3; gi = gi + 1) begin : g_cond
            localparam integer COND_TOP = LDL_PC_W + (3 - gi) * (LDL_COND_W + LDL_STATE_W) - 1;
            assign ldl_kind[gi]  = ldl_inst[COND_TOP-:LDL_COND_W];
            assign ldl_state[gi] = ldl_inst[COND_TOP-LDL_COND_W-:LDL_STATE_W];
        end
    endgenerate

    // Collect every readable source by address
    generate
        for (gi = 0; gi < SOURCE_COUNT; gi = gi + 1) begin : g_source
            if (gi < LDL_REG_COUNT) begin : g_reg
                assign ldl_source[gi] = ldl_reg[gi];
            end else if (gi >= LDL_A_BASE && gi < LDL_A_BASE + TRI) begin : g_matrix
                assign ldl_source[gi] = in_matrix[(gi-LDL_A_BASE)*FLT_W+:FLT_W];
            end else if (gi >= LDL_B_BASE && gi < LDL_B_BASE + N) begin : g_rhs
                assign ldl_source[gi] = in_rhs[(gi-LDL_B_BASE)*FLT_W+:FLT_W];
            end else if (gi >= LDL_F_BASE && gi < LDL_F_BASE + N) begin : g_fallback
                assign ldl_source[gi] = in_fallback[(gi-LDL_F_BASE)*FLT_W+:FLT_W];
            end else if (gi == LDL_ONE_SRC) begin : g_one
                assign ldl_source[gi] = HEM_FLT_ONE;
            end else begin : g_none
                assign ldl_source[gi] = HEM_FLT_ZERO;
            end
        end
    endgenerate

    assign ldl_value1 = ldl_source[ldl_src1];
    assign ldl_value2 = ldl_source[ldl_src2];

    // Hold an instruction while an operand or its destination is in flight
    assign ldl_pending_all = {{(SOURCE_COUNT - LDL_REG_COUNT) {1'b0}}, ldl_pending};
    assign ldl_wait_src1 = ldl_pending_all[ldl_src1];
    assign ldl_wait_src2 = ldl_pending_all[ldl_src2];
    assign ldl_wait_dst = ldl_pending_all[ldl_dst];

    assign ldl_cond_ok = state_ok(
        ldl_kind[0], ldl_state[0], ldl_active, ldl_present
    ) & state_ok(
        ldl_kind[1], ldl_state[1], ldl_active, ldl_present
    ) & state_ok(
        ldl_kind[2], ldl_state[2], ldl_active, ldl_present
    );

    always @(*) begin
        case (ldl_op)
            LDL_OP_COPY:     ldl_ready_op = ~ldl_wait_src1 & ~ldl_wait_dst;
            LDL_OP_MUL:      ldl_ready_op = ~ldl_wait_src1 & ~ldl_wait_src2 & ~ldl_wait_dst;
            LDL_OP_SUB:      ldl_ready_op = ~ldl_wait_src1 & ~ldl_wait_src2 & ~ldl_wait_dst;
            LDL_OP_RECIP:    ldl_ready_op = ~ldl_wait_src1 & ~ldl_wait_dst & ldl_rcp_ready;
            LDL_OP_PIVOT:    ldl_ready_op = ~ldl_wait_src1;
            LDL_OP_SKIP_INV: ldl_ready_op = 1'b1;
            default:         ldl_ready_op = ~|ldl_pending & ldl_rcp_ready;
        endcase
    end

    // Skip an instruction whose conditions fail, else run it when ready
    assign ldl_run = ldl_busy & ldl_inst_valid & ~|ldl_pivot_stage;
    assign ldl_execute = ldl_run & ldl_cond_ok & ldl_ready_op;
    assign ldl_advance = ldl_run & (~ldl_cond_ok | ldl_ready_op) & (ldl_op != LDL_OP_END);
    assign ldl_branch = ldl_execute & (ldl_op == LDL_OP_SKIP_INV) & ~ldl_inverse;
    assign ldl_finish = ldl_execute & (ldl_op == LDL_OP_END);
    assign ldl_copy = ldl_execute & (ldl_op == LDL_OP_COPY);
    assign ldl_issue_mul = ldl_execute & (ldl_op == LDL_OP_MUL);
    assign ldl_issue_sub = ldl_execute & (ldl_op == LDL_OP_SUB);
    assign ldl_rcp_start = ldl_execute & (ldl_op == LDL_OP_RECIP);
    assign ldl_issue_pivot = ldl_execute & (ldl_op == LDL_OP_PIVOT);

    // Run control
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ldl_busy       <= 1'b0;
            ldl_done       <= 1'b0;
            ldl_inverse    <= 1'b0;
            ldl_relative   <= 1'b1;
            ldl_present    <= {N{1'b0}};
            ldl_fetch_pc   <= {LDL_PC_W{1'b0}};
            ldl_inst_valid <= 1'b0;
        end else begin
            ldl_done <= ldl_finish;
            if (ldl_start) begin
                ldl_busy       <= 1'b1;
                ldl_inverse    <= in_inverse;
                ldl_relative   <= !ldl_rel_off;
                ldl_fetch_pc   <= {LDL_PC_W{1'b0}};
                ldl_inst_valid <= 1'b0;
            end else if (ldl_finish) begin
                ldl_busy <= 1'b0;
            end else if (ldl_branch) begin
                ldl_fetch_pc   <= ldl_target;
                ldl_inst_valid <= 1'b0;
            end else if (ldl_busy && (ldl_advance || !ldl_inst_valid)) begin
                ldl_fetch_pc   <= ldl_fetch_pc + 1'b1;
                ldl_inst_valid <= 1'b1;
            end
            if (ldl_start) begin
                ldl_present <= ldl_present_in;
            end
        end
    end

    always @(posedge clk) begin
        if (ldl_busy && (ldl_advance || !ldl_inst_valid)) ldl_inst <= hem_ldl_fetch(ldl_fetch_pc);
    end

    // Take the floor of the solve
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ldl_floor_value <= {FLT_W{1'b0}};
        end else if (ldl_start) begin
            ldl_floor_value <= ldl_floor;
        end
    end

    // Active and failed states, changed only by a pivot test
    assign ldl_pivot_fail = ldl_pivot_not_pos | (ldl_relative & ldl_pivot_diag_pos &
                            (ldl_pivot_exp_lt | (ldl_pivot_exp_eq & ldl_pivot_mag_lt))) |
                            (ldl_floor_pos & (ldl_floor_exp_lt | (ldl_floor_exp_eq & ldl_floor_mag_lt)));

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ldl_active      <= {N{1'b0}};
            ldl_failed      <= {N{1'b0}};
            ldl_pivot_stage <= 2'd0;
            ldl_pivot_state <= {LDL_STATE_W{1'b0}};
        end else if (ldl_start) begin
            ldl_active      <= ldl_present_in & ~in_held;
            ldl_failed      <= {N{1'b0}};
            ldl_pivot_stage <= 2'd0;
        end else begin
            ldl_pivot_stage <= {ldl_pivot_stage[0], ldl_issue_pivot};
            if (ldl_issue_pivot) ldl_pivot_state <= ldl_state[0];
            if (ldl_pivot_stage[1] && ldl_pivot_fail) begin
                ldl_active[ldl_pivot_state] <= 1'b0;
                ldl_failed[ldl_pivot_state] <= 1'b1;
            end
        end
    end

    // Compare d with A[k][k] 2^-10 and with the floor exactly, by exponent and then magnitude
    assign ldl_exp_d = {{2{ldl_pivot_d[FLT_W-2]}}, ldl_pivot_d[FLT_W-2:MAG_W]};
    assign ldl_exp_diag = {{2{ldl_pivot_diag[FLT_W-2]}}, ldl_pivot_diag[FLT_W-2:MAG_W]};
    assign ldl_exp_limit = $signed(ldl_exp_diag) - EXP_PIVOT;
    assign ldl_exp_floor = {{2{ldl_floor_value[FLT_W-2]}}, ldl_floor_value[FLT_W-2:MAG_W]};

    always @(posedge clk) begin
        if (ldl_issue_pivot) begin
            ldl_pivot_d    <= ldl_value1;
            ldl_pivot_diag <= ldl_value2;
        end
        ldl_pivot_not_pos  <= ldl_pivot_d[FLT_W-1] | ~|ldl_pivot_d[MAG_W-1:0];
        ldl_pivot_diag_pos <= ~ldl_pivot_diag[FLT_W-1] & |ldl_pivot_diag[MAG_W-1:0];
        ldl_pivot_exp_lt   <= $signed(ldl_exp_d) < ldl_exp_limit;
        ldl_pivot_exp_eq   <= $signed(ldl_exp_d) == ldl_exp_limit;
        ldl_pivot_mag_lt   <= ldl_pivot_d[MAG_W-1:0] < ldl_pivot_diag[MAG_W-1:0];
        ldl_floor_pos      <= ~ldl_floor_value[FLT_W-1] & |ldl_floor_value[MAG_W-1:0];
        ldl_floor_exp_lt   <= $signed(ldl_exp_d) < $signed(ldl_exp_floor);
        ldl_floor_exp_eq   <= ldl_exp_d == ldl_exp_floor;
        ldl_floor_mag_lt   <= ldl_pivot_d[MAG_W-1:0] < ldl_floor_value[MAG_W-1:0];
    end

    // Register the operands of the multiplier and the adder
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ldl_mul_issue <= 1'b0;
            ldl_sub_issue <= 1'b0;
        end else begin
            ldl_mul_issue <= ldl_issue_mul;
            ldl_sub_issue <= ldl_issue_sub;
        end
    end

    always @(posedge clk) begin
        ldl_operand_a   <= ldl_value1;
        ldl_operand_b   <= ldl_value2;
        ldl_operand_dst <= ldl_dst;
        if (ldl_rcp_start) ldl_rcp_tag <= ldl_dst;
    end

    // Carry each destination beside its operation
    always @(posedge clk) begin
        ldl_mul_tag[0] <= ldl_operand_dst;
        for (stage = 1; stage < HEM_FMUL_LAT; stage = stage + 1) begin
            ldl_mul_tag[stage] <= ldl_mul_tag[stage-1];
        end
        ldl_add_tag[0] <= ldl_operand_dst;
        for (stage = 1; stage < HEM_FADD_LAT; stage = stage + 1) begin
            ldl_add_tag[stage] <= ldl_add_tag[stage-1];
        end
    end

    hem_fmul u_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ldl_mul_issue),
        .in_a     (ldl_operand_a),
        .in_b     (ldl_operand_b),
        .out_valid(ldl_mul_valid),
        .out_value(ldl_mul_value)
    );

    hem_fadd u_add (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (ldl_sub_issue),
        .in_a       (ldl_operand_a),
        .in_b       (ldl_operand_b),
        .in_subtract(1'b1),
        .out_valid  (ldl_add_valid),
        .out_value  (ldl_add_value)
    );

    hem_frecip u_recip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ldl_rcp_start),
        .in_ready (ldl_rcp_ready),
        .in_a     (ldl_value1),
        .out_valid(ldl_rcp_valid),
        .out_value(ldl_rcp_value)
    );

    // Write the registers, clearing the solution and inverse columns at start.
    // Writes in one cycle always name different registers because an issue
    // waits for its destination.
    generate
        for (gi = 0; gi < LDL_REG_COUNT; gi = gi + 1) begin : g_reg_write
            always @(posedge clk) begin
                if (ldl_start && gi < CLEAR_COUNT) begin
                    ldl_reg[gi] <= HEM_FLT_ZERO;
                end else if (ldl_copy && ldl_dst == gi) begin
                    ldl_reg[gi] <= ldl_value1;
                end else if (ldl_mul_valid && ldl_mul_tag[HEM_FMUL_LAT-1] == gi) begin
                    ldl_reg[gi] <= ldl_mul_value;
                end else if (ldl_add_valid && ldl_add_tag[HEM_FADD_LAT-1] == gi) begin
                    ldl_reg[gi] <= ldl_add_value;
                end else if (ldl_rcp_valid && ldl_rcp_tag == gi) begin
                    ldl_reg[gi] <= ldl_rcp_value;
                end
            end

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    ldl_pending[gi] <= 1'b0;
                end else if (ldl_start) begin
                    ldl_pending[gi] <= 1'b0;
                end else if ((ldl_issue_mul || ldl_issue_sub || ldl_rcp_start) && ldl_dst == gi) begin
                    ldl_pending[gi] <= 1'b1;
                end else if ((ldl_mul_valid && ldl_mul_tag[HEM_FMUL_LAT-1] == gi) ||
                             (ldl_add_valid && ldl_add_tag[HEM_FADD_LAT-1] == gi) ||
                             (ldl_rcp_valid && ldl_rcp_tag == gi)) begin
                    ldl_pending[gi] <= 1'b0;
                end
            end
        end
    endgenerate

    // Outputs: the solution column and the upper triangle of the inverse columns
    generate
        for (gi = 0; gi < N; gi = gi + 1) begin : g_out_x
            assign out_x[gi*FLT_W+:FLT_W] = ldl_reg[LDL_V_BASE+gi];
        end
        for (gi = 0; gi < TRI; gi = gi + 1) begin : g_out_inverse
            localparam integer ROW = (gi < N) ? 0 : (gi < 2 * N - 1) ? 1 : (gi < 3 * N - 3) ? 2 : (gi < 4 * N - 6) ? 3 : 4;
            localparam integer COLUMN = gi - ROW * N + ROW * (ROW - 1) / 2 + ROW;
            assign out_inverse[gi*FLT_W+:FLT_W] = ldl_reg[LDL_V_BASE+(COLUMN+1)*N+ROW];
        end
    endgenerate

    assign out_ready  = ~ldl_busy;
    assign out_done   = ldl_done;
    assign out_failed = ldl_failed;

endmodule
