# Timing of one netlist at one corner (SS or FF), after synthesis or after routing
source [file join [file dirname [info script]] load.tcl]

# Routed netlist: extracted parasitics and the built clock tree. Before placement the reset nets
# carry no buffers yet, so their release is timed from the synchronizers over ideal nets.
if {[info exists ::env(SPEF)]} {
  read_spef $::env(SPEF)
  set_propagated_clock [all_clocks]
} else {
  foreach name {rst_n presetn} {
    if {[llength [get_ports -quiet $name]]} { set_ideal_network [get_ports $name] }
  }
  foreach name {u_core_rst_sync/rst_out_n u_apb_rst_sync/rst_out_n} {
    if {[llength [get_pins -quiet $name]]} { set_ideal_network [get_pins $name] }
  }
}

puts "CORNER $corner"
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -sort_by_slack -fields {fanout cap slew} -digits 1
report_checks -path_delay min -sort_by_slack -digits 1
report_wns
report_tns
report_worst_slack -max
report_worst_slack -min

# Paths between units of a hierarchical netlist
if {[info exists ::env(CROSS)]} {
  source [file join [file dirname [info script]] cross.tcl]
}
