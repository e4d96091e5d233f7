// Refiner solves and final products

module hem_refiner_solve (
    clk,
    rst_n,
    reg_noise_var,
    in_load,
    in_vel,
    in_3d,
    in_fallback,
    in_start,
    in_last,
    in_normal,
    in_gradient,
    in_square,
    in_inliers,
    out_done,
    out_vel,
    out_held,
    out_degenerate,
    out_var,
    out_info,
    out_infovec,
    out_cov
);

    `include "hem_params.vh"
    `include "hem_formats.vh"

    input wire clk;
    input wire rst_n;
    input wire [HEM_NOISE_VAR_W-1:0] reg_noise_var;
    input wire in_load;
    input wire [HEM_VEL3_W-1:0] in_vel;
    input wire in_3d;
    input wire [HEM_VEL3_W-1:0] in_fallback;
    input wire in_start;
    input wire in_last;
    input wire [HEM_REF_TRI*HEM_ACC_W-1:0] in_normal;
    input wire [HEM_REF_STATES*HEM_ACC_W-1:0] in_gradient;
    input wire [HEM_ACC_W-1:0] in_square;
    input wire [HEM_COUNT_W-1:0] in_inliers;
    output wire out_done;
    output wire [HEM_VEL3_W-1:0] out_vel;
    output wire [HEM_REF_STATES-1:0] out_held;
    output wire out_degenerate;
    output wire [HEM_VAR_W-1:0] out_var;
    output wire [HEM_REF_TRI*HEM_FLT_W-1:0] out_info;
    output wire [HEM_REF_STATES*HEM_FLT_W-1:0] out_infovec;
    output wire [HEM_REF_TRI*HEM_COV_WORD_W-1:0] out_cov;

    localparam integer STATES = HEM_REF_STATES;
    localparam integer PAIRS = HEM_REF_TRI;
    localparam integer FLT_W = HEM_FLT_W;
    localparam integer EXP_W = HEM_FLT_EXP_W;
    localparam integer ACC_W = HEM_ACC_W;
    localparam integer VEL_W = HEM_VEL_W;
    localparam integer STEP_W = VEL_W + 1;
    localparam integer FIX_W = HEM_COV_WORD_W;
    localparam integer JOB_W = 4;
    localparam [HEM_LDL_N_W-1:0] N_2D = 3'd2;
    localparam [HEM_LDL_N_W-1:0] N_3D = 3'd3;

    // Exponents of the conversions
    localparam [EXP_W-1:0] EXP_NORMAL = 10'h3EF;  // -17
    localparam [EXP_W-1:0] EXP_GRADIENT = 10'h3F2;  // -14
    localparam [EXP_W-1:0] EXP_VELOCITY = 10'h3F5;  // -11
    localparam [EXP_W-1:0] EXP_VARIANCE = 10'h3F6;  // -10
    localparam [EXP_W-1:0] EXP_COVARIANCE = 10'h3E8;  // -24
    localparam [EXP_W-1:0] EXP_TRACE = 10'h3E5;  // -27

    // Jobs of the projection of held states
    localparam integer PROJ_PRODUCTS = 8;
    localparam integer PROJ_THROUGH = 4;
    localparam integer PROJ_PAIRS = 3;

    // Solve states
    `include "hem_refiner_solve_states.vh"

    // Sequence
    reg  [                    4:0] sol_state;
    reg                            sol_last;
    reg                            sol_done;
    wire [             STATES-1:0] sol_states;

    // Estimate
    reg  [         HEM_VEL3_W-1:0] est_vel;
    reg  [         HEM_VEL3_W-1:0] est_prev;
    reg  [             STATES-1:0] est_held;
    reg                            est_degenerate;
    wire [             STATES-1:0] est_active;
    wire [             STATES-1:0] est_projected;

    // Trace floor
    reg  [              ACC_W-1:0] trc_pair;
    reg  [              ACC_W-1:0] trc_sum;
    reg  [              FLT_W-1:0] flt_floor;

    // Projection of held states
    reg  [PROJ_PRODUCTS*FLT_W-1:0] prj_product;
    reg  [ PROJ_THROUGH*FLT_W-1:0] prj_through;
    reg  [   PROJ_PAIRS*FLT_W-1:0] prj_q;

    // Variance quotient
    reg                            var_ready;
    wire                           var_done;
    wire [              ACC_W-1:0] var_quotient;
    reg  [              ACC_W-1:0] var_q;
    reg  [          HEM_VAR_W-1:0] var_value;
    wire [        HEM_COUNT_W-1:0] var_dof;
    wire [          HEM_VAR_W-1:0] var_floor;

    // Float jobs
    reg  [              JOB_W-1:0] job_issue;
    reg  [              JOB_W-1:0] job_collect;
    reg  [              JOB_W-1:0] job_count;
    wire                           job_issue_open;
    reg                            job_last;
    wire                           job_tail;
    reg  [        PAIRS*FLT_W-1:0] flt_normal;
    reg  [       STATES*FLT_W-1:0] flt_rhs;
    reg  [       STATES*FLT_W-1:0] flt_fallback;
    reg  [              FLT_W-1:0] flt_sv;
    reg  [              FLT_W-1:0] flt_weight;
    reg  [       STATES*FLT_W-1:0] flt_vel;
    reg  [       STATES*FLT_W-1:0] flt_point;
    reg  [        PAIRS*FLT_W-1:0] flt_info;
    reg  [STATES*STATES*FLT_W-1:0] flt_term;
    reg  [       STATES*FLT_W-1:0] flt_partial;
    reg  [       STATES*FLT_W-1:0] flt_infovec;
    reg  [        PAIRS*FLT_W-1:0] flt_covariance;
    reg  [        PAIRS*FIX_W-1:0] flt_cov;
    reg  [       STATES*FIX_W-1:0] flt_shift;

    // Float units
    reg                            cvi_valid;
    reg  [              ACC_W-1:0] cvi_value;
    reg  [              EXP_W-1:0] cvi_exp;
    reg  [             STEP_W-1:0] cvi_step;
    reg  [              VEL_W-1:0] cvi_point;
    wire                           cvi_out_valid;
    wire [              FLT_W-1:0] cvi_out_value;
    reg                            cvo_valid;
    reg  [              FLT_W-1:0] cvo_value;
    reg  [              EXP_W-1:0] cvo_exp;
    wire                           cvo_out_valid;
    wire [              FIX_W-1:0] cvo_out_value;
    reg                            mul_valid;
    reg  [              FLT_W-1:0] mul_a;
    reg  [              FLT_W-1:0] mul_b;
    wire                           mul_out_valid;
    wire [              FLT_W-1:0] mul_out_value;
    reg                            add_valid;
    reg  [              FLT_W-1:0] add_a;
    reg  [              FLT_W-1:0] add_b;
    wire                           add_out_valid;
    wire [              FLT_W-1:0] add_out_value;
    reg                            rcp_valid;
    wire                           rcp_ready;
    wire                           rcp_out_valid;
    wire [              FLT_W-1:0] rcp_out_value;

    // LDL engine
    reg                            ldl_start;
    wire                           ldl_ready;
    wire                           ldl_done;
    reg  [  HEM_LDL_TRI*FLT_W-1:0] ldl_matrix;
    wire [HEM_LDL_MAX_N*FLT_W-1:0] ldl_rhs;
    wire [HEM_LDL_MAX_N*FLT_W-1:0] ldl_fallback;
    wire [HEM_LDL_MAX_N*FLT_W-1:0] ldl_x;
    wire [      HEM_LDL_MAX_N-1:0] ldl_failed;
    wire [  HEM_LDL_TRI*FLT_W-1:0] ldl_inverse;

    // Pair of two states in the order xx, xy, xz, yy, yz, zz
    function integer pair_of;
        input integer row;
        input integer col;
        integer low;
        integer high;
        begin
            low  = (row < col) ? row : col;
            high = (row < col) ? col : row;
            if (low == 0) begin
                pair_of = high;
            end else if (low == 1) begin
                pair_of = high + 2;
            end else begin
                pair_of = 5;
            end
        end
    endfunction

    // Slot of a pair in the upper triangle of the 5x5 LDL matrix
    function integer ldl_slot;
        input integer pair;
        begin
            ldl_slot = (pair < 3) ? pair : (pair < 5) ? pair + 2 : 9;
        end
    endfunction

    // Row and column of a pair
    function integer pair_row;
        input integer pair;
        begin
            pair_row = (pair < 3) ? 0 : (pair < 5) ? 1 : 2;
        end
    endfunction

    function integer pair_col;
        input integer pair;
        begin
            case (pair)
                0: pair_col = 0;
                1, 3: pair_col = 1;
                default: pair_col = 2;
            endcase
        end
    endfunction

    // Index into a vector of count words, 0 past the end. Every result is a
    // constant below count, so no read by it passes the end of its vector, where
    // simulation would give x and the netlist any value.
    function integer bounded_index;
        input integer index;
        input integer count;
        integer word;
        begin
            bounded_index = 0;
            for (word = 1; word < count; word = word + 1) begin
                if (index == word) bounded_index = word;
            end
        end
    endfunction

    assign sol_states = in_3d ? 3'b111 : 3'b011;
    assign est_active = sol_states & ~est_held;
    assign est_projected = est_held & sol_states & 3'b011;

    // Sum the diagonal of N in two steps, below 2^47 for every legal count
    always @(posedge clk) begin
        trc_pair <= in_normal[0*ACC_W+:ACC_W] + in_normal[3*ACC_W+:ACC_W];
        trc_sum  <= trc_pair + (in_3d ? in_normal[5*ACC_W+:ACC_W] : {ACC_W{1'b0}});
    end

    // Floor the variance at NOISE_VAR, and at 1 when NOISE_VAR is 0
    assign var_floor = (reg_noise_var == {HEM_NOISE_VAR_W{1'b0}}) ? {{(HEM_VAR_W - 1) {1'b0}}, 1'b1}
                     : {{(HEM_VAR_W - HEM_NOISE_VAR_W) {1'b0}}, reg_noise_var};

    // Divide for the residual variance, floor(S / (n - m)) when n > m
    assign var_dof = in_inliers - {{(HEM_COUNT_W - HEM_LDL_N_W) {1'b0}}, in_3d ? N_3D : N_2D};

    hem_refiner_div #(
        .NUM_W  (ACC_W),
        .DEN_W  (HEM_COUNT_W),
        .COUNT_W(6)
    ) u_var_div (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_start      (in_start && in_last && (sol_state == SOL_IDLE)),
        .in_numerator  (in_square),
        .in_denominator(var_dof),
        .out_done      (var_done),
        .out_quotient  (var_quotient)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            var_ready <= 1'b0;
            var_q     <= {ACC_W{1'b0}};
        end else if (in_start && in_last && (sol_state == SOL_IDLE)) begin
            var_ready <= 1'b0;
        end else if (var_done) begin
            var_ready <= 1'b1;
            var_q     <= (in_inliers > {{(HEM_COUNT_W - HEM_LDL_N_W) {1'b0}}, in_3d ? N_3D : N_2D})
                       ? var_quotient : {ACC_W{1'b0}};
        end
    end

    // Set the length of each float job
    always @(*) begin
        case (sol_state)
            SOL_CONVERT:   job_count = 4'd13;
            SOL_PROJ_MUL:  job_count = 4'd8;
            SOL_PROJ_SUM:  job_count = 4'd4;
            SOL_PROJ_QMUL: job_count = 4'd5;
            SOL_PROJ_QSUM: job_count = 4'd2;
            SOL_SHIFT:     job_count = 4'd3;
            SOL_SCALE:     job_count = 4'd4;
            SOL_POINT:     job_count = 4'd3;
            SOL_RECIP:     job_count = 4'd1;
            SOL_INFO:      job_count = 4'd6;
            SOL_TERMS:     job_count = 4'd9;
            SOL_SUM_FIRST: job_count = 4'd3;
            SOL_SUM_LAST:  job_count = 4'd3;
            SOL_COV:       job_count = 4'd6;
            SOL_COV_FIX:   job_count = 4'd6;
            default:       job_count = 4'd0;
        endcase
    end

    assign job_issue_open = (job_issue != job_count);
    assign job_tail = (job_collect == job_count - 1'b1);

    // Select the operands of the float jobs
    always @(*) begin : p_operands
        integer index;
        integer row;
        integer col;
        integer state;
        integer point;
        integer job_state;
        integer job_pair;
        integer proj_h;
        integer proj_k;
        integer proj_j;
        integer proj_l;
        index = $signed({{(32 - JOB_W) {1'b0}}, job_issue});
        job_state = bounded_index(index, STATES);
        job_pair = bounded_index(index, PAIRS);
        state = bounded_index(index - PAIRS - STATES, STATES);
        point = bounded_index(index - 1, STATES);
        cvi_point = est_active[point] ? est_prev[point*VEL_W+:VEL_W] : est_vel[point*VEL_W+:VEL_W];
        cvi_step  = {in_fallback[state*VEL_W+VEL_W-1], in_fallback[state*VEL_W+:VEL_W]}
                  - {est_vel[state*VEL_W+VEL_W-1], est_vel[state*VEL_W+:VEL_W]};
        row = (index < STATES) ? 0 : (index < 2 * STATES) ? 1 : 2;
        col = bounded_index(index - STATES * row, STATES);
        proj_h = 0;
        proj_k = (index >= 4) ? 1 : 0;
        proj_j = (index % 4 >= 2) ? 2 : 1 - proj_k;
        proj_l = (index % 2 == 1) ? 2 : 1 - proj_k;
        cvi_valid = 1'b0;
        cvi_value = {ACC_W{1'b0}};
        cvi_exp = EXP_NORMAL;
        cvo_valid = 1'b0;
        cvo_value = {FLT_W{1'b0}};
        cvo_exp = EXP_VELOCITY;
        mul_valid = 1'b0;
        mul_a = {FLT_W{1'b0}};
        mul_b = {FLT_W{1'b0}};
        add_valid = 1'b0;
        add_a = {FLT_W{1'b0}};
        add_b = {FLT_W{1'b0}};
        rcp_valid = 1'b0;
        case (sol_state)
            // Normal matrix, gradient (negated on return), fallback of the correction
            SOL_CONVERT: begin
                cvi_valid = job_issue_open;
                if (index < PAIRS) begin
                    cvi_value = in_normal[job_pair*ACC_W+:ACC_W];
                    cvi_exp   = EXP_NORMAL;
                end else if (index < PAIRS + STATES) begin
                    cvi_value = in_gradient[bounded_index(index-PAIRS, STATES)*ACC_W+:ACC_W];
                    cvi_exp   = EXP_GRADIENT;
                end else if (index < PAIRS + 2 * STATES) begin
                    cvi_value = {{(ACC_W - STEP_W) {cvi_step[STEP_W-1]}}, cvi_step};
                    cvi_exp   = EXP_VELOCITY;
                end else begin
                    cvi_value = trc_sum;
                    cvi_exp   = EXP_TRACE;
                end
            end

            SOL_SHIFT: begin
                cvo_valid = job_issue_open;
                if (index < STATES) begin
                    cvo_value = ldl_x[job_state*FLT_W+:FLT_W];
                end
                cvo_exp = EXP_VELOCITY;
            end

            // Variance, and the estimate before pass 3 for a state still active in it
            SOL_SCALE: begin
                cvi_valid = job_issue_open;
                if (index == 0) begin
                    cvi_value = {{(ACC_W - HEM_VAR_W) {1'b0}}, var_value};
                    cvi_exp   = EXP_VARIANCE;
                end else if (index <= STATES) begin
                    cvi_value = {{(ACC_W - VEL_W) {cvi_point[VEL_W-1]}}, cvi_point};
                    cvi_exp   = EXP_VELOCITY;
                end
            end

            // Add the unrounded correction of pass 3 to an active state
            SOL_POINT: begin
                add_valid = job_issue_open;
                if (index < STATES) begin
                    add_a = flt_vel[job_state*FLT_W+:FLT_W];
                    if (est_active[job_state]) begin
                        add_b = ldl_x[job_state*FLT_W+:FLT_W];
                    end
                end
            end

            SOL_RECIP: begin
                rcp_valid = job_issue_open && rcp_ready;
            end

            // Products P_jl Nf_lk for held k, zero for a held l
            SOL_PROJ_MUL: begin
                mul_valid = job_issue_open;
                if (est_active[proj_l]) begin
                    mul_a = ldl_inverse[ldl_slot(pair_of(proj_j, proj_l))*FLT_W+:FLT_W];
                end
                mul_b = flt_normal[pair_of(proj_l, proj_k)*FLT_W+:FLT_W];
            end

            // T_jk, two terms each in ascending l
            SOL_PROJ_SUM: begin
                add_valid = job_issue_open;
                add_a = prj_product[(2*bounded_index(index, PROJ_THROUGH))*FLT_W+:FLT_W];
                add_b = prj_product[(2*bounded_index(index, PROJ_THROUGH)+1)*FLT_W+:FLT_W];
            end

            // Products Nf_hj T_jk for held h and k, zero for a held j. Jobs 0 to 3 form
            // Q_00 and Q_11 two terms each, job 4 the single term of Q_01.
            SOL_PROJ_QMUL: begin
                mul_valid = job_issue_open;
                proj_h = (index == 2 || index == 3) ? 1 : 0;
                proj_j = (index == 2) ? 0 : (index == 0) ? 1 : 2;
                if (est_active[proj_j]) begin
                    mul_a = flt_normal[pair_of(proj_h, proj_j)*FLT_W+:FLT_W];
                end
                mul_b = prj_through[bounded_index((index == 4) ? 3 : index, PROJ_THROUGH)*FLT_W+:FLT_W];
            end

            // Q_00 and Q_11, two terms each in ascending j
            SOL_PROJ_QSUM: begin
                add_valid = job_issue_open;
                add_a = prj_product[(2*bounded_index(index, 2))*FLT_W+:FLT_W];
                add_b = prj_product[(2*bounded_index(index, 2)+1)*FLT_W+:FLT_W];
            end

            // Information of the active pairs, of a held and an active state, and projected between held ones
            SOL_INFO: begin
                mul_valid = job_issue_open;
                if (index < PAIRS) begin
                    if (est_active[pair_row(job_pair)] && est_active[pair_col(job_pair)]) begin
                        mul_a = flt_normal[job_pair*FLT_W+:FLT_W];
                    end else if (est_active[pair_row(job_pair)] && est_projected[pair_col(job_pair)]) begin
                        mul_a = flt_normal[job_pair*FLT_W+:FLT_W];
                    end else if (est_projected[pair_row(job_pair)] && est_active[pair_col(job_pair)]) begin
                        mul_a = flt_normal[job_pair*FLT_W+:FLT_W];
                    end else if (est_projected[pair_row(job_pair)] && est_projected[pair_col(job_pair)]) begin
                        mul_a = prj_q[bounded_index(pair_row(job_pair) + pair_col(job_pair), PROJ_PAIRS)*FLT_W+:FLT_W];
                    end
                end
                mul_b = flt_weight;
            end

            SOL_TERMS: begin
                mul_valid = job_issue_open;
                if (index < STATES * STATES) begin
                    mul_a = flt_info[pair_of(row, col)*FLT_W+:FLT_W];
                    mul_b = flt_point[col*FLT_W+:FLT_W];
                end
            end

            // Information vector, summed from x to z
            SOL_SUM_FIRST: begin
                add_valid = job_issue_open;
                if (index < STATES) begin
                    add_a = flt_term[(job_state*STATES)*FLT_W+:FLT_W];
                    add_b = flt_term[(job_state*STATES+1)*FLT_W+:FLT_W];
                end
            end

            SOL_SUM_LAST: begin
                add_valid = job_issue_open;
                if (index < STATES) begin
                    add_a = flt_partial[job_state*FLT_W+:FLT_W];
                    add_b = flt_term[(job_state*STATES+2)*FLT_W+:FLT_W];
                end
            end

            SOL_COV: begin
                mul_valid = job_issue_open;
                if (index < PAIRS) begin
                    mul_a = ldl_inverse[ldl_slot(job_pair)*FLT_W+:FLT_W];
                end
                mul_b = flt_sv;
            end

            SOL_COV_FIX: begin
                cvo_valid = job_issue_open;
                if (index < PAIRS) begin
                    cvo_value = flt_covariance[job_pair*FLT_W+:FLT_W];
                end
                cvo_exp = EXP_COVARIANCE;
            end

            default: begin
            end
        endcase
    end

    // Count issued and collected operations
    always @(*) begin
        case (sol_state)
            SOL_CONVERT, SOL_SCALE: job_last = cvi_out_valid && job_tail;
            SOL_SHIFT, SOL_COV_FIX: job_last = cvo_out_valid && job_tail;
            SOL_INFO, SOL_TERMS, SOL_COV, SOL_PROJ_MUL, SOL_PROJ_QMUL: job_last = mul_out_valid && job_tail;
            SOL_SUM_FIRST, SOL_SUM_LAST, SOL_POINT, SOL_PROJ_SUM, SOL_PROJ_QSUM:
            job_last = add_out_valid && job_tail;
            SOL_RECIP: job_last = rcp_out_valid;
            default: job_last = 1'b0;
        endcase
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            job_issue   <= {JOB_W{1'b0}};
            job_collect <= {JOB_W{1'b0}};
        end else if (job_last || (sol_state == SOL_IDLE)) begin
            job_issue   <= {JOB_W{1'b0}};
            job_collect <= {JOB_W{1'b0}};
        end else begin
            if (cvi_valid || cvo_valid || mul_valid || add_valid || rcp_valid) begin
                job_issue <= job_issue + 1'b1;
            end
            if (cvi_out_valid || cvo_out_valid || mul_out_valid || add_out_valid) begin
                job_collect <= job_collect + 1'b1;
            end
        end
    end

    // Store the job results
    always @(posedge clk) begin : p_collect
        integer index;
        index = $signed({{(32 - JOB_W) {1'b0}}, job_collect});
        case (sol_state)
            SOL_CONVERT: begin
                if (cvi_out_valid) begin
                    if (index < PAIRS) begin
                        flt_normal[index*FLT_W+:FLT_W] <= cvi_out_value;
                    end else if (index < PAIRS + STATES) begin
                        flt_rhs[(index-PAIRS)*FLT_W+:FLT_W] <= {
                            cvi_out_value[FLT_SIGN_BIT] ^ (cvi_out_value[FLT_MAG_MSB:FLT_MAG_LSB] != 0),
                            cvi_out_value[FLT_EXP_MSB:0]
                        };
                    end else if (index < PAIRS + 2 * STATES) begin
                        flt_fallback[(index-PAIRS-STATES)*FLT_W+:FLT_W] <= cvi_out_value;
                    end else begin
                        flt_floor <= cvi_out_value;
                    end
                end
            end

            SOL_SHIFT: begin
                if (cvo_out_valid && (index < STATES)) begin
                    flt_shift[index*FIX_W+:FIX_W] <= cvo_out_value;
                end
            end

            SOL_SCALE: begin
                if (cvi_out_valid) begin
                    if (index == 0) begin
                        flt_sv <= cvi_out_value;
                    end else if (index <= STATES) begin
                        flt_vel[(index-1)*FLT_W+:FLT_W] <= cvi_out_value;
                    end
                end
            end

            SOL_POINT: begin
                if (add_out_valid && (index < STATES)) begin
                    flt_point[index*FLT_W+:FLT_W] <= add_out_value;
                end
            end

            SOL_RECIP: begin
                if (rcp_out_valid) begin
                    flt_weight <= rcp_out_value;
                end
            end

            SOL_PROJ_MUL: begin
                if (mul_out_valid) begin
                    prj_product[bounded_index(index, PROJ_PRODUCTS)*FLT_W+:FLT_W] <= mul_out_value;
                end
            end

            SOL_PROJ_SUM: begin
                if (add_out_valid) begin
                    prj_through[bounded_index(index, PROJ_THROUGH)*FLT_W+:FLT_W] <= add_out_value;
                end
            end

            // Q_01 has a single term
            SOL_PROJ_QMUL: begin
                if (mul_out_valid && (index < 4)) begin
                    prj_product[bounded_index(index, 4)*FLT_W+:FLT_W] <= mul_out_value;
                end else if (mul_out_valid) begin
                    prj_q[1*FLT_W+:FLT_W] <= mul_out_value;
                end
            end

            SOL_PROJ_QSUM: begin
                if (add_out_valid) begin
                    prj_q[(2*bounded_index(index, 2))*FLT_W+:FLT_W] <= add_out_value;
                end
            end

            SOL_INFO: begin
                if (mul_out_valid && (index < PAIRS)) begin
                    flt_info[index*FLT_W+:FLT_W] <= mul_out_value;
                end
            end

            SOL_TERMS: begin
                if (mul_out_valid && (index < STATES * STATES)) begin
                    flt_term[index*FLT_W+:FLT_W] <= mul_out_value;
                end
            end

            SOL_SUM_FIRST: begin
                if (add_out_valid && (index < STATES)) begin
                    flt_partial[index*FLT_W+:FLT_W] <= add_out_value;
                end
            end

            SOL_SUM_LAST: begin
                if (add_out_valid && (index < STATES)) begin
                    flt_infovec[index*FLT_W+:FLT_W] <= add_out_value;
                end
            end

            SOL_COV: begin
                if (mul_out_valid && (index < PAIRS)) begin
                    flt_covariance[index*FLT_W+:FLT_W] <= mul_out_value;
                end
            end

            SOL_COV_FIX: begin
                if (cvo_out_valid && (index < PAIRS)) begin
                    flt_cov[index*FIX_W+:FIX_W] <= cvo_out_value;
                end
            end

            default: begin
            end
        endcase
    end

    // Place the six pairs in the LDL matrix
    always @(*) begin : p_matrix
        integer pair;
        ldl_matrix = {(HEM_LDL_TRI * FLT_W) {1'b0}};
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin
            ldl_matrix[ldl_slot(pair)*FLT_W+:FLT_W] = flt_normal[pair*FLT_W+:FLT_W];
        end
    end

    assign ldl_rhs = {{((HEM_LDL_MAX_N - STATES) * FLT_W) {1'b0}}, flt_rhs};
    assign ldl_fallback = {{((HEM_LDL_MAX_N - STATES) * FLT_W) {1'b0}}, flt_fallback};

    // Solve a pass, and after the last one form the final products
    always @(posedge clk or negedge rst_n) begin : p_control
        integer state;
        reg [FIX_W-1:0] shift;
        reg [STEP_W-1:0] step;
        reg [STEP_W:0] sum;
        if (!rst_n) begin
            sol_state      <= SOL_IDLE;
            sol_last       <= 1'b0;
            sol_done       <= 1'b0;
            ldl_start      <= 1'b0;
            var_value      <= {HEM_VAR_W{1'b0}};
            est_vel        <= {HEM_VEL3_W{1'b0}};
            est_prev       <= {HEM_VEL3_W{1'b0}};
            est_held       <= {STATES{1'b0}};
            est_degenerate <= 1'b0;
        end else begin
            ldl_start <= 1'b0;
            sol_done  <= 1'b0;
            if (in_load) begin
                est_vel        <= in_vel;
                est_held       <= {STATES{1'b0}};
                est_degenerate <= 1'b0;
                var_value      <= {HEM_VAR_W{1'b0}};
            end
            case (sol_state)
                SOL_IDLE: begin
                    if (in_start) begin
                        sol_state <= SOL_CONVERT;
                        sol_last  <= in_last;
                    end
                end

                SOL_CONVERT: begin
                    if (job_last) begin
                        sol_state <= SOL_SOLVE;
                    end
                end

                SOL_SOLVE: begin
                    if (ldl_ready) begin
                        ldl_start <= 1'b1;
                        sol_state <= SOL_WAIT;
                    end
                end

                SOL_WAIT: begin
                    if (ldl_done) begin
                        sol_state <= SOL_SHIFT;
                    end
                end

                SOL_SHIFT: begin
                    if (job_last) begin
                        sol_state <= SOL_UPDATE;
                    end
                end

                // Update the estimate, held states at their fallback
                SOL_UPDATE: begin
                    est_prev <= est_vel;
                    for (state = 0; state < STATES; state = state + 1) begin
                        shift = flt_shift[state*FIX_W+:FIX_W];
                        if (shift[FIX_W-1:STEP_W-1] != {(FIX_W - STEP_W + 1) {shift[FIX_W-1]}}) begin
                            step = {shift[FIX_W-1], {(STEP_W - 1) {!shift[FIX_W-1]}}};
                        end else begin
                            step = shift[STEP_W-1:0];
                        end
                        sum = {{2{est_vel[state*VEL_W+VEL_W-1]}}, est_vel[state*VEL_W+:VEL_W]}
                            + {step[STEP_W-1], step};
                        if (!sol_states[state]) begin
                            est_vel[state*VEL_W+:VEL_W] <= {VEL_W{1'b0}};
                        end else if (est_held[state] || ldl_failed[state]) begin
                            est_vel[state*VEL_W+:VEL_W] <= in_fallback[state*VEL_W+:VEL_W];
                        end else if (sum[STEP_W:VEL_W-1] != {(STEP_W - VEL_W + 2) {sum[STEP_W]}}) begin
                            est_vel[state*VEL_W+:VEL_W] <= {
                                sum[STEP_W], {(VEL_W - 1) {!sum[STEP_W]}}
                            };
                        end else begin
                            est_vel[state*VEL_W+:VEL_W] <= sum[VEL_W-1:0];
                        end
                    end
                    est_held <= (est_held | ldl_failed[STATES-1:0]) & sol_states;
                    est_degenerate <= est_degenerate || ((ldl_failed[STATES-1:0] & sol_states) != 0);
                    if (sol_last) begin
                        sol_state <= SOL_VARIANCE;
                    end else begin
                        sol_state <= SOL_IDLE;
                        sol_done  <= 1'b1;
                    end
                end

                // V = min(2^32 - 1, max(1, NOISE_VAR, Q)), never zero for the reciprocal
                SOL_VARIANCE: begin
                    if (var_ready) begin
                        sol_state <= SOL_SCALE;
                        if (var_q[ACC_W-1:HEM_VAR_W] != {(ACC_W - HEM_VAR_W) {1'b0}}) begin
                            var_value <= {HEM_VAR_W{1'b1}};
                        end else if (var_q[HEM_VAR_W-1:0] > var_floor) begin
                            var_value <= var_q[HEM_VAR_W-1:0];
                        end else begin
                            var_value <= var_floor;
                        end
                    end
                end

                SOL_SCALE: begin
                    if (job_last) begin
                        sol_state <= SOL_POINT;
                    end
                end

                // Project held horizontal states only where there are any
                SOL_POINT: begin
                    if (job_last) begin
                        sol_state <= (est_projected != {STATES{1'b0}}) ? SOL_PROJ_MUL : SOL_RECIP;
                    end
                end

                SOL_PROJ_MUL: begin
                    if (job_last) begin
                        sol_state <= SOL_PROJ_SUM;
                    end
                end

                SOL_PROJ_SUM: begin
                    if (job_last) begin
                        sol_state <= SOL_PROJ_QMUL;
                    end
                end

                SOL_PROJ_QMUL: begin
                    if (job_last) begin
                        sol_state <= SOL_PROJ_QSUM;
                    end
                end

                SOL_PROJ_QSUM: begin
                    if (job_last) begin
                        sol_state <= SOL_RECIP;
                    end
                end

                SOL_RECIP: begin
                    if (job_last) begin
                        sol_state <= SOL_INFO;
                    end
                end

                SOL_INFO: begin
                    if (job_last) begin
                        sol_state <= SOL_TERMS;
                    end
                end

                SOL_TERMS: begin
                    if (job_last) begin
                        sol_state <= SOL_SUM_FIRST;
                    end
                end

                SOL_SUM_FIRST: begin
                    if (job_last) begin
                        sol_state <= SOL_SUM_LAST;
                    end
                end

                SOL_SUM_LAST: begin
                    if (job_last) begin
                        sol_state <= SOL_COV;
                    end
                end

                SOL_COV: begin
                    if (job_last) begin
                        sol_state <= SOL_COV_FIX;
                    end
                end

                SOL_COV_FIX: begin
                    if (job_last) begin
                        sol_state <= SOL_IDLE;
                        sol_done  <= 1'b1;
                    end
                end

                default: sol_state <= SOL_IDLE;
            endcase
        end
    end

    // Float units
    hem_fconv_in #(
        .IN_W(ACC_W)
    ) u_fconv_in (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cvi_valid),
        .in_value (cvi_value),
        .in_exp   (cvi_exp),
        .out_valid(cvi_out_valid),
        .out_value(cvi_out_value)
    );

    hem_fconv_out #(
        .OUT_W(FIX_W)
    ) u_fconv_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cvo_valid),
        .in_value (cvo_value),
        .in_exp   (cvo_exp),
        .out_valid(cvo_out_valid),
        .out_value(cvo_out_value)
    );

    hem_fmul u_fmul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (mul_valid),
        .in_a     (mul_a),
        .in_b     (mul_b),
        .out_valid(mul_out_valid),
        .out_value(mul_out_value)
    );

    hem_fadd u_fadd (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (add_valid),
        .in_a       (add_a),
        .in_b       (add_b),
        .in_subtract(1'b0),
        .out_valid  (add_out_valid),
        .out_value  (add_out_value)
    );

    hem_frecip u_frecip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rcp_valid),
        .in_ready (rcp_ready),
        .in_a     (flt_sv),
        .out_valid(rcp_out_valid),
        .out_value(rcp_out_value)
    );

    hem_ldl u_ldl (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_start   (ldl_start),
        .in_n       (in_3d ? N_3D : N_2D),
        .in_held    ({{(HEM_LDL_MAX_N - STATES) {1'b0}}, est_held}),
        .in_inverse (sol_last),
        .ldl_rel_off(1'b0),
        .ldl_floor  (flt_floor),
        .in_matrix  (ldl_matrix),
        .in_rhs     (ldl_rhs),
        .in_fallback(ldl_fallback),
        .out_ready  (ldl_ready),
        .out_done   (ldl_done),
        .out_x      (ldl_x),
        .out_failed (ldl_failed),
        .out_inverse(ldl_inverse)
    );

    assign out_done       = sol_done;
    assign out_vel        = est_vel;
    assign out_held       = est_held;
    assign out_degenerate = est_degenerate;
    assign out_var        = var_value;
    assign out_info       = flt_info;
    assign out_infovec    = flt_infovec;
    assign out_cov        = flt_cov;

endmodule
