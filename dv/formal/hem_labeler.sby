# Labeler order and beat count, COUNT at most 12, bounded model check of depth 24 cycles from reset
[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang hem_add_cs.v hem_csa.v hem_residual.v hem_labeler.v hem_labeler_prop.sv --top hem_labeler_prop
prep -top hem_labeler_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_residual.v
rtl/hem_labeler.v
dv/formal/hem_labeler_prop.sv
