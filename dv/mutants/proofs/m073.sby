# M073: reset value of the float engine's failed set, never read by the filter's program

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 add_props.py hem_float_engine.v m073_flag_reads.vh props/hem_float_engine.v
read_verilog -lib -I include hem_float_regfile.v hem_float_scoreboard.v hem_kf_operands.v hem_kf_words.v
read_verilog -lib -I include hem_fmul.v hem_fadd.v hem_frecip.v hem_fconv_in.v hem_fconv_out.v hem_ldl.v
read_verilog -formal -I include -DM073_FIRST=42 -DM073_COUNT=5 props/hem_float_engine.v
read_verilog -I include hem_kf_engine.v
hierarchy -top hem_kf_engine
proc
flatten
memory_map
opt_clean
expose t:hem_float_regfile t:hem_float_scoreboard t:hem_kf_operands t:hem_kf_words %ci1 w:* %i i:* %d
expose t:hem_fmul t:hem_fadd t:hem_frecip t:hem_fconv_in t:hem_fconv_out t:hem_ldl %ci1 w:* %i i:* %d
delete t:hem_float_regfile t:hem_float_scoreboard t:hem_kf_operands t:hem_kf_words
delete t:hem_fmul t:hem_fadd t:hem_frecip t:hem_fconv_in t:hem_fconv_out t:hem_ldl
setundef -undriven -expose
opt_clean
prep -top hem_kf_engine

[files]
include rtl/include
rtl/hem_kf_engine.v
rtl/hem_float_engine.v
rtl/hem_float_regfile.v
rtl/hem_float_scoreboard.v
rtl/hem_kf_operands.v
rtl/hem_kf_words.v
rtl/hem_fmul.v
rtl/hem_fadd.v
rtl/hem_frecip.v
rtl/hem_fconv_in.v
rtl/hem_fconv_out.v
rtl/hem_ldl.v
dv/mutants/proofs/add_props.py
dv/mutants/proofs/m073_flag_reads.vh
