# Libraries of one corner, the netlist and its SDC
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
