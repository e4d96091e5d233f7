# M029: reset value of the batch mask in the hypothesis controller

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 10

[engines]
smtbmc

[script]
read_verilog -I include hem_hypctl.v
hierarchy -top hem_hypctl
proc
flatten
memory_map
opt_clean
rename hem_hypctl gold
design -stash gold
exec -expect-return 0 -- python3 plant.py mutants.tsv M029 hem_hypctl.v gate/hem_hypctl.v
read_verilog -I include gate/hem_hypctl.v
hierarchy -top hem_hypctl
proc
flatten
memory_map
opt_clean
rename hem_hypctl gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -make_assert -blacklist blacklist.txt gold gate m029_equiv
read_verilog -formal m029_miter.sv
prep -top m029_miter
setundef -zero -init

[file blacklist.txt]
bat_mask
hyp_batch_mask

[files]
include rtl/include
rtl/hem_hypctl.v
dv/mutants/proofs/plant.py
dv/mutants/mutants.tsv
dv/mutants/proofs/m029_miter.sv
