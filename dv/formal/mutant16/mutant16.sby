[tasks]
pdr by_pdr
kind by_kind
cover
pdr_valid by_pdr valid
kind_valid by_kind valid

[options]
by_pdr: mode prove
by_kind: mode prove
by_kind: depth 4
cover: mode cover
cover: depth 4

[engines]
by_pdr: abc pdr
by_kind: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -sv -I include gold.v gate.v
read_verilog -sv -formal -I include pv_rdp_log_miter.sv
valid: chparam -set WITH_VALID 1 pv_rdp_log_miter
prep -top pv_rdp_log_miter

[files]
include/pv_cfg.vh ../../../rtl/include/pv_cfg.vh
gold.v ../../../build/formal/mutant16/gold.v
gate.v ../../../build/formal/mutant16/gate.v
pv_rdp_log_miter.sv
