// Bound checkers
dv/checkers/hem_fifo_chk.sv
dv/checkers/hem_dma_chk.sv
