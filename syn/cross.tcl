# Five worst clk setup paths that leave one unit and end in a unit, one per endpoint. The reset
# nets are not buffered before placement, so the asynchronous group is left out.
set unit_pins {}
foreach cell [get_cells *] {
  if {[string match pv_* [get_property $cell ref_name]]} {
    foreach pin [get_pins -of_objects $cell] { lappend unit_pins $pin }
  }
}
if {[llength $unit_pins] == 0} {
  puts "CROSS no unit instances"
  exit 1
}

proc unit_of {name} {
  set first [lindex [split $name /] 0]
  if {$first eq $name} { return port }
  return $first
}

set ends [find_timing_paths -path_delay max -path_group clk -through $unit_pins -group_path_count 500 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
set listed 0
foreach path_end $ends {
  set from [get_full_name [get_property $path_end startpoint]]
  set to [get_full_name [get_property $path_end endpoint]]
  set from_unit [unit_of $from]
  set to_unit [unit_of $to]
  if {$from_unit eq "port" || $to_unit eq "port"} { continue }
  puts [format "CROSS %.0f %s -> %s %s -> %s" [get_property $path_end slack] $from_unit $to_unit $from $to]
  incr listed
  if {$listed == 5} { break }
}
