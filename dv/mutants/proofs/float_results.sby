# Float results that the M038 proof shares between the copies

[options]
mode bmc
depth 8

[engines]
smtbmc boolector

[script]
read_slang -I include hem_add_cs.v hem_csa.v hem_fmul.v hem_fnorm.v hem_fadd.v float_results.sv --top float_results
prep -top float_results

[files]
include rtl/include
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_fmul.v
rtl/hem_fnorm.v
rtl/hem_fadd.v
dv/mutants/proofs/float_results.sv
