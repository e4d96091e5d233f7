+incdir+rtl/include
rtl/hem_add_cs.v
dv/unit/hem_add_cs_tb.sv
