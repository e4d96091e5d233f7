+incdir+rtl/include
-f rtl/hem_macros.f
rtl/hem_ram_sp.v
rtl/hem_store_half.v
rtl/hem_store.v
dv/checkers/hem_store_chk.sv
dv/unit/common/hem_tb_clock.sv
dv/unit/store/hem_store_tb.sv
