// Twist filter engine checker

module hem_kf_engine_chk #(
    parameter int RUN_LIMIT = 200000,
    parameter int OP_W = 4,
    parameter int ADDR_W = 9,
    parameter int REC_W = 512
) (
    input logic                clk,
    input logic                rst_n,
    input logic                eng_start,
    input logic [         2:0] eng_job,
    input logic                eng_busy,
    input logic                eng_done,
    input logic                eng_initialized,
    input logic [        15:0] eng_flags,
    input logic [   REC_W-1:0] eng_rec_words,
    input logic                kfe_rd_valid,
    input logic [    OP_W-1:0] kfe_rd_op,
    input logic [  ADDR_W-1:0] kfe_rd_dst,
    input logic [  ADDR_W-1:0] kfe_rd_a,
    input logic [  ADDR_W-1:0] kfe_rd_b,
    input logic [         4:0] kfe_wb_valid,
    input logic [5*ADDR_W-1:0] kfe_wb_addr,
    input logic                kfe_ldl_run,
    input logic                kfe_recip_start,
    input logic                kfe_recip_ready,
    input logic [        31:0] kfe_flag_busy,
    input logic [         2:0] kfe_conv_busy,
    input logic                kfe_words_busy,
    input logic [         5:0] kfe_acc_pending
);

  `include "hem_kf.vh"
  `include "hem_kf_program.vh"

  localparam int PORTS = 5;
  localparam int WORD_W = 32;

  // Registers in flight, kept apart from the engine's scoreboard: set when an
  // operation that writes a register passes the read stage, cleared by its write-back
  logic [KFE_REG_COUNT-1:0] inflight;
  logic rd_writes;
  logic rd_reads_a;
  logic rd_reads_b;
  int run_cycles;

  assign rd_writes = kfe_rd_valid && (kfe_rd_op == KFE_OP_MUL || kfe_rd_op == KFE_OP_ADD ||
      kfe_rd_op == KFE_OP_RECIP || kfe_rd_op == KFE_OP_COPY || kfe_rd_op == KFE_OP_CIN);
  assign rd_reads_a = kfe_rd_valid && (kfe_rd_op == KFE_OP_MUL || kfe_rd_op == KFE_OP_ADD ||
      kfe_rd_op == KFE_OP_CMP || kfe_rd_op == KFE_OP_RECIP || kfe_rd_op == KFE_OP_COPY ||
      kfe_rd_op == KFE_OP_COUT);
  assign rd_reads_b = kfe_rd_valid && (kfe_rd_op == KFE_OP_MUL || kfe_rd_op == KFE_OP_ADD ||
      kfe_rd_op == KFE_OP_CMP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (kfe_wb_valid[port]) inflight[kfe_wb_addr[port*ADDR_W+:ADDR_W]] <= 1'b0;
      end
      if (rd_writes && kfe_rd_dst < KFE_REG_COUNT) inflight[kfe_rd_dst] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_cycles <= 0;
    else if (!eng_busy) run_cycles <= 0;
    else run_cycles <= run_cycles + 1;
  end

  // One job at a time, and one done per job
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_start |-> !eng_busy)
  else $error("hem_kf_engine_chk: job started while busy in %m");

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) eng_start |=> eng_busy)
  else $error("hem_kf_engine_chk: start did not begin a job in %m");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) eng_done == (!eng_busy && $past(eng_busy)))
  else $error("hem_kf_engine_chk: done is not the end of exactly one job in %m");

  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) run_cycles <= RUN_LIMIT)
  else $error("hem_kf_engine_chk: job longer than %0d cycles in %m", RUN_LIMIT);

  // Operands and destinations are never in flight when read
  a_operand_a :
  assert property (@(posedge clk) disable iff (!rst_n)
        rd_reads_a && kfe_rd_a < KFE_REG_COUNT |-> !inflight[kfe_rd_a])
  else $error("hem_kf_engine_chk: operand a read while in flight in %m");

  a_operand_b :
  assert property (@(posedge clk) disable iff (!rst_n)
        rd_reads_b && kfe_rd_b < KFE_REG_COUNT |-> !inflight[kfe_rd_b])
  else $error("hem_kf_engine_chk: operand b read while in flight in %m");

  a_destination :
  assert property (@(posedge clk) disable iff (!rst_n)
        rd_writes |-> kfe_rd_dst < KFE_REG_COUNT && !inflight[kfe_rd_dst])
  else $error("hem_kf_engine_chk: destination written twice in flight in %m");

  a_solve_results :
  assert property (@(posedge clk) disable iff (!rst_n)
        kfe_ldl_run |-> !(rd_reads_a && kfe_rd_a >= KFE_SRC_LDL_X && kfe_rd_a < KFE_SRC_LDL_P + 15) &&
            !(rd_reads_b && kfe_rd_b >= KFE_SRC_LDL_X && kfe_rd_b < KFE_SRC_LDL_P + 15))
  else $error("hem_kf_engine_chk: solve result read while the solve runs in %m");

  a_solve_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
        kfe_ldl_run |-> !(rd_writes && kfe_rd_dst >= KFE_LDL_A_BASE &&
            kfe_rd_dst < KFE_LDL_A_BASE + KFE_LDL_REGION))
  else $error("hem_kf_engine_chk: solve input written while the solve runs in %m");

  // Every result lands in a register that waits for it, one result a register
  function automatic logic results_expected(input logic [PORTS-1:0] valid,
                                            input logic [PORTS*ADDR_W-1:0] addr,
                                            input logic [KFE_REG_COUNT-1:0] waiting);
    results_expected = 1'b1;
    for (int port = 0; port < PORTS; port++) begin
      if (valid[port] && (addr[port*ADDR_W+:ADDR_W] >= KFE_REG_COUNT ||
                          !waiting[addr[port*ADDR_W+:ADDR_W]]))
        results_expected = 1'b0;
    end
  endfunction

  function automatic logic results_distinct(input logic [PORTS-1:0] valid,
                                            input logic [PORTS*ADDR_W-1:0] addr);
    results_distinct = 1'b1;
    for (int port = 0; port < PORTS; port++) begin
      for (int other = port + 1; other < PORTS; other++) begin
        if (valid[port] && valid[other] && addr[port*ADDR_W+:ADDR_W] == addr[other*ADDR_W+:ADDR_W])
          results_distinct = 1'b0;
      end
    end
  endfunction

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) results_expected(
      kfe_wb_valid, kfe_wb_addr, inflight
  ))
  else $error("hem_kf_engine_chk: result for a register not in flight in %m");

  a_results_differ :
  assert property (@(posedge clk) disable iff (!rst_n) results_distinct(kfe_wb_valid, kfe_wb_addr))
  else $error("hem_kf_engine_chk: two results for one register in %m");

  a_recip_ready :
  assert property (@(posedge clk) disable iff (!rst_n) kfe_recip_start |-> kfe_recip_ready)
  else $error("hem_kf_engine_chk: reciprocal started while busy in %m");

  // A finished job leaves nothing in flight
  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
        eng_done |-> inflight == '0 && !kfe_ldl_run && kfe_flag_busy == '0 && kfe_conv_busy == '0 &&
            !kfe_words_busy && kfe_acc_pending == '0)
  else $error("hem_kf_engine_chk: job ended with work in flight in %m");

  c_solve :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(kfe_ldl_run));

  // Outcome of an update
  logic [2:0] job;
  logic update_done;
  logic applied;
  logic rejected;
  logic init;
  logic [15:0] nis_word;
  logic state_words_zero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job <= 3'd0;
    else if (eng_start) job <= eng_job;
  end

  assign update_done = eng_done && job == KFE_JOB_UPDATE;
  assign applied = eng_flags[KFF_APPLIED];
  assign rejected = eng_flags[KFF_REJECTED];
  assign init = eng_flags[KFF_INIT];
  assign nis_word = eng_rec_words[KFR_BIAS_YN*WORD_W+16+:16];
  assign state_words_zero = eng_rec_words[KFR_BIAS_YN*WORD_W-1:KFR_VX*WORD_W] == '0 &&
      eng_rec_words[KFR_BIAS_YN*WORD_W+:16] == '0 &&
      eng_rec_words[(KFR_COV+5)*WORD_W-1:KFR_COV*WORD_W] == '0;

  a_update_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
        update_done |-> !(applied && rejected) && (!init || applied) &&
            (!eng_flags[KFF_REINIT] || init) && (!eng_flags[KFF_PSEUDO_VZ] || applied || rejected) &&
            (!applied || eng_initialized) && eng_flags[KFF_UNINIT] == !eng_initialized &&
            !eng_flags[KFF_TIMEOUT] && !eng_flags[KFF_LATE])
  else $error("hem_kf_engine_chk: update flags %h do not form one outcome in %m", eng_flags);

  a_update_nis :
  assert property (@(posedge clk) disable iff (!rst_n)
        update_done && nis_word != '0 |-> rejected || (applied && !init))
  else $error("hem_kf_engine_chk: NIS without a gate test in %m");

  a_update_uninit_words :
  assert property (@(posedge clk) disable iff (!rst_n) update_done && !eng_initialized |-> state_words_zero)
  else $error("hem_kf_engine_chk: state words of an uninitialized filter are not zero in %m");

endmodule

bind hem_kf_engine hem_kf_engine_chk #(
    .OP_W  (KFE_OP_W),
    .ADDR_W(KFE_ADDR_W),
    .REC_W (HEM_KF_REC_W)
) u_hem_kf_engine_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .eng_start      (eng_start),
    .eng_job        (eng_job),
    .eng_busy       (eng_busy),
    .eng_done       (eng_done),
    .eng_initialized(eng_initialized),
    .eng_flags      (eng_flags),
    .eng_rec_words  (eng_rec_words),
    .kfe_rd_valid   (u_engine.fen_rd_valid),
    .kfe_rd_op      (u_engine.fen_rd_op),
    .kfe_rd_dst     (u_engine.fen_rd_dst),
    .kfe_rd_a       (u_engine.fen_rd_a),
    .kfe_rd_b       (u_engine.fen_rd_b),
    .kfe_wb_valid   (u_engine.fen_wb_valid),
    .kfe_wb_addr    (u_engine.fen_wb_addr),
    .kfe_ldl_run    (kfe_ldl_run),
    .kfe_recip_start(u_engine.fen_ex_valid && u_engine.fen_ex_op == KFE_OP_RECIP),
    .kfe_recip_ready(u_engine.fen_recip_ready),
    .kfe_flag_busy  (kfe_flag_busy),
    .kfe_conv_busy  (kfe_conv_busy),
    .kfe_words_busy (kfe_words_busy),
    .kfe_acc_pending(kfe_acc_pending)
);
