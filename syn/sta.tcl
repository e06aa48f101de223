# Post-synthesis timing of one netlist at the slow and fast corners
set netlist $::env(NETLIST)
set platform $::env(PLATFORM_DIR)
set design $::env(DESIGN)

foreach corner {SS FF} {
  puts "CORNER $corner"
  foreach lib [glob $platform/lib/NLDM/*${corner}_nldm*.lib*] {
    read_liberty $lib
  }
  read_liberty $platform/lib/NLDM/fakeregfile_128x64.lib
  read_liberty $platform/lib/NLDM/fakeregfile_64x64.lib
  read_verilog $netlist
  link_design $design
  read_sdc $::env(SDC_FILE)
  report_checks -path_delay max -group_path_count 5 -format end
  report_checks -path_delay max -fields {fanout cap slew} -digits 1
  report_wns
  report_tns
  report_worst_slack -min
  report_design_area
}
