// Hronov-EME top-level testbench
-f rtl/hem_top.f
-f rtl/hem_macros.f
-f dv/checkers/checkers.f
+incdir+dv/tb
dv/tb/hem_apb_master.sv
dv/tb/hem_axi_mem.sv
dv/tb/hem_imu_bfm.sv
dv/tb/hem_kf_sink.sv
dv/tb/hem_tb_top.sv
