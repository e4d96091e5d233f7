# M037: write-back hit loop of the sensor contributions runs one port too far

[gold]
read_verilog -I rtl/include rtl/hem_fusion_store.v
prep -top hem_fusion_store
memory_map
opt_clean

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/plant.py dv/mutants/mutants.tsv M037 rtl/hem_fusion_store.v build/mut/planted/M037/hem_fusion_store.v
read_verilog -I rtl/include build/mut/planted/M037/hem_fusion_store.v
prep -top hem_fusion_store
memory_map
opt_clean

# Prove the whole store in one partition, not one per register bit
[collect hem_fusion_store]
group *

[strategy sat]
use sat
depth 5
