+incdir+rtl/include
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_residual.v
dv/unit/common/hem_tb_clock.sv
dv/unit/scorer/hem_residual_tb.sv
