# Frame controller setup and end of frame within their bounds, unbounded (k-induction of length 2)
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang hem_frame_ctrl.v hem_frame_ctrl_inv.sv hem_frame_ctrl_prop.sv --top hem_frame_ctrl_prop
prep -top hem_frame_ctrl_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/hem_frame_ctrl.v
dv/checkers/hem_frame_ctrl_inv.sv
dv/formal/hem_frame_ctrl_prop.sv
