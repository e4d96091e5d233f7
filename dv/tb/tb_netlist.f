// Hronov-EME testbenches around a synthesized netlist, listed ahead of this file, without the bound checkers
+define+HEM_NETLIST
-f rtl/hem_macros.f
+incdir+dv/tb
dv/tb/hem_apb_master.sv
dv/tb/hem_axi_mem.sv
dv/tb/hem_imu_bfm.sv
dv/tb/hem_kf_sink.sv
dv/tb/hem_tb_top.sv
dv/tb/hem_reset_tb.sv
