# Fusion against release 1.2, after the sequencer moved into its own file

[gold]
read_verilog -lib -I build/equiv-release/base/rtl/include build/equiv-release/base/rtl/hem_fusion_engine.v build/equiv-release/base/rtl/hem_ldl.v build/equiv-release/base/rtl/hem_fusion_pairs.v build/equiv-release/base/rtl/hem_fusion_monitor.v build/equiv-release/base/rtl/hem_fusion_ref.v
read_verilog -I build/equiv-release/base/rtl/include build/equiv-release/base/rtl/hem_fusion.v
prep -top hem_fusion
memory_map
opt_clean

[gate]
read_verilog -lib -I rtl/include rtl/hem_fusion_engine.v rtl/hem_ldl.v rtl/hem_fusion_pairs.v rtl/hem_fusion_monitor.v rtl/hem_fusion_ref.v
read_verilog -I rtl/include rtl/hem_fusion_seq.v rtl/hem_fusion.v
prep -top hem_fusion
# Lift the sequencer registers to their release names
flatten
cd hem_fusion
rename u_seq.fus_arrived fus_arrived
rename u_seq.fus_arrived_pad fus_arrived_pad
rename u_seq.fus_fixed fus_fixed
rename u_seq.fus_ldl_seen fus_ldl_seen
rename u_seq.fus_mon_more fus_mon_more
rename u_seq.fus_mon_swap fus_mon_swap
rename u_seq.fus_next fus_next
rename u_seq.fus_others_held fus_others_held
rename u_seq.fus_state fus_state
rename u_seq.fus_sums_return fus_sums_return
rename u_seq.fus_twist_held fus_twist_held
rename u_seq.fus_upd_index fus_upd_index
rename u_seq.fus_usable_pad fus_usable_pad
rename u_seq.fus_vertical fus_vertical
rename -hide w:u_seq.*
cd ..
memory_map
opt_clean

[strategy sat]
use sat
depth 5
