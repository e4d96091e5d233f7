// Calibration program coverage

module hem_cover_cal_program #(
    parameter int PC_W = 12,
    parameter int INST_W = 52,
    parameter string COUNT_FILE = "cal_program.cnt"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              eng_start,
    input logic              eng_gnd_frame,
    input logic              cle_busy,
    input logic [  PC_W-1:0] cle_fetch_pc,
    input logic              cle_inst_valid,
    input logic [INST_W-1:0] cle_inst,
    input logic              cle_run,
    input logic              cle_execute,
    input logic              cle_advance,
    input logic              cle_cond_ok
);

  `include "hem_cal_program.vh"
  `include "hem_ground_program.vh"

  logic        [PC_W-1:0] at_pc;
  logic                   at_known;
  logic                   at_ground;
  int unsigned            taken      [CLE_PROG_LEN];
  int unsigned            passed     [CLE_PROG_LEN];
  int unsigned            steps;
  logic        [    63:0] table_sign;

  // Zero the counts and sign the compiled table, so that a report never merges two programs
  initial begin
    table_sign = '0;
    steps      = 0;
    for (int pc = 0; pc < CLE_PROG_LEN; pc++) begin
      table_sign = {table_sign[62:0], table_sign[63]} ^ 64'(hem_cal_fetch(pc));
      taken[pc]  = 0;
      passed[pc] = 0;
    end
  end

  // Track the address of the instruction register from the fetch. The ground tables lie above
  // GRP_PC_BASE and are not counted here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_known  <= 1'b0;
      at_ground <= 1'b0;
    end else if (cle_busy && (cle_advance || !cle_inst_valid)) begin
      at_known  <= cle_fetch_pc < CLE_PROG_LEN;
      at_ground <= cle_fetch_pc >= GRP_PC_BASE;
    end
  end

  always_ff @(posedge clk) begin
    if (cle_busy && (cle_advance || !cle_inst_valid)) at_pc <= cle_fetch_pc;
  end

  // Count steps and every instruction decided at issue
  always @(posedge clk) begin
    if (rst_n) begin
      if (eng_start && !eng_gnd_frame && !cle_busy) steps <= steps + 1;
      if (cle_run && at_known && cle_execute) taken[at_pc] <= taken[at_pc] + 1;
      if (cle_run && at_known && !cle_execute && !cle_cond_ok) passed[at_pc] <= passed[at_pc] + 1;
    end
  end

  a_cal_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) cle_run |-> at_known || at_ground)
  else $error("hem_cover_cal_program: issue from an address outside the program in %m");

  a_cal_issue_matches :
  assert property (@(posedge clk) disable iff (!rst_n) cle_run && at_known |-> cle_inst == hem_cal_fetch(
      at_pc
  ))
  else
    $error(
        "hem_cover_cal_program: address %0d does not hold the instruction at issue in %m", at_pc
    );

  // Write the counts into the run folder
  final begin
    int fd;
    fd = $fopen(COUNT_FILE, "w");
    if (fd == 0) begin
      $error("hem_cover_cal_program: cannot write %s", COUNT_FILE);
    end else begin
      $fdisplay(fd, "# calibration program counts: pc executed skipped");
      $fdisplay(fd, "program %0d %016h", CLE_PROG_LEN, table_sign);
      $fdisplay(fd, "steps %0d", steps);
      for (int pc = 0; pc < CLE_PROG_LEN; pc++) begin
        if (taken[pc] != 0 || passed[pc] != 0)
          $fdisplay(fd, "%0d %0d %0d", pc, taken[pc], passed[pc]);
      end
      $fdisplay(fd, "end");
      $fclose(fd);
    end
  end

endmodule

bind hem_cal_engine hem_cover_cal_program #(
    .PC_W  (GRP_PC_W),
    .INST_W(CLE_INST_W)
) u_hem_cover_cal_program (
    .clk           (clk),
    .rst_n         (rst_n),
    .eng_start     (eng_start),
    .eng_gnd_frame (eng_gnd_frame),
    .cle_busy      (u_engine.fen_busy),
    .cle_fetch_pc  (u_engine.fen_fetch_pc),
    .cle_inst_valid(u_engine.fen_inst_valid),
    .cle_inst      (u_engine.fen_inst),
    .cle_run       (u_engine.fen_run),
    .cle_execute   (u_engine.fen_execute),
    .cle_advance   (u_engine.fen_advance),
    .cle_cond_ok   (u_engine.fen_cond_ok)
);
