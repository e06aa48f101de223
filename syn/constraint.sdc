# 400 MHz core clock and 100 MHz APB clock, times in picoseconds
set core_period 2500
set apb_period  10000
# Clock skew to the logic around the chip pins. An output holds this long after the edge, and an
# input may change right at the edge.
set hold_skew   20

create_clock -name clk  -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period  [get_ports pclk]

# APB CROSSING
# The two clocks meet only through pv_reg's synchronizers and its held request and response. The
# held data and every first synchronizer stage get one core period, which is less than the two
# core cycles that the request takes to pass its synchronizer. Hold is not checked across.
set_max_delay -ignore_clock_latency $core_period -from [get_clocks pclk] -to [get_clocks clk]
set_max_delay -ignore_clock_latency $core_period -from [get_clocks clk] -to [get_clocks pclk]
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]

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
set_input_delay  -min 0 -clock clk $core_in
set_output_delay -max [expr 0.30 * $core_period] -clock clk $core_out
set_output_delay -min [expr -$hold_skew] -clock clk $core_out
set_input_delay  -max [expr 0.30 * $apb_period] -clock pclk [get_ports {apb_p*}]
set_input_delay  -min 0 -clock pclk [get_ports {apb_p*}]
set_output_delay -max [expr 0.30 * $apb_period] -clock pclk [get_ports {apb_pready apb_prdata apb_pslverr}]
set_output_delay -min [expr -$hold_skew] -clock pclk [get_ports {apb_pready apb_prdata apb_pslverr}]

# RESETS
# The reset pins reach only the clears of the pv_rst_sync flops, so they are asynchronous. The
# synchronized release from those flops is timed as recovery and removal.
set_false_path -from [get_ports {rst_n presetn}]
