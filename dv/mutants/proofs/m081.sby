# M081: reset value of the stage marks of the ground pass sums

[options]
mode prove
depth 4

[engines]
smtbmc

[script]
read_verilog -I include hem_ground_sums.v hem_add_cs.v
hierarchy -top hem_ground_sums
proc
flatten
memory_map
opt_clean
rename hem_ground_sums gold
design -stash gold
exec -expect-return 0 -- python3 plant.py mutants.tsv M081 hem_ground_sums.v gate/hem_ground_sums.v
read_verilog -I include gate/hem_ground_sums.v hem_add_cs.v
hierarchy -top hem_ground_sums
proc
flatten
memory_map
opt_clean
rename hem_ground_sums gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -make_assert -blacklist blacklist.txt gold gate m081_equiv
expose m081_equiv/sum_valid_gold m081_equiv/sum_valid_gate
read_verilog -formal m081_miter.sv
prep -top m081_miter
setundef -zero -init

[file blacklist.txt]
sum_valid
sum_n
out_count
out_sums
$0\sum_valid[1:0]
$0\sum_n[12:0]
g_sum[0].total
g_sum[0].next
g_sum[0].u_acc.a
g_sum[0].u_acc.sum
g_sum[0].u_acc.add_low
g_sum[0].u_acc.add_high_c0
g_sum[0].u_acc.add_high_c1
$0\g_sum[0].total[47:0]
g_sum[1].total
g_sum[1].next
g_sum[1].u_acc.a
g_sum[1].u_acc.sum
g_sum[1].u_acc.add_low
g_sum[1].u_acc.add_high_c0
g_sum[1].u_acc.add_high_c1
$0\g_sum[1].total[47:0]
g_sum[2].total
g_sum[2].next
g_sum[2].u_acc.a
g_sum[2].u_acc.sum
g_sum[2].u_acc.add_low
g_sum[2].u_acc.add_high_c0
g_sum[2].u_acc.add_high_c1
$0\g_sum[2].total[47:0]
g_sum[3].total
g_sum[3].next
g_sum[3].u_acc.a
g_sum[3].u_acc.sum
g_sum[3].u_acc.add_low
g_sum[3].u_acc.add_high_c0
g_sum[3].u_acc.add_high_c1
$0\g_sum[3].total[47:0]
g_sum[4].total
g_sum[4].next
g_sum[4].u_acc.a
g_sum[4].u_acc.sum
g_sum[4].u_acc.add_low
g_sum[4].u_acc.add_high_c0
g_sum[4].u_acc.add_high_c1
$0\g_sum[4].total[47:0]
g_sum[5].total
g_sum[5].next
g_sum[5].u_acc.a
g_sum[5].u_acc.sum
g_sum[5].u_acc.add_low
g_sum[5].u_acc.add_high_c0
g_sum[5].u_acc.add_high_c1
$0\g_sum[5].total[47:0]
g_sum[6].total
g_sum[6].next
g_sum[6].u_acc.a
g_sum[6].u_acc.sum
g_sum[6].u_acc.add_low
g_sum[6].u_acc.add_high_c0
g_sum[6].u_acc.add_high_c1
$0\g_sum[6].total[47:0]
g_sum[7].total
g_sum[7].next
g_sum[7].u_acc.a
g_sum[7].u_acc.sum
g_sum[7].u_acc.add_low
g_sum[7].u_acc.add_high_c0
g_sum[7].u_acc.add_high_c1
$0\g_sum[7].total[47:0]
g_sum[8].total
g_sum[8].next
g_sum[8].u_acc.a
g_sum[8].u_acc.sum
g_sum[8].u_acc.add_low
g_sum[8].u_acc.add_high_c0
g_sum[8].u_acc.add_high_c1
$0\g_sum[8].total[47:0]
g_sum[9].total
g_sum[9].next
g_sum[9].u_acc.a
g_sum[9].u_acc.sum
g_sum[9].u_acc.add_low
g_sum[9].u_acc.add_high_c0
g_sum[9].u_acc.add_high_c1
$0\g_sum[9].total[47:0]

[files]
include rtl/include
rtl/hem_ground_sums.v
rtl/hem_add_cs.v
dv/mutants/proofs/plant.py
dv/mutants/mutants.tsv
dv/mutants/proofs/m081_miter.sv
