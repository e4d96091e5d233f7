# FIFO at WIDTH 3 and DEPTH 4 against a reference queue, unbounded (abc pdr)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang hem_fifo.v hem_fifo_prop.sv --top hem_fifo_prop
prep -top hem_fifo_prop

[files]
rtl/hem_fifo.v
dv/formal/hem_fifo_prop.sv
