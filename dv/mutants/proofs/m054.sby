# M054: reset value of the stage-2 limit test of the calibration correction

[options]
mode prove
depth 8

[engines]
smtbmc

[script]
read_verilog -I include hem_cal_state.v
hierarchy -top hem_cal_state
proc
flatten
memory_map
opt_clean
rename hem_cal_state gold
design -stash gold
exec -expect-return 0 -- python3 plant.py mutants.tsv M054 hem_cal_state.v gate/hem_cal_state.v
read_verilog -I include gate/hem_cal_state.v
hierarchy -top hem_cal_state
proc
flatten
memory_map
opt_clean
rename hem_cal_state gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -make_assert -blacklist blacklist.txt gold gate m054_equiv
read_verilog -formal m054_miter.sv
prep -top m054_miter
setundef -zero -init

[file blacklist.txt]
cal_beyond_s2

[files]
include rtl/include
rtl/hem_cal_state.v
dv/mutants/proofs/plant.py
dv/mutants/mutants.tsv
dv/mutants/proofs/m054_miter.sv
