# Hypothesis controller budget, batches in flight and fit end within its bounds, BUDGET at most 16,
# unbounded (k-induction of length 2)
# The early-stop ratio and the set count are cut to free values, so every early-stop decision
# is covered and the solver is spared the division and the trackers
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang hem_hypctl.v hem_hypctl_inv.sv hem_hypctl_prop.sv --top hem_hypctl_prop
hierarchy -top hem_hypctl_prop
select -assert-count 2 w:u_dut.dec_ratio w:u_dut.dec_sets
cutpoint w:u_dut.dec_ratio w:u_dut.dec_sets
prep -top hem_hypctl_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/include/hem_es_table.vh
rtl/hem_hypctl.v
dv/checkers/hem_hypctl_inv.sv
dv/formal/hem_hypctl_prop.sv
