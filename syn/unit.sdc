# One unit synthesized on its own: 400 MHz core clock, 30% of the period for
# the logic outside the unit on each input and output.
set core_period 2500
set apb_period  10000

create_clock -name clk -period $core_period [get_ports clk]
set skip {clk rst_n}
if {[llength [get_ports -quiet pclk]]} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  set_clock_groups -asynchronous -group {clk} -group {pclk}
  lappend skip pclk presetn
}

# PORT DELAYS
set in_ports {}
foreach port [all_inputs] {
  if {[lsearch -exact $skip [get_full_name $port]] < 0} { lappend in_ports $port }
}
set_input_delay  -max [expr 0.30 * $core_period] -clock clk $in_ports
set_input_delay  -min [expr 0.05 * $core_period] -clock clk $in_ports
set_output_delay -max [expr 0.30 * $core_period] -clock clk [all_outputs]
set_output_delay -min [expr 0.05 * $core_period] -clock clk [all_outputs]
foreach reset {rst_n presetn} {
  if {[llength [get_ports -quiet $reset]]} { set_false_path -from [get_ports $reset] }
}
