+incdir+rtl/include
rtl/hem_add_cs.v
rtl/hem_fmul.v
rtl/hem_fnorm.v
rtl/hem_fadd.v
rtl/hem_frecip.v
rtl/hem_fconv_in.v
rtl/hem_fconv_out.v
dv/unit/float/hem_float_tb.sv
