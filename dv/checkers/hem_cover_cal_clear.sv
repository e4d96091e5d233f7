// Calibration clear cover points

module hem_cover_cal_clear #(
    parameter int S = 6
) (
    input logic            clk,
    input logic            rst_n,
    input logic            frm_commit,
    input logic [S*16-1:0] reg_mount_yaw,
    input logic [S*16-1:0] reg_mount_pitch,
    input logic [S*16-1:0] reg_mount_roll,
    input logic [   S-1:0] reg_cal_clear
);

  logic            commit_q;
  logic [S*48-1:0] mount_q;
  logic [S*48-1:0] mount;
  logic [   S-1:0] moved;

  assign mount = {reg_mount_roll, reg_mount_pitch, reg_mount_yaw};

  // Keep the active angles of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      mount_q  <= '0;
    end else begin
      commit_q <= frm_commit;
      mount_q  <= mount;
    end
  end

  for (genvar s = 0; s < S; s++) begin : g_sensor
    assign moved[s] = mount[s*16+:16] != mount_q[s*16+:16]
        || mount[(S+s)*16+:16] != mount_q[(S+s)*16+:16]
        || mount[(2*S+s)*16+:16] != mount_q[(2*S+s)*16+:16];
  end

  // A START's clear, by a changed mount angle or by CAL_CLEAR alone
  c_cal_clear_by_mount :
  cover property (@(posedge clk) disable iff (!rst_n) commit_q && |(reg_cal_clear & moved));
  c_cal_clear_by_bit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_q && |(reg_cal_clear & ~moved));

endmodule

bind hem_top hem_cover_cal_clear u_hem_cover_cal_clear (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .frm_commit     (frm_commit),
    .reg_mount_yaw  (reg_mount_yaw),
    .reg_mount_pitch(reg_mount_pitch),
    .reg_mount_roll (reg_mount_roll),
    .reg_cal_clear  (reg_cal_clear)
);
