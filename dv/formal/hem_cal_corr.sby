# Calibration correction at a START and at the end of a step, hem_cal at six sensors, engine cut (every result and its timing free within the hand-over rules, so the rules hold for any estimate), unbounded (k-induction of length 2)
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# hem_cal_state calls a static function from several processes, which read_slang gives one shared driver
read_verilog hem_cal_state.v
read_slang hem_cal_engine_free.sv hem_cal.v hem_cal_prop.sv --top hem_cal_prop
proc
hierarchy -top hem_cal_prop
flatten
# Tie the proof's stage wires to the stage registers of hem_cal_state
connect -set g_corr.st_valid_s1 u_dut.u_state.cal_valid_s1
connect -set g_corr.st_valid_s2 u_dut.u_state.cal_valid_s2
connect -set g_corr.st_valid_s3 u_dut.u_state.cal_valid_s3
connect -set g_corr.st_valid_s4 u_dut.u_state.cal_valid_s4
connect -set g_corr.st_sensor_s1 u_dut.u_state.cal_sensor_s1
connect -set g_corr.st_sensor_s2 u_dut.u_state.cal_sensor_s2
connect -set g_corr.st_sensor_s3 u_dut.u_state.cal_sensor_s3
connect -set g_corr.st_sensor_s4 u_dut.u_state.cal_sensor_s4
connect -set g_corr.st_corr_s2 u_dut.u_state.cal_corr_s2
connect -set g_corr.st_target_s2 u_dut.u_state.cal_target_s2
connect -set g_corr.st_move_s2 u_dut.u_state.cal_move_s2
connect -set g_corr.st_flags_s2 u_dut.u_state.cal_flags_s2
connect -set g_corr.st_corr_s3 u_dut.u_state.cal_corr_s3
connect -set g_corr.st_sum_s3 u_dut.u_state.cal_sum_s3
connect -set g_corr.st_flags_s3 u_dut.u_state.cal_flags_s3
connect -set g_corr.st_corr_s4 u_dut.u_state.cal_corr_s4
connect -set g_corr.st_flags_s4 u_dut.u_state.cal_flags_s4
# Give every free engine result one driver before any pass reads it as undefined
setundef -undriven -anyseq
prep -top hem_cal_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_regmap.vh
rtl/include/hem_cal.vh
rtl/hem_cal_state.v
rtl/hem_cal.v
dv/formal/hem_cal_engine_free.sv
dv/formal/hem_cal_prop.sv
