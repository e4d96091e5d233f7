# M016: reset value of the fetch position in the sampler

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 14

[engines]
smtbmc

[script]
read_verilog -I include hem_add_cs.v hem_fifo.v hem_sampler_slot.v hem_sampler.v
hierarchy -top hem_sampler
proc
flatten
memory_map
opt_clean
rename hem_sampler gold
design -stash gold
exec -expect-return 0 -- python3 plant.py mutants.tsv M016 hem_sampler.v gate/hem_sampler.v
read_verilog -I include hem_add_cs.v hem_fifo.v hem_sampler_slot.v gate/hem_sampler.v
hierarchy -top hem_sampler
proc
flatten
memory_map
opt_clean
rename hem_sampler gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -make_assert -blacklist blacklist.txt gold gate m016_equiv
read_verilog -formal m016_miter.sv
prep -top m016_miter
setundef -zero -init

[file blacklist.txt]
smp_fch_pos
smp_fch_last
smp_fm_pos[0]
smp_fm_pos[1]
smp_fm_pos[2]
smp_fm_pos[3]
smp_fm_pos[4]
smp_fm_pos[5]
smp_fm_last[0]
smp_fm_last[1]
smp_fm_last[2]
smp_fm_last[3]
smp_fm_last[4]
smp_fm_last[5]

[files]
include rtl/include
rtl/hem_add_cs.v
rtl/hem_fifo.v
rtl/hem_sampler_slot.v
rtl/hem_sampler.v
dv/mutants/proofs/plant.py
dv/mutants/mutants.tsv
dv/mutants/proofs/m016_miter.sv
