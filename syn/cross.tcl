# Worst setup paths through the pins of the unit instances, one per endpoint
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

set ends [find_timing_paths -path_delay max -through $unit_pins -group_path_count 5 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
foreach path_end $ends {
  set from [get_full_name [get_property $path_end startpoint]]
  set to [get_full_name [get_property $path_end endpoint]]
  puts [format "CROSS %s %s -> %s %s %s" [get_property $path_end slack] [unit_of $from] [unit_of $to] $from $to]
}
