[tasks]
window
reach
spacing

[options]
reach: mode cover
reach: depth 8
window: mode prove
window: depth 1
spacing: mode prove
timeout 900

[engines]
window: smtbmc bitwuzla
reach: smtbmc bitwuzla
spacing: abc pdr

[script]
window: read_slang -I include pv_act.v pv_act_prop.sv --top pv_act_prop -G CHECK_SPACING=0
reach: read_slang -I include pv_act.v pv_act_prop.sv --top pv_act_prop -G CHECK_SPACING=0
spacing: read_slang -I include pv_act.v pv_act_prop.sv --top pv_act_prop -G CHECK_WINDOW=0
prep -top pv_act_prop
spacing: flatten
spacing: memory_map
spacing: opt -full
spacing: techmap
spacing: opt -fast
spacing: setundef -anyseq

[files]
include/pv_cfg.vh ../../../rtl/include/pv_cfg.vh
include/pv_cmd.vh ../../../rtl/include/pv_cmd.vh
include/pv_regs.vh ../../../rtl/include/pv_regs.vh
include/pv_timer.vh ../../../rtl/include/pv_timer.vh
include/pv_sch_cand.vh ../../../rtl/include/pv_sch_cand.vh
../../../rtl/pv_act.v
pv_act_prop.sv
