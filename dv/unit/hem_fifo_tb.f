+incdir+rtl/include
rtl/hem_fifo.v
dv/checkers/hem_fifo_chk.sv
dv/unit/common/hem_tb_clock.sv
dv/unit/hem_fifo_tb.sv
