+incdir+rtl/include
rtl/hem_add_cs.v
rtl/hem_fmul.v
rtl/hem_fnorm.v
rtl/hem_fadd.v
rtl/hem_frecip.v
rtl/hem_ldl.v
dv/checkers/hem_ldl_chk.sv
dv/unit/ldl/hem_ldl_tb.sv
