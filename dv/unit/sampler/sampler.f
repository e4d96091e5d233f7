+incdir+rtl/include
rtl/hem_fifo.v
rtl/hem_add_cs.v
rtl/hem_sampler_slot.v
rtl/hem_sampler.v
dv/checkers/hem_fifo_chk.sv
dv/checkers/hem_sampler_chk.sv
dv/unit/common/hem_tb_clock.sv
dv/unit/sampler/hem_sampler_tb.sv
