# Port timing of one unit netlist at one corner, with every port delay at zero
source [file join [file dirname [info script]] load.tcl]

puts "CORNER $corner"
puts "DEFAULT [lsort -unique $default_ports]"

# Every port delay at zero, from a clock of its own so that paths from inputs stand apart
create_clock -name clk_io -period $core_period
set_input_delay 0 -clock clk_io $in_ports
set_output_delay 0 -clock clk_io [all_outputs]

# PORT GROUPS
set in_groups {}
foreach port $in_ports {
  dict lappend in_groups [regsub {\[[0-9]+\]$} [get_full_name $port] {}] $port
}
set out_groups {}
foreach port [all_outputs] {
  dict lappend out_groups [regsub {\[[0-9]+\]$} [get_full_name $port] {}] $port
}

# Worst path between two sets, as arrival plus setup from an ideal clock edge
proc worst {from to} {
  global core_period
  set ends [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} { return {- - -} }
  set path_end [lindex $ends 0]
  return [list [format %.0f [expr $core_period - [get_property $path_end slack]]] \
    [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
}

# Receiver figure r to flops and macros, sender figure s from flops, and t from inputs
dict for {name ports} $in_groups {
  puts [format "IN   %-24s %5d %6s  %s -> %s" $name [llength $ports] {*}[worst $ports [get_clocks clk]]]
}
dict for {name ports} $out_groups {
  puts [format "OUT  %-24s %5d %6s  %s -> %s" $name [llength $ports] {*}[worst [get_clocks clk] $ports]]
  if {[lindex [worst [get_clocks clk_io] $ports] 0] eq "-"} { continue }
  dict for {in_name group} $in_groups {
    set through [worst $group $ports]
    if {[lindex $through 0] ne "-"} {
      puts [format "THRU %-24s %5d %6s  %s -> %s" $name [llength $ports] {*}$through]
    }
  }
}
