# M033: default adder operand of the refiner solve set to all ones

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_verilog -I include hem_refiner_solve.v
read_verilog -lib -I include hem_refiner_div.v hem_fconv_in.v hem_fconv_out.v hem_fmul.v hem_fadd.v hem_frecip.v hem_ldl.v
hierarchy -top hem_refiner_solve
proc
flatten
memory_map
opt_clean
script units.ys
cd hem_refiner_solve
add -input gate_mul_out_value 41
add -input gate_add_out_value 41
script probes.ys
cd ..
rename hem_refiner_solve gold
design -stash gold
exec -expect-return 0 -- python3 plant.py mutants.tsv M033 hem_refiner_solve.v gate/hem_refiner_solve.v
read_verilog -I include gate/hem_refiner_solve.v
read_verilog -lib -I include hem_refiner_div.v hem_fconv_in.v hem_fconv_out.v hem_fmul.v hem_fadd.v hem_frecip.v hem_ldl.v
hierarchy -top hem_refiner_solve
proc
flatten
memory_map
opt_clean
script units.ys
cd hem_refiner_solve
rename mul_out_value gate_mul_out_value
rename add_out_value gate_add_out_value
add -input mul_out_value 41
add -input add_out_value 41
script probes.ys
cd ..
rename hem_refiner_solve gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -make_assert -blacklist blacklist.txt gold gate m033_equiv
read_verilog -formal -I include m033_miter.sv
prep -top m033_miter
memory_map
opt_clean
setundef -zero -init

[file units.ys]
delete t:hem_refiner_div t:hem_fconv_in t:hem_fconv_out t:hem_fmul t:hem_fadd t:hem_frecip t:hem_ldl
setundef -undriven -expose

[file probes.ys]
expose w:sol_state w:job_issue w:job_collect w:est_active w:flt_info w:flt_point w:mul_a w:mul_b w:add_b w:cvi_valid w:cvo_valid w:mul_valid w:add_valid

[file blacklist.txt]
add_b
mul_b
flt_point

[files]
include rtl/include
rtl/hem_refiner_solve.v
rtl/hem_refiner_div.v
rtl/hem_fconv_in.v
rtl/hem_fconv_out.v
rtl/hem_fmul.v
rtl/hem_fadd.v
rtl/hem_frecip.v
rtl/hem_ldl.v
dv/mutants/proofs/plant.py
dv/mutants/mutants.tsv
dv/mutants/proofs/m033_miter.sv
