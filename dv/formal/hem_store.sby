# Store half ownership, unbounded (abc pdr), RAM read data left free
[options]
mode prove

[engines]
abc pdr

[script]
read_slang hem_store_half.v hem_store.v hem_ram_sp_free.sv hem_store_prop.sv --top hem_store_prop
prep -top hem_store_prop

[files]
rtl/include/hem_params.vh
rtl/include/hem_formats.vh
rtl/include/hem_states.vh
rtl/hem_store_half.v
rtl/hem_store.v
dv/formal/hem_ram_sp_free.sv
dv/formal/hem_store_prop.sv
