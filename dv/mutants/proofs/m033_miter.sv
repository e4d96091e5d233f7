// Refiner solve against its M033 copy

module m033_miter (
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
    var_done,
    var_quotient,
    cvi_result,
    cvo_result,
    mul_result,
    mul_other,
    add_result,
    add_other,
    rcp_ready,
    rcp_out_valid,
    rcp_out_value,
    ldl_ready,
    ldl_done,
    ldl_x,
    ldl_failed,
    ldl_inverse
);

  `include "hem_params.vh"

  localparam integer FLT_W = HEM_FLT_W;
  localparam integer MAG_W = HEM_FLT_MAG_W;
  localparam integer STATES = HEM_REF_STATES;
  localparam integer PAIRS = HEM_REF_TRI;
  localparam integer CVI_LAT = HEM_FCONV_LAT;
  localparam integer CVO_LAT = HEM_FCONV_LAT;
  localparam integer MUL_LAT = HEM_FMUL_LAT;
  localparam integer ADD_LAT = HEM_FADD_LAT;

  `include "hem_refiner_solve_states.vh"

  input wire clk;
  input wire rst_n;
  input wire [HEM_NOISE_VAR_W-1:0] reg_noise_var;
  input wire in_load;
  input wire [HEM_VEL3_W-1:0] in_vel;
  input wire in_3d;
  input wire [HEM_VEL3_W-1:0] in_fallback;
  input wire in_start;
  input wire in_last;
  input wire [PAIRS*HEM_ACC_W-1:0] in_normal;
  input wire [STATES*HEM_ACC_W-1:0] in_gradient;
  input wire [HEM_ACC_W-1:0] in_square;
  input wire [HEM_COUNT_W-1:0] in_inliers;
  input wire var_done;
  input wire [HEM_ACC_W-1:0] var_quotient;
  input wire [FLT_W-1:0] cvi_result;
  input wire [HEM_COV_WORD_W-1:0] cvo_result;
  input wire [FLT_W-1:0] mul_result;
  input wire [FLT_W-1:0] mul_other;
  input wire [FLT_W-1:0] add_result;
  input wire [FLT_W-1:0] add_other;
  input wire rcp_ready;
  input wire rcp_out_valid;
  input wire [FLT_W-1:0] rcp_out_value;
  input wire ldl_ready;
  input wire ldl_done;
  input wire [HEM_LDL_MAX_N*FLT_W-1:0] ldl_x;
  input wire [HEM_LDL_MAX_N-1:0] ldl_failed;
  input wire [HEM_LDL_TRI*FLT_W-1:0] ldl_inverse;

  // Probes, the same in both copies unless named by copy
  wire [4:0] sol_state;
  wire [3:0] job_issue;
  wire [3:0] job_collect;
  wire [STATES-1:0] est_active;
  wire [PAIRS*FLT_W-1:0] flt_info;
  wire [STATES*FLT_W-1:0] flt_point_gold;
  wire [STATES*FLT_W-1:0] flt_point_gate;
  wire [FLT_W-1:0] mul_a;
  wire [FLT_W-1:0] mul_b_gold;
  wire [FLT_W-1:0] mul_b_gate;
  wire [FLT_W-1:0] add_b_gold;
  wire [FLT_W-1:0] add_b_gate;
  wire cvi_valid;
  wire cvo_valid;
  wire mul_valid;
  wire add_valid;

  // Unit pipelines: valid, job index, equal operands and zero operands
  reg [CVI_LAT-1:0] cvi_pipe;
  reg [CVO_LAT-1:0] cvo_pipe;
  reg [MUL_LAT-1:0] mul_pipe;
  reg [ADD_LAT-1:0] add_pipe;
  reg [4*MUL_LAT-1:0] mul_index;
  reg [MUL_LAT-1:0] mul_same;
  reg [MUL_LAT-1:0] mul_zero_gold;
  reg [MUL_LAT-1:0] mul_zero_gate;
  reg [4*ADD_LAT-1:0] add_index;
  reg [ADD_LAT-1:0] add_same;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cvi_pipe <= {CVI_LAT{1'b0}};
      cvo_pipe <= {CVO_LAT{1'b0}};
      mul_pipe <= {MUL_LAT{1'b0}};
      add_pipe <= {ADD_LAT{1'b0}};
    end else begin
      cvi_pipe <= {cvi_pipe[CVI_LAT-2:0], cvi_valid};
      cvo_pipe <= {cvo_pipe[CVO_LAT-2:0], cvo_valid};
      mul_pipe <= {mul_pipe[MUL_LAT-2:0], mul_valid};
      add_pipe <= {add_pipe[ADD_LAT-2:0], add_valid};
    end
  end

  always @(posedge clk) begin
    mul_index     <= {mul_index[4*MUL_LAT-5:0], job_issue};
    mul_same      <= {mul_same[MUL_LAT-2:0], mul_b_gold == mul_b_gate};
    mul_zero_gold <= {mul_zero_gold[MUL_LAT-2:0], ~|mul_a[MAG_W-1:0] | ~|mul_b_gold[MAG_W-1:0]};
    mul_zero_gate <= {mul_zero_gate[MUL_LAT-2:0], ~|mul_a[MAG_W-1:0] | ~|mul_b_gate[MAG_W-1:0]};
    add_index     <= {add_index[4*ADD_LAT-5:0], job_issue};
    add_same      <= {add_same[ADD_LAT-2:0], add_b_gold == add_b_gate};
  end

  // Give both copies the same unit results. A product with a zero operand is
  // zero, and results of different operands or without valid are independent.
  m033_equiv u_equiv (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_noise_var     (reg_noise_var),
      .in_load           (in_load),
      .in_vel            (in_vel),
      .in_3d             (in_3d),
      .in_fallback       (in_fallback),
      .in_start          (in_start),
      .in_last           (in_last),
      .in_normal         (in_normal),
      .in_gradient       (in_gradient),
      .in_square         (in_square),
      .in_inliers        (in_inliers),
      .var_done          (var_done),
      .var_quotient      (var_quotient),
      .cvi_out_valid     (cvi_pipe[CVI_LAT-1]),
      .cvi_out_value     (cvi_result),
      .cvo_out_valid     (cvo_pipe[CVO_LAT-1]),
      .cvo_out_value     (cvo_result),
      .mul_out_valid     (mul_pipe[MUL_LAT-1]),
      .mul_out_value     (mul_zero_gold[MUL_LAT-1] && mul_pipe[MUL_LAT-1] ? HEM_FLT_ZERO : mul_result),
      .gate_mul_out_value(!mul_pipe[MUL_LAT-1] ? mul_other : mul_zero_gate[MUL_LAT-1] ? HEM_FLT_ZERO
                          : mul_same[MUL_LAT-1] ? mul_result : mul_other),
      .add_out_valid     (add_pipe[ADD_LAT-1]),
      .add_out_value     (add_result),
      .gate_add_out_value(add_pipe[ADD_LAT-1] && add_same[ADD_LAT-1] ? add_result : add_other),
      .rcp_ready         (rcp_ready),
      .rcp_out_valid     (rcp_out_valid),
      .rcp_out_value     (rcp_out_value),
      .ldl_ready         (ldl_ready),
      .ldl_done          (ldl_done),
      .ldl_x             (ldl_x),
      .ldl_failed        (ldl_failed),
      .ldl_inverse       (ldl_inverse),
      .sol_state         (sol_state),
      .job_issue         (job_issue),
      .job_collect       (job_collect),
      .est_active        (est_active),
      .flt_info          (flt_info),
      .flt_point_gold    (flt_point_gold),
      .flt_point_gate    (flt_point_gate),
      .mul_a             (mul_a),
      .mul_b_gold        (mul_b_gold),
      .mul_b_gate        (mul_b_gate),
      .add_b_gold        (add_b_gold),
      .add_b_gate        (add_b_gate),
      .cvi_valid         (cvi_valid),
      .cvo_valid         (cvo_valid),
      .mul_valid         (mul_valid),
      .add_valid         (add_valid)
  );

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Keep the mode and the estimate while a solve runs, as the refiner does
  reg past_3d;

  always @(posedge clk) begin
    past_3d <= in_3d;
  end

  always @(*) begin
    if (started && (sol_state != SOL_IDLE)) begin
      assume (!in_load);
      assume (in_3d == past_3d);
    end
  end

  // Check that each unit runs only in its own states, and only counted jobs
  wire cvi_state = (sol_state == SOL_CONVERT) || (sol_state == SOL_SCALE);
  wire cvo_state = (sol_state == SOL_SHIFT) || (sol_state == SOL_COV_FIX);
  wire mul_state = (sol_state == SOL_INFO) || (sol_state == SOL_TERMS) || (sol_state == SOL_COV)
                 || (sol_state == SOL_PROJ_MUL) || (sol_state == SOL_PROJ_QMUL);
  wire add_state = (sol_state == SOL_POINT) || (sol_state == SOL_SUM_FIRST) || (sol_state == SOL_SUM_LAST)
                 || (sol_state == SOL_PROJ_SUM) || (sol_state == SOL_PROJ_QSUM);
  wire quiet_state = (sol_state == SOL_IDLE) || (sol_state == SOL_SOLVE) || (sol_state == SOL_WAIT)
                   || (sol_state == SOL_UPDATE) || (sol_state == SOL_VARIANCE);

  function [3:0] count_ones;
    input [7:0] bits;
    integer bit_index;
    begin
      count_ones = 4'd0;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        count_ones = count_ones + bits[bit_index];
      end
    end
  endfunction

  always @(*) begin
    if (started) begin
      if (!cvi_state) assert (cvi_pipe == {CVI_LAT{1'b0}});
      if (!cvo_state) assert (cvo_pipe == {CVO_LAT{1'b0}});
      if (!mul_state) assert (mul_pipe == {MUL_LAT{1'b0}});
      if (!add_state) assert (add_pipe == {ADD_LAT{1'b0}});
      if (quiet_state) assert ((job_issue == 4'd0) && (job_collect == 4'd0));
      if (sol_state == SOL_RECIP) assert ((job_issue <= 4'd1) && (job_collect == 4'd0));
      if (cvi_state || cvo_state || mul_state || add_state) assert (job_collect <= job_issue);
      if (cvi_state) assert (job_issue == job_collect + count_ones({{(8 - CVI_LAT) {1'b0}}, cvi_pipe}));
      if (cvo_state) assert (job_issue == job_collect + count_ones({{(8 - CVO_LAT) {1'b0}}, cvo_pipe}));
      if (mul_state) assert (job_issue == job_collect + count_ones({{(8 - MUL_LAT) {1'b0}}, mul_pipe}));
      if (add_state) assert (job_issue == job_collect + count_ones({{(8 - ADD_LAT) {1'b0}}, add_pipe}));
      if (sol_state == SOL_CONVERT) assert (job_issue <= 4'd13);
      if (sol_state == SOL_PROJ_MUL) assert (job_issue <= 4'd8);
      if (sol_state == SOL_PROJ_SUM) assert (job_issue <= 4'd4);
      if (sol_state == SOL_PROJ_QMUL) assert (job_issue <= 4'd5);
      if (sol_state == SOL_PROJ_QSUM) assert (job_issue <= 4'd2);
      if ((sol_state == SOL_SHIFT) || (sol_state == SOL_POINT) || (sol_state == SOL_SUM_FIRST)
          || (sol_state == SOL_SUM_LAST)) assert (job_issue <= 4'd3);
      if (sol_state == SOL_SCALE) assert (job_issue <= 4'd4);
      if ((sol_state == SOL_INFO) || (sol_state == SOL_COV) || (sol_state == SOL_COV_FIX)) assert (job_issue <= 4'd6);
      if (sol_state == SOL_TERMS) assert (job_issue <= 4'd9);
    end
  end

  // Check that each product and sum in flight carries the job it was issued for
  always @(*) begin : p_order
    integer stage;
    reg [3:0] mul_next;
    reg [3:0] add_next;
    mul_next = job_collect;
    add_next = job_collect;
    for (stage = MUL_LAT - 1; stage >= 0; stage = stage - 1) begin
      if (started && mul_state && mul_pipe[stage]) begin
        assert (mul_index[4*stage+:4] == mul_next);
        mul_next = mul_next + 4'd1;
      end
    end
    for (stage = ADD_LAT - 1; stage >= 0; stage = stage - 1) begin
      if (started && add_state && add_pipe[stage]) begin
        assert (add_index[4*stage+:4] == add_next);
        add_next = add_next + 4'd1;
      end
    end
  end

  // States with information: the active ones and the held horizontal ones
  wire [STATES-1:0] est_kept = est_active | {{(STATES - 2) {1'b0}}, 2'b11};
  wire proj_state = (sol_state == SOL_PROJ_MUL) || (sol_state == SOL_PROJ_SUM) || (sol_state == SOL_PROJ_QMUL)
                  || (sol_state == SOL_PROJ_QSUM);

  // Pairs in the order xx, xy, xz, yy, yz, zz
  function pair_active;
    input [3:0] pair;
    input [STATES-1:0] active;
    begin
      case (pair)
        4'd0: pair_active = active[0];
        4'd1: pair_active = active[0] && active[1];
        4'd2: pair_active = active[0] && active[2];
        4'd3: pair_active = active[1];
        4'd4: pair_active = active[1] && active[2];
        default: pair_active = active[2];
      endcase
    end
  endfunction

  // Check the operands in flight: equal in both copies, except the pass-3
  // correction of an inactive state and a product with a zero operand
  always @(*) begin : p_operands
    integer stage;
    for (stage = 0; stage < ADD_LAT; stage = stage + 1) begin
      if (started && add_pipe[stage] && !((sol_state == SOL_POINT) && (add_index[4*stage+:4] < STATES)
                                          && !est_active[add_index[4*stage+:2]])) begin
        assert (add_same[stage]);
      end
    end
    for (stage = 0; stage < MUL_LAT; stage = stage + 1) begin
      if (started && mul_pipe[stage]) begin
        if (mul_same[stage]) assert (mul_zero_gold[stage] == mul_zero_gate[stage]);
        if (sol_state == SOL_TERMS) begin
          assert (mul_same[stage] || (mul_zero_gold[stage] && mul_zero_gate[stage]));
        end else begin
          assert (mul_same[stage]);
        end
        if ((sol_state == SOL_INFO) && !pair_active(mul_index[4*stage+:4], est_kept)) begin
          assert (mul_zero_gold[stage] && mul_zero_gate[stage]);
        end
      end
    end
  end

  // Check the stored operands of the information terms: the point of an
  // active state is equal in both copies, and the information of a pair with
  // a state that is neither active nor held horizontal is zero
  always @(*) begin : p_stored
    integer state;
    integer pair;
    for (state = 0; state < STATES; state = state + 1) begin
      if (started && est_active[state] && (proj_state || (sol_state == SOL_RECIP) || (sol_state == SOL_INFO)
          || (sol_state == SOL_TERMS) || ((sol_state == SOL_POINT) && (state < job_collect)))) begin
        assert (flt_point_gold[state*FLT_W+:FLT_W] == flt_point_gate[state*FLT_W+:FLT_W]);
      end
    end
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      if (started && !pair_active(pair, est_kept)
          && ((sol_state == SOL_TERMS) || ((sol_state == SOL_INFO) && (pair < job_collect)))) begin
        assert (flt_info[pair*FLT_W+:MAG_W] == {MAG_W{1'b0}});
      end
    end
  end

endmodule
