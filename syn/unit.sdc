# One unit synthesized on its own: 400 MHz core clock, 30% of the period for
# the logic outside the unit on each input and output.
set core_period 2500
set apb_period  10000

create_clock -name clk -period $core_period [get_ports clk]
set skip {clk rst_n}
if {[llength [get_ports -quiet pclk]]} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  set_clock_groups -asynchronous -group {clk clk_io} -group {pclk}
  lappend skip pclk presetn
}

# PORT DELAYS
# The logic outside a laid-out unit is clocked by the same tree, so its port delays start from a
# virtual clock that carries the tree's insertion delay (UNIT_IO_LATENCY, in ps). Without it every
# flop fed straight from an input fails hold by the insertion delay once the tree is built.
set io_latency 0
if {[info exists ::env(UNIT_IO_LATENCY)]} { set io_latency $::env(UNIT_IO_LATENCY) }
create_clock -name clk_io -period $core_period
set_clock_latency -source $io_latency [get_clocks clk_io]

set in_ports {}
foreach port [all_inputs] {
  if {[lsearch -exact $skip [get_full_name $port]] < 0} { lappend in_ports $port }
}
set_input_delay  -max [expr 0.30 * $core_period] -clock clk_io $in_ports
set_input_delay  -min [expr 0.05 * $core_period] -clock clk_io $in_ports
set_output_delay -max [expr 0.30 * $core_period] -clock clk_io [all_outputs]
set_output_delay -min [expr 0.05 * $core_period] -clock clk_io [all_outputs]
foreach reset {rst_n presetn} {
  if {[llength [get_ports -quiet $reset]]} { set_false_path -from [get_ports $reset] }
}
