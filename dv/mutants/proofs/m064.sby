# M064: reset value of the captured CAL_VAR_THR in the calibration unit, the engine cut out

[tasks]
prove: default
bmc

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc

[script]
script gold.ys
rename hem_cal gold
design -stash gold
exec -expect-return 0 -- python3 plant.py mutants.tsv M064 hem_cal.v gate/hem_cal.v
script gate.ys
rename hem_cal gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -make_assert -blacklist blacklist.txt gold gate cal_setting_equiv
read_verilog -formal -DSETTING_GOLD=cal_cfg_var_thr_gold -DSETTING_GATE=cal_cfg_var_thr_gate -DSETTING_W=24 cal_setting_miter.sv
prep -top cal_setting_miter
setundef -zero -init

[file gold.ys]
read_verilog -lib -I include hem_cal_engine.v
read_verilog -I include hem_cal_state.v hem_cal.v
script cut.ys

[file gate.ys]
read_verilog -lib -I include hem_cal_engine.v
read_verilog -I include hem_cal_state.v gate/hem_cal.v
script cut.ys

[file cut.ys]
hierarchy -top hem_cal
proc
flatten
memory_map
opt_clean
expose t:hem_cal_engine %ci1 w:* %i i:* %d
delete t:hem_cal_engine
expose w:cal_cfg_en w:cal_state
setundef -undriven -expose
opt_clean

[file blacklist.txt]
cal_cfg_var_thr

[files]
include rtl/include
rtl/hem_cal_engine.v
rtl/hem_cal_state.v
rtl/hem_cal.v
dv/mutants/proofs/plant.py
dv/mutants/mutants.tsv
dv/mutants/proofs/cal_setting_miter.sv
