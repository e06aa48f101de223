# One unit synthesized on its own: 400 MHz core clock, 30% of the period for
# the logic outside the unit on each input and output.
set core_period 2500
set apb_period  10000

create_clock -name clk -period $core_period [get_ports clk]
set in_ports  [remove_from_collection [all_inputs] [get_ports {clk rst_n}]]
if {[llength [get_ports -quiet pclk]]} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  set_clock_groups -asynchronous -group {clk} -group {pclk}
  set in_ports [remove_from_collection $in_ports [get_ports {pclk presetn}]]
}
set_input_delay  -max [expr 0.30 * $core_period] -clock clk $in_ports
set_input_delay  -min [expr 0.05 * $core_period] -clock clk $in_ports
set_output_delay -max [expr 0.30 * $core_period] -clock clk [all_outputs]
set_output_delay -min [expr 0.05 * $core_period] -clock clk [all_outputs]
set_false_path -from [get_ports -quiet {rst_n presetn}]
