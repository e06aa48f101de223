# Generic gate count of one unit with every submodule kept, before technology mapping
yosys -import
set root $::env(ROOT)
set design $::env(DESIGN)

read_liberty -lib $::env(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
read_liberty -lib $::env(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

set files {}
foreach line [split [exec cat $root/rtl/pv_top.f] "\n"] {
  if {[string match *.v $line]} { lappend files $root/$line }
}

# Top-level parameters, name=value
set params {}
if {[info exists ::env(TOP_PARAMS)]} {
  foreach param $::env(TOP_PARAMS) { lappend params -G $param }
}

read_slang -D SYNTHESIS -D PV_ASAP7_MACROS --keep-hierarchy --compat=vcs --ignore-assertions \
  --unroll-limit=20000 -I $root/rtl/include --top $design {*}$params {*}$files

hierarchy -check -top $design
synth -noabc -top $design
tee -o $::env(OUT)/generic_stat.txt stat
