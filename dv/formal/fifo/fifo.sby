[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang pv_fifo.v pv_fifo_prop.sv --top pv_fifo_prop -G DEPTH=3 -G PTR_W=2
depth4: read_slang pv_fifo.v pv_fifo_prop.sv --top pv_fifo_prop -G DEPTH=4 -G PTR_W=2
prep -top pv_fifo_prop

[files]
../../../rtl/common/pv_fifo.v
pv_fifo_prop.sv
