# Filter ring, replay order and anchor hold at a ring of 4 and a queue of 2, engine free, bounded (26 cycles)
# The float engine is hem_kf_engine_free.sv: eng_done any time after eng_start, every result free.
# The ring RAM is the real flop array, and the properties compare bits 39:0 of each sample.
[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang hem_fifo.v hem_ram_sp.v hem_kf_in.v hem_kf_ring.v hem_kf_queue.v hem_kf_seq.v hem_kf_timeout.v hem_kf_rec.v hem_kf_out.v hem_kf.v hem_kf_engine_free.sv hem_kf_inv.sv hem_kf_ring_prop.sv --top hem_kf_ring_prop
# Give every free engine result one driver before any pass reads it as undefined
setundef -undriven -anyseq
prep -top hem_kf_ring_prop
flatten
memory_map
opt -fast
opt_clean -purge

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_kf.vh
rtl/include/hem_kf_program.vh
rtl/hem_fifo.v
rtl/hem_ram_sp.v
rtl/hem_kf_in.v
rtl/hem_kf_ring.v
rtl/hem_kf_queue.v
rtl/hem_kf_seq.v
rtl/hem_kf_timeout.v
rtl/hem_kf_rec.v
rtl/hem_kf_out.v
rtl/hem_kf.v
dv/formal/hem_kf_engine_free.sv
dv/checkers/hem_kf_inv.sv
dv/formal/hem_kf_ring_prop.sv
