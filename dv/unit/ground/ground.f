+incdir+rtl/include
rtl/hem_ground.v
dv/unit/common/hem_tb_clock.sv
dv/unit/ground/hem_ground_tb.sv
