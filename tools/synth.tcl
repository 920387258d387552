if {[llength $argv] < 5} {
  puts stderr "usage: gatesyn synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS \[NAME=VALUE ..\]"
  exit 1
}
lassign $argv top file_list sdc out_dir threads
set parameters [lrange $argv 5 end]

# file list
set sources {}
set includes {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
    foreach dir [split [string trimright $dirs +] +] {
      lappend includes $dir
    }
  } elseif {[string match "-*" $line] || [string match "+*" $line]} {
    error "$file_list: option not handled here: $line"
  } else {
    lappend sources $line
  }
}
close $list_file

set_thread_count $threads

# slow corner
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)

# design
set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options $sources

set_reset_inputs rst_n
set_design_rules -same_polarity

# The three copies of a TMR register load the same value from the same reset,
# so without a border they are joined into one flop and the voter becomes a
# wire. Keep every copy as its own module, also where the source attribute is
# dropped.
set_keep_hierarchy evr_tmr_copy

# Copy A, copy B, the derived shadow pairs and each stored signature load
# equal values under one reset, and a derived pair equals bits of its
# coefficient, so they are kept apart the same way. The shadow compensator
# recomputes terms of the main one and is kept apart from it, and its two
# channels hold many registers of equal value, so each channel is kept apart
# from the other. The minimal build has no shadow, and an unknown module name
# is an error.
set_keep_hierarchy evr_regs_copy
if {[lsearch -glob $sources */evr_rpr.v] >= 0} {
  set_keep_hierarchy evr_rpr
  set_keep_hierarchy evr_rpr_chan
}

read_sdc $sdc
synthesize

# reports
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_cell_usage -flat > $out_dir/cells_flat.rpt
report_checks -path_count 20 -format end > $out_dir/endpoints.rpt
report_checks -path_count 5 > $out_dir/paths.rpt

# every failing endpoint, one line each, and the full path of each of them; a
# met design writes the worst endpoint so the report is never empty
if {[worst_slack -max] < 0} {
  report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/failing.rpt
  report_checks -path_count 100000 -slack_max 0 > $out_dir/failing_paths.rpt
} else {
  report_checks -path_count 1 -format end > $out_dir/failing.rpt
  report_checks -path_count 1 > $out_dir/failing_paths.rpt
}

# endpoints within 100 ps of the clock, to follow paths near failing
report_checks -path_count 100000 -slack_max 100 -format end > $out_dir/near_critical.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_check_types > $out_dir/design_rules.rpt
report_self_check > $out_dir/self_check.rpt

# worst path of each kind
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set registers [all_registers -clock_pins]
set endpoints [all_registers -data_pins]
report_checks -from $inputs -to [all_outputs] > $out_dir/path_in_out.rpt
report_checks -from $inputs -to $endpoints > $out_dir/path_in_reg.rpt
report_checks -from $registers -to [all_outputs] > $out_dir/path_reg_out.rpt
report_checks -from $registers -to $endpoints > $out_dir/path_reg_reg.rpt
report_checks -from [get_ports adc_err_valid_i] > $out_dir/path_err_valid.rpt

# figures for the make target
set area 0.0
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
}
set summary [open $out_dir/summary.txt w]
puts $summary "cells [llength [get_cells *]]"
puts $summary "flops [llength [all_registers -cells]]"
puts $summary [format "area_um2 %.1f" $area]
puts $summary [format "wns_ps %.1f" [worst_slack -max]]
puts $summary [format "tns_ps %.1f" [total_negative_slack -max]]
set failing 0
foreach pin [concat $endpoints [all_outputs]] {
  if {[get_property $pin slack_max] < 0} {
    incr failing
  }
}
puts $summary "failing_endpoints $failing"
close $summary

write_netlist $out_dir/$top.v
write_register_record $out_dir/registers.tsv
