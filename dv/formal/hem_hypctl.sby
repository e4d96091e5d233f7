# Hypothesis controller budget, batches in flight and fit end, BUDGET at most 6, bounded model check of depth 30 cycles from reset
[options]
mode bmc
depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang hem_hypctl.v hem_hypctl_prop.sv --top hem_hypctl_prop
prep -top hem_hypctl_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/include/hem_es_table.vh
rtl/hem_hypctl.v
dv/formal/hem_hypctl_prop.sv
