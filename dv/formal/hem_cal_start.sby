# Mount-matrix start never while a calibration step runs or can start, frame controller with hem_cal, engine cut (every result and its timing free within the hand-over rules, and no result reaches cal_busy), unbounded (k-induction of length 2)
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# hem_cal_state calls a static function from several processes, which read_slang gives one shared driver
read_verilog hem_cal_state.v
read_slang hem_frame_ctrl.v hem_frame_ctrl_inv.sv hem_frame_ctrl_prop.sv hem_cal_engine_free.sv hem_cal.v hem_cal_prop.sv hem_cal_start_prop.sv --top hem_cal_start_prop
proc
# Give every free engine result one driver before any pass reads it as undefined
setundef -undriven -anyseq
prep -top hem_cal_start_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/include/hem_regmap.vh
rtl/include/hem_cal.vh
rtl/include/hem_ground.vh
rtl/hem_frame_ctrl.v
rtl/hem_cal_state.v
rtl/hem_cal.v
dv/checkers/hem_frame_ctrl_inv.sv
dv/formal/hem_frame_ctrl_prop.sv
dv/formal/hem_cal_engine_free.sv
dv/formal/hem_cal_prop.sv
dv/checkers/hem_cal_moved.svh
dv/formal/hem_cal_start_prop.sv
