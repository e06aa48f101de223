[tasks]
window
spacing

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
window: read_slang -I include pv_act.v pv_act_prop.sv --top pv_act_prop -G CHECK_SPACING=0
spacing: read_slang -I include pv_act.v pv_act_prop.sv --top pv_act_prop -G CHECK_WINDOW=0
prep -top pv_act_prop
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
include/pv_cfg.vh ../../../rtl/include/pv_cfg.vh
include/pv_cmd.vh ../../../rtl/include/pv_cmd.vh
include/pv_regs.vh ../../../rtl/include/pv_regs.vh
include/pv_timer.vh ../../../rtl/include/pv_timer.vh
include/pv_sch_cand.vh ../../../rtl/include/pv_sch_cand.vh
../../../rtl/pv_act.v
pv_act_prop.sv
