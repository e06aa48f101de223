[tasks]
state
rank

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
state: read_slang -I include pv_bnk.v pv_bnk_prop.sv --top pv_bnk_prop -G CHECK_RANK=0
rank: read_slang -I include pv_bnk.v pv_bnk_prop.sv --top pv_bnk_prop -G CHECK_STATE=0
prep -top pv_bnk_prop

[files]
include/pv_cfg.vh ../../../rtl/include/pv_cfg.vh
include/pv_cmd.vh ../../../rtl/include/pv_cmd.vh
include/pv_regs.vh ../../../rtl/include/pv_regs.vh
include/pv_timer.vh ../../../rtl/include/pv_timer.vh
../../../rtl/pv_bnk.v
pv_bnk_prop.sv
