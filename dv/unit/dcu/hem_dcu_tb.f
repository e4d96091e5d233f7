+incdir+rtl/include
rtl/hem_add_cs.v
rtl/hem_cordic.v
rtl/hem_mount.v
rtl/hem_dcu.v
dv/checkers/hem_dcu_chk.sv
dv/unit/common/hem_tb_clock.sv
dv/unit/dcu/hem_dcu_tb.sv
