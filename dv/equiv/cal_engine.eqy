# Calibration engine against release 1.2, after it moved onto the shared float engine

[gold]
read_verilog -lib -I build/equiv-release/base/rtl/include build/equiv-release/base/rtl/hem_fmul.v build/equiv-release/base/rtl/hem_fadd.v build/equiv-release/base/rtl/hem_frecip.v build/equiv-release/base/rtl/hem_fconv_in.v build/equiv-release/base/rtl/hem_fconv_out.v build/equiv-release/base/rtl/hem_ldl.v build/equiv-release/base/rtl/hem_cal_operands.v
read_verilog -I build/equiv-release/base/rtl/include build/equiv-release/base/rtl/hem_cal_scoreboard.v build/equiv-release/base/rtl/hem_cal_regfile.v build/equiv-release/base/rtl/hem_cal_engine.v
prep -top hem_cal_engine
flatten
memory_map
cd hem_cal_engine
script dv/equiv/hide.ys
cd ..
opt_clean

[gate]
read_verilog -lib -I rtl/include rtl/hem_fmul.v rtl/hem_fadd.v rtl/hem_frecip.v rtl/hem_fconv_in.v rtl/hem_fconv_out.v rtl/hem_ldl.v rtl/hem_cal_operands.v
read_verilog -I rtl/include rtl/hem_float_scoreboard.v rtl/hem_float_regfile.v rtl/hem_float_engine.v rtl/hem_cal_engine.v
prep -top hem_cal_engine
flatten
memory_map
cd hem_cal_engine
rename u_engine.u_fmul u_fmul
rename u_engine.u_fadd u_fadd
rename u_engine.u_frecip u_frecip
rename u_engine.u_fconv_in u_fconv_in
rename u_engine.u_fconv_out u_fconv_out
rename u_engine.u_ldl u_ldl
script dv/equiv/hide.ys
cd ..
opt_clean

# Same name first, then the engine's new prefixes
[match hem_cal_engine]
# Read straight from the solver in the release, from the engine output now
gold-nomatch cle_ldl_failed
final-gold-match *
gold-match /cle_(.*)/ u_engine.fen_\1
gold-match /u_scoreboard\.cls_(.*)/ u_engine.u_scoreboard.fsb_\1
gold-match /u_regfile\.g_word\[(\d+)\]\.clr_value/ u_engine.u_regfile.g_word[\1].frf_value

[strategy sat]
use sat
depth 5
