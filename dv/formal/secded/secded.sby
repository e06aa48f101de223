[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I include pv_secded_enc.v pv_secded_dec.v pv_secded_prop.sv --top pv_secded_prop
prep -top pv_secded_prop

[files]
include/pv_cmd.vh ../../../rtl/include/pv_cmd.vh
include/pv_cfg.vh ../../../rtl/include/pv_cfg.vh
include/pv_secded_tab.vh ../../../rtl/include/pv_secded_tab.vh
../../../rtl/common/pv_secded_enc.v
../../../rtl/common/pv_secded_dec.v
pv_secded_prop.sv
