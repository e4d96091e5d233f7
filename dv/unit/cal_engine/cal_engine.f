+incdir+rtl/include
rtl/hem_add_cs.v
rtl/hem_fmul.v
rtl/hem_fnorm.v
rtl/hem_fadd.v
rtl/hem_frecip.v
rtl/hem_fconv_in.v
rtl/hem_fconv_out.v
rtl/hem_ldl.v
rtl/hem_float_regfile.v
rtl/hem_float_scoreboard.v
rtl/hem_float_engine.v
rtl/hem_cal_operands.v
rtl/hem_cal_engine.v
dv/checkers/hem_ldl_chk.sv
dv/checkers/hem_cal_engine_chk.sv
dv/unit/cal_engine/hem_cal_engine_tb.sv
