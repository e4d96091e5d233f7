+incdir+rtl/include
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_residual.v
rtl/hem_fmul.v
rtl/hem_fnorm.v
rtl/hem_fadd.v
rtl/hem_frecip.v
rtl/hem_fconv_in.v
rtl/hem_fconv_out.v
rtl/hem_ldl.v
rtl/hem_refiner_div.v
rtl/hem_refiner_sum.v
rtl/hem_refiner_lane.v
rtl/hem_refiner_solve.v
rtl/hem_refiner.v
dv/checkers/hem_refiner_chk.sv
dv/unit/refiner/hem_refiner_tb.sv
