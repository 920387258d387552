if {[llength $argv] < 5} {
  puts stderr "usage: gatesyn pnr_synth.tcl UNIT FILE_LIST SDC OUT_DIR THREADS \[NAME=VALUE ..\]"
  exit 1
}
source [file join [file dirname [info script]] synth_read.tcl]

set_reset_inputs $::env(SYNTH_RESETS)
set_design_rules -same_polarity

# Storage copies stay apart as in the full build. The make include names only
# the modules that the unit holds, because an unknown name is an error.
foreach module $::env(SYNTH_KEEP) {
  set_keep_hierarchy $module
}

read_sdc $sdc
synthesize -stages $out_dir/stages

report_checks -path_count 5 > $out_dir/paths.rpt
report_cell_usage > $out_dir/cells.rpt
report_self_check > $out_dir/self_check.rpt

set summary [open $out_dir/summary.txt w]
puts $summary "cells [llength [get_cells -hierarchical *]]"
puts $summary "flops [llength [all_registers -cells]]"
puts $summary [format "wns_ps %.1f" [worst_slack -max]]
close $summary

write_netlist -flat $out_dir/$top.v
