source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set failures [list]

# CELLS
# Taps, fillers and decaps are left out of the count.
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if { ![regexp {^(TAPCELL|FILLER|DECAP)} [[$inst getMaster] getName]] } {
    incr cells
  }
}
puts "cells $cells"

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts "unrouted nets $unrouted"
if { $unrouted > 0 } {
  lappend failures "$unrouted unrouted nets"
}

# The router leaves one "violation type" record per violation in its final
# report, which it writes empty when there are none.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_file] } {
  set drc_channel [open $drc_file r]
  set drc [regexp -all -line {^\s*violation type} [read $drc_channel]]
  close $drc_channel
  puts "router drc violations $drc"
  if { $drc > 0 } {
    lappend failures "$drc router DRC violations"
  }
} else {
  lappend failures "no router DRC report"
}

# TIMING
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_tns [total_negative_slack -min -corner $corner]
  puts [format "corner %s setup ws %.0f tns %.0f hold ws %.0f tns %.0f" \
          $corner $setup $setup_tns $hold $hold_tns]
  if { $setup < 0 } {
    lappend failures "negative setup slack at $corner"
  }
  if { $hold < 0 } {
    lappend failures "negative hold slack at $corner"
  }
}
report_checks -path_delay max -digits 0
report_checks -path_delay min -digits 0

if { [llength $failures] > 0 } {
  puts "layout failed: [join $failures {, }]"
  exit 1
}
puts "layout passed"
