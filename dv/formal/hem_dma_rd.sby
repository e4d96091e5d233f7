# DMA read channel rules, bounded model check of depth 30 cycles from reset
[options]
mode bmc
depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang hem_dma_burst.v hem_dma_rd.v hem_dma_rd_prop.sv --top hem_dma_rd_prop
prep -top hem_dma_rd_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/hem_dma_burst.v
rtl/hem_dma_rd.v
dv/formal/hem_dma_rd_prop.sv
