# setup and hold at each corner, on the extracted parasitics of the final step
set summary [open $::env(REPORTS_DIR)/signoff.txt w]
foreach corner $::env(CORNERS) {
  set name [string tolower $corner]
  puts $summary [format "setup_wns_ps_%s %.1f" $name [worst_slack -max -corner $corner]]
  puts $summary [format "hold_wns_ps_%s %.1f" $name [worst_slack -min -corner $corner]]
  puts $summary [format "setup_tns_ps_%s %.1f" $name [total_negative_slack -max -corner $corner]]
  puts $summary [format "hold_tns_ps_%s %.1f" $name [total_negative_slack -min -corner $corner]]
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_setup_$name.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_hold_$name.rpt
}

# A net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "nets [llength [[ord::get_db_block] getNets]]"
puts $summary "unrouted_nets $unrouted"
puts $summary "cells [llength [get_cells *]]"
close $summary
