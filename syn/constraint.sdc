# 400 MHz core clock and APB clock, times in picoseconds
set core_period 2500
set apb_period  10000

create_clock -name clk  -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period  [get_ports pclk]

# The APB front end and the register file meet only through pv_sync and the request and acknowledge crossing.
set_clock_groups -asynchronous -group {clk} -group {pclk}

# PORT DELAYS
set core_in  {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {![string match apb_* $name] && [lsearch -exact {clk pclk rst_n presetn} $name] < 0} { lappend core_in $port }
}
set core_out {}
foreach port [all_outputs] {
  if {![string match apb_* [get_full_name $port]]} { lappend core_out $port }
}
set_input_delay  -max [expr 0.30 * $core_period] -clock clk $core_in
set_input_delay  -min [expr 0.05 * $core_period] -clock clk $core_in
set_output_delay -max [expr 0.30 * $core_period] -clock clk $core_out
set_output_delay -min [expr 0.05 * $core_period] -clock clk $core_out
set_input_delay  -max [expr 0.30 * $apb_period] -clock pclk [get_ports {apb_p*}]
set_input_delay  -min [expr 0.05 * $apb_period] -clock pclk [get_ports {apb_p*}]
set_output_delay -max [expr 0.30 * $apb_period] -clock pclk [get_ports {apb_pready apb_prdata apb_pslverr}]
set_output_delay -min [expr 0.05 * $apb_period] -clock pclk [get_ports {apb_pready apb_prdata apb_pslverr}]

# Resets are asynchronous and released through pv_rst_sync.
set_false_path -from [get_ports {rst_n presetn}]
