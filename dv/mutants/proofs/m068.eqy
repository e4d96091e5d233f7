# M068: wider zero padding above the calibration engine's solve matrix

[gold]
read_verilog -lib -I rtl/include rtl/hem_cal_operands.v rtl/hem_float_engine.v
read_verilog -I rtl/include rtl/hem_cal_engine.v
prep -top hem_cal_engine
memory_map
opt_clean

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/plant.py dv/mutants/mutants.tsv M068 rtl/hem_cal_engine.v build/mut/planted/M068/hem_cal_engine.v
read_verilog -lib -I rtl/include rtl/hem_cal_operands.v rtl/hem_float_engine.v
read_verilog -I rtl/include build/mut/planted/M068/hem_cal_engine.v
prep -top hem_cal_engine
memory_map
opt_clean

# One partition per wide signal, not one per bit
[collect hem_cal_engine]
group cle_high*
group cle_ldl_matrix*
group cle_ldl_rhs*
group cle_ldl_inputs*
group cle_region_words*

# The program table grew with the ground jobs, and a SAT unrolling of the fetch runs out of
# memory, so that one partition is proved by abc pdr instead
[strategy sat]
use sat
depth 5
noapply hem_cal_engine.cle_fetch_inst

[strategy fetch]
use sby
depth 2
engine abc pdr
apply hem_cal_engine.cle_fetch_inst
