# Labeler order and beat count, COUNT at most 12, bounded model check of depth 24 cycles from reset
# The residual results and the road band tests of the 16 lanes are cut to free values, because no
# property depends on them and their multipliers stall the solver once labels come out
[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang hem_add_cs.v hem_csa.v hem_residual.v hem_labeler_ground.v hem_labeler.v hem_labeler_prop.sv --top hem_labeler_prop
hierarchy -top hem_labeler_prop
select -assert-count 48 w:*.u_residual.out_residual w:*.u_residual.out_unfold w:*.u_residual.out_in_range
select -assert-count 16 w:*.u_ground.lab_on_road
cutpoint w:*.u_residual.out_residual w:*.u_residual.out_unfold w:*.u_residual.out_in_range w:*.u_ground.lab_on_road
prep -top hem_labeler_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/include/hem_regmap.vh
rtl/include/hem_ground.vh
rtl/hem_add_cs.v
rtl/hem_csa.v
rtl/hem_residual.v
rtl/hem_labeler_ground.v
rtl/hem_labeler.v
dv/formal/hem_labeler_prop.sv
