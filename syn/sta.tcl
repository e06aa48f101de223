# Timing of one netlist at one corner (SS or FF), after synthesis or after routing
set platform $::env(PLATFORM_DIR)
set corner $::env(CORNER)

foreach group {AO INVBUF OA SIMPLE SEQ} {
  foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_${corner}_nldm_*.lib*] {
    read_liberty $lib
  }
}
read_liberty $platform/lib/NLDM/fakeregfile_128x64.lib
read_liberty $platform/lib/NLDM/fakeregfile_64x64.lib
read_verilog $::env(NETLIST)
link_design $::env(DESIGN)
read_sdc $::env(SDC_FILE)

# Routed netlist: extracted parasitics and the built clock tree
if {[info exists ::env(SPEF)]} {
  read_spef $::env(SPEF)
  set_propagated_clock [all_clocks]
}

puts "CORNER $corner"
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout cap slew} -digits 1
report_checks -path_delay min -digits 1
report_wns
report_tns
report_worst_slack -max
report_worst_slack -min

# Paths between units of a hierarchical netlist
if {[info exists ::env(CROSS)]} {
  source [file join [file dirname [info script]] cross.tcl]
}
