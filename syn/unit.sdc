# One unit synthesized on its own: 400 MHz core clock, and every net between two
# units split into a sender and a receiver share of the period less the wire.
set core_period 2500
set apb_period  10000
set wire_delay  250
# Clock skew between the trees of two neighbouring units. The sender holds its output this long
# after the edge, and the receiver assumes that its inputs may change right at the edge.
set hold_skew   20

create_clock -name clk -period $core_period [get_ports clk]
set skip {clk rst_n}

# PORT DELAYS
# On the chip every unit hangs from one tree that is balanced across all its leaves, so the logic on
# the other side of a port is clocked when this unit's own flops are, at either corner, give or take
# hold_skew. Port delays therefore start from the clock's arrival at one flop of the unit (its
# reference pin: the first flop clock pin of that clock by name), which is the ideal clock before the
# tree is built and the propagated arrival after it, at the corner being timed.
proc ref_pin {clock} {
  set pins {}
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    if {[string match *DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend pins [get_full_name $pin]
    }
  }
  return [get_pins [lindex [lsort $pins] 0]]
}
set clk_ref [ref_pin clk]

# APB CROSSING
# The two clocks meet only through pv_reg's synchronizers and its held request and response. The
# held data and every first synchronizer stage get one core period, which is less than the two
# core cycles that the request takes to pass its synchronizer. Hold is not checked across.
if {[llength [get_ports -quiet pclk]]} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  lappend skip pclk presetn
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks pclk] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
  set pclk_ref [ref_pin pclk]
}

set in_ports {}
set apb_ports {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[string match apb_* $name]} {
    lappend apb_ports $port
  } elseif {[lsearch -exact $skip $name] < 0} {
    lappend in_ports $port
  }
}
set out_ports {}
foreach port [all_outputs] {
  if {[string match apb_* [get_full_name $port]]} {
    lappend apb_ports $port
  } else {
    lappend out_ports $port
  }
}

# Sender share in ps of each net between units, first match wins. The receiver
# has the period less the wire and the sender share, so an input is delayed by
# the share and the wire and an output by the period less the share. A net into
# pv_sch gets its sender's measured figure and 100 ps, so that the pick keeps the
# rest of the cycle. The figures behind every share are in doc/design.rst.
set shares {}

# pv_reg to every other unit
lappend shares {reg_* 250}

# pv_port to pv_msk
lappend shares {port_ar_valid 280} {port_ar_qos 280} {port_ar_mask 1440} {port_ar_* 1120}

# pv_msk to pv_port
lappend shares {msk_ar_ready 1210}

# pv_port to pv_que
lappend shares {port_aw_valid 370} {port_aw_qos 370} {port_aw_* 1100}

# pv_que to pv_port
lappend shares {que_aw_ready 1520} {que_aw_done 940}

# pv_msk to pv_que
lappend shares {msk_ins_kill 560} {msk_ins_line 750} {msk_ins_* 1160}

# pv_que to pv_msk
lappend shares {que_ins_fail 1570} {que_ins_wait 1570} {que_ins_wait_entry 1190}

# pv_que to pv_port, pv_msk and pv_rdp
lappend shares {que_rins_port 880} {que_rins_tag 880} {que_rins_slot 1230} {que_rins_* 1470}

# pv_que to pv_sch, the read entry written in stage 3, for the readiness registers only
lappend shares {que_rq_new 1330} {que_rq_new_mask 1370} {que_rq_new_pred 1370}
lappend shares {que_rq_new_entry 790} {que_rq_new_bank 660} {que_rq_new_row 960} {que_rq_new_qos 1090}

# pv_que to pv_sch and pv_msk
# The write entry's kind and masks pass pv_wdp's word flags straight on.
lappend shares {que_wq_ready 680} {que_wq_rmw 680} {que_wq_rmw_mask 520} {que_wq_mask 480}
lappend shares {que_rq_* 300} {que_wq_* 300}

# pv_que to pv_wdp
lappend shares {que_wm_entry 1060} {que_wm_valid 1300} {que_wm_alloc 1300} {que_wm_* 960}
lappend shares {que_cpy_entry 920} {que_cpy_* 1590}

# pv_que to pv_pwr and pv_reg
lappend shares {que_rank_pend 190} {que_scrub_drop 1140}

# pv_port to pv_rdp
lappend shares {port_lrd_valid 380} {port_lrd_slot 700} {port_rel_* 700}

# pv_rdp to pv_port
lappend shares {rdp_slot_done 850} {rdp_cpl_valid 610} {rdp_cpl_slot 610} {rdp_cpl_* 1050}
lappend shares {rdp_lrd_* 1050}

# pv_rdp to pv_msk and pv_que
lappend shares {rdp_free_valid 250} {rdp_port_room 250} {rdp_free_slot 580} {rdp_cfifo_ready 580}
lappend shares {rdp_scrub_valid 580} {rdp_scrub_* 1120}

# pv_rdp to pv_wdp and pv_que
lappend shares {rdp_fill_data 1530} {rdp_fill_ue 1530} {rdp_fill_mask 1530} {rdp_fill_* 1000}

# pv_rdp to pv_sch and pv_reg
lappend shares {rdp_skip_rd 190} {rdp_skip_next 430} {rdp_ce_* 1100} {rdp_ue_* 1100}

# pv_wdp to pv_que, pv_msk, pv_rdp and pv_phy
lappend shares {wdp_word_* 190} {wdp_wr_stall 440} {wdp_fill_done* 780} {wdp_wb_valid 780}
lappend shares {wdp_cpy_* 1130} {wdp_wb_beats 1430}

# pv_sch to pv_bnk, pv_act, pv_bst, pv_phy and pv_reg
lappend shares {sch_cmd_rank 1250} {sch_cmd_* 1250} {sch_act_valid 1250} {sch_act_mask 1230}
lappend shares {sch_pre_row 1960} {sch_starve 2120} {sch_quiet 1840}

# pv_sch to pv_que, pv_wdp and pv_phy
lappend shares {sch_col_valid 1700} {sch_col_kind 1700} {sch_col_entry 1700} {sch_col_* 2090}
# pv_que passes the pick register straight on to que_rins_slot, and that path sets this share.
lappend shares {sch_pick_col_* 450}

# pv_bnk to pv_sch and pv_pwr
lappend shares {bnk_*_ahead 440} {bnk_*_now 400} {bnk_rank_* 190} {bnk_* 220}

# pv_act to pv_sch
lappend shares {act_rrd_now 310} {act_* 190}

# pv_bst to pv_sch and pv_pwr
lappend shares {bst_col_now 300} {bst_col_* 410} {bst_rank_quiet 190}

# pv_pwr to pv_sch, pv_phy and pv_reg
lappend shares {pwr_block_next 200} {pwr_cmd_next 250} {pwr_rank_block 190} {pwr_cmd_* 320}
lappend shares {pwr_init_done 230} {pwr_init_start 1160} {pwr_cke 1160} {pwr_dram_rst_n 1160}
lappend shares {pwr_quiet 1100} {pwr_sr_active 1100} {pwr_pd_rank 1100}

# pv_phy to pv_rdp, pv_sch, pv_pwr and pv_reg
lappend shares {phy_rd_pause 230} {phy_rd_lanes 810} {phy_* 1100}

# Chip pins and any net missing above keep 30% of the period on each side, as in constraint.sdc.
set default_ports {}
set delays {}
foreach port [concat $in_ports $out_ports] {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  set share {}
  foreach pair $shares {
    if {[string match [lindex $pair 0] $name]} {
      set share [lindex $pair 1]
      break
    }
  }
  set input [expr {[get_property $port direction] eq "input"}]
  if {$share eq ""} {
    lappend default_ports $name
    set delay [expr 0.30 * $core_period]
  } elseif {$input} {
    set delay [expr $share + $wire_delay]
  } else {
    set delay [expr $core_period - $share]
  }
  dict lappend delays [list $input $delay] $port
}
dict for {key ports} $delays {
  lassign $key input delay
  if {$input} {
    set_input_delay -max $delay -clock clk -reference_pin $clk_ref $ports
    set_input_delay -min 0 -clock clk -reference_pin $clk_ref $ports
  } else {
    set_output_delay -max $delay -clock clk -reference_pin $clk_ref $ports
    set_output_delay -min [expr -$hold_skew] -clock clk -reference_pin $clk_ref $ports
  }
}

# A path from an input straight to an output runs from the sender's flop to the receiver's, whose
# clocks differ by at most one hold_skew. The sender's output minimum already holds its data that
# long, so this unit adds no hold budget of its own on such a path.
set_false_path -hold -from $in_ports -to $out_ports

# APB pins of pv_reg keep 30% of the APB period on each side, as in constraint.sdc
foreach port $apb_ports {
  if {[get_property $port direction] eq "input"} {
    set_input_delay -max [expr 0.30 * $apb_period] -clock pclk -reference_pin $pclk_ref $port
    set_input_delay -min 0 -clock pclk -reference_pin $pclk_ref $port
  } else {
    set_output_delay -max [expr 0.30 * $apb_period] -clock pclk -reference_pin $pclk_ref $port
    set_output_delay -min [expr -$hold_skew] -clock pclk -reference_pin $pclk_ref $port
  }
}

# RESETS
# A unit's resets come from the synchronizers in pv_top, so their release is timed as recovery and
# removal from a flop of the sender share.
set reset_share 250
if {[llength [get_ports -quiet rst_n]]} {
  set_input_delay -max [expr $reset_share + $wire_delay] -clock clk -reference_pin $clk_ref [get_ports rst_n]
  set_input_delay -min 0 -clock clk -reference_pin $clk_ref [get_ports rst_n]
}
if {[llength [get_ports -quiet presetn]]} {
  set_input_delay -max [expr $reset_share + $wire_delay] -clock pclk -reference_pin $pclk_ref [get_ports presetn]
  set_input_delay -min 0 -clock pclk -reference_pin $pclk_ref [get_ports presetn]
}
