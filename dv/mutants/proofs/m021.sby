# M021: reset value of the product phase in the Cramer stage

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc

[script]
read_verilog -I include hem_add_cs.v hem_csa.v hem_solver_det.v hem_solver_cramer.v
hierarchy -top hem_solver_cramer
proc
flatten
memory_map
opt_clean
rename hem_solver_cramer gold
design -stash gold
exec -expect-return 0 -- python3 plant.py mutants.tsv M021 hem_solver_cramer.v gate/hem_solver_cramer.v
read_verilog -I include hem_add_cs.v hem_csa.v hem_solver_det.v gate/hem_solver_cramer.v
hierarchy -top hem_solver_cramer
proc
flatten
memory_map
opt_clean
rename hem_solver_cramer gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -make_assert -blacklist blacklist.txt gold gate m021_equiv
read_verilog -formal m021_miter.sv
prep -top m021_miter
setundef -zero -init

[file blacklist.txt]
slv_q5_phase
slv_num_phase

[files]
include rtl/include
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_solver_det.v
rtl/hem_solver_cramer.v
dv/mutants/proofs/plant.py
dv/mutants/mutants.tsv
dv/mutants/proofs/m021_miter.sv
