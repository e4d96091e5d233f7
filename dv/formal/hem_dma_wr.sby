# DMA write channel rules, filter, calibration and ground record bursts and write responses, unbounded (k-induction of length 3)
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang hem_fifo.v hem_dma_burst.v hem_dma_wr.v hem_dma_wr_prop.sv --top hem_dma_wr_prop
prep -top hem_dma_wr_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/include/hem_kf.vh
rtl/include/hem_cal.vh
rtl/include/hem_ground.vh
rtl/hem_fifo.v
rtl/hem_dma_burst.v
rtl/hem_dma_wr.v
dv/formal/hem_dma_wr_prop.sv
