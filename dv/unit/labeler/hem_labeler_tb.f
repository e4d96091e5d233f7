+incdir+rtl/include
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_residual.v
rtl/hem_labeler_ground.v
rtl/hem_labeler.v
dv/checkers/hem_labeler_chk.sv
dv/unit/common/hem_tb_clock.sv
dv/unit/common/hem_tb_scan.sv
dv/unit/labeler/hem_labeler_tb.sv
