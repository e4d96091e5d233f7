# M061: an OR in place of the AND of the calibration engine's read valid

[gold]
read_verilog -lib -I rtl/include rtl/hem_add_cs.v rtl/hem_fmul.v rtl/hem_fnorm.v rtl/hem_fadd.v rtl/hem_frecip.v rtl/hem_fconv_in.v rtl/hem_fconv_out.v rtl/hem_ldl.v
read_verilog -I rtl/include rtl/hem_cal_regfile.v rtl/hem_cal_operands.v rtl/hem_cal_scoreboard.v rtl/hem_cal_engine.v
prep -top hem_cal_engine
memory_map
opt_clean

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/plant.py dv/mutants/mutants.tsv M061 rtl/hem_cal_engine.v build/mut/planted/M061/hem_cal_engine.v
read_verilog -lib -I rtl/include rtl/hem_add_cs.v rtl/hem_fmul.v rtl/hem_fnorm.v rtl/hem_fadd.v rtl/hem_frecip.v rtl/hem_fconv_in.v rtl/hem_fconv_out.v rtl/hem_ldl.v
read_verilog -I rtl/include rtl/hem_cal_regfile.v rtl/hem_cal_operands.v rtl/hem_cal_scoreboard.v build/mut/planted/M061/hem_cal_engine.v
prep -top hem_cal_engine
memory_map
opt_clean

# Prove the whole engine in one partition, not one per register bit
[collect hem_cal_engine]
group *

[strategy sat]
use sat
depth 5
