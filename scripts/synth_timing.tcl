source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Unit of an instance or pin name: its first hierarchy level, if it is a
# unit instance (u_<unit>).
proc unit_of { name } {
  if { [regexp {^u_([a-z0-9]+)} $name -> unit] } {
    return $unit
  }
  return top
}

puts "== constraints"
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay -loops
puts "constraint check done"

puts "== setup"
report_worst_slack -max -digits 0
report_wns -max -digits 0
report_tns -max -digits 0

puts "== hold"
report_worst_slack -min -digits 0
report_tns -min -digits 0

puts "== worst paths by unit"
# Path ends are only valid until the next path search, so each one is
# printed before the failing endpoints are counted.
proc report_unit { unit endpoints } {
  set line ""
  foreach path_end [find_timing_paths -path_delay max -to $endpoints -group_path_count 1] {
    set line [format "unit %-8s slack %6.0f" $unit [get_property $path_end slack]]
    set route "[get_full_name [get_property $path_end startpoint]] ->\
      [get_full_name [get_property $path_end endpoint]]"
  }
  if { $line eq "" } {
    return
  }
  set failing [llength [find_timing_paths -path_delay max -to $endpoints \
                          -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]]
  puts [format "%s failing %6d  %s" $line $failing $route]
}

set units [lsort -unique [lmap cell [get_cells u_*] { unit_of [get_full_name $cell] }]]
foreach unit $units {
  report_unit $unit [get_cells u_${unit}.*]
}
report_unit ports [all_outputs]

puts "== worst path"
report_checks -path_delay max -fields {fanout slew cap} -digits 0

puts "== cells"
report_cell_usage
puts "instances [llength [get_cells *]]"
# Gates from technology mapping lose their instance path, so only flops and
# macros are counted by unit.
foreach unit $units {
  puts [format "unit %-8s flops %7d macros %4d" $unit \
          [llength [get_cells -filter "ref_name =~ DFF*" u_${unit}.*]] \
          [expr {[llength [get_cells -filter "ref_name =~ fakeram*" u_${unit}.*]] +
                 [llength [get_cells -filter "ref_name =~ fakeregfile*" u_${unit}.*]]}]]
}
