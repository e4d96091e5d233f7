// Filter program coverage

module hem_cover_kf_program #(
    parameter int PC_W = 12,
    parameter int INST_W = 53,
    parameter string COUNT_FILE = "kf_program.cnt"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              eng_start,
    input logic [       2:0] eng_job,
    input logic              kfe_busy,
    input logic [  PC_W-1:0] kfe_fetch_pc,
    input logic              kfe_inst_valid,
    input logic [INST_W-1:0] kfe_inst,
    input logic              kfe_run,
    input logic              kfe_execute,
    input logic              kfe_advance,
    input logic              kfe_cond_ok
);

  `include "hem_kf_program.vh"

  localparam int JOBS = 8;

  logic        [PC_W-1:0] issue_pc;
  logic        [     2:0] job;
  logic                   issue_known;
  int unsigned            executed    [JOBS] [KFE_PROG_LEN];
  int unsigned            skipped     [JOBS] [KFE_PROG_LEN];
  int unsigned            jobs_started[JOBS];
  logic        [    63:0] signature;

  // Start every count at zero, also under a random start state. The signature
  // of the compiled table lets the merge step refuse counts of another program.
  initial begin
    signature = '0;
    for (int pc = 0; pc < KFE_PROG_LEN; pc++) begin
      signature = {signature[62:0], signature[63]} ^ 64'(hem_kf_fetch(pc));
    end
    for (int index = 0; index < JOBS; index++) begin
      jobs_started[index] = 0;
      for (int pc = 0; pc < KFE_PROG_LEN; pc++) begin
        executed[index][pc] = 0;
        skipped[index][pc]  = 0;
      end
    end
  end

  // Follow the engine's fetch. The instruction register is loaded from the
  // fetch address under the same condition, so issue_pc is its address.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_known <= 1'b0;
    end else if (kfe_busy && (kfe_advance || !kfe_inst_valid)) begin
      issue_known <= kfe_fetch_pc < KFE_PROG_LEN;
    end
  end

  always_ff @(posedge clk) begin
    if (kfe_busy && (kfe_advance || !kfe_inst_valid)) issue_pc <= kfe_fetch_pc;
  end

  // Count jobs, and every instruction decided at issue. A plain always block
  // keeps the counts legal beside their initial values.
  always @(posedge clk) begin
    if (rst_n) begin
      if (eng_start && !kfe_busy) begin
        job <= eng_job;
        jobs_started[eng_job] <= jobs_started[eng_job] + 1;
      end
      if (kfe_run && issue_known) begin
        if (kfe_execute) executed[job][issue_pc] <= executed[job][issue_pc] + 1;
        else if (!kfe_cond_ok) skipped[job][issue_pc] <= skipped[job][issue_pc] + 1;
      end
    end
  end

  // The tracked address must hold the instruction at issue
  a_issue_pc_known :
  assert property (@(posedge clk) disable iff (!rst_n) kfe_run |-> issue_known)
  else $error("hem_cover_kf_program: instruction at issue from an address outside the program in %m");

  a_issue_pc_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      kfe_run && issue_known |-> kfe_inst == hem_kf_fetch(issue_pc))
  else $error("hem_cover_kf_program: tracked address %0d does not hold the instruction at issue in %m", issue_pc);

  // Write the counts into the test's run folder
  final begin
    int fd;
    fd = $fopen(COUNT_FILE, "w");
    if (fd == 0) begin
      $error("hem_cover_kf_program: cannot write %s", COUNT_FILE);
    end else begin
      $fdisplay(fd, "# filter program counts: job pc executed skipped");
      $fdisplay(fd, "program %0d %016h", KFE_PROG_LEN, signature);
      for (int index = 0; index < JOBS; index++) $fdisplay(fd, "jobs %0d %0d", index, jobs_started[index]);
      for (int index = 0; index < JOBS; index++) begin
        for (int pc = 0; pc < KFE_PROG_LEN; pc++) begin
          if (executed[index][pc] != 0 || skipped[index][pc] != 0) begin
            $fdisplay(fd, "%0d %0d %0d %0d", index, pc, executed[index][pc], skipped[index][pc]);
          end
        end
      end
      $fdisplay(fd, "end");
      $fclose(fd);
    end
  end

endmodule

bind hem_kf_engine hem_cover_kf_program #(
    .PC_W  (KFE_PC_W),
    .INST_W(KFE_INST_W)
) u_hem_cover_kf_program (
    .clk           (clk),
    .rst_n         (rst_n),
    .eng_start     (eng_start),
    .eng_job       (eng_job),
    .kfe_busy      (u_engine.fen_busy),
    .kfe_fetch_pc  (u_engine.fen_fetch_pc),
    .kfe_inst_valid(u_engine.fen_inst_valid),
    .kfe_inst      (u_engine.fen_inst),
    .kfe_run       (u_engine.fen_run),
    .kfe_execute   (u_engine.fen_execute),
    .kfe_advance   (u_engine.fen_advance),
    .kfe_cond_ok   (u_engine.fen_cond_ok)
);
