// Calibration engine checker

module hem_cal_engine_chk #(
    parameter int STEP_LIMIT = 4000,
    parameter int GROUND_STEP_LIMIT = 5000,
    parameter int ADDR_W = 9,
    parameter int REGION_BASE = 72,
    parameter int REGION_WORDS = 9,
    parameter int LDL_SOURCE_LOW = 438,
    parameter int LDL_SOURCE_HIGH = 447
) (
    input logic                clk,
    input logic                rst_n,
    input logic                eng_start,
    input logic                eng_clear_valid,
    input logic [         2:0] eng_sensor_count,
    input logic                eng_busy,
    input logic                eng_done,
    input logic                eng_gjob_start,
    input logic                eng_gjob_done,
    input logic                eng_gnd_frame,
    input logic                eng_res_valid,
    input logic [         2:0] eng_res_sensor,
    input logic                eng_res_updated,
    input logic                eng_res_gated,
    input logic                eng_res_gnd_updated,
    input logic                eng_res_prior_ref,
    input logic [         2:0] eng_res_observed,
    input logic [         2:0] eng_res_beyond,
    input logic                cle_issue_write,
    input logic                cle_rd_reads,
    input logic [  ADDR_W-1:0] cle_rd_a,
    input logic [  ADDR_W-1:0] cle_rd_b,
    input logic [         4:0] cle_wb_valid,
    input logic [5*ADDR_W-1:0] cle_wb_addr,
    input logic                cle_ldl_run,
    input logic                cle_ldl_region
);

  localparam int PORTS = 5;

  int step_cycles;
  logic [3:0] results;
  int in_flight;
  logic step;
  logic job;
  logic ground_step;

  // A step from its start to its done, a ground job from its start to its done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= 1'b0;
      job <= 1'b0;
      ground_step <= 1'b0;
    end else begin
      if (eng_start) begin
        step <= 1'b1;
        ground_step <= eng_gnd_frame;
      end else if (eng_done) begin
        step <= 1'b0;
      end
      if (eng_gjob_start) job <= 1'b1;
      else if (eng_gjob_done) job <= 1'b0;
    end
  end

  // Cycles of the step and results given so far
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_cycles <= 0;
      results <= '0;
    end else begin
      step_cycles <= eng_busy && step ? step_cycles + 1 : 0;
      if (eng_start && !eng_busy) results <= '0;
      else if (eng_res_valid) results <= results + 1'b1;
    end
  end

  // Issued float results not yet written back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= 0;
    else in_flight <= in_flight + int'(cle_issue_write) - $countones(cle_wb_valid);
  end

  function automatic logic in_region(input logic [ADDR_W-1:0] addr, input logic region);
    int low;
    low = REGION_BASE + (region ? REGION_WORDS : 0);
    in_region = addr >= low && addr < low + REGION_WORDS;
  endfunction

  function automatic logic region_written(input logic [PORTS-1:0] valid, input logic [PORTS*ADDR_W-1:0] addr,
                                          input logic region);
    region_written = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      if (valid[port] && in_region(addr[port*ADDR_W+:ADDR_W], region)) region_written = 1'b1;
    end
  endfunction

  // One step at a time, within the specification's cycle limit
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_start |-> !eng_busy)
  else $error("hem_cal_engine_chk: step started while busy in %m");

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_clear_valid |-> !eng_busy)
  else $error("hem_cal_engine_chk: clear while a step runs in %m");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) eng_done == (!eng_busy && $past(eng_busy) && step))
  else $error("hem_cal_engine_chk: done is not the end of exactly one step in %m");

  a_step_limit :
  assert property (@(posedge clk) disable iff (!rst_n) step_cycles < (ground_step ? GROUND_STEP_LIMIT : STEP_LIMIT))
  else $error("hem_cal_engine_chk: step longer than its cycle limit in %m");

  // A ground job and a step are never in the engine together
  a_job_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_gjob_start |-> !eng_busy && !step && !job)
  else $error("hem_cal_engine_chk: ground job started while the engine is busy in %m");

  a_step_no_job :
  assert property (@(posedge clk) disable iff (!rst_n) eng_start |-> !job)
  else $error("hem_cal_engine_chk: step started while a ground job runs in %m");

  a_job_busy :
  assert property (@(posedge clk) disable iff (!rst_n) job && !eng_gjob_done |-> !step)
  else $error("hem_cal_engine_chk: ground job and step in the engine together in %m");

  // Every issued result is written back once, before the step ends
  a_write_back_issued :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(cle_wb_valid) <= in_flight)
  else
    $error(
        "hem_cal_engine_chk: %0d write-backs with %0d results in flight in %m",
        $sampled($countones(cle_wb_valid)),
        $sampled(in_flight)
    );

  a_write_back_done :
  assert property (@(posedge clk) disable iff (!rst_n) eng_done |-> in_flight == 0)
  else $error("hem_cal_engine_chk: step ended with %0d results in flight in %m", $sampled(in_flight));

  // One result per configured sensor, in ascending order
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_res_valid |-> eng_busy && eng_res_sensor == results[2:0] && results < eng_sensor_count)
  else $error("hem_cal_engine_chk: result of sensor %0d out of order in %m", eng_res_sensor);

  a_result_count :
  assert property (@(posedge clk) disable iff (!rst_n) eng_done |-> results == eng_sensor_count)
  else $error("hem_cal_engine_chk: %0d results for %0d sensors in %m", results, eng_sensor_count);

  // A result is one outcome, but ground rows can update a sensor whose velocity rows were gated
  a_result_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_res_valid |-> !(eng_res_updated && eng_res_gated && !eng_res_gnd_updated) &&
          (!eng_res_prior_ref || eng_res_updated || eng_res_gated) &&
          (eng_res_updated || (eng_res_observed == '0 && eng_res_beyond == '0)) &&
          (eng_res_beyond & ~eng_res_observed) == '0)
  else $error("hem_cal_engine_chk: result flags do not form one outcome in %m");

  // The running solve keeps its inputs and is read only when done
  a_solve_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) cle_ldl_run |-> !region_written(
      cle_wb_valid, cle_wb_addr, cle_ldl_region
  ))
  else $error("hem_cal_engine_chk: solve input written while the solve runs in %m");

  a_solve_results :
  assert property (@(posedge clk) disable iff (!rst_n)
      cle_ldl_run && cle_rd_reads |-> !(cle_rd_a >= LDL_SOURCE_LOW && cle_rd_a < LDL_SOURCE_HIGH) &&
          !(cle_rd_b >= LDL_SOURCE_LOW && cle_rd_b < LDL_SOURCE_HIGH))
  else $error("hem_cal_engine_chk: solve result read while the solve runs in %m");

  c_solve_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) cle_ldl_run && region_written(
      cle_wb_valid, cle_wb_addr, !cle_ldl_region
  ));

endmodule

bind hem_cal_engine hem_cal_engine_chk #(
    .ADDR_W         (CLE_ADDR_W),
    .REGION_BASE    (CLE_REGION_BASE),
    .REGION_WORDS   (CLE_REGION_WORDS),
    .LDL_SOURCE_LOW (CLE_SRC_LDL_X),
    .LDL_SOURCE_HIGH(CLE_SRC_CONST)
) u_hem_cal_engine_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .eng_start        (eng_start),
    .eng_clear_valid  (eng_clear_valid),
    .eng_sensor_count (eng_sensor_count),
    .eng_busy         (eng_busy),
    .eng_done         (eng_done),
    .eng_gjob_start   (eng_gjob_start),
    .eng_gjob_done    (eng_gjob_done),
    .eng_gnd_frame    (eng_gnd_frame),
    .eng_res_valid    (eng_res_valid),
    .eng_res_sensor   (eng_res_sensor),
    .eng_res_updated  (eng_res_updated),
    .eng_res_gated    (eng_res_gated),
    .eng_res_gnd_updated(eng_res_gnd_updated),
    .eng_res_prior_ref(eng_res_prior_ref),
    .eng_res_observed (eng_res_observed),
    .eng_res_beyond   (eng_res_beyond),
    .cle_issue_write  (u_engine.fen_execute && u_engine.fen_writes),
    .cle_rd_reads     (u_engine.fen_rd_valid && u_engine.fen_rd_op != CLE_OP_CIN),
    .cle_rd_a         (u_engine.fen_rd_a),
    .cle_rd_b         (u_engine.fen_rd_b),
    .cle_wb_valid     (u_engine.fen_wb_valid),
    .cle_wb_addr      (u_engine.fen_wb_addr),
    .cle_ldl_run      (u_engine.fen_ldl_run),
    .cle_ldl_region   (u_engine.fen_ldl_region)
);
