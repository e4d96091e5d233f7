+incdir+rtl/include
-f rtl/hem_macros.f
rtl/hem_ram_sp.v
dv/unit/common/hem_tb_clock.sv
dv/unit/hem_ram_sp_tb.sv
