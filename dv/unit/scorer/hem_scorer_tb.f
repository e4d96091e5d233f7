+incdir+rtl/include
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_residual.v
rtl/hem_scorer.v
dv/checkers/hem_scorer_chk.sv
dv/unit/common/hem_tb_clock.sv
dv/unit/common/hem_tb_scan.sv
dv/unit/scorer/hem_scorer_tb.sv
