+incdir+rtl/include
rtl/hem_rst_sync.v
rtl/hem_regs_word.v
rtl/hem_regs_count.v
rtl/hem_regs_status.v
rtl/hem_regs_readout.v
rtl/hem_regs_kf.v
rtl/hem_regs_cal.v
rtl/hem_regs_gnd.v
rtl/hem_regs_frame.v
rtl/hem_regs_sensor.v
rtl/hem_regs.v
rtl/hem_frame_ctrl.v
dv/checkers/hem_regs_chk.sv
dv/checkers/hem_frame_ctrl_inv.sv
dv/checkers/hem_frame_ctrl_chk.sv
dv/unit/regs/hem_regs_tb.sv
