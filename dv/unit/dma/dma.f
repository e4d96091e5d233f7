+incdir+rtl/include
rtl/hem_fifo.v
rtl/hem_dma_burst.v
rtl/hem_dma_rd.v
rtl/hem_dma_wr.v
rtl/hem_dma.v
dv/checkers/hem_fifo_chk.sv
dv/checkers/hem_dma_chk.sv
dv/unit/common/hem_tb_clock.sv
dv/unit/dma/hem_dma_tb.sv
