# Stage registers of hem_cal_state for the correction proofs
connect -set g_corr.st_valid_s1 u_dut.u_state.cal_valid_s1
connect -set g_corr.st_valid_s2 u_dut.u_state.cal_valid_s2
connect -set g_corr.st_valid_s3 u_dut.u_state.cal_valid_s3
connect -set g_corr.st_valid_s4 u_dut.u_state.cal_valid_s4
connect -set g_corr.st_sensor_s1 u_dut.u_state.cal_sensor_s1
connect -set g_corr.st_sensor_s2 u_dut.u_state.cal_sensor_s2
connect -set g_corr.st_sensor_s3 u_dut.u_state.cal_sensor_s3
connect -set g_corr.st_sensor_s4 u_dut.u_state.cal_sensor_s4
connect -set g_corr.st_target_s1 u_dut.u_state.cal_target_s1
connect -set g_corr.st_observed_s1 u_dut.u_state.cal_observed_s1
connect -set g_corr.st_updated_s1 u_dut.u_state.cal_updated_s1
connect -set g_corr.st_corr_s2 u_dut.u_state.cal_corr_s2
connect -set g_corr.st_target_s2 u_dut.u_state.cal_target_s2
connect -set g_corr.st_move_s2 u_dut.u_state.cal_move_s2
connect -set g_corr.st_flags_s2 u_dut.u_state.cal_flags_s2
connect -set g_corr.st_corr_s3 u_dut.u_state.cal_corr_s3
connect -set g_corr.st_sum_s3 u_dut.u_state.cal_sum_s3
connect -set g_corr.st_flags_s3 u_dut.u_state.cal_flags_s3
connect -set g_corr.st_corr_s4 u_dut.u_state.cal_corr_s4
connect -set g_corr.st_flags_s4 u_dut.u_state.cal_flags_s4
