# Read-side record order and completeness, AXI read data to the store writes, unbounded (k-induction)
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang hem_dma_burst.v hem_dma_rd.v hem_ingest.v hem_cordic.v hem_mount.v hem_add_cs.v hem_dcu.v hem_store_half.v hem_store.v hem_ram_sp_free.sv hem_readside_prop.sv --top hem_readside_prop
prep -top hem_readside_prop
# Drop the direction-cosine arithmetic, which no property reads, bit by bit
flatten
setattr -unset keep
memory_map
opt -fast
simplemap t:$*dff* t:$*dffe*
opt -full
opt_clean -purge

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/hem_dma_burst.v
rtl/hem_dma_rd.v
rtl/hem_ingest.v
rtl/hem_cordic.v
rtl/hem_mount.v
rtl/hem_add_cs.v
rtl/hem_dcu.v
rtl/hem_store_half.v
rtl/hem_store.v
dv/formal/hem_ram_sp_free.sv
dv/formal/hem_readside_prop.sv
