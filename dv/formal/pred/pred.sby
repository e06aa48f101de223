[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I include pv_msk_hist.v pv_msk_pred.v pv_msk_pred_prop.sv --top pv_msk_pred_prop
prep -top pv_msk_pred_prop

[files]
include/pv_cfg.vh ../../../rtl/include/pv_cfg.vh
../../../rtl/pv_msk_hist.v
../../../rtl/pv_msk_pred.v
pv_msk_pred_prop.sv
