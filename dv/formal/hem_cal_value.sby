# Exact calibration correction after a step, hem_cal at six sensors with one freely chosen sensor followed (all sensors share the logic), engine cut (every result and its timing free within the hand-over rules), unbounded (k-induction of length 2)
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# hem_cal_state calls a static function from several processes, which read_slang gives one shared driver
read_verilog hem_cal_state.v
read_slang hem_cal_engine_free.sv hem_cal.v hem_cal_prop.sv --top hem_cal_prop -G EXACT=1
proc
hierarchy -top hem_cal_prop
flatten
# Tie the proof's stage wires to the stage registers of hem_cal_state
script hem_cal_stages.ys
# Give every free engine result one driver before any pass reads it as undefined
setundef -undriven -anyseq
prep -top hem_cal_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_regmap.vh
rtl/include/hem_cal.vh
rtl/include/hem_ground.vh
rtl/hem_cal_state.v
rtl/hem_cal.v
dv/formal/hem_cal_engine_free.sv
dv/formal/hem_cal_prop.sv
dv/checkers/hem_cal_moved.svh
dv/formal/hem_cal_stages.ys
