+incdir+rtl/include
rtl/hem_fnorm.v
dv/unit/common/hem_tb_clock.sv
dv/unit/hem_fnorm_tb.sv
