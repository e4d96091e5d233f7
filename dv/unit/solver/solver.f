+incdir+rtl/include
rtl/hem_fifo.v
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_residual.v
rtl/hem_recip.v
rtl/hem_solver_front.v
rtl/hem_solver_cramer.v
rtl/hem_solver_det.v
rtl/hem_solver_div.v
rtl/hem_solver.v
dv/checkers/hem_fifo_chk.sv
dv/checkers/hem_solver_chk.sv
dv/unit/common/hem_tb_clock.sv
dv/unit/solver/hem_solver_tb.sv
