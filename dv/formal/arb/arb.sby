[options]
mode prove

[engines]
abc pdr

[script]
read_slang pv_arb_rr.v pv_arb_rr_prop.sv --top pv_arb_rr_prop
prep -top pv_arb_rr_prop

[files]
../../../rtl/common/pv_arb_rr.v
pv_arb_rr_prop.sv
