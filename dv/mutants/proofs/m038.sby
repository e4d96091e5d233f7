# M038: one more LDL register cleared at start

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_verilog -I include hem_add_cs.v hem_csa.v hem_frecip.v hem_ldl.v
read_verilog -lib -I include hem_fmul.v hem_fadd.v
hierarchy -top hem_ldl
proc
flatten
memory_map
opt_clean
script units.ys
cd hem_ldl
add -input gate_mul_value 41
add -input gate_add_value 41
script probes.ys
cd ..
rename hem_ldl gold
design -stash gold
exec -expect-return 0 -- python3 plant.py mutants.tsv M038 hem_ldl.v gate/hem_ldl.v
read_verilog -I include hem_add_cs.v hem_csa.v hem_frecip.v gate/hem_ldl.v
read_verilog -lib -I include hem_fmul.v hem_fadd.v
hierarchy -top hem_ldl
proc
flatten
memory_map
opt_clean
script units.ys
cd hem_ldl
rename ldl_mul_value gate_mul_value
rename ldl_add_value gate_add_value
add -input ldl_mul_value 41
add -input ldl_add_value 41
script probes.ys
cd ..
rename hem_ldl gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -make_assert -blacklist blacklist.txt gold gate m038_equiv
read_verilog -formal -I include m038_miter.sv
prep -top m038_miter
memory_map
opt_clean
setundef -zero -init

[file units.ys]
delete t:hem_fmul t:hem_fadd
setundef -undriven -expose

[file probes.ys]
rename ldl_reg[30] probe_reg30
rename ldl_operand_a probe_operand_a
rename ldl_operand_b probe_operand_b
expose w:probe_* w:ldl_busy w:ldl_fetch_pc w:ldl_inst w:ldl_inst_valid w:ldl_active w:ldl_pending w:ldl_mul_issue w:ldl_sub_issue

[file blacklist.txt]
probe_reg30
probe_operand_a
probe_operand_b
ldl_value1
ldl_value2
ldl_source[30]
u_recip.in_a
u_recip.rcp_exp_in

[files]
include rtl/include
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_frecip.v
rtl/hem_fmul.v
rtl/hem_fadd.v
rtl/hem_ldl.v
dv/mutants/proofs/plant.py
dv/mutants/mutants.tsv
dv/mutants/proofs/m038_miter.sv
