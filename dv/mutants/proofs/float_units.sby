# Float unit facts that the M038 proof takes as given

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -I include hem_add_cs.v hem_csa.v hem_fmul.v hem_fnorm.v hem_fadd.v hem_fconv_in.v hem_fconv_out.v float_units.sv --top float_units
prep -top float_units

[files]
include rtl/include
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_fmul.v
rtl/hem_fadd.v
rtl/hem_fnorm.v
rtl/hem_fconv_in.v
rtl/hem_fconv_out.v
dv/mutants/proofs/float_units.sv
