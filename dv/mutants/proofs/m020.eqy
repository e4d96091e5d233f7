# M020: wider sign extension in place_high of the divider

[gold]
read_verilog -I rtl/include rtl/hem_add_cs.v rtl/hem_csa.v rtl/hem_recip.v rtl/hem_solver_div.v
prep -top hem_solver_div
memory_map
opt_clean

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/plant.py dv/mutants/mutants.tsv M020 rtl/hem_solver_div.v build/mut/planted/M020/hem_solver_div.v
read_verilog -I rtl/include rtl/hem_add_cs.v rtl/hem_csa.v rtl/hem_recip.v build/mut/planted/M020/hem_solver_div.v
prep -top hem_solver_div
memory_map
opt_clean

[strategy sat]
use sat
depth 5
