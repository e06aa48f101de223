[tasks]
pdr
kind
cover

[options]
pdr: mode prove
kind: mode prove
kind: depth 4
cover: mode cover
cover: depth 4

[engines]
pdr: abc pdr
kind: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -sv -I include gold.v gate.v
read_verilog -sv -formal -I include pv_rdp_log_miter.sv
prep -top pv_rdp_log_miter

[files]
include/pv_cfg.vh ../../../rtl/include/pv_cfg.vh
gold.v ../../../build/formal/mutant16/gold.v
gate.v ../../../build/formal/mutant16/gate.v
pv_rdp_log_miter.sv
