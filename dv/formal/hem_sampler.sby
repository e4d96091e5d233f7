# Sampler sets and supply, A at most 5, BUDGET at most 2, bounded model check of depth 26 cycles from reset
# Every product of the sampler is cut to a free value, because no property depends on one, so any
# spread decision is covered and the solver is spared the multipliers
[options]
mode bmc
depth 26

[engines]
smtbmc bitwuzla

[script]
read_slang hem_fifo.v hem_add_cs.v hem_sampler_slot.v hem_sampler.v hem_sampler_prop.sv --top hem_sampler_prop
hierarchy -top hem_sampler_prop
select -assert-min 1 t:$mul a:src=hem_sampler.v* %i
cutpoint t:$mul a:src=hem_sampler.v* %i
prep -top hem_sampler_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/hem_fifo.v
rtl/hem_add_cs.v
rtl/hem_sampler_slot.v
rtl/hem_sampler.v
dv/formal/hem_sampler_prop.sv
