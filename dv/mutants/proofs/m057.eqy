# M057: wider zero padding of the scoreboard's pending flags

[gold]
read_verilog -I rtl/include rtl/hem_cal_scoreboard.v
prep -top hem_cal_scoreboard
memory_map
opt_clean

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/plant.py dv/mutants/mutants.tsv M057 rtl/hem_cal_scoreboard.v build/mut/planted/M057/hem_cal_scoreboard.v
read_verilog -I rtl/include build/mut/planted/M057/hem_cal_scoreboard.v
prep -top hem_cal_scoreboard
memory_map
opt_clean

[strategy sat]
use sat
depth 5
